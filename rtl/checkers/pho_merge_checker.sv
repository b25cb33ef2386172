module pho_merge_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the lane range is used here
    input pho_group_cfg_t   [        NUM_GROUPS-1:0]                regs_merge_group_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // only the arm requests are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_ctrl_t                                                regs_merge_ctrl_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                     regs_merge_clear_hits,
    input logic                                                     regs_merge_clear_suppressed,
    input pho_group_align_t [        NUM_GROUPS-1:0]                deskew_merge_align_s3,
    input logic             [         NUM_LANES-1:0][   WORD_W-1:0] deskew_merge_error_s4,
    // hits of lanes past NUM_LANES are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             [ NUM_LANE_MATCHERS-1:0][   WORD_W-1:0] match_merge_hit_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input pho_group_hit_t   [NUM_GROUP_MATCHERS-1:0]                group_merge_hit_s6,
    input pho_dict_hit_t    [    NUM_DICT_PORTS-1:0]                dict_merge_hit_s7,
    input logic             [       GROUP_IDX_W-1:0]                dict_merge_group_s7,
    input logic             [         NUM_XTRIG-1:0]                io_merge_xtrig_s0,
    input pho_events_t                                              merge_seq_events_s8,
    input logic             [ NUM_LANE_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_hit_count,
    input logic             [NUM_GROUP_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_group_hit_count,
    input logic             [    NUM_DICT_PORTS-1:0][COUNTER_W-1:0] merge_regs_dict_hit_count,
    input logic             [        NUM_GROUPS-1:0][COUNTER_W-1:0] merge_regs_suppressed_count,
    input logic             [        NUM_GROUPS-1:0][MAX_LANES-1:0] lane_member_s4
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned WARM_CYCLES = STAGE_EVENTS + 1;
  localparam int unsigned WARM_W = 4;
  localparam int unsigned LOST_DEPTH = STAGE_EVENTS - STAGE_ALIGNED;
  localparam int unsigned ERROR_DEPTH = LOST_DEPTH - 1;
  localparam int unsigned ANCHOR_DEPTH = STAGE_ALIGNED - STAGE_INGRESS;
  localparam int unsigned GROUP_HIT_DEPTH = STAGE_EVENTS - STAGE_GROUP_HIT;

  logic           [         WARM_W-1:0]                         warm_count;
  logic                                                         warm;
  logic           [      MAX_LANES-1:0]                         lane_lost_s3;
  logic           [     NUM_GROUPS-1:0]                         word_valid_s3;
  logic           [     NUM_GROUPS-1:0][    WINDOW_START_W-1:0] start_s3;
  logic           [     NUM_GROUPS-1:0][          OFFSET_W-1:0] phase_s3;
  logic           [     NUM_GROUPS-1:0][       TIMESTAMP_W-1:0] base_ui_s3;
  logic           [     NUM_GROUPS-1:0][       TIMESTAMP_W-1:0] anchor_ui;
  logic           [   ANCHOR_DEPTH-1:0]                         anchor_load;
  logic           [      MAX_LANES-1:0][        NUM_GROUPS-1:0] lane_groups;
  logic           [     NUM_GROUPS-1:0]                         lost_s3;

  // group state, group matcher hits and the dictionary group, each of the cycle that reaches
  // the events register now
  logic           [     LOST_DEPTH-1:0][        NUM_GROUPS-1:0] lost_delay;
  pho_group_hit_t [GROUP_HIT_DEPTH-1:0][NUM_GROUP_MATCHERS-1:0] group_hit_delay;
  pho_dict_hit_t  [ NUM_DICT_PORTS-1:0]                         dict_hit_s8;
  logic           [    GROUP_IDX_W-1:0]                         dict_group_s8;

  always_ff @(posedge clk) begin
    lost_delay      <= {lost_delay[LOST_DEPTH-2:0], lost_s3};
    group_hit_delay <= {group_hit_delay[GROUP_HIT_DEPTH-2:0], group_merge_hit_s6};
    dict_hit_s8     <= dict_merge_hit_s7;
    dict_group_s8   <= dict_merge_group_s7;
  end

  // $past is only meaningful once the delay line has filled after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count <= '0;
    end else if (!warm) begin
      warm_count <= warm_count + WARM_W'(1);
    end
  end

  assign warm = warm_count >= WARM_W'(WARM_CYCLES);

  always_comb begin
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      lane_lost_s3[lane] = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lane_groups[lane][g] = lane_member_s4[g][lane];
        if (deskew_merge_align_s3[g].state != ALIGN_DISABLED &&
            lane >= int'(regs_merge_group_cfg[g].first_lane) &&
            lane < int'(regs_merge_group_cfg[g].first_lane) +
                   int'(regs_merge_group_cfg[g].lane_count)) begin
          lane_lost_s3[lane] = lane_lost_s3[lane] || deskew_merge_align_s3[g].lost;
        end
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      word_valid_s3[g] = deskew_merge_align_s3[g].word_valid;
      lost_s3[g] = deskew_merge_align_s3[g].lost;
      phase_s3[g] = deskew_merge_align_s3[g].phase;
      start_s3[g]      = deskew_merge_align_s3[g].state == ALIGN_LOCKED ?
          deskew_merge_align_s3[g].start : WINDOW_START_W'(WORD_W);
      base_ui_s3[g]    = deskew_merge_align_s3[g].frontier_ui - (anchor_load[ANCHOR_DEPTH-1] ?
          deskew_merge_align_s3[g].first_lane_ui : anchor_ui[g]);
    end
  end

  // anchor of each group, the first-lane count of the arm reference cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_load <= '0;
      anchor_ui   <= '0;
    end else begin
      anchor_load <= {
        anchor_load[ANCHOR_DEPTH-2:0],
        regs_merge_ctrl_s0.arm ||
            (regs_merge_ctrl_s0.rearm && regs_merge_ctrl_s0.armed && !regs_merge_ctrl_s0.segmented)
      };
      if (anchor_load[ANCHOR_DEPTH-1]) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          anchor_ui[g] <= deskew_merge_align_s3[g].first_lane_ui;
        end
      end
    end
  end

  // groups never share a lane
  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_member
    a_one_group :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_groups[lane]));
  end

  // suppression and lane hit depth
  for (genvar m = 0; m < NUM_LANE_MATCHERS; m++) begin : g_matcher
    localparam int unsigned LANE = m / MATCHERS_PER_LANE;
    if (LANE < NUM_LANES) begin : g_used
      a_lane_hit :
      assert property (@(posedge clk) disable iff (!rst_n) warm |->
          merge_seq_events_s8.lane_hit[m] ==
          ($past(
          lane_lost_s3[LANE], STAGE_EVENTS - STAGE_ALIGNED
      ) ? '0 : $past(
          match_merge_hit_s7[m], STAGE_EVENTS - STAGE_LANE_HIT
      )));
    end else begin : g_unused
      a_no_lane_hit :
      assert property (@(posedge clk) disable iff (!rst_n) merge_seq_events_s8.lane_hit[m] == '0);
    end

    a_hit_count_monotone :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_merge_clear_hits |=>
        merge_regs_hit_count[m] >= $past(
        merge_regs_hit_count[m]
    ));
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_suppressed_count_monotone :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_merge_clear_suppressed |=>
        merge_regs_suppressed_count[g] >= $past(
        merge_regs_suppressed_count[g]
    ));
  end

  // delay-line depths
  a_xtrig_depth :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> merge_seq_events_s8.xtrig == $past(
      io_merge_xtrig_s0, STAGE_EVENTS - STAGE_INGRESS
  ));

  // error windows take the lane hits' suppression and reach the events stage from stage 4
  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_error
    if (lane < NUM_LANES) begin : g_used
      a_prbs_error :
      assert property (@(posedge clk) disable iff (!rst_n) warm |->
          merge_seq_events_s8.prbs_error[lane] ==
          ($past(
          lane_lost_s3[lane], STAGE_EVENTS - STAGE_ALIGNED
      ) ? '0 : $past(
          deskew_merge_error_s4[lane], ERROR_DEPTH
      )));
    end else begin : g_unused
      a_no_prbs_error :
      assert property (@(posedge clk) disable iff (!rst_n) merge_seq_events_s8.prbs_error[lane] == '0);
    end
  end

  // group matcher hits are removed while their bound group is lost
  for (genvar m = 0; m < NUM_GROUP_MATCHERS; m++) begin : g_group_matcher
    /* verilator lint_off UNUSEDSIGNAL */
    // byte hits go to the counters, which the bench checks
    pho_group_hit_t delayed;
    /* verilator lint_on UNUSEDSIGNAL */
    assign delayed = group_hit_delay[GROUP_HIT_DEPTH-1][m];

    a_group_hit :
    assert property (@(posedge clk) disable iff (!rst_n) warm |->
        merge_seq_events_s8.group_hit[m] ==
        (lost_delay[LOST_DEPTH-1][delayed.group] ? '0 : delayed.hit));

    a_group_hit_count_monotone :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_merge_clear_hits |=>
        merge_regs_group_hit_count[m] >= $past(
        merge_regs_group_hit_count[m]
    ));
  end

  // dictionary hits are removed while the searched group is lost
  a_dict_hit :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      merge_seq_events_s8.dict_hit == (lost_delay[LOST_DEPTH-1][dict_group_s8] ? '0 : dict_hit_s8));

  for (genvar p = 0; p < NUM_DICT_PORTS; p++) begin : g_dict_port
    a_dict_hit_count_monotone :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_merge_clear_hits |=>
        merge_regs_dict_hit_count[p] >= $past(
        merge_regs_dict_hit_count[p]
    ));

    a_dict_hit_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_merge_clear_hits |=>
        {1'b0, merge_regs_dict_hit_count[p]} <= {1'b0, $past(
        merge_regs_dict_hit_count[p]
    )} + (COUNTER_W + 1)'(1));
  end

  // positions, starts, phases and word flags are delayed unchanged, with no new bit outside LOCKED
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_position
    a_word_delivered_depth :
    assert property (@(posedge clk) disable iff (!rst_n) warm |->
        merge_seq_events_s8.position[g].word_delivered == $past(
        word_valid_s3[g], LOST_DEPTH
    ));

    a_start_depth :
    assert property (@(posedge clk) disable iff (!rst_n) warm |->
        merge_seq_events_s8.position[g].start == $past(
        start_s3[g], LOST_DEPTH
    ));

    a_phase_depth :
    assert property (@(posedge clk) disable iff (!rst_n) warm |->
        merge_seq_events_s8.position[g].phase == $past(
        phase_s3[g], LOST_DEPTH
    ));

    a_base_depth :
    assert property (@(posedge clk) disable iff (!rst_n) warm |->
        merge_seq_events_s8.position[g].base_ui == $past(
        base_ui_s3[g], LOST_DEPTH
    ));
  end

endmodule

bind pho_event_merge pho_merge_checker #(
    .NUM_LANES(NUM_LANES)
) u_merge_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .regs_merge_group_cfg       (regs_merge_group_cfg),
    .regs_merge_ctrl_s0         (regs_merge_ctrl_s0),
    .regs_merge_clear_hits      (regs_merge_clear_hits),
    .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
    .deskew_merge_align_s3      (deskew_merge_align_s3),
    .deskew_merge_error_s4      (deskew_merge_error_s4),
    .match_merge_hit_s7         (match_merge_hit_s7),
    .group_merge_hit_s6         (group_merge_hit_s6),
    .dict_merge_hit_s7          (dict_merge_hit_s7),
    .dict_merge_group_s7        (dict_merge_group_s7),
    .io_merge_xtrig_s0          (io_merge_xtrig_s0),
    .merge_seq_events_s8        (merge_seq_events_s8),
    .merge_regs_hit_count       (merge_regs_hit_count),
    .merge_regs_group_hit_count (merge_regs_group_hit_count),
    .merge_regs_dict_hit_count  (merge_regs_dict_hit_count),
    .merge_regs_suppressed_count(merge_regs_suppressed_count),
    .lane_member_s4             (lane_member_s4)
);
