`ifndef PHO_REF_MATCH_SVH
`define PHO_REF_MATCH_SVH

// Lane matchers over the aligned streams, one bit at a time as each bit is delivered.
class pho_ref_match;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned MATCHERS = pho_pkg::NUM_LANE_MATCHERS;
  localparam int unsigned PER_LANE = pho_pkg::MATCHERS_PER_LANE;

  pho_pkg::pho_match_cfg_t shadow[MATCHERS];
  pho_pkg::pho_match_cfg_t active[MATCHERS];

  // hit vectors of the last reference cycle
  bit [31:0] hit[MATCHERS];

  // hits of chained pairs over the run
  longint unsigned pair_hits;

  // newest bit in bit 127, counted from the stream's first bit
  protected bit [127:0] history[LANES];
  protected longint     history_bits[LANES];

  function new();
    for (int m = 0; m < MATCHERS; m++) begin
      shadow[m] = '0;
      active[m] = '0;
    end
    reset();
  endfunction

  function void reset();
    for (int m = 0; m < MATCHERS; m++) begin
      shadow[m] = '0;
      active[m] = '0;
      hit[m]    = '0;
    end
    pair_hits = 0;
    for (int l = 0; l < LANES; l++) begin
      history[l]      = '0;
      history_bits[l] = 0;
    end
  endfunction

  function void commit();
    for (int m = 0; m < MATCHERS; m++) active[m] = shadow[m];
  endfunction

  static function int unsigned effective_length(int unsigned length);
    if (length < pho_pkg::PATTERN_MIN_LEN) return pho_pkg::PATTERN_MIN_LEN;
    if (length > pho_pkg::PATTERN_W) return pho_pkg::PATTERN_W;
    return length;
  endfunction

  static function bit [63:0] length_mask(int unsigned length);
    return (length >= 64) ? {64{1'b1}} : ((64'd1 << length) - 1);
  endfunction

  // head length of a chained pair, 1 to 64 with no floor
  static function int unsigned head_length(int unsigned length);
    if (length < 1) return 1;
    if (length > pho_pkg::PATTERN_W) return pho_pkg::PATTERN_W;
    return length;
  endfunction

  // the odd matcher of a pair joins the even one below it while its active chain bit is set
  function bit chained_tail(int unsigned m);
    return m % 2 == 1 && active[m].chain;
  endfunction

  function bit chained_head(int unsigned m);
    return m % 2 == 0 && active[m + 1].chain;
  endfunction

  // pattern length in UI as the sequencer spans it
  function int unsigned pair_length(int unsigned m);
    if (chained_tail(m)) return pho_pkg::PATTERN_W + head_length(active[m - 1].length);
    return effective_length(active[m].length);
  endfunction

  // window bit k is the k-th bit in time of the last `length` bits
  function bit compare(int unsigned m, bit [127:0] bits, longint count);
    int unsigned length = effective_length(active[m].length);
    bit [63:0] window;
    bit [63:0] difference;
    if (count < length) return 1'b0;
    if ((active[m].mask & length_mask(length)) == '0) return 1'b0;
    window     = 64'(bits >> (128 - length));
    difference = (window ^ active[m].pattern) & active[m].mask & length_mask(length);
    return active[m].not_equal ? (difference != 0) : (difference == 0);
  endfunction

  // a chained pair: the tail on the newest 64 bits, the head on the Lh bits before them
  function bit compare_pair(int unsigned m, bit [127:0] bits, longint count);
    pho_pkg::pho_match_cfg_t head = active[m - 1];
    pho_pkg::pho_match_cfg_t tail = active[m];
    int unsigned length = head_length(head.length);
    bit [63:0] head_window;
    bit [63:0] tail_window;
    bit [63:0] head_used;
    bit differs;
    if (count < pho_pkg::PATTERN_W + length) return 1'b0;
    head_used = head.mask & length_mask(length);
    if (head_used == '0 && tail.mask == '0) return 1'b0;
    tail_window = bits[127:64];
    head_window = 64'(bits[63:0] >> (64 - length));
    differs = ((head_window ^ head.pattern) & head_used) != '0 ||
              ((tail_window ^ tail.pattern) & tail.mask) != '0;
    return tail.not_equal ? differs : !differs;
  endfunction

  // one reference cycle of lane windows; each new bit ends a window at its position, and lanes
  // without a new bit keep their history
  function void step(pho_pkg::pho_lane_window_t window[LANES]);
    for (int m = 0; m < MATCHERS; m++) hit[m] = '0;
    for (int l = 0; l < LANES; l++) begin
      if (window[l].first) begin
        history[l]      = '0;
        history_bits[l] = 0;
      end
      for (int i = window[l].start; i < pho_pkg::WORD_W; i++) begin
        history[l] = {window[l].data[i], history[l][127:1]};
        history_bits[l]++;
        for (int k = 0; k < PER_LANE; k++) begin
          int unsigned m = PER_LANE * l + k;
          if (chained_head(m)) hit[m][i] = 1'b0;
          else if (chained_tail(m)) begin
            hit[m][i] = compare_pair(m, history[l], history_bits[l]);
            pair_hits += hit[m][i];
          end
          else hit[m][i] = compare(m, history[l], history_bits[l]);
        end
      end
    end
  endfunction

endclass

`endif
