`ifndef PHO_REF_MATCH_SVH
`define PHO_REF_MATCH_SVH

// Lane matchers over the aligned streams, one bit at a time.
class pho_ref_match;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned MATCHERS = pho_pkg::NUM_LANE_MATCHERS;
  localparam int unsigned PER_LANE = pho_pkg::MATCHERS_PER_LANE;

  pho_pkg::pho_match_cfg_t shadow[MATCHERS];
  pho_pkg::pho_match_cfg_t active[MATCHERS];

  // hit vectors of the last reference cycle
  bit [31:0] hit[MATCHERS];

  // newest bit in bit 63, counted from the group's first aligned word
  protected bit [63:0] history[LANES];
  protected longint    history_bits[LANES];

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

  // window bit k is the k-th bit in time of the last `length` bits
  function bit compare(int unsigned m, bit [63:0] bits, longint count);
    int unsigned length = effective_length(active[m].length);
    bit [63:0] window;
    bit [63:0] difference;
    if (count < length) return 1'b0;
    if ((active[m].mask & length_mask(length)) == '0) return 1'b0;
    window     = bits >> (64 - length);
    difference = (window ^ active[m].pattern) & active[m].mask & length_mask(length);
    return active[m].not_equal ? (difference != 0) : (difference == 0);
  endfunction

  // one reference cycle of aligned words, lanes without a word keep their history
  function void step(pho_pkg::pho_aligned_word_t word[LANES]);
    for (int m = 0; m < MATCHERS; m++) hit[m] = '0;
    for (int l = 0; l < LANES; l++) begin
      if (!word[l].valid) continue;
      if (word[l].first) begin
        history[l]      = '0;
        history_bits[l] = 0;
      end
      for (int o = 0; o < 32; o++) begin
        history[l] = {word[l].data[o], history[l][63:1]};
        history_bits[l]++;
        for (int k = 0; k < PER_LANE; k++) begin
          int unsigned m = PER_LANE * l + k;
          hit[m][o] = compare(m, history[l], history_bits[l]);
        end
      end
    end
  endfunction

endclass

`endif
