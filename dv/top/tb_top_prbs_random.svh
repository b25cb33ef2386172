  // PRBS lanes in the random test and the regression mix

  // one checked lane as drawn
  typedef struct {
    int unsigned lane;
    int unsigned polynomial;
    bit          invert;
    int unsigned lock_count;
    int unsigned threshold;
    int unsigned rate;
    int          group;
    bit          zero_mask;
  } prbs_lane_t;

  int unsigned prbs_percent;
  prbs_lane_t  prbs_lanes[$];
  longint      prbs_next_ui[NUM_LANES];
  longint      prbs_write_edge[NUM_LANES];
  int          prbs_zero_mask_group;
  int unsigned prbs_zero_mask_lane;
  int unsigned prbs_zero_mask_down;

  // what the run did
  int unsigned prbs_commands[4];
  int unsigned prbs_restarts;
  int unsigned prbs_lane_writes;
  int unsigned prbs_bursts;
  int unsigned prbs_errors_placed;
  int unsigned prbs_reads;

  function automatic bit prbs_random_on();
    return prbs_percent != 0 && prbs_lanes.size() != 0;
  endfunction

  // Lanes of the drawn groups send a sequence at the knob's rate, with their markers still
  // inserted, a free lane may get a one-lane group with no marker, and other free lanes send a
  // sequence outside every group. Called before the reset, after the groups are drawn.
  function automatic void prbs_plan(input random_group_t groups[$], input int unsigned down_limit);
    bit taken[NUM_LANES];
    int unsigned free[$];
    prbs_percent         = regress_knob("prbs_percent", 0);
    prbs_zero_mask_group = -1;
    prbs_lanes.delete();
    foreach (prbs_commands[i]) prbs_commands[i] = 0;
    prbs_restarts      = 0;
    prbs_lane_writes   = 0;
    prbs_bursts        = 0;
    prbs_errors_placed = 0;
    prbs_reads         = 0;
    if (prbs_percent == 0) return;

    foreach (taken[l]) taken[l] = 1'b0;
    foreach (groups[g]) begin
      for (int unsigned l = groups[g].first; l < groups[g].first + groups[g].count; l++) begin
        taken[l] = 1'b1;
        if ($urandom_range(99) < prbs_percent) prbs_lanes.push_back(prbs_draw_lane(l, g, 1'b0));
      end
    end
    foreach (taken[l]) if (!taken[l]) free.push_back(l);
    free.shuffle();

    // one-lane group without marker
    if (free.size() != 0 && groups.size() < NUM_GROUPS && $urandom_range(3) != 0) begin
      int unsigned skews[] = '{$urandom_range(200)};
      prbs_zero_mask_group = groups.size();
      prbs_zero_mask_lane  = free.pop_front();
      prbs_zero_mask_down  = down_limit;
      phy_group(prbs_zero_mask_lane, 1, skews, 70 + $urandom_range(30), $urandom_range(25), 0, 24);
      phy.lanes[prbs_zero_mask_lane].marker_period = 0;
      prbs_lanes.push_back(prbs_draw_lane(prbs_zero_mask_lane, prbs_zero_mask_group, 1'b1));
    end

    foreach (free[i]) begin
      if ($urandom_range(1)) continue;
      phy.set_domain(free[i], 1, free[i], 70 + $urandom_range(30), 0);
      prbs_lanes.push_back(prbs_draw_lane(free[i], -1, 1'b0));
    end

    foreach (prbs_write_edge[l]) prbs_write_edge[l] = -1;
    foreach (prbs_lanes[i]) begin
      phy.lanes[prbs_lanes[i].lane].set_prbs(prbs_lanes[i].polynomial, prbs_lanes[i].invert, 0);
      prbs_next_ui[prbs_lanes[i].lane] = 0;
    end
    $display("prbs setup: %0d lanes, one-lane group %0d on lane %0d", prbs_lanes.size(),
             prbs_zero_mask_group, (prbs_zero_mask_group < 0) ? -1 : int'(prbs_zero_mask_lane));
  endfunction

  // Thresholds of 0 to 4 are exceeded by bursts and by the marker words of an ordinary group, and
  // those above 32 never lose the lock. Most runs send the sequence the checker expects; a few
  // send the other polarity, which never locks.
  function automatic prbs_lane_t prbs_draw_lane(input int unsigned lane, input int group,
                                                input bit zero_mask);
    prbs_lane_t drawn;
    int unsigned pick = $urandom_range(9);
    drawn.lane       = lane;
    drawn.polynomial = $urandom_range(5);
    drawn.invert     = $urandom_range(1);
    drawn.lock_count = ($urandom_range(4) == 0) ? $urandom_range(40) : $urandom_range(6);
    drawn.threshold  = (pick < 4) ? $urandom_range(4) : (pick < 7) ? 5 + $urandom_range(27) :
                       32 + $urandom_range(31);
    drawn.rate       = ($urandom_range(5) == 0) ? 0 : 1 << $urandom_range(4);
    drawn.group      = group;
    drawn.zero_mask  = zero_mask;
    return drawn;
  endfunction

  function automatic logic [31:0] prbs_config_word(input prbs_lane_t drawn, input bit enable);
    bit expect_invert = ($urandom_range(19) == 0) ? !drawn.invert : drawn.invert;
    return pho_ref_prbs::pack_config(enable, expect_invert, drawn.polynomial, drawn.lock_count,
                                     drawn.threshold);
  endfunction

  // after the drawn groups are enabled: the one-lane group joins them, then every checker starts
  task automatic prbs_random_setup(ref random_group_t groups[$]);
    if (!prbs_random_on()) return;
    if (prbs_zero_mask_group >= 0) begin
      random_group_t group;
      logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * prbs_zero_mask_group);
      group.first        = prbs_zero_mask_lane;
      group.count        = 1;
      group.period       = 0;
      group.marker_len   = 8 + $urandom_range(56);
      group.auto_realign = $urandom_range(3) != 0;
      set_lane(prbs_zero_mask_lane, $urandom_range(1), $urandom_range(1), prbs_zero_mask_down);
      set_group(prbs_zero_mask_group, group.first, 1, group.marker_len, 0, group.auto_realign);
      write_reg(base + 16'h0C, '0);
      write_reg(base + 16'h10, '0);
      enable_group(prbs_zero_mask_group, 1'b1);
      groups.push_back(group);
    end
    foreach (prbs_lanes[i]) begin
      write_timed(prbs_addr(prbs_lanes[i].lane, pho_ref_prbs::REG_CONFIG), prbs_config_word(prbs_lanes[i], 1'b1),
                  prbs_write_edge[prbs_lanes[i].lane]);
    end
  endtask

  // a PRBS lane for a selector other than s0, in about a quarter of the draws; the caller marks it
  // as not quiet, so that the truth table keeps every row of s0
  function automatic bit prbs_pick_selector(inout logic [31:0] select);
    if (!prbs_random_on() || $urandom_range(3) != 0) return 1'b0;
    select = ($urandom_range(9) == 0) ? select_prbs($urandom_range(NUM_LANES - 1)) :
                                        select_prbs(prbs_lanes[$urandom_range(prbs_lanes.size() - 1)].lane);
    return 1'b1;
  endfunction

  // single errors at the lane's rate per 1,024 UI over the coming window, and now and then a
  // burst over the lane's threshold inside 16 UI
  function automatic void prbs_place_errors(input int unsigned index, input longint span);
    prbs_lane_t drawn = prbs_lanes[index];
    int unsigned lane = drawn.lane;
    longint from = phy.lanes[lane].tx_position() + 64;
    longint to;
    if (prbs_next_ui[lane] > from) from = prbs_next_ui[lane];
    to = phy.lanes[lane].tx_position() + 64 + span;
    if (to <= from) return;
    prbs_next_ui[lane] = to;
    for (longint word = from; word + 32 <= to; word += 32) begin
      if ($urandom_range(1023) < 32 * drawn.rate) prbs_flip(lane, word + $urandom_range(31));
    end
    if (drawn.threshold < 32 && $urandom_range(29) == 0 && to - from >= 48) begin
      int unsigned burst = drawn.threshold + 1 + $urandom_range(3);
      longint start = from + $urandom_range(int'(to - from) - 48);
      if (burst > 16) burst = 16;
      for (int k = 0; k < 16 && burst != 0; k++) begin
        if ($urandom_range(15 - k) < burst) begin
          prbs_flip(lane, start + k);
          burst--;
        end
      end
      prbs_bursts++;
    end
  endfunction

  // markers are left whole, so that the errors never cost a group its alignment
  function automatic void prbs_flip(input int unsigned lane, input longint ui);
    int unsigned k;
    if (phy.lanes[lane].is_marker_ui(ui, k)) return;
    phy.lanes[lane].error_at(ui);
    prbs_errors_placed++;
  endfunction

  // each traffic step: errors ahead of every PRBS lane, and at drawn steps a command with the
  // lane's registers read back, a restart of its checker or a new polarity or bit order
  task automatic prbs_random_tick();
    int unsigned pick;
    int unsigned index;
    if (!prbs_random_on()) return;
    foreach (prbs_lanes[i]) prbs_place_errors(i, 512);
    pick  = $urandom_range(199);
    index = $urandom_range(prbs_lanes.size() - 1);
    if (pick < 6) begin
      bit snapshot = pick != 0 && pick != 1;
      bit clear = pick < 4;
      write_timed(prbs_addr(prbs_lanes[index].lane, pho_ref_prbs::REG_COMMAND), {30'd0, clear, snapshot},
                  prbs_write_edge[prbs_lanes[index].lane]);
      prbs_commands[{clear, snapshot}]++;
      prbs_random_check_lane(prbs_lanes[index].lane, "traffic");
    end else if (pick < 8) begin
      if ($urandom_range(2) == 0) begin
        prbs_lanes[index].lock_count = $urandom_range(6);
        prbs_lanes[index].threshold  = $urandom_range(40);
      end
      write_timed(prbs_addr(prbs_lanes[index].lane, pho_ref_prbs::REG_CONFIG),
                  prbs_config_word(prbs_lanes[index], $urandom_range(7) != 0), prbs_write_edge[prbs_lanes[index].lane]);
      prbs_restarts++;
    end else if (pick < 10) begin
      // only lanes outside every group, because a group takes a new lane setting from edge W or W+1
      int unsigned outside[$];
      foreach (prbs_lanes[i]) if (prbs_lanes[i].group < 0) outside.push_back(prbs_lanes[i].lane);
      if (outside.size() == 0) return;
      set_lane(outside[$urandom_range(outside.size() - 1)], $urandom_range(1), $urandom_range(1), 0);
      prbs_lane_writes++;
    end
  endtask

  // Registers of a lane read in traffic. The settings and snapshots change only by the writes of
  // this file, so they must read exactly, and the live fields may hold any model value from 16
  // cycles before the setup phase, but not from before the lane's last write, to the completion.
  task automatic prbs_random_check_lane(input int unsigned lane, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    longint from;
    int unsigned offsets[] = '{pho_ref_prbs::REG_CONFIG, pho_ref_prbs::REG_STATUS,
                               pho_ref_prbs::REG_EVENTS, pho_ref_prbs::REG_BITS_LO,
                               pho_ref_prbs::REG_BITS_HI, pho_ref_prbs::REG_ERRORS_LO,
                               pho_ref_prbs::REG_ERRORS_HI, pho_ref_prbs::REG_LOSS_COUNT};
    foreach (offsets[i]) begin
      logic [15:0] addr = prbs_addr(lane, offsets[i]);
      bit found = 1'b0;
      bit live = offsets[i] == pho_ref_prbs::REG_STATUS || offsets[i] == pho_ref_prbs::REG_EVENTS ||
                 offsets[i] == pho_ref_prbs::REG_LOSS_COUNT;
      read_reg(addr, data, setup_edge, done_edge);
      from = live ? setup_edge - 16 : done_edge;
      if (from <= prbs_write_edge[lane]) from = prbs_write_edge[lane] + 1;
      for (longint c = from; c <= done_edge; c++) begin
        if (model.prbs.read_at(addr, c) === data) found = 1'b1;
      end
      prbs_reads++;
      checks++;
      if (!found) begin
        fail($sformatf("%s: lane %0d PRBS register %02h reads %08h, model %08h at the completion", what,
                       lane, offsets[i], data, model.prbs.read_at(addr, done_edge)));
      end
    end
  endtask

  // end of a random run: a snapshot of every lane, its registers, and the model's own errors
  task automatic prbs_random_final();
    if (!prbs_random_on()) return;
    for (int l = 0; l < NUM_LANES; l++) begin
      write_timed(prbs_addr(l, pho_ref_prbs::REG_COMMAND), 32'h1, prbs_write_edge[l]);
      prbs_random_check_lane(l, "end");
    end
    checks++;
    if (model.prbs.model_errors != 0) fail($sformatf("%0d PRBS model errors", model.prbs.model_errors));
    $display("prbs: %0d lanes, %0d errors placed, %0d bursts, commands %0d %0d %0d, %0d restarts, %0d lane writes, %0d reads",
             prbs_lanes.size(), prbs_errors_placed, prbs_bursts, prbs_commands[1], prbs_commands[2],
             prbs_commands[3], prbs_restarts, prbs_lane_writes, prbs_reads);
    $display("prbs: %0d locks, losses on errors %0d, down %0d, lane setting %0d, %0d error bits, %0d events, %0d suppressed, %0d outside, %0d completions",
             model.prbs.cause_total[pho_ref_prbs::CAUSE_LOCK], model.prbs.cause_total[pho_ref_prbs::CAUSE_ERRORS],
             model.prbs.cause_total[pho_ref_prbs::CAUSE_DOWN], model.prbs.cause_total[pho_ref_prbs::CAUSE_LANE_SETTING],
             model.prbs.error_bits_total, prbs_event_total(), model.prbs.suppressed_bits,
             model.prbs.outside_bits, model.seq.prbs_completions);
  endtask

  function automatic longint unsigned prbs_event_total();
    longint unsigned total = 0;
    foreach (model.prbs.offset_events[o]) total += model.prbs.offset_events[o];
    return total;
  endfunction

  // the mix's second counter line, added up by the regression script like the first
  function automatic void prbs_regress_counters();
    string line = "regress: prbs counters";
    string names[$] = '{"prbs_lock", "prbs_loss_errors", "prbs_loss_down", "prbs_loss_setting",
                        "prbs_restart", "prbs_error_bits", "prbs_events", "prbs_suppressed",
                        "prbs_outside", "prbs_snapshot", "prbs_clear", "prbs_snapshot_clear",
                        "prbs_completions", "prbs_zero_mask_locks"};
    longint unsigned values[$];
    values = '{model.prbs.cause_total[pho_ref_prbs::CAUSE_LOCK], model.prbs.cause_total[pho_ref_prbs::CAUSE_ERRORS],
               model.prbs.cause_total[pho_ref_prbs::CAUSE_DOWN],
               model.prbs.cause_total[pho_ref_prbs::CAUSE_LANE_SETTING],
               model.prbs.cause_total[pho_ref_prbs::CAUSE_RESTART], model.prbs.error_bits_total,
               prbs_event_total(), model.prbs.suppressed_bits, model.prbs.outside_bits, prbs_commands[1],
               prbs_commands[2], prbs_commands[3], model.seq.prbs_completions,
               (prbs_zero_mask_group < 0) ? 0 : model.align.lock_count[prbs_zero_mask_group]};
    foreach (names[i]) line = {line, $sformatf(" %s=%0d", names[i], values[i])};
    $display("%s", line);
  endfunction
