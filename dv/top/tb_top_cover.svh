  // functional coverage, sampled from the model and the AXI memory after each edge's update

  localparam int unsigned COVER_ENTRIES = pho_ref_capture::ENTRIES;

  // corner cases of the acceptance criteria
  covergroup cg_skew_limit with function sample (int unsigned spread);
    cp_spread: coverpoint spread {
      bins at_limit = {SKEW_LIMIT_UI};
      bins below_limit = {[0 : SKEW_LIMIT_UI - 1]};
      bins in_allowance = {[SKEW_LIMIT_UI + 1 : SKEW_LIMIT_UI + WANDER_UI]};
    }
  endgroup

  covergroup cg_advances with function sample (int unsigned advances, bit exact_minimum,
                                               bit exact_maximum);
    cp_advances: coverpoint advances {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    cp_four_exact_minimum: coverpoint exact_minimum iff (advances == 4) {bins met = {1};}
    cp_exact_maximum: coverpoint exact_maximum {bins met = {1};}
  endgroup

  covergroup cg_capture_trigger with function sample (int unsigned position, bit partial);
    cp_short_at_wrap: coverpoint position iff (partial) {
      bins first_after_wrap = {0};
      bins wrap_in_window = {[1 : COVER_ENTRIES - 1]};
    }
    cp_short: coverpoint partial {
      bins less_than_depth = {1};
      bins whole_depth = {0};
    }
  endgroup

  covergroup cg_commit_trigger with function sample (bit commit, bit trigger);
    cp_commit_with_trigger: coverpoint commit iff (trigger) {bins same_cycle = {1};}
  endgroup

  covergroup cg_armed_loss with function sample (int unsigned group, bit lanes_up);
    cp_lanes_up: coverpoint group iff (lanes_up) {bins loss = {[0 : NUM_GROUPS - 1]};}
  endgroup

  // reach of the matchers and the dictionary
  covergroup cg_lane_offset with function sample (int unsigned offset);
    cp_offset: coverpoint offset {bins offset[] = {[0 : WORD_W - 1]};}
  endgroup

  covergroup cg_group_offset with function sample (int unsigned offset, int unsigned byte_phase);
    cp_offset: coverpoint offset {bins offset[] = {[0 : WORD_W - 1]};}
    cp_position: coverpoint offset / 8 {bins position[] = {[0 : 3]};}
    cp_phase: coverpoint byte_phase {bins phase[] = {[0 : 7]};}
  endgroup

  covergroup cg_dict_length with function sample (int unsigned length, bit over_shorter);
    cp_length: coverpoint length {
      bins length_16 = {16};
      bins length_32 = {32};
      bins length_48 = {48};
      bins length_64 = {64};
    }
    cp_over_shorter: coverpoint length iff (over_shorter) {
      bins length_32 = {32};
      bins length_48 = {48};
      bins length_64 = {64};
    }
  endgroup

  covergroup cg_dict_insert with function sample (int unsigned moves, int unsigned result);
    cp_moves: coverpoint moves iff (result == pho_ref_dict::RESULT_DONE) {
      bins none = {0};
      bins one = {1};
      bins several = {[2 : 31]};
      bins limit = {32};
    }
    cp_result: coverpoint result {
      bins done = {pho_ref_dict::RESULT_DONE};
      bins present = {pho_ref_dict::RESULT_PRESENT};
      bins failed = {pho_ref_dict::RESULT_FAILED};
    }
  endgroup

  covergroup cg_axi with function sample (int unsigned outstanding);
    cp_outstanding: coverpoint outstanding {
      bins limit = {pho_axi_mem::MAX_OUTSTANDING};
      bins below = {[1 : pho_axi_mem::MAX_OUTSTANDING - 1]};
    }
  endgroup

  covergroup cg_bresp with function sample (logic [1:0] resp);
    cp_resp: coverpoint resp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
      bins decerr = {2'b11};
    }
  endgroup

  covergroup cg_group_size with function sample (int unsigned lanes);
    cp_lanes: coverpoint lanes {bins lanes[] = {[1 : MAX_LANES]};}
  endgroup

  cg_skew_limit cover_skew_limit;
  cg_advances cover_advances;
  cg_capture_trigger cover_capture_trigger;
  cg_commit_trigger cover_commit_trigger;
  cg_armed_loss cover_armed_loss;
  cg_lane_offset cover_lane_offset;
  cg_group_offset cover_group_offset;
  cg_dict_length cover_dict_length;
  cg_dict_insert cover_dict_insert;
  cg_axi cover_axi;
  cg_bresp cover_bresp;
  cg_group_size cover_group_size;

  // built by the sampling process, so that the stimulus processes keep their random seeds
  function automatic void cover_create();
    cover_skew_limit = new();
    cover_advances = new();
    cover_capture_trigger = new();
    cover_commit_trigger = new();
    cover_armed_loss = new();
    cover_lane_offset = new();
    cover_group_offset = new();
    cover_dict_length = new();
    cover_dict_insert = new();
    cover_axi = new();
    cover_bresp = new();
    cover_group_size = new();
  endfunction

  // monitor state between samples
  pho_align_state_e cover_state_last[NUM_GROUPS];
  int unsigned      cover_commands;
  int unsigned      cover_lookups;
  longint unsigned  cover_written;
  int unsigned      cover_capture_entries;
  int unsigned      cover_outstanding_last;

  function automatic void cover_reset();
    for (int g = 0; g < NUM_GROUPS; g++) cover_state_last[g] = ALIGN_DISABLED;
    cover_commands = model.dict.commands;
    cover_lookups = model.dict.lookup_log.size();
    cover_written = 0;
    cover_capture_entries = 0;
    cover_outstanding_last = 0;
  endfunction

  // spread of the lags that the lanes of a group carry at its lock
  function automatic void cover_locks();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      pho_align_state_e state = model.align.state[g];
      if (state == ALIGN_LOCKED && cover_state_last[g] != ALIGN_LOCKED) begin
        int unsigned first = model.align.cfg[g].first_lane;
        int unsigned count = model.align.cfg[g].lane_count;
        longint low = phy.lanes[first].lag_ui();
        longint high = low;
        for (int unsigned l = first; l < first + count && l < NUM_LANES; l++) begin
          if (phy.lanes[l].lag_ui() < low) low = phy.lanes[l].lag_ui();
          if (phy.lanes[l].lag_ui() > high) high = phy.lanes[l].lag_ui();
        end
        cover_skew_limit.sample(int'(high - low));
        cover_group_size.sample(count);
      end
      cover_state_last[g] = state;
    end
  endfunction

  // completions of one word, with the level's distance bound met exactly
  function automatic void cover_completions();
    int unsigned advances = model.seq.completions.size();
    bit exact_minimum = 1'b0;
    bit exact_maximum = 1'b0;
    if (advances == 0) return;
    for (int i = 1; i < int'(advances); i++) begin
      pho_ref_seq::completion_t here = model.seq.completions[i];
      pho_ref_seq::completion_t previous = model.seq.completions[i-1];
      longint unsigned span = model.seq.active_span[here.level];
      longint unsigned limit = model.seq.active_level[here.level].max_distance;
      longint unsigned distance;
      if (here.group != previous.group || here.level != previous.level + 1) continue;
      distance = here.offset - previous.offset;
      if (span != 0 && distance == span) exact_minimum = 1'b1;
      if (limit != 0 && distance == limit) exact_maximum = 1'b1;
    end
    cover_advances.sample(advances, exact_minimum, exact_maximum);
  endfunction

  // entries written since reset place the trigger entry in the circular buffer
  function automatic void cover_capture(longint t);
    int unsigned entries = model.capture.entries_before + model.capture.post.size();
    if (entries < cover_capture_entries) cover_written += entries;
    else cover_written += entries - cover_capture_entries;
    cover_capture_entries = entries;
    if (model.capture.state == CAPTURE_RUNNING && model.capture.trigger_entry_cycle == t &&
        cover_written != 0) begin
      int unsigned position = int'((cover_written - 1) % COVER_ENTRIES);
      bit partial = model.capture.entries_before < model.capture.active_depth;
      if (partial && position >= model.capture.entries_before) position = COVER_ENTRIES;
      cover_capture_trigger.sample(position, partial);
    end
  endfunction

  // a loss of a locked group while armed, with no lane of the group down
  function automatic void cover_losses();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      bit lanes_up = 1'b1;
      if (!model.align.loss_event[g] || !model.seq.armed) continue;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (model.align.in_group(g, l) && model.align.lane_down[l]) lanes_up = 1'b0;
      end
      cover_armed_loss.sample(g, lanes_up);
    end
  endfunction

  // the longest table that holds the window wins a definite hit
  function automatic void cover_dict_lookups();
    if (model.dict.lookup_log.size() < cover_lookups) cover_lookups = 0;
    for (int i = cover_lookups; i < model.dict.lookup_log.size(); i++) begin
      pho_ref_dict::lookup_t entry = model.dict.lookup_log[i];
      int winner = -1;
      bit shorter = 1'b0;
      if (!entry.definite || !entry.hit || entry.suppressed) continue;
      for (int t = pho_ref_dict::TABLES - 1; t >= 0; t--) begin
        int unsigned length = pho_ref_dict::table_length(t);
        bit [63:0] window;
        bit held = 1'b0;
        if (entry.valid_bits < length) continue;
        window = (entry.window >> (64 - length)) & pho_ref_dict::length_mask(length);
        for (int h = 0; h < pho_ref_dict::HALVES; h++) begin
          pho_ref_dict::entry_t slot = model.dict.tables[t][h][pho_ref_dict::hash(h, window, length)];
          if (slot.valid && slot.pattern == window) held = 1'b1;
        end
        if (held && winner < 0) winner = t;
        else if (held) shorter = 1'b1;
      end
      if (winner >= 0) cover_dict_length.sample(pho_ref_dict::table_length(winner), shorter);
    end
    cover_lookups = model.dict.lookup_log.size();
  endfunction

  // each accepted insert command, with its moves and result
  function automatic void cover_dict_commands();
    if (model.dict.commands == cover_commands) return;
    cover_commands = model.dict.commands;
    if (model.dict.running_op == pho_ref_dict::OP_INSERT) begin
      cover_dict_insert.sample(model.dict.pending_moves, model.dict.pending_result);
    end
  endfunction

  always @(negedge clk) begin
    if (cover_bresp == null) cover_create();
    if (high_run == 2) cover_reset();
    if (high_run >= 3 && model.cycle == edge_count) begin
      bit trigger;
      bit commit;
      trigger = model.trigger_cycles.size() != 0 && model.trigger_cycles[$] == edge_count;
      commit = model.commit_log.size() != 0 && model.commit_log[$] == edge_count;
      cover_locks();
      cover_completions();
      cover_capture(edge_count);
      cover_losses();
      cover_commit_trigger.sample(commit, trigger);
      for (int m = 0; m < 4 * NUM_LANES; m++) begin
        for (int o = 0; o < WORD_W; o++) if (model.lane_hit[m][o]) cover_lane_offset.sample(o);
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
          if (model.group.active[m].group != g) continue;
          for (int o = 0; o < WORD_W; o++) begin
            if (model.group.hit[m][o]) cover_group_offset.sample(o, model.align.byte_phase[g]);
          end
        end
      end
      cover_dict_lookups();
      cover_dict_commands();
      if (axi_mem.outstanding != cover_outstanding_last) cover_axi.sample(axi_mem.outstanding);
      cover_outstanding_last = axi_mem.outstanding;
    end
  end

  // write responses at the port
  always @(posedge clk) begin
    if (cover_bresp != null && rst_n && m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
      cover_bresp.sample(m_axi_bresp);
    end
  end

  // chained matcher pairs
  covergroup cg_chain_hit with function sample (bit group_pair, int unsigned length, bit not_equal);
    cp_lane_length: coverpoint length iff (!group_pair) {
      bins shortest = {65};
      bins between = {[66 : 127]};
      bins longest = {128};
    }
    cp_group_length: coverpoint length iff (group_pair) {
      bins shortest = {72};
      bins between = {[80 : 120]};
      bins longest = {128};
    }
    cp_not_equal: coverpoint group_pair iff (not_equal) {
      bins lane = {0};
      bins group = {1};
    }
  endgroup

  covergroup cg_chain_span with function sample (longint unsigned span);
    cp_span: coverpoint span {
      bins above_64 = {[65 : 127]};
      bins at_128 = {128};
    }
  endgroup

  covergroup cg_chain_commit with function sample (bit set, bit cleared, bit on_pair_hit);
    cp_set: coverpoint set {bins set = {1};}
    cp_cleared: coverpoint cleared {bins cleared = {1};}
    cp_on_pair_hit: coverpoint on_pair_hit {bins same_cycle = {1};}
  endgroup

  cg_chain_hit cover_chain_hit;
  cg_chain_span cover_chain_span;
  cg_chain_commit cover_chain_commit;
  bit cover_chain_last[4 * MAX_LANES + NUM_GROUP_MATCHERS];

  // pairs that hit, spans of completed levels, and commits that change a chain bit
  function automatic void cover_chain();
    bit set = 1'b0;
    bit cleared = 1'b0;
    bit on_pair_hit = 1'b0;
    for (int m = 1; m < 4 * NUM_LANES; m += 2) begin
      bit chain = model.match.active[m].chain;
      if (chain && model.lane_hit[m] != '0) begin
        cover_chain_hit.sample(1'b0, model.match.pair_length(m), model.match.active[m].not_equal);
        on_pair_hit = 1'b1;
      end
      if (chain && !cover_chain_last[m]) set = 1'b1;
      if (!chain && cover_chain_last[m]) cleared = 1'b1;
      cover_chain_last[m] = chain;
    end
    for (int m = 1; m < NUM_GROUP_MATCHERS; m += 2) begin
      bit chain = model.group.active[m].match.chain;
      if (chain && model.group.hit[m] != '0) begin
        cover_chain_hit.sample(1'b1, model.group.pair_length(m), model.group.active[m].match.not_equal);
        on_pair_hit = 1'b1;
      end
      if (chain && !cover_chain_last[4 * MAX_LANES + m]) set = 1'b1;
      if (!chain && cover_chain_last[4 * MAX_LANES + m]) cleared = 1'b1;
      cover_chain_last[4 * MAX_LANES + m] = chain;
    end
    foreach (model.seq.completions[i]) cover_chain_span.sample(model.seq.active_span[model.seq.completions[i].level]);
    if (model.commit_log.size() != 0 && model.commit_log[$] == edge_count) begin
      cover_chain_commit.sample(set, cleared, on_pair_hit && (set || cleared));
    end
  endfunction

  always @(negedge clk) begin
    if (cover_chain_hit == null) begin
      cover_chain_hit = new();
      cover_chain_span = new();
      cover_chain_commit = new();
    end
    if (high_run == 2) foreach (cover_chain_last[m]) cover_chain_last[m] = 1'b0;
    if (high_run >= 3 && model.cycle == edge_count) cover_chain();
  end

  // PRBS checkers
  covergroup cg_prbs_lock with function sample (int unsigned polynomial, bit invert, bit msb_first);
    cp_sequence: coverpoint polynomial {bins code[] = {[0 : 5]};}
    cp_invert: coverpoint invert;
    cp_msb_first: coverpoint msb_first;
    cx_sequence_invert: cross cp_sequence, cp_invert;
  endgroup

  covergroup cg_prbs_change with function sample (int unsigned from, int unsigned to, int unsigned cause);
    cp_change: coverpoint {2'(from), 2'(to), 3'(cause)} {
      bins enable = {{2'(PRBS_OFF), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_ENABLE)}};
      bins disable_sync = {{2'(PRBS_SYNC), 2'(PRBS_OFF), 3'(pho_ref_prbs::CAUSE_DISABLE)}};
      bins disable_locked = {{2'(PRBS_LOCKED), 2'(PRBS_OFF), 3'(pho_ref_prbs::CAUSE_DISABLE)}};
      bins restart_sync = {{2'(PRBS_SYNC), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_RESTART)}};
      bins restart_locked = {{2'(PRBS_LOCKED), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_RESTART)}};
      bins lock = {{2'(PRBS_SYNC), 2'(PRBS_LOCKED), 3'(pho_ref_prbs::CAUSE_LOCK)}};
      bins loss_errors = {{2'(PRBS_LOCKED), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_ERRORS)}};
      bins loss_down = {{2'(PRBS_LOCKED), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_DOWN)}};
      bins loss_lane_setting = {{2'(PRBS_LOCKED), 2'(PRBS_SYNC), 3'(pho_ref_prbs::CAUSE_LANE_SETTING)}};
    }
  endgroup

  covergroup cg_prbs_offset with function sample (int unsigned offset, bit suppressed);
    cp_offset: coverpoint offset iff (!suppressed) {bins offset[] = {[0 : WORD_W - 1]};}
    cp_suppressed: coverpoint suppressed {bins dropped = {1};}
  endgroup

  covergroup cg_prbs_command with function sample (bit snapshot, bit clear, bit counted, bit locked);
    cp_command: coverpoint {snapshot, clear} {
      bins snapshot = {2'b10};
      bins clear = {2'b01};
      bins both = {2'b11};
    }
    cp_counted: coverpoint counted {bins with_word = {1}; bins without_word = {0};}
    cp_locked: coverpoint locked;
    cx_command_counted: cross cp_command, cp_counted;
  endgroup

  cg_prbs_lock cover_prbs_lock;
  cg_prbs_change cover_prbs_change;
  cg_prbs_offset cover_prbs_offset;
  cg_prbs_command cover_prbs_command;

  always @(negedge clk) begin
    if (cover_prbs_lock == null) begin
      cover_prbs_lock = new();
      cover_prbs_change = new();
      cover_prbs_offset = new();
      cover_prbs_command = new();
    end
    if (high_run >= 3 && model.cycle == edge_count) begin
      // a declaration in an always block is static, so its initializer would run once at time 0
      foreach (model.prbs.changes[i]) begin
        pho_ref_prbs::change_t change;
        change = model.prbs.changes[i];
        cover_prbs_change.sample(change.from, change.to, change.cause);
        if (change.to == PRBS_LOCKED) begin
          cover_prbs_lock.sample(model.prbs.cfg[change.lane].polynomial, model.prbs.cfg[change.lane].invert,
                                 model.prbs.normalize[change.lane][1]);
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int o = 0; o < WORD_W; o++) begin
          if (model.prbs.raw_vector[l][o]) cover_prbs_offset.sample(o, model.prbs.event_vector[l][o] == 1'b0);
        end
        if (model.prbs.snapshot_now[l] || model.prbs.clear_now[l]) begin
          cover_prbs_command.sample(model.prbs.snapshot_now[l], model.prbs.clear_now[l],
                                    model.prbs.counted_now[l], model.prbs.state[l] == PRBS_LOCKED);
        end
      end
    end
  end

  // segmented capture
  localparam int unsigned COVER_SEGMENT_LAG = 16;

  covergroup cg_segment_count with function sample (int unsigned count);
    cp_count: coverpoint count {bins count[] = {1, 2, 4, 8, 16, 32};}
  endgroup

  // trigger cycle minus the cycle of a segment end, for the triggers that the capture decides
  // after that end: left out of the ended segment, or taken by the next one
  covergroup cg_segment_lag with function sample (int distance);
    cp_distance: coverpoint distance {
      bins left_out = {[-int'(COVER_SEGMENT_LAG) + 1 : 0]};
      bins next_segment = {[1 : COVER_SEGMENT_LAG - 1]};
    }
  endgroup

  covergroup cg_segment_missed with function sample (longint unsigned count);
    cp_missed: coverpoint count {
      bins first = {1};
      bins more = {[2 : $]};
    }
  endgroup

  covergroup cg_segment_command with function sample (bit [2:0] commands);
    cp_arm: coverpoint commands[0] {bins at_end = {1};}
    cp_disarm: coverpoint commands[1] {bins at_end = {1};}
    cp_rearm: coverpoint commands[2] {bins at_end = {1};}
  endgroup

  cg_segment_count cover_segment_count;
  cg_segment_lag cover_segment_lag;
  cg_segment_missed cover_segment_missed;
  cg_segment_command cover_segment_command;
  int unsigned cover_segments_ended;
  longint unsigned cover_segments_missed;
  longint cover_segment_end;
  longint cover_segment_left_out;

  always @(negedge clk) begin
    // The bins of a group whose sampling the build removes show random counts under Verilator,
    // so a build without the capture does not build these groups.
    if (CAPTURE_EN && cover_segment_count == null) begin
      cover_segment_count = new();
      cover_segment_lag = new();
      cover_segment_missed = new();
      cover_segment_command = new();
    end
    if (high_run == 2) begin
      cover_segments_ended = 0;
      cover_segments_missed = 0;
      cover_segment_end = -1;
      cover_segment_left_out = -1;
    end
    if (CAPTURE_EN && high_run >= 3 && model.cycle == edge_count) begin
      // a declaration in an always block is static, so the values are assigned
      bit ended;
      bit trigger;
      ended = tests.segment_ended() > cover_segments_ended;
      trigger = model.final_completion() && model.capture.state == CAPTURE_RUNNING &&
                tests.segment_active_count() > 1;
      if (model.capture.state == CAPTURE_RUNNING && model.capture.arm_cycle == edge_count) begin
        cover_segment_count.sample(tests.segment_active_count());
      end
      if (tests.segment_missed() > cover_segments_missed) begin
        cover_segment_missed.sample(tests.segment_missed());
        cover_segment_left_out = edge_count;
      end
      if (ended) begin
        cover_segment_end = edge_count;
        if (cover_segment_left_out >= 0 && edge_count - cover_segment_left_out < COVER_SEGMENT_LAG) begin
          cover_segment_lag.sample(int'(cover_segment_left_out - edge_count));
        end
      end
      // a command in the cycle of a segment's last entry or in the cycle after it
      if (model.step_commands != '0 && cover_segment_end >= 0 && edge_count - cover_segment_end <= 1) begin
        cover_segment_command.sample(model.step_commands);
      end
      if (trigger && !ended && cover_segment_end >= 0 && edge_count - cover_segment_end < COVER_SEGMENT_LAG &&
          tests.segment_has_trigger() && tests.segment_trigger_cycle() == edge_count) begin
        cover_segment_lag.sample(int'(edge_count - cover_segment_end));
      end
      cover_segments_ended = tests.segment_ended();
      cover_segments_missed = tests.segment_missed();
    end
  end

  // frontier of each group
  localparam int unsigned COVER_HISTORY = 32;
  localparam int unsigned COVER_ARM = 0;
  localparam int unsigned COVER_COMMIT = 1;
  localparam int unsigned COVER_RESTART = 2;
  localparam int unsigned COVER_REALIGN = 0;
  localparam int unsigned COVER_DISABLE = 1;
  localparam int unsigned COVER_SEARCH = 2;

  // advance 1 to 31 is a start of 31 to 1
  covergroup cg_frontier with function sample (int unsigned advance, int unsigned phase, bit straddle);
    cp_advance: coverpoint advance {bins advance[] = {[0 : WORD_W]};}
    cp_phase: coverpoint phase {
      bins boundary = {0};
      bins inside_word = {[1 : WORD_W - 1]};
    }
    cp_straddle: coverpoint straddle {bins with_pop = {1};}
  endgroup

  covergroup cg_frontier_stream with function sample (int unsigned offset);
    cp_start: coverpoint offset {
      bins boundary = {0};
      bins inside_word = {[1 : WORD_W - 1]};
    }
  endgroup

  covergroup cg_frontier_stop with function sample (int unsigned cause, int unsigned phase);
    cp_inside: coverpoint cause iff (phase != 0) {
      bins realign = {COVER_REALIGN};
      bins disabled = {COVER_DISABLE};
      bins search = {COVER_SEARCH};
    }
  endgroup

  // word offset e at an arm, a commit and the landing of a restart
  covergroup cg_frontier_command with function sample (int unsigned command, int unsigned offset);
    cp_arm: coverpoint offset iff (command == COVER_ARM) {
      bins boundary = {0};
      bins inside_word = {[1 : WORD_W - 1]};
    }
    cp_commit: coverpoint offset iff (command == COVER_COMMIT) {
      bins boundary = {0};
      bins inside_word = {[1 : WORD_W - 1]};
    }
    cp_restart: coverpoint offset iff (command == COVER_RESTART) {
      bins boundary = {0};
      bins inside_word = {[1 : WORD_W - 1]};
    }
  endgroup

  covergroup cg_frontier_completion with function sample (bit below_start, bit gap);
    cp_below_start: coverpoint below_start {bins below = {1};}
    cp_gap: coverpoint gap {bins in_gap = {1};}
  endgroup

  // pulses beyond the delivered word
  covergroup cg_frontier_trigger with function sample (bit beyond);
    cp_beyond: coverpoint beyond {
      bins within_word = {0};
      bins beyond_word = {1};
    }
  endgroup

  covergroup cg_frontier_dict with function sample (bit old_byte);
    cp_old_byte: coverpoint old_byte {bins not_looked_up = {1};}
  endgroup

  cg_frontier cover_frontier;
  cg_frontier_stream cover_frontier_stream;
  cg_frontier_stop cover_frontier_stop;
  cg_frontier_command cover_frontier_command;
  cg_frontier_completion cover_frontier_completion;
  cg_frontier_trigger cover_frontier_trigger;
  cg_frontier_dict cover_frontier_dict;

  // one group in one cycle, offset being the word offset e and phase that after the advance
  typedef struct packed {
    bit          locked;
    bit          from_phy;
    int unsigned advance;
    int unsigned offset;
    int unsigned phase;
    bit          pop;
  } cover_view_t;

  cover_view_t cover_views[NUM_GROUPS][COVER_HISTORY];
  longint      cover_view_cycle[COVER_HISTORY];
  bit          cover_locked_last[NUM_GROUPS];
  bit          cover_lost_last[NUM_GROUPS];
  int unsigned cover_phase_last[NUM_GROUPS];
  bit          cover_restart_due;
  int unsigned cover_restart_group;

  // Offset of tx UI ui in its aligned word, from the reference lane's record. A UI that the
  // reference lane has not sampled yet is its next word boundary, because the frontier never
  // passes the reference lane's own front.
  function automatic int unsigned cover_aligned_offset(int unsigned g, longint ui);
    int offset = phy_word_offset(model.align.ref_lane[g], ui);
    return (offset < 0) ? 0 : offset;
  endfunction

  // A group that is not held lost is placed from the PHY's sampling records. A lost group can carry
  // slipped bits, so its view is the model's.
  function automatic cover_view_t cover_frontier_view(int unsigned g, longint t);
    cover_view_t view = '0;
    if (model.align.align[g].state != ALIGN_LOCKED) return view;
    view.locked = 1'b1;
    if (!model.align.align[g].lost) begin
      longint front = phy_front(g, t);
      longint front_last = phy_front(g, t - 1);
      if (front - front_last >= 0 && front - front_last <= WORD_W) begin
        view.from_phy = 1'b1;
        view.advance  = int'(front - front_last);
        view.offset   = cover_aligned_offset(g, front_last);
        view.phase    = cover_aligned_offset(g, front);
        view.pop      = view.offset + view.advance >= WORD_W;
        return view;
      end
    end
    view.advance = WORD_W - model.align.align[g].start;
    view.offset  = model.align.align[g].word_offset;
    view.phase   = model.align.align[g].phase;
    view.pop     = model.align.align[g].word_valid;
    return view;
  endfunction

  // a byte end of a searched position among the old bits of the dictionary group's window
  function automatic bit cover_old_dict_byte();
    int unsigned g = model.dict.search_active;
    int unsigned lanes = model.align.cfg[g].lane_count;
    int unsigned last_end = (model.align.byte_phase[g] + 7) % 8;
    longint front = model.align.frontier[g];
    longint low = front - WORD_W;
    if (!model.align.delivers[g] || model.align.align[g].lost) return 1'b0;
    if (model.align.frontier_last[g] == front || front - model.align.frontier_last[g] == WORD_W) return 1'b0;
    if (low < model.align.stream_start[g] + 7) low = model.align.stream_start[g] + 7;
    for (longint b = low; b < model.align.frontier_last[g]; b++) begin
      int unsigned column;
      if ((b & 7) != last_end) continue;
      column = int'((b & 31) - last_end) / 8;
      for (int unsigned q = 0; q < lanes; q++) begin
        for (int k = 0; k < NUM_DICT_PORTS; k++) begin
          if (model.dict.position_active[k] == lanes * column + q) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void cover_frontiers(longint t);
    int unsigned slot = int'(t % COVER_HISTORY);
    cover_view_t views[NUM_GROUPS];

    // advances, phases, stream starts and groups leaving LOCKED
    for (int g = 0; g < NUM_GROUPS; g++) begin
      views[g] = cover_frontier_view(g, t);
      cover_views[g][slot] = views[g];
      if (views[g].from_phy) begin
        cover_frontier.sample(views[g].advance, views[g].phase,
                              views[g].offset != 0 && views[g].offset + views[g].advance > WORD_W &&
                              model.align.align[g].word_valid);
      end
      if (views[g].locked && model.align.align[g].stream_first) cover_frontier_stream.sample(views[g].offset);
      if (!views[g].locked && cover_locked_last[g]) begin
        int unsigned cause = COVER_REALIGN;
        if (model.align.align[g].state == ALIGN_DISABLED) cause = COVER_DISABLE;
        else if (cover_lost_last[g]) cause = COVER_SEARCH;
        cover_frontier_stop.sample(cause, cover_phase_last[g]);
      end
      cover_locked_last[g] = views[g].locked;
      cover_lost_last[g]   = model.align.align[g].lost;
      cover_phase_last[g]  = views[g].phase;
    end
    cover_view_cycle[slot] = t;

    // commands and the landing of a restart
    if (model.step_commands[0] || (model.step_commands[2] && !model.capture.segmented)) begin
      int unsigned g = model.seq.active_level[0].distance_group;
      cover_frontier_command.sample(COVER_ARM, views[g].locked ? views[g].offset : 0);
    end
    if (model.commit_log.size() != 0 && model.commit_log[$] == t) begin
      int unsigned groups_inside = 0;
      for (int g = 0; g < NUM_GROUPS; g++) if (views[g].locked && views[g].offset != 0) groups_inside++;
      cover_frontier_command.sample(COVER_COMMIT, groups_inside);
    end
    if (cover_restart_due && model.seq.restarted && model.seq.armed) begin
      int unsigned g = cover_restart_group;
      cover_frontier_command.sample(COVER_RESTART, views[g].locked ? views[g].offset : 0);
    end
    cover_restart_due = model.seq.restart_due;
    if (model.seq.restart_due) cover_restart_group = model.seq.active_level[model.seq.restart_target].distance_group;

    // completions below the start of their distance group
    foreach (model.seq.completions[i]) begin
      pho_ref_seq::completion_t done = model.seq.completions[i];
      cover_view_t view = views[done.group];
      if (!view.locked) continue;
      cover_frontier_completion.sample(view.advance != 0 && done.position < WORD_W - view.advance,
                                       view.advance == 0);
    end

    // pulses at the ports, against the view of their reference cycle
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      longint cycle = t - TRIGGER_LATENCY;
      int unsigned past = int'(cycle % COVER_HISTORY);
      cover_view_t view;
      if (trig_valid[k] !== 1'b1 || cycle < 0 || cover_view_cycle[past] != cycle) continue;
      view = cover_views[trig_group[k]][past];
      cover_frontier_trigger.sample(view.locked && view.pop && trig_offset[k] < view.phase);
    end

    if (DICT_EN) cover_frontier_dict.sample(cover_old_dict_byte());
  endfunction

  always @(negedge clk) begin
    if (cover_frontier == null) begin
      cover_frontier = new();
      cover_frontier_stream = new();
      cover_frontier_stop = new();
      cover_frontier_command = new();
      cover_frontier_completion = new();
      cover_frontier_trigger = new();
      // only with the dictionary
      if (DICT_EN) cover_frontier_dict = new();
    end
    if (high_run == 2) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        cover_locked_last[g] = 1'b0;
        cover_lost_last[g]   = 1'b0;
        cover_phase_last[g]  = 0;
      end
      for (int s = 0; s < COVER_HISTORY; s++) cover_view_cycle[s] = -1;
      cover_restart_due = 1'b0;
    end
    if (high_run >= 3 && model.cycle == edge_count) cover_frontiers(edge_count);
  end
