`ifndef PHO_REF_SEQ_SVH
`define PHO_REF_SEQ_SVH

class pho_ref_seq;

  // offset is the aligned offset of the report and position the window position of the event
  typedef struct {
    int unsigned                     level;
    int unsigned                     offset;
    int unsigned                     group;
    logic [pho_pkg::TIMESTAMP_W-1:0] timestamp;
    int unsigned                     position;
    bit                              beyond_word;
  } completion_t;

  typedef logic [pho_pkg::NUM_LANE_MATCHERS-1:0][pho_pkg::WORD_W-1:0] lane_hit_t;
  typedef logic [pho_pkg::NUM_GROUP_MATCHERS-1:0][pho_pkg::WORD_W-1:0] group_hit_t;
  typedef pho_pkg::pho_dict_hit_t [pho_pkg::NUM_DICT_PORTS-1:0] dict_hit_t;
  typedef logic [pho_pkg::NUM_GROUPS-1:0][pho_pkg::TIMESTAMP_W-1:0] base_ui_t;
  typedef logic [pho_pkg::NUM_GROUPS-1:0][pho_pkg::WINDOW_START_W-1:0] start_t;
  typedef logic [pho_pkg::NUM_GROUPS-1:0][pho_pkg::OFFSET_W-1:0] phase_t;
  typedef pho_pkg::pho_level_cfg_t [pho_pkg::NUM_LEVELS-1:0] level_cfg_t;
  typedef pho_pkg::pho_match_cfg_t [pho_pkg::NUM_LANE_MATCHERS-1:0] match_cfg_t;
  typedef pho_pkg::pho_group_match_cfg_t [pho_pkg::NUM_GROUP_MATCHERS-1:0] group_match_cfg_t;

  // shadow and active setup
  level_cfg_t            shadow_level;
  pho_pkg::pho_seq_cfg_t shadow_seq;
  match_cfg_t            shadow_match;
  group_match_cfg_t      shadow_group_match;
  level_cfg_t            active_level;
  pho_pkg::pho_seq_cfg_t active_seq;
  match_cfg_t            active_match;
  group_match_cfg_t      active_group_match;
  longint unsigned       active_span[pho_pkg::NUM_LEVELS];

  // sequencer state, stopped only while armed
  bit                              armed;
  bit                              stopped;
  int unsigned                     level;
  bit                              boundary_entry;
  logic [pho_pkg::TIMESTAMP_W-1:0] entry_ui;
  longint unsigned                 occurrences;
  longint                          entry_cycle;
  bit                              restart_due;
  int unsigned                     restart_target;
  longint                          cycle;

  // trace window in reference cycles, +seq_trace_first and +seq_trace_last
  bit     trace;
  longint trace_first;
  longint trace_last;
  longint reference;

  // PRBS error events of the current window, set before each step
  bit [31:0] prbs_error[pho_pkg::MAX_LANES];

  // completions at a position where a PRBS selector of the level is true
  longint unsigned prbs_completions;

  // results of the last step
  completion_t completions[$];
  bit          restarted;

  // events and group windows of the current cycle
  protected lane_hit_t                      lane_hit;
  protected group_hit_t                     group_hit;
  protected dict_hit_t                      dict_hit;
  protected logic [pho_pkg::NUM_XTRIG-1:0]  xtrig;
  protected start_t                         start;
  protected phase_t                         phase;
  protected logic [pho_pkg::NUM_GROUPS-1:0] word_delivered;
  protected base_ui_t                       base_ui;

  function new();
    prbs_completions = 0;
    reset();
    trace = $value$plusargs("seq_trace_first=%d", trace_first);
    if (!$value$plusargs("seq_trace_last=%d", trace_last)) trace_last = trace_first + 1000;
  endfunction

  protected function bit tracing();
    return trace && reference >= trace_first && reference <= trace_last;
  endfunction

  function void reset();
    shadow_level = '0;
    shadow_seq = '0;
    active_level = '0;
    active_seq = '0;
    shadow_match = '0;
    active_match = '0;
    shadow_group_match = '0;
    active_group_match = '0;
    update_spans();
    armed = 1'b0;
    stopped = 1'b0;
    level = 0;
    boundary_entry = 1'b1;
    entry_ui = '0;
    occurrences = 0;
    entry_cycle = 0;
    restart_due = 1'b0;
    restart_target = 0;
    cycle = -1;
    completions.delete();
    restarted = 1'b0;
    foreach (prbs_error[l]) prbs_error[l] = '0;
  endfunction

  protected function bit prbs_selected(int unsigned l, int unsigned position);
    for (int s = 0; s < pho_pkg::NUM_SELECTORS; s++) begin
      if (active_level[l].selector[s].kind == pho_pkg::SEL_PRBS &&
          selector_true(active_level[l].selector[s], position)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void set_shadow(level_cfg_t level_cfg, pho_pkg::pho_seq_cfg_t seq_cfg, match_cfg_t match_cfg,
                           group_match_cfg_t group_match_cfg);
    shadow_level = level_cfg;
    shadow_seq = seq_cfg;
    shadow_match = match_cfg;
    shadow_group_match = group_match_cfg;
  endfunction

  // span of one selector in UI; a chained tail spans its pair, and a chained head keeps its own
  protected function longint unsigned selector_span(pho_pkg::pho_selector_cfg_t selector);
    case (selector.kind)
      pho_pkg::SEL_LANE_MATCH: begin
        longint unsigned length = active_match[selector.index].length;
        if (length < pho_pkg::PATTERN_MIN_LEN) length = pho_pkg::PATTERN_MIN_LEN;
        if (length > pho_pkg::PATTERN_W) length = pho_pkg::PATTERN_W;
        if (selector.index % 2 == 1 && active_match[selector.index].chain) begin
          longint unsigned head = active_match[selector.index - 1].length;
          if (head < 1) head = 1;
          if (head > pho_pkg::PATTERN_W) head = pho_pkg::PATTERN_W;
          length = pho_pkg::PATTERN_W + head;
        end
        return length;
      end
      pho_pkg::SEL_GROUP_MATCH: begin
        longint unsigned head;
        if (selector.index >= pho_pkg::NUM_GROUP_MATCHERS || selector.index % 2 == 0 ||
            !active_group_match[selector.index].match.chain) return pho_pkg::PATTERN_W;
        head = active_group_match[selector.index - 1].match.length;
        if (head < pho_pkg::PATTERN_MIN_LEN) head = pho_pkg::PATTERN_MIN_LEN;
        if (head > pho_pkg::PATTERN_W) head = pho_pkg::PATTERN_W;
        return pho_pkg::PATTERN_W + 8 * (head / 8);
      end
      pho_pkg::SEL_DICT: return pho_pkg::PATTERN_W;
      default: return 0;
    endcase
  endfunction

  // a selector counts towards the span when it is true in some true row
  protected function void update_spans();
    for (int l = 0; l < pho_pkg::NUM_LEVELS; l++) begin
      longint unsigned span = active_level[l].min_distance;
      if (span < pho_pkg::MIN_DISTANCE_UI) span = pho_pkg::MIN_DISTANCE_UI;
      for (int s = 0; s < pho_pkg::NUM_SELECTORS; s++) begin
        bit used = 1'b0;
        for (int row = 1; row < (1 << pho_pkg::NUM_SELECTORS); row++) begin
          if (active_level[l].truth_table[row] && row[s]) used = 1'b1;
        end
        if (used && selector_span(active_level[l].selector[s]) > span) begin
          span = selector_span(active_level[l].selector[s]);
        end
      end
      active_span[l] = span;
    end
  endfunction

  function longint unsigned span_of(int unsigned l);
    return active_span[l];
  endfunction

  protected function bit selector_true(pho_pkg::pho_selector_cfg_t selector, int unsigned position);
    case (selector.kind)
      pho_pkg::SEL_LANE_MATCH: return lane_hit[selector.index][position];
      pho_pkg::SEL_GROUP_MATCH: begin
        if (selector.index >= pho_pkg::NUM_GROUP_MATCHERS) return 1'b0;
        return group_hit[selector.index][position];
      end
      pho_pkg::SEL_DICT: begin
        for (int p = 0; p < pho_pkg::NUM_DICT_PORTS; p++) begin
          if (dict_hit[p].hit && dict_hit[p].position == position[pho_pkg::OFFSET_W-1:0] &&
              ((dict_hit[p].id ^ selector.dict_id) & selector.dict_id_mask) == '0) begin
            return 1'b1;
          end
        end
        return 1'b0;
      end
      pho_pkg::SEL_XTRIG: begin
        if (selector.index >= pho_pkg::NUM_XTRIG) return 1'b0;
        return xtrig[selector.index[1:0]];
      end
      pho_pkg::SEL_PRBS: begin
        if (selector.index >= pho_pkg::MAX_LANES) return 1'b0;
        return prbs_error[selector.index][position];
      end
      default: return 1'b0;
    endcase
  endfunction

  // condition of a level at one window position
  protected function bit condition(int unsigned l, int unsigned position);
    logic [pho_pkg::NUM_SELECTORS-1:0] row;
    bit exact = (position == pho_pkg::WORD_W - 1);
    for (int s = 0; s < pho_pkg::NUM_SELECTORS; s++) begin
      row[s] = selector_true(active_level[l].selector[s], position);
      if (row[s] && active_level[l].selector[s].kind != pho_pkg::SEL_XTRIG) exact = 1'b1;
    end
    if (row == '0) return 1'b0;
    return active_level[l].truth_table[row] && exact;
  endfunction

  // UI of a group at one window position; positions up to the start share the first new UI
  protected function logic [pho_pkg::TIMESTAMP_W-1:0] position(int unsigned group, int unsigned index);
    if (index <= start[group]) return base_ui[group];
    return base_ui[group] + pho_pkg::TIMESTAMP_W'(index - start[group]);
  endfunction

  // aligned offset of that UI, which is the phase in a cycle without a new bit
  protected function int unsigned aligned_offset(int unsigned group, int unsigned index);
    int unsigned clamped = (index > start[group]) ? index : start[group];
    return (phase[group] + clamped) % pho_pkg::WORD_W;
  endfunction

  // the capture takes the trigger entry a cycle later when the UI lies past the popped word
  protected function bit beyond_word(int unsigned group, int unsigned index);
    return word_delivered[group] && index + phase[group] >= pho_pkg::WORD_W;
  endfunction

  protected function void enter_boundary(int unsigned target);
    level = target;
    boundary_entry = 1'b1;
    entry_ui = position(active_level[target].distance_group, 0);
    occurrences = 0;
    entry_cycle = cycle;
  endfunction

  protected function void schedule_restart(int unsigned target);
    restart_due = 1'b1;
    restart_target = target;
  endfunction

  // one reference cycle, its commands before its events; base_ui is the UI of each group's first
  // new bit relative to the arm anchors
  function void step(
    input lane_hit_t                        lane_hit_in,
    input group_hit_t                       group_hit_in,
    input dict_hit_t                        dict_hit_in,
    input logic [pho_pkg::NUM_XTRIG-1:0]    xtrig_in,
    input start_t                           start_in,
    input phase_t                           phase_in,
    input logic [pho_pkg::NUM_GROUPS-1:0]   word_delivered_in,
    input base_ui_t                         base_ui_in,
    input bit                               arm,
    input bit                               disarm,
    input bit                               rearm,
    input bit                               commit
  );
    bit cycle_done;

    lane_hit = lane_hit_in;
    group_hit = group_hit_in;
    dict_hit = dict_hit_in;
    xtrig = xtrig_in;
    base_ui = base_ui_in;
    for (int g = 0; g < pho_pkg::NUM_GROUPS; g++) begin
      if (start_in[g] > pho_pkg::WORD_W) $fatal(1, "model: group %0d start %0d", g, start_in[g]);
      start[g] = start_in[g];
      phase[g] = phase_in[g];
      word_delivered[g] = word_delivered_in[g];
    end
    cycle++;
    completions.delete();
    restarted = restart_due;

    // restart from the previous cycle
    if (restart_due) begin
      restart_due = 1'b0;
      enter_boundary(restart_target);
    end

    // commands
    if (commit) begin
      active_level = shadow_level;
      active_seq = shadow_seq;
      active_match = shadow_match;
      active_group_match = shadow_group_match;
      update_spans();
    end
    if (disarm) begin
      armed = 1'b0;
      stopped = 1'b0;
      restart_due = 1'b0;
    end
    if (arm || (rearm && armed)) begin
      armed = 1'b1;
      stopped = 1'b0;
      enter_boundary(0);
    end else if (commit && armed && !stopped) begin
      enter_boundary(0);
    end
    if (!armed || stopped) return;
    if (tracing()) begin
      int unsigned g = active_level[level].distance_group;
      $display("seq %0d: U%0d %0d s %0d phase %0d%s L %0d %s E %0d c %0d te %0d", reference, g, position(g, 0),
               start[g], phase[g], word_delivered[g] ? " popped" : "", level,
               boundary_entry ? "BOUNDARY" : "ADVANCE", entry_ui, occurrences, entry_cycle + reference - cycle);
    end

    // positions in UI order
    cycle_done = 1'b0;
    for (int unsigned index = 0; index < pho_pkg::WORD_W && !cycle_done; index++) begin
      pho_pkg::pho_level_cfg_t cfg = active_level[level];
      logic [pho_pkg::TIMESTAMP_W-1:0] here = position(cfg.distance_group, index);
      logic [pho_pkg::TIMESTAMP_W-1:0] distance = here - entry_ui;
      longint unsigned needed = (cfg.count == 0) ? 1 : cfg.count;

      if (tracing() && (index == 0 || condition(level, index))) begin
        $display("seq %0d: i %0d cond %0b d %0d", reference, index, condition(level, index), distance);
      end
      if (cfg.max_distance != 0 && distance > pho_pkg::TIMESTAMP_W'(cfg.max_distance)) begin
        if (tracing()) $display("seq %0d: i %0d maximum passed, restart pending", reference, index);
        schedule_restart(cfg.restart_level);
        cycle_done = 1'b1;
        continue;
      end

      if (!condition(level, index)) continue;
      if (!boundary_entry && distance < pho_pkg::TIMESTAMP_W'(active_span[level])) continue;
      occurrences++;
      if (occurrences < needed) continue;

      if (prbs_selected(level, index)) prbs_completions++;
      completions.push_back('{level, aligned_offset(cfg.distance_group, index), cfg.distance_group, here, index,
                              beyond_word(cfg.distance_group, index)});
      if (tracing()) $display("seq %0d: i %0d level %0d complete", reference, index, level);
      if (level == active_seq.final_level || level == pho_pkg::NUM_LEVELS - 1) begin
        if (active_seq.continuous) schedule_restart(cfg.restart_level);
        else stopped = 1'b1;
        cycle_done = 1'b1;
      end else begin
        level++;
        boundary_entry = 1'b0;
        entry_ui = position(active_level[level].distance_group, index);
        occurrences = 0;
        entry_cycle = cycle;
      end
    end

    // timeout at the end of the cycle
    if (!restart_due && !stopped && active_level[level].timeout != 0 &&
        cycle - entry_cycle + 1 >= longint'(active_level[level].timeout)) begin
      if (tracing()) $display("seq %0d: timeout, restart pending", reference);
      schedule_restart(active_level[level].restart_level);
    end
  endfunction

endclass

`endif
