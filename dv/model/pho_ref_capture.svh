`ifndef PHO_REF_CAPTURE_SVH
`define PHO_REF_CAPTURE_SVH

// step(T) runs after the alignment and the sequencer of reference cycle T, or
// step_entry(T) with the entry of that cycle already built. The drain end comes from the
// memory side through drain_finished().
class pho_ref_capture;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam int unsigned ENTRIES = pho_pkg::CAPTURE_ENTRIES;
  localparam int unsigned DEPTH_MAX = pho_pkg::PRETRIGGER_MAX;
  localparam int unsigned DEPTH_MARGIN = pho_pkg::PRETRIGGER_MARGIN;
  localparam int unsigned SEGMENTS_MAX = 32;
  localparam longint unsigned NOT_CAPTURED_MAX = 64'hFFFF_FFFF;
  localparam int unsigned BURST_BEATS = pho_pkg::AXI_BURST_BEATS;
  localparam int unsigned BEAT_BYTES = pho_pkg::AXI_DATA_W / 8;
  localparam int unsigned BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam longint unsigned CYCLE_MASK = (longint'(1) << pho_pkg::TIMESTAMP_W) - 1;

  // CAPTURE_STATUS changes this many edges after the cycle of its cause, a read shows the
  // status of the first cycle of its access phase, and the arm refusal the last wait state
  localparam int unsigned STATUS_DELAY = 5;
  localparam int unsigned READ_LAG = 3;
  localparam int unsigned REFUSAL_LAG = 2;
  // the edge of DONE after the last response is not given to the cycle
  localparam int unsigned DONE_SLACK = 3;
  // a segment's row and count change at Tl + 5, and a trigger that is not captured counts at
  // T + 17. An arm or disarm of cycle W forgets the triggers of cycle W - 15 and later.
  localparam int unsigned ROW_DELAY = 5;
  localparam int unsigned MISSED_DELAY = 17;
  localparam int unsigned COMMAND_WINDOW = 16;
  localparam int unsigned VIEW_LOG_SIZE = 256;

  // register map
  localparam logic [15:0] REG_BASE = 16'h6000;
  localparam logic [15:0] REG_END = 16'h7000;
  localparam logic [15:0] REG_CONFIG = 16'h6000;
  localparam logic [15:0] REG_DEPTH = 16'h6004;
  localparam logic [15:0] REG_DMA_LO = 16'h6008;
  localparam logic [15:0] REG_DMA_HI = 16'h600C;
  localparam logic [15:0] REG_STATUS = 16'h6010;
  localparam logic [15:0] REG_ERRORS = 16'h6014;
  localparam logic [15:0] REG_SEGMENT_COUNT = 16'h6018;
  localparam logic [15:0] REG_SEGMENT_STATUS = 16'h601C;
  localparam logic [15:0] REG_NOT_CAPTURED = 16'h6020;
  localparam logic [15:0] REG_SEGMENT_INDEX = 16'h6024;
  localparam logic [15:0] REG_SEGMENT_ENTRIES = 16'h6028;
  localparam logic [15:0] REG_SEGMENT_TRIGGER = 16'h602C;
  localparam logic [15:0] REG_SEGMENT_TIME_LO = 16'h6030;
  localparam logic [15:0] REG_SEGMENT_TIME_HI = 16'h6034;
  localparam int unsigned IRQ_DRAIN_DONE = 14;
  localparam int unsigned IRQ_DRAIN_ERROR = 15;
  localparam int unsigned IRQ_SEGMENT_DONE = 17;

  // access codes in the order of pho_ref_top::access_e
  localparam int unsigned CODE_NONE = 0;
  localparam int unsigned CODE_RO = 1;
  localparam int unsigned CODE_RW = 2;

  // one change of CAPTURE_STATUS, visible from cycle edge on
  typedef struct {
    longint                      since;
    pho_pkg::pho_capture_state_e state;
    int unsigned                 count;
    bit                          skipped;
    bit                          done;
  } status_t;

  typedef struct {
    logic [LANES-1:0][31:0] data;
    logic [LANES-1:0]       lane_valid;
    logic [GROUPS-1:0]      group_valid;
    logic [GROUPS-1:0]      group_first;
    logic [GROUPS-1:0]      group_lost;
    bit                     trigger;
    longint                 cycle;
    int unsigned            index;
  } entry_t;

  // one row of the segment table
  typedef struct {
    int unsigned                     entries;
    int unsigned                     oldest;
    logic [pho_pkg::OFFSET_W-1:0]    offset;
    logic [pho_pkg::TIMESTAMP_W-1:0] timestamp;
    logic [pho_pkg::GROUP_IDX_W-1:0] group;
    longint                          trigger_cycle;
    longint                          trigger_entry_cycle;
    longint                          end_cycle;
  } segment_row_t;

  // a trigger that was not captured, by its reference cycle
  typedef struct {
    longint      cycle;
    int unsigned segment;
    int unsigned shown;
  } missed_t;

  // a stored row, by the capture it belongs to
  typedef struct {
    int unsigned  shown;
    segment_row_t row;
  } logged_row_t;

  // the capture whose table the registers show from edge since on
  typedef struct {
    int unsigned shown;
    longint      since;
  } shown_t;

  int unsigned num_lanes;
  bit          built;

  // settings as written
  bit                   enable;
  int unsigned          depth;
  logic [63:0]          dma_base;
  int unsigned          segment_count;
  int unsigned          segment_index;

  // set by an arm with capture enabled and more than one segment until the next arm or disarm,
  // and while it is set a rearm acts on the sequencer alone
  bit                   segmented;

  // capture state
  pho_pkg::pho_capture_state_e state;
  longint               arm_cycle;
  int unsigned          active_depth;
  logic [63:0]          active_base;
  bit                   triggered;
  bit                   marker_pending;
  longint               marker_from;
  bit                   marker_written;
  longint               trigger_cycle;
  longint               trigger_entry_cycle;
  int unsigned          entries_before;
  entry_t               pre[$];
  entry_t               post[$];

  // segments of the running capture, whose current segment the fields above describe
  int unsigned          active_segments;
  int unsigned          span;
  int unsigned          segment;
  int unsigned          segment_written;
  pho_pkg::pho_level_report_t segment_report;
  entry_t               ram[ENTRIES];
  bit                   ram_written[ENTRIES];

  // table of the capture shown, kept through its drain until an arm starts a capture
  segment_row_t         rows[$];
  entry_t               segment_records[SEGMENTS_MAX][$];
  int unsigned          shown_segments;
  int unsigned          shown_span;
  int unsigned          shown_depth;
  longint unsigned      not_captured;
  missed_t              missed[$];
  missed_t              missed_pending[$];

  // register view of the table and counts, with the edges of their changes
  int unsigned          shown_id;
  shown_t               shown_log[$];
  logged_row_t          row_log[$];
  missed_t              missed_log[$];
  longint unsigned      missed_folded[int unsigned];

  // the capture that ended last, as the host should receive it
  entry_t               held[$];
  logic [127:0]         image[$];
  logic [63:0]          image_base;
  longint               image_arm_cycle;
  int unsigned          count;
  longint               end_cycle;
  longint               drain_end_edge;
  bit                   drain_started;
  int unsigned          captures_ended;
  int unsigned          captures_abandoned;
  int unsigned          arms_skipped;
  int unsigned          error_count;

  // register view of the state
  status_t              status_log[$];

  // sticky interrupt status of the drain and of the segments
  bit                   irq_done;
  bit                   irq_error;
  bit                   irq_segment;

  int unsigned          model_errors;

  function new(int unsigned num_lanes = LANES, bit built = 1'b1);
    this.num_lanes          = num_lanes;
    this.built              = built;
    this.model_errors       = 0;
    this.captures_ended     = 0;
    this.captures_abandoned = 0;
    this.arms_skipped       = 0;
    reset();
  endfunction

  function void reset();
    enable         = 1'b0;
    depth          = 0;
    dma_base       = '0;
    segment_count  = 1;
    segment_index  = 0;
    segmented      = 1'b0;
    state          = pho_pkg::CAPTURE_IDLE;
    arm_cycle      = 0;
    active_depth   = 0;
    active_base    = '0;
    triggered      = 1'b0;
    marker_pending = 1'b0;
    marker_from    = 0;
    marker_written = 1'b0;
    trigger_cycle  = -1;
    trigger_entry_cycle = -1;
    entries_before = 0;
    pre.delete();
    post.delete();
    count          = 0;
    image_arm_cycle = 0;
    end_cycle      = -1;
    drain_end_edge = -1;
    drain_started  = 1'b0;
    error_count    = 0;
    irq_done       = 1'b0;
    irq_error      = 1'b0;
    irq_segment    = 1'b0;
    active_segments = 1;
    span           = ENTRIES;
    segment        = 0;
    segment_written = 0;
    segment_report = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) ram_written[i] = 1'b0;
    clear_table();
    shown_segments = 1;
    shown_span     = ENTRIES;
    shown_depth    = 0;
    not_captured   = 0;
    missed.delete();
    missed_pending.delete();
    shown_id       = 0;
    shown_log.delete();
    shown_log.push_back('{shown: 0, since: 0});
    row_log.delete();
    missed_log.delete();
    missed_folded.delete();
    status_log.delete();
    status_log.push_back('{since: 0, state: pho_pkg::CAPTURE_IDLE, count: 0, skipped: 1'b0, done: 1'b0});
  endfunction

  // status from edge on; a change keeps the fields it does not name
  protected function void status_change(longint since, bit set_state, pho_pkg::pho_capture_state_e state,
                                        bit set_count, int unsigned count, bit set_skipped, bit skipped,
                                        bit done = 1'b0);
    status_t last = status_log[$];
    status_t next = last;
    next.since = since;
    next.done = done;
    if (set_state) next.state = state;
    if (set_count) next.count = count;
    if (set_skipped) next.skipped = skipped;
    if (since < last.since) begin
      $error("capture model: status change of edge %0d after one of edge %0d", since, last.since);
      model_errors++;
    end
    status_log.push_back(next);
    if (status_log.size() > 64) void'(status_log.pop_front());
  endfunction

  // CAPTURE_STATUS in cycle c; exact is 0 near a DONE edge, whose cycle is not given
  function void status_at(longint c, output pho_pkg::pho_capture_state_e state, output int unsigned count,
                          output bit skipped, output bit exact);
    status_t found = status_log[0];
    exact = 1'b1;
    foreach (status_log[i]) begin
      if (status_log[i].since <= c) found = status_log[i];
      if (status_log[i].done && c >= status_log[i].since - DONE_SLACK && c <= status_log[i].since + DONE_SLACK) begin
        exact = 1'b0;
      end
    end
    if (c < status_log[0].since) exact = 1'b0;
    state   = found.state;
    count   = found.count;
    skipped = found.skipped;
  endfunction

  // a read of CAPTURE_STATUS that completes at edge r
  function logic [31:0] status_read(longint r, output bit exact);
    pho_pkg::pho_capture_state_e state;
    int unsigned count_now;
    bit skipped;
    status_at(r - READ_LAG, state, count_now, skipped, exact);
    return {4'd0, 12'(count_now), 13'd0, skipped, state};
  endfunction

  // beats of one record
  function int unsigned record_beats();
    return (num_lanes + 3) / 4 + 1;
  endfunction

  function int unsigned total_beats();
    return count * record_beats();
  endfunction

  function int unsigned total_bursts();
    return (total_beats() + BURST_BEATS - 1) / BURST_BEATS;
  endfunction

  function int unsigned burst_len(int unsigned b);
    int unsigned left = total_beats() - BURST_BEATS * b;
    return ((left < BURST_BEATS) ? left : BURST_BEATS) - 1;
  endfunction

  function int unsigned access_code(logic [15:0] addr);
    if (!built) return CODE_NONE;
    case (addr)
      REG_CONFIG, REG_DEPTH, REG_DMA_LO, REG_DMA_HI, REG_SEGMENT_COUNT, REG_SEGMENT_INDEX: return CODE_RW;
      REG_STATUS, REG_ERRORS, REG_SEGMENT_STATUS, REG_NOT_CAPTURED, REG_SEGMENT_ENTRIES, REG_SEGMENT_TRIGGER,
          REG_SEGMENT_TIME_LO, REG_SEGMENT_TIME_HI:
      return CODE_RO;
      default: return CODE_NONE;
    endcase
  endfunction

  // largest pre-trigger depth for s segments
  static function int unsigned depth_limit(int unsigned s);
    return ENTRIES / s - DEPTH_MARGIN;
  endfunction

  static function bit legal_segment_count(logic [31:0] value);
    return value == 1 || value == 2 || value == 4 || value == 8 || value == 16 || value == 32;
  endfunction

  // a write to a read-write register of the window; returns the expected PSLVERR
  function bit write(logic [15:0] addr, logic [31:0] data);
    case (addr)
      REG_CONFIG: enable = data[0];
      REG_DEPTH: begin
        // the whole word is compared, reserved bits included
        if (data > depth_limit(segment_count)) return 1'b1;
        depth = data[10:0];
      end
      REG_DMA_LO: begin
        if (data[7:0] != 8'd0) return 1'b1;
        dma_base[31:0] = data;
      end
      REG_DMA_HI: dma_base[63:32] = data;
      REG_SEGMENT_COUNT: begin
        if (!legal_segment_count(data) || depth > depth_limit(data)) return 1'b1;
        segment_count = data;
      end
      REG_SEGMENT_INDEX: segment_index = data[4:0];
      default: return 1'b1;
    endcase
    return 1'b0;
  endfunction

  function logic [31:0] read_setting(logic [15:0] addr);
    case (addr)
      REG_CONFIG: return {31'd0, enable};
      REG_DEPTH: return 32'(depth);
      REG_DMA_LO: return dma_base[31:0];
      REG_DMA_HI: return dma_base[63:32];
      REG_SEGMENT_COUNT: return 32'(segment_count);
      REG_SEGMENT_INDEX: return 32'(segment_index);
      default: return '0;
    endcase
  endfunction

  // the capture whose table the registers show in cycle c
  function int unsigned shown_at(longint c);
    int unsigned found = 0;
    foreach (shown_log[i]) if (shown_log[i].since <= c) found = shown_log[i].shown;
    return found;
  endfunction

  // row `index` in cycle c, with present 0 for a segment that has not ended
  function segment_row_t row_at(longint c, int unsigned index, output bit present);
    int unsigned shown = shown_at(c);
    segment_row_t row = '{default: 0};
    int unsigned found = 0;
    present = 1'b0;
    foreach (row_log[i]) begin
      if (row_log[i].shown != shown || row_log[i].row.end_cycle + ROW_DELAY > c) continue;
      if (found == index) begin
        present = 1'b1;
        return row_log[i].row;
      end
      found++;
    end
    return row;
  endfunction

  function int unsigned segments_ended_at(longint c);
    int unsigned shown = shown_at(c);
    int unsigned found = 0;
    foreach (row_log[i]) if (row_log[i].shown == shown && row_log[i].row.end_cycle + ROW_DELAY <= c) found++;
    return found;
  endfunction

  function longint unsigned not_captured_at(longint c);
    int unsigned shown = shown_at(c);
    longint unsigned found = missed_folded.exists(shown) ? missed_folded[shown] : 0;
    foreach (missed_log[i]) begin
      if (missed_log[i].shown == shown && missed_log[i].cycle + MISSED_DELAY <= c && found != NOT_CAPTURED_MAX) found++;
    end
    return found;
  endfunction

  // a segment register in cycle c as its fields lie in the word
  function logic [31:0] segment_register_at(logic [15:0] addr, longint c, int unsigned index);
    segment_row_t row;
    bit present;
    case (addr)
      REG_SEGMENT_STATUS: return 32'(segments_ended_at(c));
      REG_NOT_CAPTURED: return 32'(not_captured_at(c));
      REG_SEGMENT_ENTRIES, REG_SEGMENT_TRIGGER, REG_SEGMENT_TIME_LO, REG_SEGMENT_TIME_HI: begin
        row = row_at(c, index, present);
        if (!present) return '0;
        case (addr)
          REG_SEGMENT_ENTRIES: return {5'd0, 11'(row.oldest), 4'd0, 12'(row.entries)};
          REG_SEGMENT_TRIGGER: return {22'd0, row.group, 3'd0, row.offset};
          REG_SEGMENT_TIME_LO: return row.timestamp[31:0];
          default: return {16'd0, row.timestamp[47:32]};
        endcase
      end
      default: return read_setting(addr);
    endcase
  endfunction

  // the segment_done event of cycle c, whose status bit reads 1 from edge c + 1
  function bit segment_done_in(longint c);
    foreach (row_log[i]) if (row_log[i].row.end_cycle + ROW_DELAY == c) return 1'b1;
    return 1'b0;
  endfunction

  // a read of a segment register that completes at edge r, with SEGMENT_INDEX as the read saw it
  function logic [31:0] segment_read(logic [15:0] addr, longint r, int unsigned index);
    return segment_register_at(addr, r - READ_LAG, index);
  endfunction

  // arm and rearm of edge w are refused while the status reads DRAINING in the last wait state
  function bit arm_refused(longint w);
    pho_pkg::pho_capture_state_e seen;
    int unsigned count_now;
    bit skipped;
    bit exact;
    if (!built) return 1'b0;
    status_at(w - REFUSAL_LAG, seen, count_now, skipped, exact);
    if (!exact) begin
      $error("capture model: arm of edge %0d near the end of a drain, whose status edge is not given", w);
      model_errors++;
    end
    return seen == pho_pkg::CAPTURE_DRAINING;
  endfunction

  protected function void clear_table();
    rows.delete();
    foreach (segment_records[s]) segment_records[s].delete();
  endfunction

  // the state of a segment that has not seen an entry yet
  protected function void open_segment(int unsigned s);
    segment             = s;
    segment_written     = 0;
    segment_report      = '0;
    triggered           = 1'b0;
    marker_pending      = 1'b0;
    marker_from         = 0;
    marker_written      = 1'b0;
    trigger_cycle       = -1;
    trigger_entry_cycle = -1;
    entries_before      = 0;
    pre.delete();
    post.delete();
  endfunction

  protected function void start(longint t);
    state           = pho_pkg::CAPTURE_RUNNING;
    arm_cycle       = t;
    active_depth    = depth;
    active_base     = dma_base;
    active_segments = segment_count;
    span            = ENTRIES / segment_count;
    shown_segments  = active_segments;
    shown_span      = span;
    shown_depth     = active_depth;
    not_captured    = 0;
    missed.delete();
    clear_table();
    open_segment(0);
    shown_id++;
    shown_log.push_back('{shown: shown_id, since: t + STATUS_DELAY});
    if (shown_log.size() > VIEW_LOG_SIZE) void'(shown_log.pop_front());
  endfunction

  // the ended segments drain in order, with the status from edge since on
  protected function void finish(longint t, longint since);
    held.delete();
    for (int unsigned s = 0; s < rows.size(); s++) begin
      for (int unsigned i = 0; i < segment_records[s].size(); i++) held.push_back(segment_records[s][i]);
    end
    count         = held.size();
    end_cycle     = t;
    image_base    = active_base;
    image_arm_cycle = arm_cycle;
    state         = pho_pkg::CAPTURE_DRAINING;
    drain_started = 1'b1;
    error_count   = 0;
    captures_ended++;
    status_change(since, 1'b1, pho_pkg::CAPTURE_DRAINING, 1'b1, count, 1'b0, 1'b0);
    build_image();
  endfunction

  // the row of the current segment, whose last entry is of cycle t
  protected function void end_segment(longint t);
    segment_row_t row;
    row.entries             = pre.size() + post.size();
    row.oldest              = segment * span + (segment_written - row.entries) % span;
    row.offset              = segment_report.offset;
    row.timestamp           = segment_report.timestamp;
    row.group               = segment_report.group;
    row.trigger_cycle       = trigger_cycle;
    row.trigger_entry_cycle = trigger_entry_cycle;
    row.end_cycle           = t;
    if (pre.size() != 0 && pre[0].index != row.oldest || pre.size() == 0 && post[0].index != row.oldest) begin
      $error("capture model: segment %0d oldest entry %0d, its first record was written at %0d", segment,
             row.oldest, pre.size() != 0 ? pre[0].index : post[0].index);
      model_errors++;
    end
    rows.push_back(row);
    row_log.push_back('{shown: shown_id, row: row});
    if (row_log.size() > VIEW_LOG_SIZE) void'(row_log.pop_front());
    foreach (pre[i]) segment_records[segment].push_back(pre[i]);
    foreach (post[i]) segment_records[segment].push_back(post[i]);
    irq_segment = 1'b1;
    if (segment + 1 == active_segments) finish(t, t + STATUS_DELAY);
    else open_segment(segment + 1);
  endfunction

  // a trigger that is not captured counts once no command can take it from the capture
  protected function void count_missed(longint t);
    missed_t miss;
    miss.cycle   = t;
    miss.segment = segment;
    miss.shown   = shown_id;
    missed_pending.push_back(miss);
  endfunction

  protected function void settle_missed(longint t);
    while (missed_pending.size() != 0 && missed_pending[0].cycle + COMMAND_WINDOW <= t) begin
      missed_t miss = missed_pending.pop_front();
      missed.push_back(miss);
      missed_log.push_back(miss);
      // the oldest entry leaves the log as a count of its capture, long after it is readable
      if (missed_log.size() > VIEW_LOG_SIZE) begin
        missed_t old = missed_log.pop_front();
        if (!missed_folded.exists(old.shown)) missed_folded[old.shown] = 0;
        if (missed_folded[old.shown] != NOT_CAPTURED_MAX) missed_folded[old.shown]++;
      end
      if (not_captured != NOT_CAPTURED_MAX) not_captured++;
    end
  endfunction

  // an arm or disarm of cycle t ends a running capture. Its ended segments drain and the one in
  // progress is dropped, and a capture with none ended is abandoned.
  protected function bit end_by_command(longint t);
    if (rows.size() == 0) begin
      state = pho_pkg::CAPTURE_IDLE;
      captures_abandoned++;
      return 1'b0;
    end
    finish(t, t + STATUS_DELAY);
    return 1'b1;
  endfunction

  function logic [127:0] meta_beat(entry_t e);
    logic [127:0] beat = '0;
    beat[15:0]  = 16'(e.lane_valid);
    beat[19:16] = e.group_valid;
    beat[23:20] = e.group_first;
    beat[27:24] = e.group_lost;
    beat[31]    = e.trigger;
    beat[79:32] = 48'((e.cycle - arm_cycle) & CYCLE_MASK);
    return beat;
  endfunction

  protected function void build_image();
    image.delete();
    foreach (held[r]) begin
      for (int unsigned i = 0; i + 1 < record_beats(); i++) begin
        logic [127:0] beat = '0;
        for (int unsigned q = 0; q < 4; q++) begin
          int unsigned lane = 4 * i + q;
          if (lane < num_lanes) beat[32 * q +: 32] = held[r].data[lane];
        end
        image.push_back(beat);
      end
      image.push_back(meta_beat(held[r]));
    end
  endfunction

  // entry of reference cycle t as the alignment delivers it, present 0 without one
  function entry_t entry_of(longint t, pho_ref_align align, output bit present);
    entry_t entry;
    present           = 1'b0;
    entry.data        = '0;
    entry.lane_valid  = '0;
    entry.group_valid = '0;
    entry.group_first = '0;
    entry.group_lost  = '0;
    entry.trigger     = 1'b0;
    entry.cycle       = t;
    entry.index       = 0;
    for (int g = 0; g < GROUPS; g++) begin
      entry.group_valid[g] = align.align[g].word_valid;
      entry.group_first[g] = align.align[g].first_word;
      entry.group_lost[g]  = align.align[g].state == pho_pkg::ALIGN_LOCKED && align.align[g].lost;
      if (align.align[g].word_valid) present = 1'b1;
    end
    if (!present) return entry;
    for (int l = 0; l < LANES; l++) begin
      if (l >= int'(num_lanes) || !align.word[l].valid) continue;
      entry.lane_valid[l] = 1'b1;
      entry.data[l]       = align.word[l].data;
    end
    return entry;
  endfunction

  // reference cycle t through the released call, where acquire is an accepted arm or rearm and
  // trigger a completion of the final level
  function void step(longint t, pho_ref_align align, bit acquire, bit disarm, bit trigger);
    pho_pkg::pho_level_report_t report = '0;
    report.complete = trigger;
    step_segmented(t, align, acquire, 1'b0, disarm, report);
  endfunction

  // reference cycle t, where arm is an accepted arm, rearm an accepted rearm of an armed block
  // and trigger the completion report of the final level
  function void step_segmented(longint t, pho_ref_align align, bit arm, bit rearm, bit disarm,
                               pho_pkg::pho_level_report_t trigger);
    entry_t entry;
    bit present;
    if (!built) return;
    entry = entry_of(t, align, present);
    step_entry(t, present, entry, arm, rearm, disarm, trigger);
  endfunction

  function void step_entry(longint t, bit present, entry_t entry, bit arm, bit rearm, bit disarm,
                           pho_pkg::pho_level_report_t trigger);
    bit acquire;
    if (!built) return;

    // a rearm of a segmented capture acts on the sequencer alone
    acquire = arm || (rearm && !segmented);
    settle_missed(t);
    if (acquire || disarm) missed_pending.delete();
    if (disarm) begin
      if (state == pho_pkg::CAPTURE_RUNNING) begin
        if (!end_by_command(t)) status_change(t + STATUS_DELAY, 1'b1, pho_pkg::CAPTURE_IDLE, 1'b0, 0, 1'b0, 1'b0);
      end
      segmented = 1'b0;
    end
    if (acquire) begin
      if (state == pho_pkg::CAPTURE_RUNNING) void'(end_by_command(t));
      if (state == pho_pkg::CAPTURE_DRAINING) begin
        // ended segments drain, so the arm starts no capture
        arms_skipped++;
        status_change(t + STATUS_DELAY, 1'b0, state, 1'b0, 0, 1'b1, 1'b1);
      end else begin
        if (enable) start(t);
        else state = pho_pkg::CAPTURE_IDLE;
        status_change(t + STATUS_DELAY, 1'b1, enable ? pho_pkg::CAPTURE_RUNNING : pho_pkg::CAPTURE_IDLE,
                      1'b1, 0, 1'b1, 1'b0);
      end
      segmented = enable && segment_count > 1;
    end
    if (state != pho_pkg::CAPTURE_RUNNING) return;

    // the current segment takes the trigger unless it has one, because the trigger's entry,
    // the next one written, lies in it. A trigger whose UI lies past the word popped in its cycle
    // marks the first entry of the next cycle or later, the one that holds the UI.
    if (trigger.complete) begin
      if (!triggered) begin
        triggered      = 1'b1;
        marker_pending = 1'b1;
        marker_from    = trigger.beyond_word ? t + 1 : t;
        trigger_cycle  = t;
        segment_report = trigger;
      end else begin
        count_missed(t);
      end
    end

    if (!present) return;
    entry.trigger = 1'b0;
    entry.cycle   = t;
    entry.index   = segment * span + segment_written % span;
    ram[entry.index]         = entry;
    ram_written[entry.index] = 1'b1;
    segment_written++;

    if (marker_pending && t >= marker_from) begin
      entry.trigger       = 1'b1;
      ram[entry.index]    = entry;
      marker_pending      = 1'b0;
      marker_written      = 1'b1;
      trigger_entry_cycle = t;
    end
    if (!marker_written) begin
      entries_before++;
      pre.push_back(entry);
      if (pre.size() > active_depth) void'(pre.pop_front());
      return;
    end
    post.push_back(entry);
    if (post.size() == span - active_depth) end_segment(t);
  endfunction

  // the last response of the drain has been received at edge e
  function void drain_finished(longint e);
    if (state != pho_pkg::CAPTURE_DRAINING) return;
    state          = pho_pkg::CAPTURE_DONE;
    drain_end_edge = e;
    irq_done       = 1'b1;
    status_change(e + 1, 1'b1, pho_pkg::CAPTURE_DONE, 1'b0, 0, 1'b0, 1'b0, 1'b1);
  endfunction

  function void error_response();
    if (state != pho_pkg::CAPTURE_DRAINING) return;
    if (error_count != 32'hFFFF_FFFF) error_count++;
    irq_error = 1'b1;
  endfunction

  // a record of the image in words, for failure reports
  function string describe(int unsigned beat);
    int unsigned r = beat / record_beats();
    int unsigned k = beat % record_beats();
    if (r >= held.size()) return $sformatf("beat %0d beyond the %0d records", beat, held.size());
    if (k + 1 == record_beats()) begin
      return $sformatf("record %0d (cycle %0d, Ta+%0d, entry %0d%s) metadata", r, held[r].cycle,
                       held[r].cycle - image_arm_cycle, held[r].index, held[r].trigger ? ", trigger" : "");
    end
    return $sformatf("record %0d (cycle %0d, entry %0d) lanes %0d to %0d", r, held[r].cycle, held[r].index, 4 * k,
                     4 * k + 3);
  endfunction

endclass

`endif
