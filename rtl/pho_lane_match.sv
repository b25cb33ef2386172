module pho_lane_match
  import pho_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  pho_match_cfg_t    [MATCHERS_PER_LANE-1:0]             regs_match_cfg,
    input  logic                                                  array_match_decode_s4,
    input  logic                                                  array_match_load_s5,
    input  pho_aligned_word_t                                     array_match_word_s5,
    output logic              [MATCHERS_PER_LANE-1:0][WORD_W-1:0] match_merge_hit_s7
);

  localparam int unsigned HISTORY_WORDS = 3;
  localparam int unsigned HISTORY_W = HISTORY_WORDS * WORD_W;
  localparam int unsigned HISTORY_COUNT_W = 2;
  localparam logic [HISTORY_COUNT_W-1:0] HISTORY_FULL = HISTORY_COUNT_W'(HISTORY_WORDS);
  localparam int unsigned SHIFT_W = $clog2(PATTERN_W);

  // pattern and mask sit at the top of the 64-bit field, so bit 63 meets the window end
  typedef struct packed {
    logic [PATTERN_W-1:0]     pattern;
    logic [PATTERN_W-1:0]     mask;
    logic [PATTERN_LEN_W-1:0] length;
    logic                     not_equal;
  } active_cfg_t;

  typedef struct packed {
    logic [PATTERN_LEN_W-1:0] length;
    logic [SHIFT_W-1:0]       shift;
    logic                     live;
  } decoded_cfg_t;

  function automatic decoded_cfg_t decode(logic [PATTERN_W-1:0] mask,
                                          logic [PATTERN_LEN_W-1:0] length);
    decoded_cfg_t                 result;
    logic         [PATTERN_W-1:0] in_length;
    if (length < PATTERN_LEN_W'(PATTERN_MIN_LEN)) begin
      result.length = PATTERN_LEN_W'(PATTERN_MIN_LEN);
    end else if (length > PATTERN_LEN_W'(PATTERN_W)) begin
      result.length = PATTERN_LEN_W'(PATTERN_W);
    end else begin
      result.length = length;
    end
    result.shift = SHIFT_W'(PATTERN_LEN_W'(PATTERN_W) - result.length);
    // a matcher without a compared bit never hits in either mode, so an unset matcher stays quiet
    for (int j = 0; j < PATTERN_W; j++) begin
      in_length[j] = j < PATTERN_MIN_LEN || PATTERN_LEN_W'(j) < length;
    end
    result.live = |(mask & in_length);
    return result;
  endfunction

  decoded_cfg_t [MATCHERS_PER_LANE-1:0]             decoded_cfg;
  active_cfg_t  [MATCHERS_PER_LANE-1:0]             active_cfg;
  logic         [MATCHERS_PER_LANE-1:0]             active_live;

  logic         [        HISTORY_W-1:0]             history_s6;
  logic         [  HISTORY_COUNT_W-1:0]             history_count_s6;
  logic                                             word_valid_s6;
  logic                                             word_valid_s7;
  logic         [MATCHERS_PER_LANE-1:0][WORD_W-1:0] hit_s6;

  // length and empty-mask decode, one cycle ahead of the load, which alone reads it
  // the register file holds the shadow setup while a commit is in flight, so the decode and the
  // load below see the same value
  always_ff @(posedge clk) begin
    if (array_match_decode_s4) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        decoded_cfg[m] <= decode(regs_match_cfg[m].mask, regs_match_cfg[m].length);
      end
    end
  end

  // active setup, of which only live takes a reset because no hit is formed while it is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_live <= '0;
    end else if (array_match_load_s5) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        active_live[m] <= decoded_cfg[m].live;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (array_match_load_s5) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        active_cfg[m].pattern   <= regs_match_cfg[m].pattern << decoded_cfg[m].shift;
        active_cfg[m].mask      <= regs_match_cfg[m].mask << decoded_cfg[m].shift;
        active_cfg[m].length    <= decoded_cfg[m].length;
        active_cfg[m].not_equal <= regs_match_cfg[m].not_equal;
      end
    end
  end

  // three-word history, whose count keeps unfilled words out of every compare
  always_ff @(posedge clk) begin
    if (array_match_word_s5.valid) begin
      history_s6 <= {array_match_word_s5.data, history_s6[HISTORY_W-1:WORD_W]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_count_s6 <= '0;
    end else if (array_match_word_s5.valid) begin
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
        hit_s6[m][o] = word_valid_s6 && history_ok && active_live[m] &&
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
