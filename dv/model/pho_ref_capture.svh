`ifndef PHO_REF_CAPTURE_SVH
`define PHO_REF_CAPTURE_SVH

// step(T) runs after the alignment and the sequencer of reference cycle T. The
// drain end comes from the memory side through drain_finished().
class pho_ref_capture;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam int unsigned ENTRIES = pho_pkg::CAPTURE_ENTRIES;
  localparam int unsigned DEPTH_MAX = pho_pkg::PRETRIGGER_MAX;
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

  // register map
  localparam logic [15:0] REG_BASE = 16'h6000;
  localparam logic [15:0] REG_END = 16'h7000;
  localparam logic [15:0] REG_CONFIG = 16'h6000;
  localparam logic [15:0] REG_DEPTH = 16'h6004;
  localparam logic [15:0] REG_DMA_LO = 16'h6008;
  localparam logic [15:0] REG_DMA_HI = 16'h600C;
  localparam logic [15:0] REG_STATUS = 16'h6010;
  localparam logic [15:0] REG_ERRORS = 16'h6014;
  localparam int unsigned IRQ_DRAIN_DONE = 14;
  localparam int unsigned IRQ_DRAIN_ERROR = 15;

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
  } entry_t;

  int unsigned num_lanes;
  bit          built;

  // settings as written
  bit                   enable;
  int unsigned          depth;
  logic [63:0]          dma_base;

  // capture state
  pho_pkg::pho_capture_state_e state;
  longint               arm_cycle;
  int unsigned          active_depth;
  logic [63:0]          active_base;
  bit                   triggered;
  bit                   marker_pending;
  bit                   marker_written;
  longint               trigger_cycle;
  longint               trigger_entry_cycle;
  int unsigned          entries_before;
  entry_t               pre[$];
  entry_t               post[$];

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

  // sticky interrupt status of the drain
  bit                   irq_done;
  bit                   irq_error;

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
    state          = pho_pkg::CAPTURE_IDLE;
    arm_cycle      = 0;
    active_depth   = 0;
    active_base    = '0;
    triggered      = 1'b0;
    marker_pending = 1'b0;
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
      REG_CONFIG, REG_DEPTH, REG_DMA_LO, REG_DMA_HI: return CODE_RW;
      REG_STATUS, REG_ERRORS: return CODE_RO;
      default: return CODE_NONE;
    endcase
  endfunction

  // a write to a read-write register of the window; returns the expected PSLVERR
  function bit write(logic [15:0] addr, logic [31:0] data);
    case (addr)
      REG_CONFIG: enable = data[0];
      REG_DEPTH: begin
        // the whole word is compared, reserved bits included
        if (data > DEPTH_MAX) return 1'b1;
        depth = data[10:0];
      end
      REG_DMA_LO: begin
        if (data[7:0] != 8'd0) return 1'b1;
        dma_base[31:0] = data;
      end
      REG_DMA_HI: dma_base[63:32] = data;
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
      default: return '0;
    endcase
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

  protected function void start(longint t);
    state          = pho_pkg::CAPTURE_RUNNING;
    arm_cycle      = t;
    active_depth   = depth;
    active_base    = dma_base;
    triggered      = 1'b0;
    marker_pending = 1'b0;
    marker_written = 1'b0;
    trigger_cycle  = -1;
    trigger_entry_cycle = -1;
    entries_before = 0;
    pre.delete();
    post.delete();
  endfunction

  protected function void finish(longint t);
    held.delete();
    foreach (pre[i]) held.push_back(pre[i]);
    foreach (post[i]) held.push_back(post[i]);
    count         = held.size();
    end_cycle     = t;
    image_base    = active_base;
    image_arm_cycle = arm_cycle;
    state         = pho_pkg::CAPTURE_DRAINING;
    drain_started = 1'b1;
    error_count   = 0;
    captures_ended++;
    status_change(t + STATUS_DELAY, 1'b1, pho_pkg::CAPTURE_DRAINING, 1'b1, count, 1'b0, 1'b0);
    build_image();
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

  // reference cycle t; acquire is an accepted arm or rearm, trigger a completion of the final level
  function void step(longint t, pho_ref_align align, bit acquire, bit disarm, bit trigger);
    entry_t entry;
    bit present = 1'b0;
    if (!built) return;

    if (disarm && state == pho_pkg::CAPTURE_RUNNING) begin
      state = pho_pkg::CAPTURE_IDLE;
      captures_abandoned++;
      status_change(t + STATUS_DELAY, 1'b1, pho_pkg::CAPTURE_IDLE, 1'b0, 0, 1'b0, 1'b0);
    end
    if (acquire) begin
      if (state == pho_pkg::CAPTURE_DRAINING) begin
        // the capture ended before the arm, so it drains and the arm starts none
        arms_skipped++;
        status_change(t + STATUS_DELAY, 1'b0, state, 1'b0, 0, 1'b1, 1'b1);
      end else begin
        if (enable) begin
          if (state == pho_pkg::CAPTURE_RUNNING) captures_abandoned++;
          start(t);
        end else if (state == pho_pkg::CAPTURE_RUNNING) begin
          // a new acquisition without capture ends the running one
          state = pho_pkg::CAPTURE_IDLE;
          captures_abandoned++;
        end
        status_change(t + STATUS_DELAY, 1'b1, enable ? pho_pkg::CAPTURE_RUNNING : pho_pkg::CAPTURE_IDLE,
                      1'b1, 0, 1'b1, 1'b0);
      end
    end
    if (state != pho_pkg::CAPTURE_RUNNING) return;

    if (trigger && !triggered) begin
      triggered      = 1'b1;
      marker_pending = 1'b1;
      trigger_cycle  = t;
    end

    entry.data        = '0;
    entry.lane_valid  = '0;
    entry.group_valid = '0;
    entry.group_first = '0;
    entry.group_lost  = '0;
    entry.trigger     = 1'b0;
    entry.cycle       = t;
    for (int g = 0; g < GROUPS; g++) begin
      entry.group_valid[g] = align.align[g].word_valid;
      entry.group_first[g] = align.align[g].first_word;
      entry.group_lost[g]  = align.align[g].state == pho_pkg::ALIGN_LOCKED && align.align[g].lost;
      if (align.align[g].word_valid) present = 1'b1;
    end
    if (!present) return;
    for (int l = 0; l < LANES; l++) begin
      if (l >= int'(num_lanes) || !align.word[l].valid) continue;
      entry.lane_valid[l] = 1'b1;
      entry.data[l]       = align.word[l].data;
    end

    if (marker_pending) begin
      entry.trigger       = 1'b1;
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
    if (post.size() == ENTRIES - active_depth) finish(t);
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
      return $sformatf("record %0d (cycle %0d, Ta+%0d%s) metadata", r, held[r].cycle,
                       held[r].cycle - image_arm_cycle, held[r].trigger ? ", trigger" : "");
    end
    return $sformatf("record %0d (cycle %0d) lanes %0d to %0d", r, held[r].cycle, 4 * k, 4 * k + 3);
  endfunction

endclass

`endif
