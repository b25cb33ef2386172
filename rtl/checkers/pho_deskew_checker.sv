module pho_deskew_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned CONSUME_W = 3
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic              [ NUM_LANES-1:0]                  lane_member,
    input logic              [ NUM_LANES-1:0][GROUP_IDX_W-1:0] lane_group,
    input logic              [ NUM_LANES-1:0]                  lane_keep,
    input logic              [ NUM_LANES-1:0][    LEVEL_W-1:0] lane_level,
    input logic              [ NUM_LANES-1:0]                  lane_overflow,
    input logic              [ NUM_LANES-1:0][  CONSUME_W-1:0] lane_consume,
    input logic              [ NUM_LANES-1:0]                  lane_rewind,
    input logic              [ NUM_LANES-1:0]                  lane_adjust,
    input logic              [ NUM_LANES-1:0]                  lane_valid,
    input logic              [ NUM_LANES-1:0]                  lane_hold,
    input logic              [ NUM_LANES-1:0]                  lane_drop,
    input logic              [ NUM_LANES-1:0]                  lane_marker,
    input logic              [ NUM_LANES-1:0]                  lane_hit,
    input logic              [ NUM_LANES-1:0]                  lane_start,
    input logic              [NUM_GROUPS-1:0][  CONSUME_W-1:0] group_consume,
    input logic              [NUM_GROUPS-1:0]                  group_search,
    input logic              [NUM_GROUPS-1:0]                  group_fresh,
    input logic              [NUM_GROUPS-1:0]                  group_settle,
    input logic              [NUM_GROUPS-1:0]                  group_locked,
    input logic              [NUM_GROUPS-1:0]                  group_lost,
    input logic              [NUM_GROUPS-1:0]                  group_pop,
    input pho_group_status_t [NUM_GROUPS-1:0]                  group_status,
    input pho_group_align_t  [NUM_GROUPS-1:0]                  group_align,
    input pho_aligned_word_t [ NUM_LANES-1:0]                  lane_word
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LEVEL_CAP = FIFO_DEPTH + 1;
  localparam int unsigned SPAN_BEFORE = 3;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [      LEVEL_W:0] held;
    logic                   dropping;
    logic [SPAN_BEFORE-1:0] dropped_q;
    logic                   span_clean;
    assign held       = (LEVEL_W + 1)'(lane_level[lane]) + (LEVEL_W + 1)'(lane_rewind[lane]);

    // drops of the lane's last three valid words, and of the word of this cycle
    assign dropping   = lane_overflow[lane] && lane_hold[lane] && lane_valid[lane];
    assign span_clean = !dropping && (dropped_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dropped_q <= '0;
      end else if (lane_valid[lane]) begin
        dropped_q <= {dropped_q[SPAN_BEFORE-2:0], dropping};
      end
    end

    // a word that does not fit is a loss or an alignment error of the group
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && lane_overflow[lane] && group_locked[lane_group[lane]] &&
        !group_lost[lane_group[lane]]
        |=> group_status[lane_group[lane]].loss_event)
    else $error("lane %0d: FIFO overflow without a loss", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && lane_overflow[lane] && group_settle[lane_group[lane]]
        |=> group_status[lane_group[lane]].error_event)
    else $error("lane %0d: FIFO overflow in settle without an error", lane);

    // the search window keeps a started FIFO from filling, and a restart drops the old level
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && group_search[lane_group[lane]] && !group_fresh[lane_group[lane]]
        |-> !lane_overflow[lane])
    else $error("lane %0d: FIFO overflow while searching", lane);

    // never pop a word that is not there
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_consume[lane] != '0 |->
        held >= (LEVEL_W + 1)'(lane_consume[lane]) + (LEVEL_W + 1)'(lane_adjust[lane]))
    else $error("lane %0d: pop from an empty FIFO", lane);

    // lanes of a group pop together
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] |-> lane_consume[lane] == group_consume[lane_group[lane]])
    else $error("lane %0d: pop apart from its group", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_member[lane] |-> lane_consume[lane] == '0 && !lane_keep[lane])
    else $error("lane %0d: FIFO used outside a group", lane);

    assert property (@(posedge clk) disable iff (!rst_n) lane_level[lane] <= LEVEL_W'(LEVEL_CAP))
    else $error("lane %0d: FIFO level out of range", lane);

    // only the overflowing word of a held group is dropped, and never while the group searches
    assert property (@(posedge clk) disable iff (!rst_n) lane_drop[lane] == dropping)
    else $error("lane %0d: FIFO drop without an overflow of a held group", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && group_search[lane_group[lane]] |-> !dropping)
    else $error("lane %0d: word dropped while its group searches", lane);

    // a counted hit is a marker hit of a searching group with no dropped word among its hit word
    // and the three valid words before it, and every such hit counts
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_start[lane] |->
        lane_member[lane] && group_search[lane_group[lane]] && lane_marker[lane] && span_clean)
    else $error("lane %0d: marker hit counted after a dropped word", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && group_search[lane_group[lane]] && lane_marker[lane] && span_clean
        |-> lane_hit[lane])
    else $error("lane %0d: marker hit not counted", lane);

    cover property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] && group_search[lane_group[lane]] && lane_marker[lane] && !span_clean);
  end

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    // at most one word per group and cycle once locked
    assert property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] && !group_lost[group] |-> group_consume[group] <= CONSUME_W'(1))
    else $error("group %0d: more than one word in a cycle while locked", group);

    assert property (@(posedge clk) disable iff (!rst_n) group_pop[group] |-> group_locked[group])
    else $error("group %0d: word delivered outside LOCKED", group);

    // state encodings and flags of the aligned stream
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {group_search[group], group_settle[group], group_locked[group]}
    ))
    else $error("group %0d: illegal state", group);

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        group_align[group].state
    ) && !$isunknown(
        group_status[group]
    ))
    else $error("group %0d: unknown state or status", group);

    assert property (@(posedge clk) disable iff (!rst_n)
        group_align[group].state != ALIGN_LOCKED |->
        !group_align[group].word_valid && !group_align[group].lost)
    else $error("group %0d: word or lost flag outside LOCKED", group);

    assert property (@(posedge clk) disable iff (!rst_n)
        group_align[group].first_word |-> group_align[group].word_valid)
    else $error("group %0d: first flag without a word", group);
  end

  // a lane word leaves only with a group word, also in the first cycle after reset
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_word
    logic [NUM_GROUPS-1:0] group_word_valid;

    for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group_word
      assign group_word_valid[group] = group_align[group].word_valid;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_word[lane].valid |-> |group_word_valid)
    else $error("lane %0d: aligned word without a group word", lane);
  end

endmodule

bind pho_deskew_top pho_deskew_checker #(
    .NUM_LANES(NUM_LANES),
    .LEVEL_W  (LEVEL_W),
    .CONSUME_W(CONSUME_W)
) u_deskew_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_member  (cfg_lane_member_s2),
    .lane_group   (cfg_lane_group_s2),
    .lane_keep    (lane_fifo_keep_s2),
    .lane_level   (fifo_group_level_s2),
    .lane_overflow(fifo_group_overflow_s2),
    .lane_consume (lane_consume_s2),
    .lane_rewind  (lane_rewind_s2),
    .lane_adjust  (lane_adjust_s2),
    .lane_valid   (ingress_valid_s2),
    .lane_hold    (lane_hold_s2),
    .lane_drop    (fifo_lane_drop_s2),
    .lane_marker  (search_lane_any_s2),
    .lane_hit     (lane_group_hit_s2),
    .lane_start   (lane_fifo_start_s2),
    .group_consume(group_fifo_consume_s2),
    .group_search (group_lane_search_s2),
    .group_fresh  (group_lane_fresh_s2),
    .group_settle (group_rank_settle_s2),
    .group_locked (group_check_locked),
    .group_lost   (group_check_lost),
    .group_pop    (group_shift_valid_s2),
    .group_status (deskew_regs_status),
    .group_align  (deskew_merge_align_s3),
    .lane_word    (deskew_match_word_s3)
);
