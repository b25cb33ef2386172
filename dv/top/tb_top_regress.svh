  // random mix of the long regression

  // knobs, each with a plusarg of the same name
  int unsigned regress_cycles;
  int unsigned regress_step_min;
  int unsigned regress_step_max;
  int unsigned regress_dict_percent;
  int unsigned regress_commit_percent;
  int unsigned regress_slip_percent;
  int unsigned regress_stop_percent;
  int unsigned regress_capture;
  int unsigned regress_inject_percent;
  int unsigned regress_dense_percent;
  int unsigned regress_settle_stop_percent;
  int unsigned regress_drop_percent;
  int unsigned regress_held_percent;
  int unsigned regress_segment_percent;

  // what the run did, printed at its end
  int unsigned regress_commits;
  int unsigned regress_dict_commands;
  int unsigned regress_slips;
  int unsigned regress_stops;
  int unsigned regress_captures;
  int unsigned regress_injections;
  int unsigned regress_dense_commits;
  int unsigned regress_settle_stops;
  int unsigned regress_slow_drains;
  bit          regress_slow_memory;
  int unsigned regress_drop_steps;
  int unsigned regress_drop_near;
  int unsigned regress_drop_late;
  int unsigned regress_drop_markers;
  int unsigned regress_drop_distance[4];
  int unsigned regress_segment_captures;
  int unsigned regress_segment_rows;
  longint unsigned regress_segment_missed;

  // drops already counted at a realign, and a marker forced near the drops of a group
  int unsigned regress_drops_seen[NUM_LANES];
  longint      regress_marker_word[NUM_LANES];

  random_group_t regress_groups[$];
  int            regress_dense_low = -1;
  int unsigned   regress_down_limit[NUM_GROUPS];
  int unsigned   regress_dict_group;
  int unsigned   regress_dict_positions[4];
  logic [63:0]   regress_dict_patterns[4][$];

  // IDs with bit 10 set are never selected, so that commands during traffic stay invisible to the
  // sequencer while their lookups may go either way
  localparam logic [10:0] REGRESS_QUIET_ID = 11'h400;

  function automatic int unsigned regress_knob(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // 1 to 4 groups of random size over the lanes, an unused lane between some of them
  function automatic void regress_plan_groups();
    int unsigned count = 1 + $urandom_range(NUM_GROUPS - 1);
    int unsigned next_lane = 0;
    if (count > NUM_LANES) count = NUM_LANES;
    for (int unsigned g = 0; g < count && next_lane < NUM_LANES; g++) begin
      random_group_t group;
      int unsigned left = NUM_LANES - next_lane;
      int unsigned room = left - (count - 1 - g);
      int unsigned skews[];
      if (room < 1) break;
      // a whole-width group in about one run of eight
      group.count = (g == 0 && count == 1 && $urandom_range(1)) ? NUM_LANES :
                    1 + $urandom_range(room - 1);
      group.first        = next_lane;
      group.period       = ($urandom_range(2) == 0) ? 0 : 20 + $urandom_range(10);
      group.marker_len   = 32 + $urandom_range(32);
      // the held share draws once either way, so seeds without the knob keep their runs
      group.auto_realign = (regress_held_percent != 0) ? $urandom_range(99) >= regress_held_percent :
                                                         $urandom_range(3) != 0;
      regress_down_limit[g] = $urandom_range(1) ? 8 : 0;
      skews = new[group.count];
      foreach (skews[i]) skews[i] = $urandom_range(200);
      phy_group(group.first, group.count, skews, 70 + $urandom_range(30), $urandom_range(25),
                1500 + $urandom_range(500), (group.period == 0) ? 24 : group.period);
      regress_groups.push_back(group);
      next_lane += group.count;
      if (next_lane < NUM_LANES && left - group.count > count - 1 - g && $urandom_range(3) == 0) begin
        next_lane++;
      end
    end
  endfunction

  function automatic logic [31:0] regress_selector();
    int unsigned pick = $urandom_range(99);
    int unsigned live[$];
    foreach (random_matchers[i]) if (matcher_live[random_matchers[i]]) live.push_back(random_matchers[i]);
    if (pick < 45 && live.size() != 0) return select_lane(live[$urandom_range(live.size() - 1)]);
    if (pick < 60) return select_group($urandom_range(NUM_GROUP_MATCHERS - 1));
    if (pick < 72 && DICT_EN) begin
      // IDs with bit 10 clear, in classes of the low bits
      logic [10:0] mask = 11'h400 | 11'($urandom_range(3));
      return select_dict(11'($urandom_range(3)), mask);
    end
    if (pick < 88) return select_xtrig($urandom_range(NUM_XTRIG - 1));
    return select_lane(NEVER);
  endfunction

  task automatic regress_levels(input int unsigned final_level);
    regress_dense_low = -1;
    for (int level = 0; level <= int'(final_level); level++) begin
      logic [31:0] select[4];
      bit quiet[4];
      random_first_selector(level, select[0]);
      quiet[0] = 1'b0;
      for (int s = 1; s < 4; s++) begin
        select[s] = regress_selector();
        void'(prbs_pick_selector(select[s]));
        quiet[s]  = select[s] == select_lane(NEVER);
      end
      random_level_write(level, select, quiet, regress_groups.size());
    end
  endtask

  // short masks so that random traffic hits
  task automatic regress_group_matcher(input int unsigned m);
    int unsigned bytes = 1 + $urandom_range(2);
    logic [63:0] mask = '0;
    bit not_equal;
    int unsigned g;
    for (int i = 0; i < 2 + $urandom_range(3); i++) mask[$urandom_range(8 * bytes - 1)] = 1'b1;
    not_equal = $urandom_range(9) == 0;
    g = $urandom_range(regress_groups.size() - 1);
    set_group_matcher(m, {$urandom(), $urandom()}, mask, 8 * bytes, not_equal, g);
    if (chain_draw(m)) begin
      write_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m + pho_ref_group::REG_MATCH_CONFIG),
                pho_ref_group::pack_config(8 * bytes, not_equal, g, 1'b1));
    end
  endtask

  function automatic logic [63:0] regress_pattern(input int unsigned table_index);
    return {$urandom(), $urandom()} & pho_ref_dict::length_mask(16 * (table_index + 1));
  endfunction

  // one dictionary command with a quiet ID, run to its end while the traffic goes on
  task automatic regress_dict_command();
    int unsigned table_index = $urandom_range(3);
    int unsigned op = pho_ref_dict::OP_INSERT;
    logic [63:0] pattern = regress_pattern(table_index);
    logic [10:0] id = REGRESS_QUIET_ID | 11'($urandom_range(15));
    if (regress_dict_patterns[table_index].size() != 0 && $urandom_range(2) == 0) begin
      int unsigned k = $urandom_range(regress_dict_patterns[table_index].size() - 1);
      op      = pho_ref_dict::OP_DELETE;
      pattern = regress_dict_patterns[table_index][k];
      regress_dict_patterns[table_index].delete(k);
    end else if ($urandom_range(19) == 0) begin
      op = pho_ref_dict::OP_DELETE;
    end else begin
      regress_dict_patterns[table_index].push_back(pattern);
    end
    dict_run(op, table_index, pattern, id);
    regress_dict_commands++;
    if (op == pho_ref_dict::OP_INSERT && regress_inject_percent != 0 &&
        $urandom_range(99) < regress_inject_percent) begin
      regress_dict_inject(pattern, 2 * (table_index + 1));
    end
  endtask

  // an inserted pattern placed at one port's position of the searched group, so that every table
  // length hits; the quiet ID keeps the hit away from the levels while the port counter counts it
  task automatic regress_dict_inject(input logic [63:0] pattern, input int unsigned bytes);
    int unsigned g = regress_dict_group;
    longint n;
    int unsigned position;
    if (model.align.state[g] != ALIGN_LOCKED || model.align.lost[g]) return;
    n = dict_future_word(g, 2, 3);
    position = regress_dict_positions[$urandom_range(3)];
    if (!place_stream_free(g, dict_word_ui(g, n), position, bytes)) begin
      places_refused++;
      return;
    end
    dict_force_window(g, dict_word_ui(g, n), position, pattern, bytes);
    regress_injections++;
  endtask

  // every level on two matchers of one lane, one for each value of the last bit, so that an event
  // falls at every offset and four levels advance in one word after each boundary entry
  task automatic regress_dense_levels(input int unsigned final_level);
    int unsigned low;
    int unsigned group = 0;
    logic [31:0] select[4];
    if (random_matchers.size() == 0) return;
    low = 4 * (random_matchers[$urandom_range(random_matchers.size() - 1)] / 4);
    foreach (regress_groups[g]) begin
      if (low / 4 >= regress_groups[g].first && low / 4 < regress_groups[g].first + regress_groups[g].count) group = g;
    end
    regress_dense_low = low;
    set_matcher(low, 64'h80, 64'h80, 8, 1'b0);
    set_matcher(low + 1, 64'h00, 64'h80, 8, 1'b0);
    matcher_live[low] = 1'b0;
    matcher_live[low + 1] = 1'b0;
    select[0] = select_lane(low);
    select[1] = select_lane(low + 1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    for (int level = 0; level <= int'(final_level); level++) begin
      set_level(level, select, 16'h000E, 1, 0, 0, 0, 0, group);
      level_matcher[level] = -1;
    end
    regress_dense_commits++;
  endtask

  // a lane stopped in the settle of a realign, so that the other lanes overflow before lock
  task automatic regress_settle_stop();
    int unsigned g = $urandom_range(regress_groups.size() - 1);
    int unsigned lane;
    int unsigned waited = 0;
    if (regress_groups[g].count < 2 || model.align.state[g] == ALIGN_DISABLED) return;
    lane = regress_groups[g].first + $urandom_range(regress_groups[g].count - 1);
    if (model.align.state[g] != ALIGN_SEARCH) regress_realign_group(g);
    while (model.align.state[g] != ALIGN_SETTLE && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (model.align.state[g] != ALIGN_SETTLE) return;
    wait_cycles($urandom_range(3));
    phy.lanes[lane].stopped = 1'b1;
    wait_cycles(20 + $urandom_range(10));
    phy.lanes[lane].stopped = 1'b0;
    regress_settle_stops++;
  endtask

  // 16-bit patterns that random traffic hits, with IDs the levels select, kept for the whole run
  task automatic regress_dict_fill();
    for (int i = 0; i < 6; i++) begin
      dict_run(pho_ref_dict::OP_INSERT, 0, regress_pattern(0), 11'($urandom_range(3)));
      regress_dict_commands++;
    end
    for (int i = 0; i < 6; i++) regress_dict_command();
  endtask

  // a finished capture is checked, then the next one armed with new settings; after a failed
  // check no capture follows, since the drain may still run
  task automatic regress_capture_turn(input bit rearm);
    if (!CAPTURE_EN || !regress_capture) return;
    if (model.capture.state == CAPTURE_DRAINING || model.capture.state == CAPTURE_DONE) begin
      int unsigned errors_before = errors;
      capture_check($sformatf("capture %0d", regress_captures), 0);
      clear_irq_drain($sformatf("capture %0d", regress_captures));
      regress_captures++;
      if (regress_slow_memory) regress_slow_drains++;
      if (errors != errors_before) begin
        regress_overflow_report();
        regress_capture = 0;
        return;
      end
      if (regress_segment_percent != 0 && segment_active_count() > 1) begin
        regress_segment_captures++;
        regress_segment_rows += segment_ended();
        regress_segment_missed += segment_missed();
      end
      if (regress_segment_percent != 0) segment_check_table($sformatf("capture %0d", regress_captures - 1));
      rearm = 1'b1;
    end
    // software's rearm after segment_done, which a single-shot sequencer waits for
    if (regress_segment_percent != 0 && model.capture.segmented && model.seq.stopped &&
        model.capture.state == CAPTURE_RUNNING) begin
      command(CMD_REARM);
    end
    if (!rearm) return;
    memory_timing(20 + $urandom_range(80), 20 + $urandom_range(80), $urandom_range(64));
    regress_slow_memory = axi_mem.aw_ready_percent < 50 || axi_mem.w_ready_percent < 50;
    if (regress_segment_percent != 0) begin
      regress_segment_draw();
    end else begin
      capture_settings(1'b1, $urandom_range(3) == 0 ? 2032 : $urandom_range(2032),
                       CAPTURE_BASE + 64'({$urandom_range(255), 12'h000}));
    end
    // a segmented rearm starts no capture
    capture_arm((model.seq.armed && !model.capture.segmented) ? CMD_REARM : CMD_ARM);
  endtask

  // S and D of the next capture, S = 1 in the rest of the draws
  task automatic regress_segment_draw();
    int unsigned count = 1;
    int unsigned limit;
    if ($urandom_range(99) < regress_segment_percent) count = 2 << $urandom_range(4);
    limit = segment_depth_max(count);
    segment_settings(1'b1, count, $urandom_range(3) == 0 ? limit : $urandom_range(limit),
                     CAPTURE_BASE + 64'({$urandom_range(255), 12'h000}));
  endtask

  function automatic void regress_segment_counters();
    $display("regress: segment counters segment_captures=%0d segment_rows=%0d segment_missed=%0d segment_rearms=%0d",
             regress_segment_captures, regress_segment_rows, regress_segment_missed, model.segmented_rearms);
  endfunction

  task automatic regress_slip();
    int unsigned g = $urandom_range(regress_groups.size() - 1);
    if (regress_groups[g].period == 0) return;
    phy.lanes[regress_groups[g].first + $urandom_range(regress_groups[g].count - 1)].slip($urandom_range(1));
    regress_slips++;
  endtask

  task automatic regress_stop();
    int unsigned g = $urandom_range(regress_groups.size() - 1);
    int unsigned lane = regress_groups[g].first + $urandom_range(regress_groups[g].count - 1);
    phy.lanes[lane].stopped = 1'b1;
    wait_cycles(12 + $urandom_range(24));
    phy.lanes[lane].stopped = 1'b0;
    regress_stops++;
  endtask

  // a group without auto realign stays LOCKED with lost set until the realign command
  task automatic regress_realign();
    foreach (regress_groups[g]) begin
      if (!regress_groups[g].auto_realign && model.align.state[g] == ALIGN_LOCKED && model.align.lost[g]) begin
        regress_realign_group(g);
      end
    end
  endtask

  // words of lane l sampled after word `after` and before edge W
  function automatic int unsigned regress_words_between(input int unsigned l, input longint after, input longint w);
    int unsigned count = 0;
    for (longint i = after + 1; i < longint'(phy.lanes[l].word_cycle.size()); i++) begin
      if (phy.lanes[l].word_cycle[i] < w) count++;
    end
    return count;
  endfunction

  // A realign that follows drops is counted by the valid words between the last dropped word and
  // the realign edge, the fewest over the lanes that dropped since the group's last realign.
  task automatic regress_realign_group(input int unsigned g);
    longint done_edge;
    int unsigned first = regress_groups[g].first;
    int unsigned fewest = 0;
    int unsigned fewest_lane = 0;
    bit dropped = 1'b0;
    bit marker = 1'b0;
    write_timed(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h20), 32'h1, done_edge);
    for (int unsigned l = first; l < first + regress_groups[g].count; l++) begin
      longint last = model.align.dropped_word[l];
      if (model.align.dropped_count[l] != regress_drops_seen[l] && last >= 0) begin
        int unsigned between = regress_words_between(l, last, done_edge);
        if (!dropped || between < fewest) begin
          fewest      = between;
          fewest_lane = l;
        end
        dropped = 1'b1;

        // a forced marker whose hit word the search sees, with the drop among its three words before
        if (regress_marker_word[l] >= 0 && last >= regress_marker_word[l] - 3 &&
            last < regress_marker_word[l] && regress_marker_word[l] > last + between) begin
          marker = 1'b1;
        end
      end
    end
    if (dropped) begin
      $display("regress: realign of group %0d at edge %0d, %0d words after the drop of lane %0d word %0d, forced marker hit word %0d%s",
               g, done_edge, fewest, fewest_lane, model.align.dropped_word[fewest_lane],
               regress_marker_word[fewest_lane], marker ? ", drop among the three words before it" : "");
      if (fewest < 4) begin
        regress_drop_near++;
        regress_drop_distance[fewest]++;
        if (marker) regress_drop_markers++;
      end else begin
        regress_drop_late++;
      end
    end
    for (int unsigned l = first; l < first + regress_groups[g].count; l++) begin
      regress_drops_seen[l]  = model.align.dropped_count[l];
      regress_marker_word[l] = -1;
    end
  endtask

  function automatic int unsigned regress_group_drops(input int unsigned g);
    int unsigned total = 0;
    for (int unsigned l = regress_groups[g].first; l < regress_groups[g].first + regress_groups[g].count; l++) begin
      total += model.align.dropped_count[l];
    end
    return total;
  endfunction

  // The 64-bit marker forced on the lanes of a group that checks no period, its first bit one to
  // three words past the next word of a running lane, so that its hit word lands at about the
  // edge of a realign written now.
  function automatic void regress_force_marker(input int unsigned g, input int unsigned stopped_lane);
    int unsigned ahead = 1 + $urandom_range(2);
    int unsigned offset = $urandom_range(31);
    int unsigned length = model.align.marker_length(g);
    int unsigned first = regress_groups[g].first;
    longint ui = phy.lanes[first == stopped_lane ? first + 1 : first].tx_position() + 32 * ahead + offset;
    phy.force_range(first, regress_groups[g].count, ui, MARKER, 64);
    for (int unsigned l = first; l < first + regress_groups[g].count; l++) begin
      longint next = phy.lanes[l].tx_position();
      if (l == stopped_lane || ui + length - 1 < next) continue;
      regress_marker_word[l] = longint'(phy.lanes[l].words()) + (ui + length - 1 - next) / 32;
    end
  endfunction

  // A lane of a held group stops until the other lanes have dropped a few words, then a realign
  // follows, either while they still drop or a few cycles after the lane comes back, or later.
  task automatic regress_drop_realign();
    int unsigned held[$];
    int unsigned g;
    int unsigned lane;
    int unsigned start_drops;
    int unsigned want = 1 + $urandom_range(4);
    int unsigned waited = 0;
    int unsigned pick = $urandom_range(9);
    bit marker;
    foreach (regress_groups[i]) begin
      if (!regress_groups[i].auto_realign && regress_groups[i].count > 1 &&
          model.align.state[i] == ALIGN_LOCKED) begin
        held.push_back(i);
      end
    end
    if (held.size() == 0) return;
    g    = held[$urandom_range(held.size() - 1)];
    lane = regress_groups[g].first + $urandom_range(regress_groups[g].count - 1);
    start_drops = regress_group_drops(g);

    phy.lanes[lane].stopped = 1'b1;
    while (regress_group_drops(g) < start_drops + want && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (regress_group_drops(g) == start_drops) begin
      phy.lanes[lane].stopped = 1'b0;
      return;
    end
    regress_drop_steps++;
    marker = regress_groups[g].period == 0;

    // realign while dropping, soon after the lane returns, or much later
    if (pick < 4) begin
      if (marker) regress_force_marker(g, lane);
      regress_realign_group(g);
      wait_cycles($urandom_range(6));
      phy.lanes[lane].stopped = 1'b0;
    end else begin
      phy.lanes[lane].stopped = 1'b0;
      wait_cycles((pick < 8) ? $urandom_range(5) : 10 + $urandom_range(80));
      if (model.align.state[g] == ALIGN_LOCKED && model.align.lost[g]) begin
        if (marker && pick < 8) regress_force_marker(g, lane);
        regress_realign_group(g);
      end
    end
  endtask

  task automatic test_regress();
    int unsigned final_level = $urandom_range(NUM_LEVELS - 1);
    int unsigned elapsed = 0;

    regress_cycles         = regress_knob("cycles", 6000);
    regress_step_min       = regress_knob("step_min", 150);
    regress_step_max       = regress_knob("step_max", 600);
    regress_dict_percent   = DICT_EN ? regress_knob("dict_percent", 30) : 0;
    regress_commit_percent = regress_knob("commit_percent", 20);
    regress_slip_percent   = regress_knob("slip_percent", 15);
    regress_stop_percent   = regress_knob("stop_percent", 10);
    regress_capture        = CAPTURE_EN ? regress_knob("capture", 1) : 0;
    regress_inject_percent = DICT_EN ? regress_knob("inject_percent", 0) : 0;
    regress_dense_percent  = regress_knob("dense_percent", 0);
    regress_settle_stop_percent = regress_knob("settle_stop_percent", 0);
    regress_drop_percent   = regress_knob("drop_percent", 0);
    regress_held_percent   = regress_knob("held_percent", 0);
    regress_segment_percent = CAPTURE_EN ? regress_knob("segment_percent", 0) : 0;
    regress_segment_captures = 0;
    regress_segment_rows   = 0;
    regress_segment_missed = 0;
    regress_drop_steps     = 0;
    regress_drop_near      = 0;
    regress_drop_late      = 0;
    regress_drop_markers   = 0;
    regress_drop_distance  = '{0, 0, 0, 0};
    for (int l = 0; l < NUM_LANES; l++) begin
      regress_drops_seen[l]  = 0;
      regress_marker_word[l] = -1;
    end
    regress_injections     = 0;
    regress_dense_commits  = 0;
    regress_settle_stops   = 0;
    if (regress_dense_percent != 0 && final_level < 3) final_level = 3;
    regress_commits        = 0;
    regress_dict_commands  = 0;
    regress_slips          = 0;
    regress_stops          = 0;
    regress_captures       = 0;
    regress_slow_drains    = 0;
    regress_slow_memory    = 1'b0;

    // lanes, skews and gaps before the clock starts
    regress_plan_groups();
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_density[i] = $urandom_range(30);
    prbs_plan(regress_groups, 8);

    apply_reset(4);
    axi_port_checks = 1'b1;
    group_counters  = 1'b1;
    foreach (regress_groups[g]) begin
      for (int unsigned l = regress_groups[g].first;
           l < regress_groups[g].first + regress_groups[g].count; l++) begin
        set_lane(l, $urandom_range(1), $urandom_range(1), regress_down_limit[g]);
        for (int k = 0; k < 4; k++) begin
          if (4 * l + k != NEVER && $urandom_range(2) == 0) random_matchers.push_back(4 * l + k);
        end
      end
      set_group(g, regress_groups[g].first, regress_groups[g].count, regress_groups[g].marker_len,
                regress_groups[g].period, regress_groups[g].auto_realign);
      enable_group(g, 1'b1);
    end
    prbs_random_setup(regress_groups);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    if (random_matchers.size() == 0) random_matchers.push_back(4 * regress_groups[0].first + $urandom_range(2));
    foreach (random_matchers[i]) random_matcher(random_matchers[i]);
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) regress_group_matcher(m);

    // dictionary search on one group, and a first set of patterns
    if (DICT_EN) begin
      int unsigned bytes;
      regress_dict_group = $urandom_range(regress_groups.size() - 1);
      bytes = 4 * regress_groups[regress_dict_group].count;
      dict_wait_idle();
      foreach (regress_dict_positions[k]) regress_dict_positions[k] = $urandom_range(bytes - 1);
      dict_search(regress_dict_group, dict_positions(regress_dict_positions[0], regress_dict_positions[1],
                                                     regress_dict_positions[2], regress_dict_positions[3]));
      regress_dict_fill();
    end

    regress_levels(final_level);
    set_seq(final_level, $urandom_range(4) != 0);
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      set_trig(k, k == 0 || $urandom_range(9) != 0, $urandom_range(final_level));
    end
    for (int i = 0; i < NUM_XTRIG; i++) set_xtrig(i, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    xlink_random_setup();
    command(CMD_COMMIT);
    foreach (regress_groups[g]) wait_locked(g, 800);
    if (CAPTURE_EN && regress_capture) regress_capture_turn(1'b1);
    else command(CMD_ARM);

    // traffic with one random change per step
    while (elapsed < regress_cycles) begin
      int unsigned step = regress_step_min + $urandom_range(regress_step_max - regress_step_min);
      int unsigned pick = $urandom_range(99);
      random_traffic(step);
      elapsed += step;
      regress_capture_turn(1'b0);
      if (regress_drop_percent != 0 && $urandom_range(99) < regress_drop_percent) begin
        regress_drop_realign();
      end else if (pick < regress_dict_percent) begin
        regress_dict_command();
      end else if (pick < regress_dict_percent + regress_commit_percent) begin
        // the two matchers of dense levels keep their setup until the levels are redrawn
        for (int i = 0; i < 1 + $urandom_range(2) && random_matchers.size() != 0; i++) begin
          int unsigned m = random_matchers[$urandom_range(random_matchers.size() - 1)];
          if (regress_dense_low >= 0 && m / 2 == regress_dense_low / 2) continue;
          random_matcher(m);
        end
        regress_group_matcher($urandom_range(NUM_GROUP_MATCHERS - 1));
        if (regress_dense_percent != 0 && $urandom_range(99) < regress_dense_percent) regress_dense_levels(final_level);
        else if ($urandom_range(1)) regress_levels(final_level);
        regress_check_dense();
        command(CMD_COMMIT);
        regress_commits++;
      end else if (pick < regress_dict_percent + regress_commit_percent + regress_slip_percent) begin
        regress_slip();
      end else if (pick < regress_dict_percent + regress_commit_percent + regress_slip_percent +
                           regress_stop_percent) begin
        regress_stop();
      end else if (regress_settle_stop_percent != 0 && $urandom_range(99) < regress_settle_stop_percent) begin
        regress_settle_stop();
      end else if (pick < 95) begin
        command(CMD_CLEAR_HITS | CMD_CLEAR_SUPPRESSED);
      end else if (!(CAPTURE_EN && regress_capture) || model.capture.segmented) begin
        command(CMD_REARM);
      end
      regress_realign();
    end

    // realign, let the groups settle, and finish the capture in flight
    regress_realign();
    wait_cycles(400);
    regress_realign();
    foreach (regress_groups[g]) wait_locked(g, 1600);
    wait_cycles(100);
    if (CAPTURE_EN && regress_capture &&
        (model.capture.state == CAPTURE_DRAINING || model.capture.state == CAPTURE_DONE)) begin
      regress_capture_turn(1'b0);
    end

    $display("regress: %0d groups (lanes %s), %0d commits, %0d dictionary commands, %0d slips, %0d stops, %0d captures checked",
             regress_groups.size(), regress_sizes(), regress_commits, regress_dict_commands,
             regress_slips, regress_stops, regress_captures);
    $display("regress: %0d dictionary windows placed, %0d dense level commits, %0d stops in settle",
             regress_injections, regress_dense_commits, regress_settle_stops);
    $display("regress: %0d windows of a level's first selector placed", random_placed);
    $display("regress: %0d drop steps, realigns after drops at 0 1 2 3 words %0d %0d %0d %0d, later %0d, %0d with a forced marker",
             regress_drop_steps, regress_drop_distance[0], regress_drop_distance[1], regress_drop_distance[2],
             regress_drop_distance[3], regress_drop_late, regress_drop_markers);
    regress_overflow_report();
    regress_counters();
    prbs_regress_counters();
    if (regress_segment_percent != 0) regress_segment_counters();
    xlink_regress_counters();
    regress_check_floor(final_level);
    if (DICT_EN) begin
      dict_check_counters("end");
      checks++;
      if (model.dict.ambiguous_relevant != 0) begin
        fail($sformatf("%0d dictionary lookups could go either way and reach a selector",
                       model.dict.ambiguous_relevant));
      end
      if (model.dict.model_errors != 0) fail($sformatf("%0d dictionary model errors", model.dict.model_errors));
    end
    prbs_random_final();
    xlink_random_final();
    if (CAPTURE_EN) capture_end_checks(0, 0);
    else final_checks(0);
  endtask

  // dense levels need both matchers to compare their bit, unchained
  function automatic void regress_check_dense();
    if (regress_dense_low < 0) return;
    checks++;
    if (model.match.shadow[regress_dense_low].mask == '0 || model.match.shadow[regress_dense_low + 1].mask == '0 ||
        model.match.shadow[regress_dense_low + 1].chain) begin
      fail($sformatf("commit step: dense matchers %0d and %0d redrawn", regress_dense_low, regress_dense_low + 1));
    end
  endfunction

  // every level of the setup completes at least once, and windows were placed for the first selectors
  function automatic void regress_check_floor(input int unsigned final_level);
    int unsigned completed[NUM_LEVELS];
    foreach (completed[l]) completed[l] = 0;
    foreach (model.completion_log[i]) completed[model.completion_log[i].level]++;
    $display("regress: completions of levels 0 to %0d:%s, %0d placements refused on taken bits", final_level,
             regress_level_counts(completed, final_level), places_refused);
    checks++;
    if (random_placed == 0) fail("regress: no window of a level's first selector was placed");
    for (int level = 0; level <= int'(final_level); level++) begin
      checks++;
      if (completed[level] == 0) fail($sformatf("regress: level %0d never completed", level));
    end
  endfunction

  function automatic string regress_level_counts(input int unsigned completed[NUM_LEVELS],
                                                 input int unsigned final_level);
    string text = "";
    for (int level = 0; level <= int'(final_level); level++) text = {text, $sformatf(" %0d", completed[level])};
    return text;
  endfunction

  // overflows of each group by state; a lost group's words after its first overflow differ
  // between the model and the design while the deskew FIFO rule is being fixed
  function automatic void regress_overflow_report();
    foreach (regress_groups[g]) begin
      $display("regress: group %0d overflows locked %0d search %0d settle %0d lost %0d, first while lost at cycle %0d",
               g, model.overflow_in_state[g][pho_ref_top::OVERFLOW_LOCKED],
               model.overflow_in_state[g][pho_ref_top::OVERFLOW_SEARCH],
               model.overflow_in_state[g][pho_ref_top::OVERFLOW_SETTLE],
               model.overflow_in_state[g][pho_ref_top::OVERFLOW_LOST], model.first_lost_overflow[g]);
      if (model.overflow_cycles[g].size() != 0) begin
        string cycles = "";
        foreach (model.overflow_cycles[g][i]) cycles = {cycles, $sformatf(" %0d", model.overflow_cycles[g][i])};
        $display("regress: group %0d overflows before lost in cycles%s", g, cycles);
      end
    end
  endfunction

  // one line that the regression script adds up over the seeds
  function automatic void regress_counters();
    int unsigned overflows[4] = '{0, 0, 0, 0};
    longint unsigned offset_least = model.offset_events[0];
    string line = "regress: counters";
    string names[$] = '{"loss_slip", "loss_stop", "loss_overflow", "realign_auto", "realign_command",
                        "overflow_locked", "overflow_search", "overflow_settle", "overflow_lost",
                        "commit_armed", "dense_words", "offset_least", "four_advances", "xtrig",
                        "dict_16", "dict_32", "dict_48", "dict_64", "slow_drains", "drop_realign_near",
                        "drop_realign_late", "drop_marker", "chain_lane_hits", "chain_group_hits"};
    longint unsigned values[$];

    foreach (model.offset_events[o]) if (model.offset_events[o] < offset_least) offset_least = model.offset_events[o];
    for (int g = 0; g < NUM_GROUPS; g++) for (int k = 0; k < 4; k++) overflows[k] += model.overflow_in_state[g][k];
    values = '{model.loss_by_marker, model.loss_by_down, model.loss_by_overflow, model.auto_realigns,
               model.realign_commands, overflows[0], overflows[1], overflows[2], overflows[3],
               model.commits_armed, model.dense_words, offset_least, model.four_advances,
               model.xtrig_events, model.dict.length_hits[0], model.dict.length_hits[1],
               model.dict.length_hits[2], model.dict.length_hits[3], regress_slow_drains,
               regress_drop_near, regress_drop_late, regress_drop_markers, model.match.pair_hits,
               model.group.pair_hits};
    foreach (names[i]) line = {line, $sformatf(" %s=%0d", names[i], values[i])};
    $display("%s", line);
  endfunction

  function automatic string regress_sizes();
    string text = "";
    foreach (regress_groups[g]) begin
      text = {text, (g == 0) ? "" : " ", $sformatf("%0d", regress_groups[g].count)};
    end
    return text;
  endfunction

  // STATUS after a single-shot trigger, then after a commit while stopped
  task automatic regress_status_level(input string what, input int unsigned want_level);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    for (longint c = setup_edge - 24; c <= done_edge; c++) if (model.level_at(c) == want_level) found = 1'b1;
    checks++;
    if (!model.seq.armed || !model.seq.stopped || !found) begin
      fail($sformatf("model: %s: armed %0b stopped %0b level %0d, the case needs a stop at level %0d", what,
                     model.seq.armed, model.seq.stopped, model.level_at(done_edge), want_level));
    end
    checks++;
    if (data[0] !== 1'b1 || data[1] !== 1'b1 || data[10:8] != want_level) begin
      fail($sformatf("%s: status reads armed %0b stopped %0b level %0d, expected armed, stopped at level %0d",
                     what, data[0], data[1], data[10:8], want_level));
    end
  endtask

  // levels 0 to 3 on events at every offset complete in the first word after arm; single-shot
  // then stops at level 3, which a commit while stopped keeps
  task automatic test_stop_level();
    int unsigned skews[] = '{0, 40};
    logic [31:0] select[4];
    phy_group(0, 2, skews, 90, 10, 1600, 24);
    apply_reset(4);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h80, 64'h80, 8, 1'b0);
    set_matcher(1, 64'h00, 64'h80, 8, 1'b0);
    select[0] = select_lane(0);
    select[1] = select_lane(1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    for (int level = 0; level < 4; level++) set_level(level, select, 16'h000E, 1, 0, 0, 0, 5, 0);
    set_seq(3, 1'b0);
    set_trig(0, 1'b1, 3);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    wait_cycles(40);

    // stop at the final level, then a commit while stopped
    command(CMD_ARM);
    wait_cycles(60);
    regress_status_level("stopped", 3);
    command(CMD_COMMIT);
    wait_cycles(40);
    regress_status_level("commit while stopped", 3);

    // rearm runs the levels again
    command(CMD_REARM);
    wait_cycles(60);
    regress_status_level("stopped after rearm", 3);
    final_checks(2);
  endtask

  task automatic run_regress_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "regress": test_regress();
      "stop_level": test_stop_level();
      default: found = 1'b0;
    endcase
  endtask
