`ifndef PHO_REF_SEQ_SVH
`define PHO_REF_SEQ_SVH

class pho_ref_seq;

  typedef struct {
    int unsigned                     level;
    int unsigned                     offset;
    int unsigned                     group;
    logic [pho_pkg::TIMESTAMP_W-1:0] timestamp;
  } completion_t;

  typedef logic [pho_pkg::NUM_LANE_MATCHERS-1:0][pho_pkg::WORD_W-1:0] lane_hit_t;
  typedef logic [pho_pkg::NUM_GROUP_MATCHERS-1:0][pho_pkg::WORD_W-1:0] group_hit_t;
  typedef pho_pkg::pho_dict_hit_t [pho_pkg::NUM_DICT_PORTS-1:0] dict_hit_t;
  typedef logic [pho_pkg::NUM_GROUPS-1:0][pho_pkg::TIMESTAMP_W-1:0] base_ui_t;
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

  // PRBS error events of the current word, set before each step
  bit [31:0] prbs_error[pho_pkg::MAX_LANES];

  // completions at an offset where a PRBS selector of the level is true
  longint unsigned prbs_completions;

  // results of the last step
  completion_t completions[$];
  bit          restarted;

  // events of the current word
  protected lane_hit_t                      lane_hit;
  protected group_hit_t                     group_hit;
  protected dict_hit_t                      dict_hit;
  protected logic [pho_pkg::NUM_XTRIG-1:0]  xtrig;
  protected logic [pho_pkg::NUM_GROUPS-1:0] word_valid;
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

  protected function bit prbs_selected(int unsigned l, int unsigned offset);
    for (int s = 0; s < pho_pkg::NUM_SELECTORS; s++) begin
      if (active_level[l].selector[s].kind == pho_pkg::SEL_PRBS &&
          selector_true(active_level[l].selector[s], offset)) return 1'b1;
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

  protected function bit selector_true(pho_pkg::pho_selector_cfg_t selector, int unsigned offset);
    case (selector.kind)
      pho_pkg::SEL_LANE_MATCH: return lane_hit[selector.index][offset];
      pho_pkg::SEL_GROUP_MATCH: begin
        if (selector.index >= pho_pkg::NUM_GROUP_MATCHERS) return 1'b0;
        return group_hit[selector.index][offset];
      end
      pho_pkg::SEL_DICT: begin
        for (int p = 0; p < pho_pkg::NUM_DICT_PORTS; p++) begin
          if (dict_hit[p].hit && dict_hit[p].offset == offset[pho_pkg::OFFSET_W-1:0] &&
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
        return prbs_error[selector.index][offset];
      end
      default: return 1'b0;
    endcase
  endfunction

  // condition of a level at one offset
  protected function bit condition(int unsigned l, int unsigned offset);
    logic [pho_pkg::NUM_SELECTORS-1:0] row;
    bit exact = (offset == pho_pkg::WORD_W - 1);
    for (int s = 0; s < pho_pkg::NUM_SELECTORS; s++) begin
      row[s] = selector_true(active_level[l].selector[s], offset);
      if (row[s] && active_level[l].selector[s].kind != pho_pkg::SEL_XTRIG) exact = 1'b1;
    end
    if (row == '0) return 1'b0;
    return active_level[l].truth_table[row] && exact;
  endfunction

  // position of a group at one offset, the next UI when the group has no word
  protected function logic [pho_pkg::TIMESTAMP_W-1:0] position(int unsigned group, int unsigned offset);
    if (word_valid[group]) return base_ui[group] + pho_pkg::TIMESTAMP_W'(offset);
    return base_ui[group];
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

  // one reference cycle, its commands before its events; positions are relative to the arm anchors
  function void step(
    input lane_hit_t                        lane_hit_in,
    input group_hit_t                       group_hit_in,
    input dict_hit_t                        dict_hit_in,
    input logic [pho_pkg::NUM_XTRIG-1:0]    xtrig_in,
    input logic [pho_pkg::NUM_GROUPS-1:0]   word_valid_in,
    input base_ui_t                         base_ui_in,
    input bit                               arm,
    input bit                               disarm,
    input bit                               rearm,
    input bit                               commit
  );
    bit word_done;

    lane_hit = lane_hit_in;
    group_hit = group_hit_in;
    dict_hit = dict_hit_in;
    xtrig = xtrig_in;
    word_valid = word_valid_in;
    base_ui = base_ui_in;
    cycle++;
    completions.delete();
    restarted = restart_due;

    // restart from the previous word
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
      $display("seq %0d: U%0d %0d%s L %0d %s E %0d c %0d te %0d", reference, g, position(g, 0),
               word_valid[g] ? "" : " (no word)", level, boundary_entry ? "BOUNDARY" : "ADVANCE", entry_ui,
               occurrences, entry_cycle + reference - cycle);
    end

    // offsets in bit order
    word_done = 1'b0;
    for (int unsigned offset = 0; offset < pho_pkg::WORD_W && !word_done; offset++) begin
      pho_pkg::pho_level_cfg_t cfg = active_level[level];
      logic [pho_pkg::TIMESTAMP_W-1:0] here = position(cfg.distance_group, offset);
      logic [pho_pkg::TIMESTAMP_W-1:0] distance = here - entry_ui;
      longint unsigned needed = (cfg.count == 0) ? 1 : cfg.count;

      if (tracing() && (offset == 0 || condition(level, offset))) begin
        $display("seq %0d: o %0d cond %0b d %0d", reference, offset, condition(level, offset), distance);
      end
      if (cfg.max_distance != 0 && distance > pho_pkg::TIMESTAMP_W'(cfg.max_distance)) begin
        if (tracing()) $display("seq %0d: o %0d maximum passed, restart pending", reference, offset);
        schedule_restart(cfg.restart_level);
        word_done = 1'b1;
        continue;
      end

      if (!condition(level, offset)) continue;
      if (!boundary_entry && distance < pho_pkg::TIMESTAMP_W'(active_span[level])) continue;
      occurrences++;
      if (occurrences < needed) continue;

      if (prbs_selected(level, offset)) prbs_completions++;
      completions.push_back('{level, offset, cfg.distance_group, here});
      if (tracing()) $display("seq %0d: o %0d level %0d complete", reference, offset, level);
      if (level == active_seq.final_level || level == pho_pkg::NUM_LEVELS - 1) begin
        if (active_seq.continuous) schedule_restart(cfg.restart_level);
        else stopped = 1'b1;
        word_done = 1'b1;
      end else begin
        level++;
        boundary_entry = 1'b0;
        entry_ui = position(active_level[level].distance_group, offset);
        occurrences = 0;
        entry_cycle = cycle;
      end
    end

    // timeout at the end of the word
    if (!restart_due && !stopped && active_level[level].timeout != 0 &&
        cycle - entry_cycle + 1 >= longint'(active_level[level].timeout)) begin
      if (tracing()) $display("seq %0d: timeout, restart pending", reference);
      schedule_restart(active_level[level].restart_level);
    end
  endfunction

endclass

`endif
