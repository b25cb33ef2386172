module pho_event_merge_formal
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input pho_group_cfg_t   [        NUM_GROUPS-1:0]              regs_merge_group_cfg,
    input pho_ctrl_t                                              regs_merge_ctrl_s0,
    input logic                                                   regs_merge_clear_hits,
    input logic                                                   regs_merge_clear_suppressed,
    input pho_group_align_t [        NUM_GROUPS-1:0]              deskew_merge_align_s3,
    input logic             [         NUM_LANES-1:0][ WORD_W-1:0] deskew_merge_error_s4,
    input logic             [ NUM_LANE_MATCHERS-1:0][ WORD_W-1:0] match_merge_hit_s7,
    input pho_group_hit_t   [NUM_GROUP_MATCHERS-1:0]              group_merge_hit_s6,
    input pho_dict_hit_t    [    NUM_DICT_PORTS-1:0]              dict_merge_hit_s7,
    input logic             [       GROUP_IDX_W-1:0]              dict_merge_group_s7,
    input logic             [         NUM_XTRIG-1:0]              io_merge_xtrig_s0
);

  localparam int unsigned XTRIG_DEPTH = STAGE_EVENTS - STAGE_INGRESS;
  localparam int unsigned LOST_DEPTH = STAGE_EVENTS - STAGE_ALIGNED;
  localparam int unsigned ERROR_DEPTH = LOST_DEPTH - 1;

  pho_events_t                                                merge_seq_events_s8;
  logic        [ NUM_LANE_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_hit_count;
  logic        [NUM_GROUP_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_group_hit_count;
  logic        [    NUM_DICT_PORTS-1:0][COUNTER_W-1:0] merge_regs_dict_hit_count;
  logic        [        NUM_GROUPS-1:0][COUNTER_W-1:0] merge_regs_suppressed_count;

  pho_event_merge #(
      .NUM_LANES(NUM_LANES)
  ) u_merge (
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
      .merge_regs_suppressed_count(merge_regs_suppressed_count)
  );

  // reset in the first cycle only, and a group setup that holds, as it does while a group runs
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  assume property (@(posedge clk) !started_q || regs_merge_group_cfg == $past(
      regs_merge_group_cfg
  ));

  // an enable that would overlap an enabled group is refused, so no lane is in two groups
  always_comb begin
    if (rst_n) begin
      for (int lane = 0; lane < MAX_LANES; lane++) begin
        int covering;
        covering = 0;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (deskew_merge_align_s3[g].state != ALIGN_DISABLED &&
              lane >= int'(regs_merge_group_cfg[g].first_lane) &&
              lane < int'(regs_merge_group_cfg[g].first_lane) +
                     int'(regs_merge_group_cfg[g].lane_count)) begin
            covering++;
          end
        end
        assume (covering <= 1);
      end
    end
  end

  // inputs of each stage carried to the events stage
  logic [NUM_LANES-1:0] lane_lost_s3;
  logic [NUM_GROUPS-1:0] word_valid_s3;
  logic [NUM_GROUPS-1:0][WINDOW_START_W-1:0] start_s3;
  logic [XTRIG_DEPTH-1:0][NUM_XTRIG-1:0] xtrig_delay_q;
  logic [LOST_DEPTH-1:0][NUM_LANES-1:0] lost_delay_q;
  logic [LOST_DEPTH-1:0][NUM_GROUPS-1:0] word_valid_delay_q;
  logic [LOST_DEPTH-1:0][NUM_GROUPS-1:0][WINDOW_START_W-1:0] start_delay_q;
  logic [NUM_LANES*MATCHERS_PER_LANE-1:0][WORD_W-1:0] hit_s8_q;
  logic [ERROR_DEPTH-1:0][NUM_LANES-1:0][WORD_W-1:0] error_delay_q;
  logic [XTRIG_DEPTH:0] warm_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_lost_s3[lane] = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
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
      start_s3[g] = deskew_merge_align_s3[g].state == ALIGN_LOCKED ?
          deskew_merge_align_s3[g].start : WINDOW_START_W'(WORD_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xtrig_delay_q      <= '0;
      lost_delay_q       <= '0;
      word_valid_delay_q <= '0;
      start_delay_q      <= '0;
      hit_s8_q           <= '0;
      error_delay_q      <= '0;
      warm_q             <= '0;
    end else begin
      xtrig_delay_q      <= {xtrig_delay_q[XTRIG_DEPTH-2:0], io_merge_xtrig_s0};
      lost_delay_q       <= {lost_delay_q[LOST_DEPTH-2:0], lane_lost_s3};
      word_valid_delay_q <= {word_valid_delay_q[LOST_DEPTH-2:0], word_valid_s3};
      start_delay_q      <= {start_delay_q[LOST_DEPTH-2:0], start_s3};
      hit_s8_q           <= match_merge_hit_s7[NUM_LANES*MATCHERS_PER_LANE-1:0];
      error_delay_q      <= {error_delay_q[ERROR_DEPTH-2:0], deskew_merge_error_s4};
      warm_q             <= {warm_q[XTRIG_DEPTH-1:0], 1'b1};
    end
  end

  // every event reaches stage 8 a fixed number of cycles after its own stage, once the stages
  // have filled after reset
  always_comb begin
    if (rst_n && warm_q[XTRIG_DEPTH]) begin
      a_xtrig_latency : assert (merge_seq_events_s8.xtrig == xtrig_delay_q[XTRIG_DEPTH-1]);
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    always_comb begin
      if (rst_n && warm_q[XTRIG_DEPTH]) begin
        a_word_delivered_latency :
        assert (merge_seq_events_s8.position[g].word_delivered ==
                word_valid_delay_q[LOST_DEPTH-1][g]);
        a_start_latency :
        assert (merge_seq_events_s8.position[g].start == start_delay_q[LOST_DEPTH-1][g]);
      end
    end
  end

  for (genvar m = 0; m < NUM_LANES * MATCHERS_PER_LANE; m++) begin : g_matcher
    always_comb begin
      if (rst_n && warm_q[XTRIG_DEPTH]) begin
        a_lane_hit_latency :
        assert (merge_seq_events_s8.lane_hit[m] ==
                (lost_delay_q[LOST_DEPTH-1][m/MATCHERS_PER_LANE] ? '0 : hit_s8_q[m]));
      end
    end
  end

  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_error
    always_comb begin
      if (rst_n && warm_q[XTRIG_DEPTH]) begin
        if (lane < NUM_LANES) begin
          a_prbs_error_latency :
          assert (merge_seq_events_s8.prbs_error[lane] ==
                  (lost_delay_q[LOST_DEPTH-1][lane] ? '0 : error_delay_q[ERROR_DEPTH-1][lane]));
        end else begin
          a_prbs_error_unused : assert (merge_seq_events_s8.prbs_error[lane] == '0);
        end
      end
    end
  end

endmodule
