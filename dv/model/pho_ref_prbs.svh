`ifndef PHO_REF_PRBS_SVH
`define PHO_REF_PRBS_SVH

// PRBS checkers of every lane, one received bit at a time. step(t) runs after the alignment
// model of reference cycle t, and writes that complete at edge t act after the word sampled at t.
class pho_ref_prbs;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam longint unsigned ERROR_MAX = (longint'(1) << pho_pkg::PRBS_ERROR_COUNT_W) - 1;
  localparam int unsigned LOSS_MAX = (1 << pho_pkg::PRBS_LOSS_COUNT_W) - 1;

  // register block of lane l at REG_BASE + STRIDE * l
  localparam logic [15:0] REG_BASE = 16'h7000;
  localparam int unsigned STRIDE = 'h40;
  localparam int unsigned REG_CONFIG = 'h00;
  localparam int unsigned REG_COMMAND = 'h04;
  localparam int unsigned REG_STATUS = 'h08;
  localparam int unsigned REG_EVENTS = 'h0C;
  localparam int unsigned REG_BITS_LO = 'h10;
  localparam int unsigned REG_BITS_HI = 'h14;
  localparam int unsigned REG_ERRORS_LO = 'h18;
  localparam int unsigned REG_ERRORS_HI = 'h1C;
  localparam int unsigned REG_LOSS_COUNT = 'h20;
  localparam int unsigned IRQ_LOSS = 16;

  // why a checker changed state
  typedef enum int {
    CAUSE_ENABLE,
    CAUSE_DISABLE,
    CAUSE_RESTART,
    CAUSE_LOCK,
    CAUSE_ERRORS,
    CAUSE_DOWN,
    CAUSE_LANE_SETTING
  } cause_e;

  typedef struct {
    longint                   cycle;
    int unsigned              lane;
    pho_pkg::pho_prbs_state_e from;
    pho_pkg::pho_prbs_state_e to;
    cause_e                   cause;
  } change_t;

  // register view of one lane in one reference cycle
  typedef struct {
    longint                   cycle;
    pho_pkg::pho_prbs_cfg_t   cfg;
    pho_pkg::pho_prbs_state_e state;
    bit                       sticky;
    int unsigned              loss_count;
    longint unsigned          bit_snapshot;
    longint unsigned          error_snapshot;
  } view_t;

  localparam int unsigned HISTORY = 64;

  pho_phy      phy;
  int unsigned num_lanes;

  // settings and checker state
  pho_pkg::pho_prbs_cfg_t   cfg[LANES];
  pho_pkg::pho_prbs_state_e state[LANES];
  bit                       loaded[LANES];
  int unsigned              good[LANES];
  bit [63:0]                history[LANES];
  bit [1:0]                 normalize[LANES];

  // counters and flags
  longint unsigned bit_count[LANES];
  longint unsigned error_count[LANES];
  int unsigned     loss_count[LANES];
  longint unsigned bit_snapshot[LANES];
  longint unsigned error_snapshot[LANES];
  bit              loss_sticky[LANES];
  bit              irq_loss;
  bit              loss_event[LANES];

  // error vector of every received word, by PHY record index
  bit [31:0]   error_word[LANES][$];
  protected int unsigned seen_words[LANES];

  // error events on the aligned timeline of this reference cycle, after suppression
  bit [31:0]   event_vector[LANES];
  bit [31:0]   raw_vector[LANES];
  bit          lane_locked_group[LANES];

  // writes of the current edge, applied after its word
  protected bit                     pending_cfg[LANES];
  protected pho_pkg::pho_prbs_cfg_t pending_value[LANES];
  protected bit                     pending_snapshot[LANES];
  protected bit                     pending_clear[LANES];
  protected bit                     pending_lane[LANES];
  protected bit [1:0]               pending_normalize[LANES];
  protected bit                     down_last[LANES];

  // totals for the tests and cover points; changes and the command flags are those of the last step
  change_t         changes[$];
  bit              snapshot_now[LANES];
  bit              clear_now[LANES];
  bit              counted_now[LANES];
  longint unsigned words_checked[LANES];
  longint unsigned suppressed_bits;
  longint unsigned outside_bits;
  longint unsigned offset_events[pho_pkg::WORD_W];
  int unsigned     model_errors;

  // totals since the model was built, kept through resets and clears
  longint unsigned cause_total[CAUSE_LANE_SETTING + 1];
  longint unsigned error_bits_total;
  longint unsigned snapshot_total;
  longint unsigned clear_total;

  // register views of the last HISTORY reference cycles, by cycle modulo HISTORY
  protected view_t history_view[LANES][HISTORY];

  function new(pho_phy phy, int unsigned num_lanes = LANES);
    this.phy       = phy;
    this.num_lanes = num_lanes;
    model_errors   = 0;
    suppressed_bits = 0;
    outside_bits   = 0;
    foreach (offset_events[o]) offset_events[o] = 0;
    foreach (cause_total[c]) cause_total[c] = 0;
    error_bits_total = 0;
    snapshot_total   = 0;
    clear_total      = 0;
    self_check();
    reset();
  endfunction

  function void reset();
    for (int l = 0; l < LANES; l++) begin
      cfg[l]               = '0;
      state[l]             = pho_pkg::PRBS_OFF;
      loaded[l]            = 1'b0;
      good[l]              = 0;
      history[l]           = '0;
      normalize[l]         = '0;
      bit_count[l]         = 0;
      error_count[l]       = 0;
      loss_count[l]        = 0;
      bit_snapshot[l]      = 0;
      error_snapshot[l]    = 0;
      loss_sticky[l]       = 1'b0;
      loss_event[l]        = 1'b0;
      error_word[l].delete();
      seen_words[l]        = 0;
      event_vector[l]      = '0;
      raw_vector[l]        = '0;
      lane_locked_group[l] = 1'b0;
      pending_cfg[l]       = 1'b0;
      pending_value[l]     = '0;
      pending_snapshot[l]  = 1'b0;
      pending_clear[l]     = 1'b0;
      pending_lane[l]      = 1'b0;
      pending_normalize[l] = '0;
      down_last[l]         = 1'b0;
      words_checked[l]     = 0;
      snapshot_now[l]      = 1'b0;
      clear_now[l]         = 1'b0;
      counted_now[l]       = 1'b0;
      for (int h = 0; h < HISTORY; h++) history_view[l][h].cycle = -1;
    end
    changes.delete();
    irq_loss = 1'b0;
  endfunction

  static function void taps(int unsigned polynomial, output int unsigned n, output int unsigned m);
    case (polynomial)
      0: begin n = 7;  m = 6;  end
      1: begin n = 9;  m = 5;  end
      2: begin n = 11; m = 9;  end
      3: begin n = 15; m = 14; end
      4: begin n = 23; m = 18; end
      default: begin n = 31; m = 28; end
    endcase
  endfunction

  // b[k] = b[k-n] ^ b[k-m], the newest bit in bit 0 of the history
  static function bit next_bit(ref bit [63:0] generator, input int unsigned polynomial);
    int unsigned n;
    int unsigned m;
    bit b;
    taps(polynomial, n, m);
    b = generator[n-1] ^ generator[m-1];
    generator = {generator[62:0], b};
    return b;
  endfunction

  static function bit state_nonzero(bit [63:0] generator, int unsigned polynomial);
    int unsigned n;
    int unsigned m;
    taps(polynomial, n, m);
    for (int k = 0; k < n; k++) if (generator[k]) return 1'b1;
    return 1'b0;
  endfunction

  // the first 64 bits from an all-ones start, as the checker sees them
  protected function void self_check();
    bit [63:0] expected[6] = '{64'h70be5734_4f143040, 64'hf3c5b948_26747de0, 64'h43a06ff1_983c0600,
                               64'h0f001400_30004000, 64'h07c03ff0_007c0000, 64'h3f000000_70000000};
    for (int p = 0; p < 6; p++) begin
      bit [63:0] generator = '1;
      bit [63:0] seen;
      for (int k = 0; k < 64; k++) seen[k] = next_bit(generator, p);
      if (seen != expected[p]) begin
        $error("model: PRBS code %0d starts %016h, expected %016h", p, seen, expected[p]);
        model_errors++;
      end
    end
  endfunction

  static function bit [31:0] pack_config(bit enable, bit invert, int unsigned polynomial,
                                         int unsigned lock_count, int unsigned loss_threshold);
    return {10'd0, 6'(loss_threshold), 8'(lock_count), 1'b0, 3'(polynomial), 2'd0, invert, enable};
  endfunction

  static function bit mapped_block(logic [15:0] addr, int unsigned lanes);
    return addr >= REG_BASE && addr < REG_BASE + STRIDE * lanes;
  endfunction

  // access codes in the order of pho_ref_top::access_e: none, RO, RW, WO, W1C
  function int access_code(logic [15:0] addr);
    if (!mapped_block(addr, num_lanes) || addr[1:0] != 2'b00) return 0;
    case ((addr - REG_BASE) % STRIDE)
      REG_CONFIG: return 2;
      REG_COMMAND: return 3;
      REG_EVENTS: return 4;
      REG_STATUS, REG_BITS_LO, REG_BITS_HI, REG_ERRORS_LO, REG_ERRORS_HI, REG_LOSS_COUNT: return 1;
      default: return 0;
    endcase
  endfunction

  // a write that completes at the current edge; returns the expected PSLVERR
  function bit write(logic [15:0] addr, logic [31:0] data);
    int unsigned lane = (addr - REG_BASE) / STRIDE;
    case ((addr - REG_BASE) % STRIDE)
      REG_CONFIG: begin
        pho_pkg::pho_prbs_cfg_t value;
        if (data[6:4] > 3'd5) return 1'b1;
        value.enable         = data[0];
        value.invert         = data[1];
        value.polynomial     = pho_pkg::pho_prbs_sequence_e'(data[6:4]);
        value.lock_count     = data[15:8];
        value.loss_threshold = data[21:16];
        pending_cfg[lane]   = 1'b1;
        pending_value[lane] = value;
      end
      REG_COMMAND: begin
        pending_snapshot[lane] |= data[0];
        pending_clear[lane]    |= data[1];
      end
      REG_EVENTS: if (data[0]) loss_sticky[lane] = 1'b0;
      default: ;
    endcase
    return 1'b0;
  endfunction

  function void write_irq_status(logic [31:0] data);
    if (data[IRQ_LOSS]) irq_loss = 1'b0;
  endfunction

  // LANE_CONFIG write: the normalization of the next word on, and a restart when it changes
  function void lane_setting(int unsigned lane, bit invert, bit msb_first);
    pending_normalize[lane] = {msb_first, invert};
    pending_lane[lane]      = pending_normalize[lane] != normalize[lane];
  endfunction

  // register value at the current state, for reads taken while nothing changes
  function logic [31:0] read(logic [15:0] addr);
    return read_view(addr, view_now((addr - REG_BASE) / STRIDE, -1));
  endfunction

  // register value as it stood after the step of reference cycle t, or now when that cycle is
  // no longer kept
  function logic [31:0] read_at(logic [15:0] addr, longint t);
    int unsigned lane = (addr - REG_BASE) / STRIDE;
    view_t view = history_view[lane][t % HISTORY];
    if (t < 0 || view.cycle != t) view = view_now(lane, t);
    return read_view(addr, view);
  endfunction

  protected function view_t view_now(int unsigned lane, longint t);
    view_t view;
    view.cycle          = t;
    view.cfg            = cfg[lane];
    view.state          = state[lane];
    view.sticky         = loss_sticky[lane];
    view.loss_count     = loss_count[lane];
    view.bit_snapshot   = bit_snapshot[lane];
    view.error_snapshot = error_snapshot[lane];
    return view;
  endfunction

  protected function logic [31:0] read_view(logic [15:0] addr, view_t view);
    case ((addr - REG_BASE) % STRIDE)
      REG_CONFIG: return pack_config(view.cfg.enable, view.cfg.invert, view.cfg.polynomial,
                                     view.cfg.lock_count, view.cfg.loss_threshold);
      REG_STATUS: return {30'd0, view.state};
      REG_EVENTS: return {31'd0, view.sticky};
      REG_BITS_LO: return view.bit_snapshot[31:0];
      REG_BITS_HI: return view.bit_snapshot[63:32];
      REG_ERRORS_LO: return view.error_snapshot[31:0];
      REG_ERRORS_HI: return {16'd0, view.error_snapshot[47:32]};
      REG_LOSS_COUNT: return {16'd0, 16'(view.loss_count)};
      default: return '0;
    endcase
  endfunction

  protected function void change(longint t, int unsigned lane, pho_pkg::pho_prbs_state_e to,
                                 cause_e cause);
    change_t record;
    record.cycle = t;
    record.lane  = lane;
    record.from  = state[lane];
    record.to    = to;
    record.cause = cause;
    changes.push_back(record);
    cause_total[cause]++;
    state[lane] = to;
  endfunction

  protected function void lose(longint t, int unsigned lane, cause_e cause);
    change(t, lane, pho_pkg::PRBS_SYNC, cause);
    loaded[lane] = 1'b0;
    good[lane]   = 0;
    if (loss_count[lane] < LOSS_MAX) loss_count[lane]++;
    loss_sticky[lane] = 1'b1;
    loss_event[lane]  = 1'b1;
    irq_loss          = 1'b1;
  endfunction

  // the ingress word as the lane register normalizes it, from the bits the PHY sent
  protected function bit [31:0] ingress_word(int unsigned lane, int unsigned w);
    bit [31:0] sent = phy.lanes[lane].word_data[w];
    bit [1:0] pins_setting = phy.lanes[lane].word_pins[w];
    bit [31:0] pins;
    bit [31:0] data;
    for (int k = 0; k < 32; k++) pins[pins_setting[1] ? 31 - k : k] = sent[k];
    if (pins_setting[0]) pins = ~pins;
    if (normalize[lane][0]) pins = ~pins;
    for (int k = 0; k < 32; k++) data[k] = pins[normalize[lane][1] ? 31 - k : k];
    return data;
  endfunction

  protected function bit [31:0] check_word(longint t, int unsigned lane, bit [31:0] word);
    bit [31:0] received = cfg[lane].invert ? ~word : word;
    bit [31:0] errors = '0;
    int unsigned polynomial = cfg[lane].polynomial;

    case (state[lane])
      pho_pkg::PRBS_SYNC: begin
        if (loaded[lane]) begin
          bit [63:0] generator = history[lane];
          bit nonzero = state_nonzero(generator, polynomial);
          bit [31:0] differ = '0;
          int unsigned needed = (cfg[lane].lock_count == 0) ? 1 : cfg[lane].lock_count;
          for (int k = 0; k < 32; k++) differ[k] = received[k] ^ next_bit(generator, polynomial);
          if (differ == '0 && nonzero) good[lane]++;
          else good[lane] = 0;
          if (good[lane] >= needed) change(t, lane, pho_pkg::PRBS_LOCKED, CAUSE_LOCK);
        end
        for (int k = 0; k < 32; k++) history[lane] = {history[lane][62:0], received[k]};
        loaded[lane] = 1'b1;
      end
      pho_pkg::PRBS_LOCKED: begin
        int unsigned threshold = (cfg[lane].loss_threshold > 32) ? 32 : cfg[lane].loss_threshold;
        int unsigned count;
        for (int k = 0; k < 32; k++) errors[k] = received[k] ^ next_bit(history[lane], polynomial);
        count = popcount(errors);
        bit_count[lane] += 32;
        error_count[lane] = (error_count[lane] + count > ERROR_MAX) ? ERROR_MAX : error_count[lane] + count;
        error_bits_total += count;
        words_checked[lane]++;
        counted_now[lane] = 1'b1;
        if (count > threshold) lose(t, lane, CAUSE_ERRORS);
      end
      default: ;
    endcase
    return errors;
  endfunction

  static function int unsigned popcount(bit [31:0] value);
    int unsigned count = 0;
    for (int k = 0; k < 32; k++) count += value[k];
    return count;
  endfunction

  // error vector of received bit r of a lane
  function bit error_bit(int unsigned lane, longint r);
    int w = int'(r >>> 5);
    if (r < 0 || w >= error_word[lane].size()) begin
      $error("model: lane %0d has no error vector for received bit %0d", lane, r);
      model_errors++;
      return 1'b0;
    end
    return error_word[lane][w][r & 31];
  endfunction

  function void step(longint t, pho_ref_align align);
    changes.delete();
    for (int l = 0; l < LANES; l++) begin
      loss_event[l]        = 1'b0;
      counted_now[l]       = 1'b0;
      event_vector[l]      = '0;
      raw_vector[l]        = '0;
      lane_locked_group[l] = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (align.align[g].state != pho_pkg::ALIGN_LOCKED) continue;
      for (int l = 0; l < LANES; l++) if (align.in_group(g, l)) lane_locked_group[l] = 1'b1;
    end

    // ingress words sampled at edge t, under the settings written before it
    for (int l = 0; l < LANES && l < int'(num_lanes); l++) begin
      bit down = align.lane_down[l];
      while (seen_words[l] < phy.lanes[l].words() && phy.lanes[l].word_cycle[seen_words[l]] <= t) begin
        bit [31:0] errors = check_word(t, l, ingress_word(l, seen_words[l]));
        error_word[l].push_back(errors);
        if (!lane_locked_group[l]) outside_bits += popcount(errors);
        seen_words[l]++;
      end
      if (down && !down_last[l]) begin
        if (state[l] == pho_pkg::PRBS_LOCKED) lose(t, l, CAUSE_DOWN);
        else if (state[l] == pho_pkg::PRBS_SYNC) begin
          loaded[l] = 1'b0;
          good[l]   = 0;
        end
      end
      down_last[l] = down;
    end

    // error events of the bits delivered now, each at the window position of its UI, zero while
    // the group is lost
    for (int g = 0; g < GROUPS; g++) begin
      if (!align.delivers[g]) continue;
      for (int l = 0; l < LANES && l < int'(num_lanes); l++) begin
        if (!align.in_group(g, l)) continue;
        for (longint b = align.frontier_last[g]; b < align.frontier[g]; b++) begin
          longint kept = b + align.lane_delta[l];
          raw_vector[l][align.position_of(g, b)] = error_bit(l, align.kept_to_received(l, kept));
        end
        if (align.align[g].lost) suppressed_bits += popcount(raw_vector[l]);
        else event_vector[l] = raw_vector[l];
        for (int o = 0; o < pho_pkg::WORD_W; o++) offset_events[o] += event_vector[l][o];
      end
    end

    // writes of edge t: snapshot, clear, settings
    for (int l = 0; l < LANES; l++) begin
      snapshot_now[l] = pending_snapshot[l];
      clear_now[l]    = pending_clear[l];
      snapshot_total += pending_snapshot[l];
      clear_total    += pending_clear[l];
      if (pending_snapshot[l]) begin
        bit_snapshot[l]   = bit_count[l];
        error_snapshot[l] = error_count[l];
      end
      if (pending_clear[l]) begin
        bit_count[l]   = 0;
        error_count[l] = 0;
        loss_count[l]  = 0;
      end
      if (pending_lane[l]) begin
        if (state[l] == pho_pkg::PRBS_LOCKED) lose(t, l, CAUSE_LANE_SETTING);
        else begin
          loaded[l] = 1'b0;
          good[l]   = 0;
        end
      end
      normalize[l] = pending_normalize[l];
      if (pending_cfg[l]) begin
        pho_pkg::pho_prbs_state_e to = pending_value[l].enable ? pho_pkg::PRBS_SYNC : pho_pkg::PRBS_OFF;
        cause_e cause = !pending_value[l].enable ? CAUSE_DISABLE :
                        (state[l] == pho_pkg::PRBS_OFF) ? CAUSE_ENABLE : CAUSE_RESTART;
        cfg[l] = pending_value[l];
        if (state[l] != to || to == pho_pkg::PRBS_SYNC) change(t, l, to, cause);
        loaded[l] = 1'b0;
        good[l]   = 0;
      end
      pending_cfg[l]      = 1'b0;
      pending_snapshot[l] = 1'b0;
      pending_clear[l]    = 1'b0;
      pending_lane[l]     = 1'b0;
      history_view[l][t % HISTORY] = view_now(l, t);
    end
  endfunction

endclass

`endif
