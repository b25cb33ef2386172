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

  localparam int unsigned PAIRS_PER_LANE = MATCHERS_PER_LANE / 2;
  localparam int unsigned HISTORY_WORDS = 5;
  localparam int unsigned HISTORY_W = HISTORY_WORDS * WORD_W;
  localparam int unsigned HISTORY_COUNT_W = $clog2(HISTORY_WORDS + 1);
  localparam logic [HISTORY_COUNT_W-1:0] HISTORY_FULL = HISTORY_COUNT_W'(HISTORY_WORDS);
  localparam int unsigned SHIFT_W = $clog2(PATTERN_W);
  localparam int unsigned NEWEST_END = (HISTORY_WORDS - 1) * WORD_W;
  localparam int unsigned HEAD_END = NEWEST_END - PATTERN_W;
  localparam int unsigned SOURCE_W = PATTERN_W + WORD_W;

  // pattern and mask sit at the top of the 64-bit field, so bit 63 meets the window end
  typedef struct packed {
    logic [PATTERN_W-1:0]   pattern;
    logic [PATTERN_W-1:0]   mask;
    logic [PAIR_SPAN_W-1:0] span;
    logic                   not_equal;
  } active_cfg_t;

  typedef struct packed {
    logic [PAIR_SPAN_W-1:0] span;
    logic [SHIFT_W-1:0]     shift;
    logic                   live;
  } decoded_cfg_t;

  function automatic decoded_cfg_t decode(logic [PATTERN_W-1:0] mask,
                                          logic [PATTERN_LEN_W-1:0] length, logic chained_head,
                                          logic chained_tail);
    decoded_cfg_t                     result;
    logic         [PATTERN_LEN_W-1:0] shortest;
    logic         [PATTERN_LEN_W-1:0] effective;
    logic         [    PATTERN_W-1:0] in_length;
    // a chained head has no 8-bit floor, and a chained tail always takes the whole field
    shortest = chained_head ? PATTERN_LEN_W'(1) : PATTERN_LEN_W'(PATTERN_MIN_LEN);
    if (chained_tail || length > PATTERN_LEN_W'(PATTERN_W)) begin
      effective = PATTERN_LEN_W'(PATTERN_W);
    end else if (length < shortest) begin
      effective = shortest;
    end else begin
      effective = length;
    end
    result.span  = PAIR_SPAN_W'(effective);
    result.shift = SHIFT_W'(PATTERN_LEN_W'(PATTERN_W) - effective);
    // a matcher without a compared bit never hits in either mode, so an unset matcher stays quiet
    // the bits within the length come from the field itself, which keeps the clamp off this path
    for (int j = 0; j < PATTERN_W; j++) begin
      in_length[j] = chained_tail || PATTERN_LEN_W'(j) < shortest || PATTERN_LEN_W'(j) < length;
    end
    result.live = |(mask & in_length);
    return result;
  endfunction

  decoded_cfg_t [MATCHERS_PER_LANE-1:0]               decoded_cfg;
  logic         [   PAIRS_PER_LANE-1:0]               decoded_chained;
  active_cfg_t  [MATCHERS_PER_LANE-1:0]               active_cfg;
  logic         [MATCHERS_PER_LANE-1:0]               active_live;
  logic         [   PAIRS_PER_LANE-1:0]               active_chained;

  logic         [        HISTORY_W-1:0]               history_s6;
  logic         [  HISTORY_COUNT_W-1:0]               history_count_s6;
  logic                                               word_valid_s6;
  logic                                               word_valid_s7;
  logic         [        HISTORY_W-1:0]               history_next_s5;
  logic         [   PAIRS_PER_LANE-1:0][SOURCE_W-1:0] head_source_s6;
  logic         [MATCHERS_PER_LANE-1:0][  WORD_W-1:0] differ_s6;
  logic         [MATCHERS_PER_LANE-1:0][  WORD_W-1:0] hit_s6;

  // length and empty-mask decode, one cycle ahead of the load, which alone reads it
  // the register file holds the shadow setup while a commit is in flight, so the decode and the
  // load below see the same value
  always_ff @(posedge clk) begin
    if (array_match_decode_s4) begin
      for (int p = 0; p < PAIRS_PER_LANE; p++) begin
        decoded_cfg_t head;
        decoded_cfg_t tail;
        logic         chain;
        chain = regs_match_cfg[2*p+1].chain;
        head  = decode(regs_match_cfg[2*p].mask, regs_match_cfg[2*p].length, chain, 1'b0);
        tail  = decode(regs_match_cfg[2*p+1].mask, regs_match_cfg[2*p+1].length, 1'b0, chain);

        // the pair hits through the tail alone, over the span of both halves
        if (chain) begin
          tail.span = PAIR_SPAN_W'(PATTERN_W) + head.span;
          tail.live = tail.live || head.live;
          head.live = 1'b0;
        end

        decoded_cfg[2*p]   <= head;
        decoded_cfg[2*p+1] <= tail;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_chained <= '0;
    end else if (array_match_decode_s4) begin
      for (int p = 0; p < PAIRS_PER_LANE; p++) begin
        decoded_chained[p] <= regs_match_cfg[2*p+1].chain;
      end
    end
  end

  // active setup, of which only live and chained take a reset because no hit is formed while
  // live is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_live    <= '0;
      active_chained <= '0;
    end else if (array_match_load_s5) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        active_live[m] <= decoded_cfg[m].live;
      end
      active_chained <= decoded_chained;
    end
  end

  always_ff @(posedge clk) begin
    if (array_match_load_s5) begin
      for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
        active_cfg[m].pattern   <= regs_match_cfg[m].pattern << decoded_cfg[m].shift;
        active_cfg[m].mask      <= regs_match_cfg[m].mask << decoded_cfg[m].shift;
        active_cfg[m].span      <= decoded_cfg[m].span;
        active_cfg[m].not_equal <= regs_match_cfg[m].not_equal;
      end
    end
  end

  // five-word history, whose count keeps unfilled words out of every compare
  assign history_next_s5 = {array_match_word_s5.data, history_s6[HISTORY_W-1:WORD_W]};

  always_ff @(posedge clk) begin
    if (array_match_word_s5.valid) begin
      history_s6 <= history_next_s5;
    end
  end

  // words of each head's windows, those ending 64 UI before the tail's while chained
  // the select is applied as a word is stored, because its fan-out to every window missed the
  // clock in the compare; the decoded chain bit is the right select, since a word stored at the
  // load edge is the first one compared under the new setup
  always_ff @(posedge clk) begin
    if (array_match_word_s5.valid) begin
      for (int p = 0; p < PAIRS_PER_LANE; p++) begin
        if (decoded_chained[p]) begin
          head_source_s6[p] <= history_next_s5[HEAD_END+WORD_W-1-:SOURCE_W];
        end else begin
          head_source_s6[p] <= history_next_s5[HISTORY_W-1-:SOURCE_W];
        end
      end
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

  // difference at every end offset
  always_comb begin
    for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
      for (int o = 0; o < WORD_W; o++) begin
        logic [PATTERN_W-1:0] window;
        if (m % 2 == 0) begin
          window = head_source_s6[m/2][SOURCE_W-WORD_W+o-:PATTERN_W];
        end else begin
          window = history_s6[NEWEST_END+o-:PATTERN_W];
        end
        differ_s6[m][o] = |((window ^ active_cfg[m].pattern) & active_cfg[m].mask);
      end
    end
  end

  // hits, once the whole span lies within delivered words
  always_comb begin
    for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
      for (int o = 0; o < WORD_W; o++) begin
        logic differ;
        logic history_ok;
        differ = differ_s6[m][o];
        if (m % 2 == 1 && active_chained[m/2]) begin
          differ = differ || differ_s6[m-1][o];
        end
        case (history_count_s6)
          HISTORY_COUNT_W'(0), HISTORY_COUNT_W'(1): begin
            history_ok = active_cfg[m].span <= PAIR_SPAN_W'(o + 1);
          end
          HISTORY_COUNT_W'(2): history_ok = active_cfg[m].span <= PAIR_SPAN_W'(o + WORD_W + 1);
          HISTORY_COUNT_W'(3): history_ok = active_cfg[m].span <= PAIR_SPAN_W'(o + 2 * WORD_W + 1);
          HISTORY_COUNT_W'(4): history_ok = active_cfg[m].span <= PAIR_SPAN_W'(o + 3 * WORD_W + 1);
          default:             history_ok = 1'b1;
        endcase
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
