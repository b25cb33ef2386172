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
    // the data is never read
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

  localparam int unsigned PAIRS = NUM_LANE_MATCHERS / 2;
  localparam int unsigned SINCE_FIRST_W = 3;
  localparam int unsigned SINCE_FIRST_FULL = 5;
  localparam int unsigned COMPARE_DEPTH = HIT_DEPTH - 1;

  logic [LOAD_STAGE:1] commit_delay;
  logic [NUM_LANE_MATCHERS-1:0] mask_empty;
  logic [PAIRS-1:0] chained;
  int unsigned span[NUM_LANE_MATCHERS];
  logic [COMPARE_DEPTH:1][NUM_LANES-1:0] word_valid_delay;
  logic [COMPARE_DEPTH:1][NUM_LANES-1:0][SINCE_FIRST_W-1:0] since_first_delay;

  function automatic int unsigned effective_length(logic [PATTERN_LEN_W-1:0] length,
                                                   int unsigned shortest);
    int unsigned effective;
    effective = int'(length);
    if (effective < shortest) effective = shortest;
    if (effective > PATTERN_W) effective = PATTERN_W;
    return effective;
  endfunction

  function automatic logic no_compared_bit(logic [PATTERN_W-1:0] mask, int unsigned length);
    for (int j = 0; j < int'(length); j++) begin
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

  // matchers without a compared bit and spans, as loaded; all of them empty after reset
  // a chained pair is empty when neither half has a compared bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_empty <= '1;
      chained    <= '0;
      for (int m = 0; m < NUM_LANE_MATCHERS; m++) span[m] <= PATTERN_W;
    end else if (array_match_load_s5) begin
      for (int p = 0; p < PAIRS; p++) begin
        int unsigned head_length;
        int unsigned tail_length;
        logic        head_empty;
        logic        tail_empty;
        chained[p] <= regs_match_cfg[2*p+1].chain;
        if (regs_match_cfg[2*p+1].chain) begin
          head_length = effective_length(regs_match_cfg[2*p].length, 1);
          mask_empty[2*p] <= 1'b1;
          head_empty = no_compared_bit(regs_match_cfg[2*p].mask, head_length);
          tail_empty = no_compared_bit(regs_match_cfg[2*p+1].mask, PATTERN_W);
          mask_empty[2*p+1] <= head_empty && tail_empty;
          span[2*p]         <= effective_length(regs_match_cfg[2*p].length, PATTERN_MIN_LEN);
          span[2*p+1]       <= PATTERN_W + head_length;
        end else begin
          head_length = effective_length(regs_match_cfg[2*p].length, PATTERN_MIN_LEN);
          tail_length = effective_length(regs_match_cfg[2*p+1].length, PATTERN_MIN_LEN);
          mask_empty[2*p]   <= no_compared_bit(regs_match_cfg[2*p].mask, head_length);
          mask_empty[2*p+1] <= no_compared_bit(regs_match_cfg[2*p+1].mask, tail_length);
          span[2*p]         <= head_length;
          span[2*p+1]       <= tail_length;
        end
      end
    end
  end

  for (genvar m = 0; m < NUM_LANE_MATCHERS; m++) begin : g_matcher
    a_empty_mask_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_empty[m] |=> match_merge_hit_s7[m] == '0);
  end

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    a_chained_head_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        chained[p] |=> match_merge_hit_s7[2*p] == '0);
  end

  // delivered words since the group's first word, counted as the matchers count them and
  // delayed to the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_delay  <= '0;
      since_first_delay <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        word_valid_delay[1][lane] <= deskew_match_word_s3[lane].valid;
        if (deskew_match_word_s3[lane].valid) begin
          if (deskew_match_word_s3[lane].first) begin
            since_first_delay[1][lane] <= SINCE_FIRST_W'(1);
          end else if (since_first_delay[1][lane] != SINCE_FIRST_W'(SINCE_FIRST_FULL)) begin
            since_first_delay[1][lane] <= since_first_delay[1][lane] + SINCE_FIRST_W'(1);
          end
        end
      end
      for (int d = 2; d <= COMPARE_DEPTH; d++) begin
        word_valid_delay[d]  <= word_valid_delay[d-1];
        since_first_delay[d] <= since_first_delay[d-1];
      end
    end
  end

  // a hit needs its whole span, 64 + head length for a chained tail, within delivered words
  for (genvar m = 0; m < NUM_LANES * MATCHERS_PER_LANE; m++) begin : g_reach
    localparam int unsigned LANE = m / MATCHERS_PER_LANE;
    logic [WORD_W-1:0] reach_ok_s7;
    always_ff @(posedge clk) begin
      int unsigned delivered;
      delivered = int'(since_first_delay[COMPARE_DEPTH][LANE]);
      for (int o = 0; o < WORD_W; o++) begin
        reach_ok_s7[o] <= delivered >= SINCE_FIRST_FULL ||
            span[m] + WORD_W <= delivered * WORD_W + o + 1;
      end
    end
    a_hit_within_delivered_words :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid_delay[COMPARE_DEPTH][LANE] |=> (match_merge_hit_s7[m] & ~reach_ok_s7) == '0);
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
