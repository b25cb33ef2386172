module pho_deskew_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned CONSUME_W = 3
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic              [ NUM_LANES-1:0]                     lane_member,
    input logic              [ NUM_LANES-1:0][   GROUP_IDX_W-1:0] lane_group,
    input logic              [ NUM_LANES-1:0]                     lane_keep,
    input logic              [ NUM_LANES-1:0][       LEVEL_W-1:0] lane_level,
    input logic              [ NUM_LANES-1:0]                     lane_overflow,
    input logic              [ NUM_LANES-1:0][     CONSUME_W-1:0] lane_consume,
    input logic              [ NUM_LANES-1:0]                     lane_rewind,
    input logic              [ NUM_LANES-1:0]                     lane_adjust,
    input logic              [ NUM_LANES-1:0]                     lane_valid,
    input logic              [ NUM_LANES-1:0]                     lane_hold,
    input logic              [ NUM_LANES-1:0]                     lane_drop,
    input logic              [ NUM_LANES-1:0]                     lane_marker,
    input logic              [ NUM_LANES-1:0]                     lane_hit,
    input logic              [ NUM_LANES-1:0]                     lane_start,
    input logic              [NUM_GROUPS-1:0][     CONSUME_W-1:0] group_consume,
    input logic              [NUM_GROUPS-1:0]                     group_search,
    input logic              [NUM_GROUPS-1:0]                     group_fresh,
    input logic              [NUM_GROUPS-1:0]                     group_settle,
    input logic              [NUM_GROUPS-1:0]                     group_locked,
    input logic              [NUM_GROUPS-1:0]                     group_lost,
    input logic              [NUM_GROUPS-1:0]                     group_pop,
    input pho_group_status_t [NUM_GROUPS-1:0]                     group_status,
    input pho_group_align_t  [NUM_GROUPS-1:0]                     group_align,
    input pho_aligned_word_t [ NUM_LANES-1:0]                     lane_word,
    input logic              [NUM_GROUPS-1:0]                     group_rewind,
    input logic              [NUM_GROUPS-1:0][        OFFSET_W:0] group_frontier,
    input logic              [NUM_GROUPS-1:0][      OFFSET_W-1:0] group_offset,
    input logic              [NUM_GROUPS-1:0][WINDOW_START_W-1:0] group_start,
    input logic              [NUM_GROUPS-1:0]                     group_first,
    input pho_lane_window_t  [ NUM_LANES-1:0]                     lane_window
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

    // frontier: r = F - 32n while locked, n the first aligned word not delivered before the
    // cycle; the group pops exactly when r reaches a word, and from one locked cycle to the next
    // F = 32n + r advances by 0 to 32 bits, which is 32 less the window's start, and the word
    // offset is F of the cycle before less 32n
    int                frontier_now;
    int                advance;
    int                offset;
    logic [OFFSET_W:0] frontier_q;
    logic              pop_q;
    logic              locked_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frontier_q <= '0;
        pop_q      <= 1'b0;
        locked_q   <= 1'b0;
      end else begin
        frontier_q <= group_frontier[group];
        pop_q      <= group_pop[group];
        locked_q   <= group_locked[group];
      end
    end

    assign frontier_now = int'(group_frontier[group]);
    assign advance = frontier_now - int'(frontier_q) + 32 * int'(pop_q) -
        32 * int'(group_rewind[group]);
    assign offset = int'(frontier_q) - 32 * int'(pop_q) + 32 * int'(group_rewind[group]);

    a_frontier_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] |-> group_pop[group] == (frontier_now >= 32))
    else
      $error(
          "a_frontier_pop: assertion failed, group %0d: pop %0b with frontier %0d bits past the first undelivered word",
          group,
          group_pop[group],
          frontier_now
      );

    a_frontier_advance :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] && !group_first[group] && locked_q |->
        advance >= 0 && advance <= 32)
    else
      $error(
          "a_frontier_advance: assertion failed, group %0d: frontier advance of %0d bits",
          group,
          advance
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] && !group_first[group] && locked_q |->
        int'(group_start[group]) == 32 - advance && int'(group_offset[group]) == offset)
    else
      $error(
          "group %0d: start %0d and word offset %0d, expected %0d and %0d",
          group,
          group_start[group],
          group_offset[group],
          32 - advance,
          offset
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] |-> group_start[group] <= WINDOW_START_W'(WORD_W))
    else $error("group %0d: window start %0d", group, group_start[group]);

    assert property (@(posedge clk) disable iff (!rst_n)
        !group_locked[group] |-> group_start[group] == WINDOW_START_W'(WORD_W) && !group_first[group])
    else $error("group %0d: window bits outside LOCKED", group);

    assert property (@(posedge clk) disable iff (!rst_n)
        group_align[group].state != ALIGN_LOCKED |->
        group_align[group].start == WINDOW_START_W'(WORD_W) && group_align[group].word_offset == '0)
    else $error("group %0d: window start or word offset outside LOCKED", group);

    cover property (@(posedge clk) disable iff (!rst_n)
        group_locked[group] && group_start[group] > '0 && group_start[group] < WINDOW_START_W'(WORD_W));
    cover property (@(posedge clk) disable iff (!rst_n) group_locked[group] && group_rewind[group]);
  end

  // the new bits of every window are the bits of the aligned words popped in the same or a later
  // cycle: each lane collects the new bits of its windows by aligned offset in the first two
  // undelivered words, and compares the word popped with the bits collected for it
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_window
    logic [        WORD_W-1:0] known_q   [2];
    logic [        WORD_W-1:0] bits_q    [2];
    logic [        WORD_W-1:0] known_now [2];
    logic [        WORD_W-1:0] bits_now  [2];
    logic                      locked_s3;
    logic                      pop_s3;
    logic                      first_s3;
    logic [WINDOW_START_W-1:0] start_s3;
    logic [      OFFSET_W-1:0] offset_s3;

    always_comb begin
      int unsigned place;
      locked_s3 = lane_member[lane] && (group_align[lane_group[lane]].state == ALIGN_LOCKED);
      pop_s3    = locked_s3 && group_align[lane_group[lane]].word_valid;
      first_s3  = group_align[lane_group[lane]].stream_first;
      start_s3  = group_align[lane_group[lane]].start;
      offset_s3 = group_align[lane_group[lane]].word_offset;
      place     = 0;
      for (int word = 0; word < 2; word++) begin
        known_now[word] = (locked_s3 && !first_s3) ? known_q[word] : '0;
        bits_now[word]  = bits_q[word];
      end
      if (locked_s3) begin
        for (int position = 0; position < WORD_W; position++) begin
          if (WINDOW_START_W'(position) >= start_s3) begin
            place                                 = int'(offset_s3) + position - int'(start_s3);
            known_now[place/WORD_W][place%WORD_W] = 1'b1;
            bits_now[place/WORD_W][place%WORD_W]  = lane_window[lane].data[position];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        known_q[0] <= '0;
        known_q[1] <= '0;
      end else if (pop_s3) begin
        known_q[0] <= known_now[1];
        known_q[1] <= '0;
      end else begin
        known_q[0] <= known_now[0];
        known_q[1] <= known_now[1];
      end
    end

    always_ff @(posedge clk) begin
      if (pop_s3) begin
        bits_q[0] <= bits_now[1];
      end else begin
        bits_q[0] <= bits_now[0];
        bits_q[1] <= bits_now[1];
      end
    end

    a_window_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_s3 |-> ((lane_word[lane].data ^ bits_now[0]) & known_now[0]) == '0)
    else
      $error(
          "a_window_bits: assertion failed, lane %0d: aligned word %08h differs from the window bits %08h delivered for it (known %08h)",
          lane,
          lane_word[lane].data,
          bits_now[0],
          known_now[0]
      );

    // every bit of a popped word was delivered in a window, but for the bits before the stream
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_s3 && !lane_word[lane].first |-> known_now[0] == '1)
    else $error("lane %0d: aligned word popped with undelivered bits %08h", lane, ~known_now[0]);

    // a window of a member lane has its group's start, and no bit below it
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_member[lane] |-> lane_window[lane].start == start_s3 &&
        lane_window[lane].first == (first_s3 && locked_s3))
    else
      $error(
          "lane %0d: window start %0d apart from its group's %0d",
          lane,
          lane_window[lane].start,
          start_s3
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_window[lane].data & ~(~WORD_W'(0) << lane_window[lane].start)) == '0)
    else
      $error(
          "lane %0d: window bits %08h below its start %0d",
          lane,
          lane_window[lane].data,
          lane_window[lane].start
      );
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
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_member   (cfg_lane_member_s2),
    .lane_group    (cfg_lane_group_s2),
    .lane_keep     (lane_fifo_keep_s2),
    .lane_level    (fifo_group_level_s2),
    .lane_overflow (fifo_group_overflow_s2),
    .lane_consume  (lane_consume_s2),
    .lane_rewind   (lane_rewind_s2),
    .lane_adjust   (lane_adjust_s2),
    .lane_valid    (ingress_valid_s2),
    .lane_hold     (lane_hold_s2),
    .lane_drop     (fifo_lane_drop_s2),
    .lane_marker   (search_lane_any_s2),
    .lane_hit      (lane_group_hit_s2),
    .lane_start    (lane_fifo_start_s2),
    .group_consume (group_fifo_consume_s2),
    .group_search  (group_lane_search_s2),
    .group_fresh   (group_lane_fresh_s2),
    .group_settle  (group_rank_settle_s2),
    .group_locked  (group_check_locked),
    .group_lost    (group_check_lost),
    .group_pop     (group_shift_valid_s2),
    .group_status  (deskew_regs_status),
    .group_align   (deskew_merge_align_s3),
    .lane_word     (deskew_match_word_s3),
    .group_rewind  (group_fifo_rewind_s2),
    .group_frontier(group_check_frontier),
    .group_offset  (group_check_offset),
    .group_start   (group_window_start_s2),
    .group_first   (group_window_first_s2),
    .lane_window   (deskew_match_window_s3)
);
