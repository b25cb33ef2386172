  // LANE_STATUS.down against the model over the read window; returns the value read
  task automatic plan_read_down(input int unsigned lane, input int unsigned slack, output bit down);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * lane + 'h4), data, setup_edge,
             done_edge);
    down = data[16];
    for (longint c = setup_edge - slack; c <= done_edge; c++) begin
      if (plan_down_log.exists(c) && plan_down_log[c][lane] == down) found = 1'b1;
    end
    checks++;
    if (!found) begin
      fail($sformatf("lane %0d down reads %0b in the read of edges %0d to %0d, model %0b", lane, down,
                     setup_edge, done_edge, plan_down_log.exists(done_edge) ? plan_down_log[done_edge][lane] : 1'bx));
    end
  endtask

  // lanes that never send: the low count starts at reset, 0 disables the detection,
  // and the flag is read as a level until a valid sample clears it. The four lanes are
  // b to b+3, above the smoke group where the build has them.
  task automatic test_plan_lane_down();
    int unsigned b = (NUM_LANES >= 8) ? 4 : 0;
    int unsigned reads_high[MAX_LANES];
    int unsigned reads_low[MAX_LANES];
    longint limit_edge;
    bit down;
    smoke_phy();
    for (int l = b + 1; l < b + 4; l++) phy.lanes[l].stopped = 1'b1;
    apply_reset(4);
    for (int l = 0; l < MAX_LANES; l++) begin
      reads_high[l] = 0;
      reads_low[l]  = 0;
    end

    // lane b sends, lane b+1 never sends with the detection off, lane b+3 never sends
    set_lane(b, 1'b0, 1'b0, 3);
    set_lane(b + 1, 1'b0, 1'b0, 0);
    set_lane(b + 3, 1'b0, 1'b0, 120);
    while (edge_count < reset_edge + 60) begin
      for (int l = b; l < b + 4; l++) begin
        plan_read_down(l, 8, down);
        if (down) reads_high[l]++;
        else reads_low[l]++;
      end
    end

    // lane b+2 has been low for 60 cycles when its limit of 40 is written, so it is down at once
    write_timed(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * (b + 2)),
                pho_ref_top::pack_lane(1'b0, 1'b0, 40), limit_edge);
    wait_cycles(6);
    plan_read_down(b + 2, 2, down);
    checks++;
    if (!down) fail($sformatf("lane %0d, low since reset, is not down 6 cycles after its limit of 40 was written", b + 2));
    if (plan_down_log[limit_edge][b + 2] !== 1'b1) fail($sformatf("model: lane %0d not down at the write of its limit", b + 2));

    // lane b+3 goes down at R+121, then comes back with its first valid sample
    while (edge_count < reset_edge + 140) begin
      for (int l = b + 1; l < b + 4; l++) begin
        plan_read_down(l, 8, down);
        if (down) reads_high[l]++;
        else reads_low[l]++;
      end
    end
    phy.lanes[b + 3].stopped = 1'b0;
    phy.lanes[b + 2].stopped = 1'b0;
    wait_cycles(12);
    for (int l = b; l < b + 4; l++) begin
      plan_read_down(l, 2, down);
      checks++;
      if (down) fail($sformatf("lane %0d still down after it sent again", l));
    end
    checks++;
    if (reads_high[b] != 0 || reads_high[b + 1] != 0) fail("a sending lane or a lane with the detection off read down");
    if (reads_low[b + 3] < 3 || reads_high[b + 3] < 2) begin
      fail($sformatf("lane %0d read down %0d times and up %0d times, both wanted", b + 3, reads_high[b + 3],
                     reads_low[b + 3]));
    end
    if (plan_down_log[reset_edge + 120][b + 3] !== 1'b0 || plan_down_log[reset_edge + 121][b + 3] !== 1'b1) begin
      fail($sformatf("model: lane %0d not down from the 121st cycle after reset", b + 3));
    end

    // the smoke group needs lane b+1 when it lies inside it
    phy.lanes[b + 1].stopped = 1'b0;
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(6);
    final_checks(6);
  endtask

  // edge detection across commits that change invert or enable while the input holds its level
  task automatic test_plan_xtrig_invert();
    int unsigned commit_completions = 0;
    int unsigned events = 0;
    bit invert = 1'b0;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    capture_levels(1, 1'b1);
    set_xtrig(0, 1'b1, 1'b0, 1'b1);
    command(CMD_COMMIT);
    wait_cycles(24);
    command(CMD_ARM);

    // one rising edge, then the level held high through commits that change invert
    xtrig_hold(1'b1);
    wait_cycles(30);
    for (int round = 0; round < 4; round++) begin
      invert = !invert;
      set_xtrig(0, 1'b1, invert, 1'b1);
      command(CMD_COMMIT);
      wait_cycles(30);
    end

    // held low, with invert changed both ways
    xtrig_hold(1'b0);
    wait_cycles(30);
    for (int round = 0; round < 4; round++) begin
      invert = !invert;
      set_xtrig(0, 1'b1, invert, 1'b1);
      command(CMD_COMMIT);
      wait_cycles(30);
    end

    // an input enabled while its level is high under the new setting
    set_xtrig(0, 1'b0, 1'b1, 1'b1);
    command(CMD_COMMIT);
    wait_cycles(30);
    set_xtrig(0, 1'b1, 1'b1, 1'b1);
    command(CMD_COMMIT);
    wait_cycles(30);

    // real edges: inverted, the falling pin edge is the event
    for (int round = 0; round < 3; round++) begin
      xtrig_hold(1'b1);
      wait_cycles(10);
      xtrig_hold(1'b0);
      wait_cycles(20);
    end
    set_xtrig(0, 1'b1, 1'b0, 1'b1);
    command(CMD_COMMIT);
    wait_cycles(30);
    for (int round = 0; round < 3; round++) begin
      xtrig_hold(1'b1);
      wait_cycles(10);
      xtrig_hold(1'b0);
      wait_cycles(20);
    end

    foreach (model.completion_log[i]) begin
      events++;
      foreach (model.commit_log[j]) begin
        if (model.completion_log[i].cycle == model.commit_log[j]) commit_completions++;
      end
    end
    checks++;
    if (commit_completions != 0) fail($sformatf("model: %0d completions in commit cycles", commit_completions));
    if (events != 7) fail($sformatf("model: %0d cross-trigger events, 7 edges were sent", events));
    final_checks(7);
  endtask

  // counts of 1,024 and more: one of two matchers on the same bit hits at every offset
  task automatic test_plan_count();
    int unsigned counts[4] = '{1024, 1025, 4099, 65537};
    int unsigned waits[4] = '{200, 200, 300, 2800};
    int unsigned done[4];
    logic [31:0] select[4];
    longint start;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    set_matcher(0, 64'h0, 64'h1, 8, 1'b0);
    set_matcher(1, 64'h1, 64'h1, 8, 1'b0);
    select[0] = select_lane(0);
    select[1] = select_lane(1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    command(CMD_COMMIT);
    wait_cycles(24);
    command(CMD_ARM);
    foreach (counts[round]) begin
      set_level(0, select, 16'hEEEE, counts[round], 0, 0, 0, 0, 0);
      command(CMD_COMMIT);
      start = edge_count;
      wait_cycles(waits[round]);
      done[round] = 0;
      foreach (model.completion_log[i]) if (model.completion_log[i].cycle > start) done[round]++;
      checks++;
      if (done[round] == 0) fail($sformatf("model: no completion with count %0d", counts[round]));
      $display("count %0d: %0d completions in %0d cycles", counts[round], done[round], waits[round]);
    end
    final_checks(5);
  endtask

  // disarm one cycle before, in and one cycle after the cycle of a completion
  task automatic test_plan_disarm_completion();
    int unsigned leads[6] = '{4, 3, 2, 2, 3, 4};
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    capture_levels(1, 1'b1);
    command(CMD_COMMIT);
    wait_cycles(24);
    foreach (leads[round]) begin
      longint disarm_edge;
      longint event_cycle;
      int unsigned found = 0;
      command(CMD_ARM);
      wait_cycles(20 + $urandom_range(10));

      // a request placed after edge P completes at P+5, and a level set after edge P is sampled at P+2
      @(negedge clk);
      fork
        write_timed(pho_ref_top::REG_CONTROL, CMD_DISARM, disarm_edge);
        begin
          repeat (leads[round]) @(negedge clk);
          xtrig_density[0] = 100;
          @(negedge clk);
          xtrig_density[0] = 0;
        end
      join
      event_cycle = disarm_edge + leads[round] - 3;
      wait_cycles(30);
      foreach (model.completion_log[i]) begin
        if (model.completion_log[i].cycle >= disarm_edge - 4) found++;
      end
      checks++;
      if (event_cycle < disarm_edge ? found != 1 : found != 0) begin
        fail($sformatf("model: %0d completions for an event of cycle %0d and a disarm of edge %0d",
                       found, event_cycle, disarm_edge));
      end
      if (model.seq.armed) fail("model: still armed after the disarm");
    end
    final_checks(2);
  endtask

  // random pprot on every transfer changes nothing
  task automatic test_plan_pprot();
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    smoke_phy();
    apply_reset(4);
    apb_random_pprot = 1'b1;
    check_id();
    smoke_setup();
    command(CMD_ARM);
    apb_transfer(1'b1, pho_ref_capture::REG_DEPTH, 32'd5, 4'h7, data, err, setup_edge, done_edge);
    apb_transfer(1'b1, pho_ref_capture::REG_DEPTH, 32'd2033, 4'hF, data, err, setup_edge, done_edge);
    apb_transfer(1'b0, 16'h0002, '0, 4'h0, data, err, setup_edge, done_edge);
    smoke_traffic(8);
    final_checks(8);
  endtask

  // invert and msb_first of a lane in a locked group, written at an edge where the lane has a
  // valid gap, so that either allowed cycle of effect gives the same words
  task automatic test_plan_lane_setting();
    logic [31:0] select[4];
    int unsigned gaps = 0;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    for (int l = 0; l < 4; l++) begin
      set_matcher(4 * l + 1, 64'($urandom_range(255)), 64'hFF, 8, 1'b0);
      set_matcher(4 * l + 2, SMOKE_PATTERN, 64'hFF_FFFF, 24, 1'b0);
      select[l] = select_lane(4 * l + 2);
    end
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    command(CMD_COMMIT);
    wait_cycles(24);
    command(CMD_ARM);

    for (int round = 0; round < 8; round++) begin
      int unsigned lane = round % 4;
      bit invert = phy.lanes[lane].invert ^ !round[0];
      bit msb_first = phy.lanes[lane].msb_first ^ round[0];
      longint write_edge;
      longint gap_edge;
      wait_cycles(30 + $urandom_range(20));
      @(negedge clk);
      fork
        write_timed(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * lane),
                    pho_ref_top::pack_lane(invert, msb_first, 0), write_edge);
        begin
          repeat (3) @(negedge clk);
          phy.hold[lane] = 1'b1;
          @(negedge clk);
          phy.hold[lane] = 1'b0;
          phy.lanes[lane].invert    = invert;
          phy.lanes[lane].msb_first = msb_first;
          @(negedge clk);
          gap_edge = model.cycle;
          if (!model.align.lane_valid[lane]) gaps++;
        end
      join
      checks++;
      if (write_edge != gap_edge) fail($sformatf("test: lane write at edge %0d, gap at %0d", write_edge, gap_edge));
      for (int shot = 0; shot < 2; shot++) begin
        void'(inject(0, lane, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
        wait_cycles(40);
      end
    end
    checks++;
    if (gaps != 8) fail($sformatf("test: only %0d of 8 lane writes met a valid gap", gaps));
    if (model.align.loss_count[0] != 0) fail("model: the group lost alignment");
    final_checks(16);
  endtask

  // GROUP_STATUS against the model over the read window
  task automatic plan_check_group_status(input int unsigned g, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data, setup_edge,
             done_edge);
    for (longint c = setup_edge - 4; c <= done_edge; c++) begin
      pho_align_state_e state;
      int unsigned ref_lane;
      int unsigned phase;
      model.status_at(g, c, state, ref_lane, phase);
      if (data[1:0] == state) found = 1'b1;
    end
    checks++;
    if (!found) fail($sformatf("%s: group %0d state reads %0d, model %0s", what, g, data[1:0],
                               model.align.state[g].name()));
  endtask

  // GROUP_EVENTS bits against what the test expects, then cleared
  task automatic plan_check_events(input int unsigned g, input logic [3:0] expected, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g);
    read_reg(base + 16'h1C, data, setup_edge, done_edge);
    checks++;
    if (data[3:0] !== expected) begin
      fail($sformatf("%s: group %0d events read %04b, expected %04b", what, g, data[3:0], expected));
    end
    write_reg(base + 16'h1C, 32'hF);
  endtask

  // dense triggers on group 0, one a word, so that any word the design delivers and the model
  // does not, or the other way round, shows at the outputs
  task automatic plan_dense_setup(input int unsigned lanes, input bit auto_realign, input int unsigned down);
    for (int l = 0; l < int'(lanes); l++) set_lane(l, 1'b0, l[0], down);
    set_group(0, 0, lanes, 64, 24, auto_realign);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h5, 64'h7, 8, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
  endtask

  // a realign whose completion edge is one before, at and one after the end of settle
  task automatic test_plan_realign_lock();
    int unsigned skews[] = '{40, 0, 90, 17};
    int deltas[6] = '{-1, 0, 1, 0, 1, -1};
    phy_group(0, 4, skews, 100, 0, 1600, 24);
    apply_reset(4);
    plan_dense_setup(4, 1'b1, 0);
    wait_locked(0, 800);
    command(CMD_ARM);
    foreach (deltas[round]) begin
      longint lock_end;
      longint target;
      longint realign_edge;
      pho_align_state_e state;
      int unsigned ref_lane;
      int unsigned phase;
      wait_cycles(30 + $urandom_range(30));
      realign_group(0);
      while (model.align.state[0] != ALIGN_SETTLE) @(negedge clk);
      lock_end = model.align.lock_cycle[0] + SETTLE_CYCLES;
      target = lock_end + deltas[round];

      // a request placed after edge P completes at P+5
      while (edge_count < target - 5) @(negedge clk);
      write_timed(16'(pho_ref_top::REG_GROUP_BASE + 'h20), 32'h1, realign_edge);
      checks++;
      if (realign_edge != target) fail($sformatf("test: realign at edge %0d, wanted %0d", realign_edge, target));
      model.status_at(0, realign_edge, state, ref_lane, phase);
      if (state != ALIGN_SEARCH) fail($sformatf("model: state %0s after a realign at edge %0d", state.name(),
                                                realign_edge));
      plan_check_group_status(0, "after the realign");
      wait_locked(0, 800);
      plan_check_group_status(0, "locked again");
      wait_cycles(40);
    end
    final_checks(100);
  endtask

  // a lane goes down on a group without auto_realign, and the group is disabled one cycle
  // before the loss and while it is lost
  task automatic test_plan_disable_loss(input int deltas[]);
    int unsigned skews[] = '{40, 0, 90, 17};
    int unsigned errors;
    phy_group(0, 4, skews, 100, 0, 1600, 24);
    apply_reset(4);
    plan_dense_setup(4, 1'b0, 0);
    set_lane(1, 1'b0, 1'b1, 8);
    wait_locked(0, 800);
    command(CMD_ARM);
    plan_check_events(0, 4'b0000, "locked");
    errors = model.align.error_count[0];
    foreach (deltas[round]) begin
      longint loss_cycle;
      longint disable_edge;
      int unsigned losses = model.align.loss_count[0];
      wait_cycles(40 + $urandom_range(20));

      // lane 1 sends no word from edge P+2, so it is down from edge P+10
      @(negedge clk);
      loss_cycle = edge_count + 2 + 8;
      phy.lanes[1].stopped = 1'b1;
      while (edge_count < loss_cycle + deltas[round] - 5) @(negedge clk);
      group_word[0][0] = 1'b0;
      write_timed(16'(pho_ref_top::REG_GROUP_BASE), group_word[0], disable_edge);
      phy.lanes[1].stopped = 1'b0;
      checks++;
      if (disable_edge != loss_cycle + deltas[round]) begin
        fail($sformatf("test: disable at edge %0d, loss at %0d, wanted %0d apart", disable_edge, loss_cycle,
                       deltas[round]));
      end
      if (model.align.loss_count[0] != losses + (deltas[round] > 0)) begin
        fail($sformatf("model: %0d losses for a disable %0d cycles after the loss", model.align.loss_count[0] - losses,
                       deltas[round]));
      end
      wait_cycles(10);
      plan_check_group_status(0, "disabled");

      // the search after the previous enable can miss its window, which sets align_error
      plan_check_events(0, {2'b00, model.align.error_count[0] != errors, deltas[round] > 0}, "disabled");
      errors = model.align.error_count[0];

      // enabled again, the lost flag is gone and nothing is suppressed
      enable_group(0, 1'b1);
      wait_locked(0, 800);
      checks++;
      if (model.align.lost[0]) fail("model: group 0 lost after it was enabled again");
      wait_cycles(60);
    end
    final_checks(100);
  endtask

  // a lane that misses the search window, and one whose hit lands on the last cycle of the
  // window or the cycle after it
  task automatic plan_hold(input int unsigned lane, input int unsigned cycles);
    if (cycles == 0) return;
    phy.hold[lane] = 1'b1;
    repeat (cycles) @(negedge clk);
    phy.hold[lane] = 1'b0;
  endtask

  task automatic test_plan_search_window();
    int unsigned skews[] = '{0, 256};
    int unsigned natural = 0;
    int unsigned on_last = 0;
    int unsigned after_last = 0;
    int unsigned errors_before;
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    apply_reset(4);
    plan_dense_setup(2, 1'b1, 0);
    wait_locked(0, 800);
    command(CMD_ARM);
    plan_check_events(0, 4'b0000, "first lock");

    // round 0 measures lane 1's hit after lane 0's, later rounds hold lane 1 so that it hits
    // on the last cycle of the window or one cycle later
    for (int round = 0; round < 14; round++) begin
      longint first_hit;
      int unsigned hold;
      errors_before = model.align.error_count[0];
      wait_cycles(20 + $urandom_range(40));
      plan_realign_after_marker();
      while (!model.align.window_open[0]) @(negedge clk);
      first_hit = model.cycle;
      checks++;
      if (!model.align.lane_hit[0] || model.align.lane_hit[1]) fail("test: lane 1 hit first");
      hold = (round == 0) ? 0 : SEARCH_WINDOW_CYCLES + round % 2 - natural;
      plan_hold(1, hold);
      while (model.align.state[0] == ALIGN_SEARCH && model.align.error_count[0] == errors_before &&
             model.cycle < first_hit + 20) @(negedge clk);

      // lane 0 is held as long, so the skew is 256 UI again at the end of settle
      plan_hold(0, hold);
      if (round == 0) begin
        natural = int'(model.align.lock_cycle[0] - first_hit);
        $display("lane 1 hits %0d cycles after lane 0", natural);
        checks++;
        if (model.align.state[0] != ALIGN_SETTLE || natural < 5 || natural > 9) begin
          fail($sformatf("test: lane 1 hits %0d cycles after lane 0 in state %0s", natural,
                         model.align.state[0].name()));
          break;
        end
      end else if (model.align.error_count[0] != errors_before) begin
        $display("hold %0d: window missed, first hit at %0d", hold, first_hit);
        checks++;
        if (round % 2 == 1) after_last++;
        else fail($sformatf("test: window missed with lane 1 held %0d cycles", hold));
      end else begin
        $display("hold %0d: lock cycle %0d for a first hit at %0d", hold, model.align.lock_cycle[0], first_hit);
        checks++;
        if (round % 2 == 0 && model.align.lock_cycle[0] == first_hit + SEARCH_WINDOW_CYCLES) on_last++;
        else fail($sformatf("test: lock cycle %0d with lane 1 held %0d cycles, first hit at %0d",
                            model.align.lock_cycle[0], hold, first_hit));
      end
      wait_locked(0, 800);
      wait_cycles(20);
      plan_check_group_status(0, "after the search");
      plan_check_events(0, {2'b00, model.align.error_count[0] != errors_before, 1'b0}, "after the search");
    end
    checks++;
    if (on_last != 6 || after_last != 7) begin
      fail($sformatf("model: %0d locks on the last cycle of the window, %0d misses by one cycle", on_last,
                     after_last));
    end

    // a lane without the marker never locks the group
    phy.lanes[1].marker_start = longint'(1) << 50;
    errors_before = model.align.error_count[0];
    realign_group(0);
    wait_cycles(300);
    plan_check_group_status(0, "lane without the marker");
    checks++;
    if (model.align.error_count[0] < errors_before + 5) fail("model: too few window misses without the marker");
    plan_check_events(0, 4'b0010, "lane without the marker");
    final_checks(20);
  endtask

  // level 1 passes its maximum in the last cycle of its timeout, so both restart it at one
  // boundary, and level 2 counts two events from that boundary on
  task automatic test_plan_max_timeout();
    int unsigned skews[] = '{40, 0, 90, 17};
    logic [31:0] select[4];
    int unsigned two = 0;
    phy_group(0, 4, skews, 100, 0, 1600, 24);
    apply_reset(4);
    for (int l = 0; l < 4; l++) set_lane(l, 1'b0, l[0], 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    select[0] = select_xtrig(0);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(0, select, 16'hAAAA, 1, 0, 0, 0, 0, 0);
    select[0] = select_lane(NEVER);
    set_level(1, select, 16'hAAAA, 1, 0, 32 * 8 + 5, 10, 2, 0);
    select[0] = select_xtrig(0);
    set_level(2, select, 16'hAAAA, 2, 0, 0, 0, 0, 0);
    set_seq(2, 1'b0);
    set_trig(0, 1'b1, 2);
    set_trig(1, 1'b1, 0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 800);

    for (int round = 0; round < 4; round++) begin
      longint start;
      longint first_event;
      command(round == 0 ? CMD_ARM : CMD_REARM);
      wait_cycles(20);
      start = edge_count;

      // events sampled at T0, T0+10 and T0+11
      @(negedge clk);
      first_event = edge_count + 2;
      xtrig_density[0] = 100;
      @(negedge clk);
      xtrig_density[0] = 0;
      repeat (9) @(negedge clk);
      xtrig_density[0] = 100;
      repeat (2) @(negedge clk);
      xtrig_density[0] = 0;
      wait_cycles(40);
      foreach (model.completion_log[i]) begin
        if (model.completion_log[i].cycle > start && model.completion_log[i].level == 2) two++;
      end

      // the maximum passes in T0+9 and the timeout falls due at the boundary of T0+10
      checks++;
      if (model.level_at(first_event + 8) != 1 || model.level_at(first_event + 9) != 2) begin
        fail($sformatf("test: level %0d after T0+8 and %0d after T0+9, wanted 1 and 2",
                       model.level_at(first_event + 8), model.level_at(first_event + 9)));
      end
    end
    checks++;
    if (two != 4) fail($sformatf("model: level 2 completed %0d times in 4 rounds", two));
    final_checks(8);
  endtask

  function automatic string plan_delta(input int delta);
    return $sformatf("%s%0d", (delta < 0) ? "-" : "+", (delta < 0) ? -delta : delta);
  endfunction

  // CAPTURE_STATUS read now, against the model
  task automatic plan_capture_status(input string what, output logic [31:0] data, output longint done_edge);
    longint setup_edge;
    read_reg(pho_ref_capture::REG_STATUS, data, setup_edge, done_edge);
    void'(capture_status_matches(data, done_edge, what));
  endtask

  // a one-cycle event of input 0 sampled at edge P+2, for the negedge after edge P
  task automatic plan_event_at_next();
    xtrig_density[0] = 100;
    @(negedge clk);
    xtrig_density[0] = 0;
  endtask

  // a capture of 16 entries from its trigger whose last entry is of cycle Tl, then a command
  // completing at edge Tl + delta; returns the edge of the command and its pslverr
  task automatic plan_command_at_end(input logic [31:0] bits, input int delta, output longint last_cycle,
                                     output longint command_edge, output logic err);
    logic [31:0] rdata;
    longint setup_edge;
    longint event_edge;
    @(negedge clk);
    event_edge = edge_count + 2;
    plan_event_at_next();
    last_cycle = event_edge + 15;

    // a request placed after edge P completes at edge P+5
    while (edge_count < last_cycle + delta - 5) @(negedge clk);
    apb_transfer(1'b1, pho_ref_top::REG_CONTROL, bits, 4'hF, rdata, err, setup_edge, command_edge);
    checks++;
    if (command_edge != last_cycle + delta) begin
      fail($sformatf("test: command at edge %0d, wanted Tl%s = %0d", command_edge, plan_delta(delta), last_cycle + delta));
    end
    if (delta > 0 && model.capture.end_cycle != last_cycle) begin
      fail($sformatf("test: the capture ended in cycle %0d, wanted %0d", model.capture.end_cycle, last_cycle));
    end
  endtask

  // the drain checked, or, when the design does not drain, a reset so that the next round
  // starts clean
  task automatic plan_drain_or_reset(input string what);
    capture_wait_state(CAPTURE_DONE, what, 3000);
    if (model.capture.state == CAPTURE_DONE) begin
      capture_check(what, 0);
      clear_irq_drain(what);
    end else begin
      apply_reset(4);
      capture_dense_config(1);
    end
  endtask

  // an arm or rearm completing from two cycles before a capture's last entry to eight after it
  task automatic test_plan_capture_arm_end();
    int deltas[$] = '{-2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8};
    int unsigned skipped = 0;
    int unsigned refused = 0;
    int unsigned abandoned = 0;
    capture_dense_setup(100, 100, 16);
    foreach (deltas[round]) begin
      longint last_cycle;
      longint arm_edge;
      logic err;
      logic [31:0] data;
      longint done_edge;
      int unsigned abandoned_before;
      int unsigned skipped_before;
      capture_settings(1'b1, PRETRIGGER_MAX, CAPTURE_BASE);
      capture_arm(CMD_ARM);
      wait_cycles(40 + $urandom_range(10));
      abandoned_before = model.capture.captures_abandoned;
      skipped_before   = model.capture.arms_skipped;
      plan_command_at_end(round[0] ? CMD_REARM : CMD_ARM, deltas[round], last_cycle, arm_edge, err);
      for (int r = 0; r < 4; r++) plan_capture_status($sformatf("arm at Tl%s", plan_delta(deltas[round])), data, done_edge);

      checks++;
      if (deltas[round] <= 0) begin
        abandoned++;
        if (err !== 1'b0 || model.capture.captures_abandoned != abandoned_before + 1) begin
          fail($sformatf("arm at Tl%s: pslverr %0b, the capture was not abandoned", plan_delta(deltas[round]), err));
        end
        command(CMD_DISARM);
        wait_cycles(10);
        capture_expect_status(CAPTURE_IDLE, 1'b0, $sformatf("disarm after the arm at Tl%s", plan_delta(deltas[round])));
      end else begin
        if (deltas[round] <= 6) begin
          skipped++;
          if (err !== 1'b0 || model.capture.arms_skipped != skipped_before + 1) begin
            fail($sformatf("test: arm at Tl%s gave pslverr %0b, the model skipped %0d", plan_delta(deltas[round]), err,
                           model.capture.arms_skipped - skipped_before));
          end
        end else begin
          refused++;
          if (err !== 1'b1) fail($sformatf("arm at Tl%s: not refused", plan_delta(deltas[round])));
        end
        plan_drain_or_reset($sformatf("arm at Tl%s", plan_delta(deltas[round])));
      end
    end
    checks++;
    if (abandoned != 3 || skipped != 6 || refused != 2) fail("test: outcomes not reached");
    capture_end_checks(8, 8);
  endtask

  // CAPTURE_STATUS in each cycle after an arm and a disarm, and a disarm at a capture's last entry
  task automatic test_plan_capture_disarm_status();
    int deltas[$] = '{-1, 0, 1, 2};
    bit seen[2][16];
    int unsigned missing = 0;
    capture_dense_setup(100, 100, 16);
    capture_settings(1'b1, 100, CAPTURE_BASE);
    for (int i = 0; i < 16; i++) begin
      seen[0][i] = 1'b0;
      seen[1][i] = 1'b0;
    end

    // reads that show the status of edges W + 3 to W + 8 at least
    for (int round = 0; round < 8; round++) begin
      logic [31:0] data;
      longint arm_edge;
      longint disarm_edge;
      longint done_edge;
      axi_mem.clear();
      write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, arm_edge);
      wait_cycles(round);
      plan_capture_status($sformatf("arm, round %0d", round), data, done_edge);
      if (done_edge - 3 - arm_edge < 16) seen[0][done_edge - 3 - arm_edge] = 1'b1;
      wait_cycles(40);
      write_timed(pho_ref_top::REG_CONTROL, CMD_DISARM, disarm_edge);
      wait_cycles(round);
      plan_capture_status($sformatf("disarm, round %0d", round), data, done_edge);
      if (done_edge - 3 - disarm_edge < 16) seen[1][done_edge - 3 - disarm_edge] = 1'b1;
      wait_cycles(20);
    end
    for (int k = 3; k <= 8; k++) begin
      if (!seen[0][k] || !seen[1][k]) begin
        missing++;
        $display("status of edge W+%0d not read after an arm (%0b) or a disarm (%0b)", k, seen[0][k], seen[1][k]);
      end
    end
    checks++;
    if (missing != 0) fail($sformatf("test: %0d status cycles after a command not read", missing));

    // a disarm at Tl - 1 and Tl abandons the capture, at Tl + 1 and Tl + 2 it drains
    foreach (deltas[round]) begin
      longint last_cycle;
      longint disarm_edge;
      logic err;
      logic [31:0] data;
      longint done_edge;
      int unsigned abandoned_before;
      capture_settings(1'b1, PRETRIGGER_MAX, CAPTURE_BASE);
      capture_arm(CMD_ARM);
      wait_cycles(40);
      abandoned_before = model.capture.captures_abandoned;
      plan_command_at_end(CMD_DISARM, deltas[round], last_cycle, disarm_edge, err);
      for (int r = 0; r < 4; r++) plan_capture_status($sformatf("disarm at Tl%s", plan_delta(deltas[round])), data, done_edge);
      checks++;
      if (deltas[round] <= 0) begin
        if (model.capture.captures_abandoned != abandoned_before + 1) begin
          fail($sformatf("test: the disarm at Tl%s did not abandon the capture", plan_delta(deltas[round])));
        end
        wait_cycles(20);
        capture_expect_status(CAPTURE_IDLE, 1'b0, $sformatf("disarm at Tl%s", plan_delta(deltas[round])));
      end else begin
        if (model.capture.captures_abandoned != abandoned_before) begin
          fail($sformatf("test: the disarm at Tl%s abandoned the capture", plan_delta(deltas[round])));
        end
        plan_drain_or_reset($sformatf("disarm at Tl%s", plan_delta(deltas[round])));
      end
    end
    capture_end_checks(2, 2);
  endtask

  // the reference lane of a locked two-lane group held until the other lane holds exactly
  // `target` unread words, then the other lane held as long, which restores the skew
  task automatic test_plan_fifo(input int unsigned target);
    int unsigned skews[] = '{0, 100};
    int unsigned steady;
    int unsigned hold;
    int unsigned losses;
    int unsigned overflows;
    int unsigned errors_before;
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    apply_reset(4);
    plan_dense_setup(2, 1'b1, 0);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(60);
    plan_check_events(0, 4'b0000, "locked");
    for (int round = 0; round < 3; round++) begin
      steady = model.align.lane_unread[0];
      checks++;
      if (model.align.ref_lane[0] != 1 || steady < 2 || steady > 8) begin
        fail($sformatf("test: reference lane %0d, lane 0 holds %0d unread words", model.align.ref_lane[0], steady));
        break;
      end
      losses = model.align.loss_count[0];
      overflows = model.align.overflow_count[0];
      errors_before = model.align.error_count[0];
      model.align.lane_unread_peak[0] = 0;

      // one held cycle adds one unread word for good
      hold = 0;
      while (model.align.lane_unread[0] < target && model.align.loss_count[0] == losses && hold < 20) begin
        plan_hold(1, 1);
        hold++;
        wait_cycles(3);
        $display("%0d: lane 0 holds %0d unread words after %0d held cycles of lane 1", model.cycle,
                 model.align.lane_unread[0], hold);
      end
      if (target <= FIFO_DEPTH) wait_cycles(40);
      checks++;
      if (model.align.lane_unread_peak[0] != target) begin
        fail($sformatf("test: lane 0 held at most %0d unread words, wanted %0d", model.align.lane_unread_peak[0], target));
      end
      if (target > FIFO_DEPTH) begin
        if (model.align.overflow_count[0] != overflows + 1 || model.align.loss_count[0] != losses + 1) begin
          fail($sformatf("model: %0d overflows and %0d losses at %0d unread words",
                         model.align.overflow_count[0] - overflows, model.align.loss_count[0] - losses, target));
        end
      end else if (model.align.overflow_count[0] != overflows || model.align.loss_count[0] != losses) begin
        fail($sformatf("model: overflow or loss at %0d unread words", target));
      end
      plan_hold(0, hold);
      wait_locked(0, 800);
      wait_cycles(60);

      check_counters($sformatf("after %0d unread words", target));

      // the search after a loss can miss its window while lane 1 is still behind
      plan_check_events(0, {2'b00, model.align.error_count[0] != errors_before, target > FIFO_DEPTH},
                        $sformatf("%0d unread words", target));
      $display("round %0d: lane 0 held %0d unread words, %0d in steady state", round, target, steady);
    end
    final_checks(100);
  endtask

  // the reference lane held during settle and the other lane as long after it, so that the
  // other lane's FIFO rises to its limit or over it before the end of settle
  task automatic test_plan_settle_overflow();
    int unsigned skews[] = '{0, 320};
    int unsigned holds[10] = '{3, 5, 6, 7, 7, 6, 5, 6, 7, 6};
    int unsigned overflowed = 0;
    int unsigned at_limit = 0;
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    apply_reset(4);
    plan_dense_setup(2, 1'b1, 0);
    wait_locked(0, 800);
    command(CMD_ARM);
    plan_check_events(0, 4'b0000, "first lock");
    foreach (holds[round]) begin
      int unsigned errors_before;
      int unsigned errors_round;
      int unsigned overflows;
      wait_cycles(30 + $urandom_range(30));
      errors_round = model.align.error_count[0];
      realign_group(0);
      while (model.align.state[0] != ALIGN_SETTLE) @(negedge clk);
      errors_before = model.align.error_count[0];
      overflows = model.align.overflow_count[0];
      model.align.lane_unread_peak[0] = 0;
      plan_hold(1, holds[round]);
      plan_hold(0, holds[round]);
      while (model.align.state[0] == ALIGN_SETTLE) @(negedge clk);
      if (model.align.overflow_count[0] != overflows) begin
        overflowed++;
        checks++;
        if (model.align.error_count[0] != errors_before + 1) fail("model: an overflow in settle gave no error");
      end else if (model.align.lane_unread_peak[0] == FIFO_DEPTH) begin
        at_limit++;
      end
      $display("%0d: hold %0d: lane 0 held up to %0d unread words in settle, %0d overflows, %0d errors, state %0s",
               edge_count, holds[round], model.align.lane_unread_peak[0], model.align.overflow_count[0] - overflows,
               model.align.error_count[0] - errors_before, model.align.state[0].name());
      wait_locked(0, 800);
      wait_cycles(20);
      plan_check_group_status(0, "after settle");
      plan_check_events(0, {2'b00, model.align.error_count[0] != errors_round, 1'b0}, "after settle");
    end
    checks++;
    if (overflowed < 2 || at_limit < 1) begin
      fail($sformatf("test: %0d overflows in settle, %0d settles at exactly %0d unread words", overflowed, at_limit,
                     FIFO_DEPTH));
    end
    final_checks(100);
  endtask


  // unread words of lane 0 in the cycle whose words are on the PHY pins now
  function automatic int plan_next_unread();
    int next = int'(model.align.lane_unread[0]) + int'(phy_rx_valid[0]);
    pho_align_state_e seen = model.align.align[0].state;
    if (seen == ALIGN_LOCKED) begin
      next -= int'(model.align.align[0].word_valid);
    end else if (seen == ALIGN_SETTLE) begin
      int fewest = (model.align.lane_unread[1] < model.align.lane_unread[0]) ? model.align.lane_unread[1] :
                                                                               model.align.lane_unread[0];
      if (fewest > 0) next -= (fewest - 1 < 7) ? fewest - 1 : 7;
    end
    return next;
  endfunction

  // lane 1 held until lane 0 reaches `target` unread words, or one word past the limit and then
  // once more for each word above 17, then lane 0 held as long, which restores the skew.
  // With pop_at_peak lane 1 is let go one cycle before the peak, so that the group delivers a
  // word in the cycle in which lane 0 reaches it.
  task automatic plan_raise(input int unsigned target, input int unsigned limit, input bit pop_at_peak,
                            output int unsigned held);
    int unsigned peak = (target > FIFO_DEPTH + 1) ? FIFO_DEPTH + 1 : target;
    int unsigned extra = (target > FIFO_DEPTH + 1) ? target - FIFO_DEPTH - 1 : 0;
    held = 0;
    @(negedge clk);
    while ((plan_next_unread() < int'(peak) - int'(pop_at_peak) || held == 0) && held < limit) begin
      phy.hold[1] = 1'b1;
      held++;
      @(negedge clk);
    end
    if (pop_at_peak) begin
      phy.hold[1] = 1'b0;
      @(negedge clk);
    end
    repeat (extra) begin
      phy.hold[1] = 1'b1;
      held++;
      @(negedge clk);
    end
    phy.hold[1] = 1'b0;
    plan_hold(0, held);
  endtask

  // two lanes, lane 1 the later one, with matchers on both lanes and a capture that the
  // cross-trigger input ends
  task automatic plan_unread_setup(input int unsigned skew, input bit auto_realign, input longint marker_start = 1600);
    int unsigned skews[] = '{0, skew};
    phy_group(0, 2, skews, 100, 0, marker_start, 24);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(100, 100, 0);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b1, 0);
    set_group(0, 0, 2, 64, 24, auto_realign);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h5, 64'h7, 8, 1'b0);
    set_matcher(4, 64'h9, 64'hF, 8, 1'b0);
    capture_levels(1, 1'b0);
    command(CMD_COMMIT);
    capture_settings(1'b1, 2000, CAPTURE_BASE);
    wait_locked(0, 800);
    wait_cycles(40);
  endtask

  // realign at a known place of the marker period, a little after lane 1 has passed an
  // instance, so that lane 0 hits the next instance first and lane 1 follows it by its skew
  task automatic plan_realign_after_marker();
    longint period = 32 * longint'(phy.lanes[1].marker_period);
    longint start = phy.lanes[1].marker_start;
    forever begin
      longint position;
      @(negedge clk);
      position = phy.lanes[1].tx_position() - start;
      if (position >= 0 && position % period >= 96 && position % period < 128) break;
    end
    realign_group(0);
  endtask

  // the capture of a round, ended by the cross-trigger input once the group is locked again,
  // then the counters, events and state
  task automatic plan_unread_close(input string what, input int unsigned losses, input int unsigned errors);
    wait_locked(0, 1500);
    wait_cycles(40);
    xtrig_pulse();
    if (CAPTURE_EN) capture_check(what, 0);
    check_counters(what);
    plan_check_events(0, {2'b00, model.align.error_count[0] != errors, model.align.loss_count[0] != losses}, what);
    plan_check_group_status(0, what);
  endtask

  // lane 0 of a locked group brought to 15 to 18 unread words; in the held group a first
  // loss by a bit slip comes before (kind 1) or the overflow itself is the loss (kind 0)
  task automatic test_plan_unread_locked(input bit auto_realign, input bit lost_first);
    int unsigned targets[5] = '{15, 16, 17, 17, 18};
    bit pops[5] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    plan_unread_setup(100, auto_realign);
    plan_check_events(0, 4'b0000, "locked");
    foreach (targets[round]) begin
      int unsigned target = targets[round];
      int unsigned held;
      int unsigned losses;
      int unsigned overflows;
      int unsigned errors;
      int unsigned dropped;
      int unsigned want_overflows;
      int unsigned want_losses;
      bit held_lost;
      string what = $sformatf("%0d unread words%s%s", target, pops[round] ? " with a word delivered" : "",
                              lost_first ? " in a lost group" : "");
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      checks++;
      if (model.align.ref_lane[0] != 1 || model.align.lane_unread[0] < 2 || model.align.lane_unread[0] > 8) begin
        fail($sformatf("test: reference lane %0d, lane 0 holds %0d unread words", model.align.ref_lane[0],
                       model.align.lane_unread[0]));
        break;
      end

      if (lost_first) begin
        int unsigned waited = 0;
        losses = model.align.loss_count[0];
        phy.lanes[0].slip(1'b0);
        while (!model.align.lost[0] && waited < 120) begin
          @(negedge clk);
          waited++;
        end
        checks++;
        if (!model.align.lost[0] || model.align.loss_count[0] != losses + 1) fail("model: no loss after the bit slip");
        wait_cycles(10);
        plan_check_events(0, 4'b0001, "bit slip");
      end

      losses    = model.align.loss_count[0];
      overflows = model.align.overflow_count[0];
      errors    = model.align.error_count[0];
      dropped   = model.align.dropped_count[0];
      held_lost = !auto_realign || lost_first;
      model.align.lane_unread_peak[0] = 0;
      plan_raise(target, 24, pops[round], held);
      wait_cycles(30);

      want_overflows = (target <= FIFO_DEPTH) ? 0 : held_lost ? target - FIFO_DEPTH : 1;
      want_losses = (target > FIFO_DEPTH && !lost_first) ? 1 : 0;
      checks++;
      if (model.align.lane_unread_peak[0] != ((target > FIFO_DEPTH + 1) ? FIFO_DEPTH + 1 : target)) begin
        fail($sformatf("test: lane 0 held at most %0d unread words, wanted %0d", model.align.lane_unread_peak[0], target));
      end
      if (model.align.overflow_count[0] - overflows != want_overflows ||
          model.align.dropped_count[0] - dropped != (held_lost ? want_overflows : 0) ||
          model.align.loss_count[0] - losses != want_losses) begin
        fail($sformatf("model: %0d overflows, %0d lost words and %0d losses at %0d unread words, wanted %0d, %0d and %0d",
                       model.align.overflow_count[0] - overflows, model.align.dropped_count[0] - dropped,
                       model.align.loss_count[0] - losses, target, want_overflows, held_lost ? want_overflows : 0,
                       want_losses));
      end
      $display("%0d: %s: lane 1 held %0d cycles, %0d words lost, last overflow %0d, last loss %0d, state %0s, lost %0b",
               edge_count, what, held, model.align.dropped_count[0] - dropped, model.align.last_overflow_cycle[0],
               model.align.last_loss_cycle[0], model.align.state[0].name(), model.align.lost[0]);

      // a group held lost keeps delivering its words until the realign
      if (model.align.state[0] == ALIGN_LOCKED && model.align.lost[0]) begin
        checks++;
        if (!held_lost) fail("model: group held lost with auto_realign set");
        wait_cycles(20);
        realign_group(0);
      end
      plan_unread_close(what, losses, errors);
    end
    capture_end_checks(5, 5);
  endtask

  // lane 0 brought to 15 to 18 unread words in settle; the 17th ends the attempt and the
  // extra held word of 18 comes in the search that follows
  task automatic test_plan_unread_settle();
    int unsigned targets[4] = '{15, 16, 17, 18};
    plan_unread_setup(256, 1'b1);
    plan_check_events(0, 4'b0000, "locked");
    foreach (targets[round]) begin
      int unsigned target = targets[round];
      int unsigned held;
      int unsigned losses;
      int unsigned overflows;
      int unsigned errors;
      int unsigned peak;
      string what = $sformatf("%0d unread words in settle", target);
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      losses    = model.align.loss_count[0];
      errors    = model.align.error_count[0];
      overflows = model.align.overflow_count[0];
      plan_realign_after_marker();
      while (model.align.state[0] != ALIGN_SETTLE) @(negedge clk);
      model.align.lane_unread_peak[0] = 0;
      plan_raise(target, 12, 1'b0, held);
      while (model.align.align[0].state == ALIGN_SETTLE) @(negedge clk);
      peak = model.align.lane_unread_peak[0];
      $display("%0d: %s: lane 1 held %0d cycles, peak %0d, %0d overflows, %0d errors, state %0s", edge_count, what,
               held, peak, model.align.overflow_count[0] - overflows, model.align.error_count[0] - errors,
               model.align.state[0].name());
      checks++;
      if (peak != ((target > FIFO_DEPTH + 1) ? FIFO_DEPTH + 1 : target)) begin
        fail($sformatf("test: lane 0 held at most %0d unread words in settle, wanted %0d", peak, target));
      end
      if (model.align.overflow_count[0] - overflows != (target > FIFO_DEPTH) ||
          model.align.error_count[0] - errors != (target > FIFO_DEPTH)) begin
        fail($sformatf("model: %0d overflows and %0d errors in a settle at %0d unread words",
                       model.align.overflow_count[0] - overflows, model.align.error_count[0] - errors, target));
      end
      plan_unread_close(what, losses, errors);
    end
    capture_end_checks(4, 4);
  endtask

  // lane 1 held so that it hits on the last cycle of the search window or one cycle later, which
  // gives lane 0 its largest count of unread words in SEARCH; the marker ends two words after
  // the word of its first bit, so that lane 0 holds four words at its hit
  task automatic test_plan_unread_search();
    int unsigned natural = 0;
    int unsigned search_peak_max = 0;
    plan_unread_setup(256, 1'b1, 1616);
    plan_check_events(0, 4'b0000, "locked");
    for (int round = 0; round < 5; round++) begin
      longint first_hit;
      int unsigned hold;
      int unsigned search_peak = 0;
      int unsigned losses = model.align.loss_count[0];
      int unsigned errors = model.align.error_count[0];
      int unsigned overflows = model.align.overflow_count[0];
      bit miss;
      string what;
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      plan_realign_after_marker();
      while (!model.align.window_open[0]) @(negedge clk);
      first_hit = model.cycle;
      checks++;
      if (!model.align.lane_hit[0] || model.align.lane_hit[1]) fail("test: lane 1 hit first");
      hold = (round == 0) ? 0 : SEARCH_WINDOW_CYCLES + round % 2 - natural;
      miss = (round != 0) && (round % 2 == 1);
      what = $sformatf("lane 1 held %0d cycles in the search", hold);
      // the peak of each cycle before its search ends, while the next cycle is held
      model.align.lane_unread_peak[0] = 0;
      phy.hold[1] = (hold != 0);
      repeat (hold) begin
        search_peak = model.align.lane_unread_peak[0];
        @(negedge clk);
      end
      phy.hold[1] = 1'b0;
      while (model.align.align[0].state == ALIGN_SEARCH && model.cycle <= first_hit + SEARCH_WINDOW_CYCLES) begin
        search_peak = model.align.lane_unread_peak[0];
        @(negedge clk);
      end
      plan_hold(0, hold);
      if (round == 0) begin
        natural = int'(model.align.lock_cycle[0] - first_hit);
        checks++;
        if (natural < 5 || natural > 9) fail($sformatf("test: lane 1 hits %0d cycles after lane 0", natural));
      end
      if (search_peak > search_peak_max) search_peak_max = search_peak;
      $display("%0d: %s: lane 0 held up to %0d unread words in the search, %0d errors, lock cycle %0d, first hit %0d",
               edge_count, what, search_peak, model.align.error_count[0] - errors, model.align.lock_cycle[0],
               first_hit);
      checks++;
      if (model.align.overflow_count[0] != overflows) fail("model: FIFO overflow in the search");
      if (miss != (model.align.error_count[0] != errors)) begin
        fail($sformatf("test: %0d errors for lane 1 held %0d cycles", model.align.error_count[0] - errors, hold));
      end
      if (round != 0 && !miss && model.align.lock_cycle[0] != first_hit + SEARCH_WINDOW_CYCLES) begin
        fail($sformatf("test: lock cycle %0d for a first hit at %0d", model.align.lock_cycle[0], first_hit));
      end
      plan_unread_close(what, losses, errors);
    end
    checks++;
    if (search_peak_max != 14) fail($sformatf("test: lane 0 held at most %0d unread words in SEARCH, wanted 14",
                                              search_peak_max));
    capture_end_checks(5, 5);
  endtask


  // LANE_STATUS.skew against the model over the read window
  task automatic plan_check_skew(input int unsigned lane, input string what, output int seen);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * lane + 'h4), data, setup_edge,
             done_edge);
    seen = pho_ref_top::lane_skew_field(data);
    for (longint c = setup_edge - 4; c <= done_edge; c++) begin
      if (model.skew_at(lane, c) == seen) found = 1'b1;
    end
    checks++;
    if (!found) fail($sformatf("%s: lane %0d skew reads %0d, model %0d", what, lane, seen,
                               model.skew_at(lane, done_edge)));
  endtask

  // the largest skew a settle can measure without an overflow: lane 0 at 16 unread words and
  // the reference lane at 1 at t_end, with marker phases 0 and 31
  task automatic test_plan_skew_extreme();
    plan_unread_setup(287, 1'b1, 1600);
    plan_check_events(0, 4'b0000, "locked");
    for (int round = 0; round < 3; round++) begin
      int unsigned held_first = 0;
      int unsigned held_other = 1;
      int unsigned errors = model.align.error_count[0];
      int unsigned losses = model.align.loss_count[0];
      longint t_end;
      int lead;
      int seen;
      string what = $sformatf("skew round %0d", round);
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      plan_realign_after_marker();
      while (model.align.state[0] != ALIGN_SETTLE) @(negedge clk);
      t_end = model.align.lock_cycle[0] + SETTLE_CYCLES;
      model.align.lane_unread_peak[0] = 0;
      lead = int'(model.align.lane_words[0]) - int'(model.align.lane_words[1]);

      // lane 1 held through settle, lane 0 also from its 16th unread word on
      phy.hold[1] = 1'b1;
      forever begin
        @(negedge clk);
        if (model.cycle >= t_end) break;
        if (!phy.hold[0] && plan_next_unread() >= int'(FIFO_DEPTH)) phy.hold[0] = 1'b1;
        held_other++;
        if (phy.hold[0]) held_first++;
      end
      phy.hold[0] = 1'b0;
      phy.hold[1] = 1'b0;
      $display("%0d: %s: lane 0 at up to %0d unread words, lanes held %0d and %0d cycles, t_end %0d, skew %0d, reference lane %0d",
               edge_count, what, model.align.lane_unread_peak[0], held_first, held_other, t_end,
               model.align.lane_skew[0], model.align.ref_lane[0]);
      checks++;
      if (model.align.skew_reg[0] != 511 || model.align.lane_unread_peak[0] != FIFO_DEPTH ||
          model.align.error_count[0] != errors + 1 || model.align.overflow_count[0] != 0) begin
        fail($sformatf("test: skew %0d with %0d unread words, %0d errors, %0d overflows", model.align.skew_reg[0],
                       model.align.lane_unread_peak[0], model.align.error_count[0] - errors,
                       model.align.overflow_count[0]));
      end
      // lane 0 held until it leads lane 1 by as many words as before
      wait_cycles(4);
      plan_hold(0, int'(model.align.lane_words[0]) - int'(model.align.lane_words[1]) - lead);
      plan_check_skew(0, what, seen);
      plan_check_skew(1, what, seen);
      plan_unread_close(what, losses, errors);
    end
    capture_end_checks(3, 3);
  endtask

  // a lane without a valid word for far longer than the gap count can hold: the lane outside
  // every group has been low since reset, lane 2 stops in a locked group without auto_realign.
  // In the 4-lane build the group has lanes 0 to 2 and lane 3 is the one outside.
  task automatic test_plan_gap_saturation();
    int unsigned outside = (NUM_LANES >= 7) ? 6 : 3;
    int unsigned width = (NUM_LANES >= 7) ? 4 : 3;
    int unsigned reads_high[MAX_LANES];
    int unsigned reads_low[MAX_LANES];
    int unsigned losses;
    int unsigned errors;
    longint stop_edge;
    longint limit_edge;
    bit down;
    smoke_phy();
    phy.lanes[outside].stopped = 1'b1;
    apply_reset(4);
    for (int l = 0; l < MAX_LANES; l++) begin
      reads_high[l] = 0;
      reads_low[l]  = 0;
    end
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b1, 1'b0, 0);
    set_lane(2, 1'b0, 1'b1, 255);
    if (width == 4) set_lane(3, 1'b1, 1'b1, 0);
    set_lane(outside, 1'b0, 1'b0, 255);
    set_group(0, 0, width, 64, 24, 1'b0);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, SMOKE_PATTERN, 64'hFF_FFFF, 24, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);
    smoke_traffic(3);

    // the first search can start inside a marker and miss its window
    plan_check_events(0, {2'b00, model.align.error_count[0] != 0, 1'b0}, "locked");
    losses = model.align.loss_count[0];
    errors = model.align.error_count[0];

    // lane 2 stops; it is down after 256 low cycles, and stays down past 511
    @(negedge clk);
    stop_edge = edge_count + 2;
    phy.lanes[2].stopped = 1'b1;
    while (edge_count < stop_edge + 900) begin
      for (int l = 2; l <= int'(outside); l += int'(outside) - 2) begin
        plan_read_down(l, 8, down);
        if (edge_count > stop_edge + 600 || l == int'(outside)) begin
          if (down) reads_high[l]++;
          else reads_low[l]++;
        end
      end
    end
    checks++;
    if (reads_low[2] != 0 || reads_low[outside] != 0 || reads_high[2] < 10 || reads_high[outside] < 40) begin
      fail($sformatf("lanes 2 and %0d read down %0d and %0d times and up %0d and %0d times", outside, reads_high[2],
                     reads_high[outside], reads_low[2], reads_low[outside]));
    end
    checks++;
    if (!model.align.lost[0] || model.align.loss_count[0] != losses + 1) fail("model: lane 2 down gave no loss");

    // the outside lane has been low for over 1,000 cycles: a lower limit and the limit of 0 act at once
    write_timed(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * outside),
                pho_ref_top::pack_lane(1'b0, 1'b0, 200), limit_edge);
    wait_cycles(6);
    plan_read_down(outside, 2, down);
    checks++;
    if (!down || plan_down_log[limit_edge][outside] !== 1'b1) begin
      fail($sformatf("lane %0d not down under a limit of 200 after 1,000 low cycles", outside));
    end
    set_lane(outside, 1'b0, 1'b0, 0);
    wait_cycles(6);
    plan_read_down(outside, 2, down);
    checks++;
    if (down) fail($sformatf("lane %0d down with the detection off", outside));
    set_lane(outside, 1'b0, 1'b0, 255);
    wait_cycles(6);
    plan_read_down(outside, 2, down);
    checks++;
    if (!down) fail($sformatf("lane %0d not down when its limit of 255 is written back", outside));

    // the realign comes before lane 2 sends again, so the lost group delivers no word in between
    realign_group(0);
    phy.lanes[2].stopped = 1'b0;
    phy.lanes[outside].stopped = 1'b0;
    wait_cycles(12);
    plan_read_down(2, 2, down);
    checks++;
    if (down) fail("lane 2 still down after it sent again");
    plan_read_down(outside, 2, down);
    checks++;
    if (down) fail($sformatf("lane %0d still down after it sent again", outside));
    wait_locked(0, 800);
    wait_cycles(40);
    plan_check_events(0, {2'b00, model.align.error_count[0] != errors, 1'b1}, "after lane 2 came back");
    plan_check_group_status(0, "after lane 2 came back");
    smoke_traffic(4);
    final_checks(4);
  endtask

  // two lanes, lane 1 the later one, markers 100 words apart and no marker monitor, so that a
  // marker forced between two PHY instances can be the one a search hits
  task automatic plan_marker_setup(input bit auto_realign);
    int unsigned skews[] = '{0, 192};
    phy_group(0, 2, skews, 100, 0, 1600, 100);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(100, 100, 0);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b1, 0);
    set_group(0, 0, 2, 64, 0, auto_realign);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h5, 64'h7, 8, 1'b0);
    set_matcher(4, 64'h9, 64'hF, 8, 1'b0);
    capture_levels(1, 1'b0);
    command(CMD_COMMIT);
    capture_settings(1'b1, 2000, CAPTURE_BASE);
    wait_locked(0, 800);
    wait_cycles(40);
  endtask

  // wait until no PHY marker lies between lane 1 and 1200 UI ahead of lane 0
  task automatic plan_wait_clear();
    forever begin
      bit clear = 1'b1;
      int unsigned k;
      @(negedge clk);
      for (longint i = phy.lanes[1].tx_position() - 64; i < phy.lanes[0].tx_position() + 1200; i++) begin
        if (phy.lanes[0].is_marker_ui(i, k)) begin
          clear = 1'b0;
          break;
        end
      end
      if (clear) break;
    end
  endtask

  // lane 1 held until lane 0 holds 16 unread words, then both lanes held
  task automatic plan_fill(input int unsigned limit, output int unsigned held);
    held = 0;
    phy.hold[1] = 1'b1;
    @(negedge clk);
    while (plan_next_unread() < int'(FIFO_DEPTH) && held < limit) begin
      held++;
      @(negedge clk);
    end
    phy.hold[0] = 1'b1;
  endtask

  // lane 0 held until lane 1 has sent as many words, which restores the PHY skew
  task automatic plan_catch_up();
    phy.hold[1] = 1'b0;
    phy.hold[0] = 1'b1;
    @(negedge clk);
    while (phy.lanes[0].words() > phy.lanes[1].words()) @(negedge clk);
    phy.hold[0] = 1'b0;
  endtask

  // the 64-bit marker forced on both lanes, its first bit `words` words past lane 0's next word
  function automatic longint plan_force_marker(input int unsigned words, input int unsigned offset);
    longint ui = phy.lanes[0].tx_position() + 32 * longint'(words) + offset;
    phy.force_range(0, 2, ui, MARKER, 64);
    return ui;
  endfunction

  // an overflow in SETTLE or in LOCKED with auto_realign, in a cycle whose lane 0 word holds the
  // first bit of a forced marker or is the word before it, so that the search that follows
  // hits that marker
  task automatic test_plan_overflow_marker();
    bit settles[4] = '{1'b1, 1'b1, 1'b0, 1'b0};
    bit befores[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    int unsigned offsets[4] = '{9, 20, 0, 27};
    int unsigned reached = 0;
    plan_marker_setup(1'b1);
    plan_check_events(0, 4'b0000, "locked");
    foreach (settles[round]) begin
      int unsigned held;
      int unsigned losses;
      int unsigned errors;
      int unsigned overflows;
      int unsigned dropped;
      longint word;
      pho_align_state_e seen;
      string what = $sformatf("overflow in %s, marker %s the overflow word at offset %0d",
                              settles[round] ? "SETTLE" : "LOCKED", befores[round] ? "after" : "beginning in",
                              offsets[round]);
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      losses    = model.align.loss_count[0];
      errors    = model.align.error_count[0];
      overflows = model.align.overflow_count[0];
      dropped   = model.align.dropped_count[0];
      plan_wait_clear();
      if (settles[round]) begin
        realign_group(0);
        while (model.align.state[0] != ALIGN_SETTLE) @(negedge clk);
      end

      // fill, then one lane 0 word into the full FIFO
      plan_fill(24, held);
      word = phy.lanes[0].words();
      void'(plan_force_marker(befores[round], offsets[round]));
      phy.hold[0] = 1'b0;
      @(negedge clk);
      phy.hold[0] = 1'b1;
      @(negedge clk);
      seen = model.align.align[0].state;
      checks++;
      if (model.align.overflow_count[0] != overflows + 1 || model.align.overflow_word[0] != word ||
          seen != (settles[round] ? ALIGN_SETTLE : ALIGN_LOCKED)) begin
        fail($sformatf("test: %s: %0d overflows, last on word %0d in %0s, wanted one on word %0d", what,
                       model.align.overflow_count[0] - overflows, model.align.overflow_word[0], seen.name(), word));
      end
      if (model.align.dropped_count[0] != dropped) fail($sformatf("model: %s: the overflow word was dropped", what));
      plan_catch_up();

      wait_locked(0, 1500);
      checks++;
      if (pho_ref_align::floor_div(model.align.lane_marker[0], 32) == word + befores[round] &&
          model.align.lock_count[0] > 0) begin
        reached++;
      end else begin
        fail($sformatf("test: %s: lane 0 locked on a marker at bit %0d, overflow word %0d", what,
                       model.align.lane_marker[0], word));
      end
      $display("%0d: %s: lane 1 held %0d cycles, overflow word %0d in %0s, new lock on lane 0 marker bit %0d (word %0d)",
               edge_count, what, held, word, seen.name(), model.align.lane_marker[0],
               pho_ref_align::floor_div(model.align.lane_marker[0], 32));
      plan_unread_close(what, losses, errors);
    end
    checks++;
    if (reached != 4) fail($sformatf("test: %0d of 4 rounds locked on the marker of the overflow word", reached));
    capture_end_checks(4, 4);
  endtask

  // a group held lost drops words on lane 0, then a realign lands one or two valid lane 0 words
  // after the last drop, with a marker forced so that its first word or the word before it is
  // the last dropped word
  task automatic test_plan_drop_realign();
    int unsigned drops[3] = '{1, 2, 3};
    int unsigned afters[3] = '{1, 2, 1};
    bit befores[3] = '{1'b0, 1'b1, 1'b1};
    int unsigned offsets[3] = '{11, 6, 30};
    int unsigned reached = 0;
    plan_marker_setup(1'b0);
    plan_check_events(0, 4'b0000, "locked");
    foreach (drops[round]) begin
      int unsigned held;
      int unsigned losses;
      int unsigned errors;
      int unsigned dropped;
      int unsigned ignored;
      longint last;
      longint between;
      string what = $sformatf("%0d dropped words, realign %0d words later, marker %s the last dropped word",
                              drops[round], afters[round], befores[round] ? "after" : "beginning in");
      capture_arm(CMD_ARM);
      wait_cycles(20 + $urandom_range(20));
      losses  = model.align.loss_count[0];
      errors  = model.align.error_count[0];
      dropped = model.align.dropped_count[0];
      plan_wait_clear();

      // drops, then lane 1 alone for a cycle so that the next lane 0 words find room
      plan_fill(24, held);
      last = phy.lanes[0].words() + drops[round] - 1;
      void'(plan_force_marker(drops[round] - 1 + befores[round], offsets[round]));
      phy.hold[0] = 1'b0;
      repeat (drops[round]) @(negedge clk);
      phy.hold[0] = 1'b1;
      phy.hold[1] = 1'b0;
      @(negedge clk);
      phy.hold[0] = 1'b0;
      repeat (afters[round]) @(negedge clk);
      phy.hold[0] = 1'b1;
      @(negedge clk);
      checks++;
      if (model.align.dropped_count[0] - dropped != drops[round] || model.align.dropped_word[0] != last ||
          !model.align.lost[0]) begin
        fail($sformatf("test: %s: %0d words dropped, the last %0d, lost %0b, wanted %0d up to word %0d", what,
                       model.align.dropped_count[0] - dropped, model.align.dropped_word[0], model.align.lost[0],
                       drops[round], last));
      end

      // realign while lane 0 is held, then the skew restored
      ignored = model.align.ignored_hits[0];
      realign_group(0);
      while (model.align.state[0] != ALIGN_SEARCH) @(negedge clk);
      between = longint'(phy.lanes[0].words()) - 1 - last;
      checks++;
      if (between != afters[round] || model.align.dropped_word[0] != last) begin
        fail($sformatf("test: %s: %0d lane 0 words between the last drop and the realign", what, between));
      end
      while (phy.lanes[0].words() > phy.lanes[1].words()) @(negedge clk);
      phy.hold[0] = 1'b0;

      wait_locked(0, 1500);
      checks++;
      if (model.align.ignored_hits[0] != ignored &&
          pho_ref_align::floor_div(model.align.lane_marker[0], 32) > last + befores[round]) begin
        reached++;
      end else begin
        fail($sformatf("test: %s: lane 0 locked on a marker at bit %0d after %0d ignored hits, last dropped word %0d",
                       what, model.align.lane_marker[0], model.align.ignored_hits[0] - ignored, last));
      end
      $display("%0d: %s: lane 1 held %0d cycles, last dropped word %0d, realign after %0d words, new lock on lane 0 marker bit %0d (word %0d)",
               edge_count, what, held, last, between, model.align.lane_marker[0],
               pho_ref_align::floor_div(model.align.lane_marker[0], 32));
      plan_unread_close(what, losses, errors);
    end
    checks++;
    if (reached != 3) begin
      fail($sformatf("test: %0d of 3 rounds passed over the marker of a dropped word and locked on a later one",
                     reached));
    end
    capture_end_checks(3, 3);
  endtask

  task automatic run_plan_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "plan_lane_down": test_plan_lane_down();
      "plan_xtrig_invert": test_plan_xtrig_invert();
      "plan_count": test_plan_count();
      "plan_disarm_completion": test_plan_disarm_completion();
      "plan_pprot": test_plan_pprot();
      "plan_lane_setting": test_plan_lane_setting();
      "plan_realign_lock": test_plan_realign_lock();
      "plan_disable_loss": test_plan_disable_loss('{-1, 1, 6, 30});
      "plan_disable_loss_cycle": test_plan_disable_loss('{0, 0, 0});
      "plan_search_window": test_plan_search_window();
      "plan_max_timeout": test_plan_max_timeout();
      "plan_capture_arm_end": test_plan_capture_arm_end();
      "plan_fifo_16": test_plan_fifo(FIFO_DEPTH);
      "plan_fifo_17": test_plan_fifo(FIFO_DEPTH + 1);
      "plan_settle_overflow": test_plan_settle_overflow();
      "plan_capture_disarm_status": test_plan_capture_disarm_status();
      "plan_unread_locked": test_plan_unread_locked(1'b1, 1'b0);
      "plan_unread_held": test_plan_unread_locked(1'b0, 1'b0);
      "plan_unread_lost": test_plan_unread_locked(1'b0, 1'b1);
      "plan_unread_settle": test_plan_unread_settle();
      "plan_unread_search": test_plan_unread_search();
      "plan_skew_extreme": test_plan_skew_extreme();
      "plan_gap_saturation": test_plan_gap_saturation();
      "plan_overflow_marker": test_plan_overflow_marker();
      "plan_drop_realign": test_plan_drop_realign();
      default: found = 1'b0;
    endcase
  endtask
