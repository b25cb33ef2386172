module pho_lane_match_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    // setups of lanes past NUM_LANES are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_match_cfg_t   [NUM_LANE_MATCHERS-1:0]             regs_match_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 regs_match_commit_s0,
    // the data is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_lane_window_t [        NUM_LANES-1:0]             deskew_match_window_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] match_merge_hit_s7,
    input logic                                                 array_match_load_s5
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned HIT_DEPTH = STAGE_LANE_HIT - STAGE_ALIGNED;
  localparam int unsigned LOAD_STAGE = STAGE_LANE_HIT - 2;

  localparam int unsigned PAIRS = NUM_LANE_MATCHERS / 2;
  localparam int unsigned FILLED_FULL = 5 * WORD_W;
  localparam int unsigned COMPARE_DEPTH = HIT_DEPTH - 1;

  logic [LOAD_STAGE:1] commit_delay;
  logic [NUM_LANE_MATCHERS-1:0] mask_empty;
  logic [PAIRS-1:0] chained;
  int unsigned span[NUM_LANE_MATCHERS];
  int unsigned filled[NUM_LANES];
  int unsigned filled_delay[COMPARE_DEPTH:1][NUM_LANES];
  logic [HIT_DEPTH:1][NUM_LANES-1:0][WINDOW_START_W-1:0] start_delay;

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

  // bits since the stream's first bit, counted from the windows and delayed to the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        filled[lane] <= 0;
        for (int d = 1; d <= COMPARE_DEPTH; d++) filled_delay[d][lane] <= 0;
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int unsigned count;
        count = deskew_match_window_s3[lane].first ? 0 : filled[lane];
        if (deskew_match_window_s3[lane].start <= WINDOW_START_W'(WORD_W)) begin
          count += WORD_W - int'(deskew_match_window_s3[lane].start);
        end
        if (count > FILLED_FULL) count = FILLED_FULL;
        filled[lane]          <= count;
        filled_delay[1][lane] <= count;
        for (int d = 2; d <= COMPARE_DEPTH; d++) filled_delay[d][lane] <= filled_delay[d-1][lane];
      end
    end
  end

  // a hit needs its whole span, 64 + head length for a chained tail, within the stream
  for (genvar m = 0; m < NUM_LANES * MATCHERS_PER_LANE; m++) begin : g_reach
    localparam int unsigned LANE = m / MATCHERS_PER_LANE;
    logic [WORD_W-1:0] reach_ok_s7;
    always_ff @(posedge clk) begin
      for (int o = 0; o < WORD_W; o++) begin
        reach_ok_s7[o] <= span[m] + WORD_W - 1 - o <= filled_delay[COMPARE_DEPTH][LANE];
      end
    end
    a_hit_within_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        (match_merge_hit_s7[m] & ~reach_ok_s7) == '0);
  end

  // the matchers step their history by 32 - start, so a start above 32 would corrupt it
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_start
    a_start_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        deskew_match_window_s3[lane].start <= WINDOW_START_W'(WORD_W));
  end

  // starts of the windows that reach the hit register now, with no new bit after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay <= {HIT_DEPTH * NUM_LANES{WINDOW_START_W'(WORD_W)}};
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        start_delay[1][lane] <= deskew_match_window_s3[lane].start;
      end
      for (int d = 2; d <= HIT_DEPTH; d++) start_delay[d] <= start_delay[d-1];
    end
  end

  // hits only at new positions, so none in a gap
  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_lane
    localparam int unsigned FIRST = lane * MATCHERS_PER_LANE;
    if (lane < NUM_LANES) begin : g_used
      logic [WORD_W-1:0] old_position;
      always_comb begin
        for (int o = 0; o < WORD_W; o++) begin
          old_position[o] = WINDOW_START_W'(o) < start_delay[HIT_DEPTH][lane];
        end
      end
      for (genvar k = 0; k < MATCHERS_PER_LANE; k++) begin : g_matcher
        a_no_hit_below_start :
        assert property (@(posedge clk) disable iff (!rst_n)
            (match_merge_hit_s7[FIRST+k] & old_position) == '0);
      end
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
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_match_cfg        (regs_match_cfg),
    .regs_match_commit_s0  (regs_match_commit_s0),
    .deskew_match_window_s3(deskew_match_window_s3),
    .match_merge_hit_s7    (match_merge_hit_s7),
    .array_match_load_s5   (commit_s5)
);
