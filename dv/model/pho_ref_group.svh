`ifndef PHO_REF_GROUP_SVH
`define PHO_REF_GROUP_SVH

// De-striped byte stream of every group and the group matchers over it, one
// byte at a time as the last bit of each byte is delivered. step(T) runs after
// the alignment step of T, and a commit of T must reach commit() before it.
class pho_ref_group;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam int unsigned MATCHERS = pho_pkg::NUM_GROUP_MATCHERS;
  // a chained pair reaches back 15 bytes before byte 0
  localparam int unsigned HISTORY_BYTES = 15;
  localparam int unsigned HISTORY = 64;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  // register window
  localparam logic [15:0] REG_BASE = 16'h4000;
  localparam int unsigned STRIDE = 'h20;
  localparam int unsigned REG_PATTERN_LO = 'h00;
  localparam int unsigned REG_PATTERN_HI = 'h04;
  localparam int unsigned REG_MASK_LO = 'h08;
  localparam int unsigned REG_MASK_HI = 'h0C;
  localparam int unsigned REG_MATCH_CONFIG = 'h10;
  localparam int unsigned REG_HIT_COUNT = 'h14;

  pho_pkg::pho_group_match_cfg_t shadow[MATCHERS];
  pho_pkg::pho_group_match_cfg_t active[MATCHERS];

  typedef struct {
    bit [7:0] value;
    bit       valid;
  } stream_byte_t;

  // byte stream of each group in stream order: the last HISTORY_BYTES bytes of earlier cycles,
  // then the bytes formed in this cycle from cycle_base on, each with its byte index in its
  // aligned word and the window position of its last bit
  stream_byte_t stream[GROUPS][$];
  int unsigned  cycle_base[GROUPS];
  int unsigned  formed_index[GROUPS][$];
  int unsigned  formed_position[GROUPS][$];

  // results of the last reference cycle, after suppression and, for the raw ones, before it
  pho_ref_seq::group_hit_t hit;
  int unsigned             byte_hits[MATCHERS];
  int unsigned             removed[GROUPS];
  bit [31:0]               hit_raw[MATCHERS];
  int unsigned             byte_hits_raw[MATCHERS];

  // counters
  longint unsigned           hit_count[MATCHERS];
  protected int unsigned     hit_recent[HISTORY][MATCHERS];
  protected longint unsigned hit_snapshot[HISTORY][MATCHERS];
  longint                    first_cycle;
  longint                    cycle;

  // totals for the tests
  longint unsigned total_byte_hits[MATCHERS];
  longint unsigned total_offsets[MATCHERS];
  longint unsigned shared_offsets[MATCHERS];
  longint unsigned total_suppressed[MATCHERS];
  longint unsigned pair_hits;

  function new();
    reset(0);
  endfunction

  function void reset(longint first);
    for (int m = 0; m < MATCHERS; m++) begin
      shadow[m]           = '0;
      active[m]           = '0;
      hit[m]              = '0;
      hit_raw[m]          = '0;
      byte_hits[m]        = 0;
      byte_hits_raw[m]    = 0;
      hit_count[m]        = 0;
      total_byte_hits[m]  = 0;
      total_offsets[m]    = 0;
      shared_offsets[m]   = 0;
      total_suppressed[m] = 0;
      pair_hits           = 0;
      for (int h = 0; h < HISTORY; h++) begin
        hit_recent[h][m]   = 0;
        hit_snapshot[h][m] = 0;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      removed[g]    = 0;
      cycle_base[g] = 0;
      stream[g].delete();
      formed_index[g].delete();
      formed_position[g].delete();
    end
    first_cycle = first;
    cycle       = first - 1;
  endfunction

  function void commit();
    for (int m = 0; m < MATCHERS; m++) active[m] = shadow[m];
  endfunction

  // length in whole bytes, after the clamp to 8 to 64 bits
  static function int unsigned length_bytes(int unsigned length);
    if (length < pho_pkg::PATTERN_MIN_LEN) return 1;
    if (length > pho_pkg::PATTERN_W) return 8;
    return length / 8;
  endfunction

  static function bit [63:0] length_mask(int unsigned bits);
    return (bits >= 64) ? {64{1'b1}} : ((64'd1 << bits) - 1);
  endfunction

  static function int unsigned popcount(bit [31:0] value);
    int unsigned count = 0;
    for (int o = 0; o < 32; o++) count += value[o];
    return count;
  endfunction

  static function longint unsigned saturate(longint unsigned value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  // bytes formed in the last reference cycle, numbered k = 0 to byte_count(g) - 1 in stream order
  function int unsigned byte_count(int unsigned g);
    return formed_index[g].size();
  endfunction

  function int unsigned byte_end(int unsigned g, int unsigned k);
    return formed_position[g][k];
  endfunction

  function bit [7:0] byte_value(int unsigned g, int unsigned k);
    return stream[g][cycle_base[g] + k].value;
  endfunction

  function bit byte_valid(int unsigned g, int unsigned k);
    return stream[g][cycle_base[g] + k].valid;
  endfunction

  // `count` bytes ending with stream element last, bit 0 the earliest; valid when every byte is
  protected function bit [63:0] stream_window(int unsigned g, int last, int unsigned count, output bit valid);
    bit [63:0] bits = '0;
    int first = last + 1 - int'(count);
    valid = 1'b1;
    for (int unsigned b = 0; b < count; b++) begin
      if (first + int'(b) < 0) begin
        valid = 1'b0;
        continue;
      end
      bits[8 * b +: 8] = stream[g][first + b].value;
      if (!stream[g][first + b].valid) valid = 1'b0;
    end
    return bits;
  endfunction

  // the window ending with the latest byte of this cycle that is byte j of its aligned word,
  // invalid when no such byte formed
  function bit [63:0] window(int unsigned g, int unsigned j, int unsigned count, output bit valid);
    valid = 1'b0;
    for (int k = formed_index[g].size() - 1; k >= 0; k--) begin
      if (formed_index[g][k] == j) return stream_window(g, cycle_base[g] + k, count, valid);
    end
    return '0;
  endfunction

  // the bytes completed by the bits delivered in this cycle, a column of one byte per lane at
  // each byte end
  protected function void destripe(int unsigned g, pho_ref_align align);
    int unsigned first = align.cfg[g].first_lane;
    int unsigned lanes = align.cfg[g].lane_count;
    int unsigned last_end = (align.byte_phase[g] + 7) % 8;

    if (align.align[g].stream_first) begin
      stream[g].delete();
      cycle_base[g] = 0;
    end

    for (longint b = align.frontier_last[g]; b < align.frontier[g]; b++) begin
      int unsigned column;
      if ((b & 7) != last_end) continue;
      column = int'((b & 31) - last_end) / 8;
      for (int unsigned q = 0; q < lanes; q++) begin
        stream_byte_t formed;
        formed.valid = b - 7 >= align.stream_start[g];
        formed.value = '0;
        for (int k = 0; k < 8; k++) begin
          if (b - 7 + k >= align.stream_start[g]) formed.value[k] = align.aligned_bit(first + q, b - 7 + k);
        end
        stream[g].push_back(formed);
        formed_index[g].push_back(lanes * column + q);
        formed_position[g].push_back(align.position_of(g, b));
      end
    end
  endfunction

  // masked compare of one window, as for a lane matcher
  function bit compare(int unsigned m, bit [63:0] bits);
    int unsigned length = 8 * length_bytes(active[m].match.length);
    bit [63:0] difference;
    if ((active[m].match.mask & length_mask(length)) == '0) return 1'b0;
    difference = (bits ^ active[m].match.pattern) & active[m].match.mask & length_mask(length);
    return active[m].match.not_equal ? (difference != 0) : (difference == 0);
  endfunction

  function bit chained_tail(int unsigned m);
    return m % 2 == 1 && active[m].match.chain;
  endfunction

  function bit chained_head(int unsigned m);
    return m % 2 == 0 && active[m + 1].match.chain;
  endfunction

  // group that a matcher searches; a chained head follows its tail
  function int unsigned group_of(int unsigned m);
    return chained_head(m) ? active[m + 1].group : active[m].group;
  endfunction

  // pattern length in UI as the sequencer spans it
  function int unsigned pair_length(int unsigned m);
    if (chained_tail(m)) return pho_pkg::PATTERN_W + 8 * length_bytes(active[m - 1].match.length);
    return pho_pkg::PATTERN_W;
  endfunction

  // a chained pair at stream element j: the tail on the 8 bytes ending with it, the head on the
  // bytes ending 8 bytes earlier
  function bit compare_pair(int unsigned m, int unsigned g, int j, output bit valid);
    pho_pkg::pho_match_cfg_t head = active[m - 1].match;
    pho_pkg::pho_match_cfg_t tail = active[m].match;
    int unsigned bytes = length_bytes(head.length);
    bit [63:0] head_used = head.mask & length_mask(8 * bytes);
    bit [63:0] head_window;
    bit [63:0] tail_window;
    bit head_valid;
    bit tail_valid;
    bit differs;
    tail_window = stream_window(g, j, 8, tail_valid);
    head_window = stream_window(g, j - 8, bytes, head_valid);
    valid = head_valid && tail_valid;
    if (head_used == '0 && tail.mask == '0) return 1'b0;
    differs = ((head_window ^ head.pattern) & head_used) != '0 ||
              ((tail_window ^ tail.pattern) & tail.mask) != '0;
    return tail.not_equal ? differs : !differs;
  endfunction

  // reference cycle t, after the alignment step and any commit of t; a clear of
  // the hit counters in t keeps the hits of t-10 and later
  function void step(longint t, pho_ref_align align, bit clear_hits);
    if (t != cycle + 1) $fatal(1, "group model: reference cycle %0d after %0d", t, cycle);
    cycle = t;

    for (int g = 0; g < GROUPS; g++) begin
      removed[g] = 0;
      formed_index[g].delete();
      formed_position[g].delete();
      while (stream[g].size() > HISTORY_BYTES) void'(stream[g].pop_front());
      cycle_base[g] = stream[g].size();
      if (align.delivers[g]) destripe(g, align);
    end

    for (int m = 0; m < MATCHERS; m++) begin
      int unsigned g = group_of(m);
      int unsigned count = length_bytes(active[m].match.length);
      bit suppressed = align.align[g].state == pho_pkg::ALIGN_LOCKED && align.align[g].lost;
      hit_raw[m]       = '0;
      byte_hits_raw[m] = 0;
      for (int unsigned k = 0; k < byte_count(g) && !chained_head(m); k++) begin
        bit valid;
        bit found;
        if (chained_tail(m)) begin
          found = compare_pair(m, g, cycle_base[g] + k, valid);
        end else begin
          bit [63:0] bits = stream_window(g, cycle_base[g] + k, count, valid);
          found = compare(m, bits);
        end
        if (!valid || !found) continue;
        if (hit_raw[m][byte_end(g, k)]) shared_offsets[m]++;
        hit_raw[m][byte_end(g, k)] = 1'b1;
        byte_hits_raw[m]++;
      end
      if (suppressed) begin
        removed[g] += popcount(hit_raw[m]);
        total_suppressed[m] += popcount(hit_raw[m]);
        hit[m]       = '0;
        byte_hits[m] = 0;
      end else begin
        hit[m]       = hit_raw[m];
        byte_hits[m] = byte_hits_raw[m];
      end
      total_byte_hits[m] += byte_hits[m];
      if (chained_tail(m)) pair_hits += byte_hits[m];
      total_offsets[m]   += popcount(hit[m]);
    end

    if (clear_hits) begin
      for (int m = 0; m < MATCHERS; m++) begin
        longint unsigned total = 0;
        for (longint c = t - 10; c < t; c++) begin
          if (c < first_cycle) continue;
          total = saturate(total + hit_recent[slot(c)][m]);
          hit_snapshot[slot(c)][m] = total;
        end
        hit_count[m] = total;
      end
    end
    for (int m = 0; m < MATCHERS; m++) begin
      hit_recent[slot(t)][m]   = byte_hits[m];
      hit_count[m]             = saturate(hit_count[m] + byte_hits[m]);
      hit_snapshot[slot(t)][m] = hit_count[m];
    end
  endfunction

  static function int unsigned slot(longint c);
    return int'(c & (HISTORY - 1));
  endfunction

  function longint unsigned hit_count_at(int unsigned m, longint c);
    if (c < first_cycle) return 0;
    if (c > cycle || c <= cycle - HISTORY) $fatal(1, "group model: hit count of cycle %0d not kept", c);
    return hit_snapshot[slot(c)][m];
  endfunction

  // register window
  static function bit mapped(logic [15:0] addr);
    return addr >= REG_BASE && addr < REG_BASE + STRIDE * MATCHERS && addr[1:0] == 2'b00 &&
           (addr - REG_BASE) % STRIDE <= REG_HIT_COUNT;
  endfunction

  static function bit read_only(logic [15:0] addr);
    return mapped(addr) && (addr - REG_BASE) % STRIDE == REG_HIT_COUNT;
  endfunction

  static function bit is_shadowed(logic [15:0] addr);
    return mapped(addr) && !read_only(addr);
  endfunction

  static function logic [31:0] pack_config(int unsigned length, bit not_equal, int unsigned group,
                                           bit chain = 1'b0);
    return {14'd0, 2'(group), 3'd0, chain, 3'd0, not_equal, 1'b0, 7'(length)};
  endfunction

  // a write to a mapped read-write register at its completion edge
  function void write(logic [15:0] addr, logic [31:0] data);
    int unsigned m = (addr - REG_BASE) / STRIDE;
    case ((addr - REG_BASE) % STRIDE)
      REG_PATTERN_LO: shadow[m].match.pattern[31:0] = data;
      REG_PATTERN_HI: shadow[m].match.pattern[63:32] = data;
      REG_MASK_LO: shadow[m].match.mask[31:0] = data;
      REG_MASK_HI: shadow[m].match.mask[63:32] = data;
      REG_MATCH_CONFIG: begin
        shadow[m].match.length    = data[6:0];
        shadow[m].match.not_equal = data[8];
        shadow[m].match.chain     = (m % 2 == 1) && data[12];
        shadow[m].group           = data[17:16];
      end
      default: ;
    endcase
  endfunction

  // read value of a setup register, which is its shadow
  function logic [31:0] read_setup(logic [15:0] addr);
    int unsigned m = (addr - REG_BASE) / STRIDE;
    case ((addr - REG_BASE) % STRIDE)
      REG_PATTERN_LO: return shadow[m].match.pattern[31:0];
      REG_PATTERN_HI: return shadow[m].match.pattern[63:32];
      REG_MASK_LO: return shadow[m].match.mask[31:0];
      REG_MASK_HI: return shadow[m].match.mask[63:32];
      REG_MATCH_CONFIG: return pack_config(shadow[m].match.length, shadow[m].match.not_equal,
                                           shadow[m].group, shadow[m].match.chain);
      default: return '0;
    endcase
  endfunction

endclass

`endif
