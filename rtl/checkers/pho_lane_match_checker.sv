module pho_lane_match_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    // setups of lanes past NUM_LANES are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_match_cfg_t    [NUM_LANE_MATCHERS-1:0]             regs_match_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  regs_match_commit_s0,
    // only the valid bits are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_aligned_word_t [        NUM_LANES-1:0]             deskew_match_word_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] match_merge_hit_s7,
    input logic                                                  array_match_load_s5
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned HIT_DEPTH = STAGE_LANE_HIT - STAGE_ALIGNED;
  localparam int unsigned LOAD_STAGE = STAGE_LANE_HIT - 2;

  logic [         LOAD_STAGE:1] commit_delay;
  logic [NUM_LANE_MATCHERS-1:0] mask_empty;

  function automatic logic no_compared_bit(logic [PATTERN_W-1:0] mask,
                                           logic [PATTERN_LEN_W-1:0] length);
    int unsigned effective;
    effective = int'(length);
    if (effective < PATTERN_MIN_LEN) effective = PATTERN_MIN_LEN;
    if (effective > PATTERN_W) effective = PATTERN_W;
    for (int j = 0; j < int'(effective); j++) begin
      if (mask[j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // commit pulses as they must reach the matchers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_delay <= '0;
    end else begin
      commit_delay <= {commit_delay[LOAD_STAGE-1:1], regs_match_commit_s0};
    end
  end

  a_one_load_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_match_load_s5 == commit_delay[LOAD_STAGE]);

  // the matchers decode the setup one cycle before they load it
  a_setup_stable_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) array_match_load_s5 |-> $stable(
      regs_match_cfg[NUM_LANES*MATCHERS_PER_LANE-1:0]
  ));

  // matchers without a compared bit, as loaded; all of them after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_empty <= '1;
    end else if (array_match_load_s5) begin
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) begin
        mask_empty[m] <= no_compared_bit(regs_match_cfg[m].mask, regs_match_cfg[m].length);
      end
    end
  end

  for (genvar m = 0; m < NUM_LANE_MATCHERS; m++) begin : g_matcher
    a_empty_mask_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_empty[m] |=> match_merge_hit_s7[m] == '0);
  end

  // hits only on delivered words
  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_lane
    localparam int unsigned FIRST = lane * MATCHERS_PER_LANE;
    if (lane < NUM_LANES) begin : g_used
      a_no_hit_without_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          !deskew_match_word_s3[lane].valid |-> ##HIT_DEPTH
          match_merge_hit_s7[FIRST+:MATCHERS_PER_LANE] == '0);
    end else begin : g_unused
      a_no_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          match_merge_hit_s7[FIRST+:MATCHERS_PER_LANE] == '0);
    end
  end

endmodule

bind pho_lane_match_array pho_lane_match_checker #(
    .NUM_LANES(NUM_LANES)
) u_lane_match_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_match_cfg      (regs_match_cfg),
    .regs_match_commit_s0(regs_match_commit_s0),
    .deskew_match_word_s3(deskew_match_word_s3),
    .match_merge_hit_s7  (match_merge_hit_s7),
    .array_match_load_s5 (commit_s5)
);
