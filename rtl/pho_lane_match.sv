module pho_lane_match
  import pho_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  pho_match_cfg_t    [MATCHERS_PER_LANE-1:0]             regs_match_cfg,
    input  logic                                                  array_match_load_s5,
    input  pho_aligned_word_t                                     array_match_word_s5,
    output logic              [MATCHERS_PER_LANE-1:0][WORD_W-1:0] match_merge_hit_s7
);

  localparam int unsigned HISTORY_WORDS = 3;
  localparam int unsigned HISTORY_W = HISTORY_WORDS * WORD_W;
  localparam int unsigned HISTORY_COUNT_W = 2;
  localparam logic [HISTORY_COUNT_W-1:0] HISTORY_FULL = HISTORY_COUNT_W'(HISTORY_WORDS);

  // pattern and mask sit at the top of the 64-bit field, so bit 63 meets the window end
  typedef struct packed {
    logic [PATTERN_W-1:0]     pattern;
    logic [PATTERN_W-1:0]     mask;
    logic [PATTERN_LEN_W-1:0] length;
    logic                     not_equal;
    logic                     live;
  } active_cfg_t;

  function automatic active_cfg_t end_align(pho_match_cfg_t cfg);
    active_cfg_t                     result;
    logic        [PATTERN_LEN_W-1:0] length;
    logic        [PATTERN_LEN_W-1:0] shift;
    logic        [    PATTERN_W-1:0] in_length;
    if (cfg.length < PATTERN_LEN_W'(PATTERN_MIN_LEN)) begin
      length = PATTERN_LEN_W'(PATTERN_MIN_LEN);
    end else if (cfg.length > PATTERN_LEN_W'(PATTERN_W)) begin
      length = PATTERN_LEN_W'(PATTERN_W);
    end else begin
      length = cfg.length;
    end
    shift            = PATTERN_LEN_W'(PATTERN_W) - length;
    result.pattern   = cfg.pattern << shift;
    result.mask      = cfg.mask << shift;
    result.length    = length;
    result.not_equal = cfg.not_equal;
    // a matcher without a compared bit never hits in either mode, so an unset matcher stays quiet
    // the check sits beside the shifter, not behind it, to keep the load path short
    for (int j = 0; j < PATTERN_W; j++) begin
      in_length[j] = j < PATTERN_MIN_LEN || PATTERN_LEN_W'(j) < cfg.length;
    end
    result.live = |(cfg.mask & in_length);
    return result;
  endfunction

  active_cfg_t [MATCHERS_PER_LANE-1:0]             active_cfg;

  logic        [        HISTORY_W-1:0]             history_s6;
  logic        [  HISTORY_COUNT_W-1:0]             history_count_s6;
  logic                                            word_valid_s6;
  logic                                            word_valid_s7;
  logic        [MATCHERS_PER_LANE-1:0][WORD_W-1:0] hit_s6;

  // active setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_cfg <= '0;
    end else if (array_match_load_s5) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        active_cfg[m] <= end_align(regs_match_cfg[m]);
      end
    end
  end

  // three-word history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_s6       <= '0;
      history_count_s6 <= '0;
    end else if (array_match_word_s5.valid) begin
      history_s6 <= {array_match_word_s5.data, history_s6[HISTORY_W-1:WORD_W]};
      if (array_match_word_s5.first) begin
        history_count_s6 <= HISTORY_COUNT_W'(1);
      end else if (history_count_s6 != HISTORY_FULL) begin
        history_count_s6 <= history_count_s6 + HISTORY_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s6 <= 1'b0;
      word_valid_s7 <= 1'b0;
    end else begin
      word_valid_s6 <= array_match_word_s5.valid;
      word_valid_s7 <= word_valid_s6;
    end
  end

  // compare at every end offset
  always_comb begin
    for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
      for (int o = 0; o < WORD_W; o++) begin
        logic [PATTERN_W-1:0] window;
        logic                 differ;
        logic                 reach_one;
        logic                 reach_two;
        logic                 history_ok;
        window = history_s6[2*WORD_W+o-:PATTERN_W];
        differ = |((window ^ active_cfg[m].pattern) & active_cfg[m].mask);
        reach_one = active_cfg[m].length > PATTERN_LEN_W'(o + 1);
        reach_two = active_cfg[m].length > PATTERN_LEN_W'(o + WORD_W + 1);
        history_ok = history_count_s6 == HISTORY_FULL || !reach_one ||
            (history_count_s6 == HISTORY_COUNT_W'(2) && !reach_two);
        hit_s6[m][o] = word_valid_s6 && history_ok && active_cfg[m].live &&
            (differ == active_cfg[m].not_equal);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_merge_hit_s7 <= '0;
    end else if (word_valid_s6 || word_valid_s7) begin
      match_merge_hit_s7 <= hit_s6;
    end
  end

endmodule
