module pho_lane_match
  import pho_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  pho_match_cfg_t   [MATCHERS_PER_LANE-1:0]             regs_match_cfg,
    input  logic                                                 array_match_decode_s4,
    input  logic                                                 array_match_load_s5,
    input  logic                                                 array_match_valid_s5,
    input  pho_lane_window_t                                     array_match_window_s5,
    output logic             [MATCHERS_PER_LANE-1:0][WORD_W-1:0] match_merge_hit_s7
);

  localparam int unsigned PAIRS_PER_LANE = MATCHERS_PER_LANE / 2;
  localparam int unsigned HISTORY_WORDS = 5;
  localparam int unsigned HISTORY_W = HISTORY_WORDS * WORD_W;
  localparam int unsigned FILLED_W = $clog2(HISTORY_W + 1);
  localparam logic [FILLED_W-1:0] HISTORY_FULL = FILLED_W'(HISTORY_W);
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
  logic         [         FILLED_W-1:0]               filled_s6;
  logic         [   WINDOW_START_W-1:0]               start_s6;
  logic                                               word_valid_s6;
  logic                                               word_valid_s7;
  logic         [   WINDOW_START_W-1:0]               advance_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  // the oldest word of the widened history is dropped
  logic         [ HISTORY_W+WORD_W-1:0]               history_widened_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        HISTORY_W-1:0]               history_shifted_s5;
  logic         [        HISTORY_W-1:0]               history_next_s5;
  logic         [           WORD_W-1:0]               new_position_s6;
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

  // history of the last 160 bits, advanced by the new bits of each window
  // the step is taken up by start and down by a word, so that the start register drives the
  // select of every history bit without a subtract in front of it
  assign history_widened_s5 = {WORD_W'(0), history_s6} << array_match_window_s5.start;
  assign history_shifted_s5 = history_widened_s5[HISTORY_W+WORD_W-1:WORD_W];
  assign advance_s5         = WINDOW_START_W'(WORD_W) - array_match_window_s5.start;

  always_comb begin
    for (int b = 0; b < HISTORY_W; b++) begin
      if (b >= NEWEST_END && WINDOW_START_W'(b - NEWEST_END) >= array_match_window_s5.start) begin
        history_next_s5[b] = array_match_window_s5.data[b-NEWEST_END];
      end else if (array_match_window_s5.first) begin
        history_next_s5[b] = 1'b0;
      end else begin
        history_next_s5[b] = history_shifted_s5[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (array_match_valid_s5) begin
      history_s6 <= history_next_s5;
    end
  end

  // bits of each head's windows, those ending 64 UI before the tail's while chained
  // the select is applied as a window is stored, because its fan-out to every compare missed the
  // clock; the decoded chain bit is the right select, since a window stored at the load edge is
  // the first one compared under the new setup
  always_ff @(posedge clk) begin
    if (array_match_valid_s5) begin
      for (int p = 0; p < PAIRS_PER_LANE; p++) begin
        if (decoded_chained[p]) begin
          head_source_s6[p] <= history_next_s5[HEAD_END+WORD_W-1-:SOURCE_W];
        end else begin
          head_source_s6[p] <= history_next_s5[HISTORY_W-1-:SOURCE_W];
        end
      end
    end
  end

  // bits since the stream's first bit, which keep unfilled history out of every compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_s6 <= '0;
    end else if (array_match_valid_s5) begin
      if (array_match_window_s5.first) begin
        filled_s6 <= FILLED_W'(advance_s5);
      end else if (filled_s6 + FILLED_W'(advance_s5) >= HISTORY_FULL) begin
        filled_s6 <= HISTORY_FULL;
      end else begin
        filled_s6 <= filled_s6 + FILLED_W'(advance_s5);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s6 <= 1'b0;
      word_valid_s7 <= 1'b0;
    end else begin
      word_valid_s6 <= array_match_valid_s5;
      word_valid_s7 <= word_valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (array_match_valid_s5) begin
      start_s6 <= array_match_window_s5.start;
    end
  end

  always_comb begin
    for (int o = 0; o < WORD_W; o++) begin
      new_position_s6[o] = word_valid_s6 && WINDOW_START_W'(o) >= start_s6;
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

  // hits at new positions, once the whole span lies within the stream
  always_comb begin
    for (int m = 0; m < MATCHERS_PER_LANE; m++) begin
      for (int o = 0; o < WORD_W; o++) begin
        logic differ;
        logic history_ok;
        differ = differ_s6[m][o];
        if (m % 2 == 1 && active_chained[m/2]) begin
          differ = differ || differ_s6[m-1][o];
        end
        history_ok = FILLED_W'(active_cfg[m].span) + FILLED_W'(WORD_W - 1 - o) <= filled_s6;
        hit_s6[m][o] = new_position_s6[o] && history_ok && active_live[m] &&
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
