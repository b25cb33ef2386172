`ifndef PHO_REF_TOP_SVH
`define PHO_REF_TOP_SVH

// Writes that complete at edge W must reach write() before step(W), because
// commands and unshadowed settings act on reference cycle W.
class pho_ref_top;

  localparam int unsigned LANES = pho_pkg::MAX_LANES;
  localparam int unsigned GROUPS = pho_pkg::NUM_GROUPS;
  localparam int unsigned MATCHERS = pho_pkg::NUM_LANE_MATCHERS;
  localparam int unsigned LEVELS = pho_pkg::NUM_LEVELS;
  localparam int unsigned OUTPUTS = pho_pkg::NUM_TRIG_OUT;
  localparam int unsigned XTRIGS = pho_pkg::NUM_XTRIG;
  localparam int unsigned HISTORY = 64;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  // register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_SEQ_CONFIG = 16'h0018;
  localparam logic [15:0] REG_LANE_BASE = 16'h0100;
  localparam logic [15:0] REG_GROUP_BASE = 16'h0200;
  localparam logic [15:0] REG_MATCH_BASE = 16'h1000;
  localparam logic [15:0] REG_LEVEL_BASE = 16'h2000;
  localparam logic [15:0] REG_TRIG_BASE = 16'h3000;
  localparam logic [15:0] REG_XTRIG_BASE = 16'h3010;
  localparam int unsigned LANE_STRIDE = 'h10;
  localparam int unsigned GROUP_STRIDE = 'h40;
  localparam int unsigned MATCH_STRIDE = 'h20;
  localparam int unsigned MATCH_HIT_COUNT = 'h14;
  localparam int unsigned LEVEL_STRIDE = 'h40;
  localparam logic [31:0] ID_VALUE = 32'h5048_4F54;
  localparam int unsigned ACCESS_CYCLES = 3;
  localparam int unsigned COMMIT_HOLD = 21;
  localparam int unsigned LINKS = pho_pkg::NUM_LINKS;

  // control bits
  localparam int unsigned CTRL_ARM = 0;
  localparam int unsigned CTRL_DISARM = 1;
  localparam int unsigned CTRL_REARM = 2;
  localparam int unsigned CTRL_COMMIT = 3;
  localparam int unsigned CTRL_CLEAR_HITS = 4;
  localparam int unsigned CTRL_CLEAR_SUPPRESSED = 5;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct {
    longint          out_edge;
    longint          cycle;
    int unsigned     out;
    int unsigned     level;
    int unsigned     offset;
    longint unsigned timestamp;
    int unsigned     group;
  } trigger_t;

  typedef struct {
    longint          cycle;
    int unsigned     level;
    int unsigned     offset;
    int unsigned     group;
    longint unsigned timestamp;
  } completion_t;

  pho_phy       phy;
  pho_ref_align align;
  pho_ref_match match;
  pho_ref_seq   seq;
  pho_ref_dict  dict;
  pho_ref_group group;
  pho_ref_capture capture;
  pho_ref_prbs  prbs;
  pho_ref_xlink link;
  int unsigned  num_lanes;
  bit           dict_en;

  // register images
  pho_pkg::pho_lane_cfg_t    lane_cfg[LANES];
  pho_pkg::pho_group_cfg_t   group_cfg[GROUPS];
  pho_ref_seq::level_cfg_t   level_shadow;
  pho_pkg::pho_seq_cfg_t     seq_shadow;
  pho_pkg::pho_trig_out_cfg_t trig_shadow[OUTPUTS];
  pho_pkg::pho_trig_out_cfg_t trig_active[OUTPUTS];
  pho_pkg::pho_xtrig_cfg_t   xtrig_shadow[XTRIGS];
  pho_pkg::pho_xtrig_cfg_t   xtrig_active[XTRIGS];

  // commands for the next step
  bit cmd_arm;
  bit cmd_disarm;
  bit cmd_rearm;
  bit cmd_commit;
  bit cmd_clear_hits;
  bit cmd_clear_suppressed;
  bit cmd_realign[GROUPS];

  // counters, with the hits of recent reference cycles for clears and reads
  longint unsigned hit_count[MATCHERS];
  longint unsigned suppressed_count[GROUPS];
  protected int unsigned     hit_recent[HISTORY][MATCHERS];
  protected int unsigned     suppressed_recent[HISTORY][GROUPS];
  protected longint unsigned hit_snapshot[HISTORY][MATCHERS];
  protected longint unsigned suppressed_snapshot[HISTORY][GROUPS];
  protected int              skew_snapshot[HISTORY][LANES];
  protected pho_pkg::pho_align_state_e state_snapshot[HISTORY][GROUPS];
  protected int unsigned     ref_lane_snapshot[HISTORY][GROUPS];
  protected int unsigned     phase_snapshot[HISTORY][GROUPS];
  protected int unsigned     level_snapshot[HISTORY];

  // positions and cross-triggers
  logic [pho_pkg::TIMESTAMP_W-1:0] anchor[GROUPS];
  logic [pho_pkg::TIMESTAMP_W-1:0] position_base[GROUPS];
  bit                              xtrig_last[XTRIGS];
  bit [XTRIGS-1:0]                 xtrig_event;

  // rearms that acted on the sequencer alone during a segmented capture
  int unsigned                     segmented_rearms;
  // arm, disarm and accepted rearm of the last step, in bits 0 to 2
  bit [2:0]                        step_commands;
  // link sources of the cross-trigger inputs
  bit                              xtrig_source_shadow[XTRIGS];
  bit                              xtrig_source_active[XTRIGS];
  logic [OUTPUTS-1:0]              link_mask_shadow[XTRIGS];
  logic [OUTPUTS-1:0]              link_mask_active[XTRIGS];
  bit                              link_value[XTRIGS];
  logic [OUTPUTS-1:0]              link_last[XTRIGS];

  // link ports sampled at the edge of the next step, and the transmit port expected at its edge
  bit                                                  link_sync_in;
  logic [LINKS-1:0]                                    link_rx_valid;
  logic [LINKS-1:0][OUTPUTS-1:0]                       link_rx_mask;
  logic [LINKS-1:0][pho_pkg::LINK_TIME_W-1:0]          link_rx_tag;
  bit                                                  link_tx_valid;
  logic [OUTPUTS-1:0]                                  link_tx_mask;
  logic [pho_pkg::LINK_TIME_W-1:0]                     link_tx_tag;
  logic [OUTPUTS-1:0]                                  link_released[LINKS];

  // releases that met a commit of their input's source, by the input's source after it
  longint      link_commit_meets[$];
  int unsigned link_source_events;

  // what the link did in the last step, for coverage and the regression counters: the age class
  // of each judged message (0 up to L-2, 1 at L-1, 2 at L, 3 beyond, -1 none), the sync mode of
  // an aligning pulse (-1 none), and a commit in the cycle of a release on a link input
  int              link_age_class_now[LINKS];
  int              link_align_mode_now;
  bit              link_commit_meet_now;
  bit              link_commit_source_now;
  longint unsigned link_age_class_total[4];
  longint unsigned link_align_mode_total[2];
  longint unsigned link_commit_meet_total;
  protected logic [31:0] link_snapshot[HISTORY][16];
  protected logic [15:0] link_write_addr[$];
  protected logic [31:0] link_write_data[$];

  // results
  longint      first_cycle;
  longint      cycle;
  bit [31:0]   lane_hit[MATCHERS];
  trigger_t    expected[$];
  completion_t completion_log[$];
  longint      commit_log[$];
  longint      trigger_cycles[$];
  longint      first_word_log[GROUPS][$];
  longint      stream_first_log[GROUPS][$];
  int unsigned model_errors;

  // totals of what the stimulus reached, over the whole run
  typedef enum int {
    OVERFLOW_LOCKED,
    OVERFLOW_SEARCH,
    OVERFLOW_SETTLE,
    OVERFLOW_LOST
  } overflow_state_e;

  int unsigned overflow_in_state[GROUPS][4];
  longint      first_lost_overflow[GROUPS];
  longint      overflow_cycles[GROUPS][$];
  bit          stopped_since_lock[LANES];
  int unsigned loss_by_marker;
  int unsigned loss_by_down;
  int unsigned loss_by_overflow;
  int unsigned auto_realigns;
  int unsigned realign_commands;
  int unsigned commits_armed;
  longint unsigned offset_events[pho_pkg::WORD_W];
  int unsigned dense_words;
  int unsigned four_advances;
  longint unsigned xtrig_events;

  function new(pho_phy phy, int unsigned num_lanes = LANES);
    this.phy       = phy;
    this.num_lanes = num_lanes;
    this.align     = new(phy, num_lanes);
    this.match     = new();
    this.seq       = new();
    this.dict      = new(this.seq);
    this.group     = new();
    this.capture   = new(num_lanes);
    this.prbs      = new(phy, num_lanes);
    this.link      = new();
    this.dict_en   = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < 4; k++) overflow_in_state[g][k] = 0;
      first_lost_overflow[g] = -1;
    end
    foreach (offset_events[o]) offset_events[o] = 0;
    segmented_rearms = 0;
    foreach (link_age_class_total[c]) link_age_class_total[c] = 0;
    foreach (link_align_mode_total[m]) link_align_mode_total[m] = 0;
    link_commit_meet_total = 0;
    reset(0);
  endfunction

  // overflows by the state the group was in, and the cause of each loss
  protected function void tally_alignment(longint t, int unsigned overflows_before[GROUPS],
                                          bit lost_before[GROUPS]);
    for (int g = 0; g < GROUPS; g++) begin
      int unsigned overflows = align.overflow_count[g] - overflows_before[g];
      overflow_state_e where;
      case (align.align[g].state)
        pho_pkg::ALIGN_SEARCH: where = OVERFLOW_SEARCH;
        pho_pkg::ALIGN_SETTLE: where = OVERFLOW_SETTLE;
        default: where = lost_before[g] ? OVERFLOW_LOST : OVERFLOW_LOCKED;
      endcase
      overflow_in_state[g][where] += overflows;
      if (overflows != 0 && where != OVERFLOW_LOST && overflow_cycles[g].size() < 16) overflow_cycles[g].push_back(t);
      if (where == OVERFLOW_LOST && overflows != 0 && first_lost_overflow[g] < 0) first_lost_overflow[g] = t;
      if (align.loss_event[g]) begin
        bit down = 1'b0;
        bit stopped = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (!align.in_group(g, l)) continue;
          if (align.lane_down[l]) down = 1'b1;
          if (stopped_since_lock[l]) stopped = 1'b1;
        end
        if (overflows != 0) loss_by_overflow++;
        else if (down || stopped) loss_by_down++;
        else loss_by_marker++;
        if (align.cfg[g].auto_realign) auto_realigns++;
      end
      if (cmd_realign[g] && lost_before[g]) realign_commands++;
    end

    // a lane that drops words makes the marker check fail too, which is not a slip
    for (int l = 0; l < LANES && l < int'(num_lanes); l++) begin
      bit locked_now = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        if (align.in_group(g, l) && align.state[g] == pho_pkg::ALIGN_LOCKED && !align.lost[g]) locked_now = 1'b1;
      end
      if (phy.lanes[l].stopped) stopped_since_lock[l] = 1'b1;
      else if (!locked_now) stopped_since_lock[l] = 1'b0;
    end
  endfunction

  // events that reach the sequencer, by offset, and completions of one word
  protected function void tally_events();
    bit [31:0] any = '0;
    for (int m = 0; m < MATCHERS; m++) begin
      any |= lane_hit[m];
      for (int o = 0; o < pho_pkg::WORD_W; o++) offset_events[o] += lane_hit[m][o];
    end
    if (popcount(any) >= 16) dense_words++;
    if (seq.completions.size() >= 4) four_advances++;
    xtrig_events += popcount(32'(xtrig_event));
  endfunction

  // the build's units; a unit that is not built answers its window with an error
  function void set_build(bit dict_built, bit capture_built);
    dict_en       = dict_built;
    capture.built = capture_built;
  endfunction

  // a completion of the final level in the last step, the trigger of a capture
  function bit final_completion();
    return final_report().complete;
  endfunction

  // its report, which a segment's row keeps
  function pho_pkg::pho_level_report_t final_report();
    pho_pkg::pho_level_report_t report = '0;
    foreach (seq.completions[i]) begin
      if (seq.completions[i].level == seq.active_seq.final_level || seq.completions[i].level == LEVELS - 1) begin
        report.complete  = 1'b1;
        report.offset    = seq.completions[i].offset;
        report.beyond_word = seq.completions[i].beyond_word;
        report.group     = seq.completions[i].group;
        report.timestamp = seq.completions[i].timestamp;
        return report;
      end
    end
    return report;
  endfunction

  // reset of the block; the first reference cycle after it is first
  function void reset(longint first);
    align.reset();
    for (int g = 0; g < GROUPS; g++) align.cfg_port[g] = '0;
    for (int l = 0; l < LANES; l++) align.down_limit[l] = 0;
    match.reset();
    seq.reset();
    dict.reset(first);
    group.reset(first);
    capture.reset();
    prbs.reset();
    for (int l = 0; l < LANES; l++) lane_cfg[l] = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_cfg[g]        = '0;
      anchor[g]           = '0;
      position_base[g]    = '0;
      suppressed_count[g] = 0;
      cmd_realign[g]      = 1'b0;
    end
    level_shadow = '0;
    seq_shadow   = '0;
    for (int k = 0; k < OUTPUTS; k++) begin
      trig_shadow[k] = '0;
      trig_active[k] = '0;
    end
    for (int i = 0; i < XTRIGS; i++) begin
      xtrig_shadow[i] = '0;
      xtrig_active[i] = '0;
      xtrig_last[i]   = 1'b0;
      xtrig_source_shadow[i] = 1'b0;
      xtrig_source_active[i] = 1'b0;
      link_mask_shadow[i]    = '0;
      link_mask_active[i]    = '0;
      link_value[i]          = 1'b0;
      link_last[i]           = '0;
    end
    link_reset();
    xtrig_event = '0;
    for (int m = 0; m < MATCHERS; m++) begin
      hit_count[m] = 0;
      lane_hit[m]  = '0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      for (int m = 0; m < MATCHERS; m++) begin
        hit_recent[h][m]   = 0;
        hit_snapshot[h][m] = 0;
      end
      for (int g = 0; g < GROUPS; g++) begin
        suppressed_recent[h][g]   = 0;
        suppressed_snapshot[h][g] = 0;
        state_snapshot[h][g]      = pho_pkg::ALIGN_DISABLED;
        ref_lane_snapshot[h][g]   = 0;
        phase_snapshot[h][g]      = 0;
      end
      for (int l = 0; l < LANES; l++) skew_snapshot[h][l] = 0;
      level_snapshot[h] = 0;
    end
    cmd_arm              = 1'b0;
    cmd_disarm           = 1'b0;
    cmd_rearm            = 1'b0;
    cmd_commit           = 1'b0;
    cmd_clear_hits       = 1'b0;
    cmd_clear_suppressed = 1'b0;
    expected.delete();
    first_cycle = first;
    cycle       = first - 1;
  endfunction

  static function int unsigned popcount(bit [31:0] value);
    int unsigned count = 0;
    for (int o = 0; o < 32; o++) count += value[o];
    return count;
  endfunction

  static function longint unsigned saturate(longint unsigned value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  // register decode, every address outside the tables answers with an error
  function access_e access(logic [15:0] addr);
    int unsigned offset;
    if (addr[1:0] != 2'b00) return ACCESS_NONE;
    case (addr)
      REG_ID, REG_BUILD, REG_STATUS: return ACCESS_RO;
      REG_CONTROL: return ACCESS_WO;
      REG_IRQ_STATUS: return ACCESS_W1C;
      REG_IRQ_ENABLE, REG_SEQ_CONFIG: return ACCESS_RW;
      default: ;
    endcase
    if (addr >= REG_LANE_BASE && addr < REG_LANE_BASE + LANE_STRIDE * num_lanes) begin
      offset = (addr - REG_LANE_BASE) % LANE_STRIDE;
      if (offset == 0) return ACCESS_RW;
      if (offset == 4) return ACCESS_RO;
      return ACCESS_NONE;
    end
    if (addr >= REG_GROUP_BASE && addr < REG_GROUP_BASE + GROUP_STRIDE * GROUPS) begin
      offset = (addr - REG_GROUP_BASE) % GROUP_STRIDE;
      if (offset <= 'h14) return ACCESS_RW;
      if (offset == 'h18 || offset == 'h24) return ACCESS_RO;
      if (offset == 'h1C) return ACCESS_W1C;
      if (offset == 'h20) return ACCESS_WO;
      return ACCESS_NONE;
    end
    if (addr >= REG_MATCH_BASE && addr < REG_MATCH_BASE + MATCH_STRIDE * 4 * num_lanes) begin
      offset = (addr - REG_MATCH_BASE) % MATCH_STRIDE;
      if (offset <= 'h10) return ACCESS_RW;
      if (offset == MATCH_HIT_COUNT) return ACCESS_RO;
      return ACCESS_NONE;
    end
    if (addr >= REG_LEVEL_BASE && addr < REG_LEVEL_BASE + LEVEL_STRIDE * LEVELS) begin
      offset = (addr - REG_LEVEL_BASE) % LEVEL_STRIDE;
      if (offset <= 'h24) return ACCESS_RW;
      return ACCESS_NONE;
    end
    if (addr >= REG_TRIG_BASE && addr < REG_XTRIG_BASE + 4 * XTRIGS) return ACCESS_RW;
    if (pho_ref_group::mapped(addr)) return pho_ref_group::read_only(addr) ? ACCESS_RO : ACCESS_RW;
    // the dictionary's codes follow the order of access_e
    if (addr >= pho_ref_dict::REG_BASE && addr < pho_ref_dict::REG_END) begin
      return dict_en ? access_e'(dict.access_code(addr)) : ACCESS_NONE;
    end
    if (addr >= pho_ref_capture::REG_BASE && addr < pho_ref_capture::REG_END) return access_e'(capture.access_code(addr));
    if (pho_ref_prbs::mapped_block(addr, LANES)) return access_e'(prbs.access_code(addr));
    if (link_mapped(addr)) return link_access(addr);
    return ACCESS_NONE;
  endfunction

  // writes that wait for a commit in flight
  function bit shadowed(logic [15:0] addr, logic [31:0] data);
    access_e kind = access(addr);
    if (kind != ACCESS_RW) return addr == REG_CONTROL && data[CTRL_COMMIT];
    if (pho_ref_dict::is_shadowed(addr)) return 1'b1;
    if (pho_ref_group::is_shadowed(addr)) return 1'b1;
    if (addr == REG_SEQ_CONFIG) return 1'b1;
    if (addr >= REG_MATCH_BASE && addr < REG_LEVEL_BASE) return 1'b1;
    if (addr >= REG_LEVEL_BASE && addr < REG_TRIG_BASE) return 1'b1;
    return addr >= REG_TRIG_BASE && addr < REG_XTRIG_BASE + 4 * XTRIGS;
  endfunction

  // selector values outside the range of their kind are refused
  function bit selector_refused(logic [31:0] data);
    pho_pkg::pho_selector_cfg_t selector = unpack_selector(data);
    case (selector.kind)
      pho_pkg::SEL_LANE_MATCH: return selector.index >= 4 * num_lanes;
      pho_pkg::SEL_GROUP_MATCH: return selector.index >= pho_pkg::NUM_GROUP_MATCHERS;
      pho_pkg::SEL_XTRIG: return selector.index >= XTRIGS;
      pho_pkg::SEL_DICT: return 1'b0;
      pho_pkg::SEL_PRBS: return selector.index >= num_lanes;
      default: return 1'b1;
    endcase
  endfunction

  static function pho_pkg::pho_selector_cfg_t unpack_selector(logic [31:0] data);
    pho_pkg::pho_selector_cfg_t selector;
    selector.kind         = pho_pkg::pho_sel_kind_e'({data[30], data[1:0]});
    selector.index        = data[7:2];
    selector.dict_id      = data[18:8];
    selector.dict_id_mask = data[29:19];
    return selector;
  endfunction

  static function logic [31:0] pack_selector(pho_pkg::pho_selector_cfg_t selector);
    return {1'b0, selector.kind[2], selector.dict_id_mask, selector.dict_id, selector.index, selector.kind[1:0]};
  endfunction

  // register words
  static function logic [31:0] pack_lane(bit invert, bit msb_first, int unsigned down_limit);
    return {16'd0, 8'(down_limit), 6'd0, msb_first, invert};
  endfunction

  static function logic [31:0] pack_group(bit enable, bit auto_realign, int unsigned first_lane,
                                          int unsigned lane_count, int unsigned marker_len);
    return {9'd0, 7'(marker_len), 3'd0, 5'(lane_count), 4'(first_lane), 2'd0, auto_realign,
            enable};
  endfunction

  static function logic [31:0] pack_match(int unsigned length, bit not_equal, bit chain = 1'b0);
    return {19'd0, chain, 3'd0, not_equal, 1'b0, 7'(length)};
  endfunction

  static function logic [31:0] pack_level(int unsigned restart_level, int unsigned distance_group);
    return {22'd0, 2'(distance_group), 5'd0, 3'(restart_level)};
  endfunction

  static function logic [31:0] pack_seq(int unsigned final_level, bit continuous);
    return {23'd0, continuous, 5'd0, 3'(final_level)};
  endfunction

  static function logic [31:0] pack_trig(bit enable, int unsigned level);
    return {21'd0, 3'(level), 7'd0, enable};
  endfunction

  static function logic [31:0] pack_xtrig(bit enable, bit invert, bit edge_detect, bit source = 1'b0,
                                          logic [3:0] link_mask = '0);
    return {24'd0, link_mask, source, edge_detect, invert, enable};
  endfunction

  static function int lane_skew_field(logic [31:0] data);
    return int'(signed'(data[9:0]));
  endfunction

  // effect of one APB write at its completion edge; returns the expected PSLVERR
  function bit write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    access_e kind = access(addr);
    int unsigned offset;
    int unsigned index;
    if (kind == ACCESS_NONE || kind == ACCESS_RO) return 1'b1;
    if (strb != 4'hF) return 1'b1;
    if (addr >= pho_ref_dict::REG_BASE && addr < pho_ref_dict::REG_END) return dict.write(addr, data);
    if (addr >= pho_ref_capture::REG_BASE && addr < pho_ref_capture::REG_END) return capture.write(addr, data);
    if (pho_ref_prbs::mapped_block(addr, LANES)) return prbs.write(addr, data);
    if (link_mapped(addr)) return link_write(addr, data);
    if (pho_ref_group::mapped(addr)) begin
      group.write(addr, data);
      return 1'b0;
    end

    if (addr == REG_CONTROL) begin
      if (data[CTRL_DISARM] && (data[CTRL_ARM] || data[CTRL_REARM])) return 1'b1;
      if ((data[CTRL_ARM] || data[CTRL_REARM]) && capture.arm_refused(cycle + 1)) return 1'b1;
      cmd_arm              |= data[CTRL_ARM];
      cmd_disarm           |= data[CTRL_DISARM];
      cmd_rearm            |= data[CTRL_REARM];
      cmd_commit           |= data[CTRL_COMMIT];
      cmd_clear_hits       |= data[CTRL_CLEAR_HITS];
      cmd_clear_suppressed |= data[CTRL_CLEAR_SUPPRESSED];
      return 1'b0;
    end
    if (addr == REG_IRQ_STATUS) prbs.write_irq_status(data);
    if (addr == REG_IRQ_STATUS) link.write_irq_status(data);
    if (addr == REG_IRQ_ENABLE || addr == REG_IRQ_STATUS) return 1'b0;
    if (addr == REG_SEQ_CONFIG) begin
      seq_shadow.final_level = data[2:0];
      seq_shadow.continuous  = data[8];
      return 1'b0;
    end

    if (addr >= REG_LANE_BASE && addr < REG_GROUP_BASE) begin
      index = (addr - REG_LANE_BASE) / LANE_STRIDE;
      lane_cfg[index].invert     = data[0];
      lane_cfg[index].msb_first  = data[1];
      lane_cfg[index].down_limit = data[15:8];
      prbs.lane_setting(index, data[0], data[1]);
      return 1'b0;
    end

    if (addr >= REG_GROUP_BASE && addr < REG_GROUP_BASE + GROUP_STRIDE * GROUPS) begin
      index  = (addr - REG_GROUP_BASE) / GROUP_STRIDE;
      offset = (addr - REG_GROUP_BASE) % GROUP_STRIDE;
      if (offset == 'h20) begin
        cmd_realign[index] |= data[0];
        return 1'b0;
      end
      if (offset == 'h1C) return 1'b0;
      if (align.state[index] != pho_pkg::ALIGN_DISABLED) begin
        // only clearing enable reaches an enabled group
        if (offset == 'h00) group_cfg[index].enable = data[0];
        return 1'b0;
      end
      case (offset)
        'h00: begin
          group_cfg[index].enable       = data[0];
          group_cfg[index].auto_realign = data[1];
          group_cfg[index].first_lane   = data[7:4];
          group_cfg[index].lane_count   = data[12:8];
          group_cfg[index].marker_len   = data[22:16];
        end
        'h04: group_cfg[index].marker[31:0] = data;
        'h08: group_cfg[index].marker[63:32] = data;
        'h0C: group_cfg[index].marker_mask[31:0] = data;
        'h10: group_cfg[index].marker_mask[63:32] = data;
        'h14: group_cfg[index].marker_period = data[15:0];
        default: ;
      endcase
      return 1'b0;
    end

    if (addr >= REG_MATCH_BASE && addr < REG_LEVEL_BASE) begin
      index  = (addr - REG_MATCH_BASE) / MATCH_STRIDE;
      offset = (addr - REG_MATCH_BASE) % MATCH_STRIDE;
      case (offset)
        'h00: match.shadow[index].pattern[31:0] = data;
        'h04: match.shadow[index].pattern[63:32] = data;
        'h08: match.shadow[index].mask[31:0] = data;
        'h0C: match.shadow[index].mask[63:32] = data;
        'h10: begin
          match.shadow[index].length    = data[6:0];
          match.shadow[index].not_equal = data[8];
          match.shadow[index].chain     = index % 2 == 1 && data[12];
        end
        default: ;
      endcase
      return 1'b0;
    end

    if (addr >= REG_LEVEL_BASE && addr < REG_TRIG_BASE) begin
      index  = (addr - REG_LEVEL_BASE) / LEVEL_STRIDE;
      offset = (addr - REG_LEVEL_BASE) % LEVEL_STRIDE;
      case (offset)
        'h00, 'h04, 'h08, 'h0C: begin
          if (selector_refused(data)) return 1'b1;
          level_shadow[index].selector[offset / 4] = unpack_selector(data);
        end
        'h10: level_shadow[index].truth_table = data[15:0];
        'h14: level_shadow[index].count = data;
        'h18: level_shadow[index].min_distance = data;
        'h1C: level_shadow[index].max_distance = data;
        'h20: level_shadow[index].timeout = data;
        'h24: begin
          level_shadow[index].restart_level  = data[2:0];
          level_shadow[index].distance_group = data[9:8];
        end
        default: ;
      endcase
      return 1'b0;
    end

    if (addr >= REG_TRIG_BASE && addr < REG_XTRIG_BASE) begin
      index = (addr - REG_TRIG_BASE) / 4;
      trig_shadow[index].enable = data[0];
      trig_shadow[index].level  = data[10:8];
      return 1'b0;
    end
    if (addr >= REG_XTRIG_BASE && addr < REG_XTRIG_BASE + 4 * XTRIGS) begin
      index = (addr - REG_XTRIG_BASE) / 4;
      xtrig_shadow[index].enable      = data[0];
      xtrig_shadow[index].invert      = data[1];
      xtrig_shadow[index].edge_detect = data[2];
      xtrig_source_shadow[index]      = data[3];
      link_mask_shadow[index]         = data[7:4];
      return 1'b0;
    end
    return 1'b0;
  endfunction

  // snapshots of recent reference cycles
  function bit in_history(longint c);
    return c <= cycle && c > cycle - HISTORY;
  endfunction

  static function int unsigned slot(longint c);
    return int'(c & (HISTORY - 1));
  endfunction

  function longint unsigned hit_count_at(int unsigned m, longint c);
    if (c < first_cycle) return 0;
    if (!in_history(c)) $fatal(1, "model: hit count of cycle %0d not kept", c);
    return hit_snapshot[slot(c)][m];
  endfunction

  function longint unsigned suppressed_count_at(int unsigned g, longint c);
    if (c < first_cycle) return 0;
    if (!in_history(c)) $fatal(1, "model: suppressed count of cycle %0d not kept", c);
    return suppressed_snapshot[slot(c)][g];
  endfunction

  function int skew_at(int unsigned l, longint c);
    if (c < first_cycle) return 0;
    if (!in_history(c)) $fatal(1, "model: skew of cycle %0d not kept", c);
    return skew_snapshot[slot(c)][l];
  endfunction

  // level for the next reference cycle, after any pending restart, and 0 while disarmed
  function int unsigned level_at(longint c);
    if (c < first_cycle || !in_history(c)) return 0;
    return level_snapshot[slot(c)];
  endfunction

  function void status_at(int unsigned g, longint c, output pho_pkg::pho_align_state_e state,
                          output int unsigned ref_lane, output int unsigned phase);
    state    = pho_pkg::ALIGN_DISABLED;
    ref_lane = 0;
    phase    = 0;
    if (c < first_cycle || !in_history(c)) return;
    state    = state_snapshot[slot(c)][g];
    ref_lane = ref_lane_snapshot[slot(c)][g];
    phase    = phase_snapshot[slot(c)][g];
  endfunction

  // the pop of a group must come with the last sampling of aligned bit 31 over its lanes
  protected function void check_pop_cycle(int unsigned g, longint t);
    longint n = align.word_index[g];
    longint latest = -1;
    for (int l = 0; l < LANES; l++) begin
      longint bit31;
      int w;
      if (!align.in_group(g, l)) continue;
      bit31 = 32 * n + 31 + align.lane_delta[l];
      w = int'(bit31 >>> 5);
      if (align.kept_cycle(l, w) < 0) begin
        $error("model: group %0d word %0d lane %0d has no record of bit 31", g, n, l);
        model_errors++;
        return;
      end
      if (align.kept_cycle(l, w) > latest) latest = align.kept_cycle(l, w);
    end
    if (latest != t) begin
      $error("model: group %0d word %0d popped in %0d, last sampling at %0d", g, n, t, latest);
      model_errors++;
    end
  endfunction

  // every bit delivered in t was last sampled over the group's lanes at edge t, and the previous
  // frontier lies in the first word not yet popped
  protected function void check_reference_cycle(int unsigned g, longint t);
    longint n = align.align[g].word_valid ? align.word_index[g] : align.next_word[g];
    longint offset_in_word = align.frontier_last[g] - 32 * n;
    for (longint b = align.frontier_last[g]; b < align.frontier[g]; b++) begin
      longint latest = -1;
      for (int l = 0; l < LANES; l++) begin
        longint sampled;
        if (!align.in_group(g, l)) continue;
        sampled = align.aligned_bit_cycle(l, b);
        if (sampled < 0) begin
          $error("model: group %0d aligned bit %0d lane %0d has no record", g, b, l);
          model_errors++;
          return;
        end
        if (sampled > latest) latest = sampled;
      end
      if (latest != t) begin
        $error("model: group %0d aligned bit %0d delivered in %0d, last sampling at %0d", g, b, t, latest);
        model_errors++;
        return;
      end
    end
    if (offset_in_word < 0 || offset_in_word > 31) begin
      $error("model: group %0d frontier %0d before cycle %0d lies outside word %0d", g, align.frontier_last[g], t, n);
      model_errors++;
    end
  endfunction

  protected function void clear_counters(bit hits, bit suppressed, longint t);
    // keep the hits of reference cycles t-10 and later
    for (int m = 0; m < MATCHERS && hits; m++) begin
      longint unsigned total = 0;
      for (longint c = t - 10; c < t; c++) begin
        if (c < first_cycle) continue;
        total = saturate(total + hit_recent[slot(c)][m]);
        hit_snapshot[slot(c)][m] = total;
      end
      hit_count[m] = total;
    end
    for (int g = 0; g < GROUPS && suppressed; g++) begin
      longint unsigned total = 0;
      for (longint c = t - 10; c < t; c++) begin
        if (c < first_cycle) continue;
        total = saturate(total + suppressed_recent[slot(c)][g]);
        suppressed_snapshot[slot(c)][g] = total;
      end
      suppressed_count[g] = total;
    end
  endfunction

  // reference cycle t; xtrig holds the cross-trigger inputs sampled at edge t
  function void step(longint t, logic [XTRIGS-1:0] xtrig);
    pho_ref_seq::lane_hit_t             packed_hits;
    pho_ref_seq::base_ui_t              base_ui;
    logic [GROUPS-1:0]                  word_valid;
    pho_ref_seq::start_t                start;
    pho_ref_seq::phase_t                phase;
    pho_ref_seq::match_cfg_t            match_shadow;
    pho_ref_seq::group_match_cfg_t      group_match_shadow;
    bit                                 acquire;
    bit                                 rearm;
    int unsigned                        overflows_before[GROUPS];
    bit                                 lost_before[GROUPS];

    if (t != cycle + 1) $fatal(1, "model: reference cycle %0d after %0d", t, cycle);
    cycle = t;

    // link: the ring and the release of this cycle, and the message sent at this edge
    link_step(t);

    // alignment under the settings of this cycle
    for (int g = 0; g < GROUPS; g++) begin
      align.cfg_port[g] = group_cfg[g];
      align.realign[g]  = cmd_realign[g];
    end
    for (int l = 0; l < LANES; l++) align.down_limit[l] = lane_cfg[l].down_limit;
    for (int g = 0; g < GROUPS; g++) begin
      overflows_before[g] = align.overflow_count[g];
      lost_before[g]      = align.state[g] == pho_pkg::ALIGN_LOCKED && align.lost[g];
    end
    align.step(t);
    tally_alignment(t, overflows_before, lost_before);
    for (int g = 0; g < GROUPS; g++) begin
      align.realign[g] = 1'b0;
      if (align.align[g].word_valid) check_pop_cycle(g, t);
      if (align.delivers[g]) check_reference_cycle(g, t);
      if (align.align[g].first_word) first_word_log[g].push_back(t);
      if (align.align[g].stream_first) stream_first_log[g].push_back(t);
    end
    model_errors += align.frontier_errors;
    align.frontier_errors = 0;

    // checkers on the ingress words of this cycle, error events of its aligned words
    prbs.step(t, align);

    // commit reaches every unit at the same reference cycle
    if (cmd_commit) begin
      match.commit();
      dict.commit();
      group.commit();
      for (int k = 0; k < OUTPUTS; k++) trig_active[k] = trig_shadow[k];
      for (int i = 0; i < XTRIGS; i++) begin
        if (xtrig_source_active[i] != xtrig_source_shadow[i] && link_released[i] != '0) begin
          link_commit_meets.push_back(t);
          link_commit_source_now = 1'b1;
        end
        if ((xtrig_source_active[i] || xtrig_source_shadow[i]) && link_released[i] != '0) link_commit_meet_now = 1'b1;
        xtrig_active[i]        = xtrig_shadow[i];
        xtrig_source_active[i] = xtrig_source_shadow[i];
        link_mask_active[i]    = link_mask_shadow[i];
      end
      commit_log.push_back(t);
      if (seq.armed) commits_armed++;
      if (link_commit_meet_now) link_commit_meet_total++;
    end
    match.step(align.window);
    dict.step(t, align, cmd_clear_hits);
    group.step(t, align, cmd_clear_hits);

    // suppression of lost groups
    for (int m = 0; m < MATCHERS; m++) lane_hit[m] = match.hit[m];
    for (int g = 0; g < GROUPS; g++) begin
      int unsigned removed = 0;
      if (!(align.align[g].state == pho_pkg::ALIGN_LOCKED && align.align[g].lost)) begin
        suppressed_recent[slot(t)][g] = 0;
        continue;
      end
      for (int l = 0; l < LANES; l++) begin
        if (!align.in_group(g, l)) continue;
        for (int k = 0; k < pho_pkg::MATCHERS_PER_LANE; k++) begin
          int unsigned m = pho_pkg::MATCHERS_PER_LANE * l + k;
          removed += popcount(lane_hit[m]);
          lane_hit[m] = '0;
        end
      end
      suppressed_recent[slot(t)][g] = removed;
    end
    suppressed_recent[slot(t)][dict.active_group()] += dict.suppressed_hits;
    for (int g = 0; g < GROUPS; g++) suppressed_recent[slot(t)][g] += group.removed[g];

    // counters
    if (cmd_clear_hits || cmd_clear_suppressed) clear_counters(cmd_clear_hits, cmd_clear_suppressed, t);
    for (int m = 0; m < MATCHERS; m++) begin
      hit_recent[slot(t)][m]   = popcount(lane_hit[m]);
      hit_count[m]             = saturate(hit_count[m] + hit_recent[slot(t)][m]);
      hit_snapshot[slot(t)][m] = hit_count[m];
    end
    for (int g = 0; g < GROUPS; g++) begin
      suppressed_count[g]             = saturate(suppressed_count[g] + suppressed_recent[slot(t)][g]);
      suppressed_snapshot[slot(t)][g] = suppressed_count[g];
      state_snapshot[slot(t)][g]      = align.state[g];
      ref_lane_snapshot[slot(t)][g]   = align.ref_lane[g];
      phase_snapshot[slot(t)][g]      = align.byte_phase[g];
    end
    for (int l = 0; l < LANES; l++) skew_snapshot[slot(t)][l] = align.skew_reg[l];

    for (int i = 0; i < XTRIGS; i++) link_value[i] = (link_released[i] & link_mask_active[i]) != '0;

    // cross-trigger events; the previous sample is complemented under this cycle's setting, and
    // a link source keeps its own previous value
    for (int i = 0; i < XTRIGS; i++) begin
      bit sample = xtrig_source_active[i] ? link_value[i] : xtrig[i];
      bit held = xtrig_source_active[i] ? (link_last[i] & link_mask_active[i]) != '0 : xtrig_last[i];
      bit level = sample ^ xtrig_active[i].invert;
      bit previous = held ^ xtrig_active[i].invert;
      xtrig_event[i] = xtrig_active[i].enable &&
                       (xtrig_active[i].edge_detect ? (level && !previous) : level);
      if (xtrig_source_active[i] && xtrig_event[i]) link_source_events++;
      xtrig_last[i] = xtrig[i];
      link_last[i]  = link_released[i];
    end

    // positions, anchored at arm on the popped words; a rearm of a segmented capture keeps the
    // arm's origin and enters level 0 as a commit restart does, which the sequencer model does
    // for every rearm
    rearm   = cmd_rearm && seq.armed;
    acquire = cmd_arm || (rearm && !capture.segmented);
    if (!cmd_arm && rearm && capture.segmented) segmented_rearms++;
    step_commands = {rearm, cmd_disarm, cmd_arm};
    for (int g = 0; g < GROUPS; g++) begin
      if (acquire) anchor[g] = align.align[g].first_lane_ui;
      position_base[g] = align.align[g].frontier_ui - anchor[g];
      base_ui[g]       = position_base[g];
      word_valid[g]    = align.align[g].word_valid;
      start[g]         = align.align[g].start;
      phase[g]         = align.align[g].phase;
    end

    // sequencer
    for (int m = 0; m < MATCHERS; m++) begin
      packed_hits[m]  = lane_hit[m];
      match_shadow[m] = match.shadow[m];
    end
    for (int m = 0; m < pho_pkg::NUM_GROUP_MATCHERS; m++) group_match_shadow[m] = group.shadow[m];
    seq.set_shadow(level_shadow, seq_shadow, match_shadow, group_match_shadow);
    seq.reference = t;
    seq.prbs_error = prbs.event_vector;
    seq.step(packed_hits, group.hit, dict.hit, xtrig_event, start, phase, word_valid, base_ui, cmd_arm,
             cmd_disarm, cmd_rearm, cmd_commit);
    // disarmed reads level 0
    if (!seq.armed) level_snapshot[slot(t)] = 0;
    else level_snapshot[slot(t)] = seq.restart_due ? seq.restart_target : seq.level;
    tally_events();
    capture.step_segmented(t, align, cmd_arm, rearm, cmd_disarm, final_report());

    // trigger outputs
    foreach (seq.completions[i]) begin
      completion_t done;
      done.cycle     = t;
      done.level     = seq.completions[i].level;
      done.offset    = seq.completions[i].offset;
      done.group     = seq.completions[i].group;
      done.timestamp = seq.completions[i].timestamp;
      completion_log.push_back(done);
      for (int k = 0; k < OUTPUTS; k++) begin
        trigger_t trigger;
        if (!trig_active[k].enable || trig_active[k].level != done.level) continue;
        trigger.out_edge  = t + pho_pkg::TRIGGER_LATENCY;
        trigger.cycle     = t;
        trigger.out       = k;
        trigger.level     = done.level;
        trigger.offset    = done.offset;
        trigger.timestamp = done.timestamp;
        trigger.group     = done.group;
        expected.push_back(trigger);
        if (trigger_cycles.size() == 0 || trigger_cycles[$] != t) trigger_cycles.push_back(t);
      end
    end

    cmd_arm              = 1'b0;
    cmd_disarm           = 1'b0;
    cmd_rearm            = 1'b0;
    cmd_commit           = 1'b0;
    cmd_clear_hits       = 1'b0;
    cmd_clear_suppressed = 1'b0;
    for (int g = 0; g < GROUPS; g++) cmd_realign[g] = 1'b0;
  endfunction

  // outputs that pulse at edge t, from the triggers already predicted for it
  function logic [OUTPUTS-1:0] outputs_at(longint t);
    logic [OUTPUTS-1:0] mask = '0;
    foreach (expected[i]) begin
      if (expected[i].out_edge > t) break;
      if (expected[i].out_edge == t) mask[expected[i].out] = 1'b1;
    end
    return mask;
  endfunction

  // the link model behind the register window and the ports
  function void link_reset();
    link.reset();
    link_write_addr.delete();
    link_write_data.delete();
    link_sync_in  = 1'b0;
    link_rx_valid = '0;
    link_rx_mask  = '0;
    link_rx_tag   = '0;
    link_tx_valid = 1'b0;
    link_tx_mask  = '0;
    link_tx_tag   = '0;
    for (int i = 0; i < LINKS; i++) begin
      link_released[i]      = '0;
      link_age_class_now[i] = -1;
    end
    link_align_mode_now    = -1;
    link_commit_meet_now   = 1'b0;
    link_commit_source_now = 1'b0;
  endfunction

  function bit link_mapped(logic [15:0] addr);
    return addr >= pho_ref_xlink::REG_BASE && addr < pho_ref_xlink::REG_BASE + 16'h40;
  endfunction

  function access_e link_access(logic [15:0] addr);
    return access_e'(link.access_code(addr));
  endfunction

  // The link model takes a write after the step of its completion edge, so it waits for
  // link_step. LINK_LATENCY compares the whole word, so a value with reserved bits is refused.
  function bit link_write(logic [15:0] addr, logic [31:0] data);
    if (addr == pho_ref_xlink::REG_BASE + pho_ref_xlink::REG_LATENCY &&
        (data > pho_ref_xlink::LATENCY_MAX || link.latency_refused(data))) return 1'b1;
    link_write_addr.push_back(addr);
    link_write_data.push_back(data);
    return 1'b0;
  endfunction

  function logic [31:0] link_read(logic [15:0] addr);
    return link.read(addr);
  endfunction

  function void link_step(longint t);
    pho_ref_xlink::links_t    rx;
    pho_ref_xlink::message_t  tx;
    for (int i = 0; i < LINKS; i++) begin
      rx[i].valid = link_rx_valid[i];
      rx[i].mask  = link_rx_mask[i];
      rx[i].tag   = link_rx_tag[i];
    end
    tx = link.step(link_sync_in, outputs_at(t), rx);
    for (int i = 0; i < LINKS; i++) begin
      link_released[i]      = link.release_mask[i];
      link_age_class_now[i] = -1;
      if (link.verdict[i] == pho_ref_xlink::RX_ON_TIME || link.verdict[i] == pho_ref_xlink::RX_LATE) begin
        int unsigned age = link.age_now[i];
        link_age_class_now[i] = (age + 1 < link.latency) ? 0 : (age + 1 == link.latency) ? 1 :
                                (age == link.latency) ? 2 : 3;
        link_age_class_total[link_age_class_now[i]]++;
      end
    end
    link_align_mode_now    = link.align_now ? int'(link.continuous) : -1;
    link_commit_meet_now   = 1'b0;
    link_commit_source_now = 1'b0;
    if (link.align_now) link_align_mode_total[link.continuous]++;
    link_tx_valid = tx.valid;
    link_tx_mask  = tx.mask;
    link_tx_tag   = tx.tag;
    while (link_write_addr.size() != 0) begin
      void'(link.write(link_write_addr.pop_front(), link_write_data.pop_front()));
    end
    for (int r = 0; r < 16; r++) link_snapshot[slot(t)][r] = link.read(16'(pho_ref_xlink::REG_BASE + 4 * r));
  endfunction

  // link registers as they read after the step of cycle c
  function logic [31:0] link_read_at(logic [15:0] addr, longint c);
    if (c < first_cycle) return link.read(addr);
    if (c > cycle || c <= cycle - longint'(HISTORY)) $fatal(1, "model: link registers of cycle %0d not kept at cycle %0d", c, cycle);
    return link_snapshot[slot(c)][(addr - pho_ref_xlink::REG_BASE) / 4];
  endfunction

  function bit link_synced();
    return link.synced;
  endfunction

  function logic [pho_pkg::LINK_TIME_W-1:0] link_time();
    return link.link_time;
  endfunction

  function bit link_sync_error();
    return link.sync_error;
  endfunction

endclass

`endif
