`ifndef PHO_REF_DICT_SVH
`define PHO_REF_DICT_SVH

// Dictionary reference: the insert engine, the tables and a bit-serial lookup
// over the de-striped stream of the dictionary group, each byte looked up as it
// completes. write() of an edge W must
// come before step(W), as for the rest of the top model.
class pho_ref_dict;

  localparam int unsigned TABLES = pho_pkg::NUM_DICT_TABLES;
  localparam int unsigned HALVES = pho_pkg::DICT_HALVES;
  localparam int unsigned INDEXES = pho_pkg::DICT_HALF_ENTRIES;
  localparam int unsigned PORTS = pho_pkg::NUM_DICT_PORTS;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned LEVELS = pho_pkg::NUM_LEVELS;
  localparam int unsigned SELECTORS = pho_pkg::NUM_SELECTORS;
  localparam int unsigned ID_W = pho_pkg::DICT_ID_W;
  localparam int unsigned MAX_MOVES = pho_pkg::DICT_MAX_MOVES;
  localparam int unsigned HISTORY = 64;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  // The tables are RAMs without a flash clear, so a clear takes many cycles. Only
  // this lower bound is relied on, for the command refused right after reset.
  localparam int unsigned CLEAR_MIN_CYCLES = 16;

  // register window
  localparam logic [15:0] REG_BASE = 16'h5000;
  localparam logic [15:0] REG_END = 16'h6000;
  localparam logic [15:0] REG_COMMAND = 16'h5000;
  localparam logic [15:0] REG_TABLE = 16'h5004;
  localparam logic [15:0] REG_PATTERN_LO = 16'h5008;
  localparam logic [15:0] REG_PATTERN_HI = 16'h500C;
  localparam logic [15:0] REG_ID = 16'h5010;
  localparam logic [15:0] REG_STATUS = 16'h5014;
  localparam logic [15:0] REG_SEARCH = 16'h5018;
  localparam logic [15:0] REG_POSITION = 16'h501C;
  localparam logic [15:0] REG_HIT_COUNT = 16'h5020;
  localparam logic [31:0] POSITION_RESET = 32'h0302_0100;
  localparam int unsigned IRQ_DONE = 13;

  // access codes in the order of the top model's access kinds
  localparam int unsigned CODE_NONE = 0;
  localparam int unsigned CODE_RO = 1;
  localparam int unsigned CODE_RW = 2;
  localparam int unsigned CODE_WO = 3;

  localparam int unsigned OP_NONE = 0;
  localparam int unsigned OP_INSERT = 1;
  localparam int unsigned OP_DELETE = 2;
  localparam int unsigned OP_CLEAR = 3;

  localparam int unsigned RESULT_DONE = 0;
  localparam int unsigned RESULT_PRESENT = 1;
  localparam int unsigned RESULT_FAILED = 2;
  localparam int unsigned RESULT_NOT_FOUND = 3;

  typedef struct packed {
    logic            valid;
    logic [ID_W-1:0] id;
    logic [63:0]     pattern;
  } entry_t;

  typedef struct {
    int unsigned half;
    int unsigned index;
  } slot_t;

  typedef struct {
    bit            hit;
    bit [ID_W-1:0] id;
  } outcome_t;

  typedef struct {
    longint        cycle;
    int unsigned   group;
    int unsigned   port;
    int unsigned   position;
    bit [63:0]     window;
    int unsigned   valid_bits;
    bit            definite;
    bit            hit;
    bit [ID_W-1:0] id;
    bit            suppressed;
  } lookup_t;

  pho_ref_seq seq;

  // tables after the last accepted command, and before the one in flight
  entry_t tables[TABLES][HALVES][INDEXES];
  entry_t previous[TABLES][HALVES][INDEXES];

  // register images
  logic [1:0]      table_reg;
  logic [63:0]     pattern_reg;
  logic [ID_W-1:0] id_reg;
  logic [1:0]      search_shadow;
  logic [1:0]      search_active;
  logic [5:0]      position_shadow[PORTS];
  logic [5:0]      position_active[PORTS];

  // engine: busy from the command edge until a status read shows it idle
  bit          busy;
  longint      busy_edge;
  longint      busy_certain_until;
  longint      idle_edge;
  int unsigned running_op;
  int unsigned pending_result;
  int unsigned pending_moves;
  int unsigned last_result;
  int unsigned last_moves;
  int unsigned last_op;
  int unsigned commands;
  int unsigned refused;
  slot_t       last_path[$];

  // stream of every group, newest bit in bit 63
  protected bit [63:0]   stream[GROUPS];
  protected int unsigned stream_bits[GROUPS];

  // results of the current reference cycle
  pho_ref_seq::dict_hit_t hit;
  int unsigned            suppressed_hits;
  longint                 cycle;

  // per-port hit counters as a range, with the values of recent cycles for reads
  longint unsigned           count_low[PORTS];
  longint unsigned           count_high[PORTS];
  protected longint unsigned low_snapshot[HISTORY][PORTS];
  protected longint unsigned high_snapshot[HISTORY][PORTS];
  protected longint unsigned low_recent[HISTORY][PORTS];
  protected longint unsigned high_recent[HISTORY][PORTS];
  protected longint          first_cycle;

  // totals and logs for the tests
  int unsigned lookups;
  int unsigned ambiguous;
  int unsigned ambiguous_relevant;
  int unsigned definite_hits;
  int unsigned length_hits[TABLES];
  int unsigned model_errors;
  bit          log_enable;
  lookup_t     lookup_log[$];

  function new(pho_ref_seq seq);
    this.seq        = seq;
    this.log_enable = 1'b0;
    reset(0);
  endfunction

  // reset of the block: the tables are cleared by the engine, which is busy meanwhile
  function void reset(longint first);
    for (int t = 0; t < TABLES; t++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int x = 0; x < INDEXES; x++) begin
          tables[t][h][x] = '0;
          previous[t][h][x] = '0;
        end
      end
    end
    table_reg     = '0;
    pattern_reg   = '0;
    id_reg        = '0;
    search_shadow = '0;
    search_active = '0;
    for (int k = 0; k < PORTS; k++) begin
      position_shadow[k] = 6'(k);
      position_active[k] = 6'(k);
      count_low[k]       = 0;
      count_high[k]      = 0;
      hit[k]             = '0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      for (int k = 0; k < PORTS; k++) begin
        low_snapshot[h][k]  = 0;
        high_snapshot[h][k] = 0;
        low_recent[h][k]    = 0;
        high_recent[h][k]   = 0;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      stream[g]      = '0;
      stream_bits[g] = 0;
    end
    busy               = 1'b1;
    busy_edge          = first;
    busy_certain_until = first + CLEAR_MIN_CYCLES - 1;
    idle_edge          = -1;
    running_op         = OP_CLEAR;
    pending_result     = RESULT_DONE;
    pending_moves      = 0;
    last_result        = RESULT_DONE;
    last_moves         = 0;
    last_op            = OP_NONE;
    last_path.delete();
    suppressed_hits    = 0;
    first_cycle        = first;
    cycle              = first - 1;
  endfunction

  // hashes

  static function bit [63:0] length_mask(int unsigned length);
    return (length >= 64) ? {64{1'b1}} : ((64'd1 << length) - 1);
  endfunction

  static function int unsigned table_length(int unsigned t);
    return 16 * (t + 1);
  endfunction

  static function bit [7:0] fold8(bit [63:0] w, int unsigned length);
    bit [7:0] f = '0;
    for (int unsigned c = 0; c < length / 8; c++) f ^= w[8*c+:8];
    return f;
  endfunction

  // the first bit is left out
  static function bit [6:0] fold7(bit [63:0] w, int unsigned length);
    bit [6:0] f = '0;
    for (int unsigned x = 1; x < length; x++) f[(x-1)%7] ^= w[x];
    return f;
  endfunction

  static function bit [7:0] hash0(bit [63:0] w, int unsigned length);
    return fold8(w, length);
  endfunction

  static function bit [7:0] hash1(bit [63:0] w, int unsigned length);
    return fold8(w, length) ^ {fold7(w, length), 1'b0};
  endfunction

  static function bit [7:0] hash(int unsigned half, bit [63:0] w, int unsigned length);
    return half ? hash1(w, length) : hash0(w, length);
  endfunction

  // registers

  function int unsigned access_code(logic [15:0] addr);
    if (addr[1:0] != 2'b00) return CODE_NONE;
    case (addr)
      REG_COMMAND: return CODE_WO;
      REG_TABLE, REG_PATTERN_LO, REG_PATTERN_HI, REG_ID, REG_SEARCH, REG_POSITION: return CODE_RW;
      REG_STATUS: return CODE_RO;
      default: ;
    endcase
    if (addr >= REG_HIT_COUNT && addr < REG_HIT_COUNT + 4 * PORTS) return CODE_RO;
    return CODE_NONE;
  endfunction

  static function bit is_shadowed(logic [15:0] addr);
    return addr == REG_SEARCH || addr == REG_POSITION;
  endfunction

  function logic [31:0] position_word(bit active);
    logic [31:0] word = '0;
    for (int k = 0; k < PORTS; k++) word[8*k+:6] = active ? position_active[k] : position_shadow[k];
    return word;
  endfunction

  // value a read of a RW register returns
  function logic [31:0] read_value(logic [15:0] addr);
    case (addr)
      REG_TABLE: return {30'd0, table_reg};
      REG_PATTERN_LO: return pattern_reg[31:0];
      REG_PATTERN_HI: return pattern_reg[63:32];
      REG_ID: return {21'd0, id_reg};
      REG_SEARCH: return {30'd0, search_shadow};
      REG_POSITION: return position_word(1'b0);
      default: return '0;
    endcase
  endfunction

  // write completing at the edge after the last step; returns the expected PSLVERR
  function bit write(logic [15:0] addr, logic [31:0] data);
    case (addr)
      REG_COMMAND: begin
        if (busy) begin
          if (cycle + 1 > busy_certain_until) begin
            $error("model: dictionary command at edge %0d while the engine state is unknown",
                   cycle + 1);
            model_errors++;
          end
          refused++;
          return 1'b1;
        end
        if (data[1:0] != OP_NONE) start_command(data[1:0]);
        return 1'b0;
      end
      REG_TABLE: table_reg = data[1:0];
      REG_PATTERN_LO: pattern_reg[31:0] = data;
      REG_PATTERN_HI: pattern_reg[63:32] = data;
      REG_ID: id_reg = data[ID_W-1:0];
      REG_SEARCH: search_shadow = data[1:0];
      REG_POSITION: for (int k = 0; k < PORTS; k++) position_shadow[k] = data[8*k+:6];
      default: ;
    endcase
    return 1'b0;
  endfunction

  function void commit();
    search_active = search_shadow;
    for (int k = 0; k < PORTS; k++) position_active[k] = position_shadow[k];
  endfunction

  function int unsigned active_group();
    return search_active;
  endfunction

  // status read completing at done_edge; returns a message on a mismatch
  function string observe_status(logic [31:0] data, longint setup_edge, longint done_edge);
    string message = "";
    int unsigned result = data[9:8];
    int unsigned moves = data[22:16];
    if (busy && data[0]) return "";
    if (!busy && data[0]) begin
      return $sformatf("status read at edge %0d shows busy, the engine was idle from edge %0d",
                       done_edge, idle_edge);
    end
    if (busy) begin
      if (done_edge <= busy_certain_until) begin
        message = $sformatf("busy low at edge %0d, the command of edge %0d needs at least %0d cycles ",
                            done_edge, busy_edge, busy_certain_until - busy_edge + 1);
      end
      busy        = 1'b0;
      idle_edge   = done_edge;
      last_result = pending_result;
      last_moves  = pending_moves;
      last_op     = running_op;
    end
    if (result != last_result || moves != last_moves) begin
      message = {message, $sformatf("status reads result %0d moves %0d, expected result %0d moves %0d",
                                    result, moves, last_result, last_moves)};
    end
    return message;
  endfunction

  // insert engine

  protected function bit holds(int unsigned t, slot_t s, bit [63:0] pattern);
    entry_t e = tables[t][s.half][s.index];
    return e.valid && e.pattern == pattern;
  endfunction

  protected function slot_t candidate(int unsigned t, int unsigned half, bit [63:0] pattern);
    slot_t s;
    s.half  = half;
    s.index = hash(half, pattern, table_length(t));
    return s;
  endfunction

  protected function void put(int unsigned t, slot_t s, entry_t e);
    tables[t][s.half][s.index] = e;
  endfunction

  // steps read on one path from path[0]; the path grows to its free slot on success
  protected function int unsigned try_path(int unsigned t, ref slot_t path[$], output bit placed);
    placed = 1'b0;
    for (int unsigned i = 1; i <= MAX_MOVES; i++) begin
      entry_t occupant = tables[t][path[i-1].half][path[i-1].index];
      slot_t next = candidate(t, 1 - path[i-1].half, occupant.pattern);
      if (!tables[t][next.half][next.index].valid) begin
        path.push_back(next);
        placed = 1'b1;
        return i;
      end
      foreach (path[k]) begin
        if (path[k].half == next.half && path[k].index == next.index) return i;
      end
      path.push_back(next);
    end
    return MAX_MOVES;
  endfunction

  protected function void insert(int unsigned t, bit [63:0] pattern, bit [ID_W-1:0] id,
                                 output int unsigned longest);
    int unsigned length = table_length(t);
    slot_t  first[HALVES];
    entry_t fresh;
    pattern &= length_mask(length);
    fresh.valid   = 1'b1;
    fresh.id      = id;
    fresh.pattern = pattern;
    for (int h = 0; h < HALVES; h++) first[h] = candidate(t, h, pattern);
    pending_moves = 0;
    longest = 1;
    last_path.delete();
    if (holds(t, first[0], pattern) || holds(t, first[1], pattern)) begin
      pending_result = RESULT_PRESENT;
      return;
    end
    for (int h = 0; h < HALVES; h++) begin
      if (!tables[t][first[h].half][first[h].index].valid) begin
        put(t, first[h], fresh);
        last_path.push_back(first[h]);
        pending_result = RESULT_DONE;
        return;
      end
    end

    // cuckoo paths, nothing written until one succeeds
    for (int h = 0; h < HALVES; h++) begin
      slot_t path[$];
      bit placed;
      int unsigned steps;
      path.push_back(first[h]);
      steps = try_path(t, path, placed);
      pending_moves += steps;
      if (steps > longest) longest = steps;
      if (placed) begin
        for (int i = path.size() - 1; i >= 1; i--) begin
          put(t, path[i], previous[t][path[i-1].half][path[i-1].index]);
        end
        put(t, path[0], fresh);
        last_path = path;
        pending_result = RESULT_DONE;
        return;
      end
    end
    pending_result = RESULT_FAILED;
  endfunction

  protected function void remove(int unsigned t, bit [63:0] pattern);
    int unsigned length = table_length(t);
    pattern &= length_mask(length);
    pending_moves  = 0;
    pending_result = RESULT_NOT_FOUND;
    for (int h = 0; h < HALVES; h++) begin
      slot_t s = candidate(t, h, pattern);
      if (holds(t, s, pattern)) begin
        put(t, s, '0);
        pending_result = RESULT_DONE;
        return;
      end
    end
  endfunction

  protected function void start_command(int unsigned op);
    int unsigned longest = 1;
    for (int t = 0; t < TABLES; t++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int x = 0; x < INDEXES; x++) previous[t][h][x] = tables[t][h][x];
      end
    end
    case (op)
      OP_INSERT: insert(table_reg, pattern_reg, id_reg, longest);
      OP_DELETE: remove(table_reg, pattern_reg);
      default: begin
        for (int t = 0; t < TABLES; t++) begin
          for (int h = 0; h < HALVES; h++) begin
            for (int x = 0; x < INDEXES; x++) tables[t][h][x] = '0;
          end
        end
        pending_result = RESULT_DONE;
        pending_moves  = 0;
        longest        = CLEAR_MIN_CYCLES;
      end
    endcase
    // each step of a path reads the slot named by the step before, so a path takes a cycle a step
    busy               = 1'b1;
    busy_edge          = cycle + 1;
    busy_certain_until = cycle + longest;
    running_op         = op;
    commands++;
  endfunction

  // lookup

  // a slot shows its content before or after the command while one is in flight
  protected function void lookup_table(int unsigned t, bit [63:0] window, output bit must,
                                       ref outcome_t options[$]);
    int unsigned length = table_length(t);
    bit in_before = 1'b0;
    bit in_after = 1'b0;
    must = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      int unsigned x = hash(h, window, length);
      entry_t now = tables[t][h][x];
      entry_t old = previous[t][h][x];
      if (now.valid && now.pattern == window) begin
        in_after = 1'b1;
        add_option(options, 1'b1, now.id);
      end
      if (busy && old.valid && old.pattern == window) begin
        in_before = 1'b1;
        add_option(options, 1'b1, old.id);
      end
    end
    must = in_after && (!busy || in_before);
  endfunction

  protected static function void add_option(ref outcome_t options[$], input bit hit,
                                            input bit [ID_W-1:0] id);
    foreach (options[i]) begin
      if (options[i].hit == hit && (!hit || options[i].id == id)) return;
    end
    options.push_back('{hit, id});
  endfunction

  // outcomes a port may report, the longest table first
  protected function void port_options(bit [63:0] history, int unsigned valid_bits,
                                       ref outcome_t options[$]);
    bit must = 1'b0;
    options.delete();
    for (int t = TABLES - 1; t >= 0 && !must; t--) begin
      int unsigned length = table_length(t);
      bit [63:0] window;
      if (valid_bits < length) continue;
      window = (history >> (64 - length)) & length_mask(length);
      lookup_table(t, window, must, options);
    end
    if (!must) add_option(options, 1'b0, '0);
  endfunction

  // an option set that a dictionary selector tells apart makes the trigger check void
  protected function bit selectors_differ(outcome_t options[$]);
    for (int l = 0; l < LEVELS; l++) begin
      for (int s = 0; s < SELECTORS; s++) begin
        pho_pkg::pho_selector_cfg_t selector[2];
        selector[0] = seq.active_level[l].selector[s];
        selector[1] = seq.shadow_level[l].selector[s];
        for (int v = 0; v < 2; v++) begin
          bit seen_true = 1'b0;
          bit seen_false = 1'b0;
          if (selector[v].kind != pho_pkg::SEL_DICT) continue;
          foreach (options[i]) begin
            if (options[i].hit && ((options[i].id ^ selector[v].dict_id) & selector[v].dict_id_mask) == '0)
              seen_true = 1'b1;
            else seen_false = 1'b1;
          end
          if (seen_true && seen_false) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // the longest table that holds the window wins
  protected function void count_length(bit [63:0] stream_bits_now, int unsigned valid_bits);
    for (int t = TABLES - 1; t >= 0; t--) begin
      int unsigned length = table_length(t);
      bit [63:0] window;
      if (valid_bits < length) continue;
      window = (stream_bits_now >> (64 - length)) & length_mask(length);
      for (int h = 0; h < HALVES; h++) begin
        entry_t entry = tables[t][h][hash(h, window, length)];
        if (entry.valid && entry.pattern == window) begin
          length_hits[t]++;
          return;
        end
      end
    end
  endfunction

  protected function void look_up(int unsigned g, int unsigned port, int unsigned position,
                                  bit suppressed);
    outcome_t options[$];
    bit may_hit = 1'b0;
    bit may_miss = 1'b0;
    port_options(stream[g], stream_bits[g], options);
    foreach (options[i]) begin
      if (options[i].hit) may_hit = 1'b1;
      else may_miss = 1'b1;
    end
    lookups++;
    if (options.size() > 1) begin
      ambiguous++;
      if (selectors_differ(options) || (suppressed && may_hit)) begin
        if (ambiguous_relevant < 8) begin
          $display("model: dictionary port %0d of cycle %0d may report %0d outcomes", port, cycle,
                   options.size());
        end
        ambiguous_relevant++;
      end
    end else if (options[0].hit) begin
      definite_hits++;
      if (!suppressed) count_length(stream[g], stream_bits[g]);
    end

    if (log_enable) begin
      lookup_t entry;
      entry.cycle      = cycle;
      entry.group      = g;
      entry.port       = port;
      entry.position   = position;
      entry.window     = stream[g];
      entry.valid_bits = stream_bits[g];
      entry.definite   = options.size() == 1;
      entry.hit        = options[0].hit;
      entry.id         = options[0].id;
      entry.suppressed = suppressed;
      lookup_log.push_back(entry);
    end

    if (suppressed) begin
      if (options[0].hit) suppressed_hits++;
      return;
    end
    hit[port].hit    = options[0].hit;
    hit[port].position = pho_pkg::OFFSET_W'(position);
    hit[port].id     = options[0].id;
    if (!may_miss) count_low[port] = saturate(count_low[port] + 1);
    if (may_hit) count_high[port] = saturate(count_high[port] + 1);
  endfunction

  static function longint unsigned saturate(longint unsigned value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  // the bytes completed in this cycle into the stream, bit by bit in byte order, each looked up
  // at the ports that name its byte index, at the window position of its last bit
  protected function void shift_window(int unsigned g, pho_ref_align align, bit look, bit suppressed);
    int unsigned first = align.cfg[g].first_lane;
    int unsigned lanes = align.cfg[g].lane_count;
    int unsigned last_end = (align.byte_phase[g] + 7) % 8;
    if (align.align[g].stream_first) begin
      stream[g]      = '0;
      stream_bits[g] = 0;
    end
    for (longint b = align.frontier_last[g]; b < align.frontier[g]; b++) begin
      int unsigned column;
      if ((b & 7) != last_end) continue;
      column = int'((b & 31) - last_end) / 8;
      for (int unsigned q = 0; q < lanes; q++) begin
        int unsigned j = lanes * column + q;
        bit valid = b - 7 >= align.stream_start[g];
        for (int k = 0; k < 8; k++) begin
          bit value = (b - 7 + k >= align.stream_start[g]) ? align.aligned_bit(first + q, b - 7 + k) : 1'b0;
          stream[g] = {value, stream[g][63:1]};
        end
        stream_bits[g] = !valid ? 0 : (stream_bits[g] >= 56) ? 64 : stream_bits[g] + 8;
        if (!look) continue;
        for (int unsigned k = 0; k < PORTS; k++) begin
          if (position_active[k] == j) look_up(g, k, align.position_of(g, b), suppressed);
        end
      end
    end
  endfunction

  // reference cycle t, after the alignment step and any commit of t; a clear of
  // the hit counters in t keeps the hits of t-10 and later, as for the matchers
  function void step(longint t, pho_ref_align align, bit clear_hits = 1'b0);
    int unsigned g = search_active;
    bit suppressed = align.align[g].state == pho_pkg::ALIGN_LOCKED && align.align[g].lost;
    longint unsigned low_before[PORTS];
    longint unsigned high_before[PORTS];
    cycle = t;
    suppressed_hits = 0;
    for (int k = 0; k < PORTS; k++) begin
      hit[k]         = '0;
      low_before[k]  = count_low[k];
      high_before[k] = count_high[k];
    end
    for (int unsigned s = 0; s < GROUPS; s++) begin
      if (align.delivers[s]) shift_window(s, align, s == g, suppressed);
    end
    for (int k = 0; k < PORTS; k++) begin
      low_recent[slot(t)][k]  = count_low[k] - low_before[k];
      high_recent[slot(t)][k] = count_high[k] - high_before[k];
    end
    if (clear_hits) begin
      for (int k = 0; k < PORTS; k++) begin
        longint unsigned low = 0;
        longint unsigned high = 0;
        for (longint c = t - 10; c < t; c++) begin
          if (c < first_cycle) continue;
          low  = saturate(low + low_recent[slot(c)][k]);
          high = saturate(high + high_recent[slot(c)][k]);
          low_snapshot[slot(c)][k]  = low;
          high_snapshot[slot(c)][k] = high;
        end
        count_low[k]  = saturate(low + low_recent[slot(t)][k]);
        count_high[k] = saturate(high + high_recent[slot(t)][k]);
      end
    end
    for (int k = 0; k < PORTS; k++) begin
      low_snapshot[slot(t)][k]  = count_low[k];
      high_snapshot[slot(t)][k] = count_high[k];
    end
  endfunction

  static function int unsigned slot(longint c);
    return int'(c & (HISTORY - 1));
  endfunction

  // counter range of reference cycle c, which must be recent
  function longint unsigned count_at(int unsigned port, longint c, bit high);
    if (c < first_cycle) return 0;
    if (c > cycle || c <= cycle - HISTORY) $fatal(1, "model: dictionary count of cycle %0d not kept", c);
    return high ? high_snapshot[slot(c)][port] : low_snapshot[slot(c)][port];
  endfunction

  // content of a table, for the tests
  function bit find(int unsigned t, bit [63:0] pattern, output bit [ID_W-1:0] id,
                    output slot_t where);
    slot_t s;
    pattern &= length_mask(table_length(t));
    id = '0;
    where = '{0, 0};
    for (int h = 0; h < HALVES; h++) begin
      s = candidate(t, h, pattern);
      if (holds(t, s, pattern)) begin
        id = tables[t][s.half][s.index].id;
        where = s;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int unsigned occupancy(int unsigned t);
    int unsigned count = 0;
    for (int h = 0; h < HALVES; h++) begin
      for (int x = 0; x < INDEXES; x++) count += tables[t][h][x].valid;
    end
    return count;
  endfunction

endclass

`endif
