  // test plan points seen at the ports
  logic [MAX_LANES-1:0] plan_down_log[longint];

  // lane down flags of each reference cycle, once the model has stepped it
  always @(negedge clk) begin
    if (model != null && high_run >= 3) begin
      logic [MAX_LANES-1:0] down;
      for (int l = 0; l < MAX_LANES; l++) down[l] = model.align.lane_down[l];
      plan_down_log[model.cycle] = down;
    end
  end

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
  // and the flag is read as a level until a valid sample clears it
  task automatic test_plan_lane_down();
    int unsigned reads_high[MAX_LANES];
    int unsigned reads_low[MAX_LANES];
    longint limit_edge;
    bit down;
    smoke_phy();
    for (int l = 5; l < 8; l++) phy.lanes[l].stopped = 1'b1;
    apply_reset(4);
    for (int l = 0; l < MAX_LANES; l++) begin
      reads_high[l] = 0;
      reads_low[l]  = 0;
    end

    // lane 4 sends, lane 5 never sends with the detection off, lane 7 never sends
    set_lane(4, 1'b0, 1'b0, 3);
    set_lane(5, 1'b0, 1'b0, 0);
    set_lane(7, 1'b0, 1'b0, 120);
    while (edge_count < reset_edge + 60) begin
      for (int l = 4; l < 8; l++) begin
        plan_read_down(l, 8, down);
        if (down) reads_high[l]++;
        else reads_low[l]++;
      end
    end

    // lane 6 has been low for 60 cycles when its limit of 40 is written, so it is down at once
    write_timed(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * 6),
                pho_ref_top::pack_lane(1'b0, 1'b0, 40), limit_edge);
    wait_cycles(6);
    plan_read_down(6, 2, down);
    checks++;
    if (!down) fail("lane 6, low since reset, is not down 6 cycles after its limit of 40 was written");
    if (plan_down_log[limit_edge][6] !== 1'b1) fail("model: lane 6 not down at the write of its limit");

    // lane 7 goes down at R+121, then comes back with its first valid sample
    while (edge_count < reset_edge + 140) begin
      for (int l = 5; l < 8; l++) begin
        plan_read_down(l, 8, down);
        if (down) reads_high[l]++;
        else reads_low[l]++;
      end
    end
    phy.lanes[7].stopped = 1'b0;
    phy.lanes[6].stopped = 1'b0;
    wait_cycles(12);
    for (int l = 4; l < 8; l++) begin
      plan_read_down(l, 2, down);
      checks++;
      if (down) fail($sformatf("lane %0d still down after it sent again", l));
    end
    checks++;
    if (reads_high[4] != 0 || reads_high[5] != 0) fail("a sending lane or a lane with the detection off read down");
    if (reads_low[7] < 3 || reads_high[7] < 2) begin
      fail($sformatf("lane 7 read down %0d times and up %0d times, both wanted", reads_high[7], reads_low[7]));
    end
    if (plan_down_log[reset_edge + 120][7] !== 1'b0 || plan_down_log[reset_edge + 121][7] !== 1'b1) begin
      fail("model: lane 7 not down from the 121st cycle after reset");
    end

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

  // counts of 1,024 and more with a matcher that hits about 16 times a word
  task automatic test_plan_count();
    int unsigned counts[4] = '{1024, 1025, 4099, 65537};
    int unsigned waits[4] = '{400, 400, 700, 6000};
    int unsigned done[4];
    longint start;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    set_matcher(0, 64'h0, 64'h1, 8, 1'b0);
    command(CMD_COMMIT);
    wait_cycles(24);
    command(CMD_ARM);
    foreach (counts[round]) begin
      set_simple_level(0, 0, counts[round], 0, 0, 0, 0);
      command(CMD_COMMIT);
      start = edge_count;
      wait_cycles(waits[round]);
      done[round] = 0;
      foreach (model.completion_log[i]) if (model.completion_log[i].cycle > start) done[round]++;
      checks++;
      if (done[round] == 0) fail($sformatf("model: no completion with count %0d", counts[round]));
      $display("count %0d: %0d completions in %0d cycles", counts[round], done[round], waits[round]);
      start = edge_count;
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

  task automatic run_plan_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "plan_lane_down": test_plan_lane_down();
      "plan_xtrig_invert": test_plan_xtrig_invert();
      "plan_count": test_plan_count();
      "plan_disarm_completion": test_plan_disarm_completion();
      "plan_pprot": test_plan_pprot();
      "plan_lane_setting": test_plan_lane_setting();
      default: found = 1'b0;
    endcase
  endtask
