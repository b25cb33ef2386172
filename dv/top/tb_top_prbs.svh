  // PRBS checkers: group 0 on the first four lanes (three in the 4-lane build, to leave a lane
  // outside every group), markers sent twice and never monitored, so the sequences run unbroken
  // after lock
  localparam int unsigned PRBS_MARKERS = 2;
  localparam int unsigned PRBS_PERIOD = 24;

  function automatic int unsigned prbs_width();
    return (NUM_LANES >= 8) ? 4 : 3;
  endfunction

  function automatic logic [15:0] prbs_addr(input int unsigned lane, input int unsigned offset);
    return 16'(pho_ref_prbs::REG_BASE + pho_ref_prbs::STRIDE * lane + offset);
  endfunction

  function automatic logic [31:0] select_prbs(input int unsigned lane);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_PRBS;
    selector.index = 6'(lane);
    return pho_ref_top::pack_selector(selector);
  endfunction

  // O.150 sends the three long sequences inverted
  function automatic bit prbs_inverted(input int unsigned polynomial);
    return polynomial >= 3;
  endfunction

  task automatic prbs_config(input int unsigned lane, input bit enable, input int unsigned polynomial,
                             input int unsigned lock_count, input int unsigned threshold);
    write_reg(prbs_addr(lane, pho_ref_prbs::REG_CONFIG),
              pho_ref_prbs::pack_config(enable, prbs_inverted(polynomial), polynomial, lock_count,
                                        threshold));
  endtask

  task automatic prbs_command(input int unsigned lane, input bit snapshot, input bit clear);
    write_reg(prbs_addr(lane, pho_ref_prbs::REG_COMMAND), {30'd0, clear, snapshot});
  endtask

  // lanes first to first+count-1 on the PHY, sequence codes from `code` on
  function automatic void prbs_phy(input int unsigned first, input int unsigned count,
                                   input int unsigned code);
    for (int unsigned l = first; l < first + count; l++) begin
      int unsigned polynomial = (code + l - first) % 6;
      phy.lanes[l].set_prbs(polynomial, prbs_inverted(polynomial), 0);
    end
  endfunction

  // group 0 with skews and valid gaps, lane settings of every kind, a level on PRBS lane `lane`
  task automatic prbs_setup(input int unsigned lane, input int unsigned count,
                            input int unsigned threshold);
    int unsigned width = prbs_width();
    int unsigned skews[] = '{40, 0, 90, 17};
    longint start;
    phy_group(0, width, skews, 85, 15, longint'(1) << 40, PRBS_PERIOD);
    for (int l = 0; l < width; l++) phy.lanes[l].marker_count = PRBS_MARKERS;
    prbs_phy(0, NUM_LANES, 0);
    apply_reset(4);
    for (int l = 0; l < width; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, width, 64, 0, 1'b0);
    enable_group(0, 1'b1);

    // markers once the group searches
    start = phy.tx_front(0, width) + 256;
    phy.set_marker(0, width, MARKER, 64, PRBS_PERIOD, start);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    prbs_level(0, lane, count, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    while (phy.tx_front(0, width) < start + 32 * PRBS_MARKERS * PRBS_PERIOD + 512) wait_cycles(8);
    for (int l = 0; l < NUM_LANES; l++) prbs_config(l, 1'b1, l % 6, 1 + l % 3, threshold);
    prbs_wait_locked(NUM_LANES, 200);
  endtask

  task automatic prbs_level(input int unsigned level, input int unsigned lane, input int unsigned count,
                            input int unsigned min_distance, input int unsigned max_distance,
                            input int unsigned restart_level);
    logic [31:0] select[4];
    select[0] = select_prbs(lane);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(level, select, 16'hAAAA, count, min_distance, max_distance, 0, restart_level, 0);
  endtask

  task automatic prbs_wait_locked(input int unsigned lanes, input int unsigned limit);
    for (int unsigned waited = 0; waited <= limit; waited++) begin
      bit all = 1'b1;
      for (int l = 0; l < lanes; l++) if (model.prbs.state[l] != PRBS_LOCKED) all = 1'b0;
      if (all) return;
      @(negedge clk);
    end
    fail($sformatf("PRBS checkers of %0d lanes not locked after %0d cycles", lanes, limit));
  endtask

  // a bit error at an aligned offset of a future word of group g, watched until it is delivered
  function automatic longint prbs_error_at(input int unsigned g, input int unsigned lane,
                                           input int unsigned offset, input longint ahead = 160,
                                           input bit expect_event = 1'b1);
    prbs_mark_t mark;
    longint ui;
    checks++;
    if (!model.align.in_group(g, lane)) begin
      fail($sformatf("lane %0d is outside group %0d, whose timeline places the error", lane, g));
    end
    ui = phy.future_ui(model.align.cfg[g].first_lane, model.align.cfg[g].lane_count,
                       model.align.byte_phase[g], offset, ahead, 0, 1);
    phy.lanes[lane].error_at(ui);
    mark.group        = g;
    mark.lane         = lane;
    mark.ui           = ui;
    mark.offset       = offset;
    mark.expect_event = expect_event;
    mark.done         = 1'b0;
    prbs_marks.push_back(mark);
    return ui;
  endfunction

  task automatic prbs_wait(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic prbs_marks_done(input int unsigned min_checked);
    checks++;
    if (prbs_marks_checked < min_checked) begin
      fail($sformatf("only %0d of %0d placed errors were delivered (%0d wanted)",
                     prbs_marks_checked, prbs_marks.size(), min_checked));
    end
    $display("%0d placed errors checked, %0d bits delivered while held lost", prbs_marks_checked, deliveries_lost);
  endtask

  // snapshot, then every register of the lane against the model
  task automatic prbs_check_lane(input int unsigned lane, input string what, input bit snapshot = 1'b1);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned offsets[] = '{pho_ref_prbs::REG_CONFIG, pho_ref_prbs::REG_STATUS,
                               pho_ref_prbs::REG_EVENTS, pho_ref_prbs::REG_BITS_LO,
                               pho_ref_prbs::REG_BITS_HI, pho_ref_prbs::REG_ERRORS_LO,
                               pho_ref_prbs::REG_ERRORS_HI, pho_ref_prbs::REG_LOSS_COUNT};
    if (snapshot) prbs_command(lane, 1'b1, 1'b0);
    // a live value may change while the read is in flight, so either end counts
    foreach (offsets[i]) begin
      logic [31:0] prior = model.prbs.read(prbs_addr(lane, offsets[i]));
      logic [31:0] expected;
      read_reg(prbs_addr(lane, offsets[i]), data, setup_edge, done_edge);
      expected = model.prbs.read(prbs_addr(lane, offsets[i]));
      checks++;
      if (data !== expected && data !== prior) begin
        fail($sformatf("%s: lane %0d PRBS register %02h reads %08h, model %08h", what, lane,
                       offsets[i], data, expected));
      end
    end
  endtask

  task automatic prbs_check_irq(input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(pho_ref_top::REG_IRQ_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[pho_ref_prbs::IRQ_LOSS] !== model.prbs.irq_loss) begin
      fail($sformatf("%s: IRQ_STATUS.prbs_loss reads %0b, model %0b", what,
                     data[pho_ref_prbs::IRQ_LOSS], model.prbs.irq_loss));
    end
  endtask

  task automatic prbs_final(input int unsigned min_triggers);
    prbs_wait(60);
    for (int l = 0; l < NUM_LANES; l++) prbs_check_lane(l, "end");
    checks++;
    if (model.prbs.model_errors != 0) fail($sformatf("%0d PRBS model errors", model.prbs.model_errors));
    $display("PRBS: %0d placed errors checked, %0d suppressed error bits, %0d error bits outside locked groups",
             prbs_marks_checked, model.prbs.suppressed_bits, model.prbs.outside_bits);
    final_checks(min_triggers);
  endtask

  // every sequence, inverted or not, on lanes of both bit orders and polarities
  task automatic test_prbs_sequences();
    int unsigned width = prbs_width();
    prbs_setup(1, 1, 32);
    for (int round = 0; round < 3; round++) begin
      longint start = phy.tx_front(0, NUM_LANES) + 64;
      for (int l = 0; l < NUM_LANES; l++) begin
        int unsigned polynomial = (l + 2 * round + 1) % 6;
        phy.lanes[l].set_prbs(polynomial, prbs_inverted(polynomial) ^ round[0], start);
      end
      prbs_wait(12);
      for (int l = 0; l < NUM_LANES; l++) begin
        int unsigned polynomial = (l + 2 * round + 1) % 6;
        write_reg(prbs_addr(l, pho_ref_prbs::REG_CONFIG),
                  pho_ref_prbs::pack_config(1'b1, prbs_inverted(polynomial) ^ round[0], polynomial,
                                            4, 32));
      end
      prbs_wait_locked(NUM_LANES, 300);
      for (int e = 0; e < 6; e++) begin
        void'(prbs_error_at(0, $urandom_range(width - 1), $urandom_range(31)));
        phy.lanes[$urandom_range(NUM_LANES - 1)].error_at(phy.tx_front(0, NUM_LANES) + 100 + $urandom_range(200));
        prbs_wait(20 + $urandom_range(20));
      end
      prbs_wait(40);
      for (int l = 0; l < NUM_LANES; l++) prbs_check_lane(l, $sformatf("round %0d", round));
    end
    prbs_marks_done(12);
    prbs_final(0);
  endtask

  // one error at every offset of a skewed lane, each a trigger
  task automatic test_prbs_first_error();
    longint last_ui = -1;
    longint last_stamp = 0;
    prbs_setup(2, 1, 32);
    command(CMD_ARM);
    for (int o = 0; o < 32; o++) begin
      longint ui = prbs_error_at(0, 2, (o * 13) % 32);
      int unsigned prior = model.completion_log.size();
      prbs_wait(30);
      checks++;
      if (model.completion_log.size() != prior + 1) begin
        fail($sformatf("model: %0d completions for one error", model.completion_log.size() - prior));
      end else begin
        pho_ref_top::completion_t done = model.completion_log[$];
        if (done.offset != (o * 13) % 32) fail($sformatf("model: error completes at offset %0d, placed at %0d",
                                                         done.offset, (o * 13) % 32));
        if (last_ui >= 0 && longint'(done.timestamp) - last_stamp != ui - last_ui) begin
          fail($sformatf("model: timestamps %0d apart for errors %0d UI apart",
                         longint'(done.timestamp) - last_stamp, ui - last_ui));
        end
        last_ui    = ui;
        last_stamp = done.timestamp;
      end
    end
    prbs_marks_done(32);
    prbs_final(32);
  endtask

  // a lane matcher, then the PRBS errors of the same skewed lane at the minimum distance, met
  // and missed by one UI
  task automatic test_prbs_level_pair();
    localparam int unsigned DISTANCE = 40;
    logic [31:0] select[4];
    int unsigned met = 0;
    int unsigned missed = 0;
    int unsigned lane = 2;
    prbs_setup(lane, 1, 32);
    set_matcher(4 * lane, 64'h00A5_C3, 64'hFF_FFFF, 24, 1'b0);
    set_simple_level(0, 4 * lane, 1, 0, 0, 0, 0);
    prbs_level(1, lane, 1, DISTANCE, DISTANCE + 16, 0);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 1);
    set_trig(1, 1'b1, 0);
    command(CMD_COMMIT);
    command(CMD_ARM);
    for (int round = 0; round < 16; round++) begin
      bit short = round[0];
      int unsigned offset = $urandom_range(31);
      longint pattern_ui = inject(0, lane, 1, 64'h00A5_C3, 24, offset);
      longint error_ui = pattern_ui + DISTANCE - short;
      int unsigned prior = model.completion_log.size();
      phy.lanes[lane].error_at(error_ui);
      prbs_wait(60);
      checks++;
      if (model.completion_log.size() < prior + 1 || model.completion_log[prior].level != 0) begin
        fail($sformatf("model: round %0d, the pattern did not complete level 0", round));
        continue;
      end
      if (short) begin
        if (model.completion_log.size() != prior + 1) fail("model: level 1 completed one UI short of its distance");
        else missed++;
      end else begin
        if (model.completion_log.size() != prior + 2) fail("model: level 1 did not complete at its distance");
        else if (model.completion_log[prior + 1].timestamp - model.completion_log[prior].timestamp != DISTANCE) begin
          fail($sformatf("model: level 1 completes %0d UI after level 0",
                         model.completion_log[prior + 1].timestamp - model.completion_log[prior].timestamp));
        end else met++;
      end
      prbs_wait(40);
    end
    $display("distance met %0d times, missed by one UI %0d times", met, missed);
    prbs_final(8);
  endtask

  // a group held lost drops its error events, which are no suppressed hits
  task automatic test_prbs_group_loss();
    int unsigned width = prbs_width();
    int unsigned triggers_before;
    prbs_setup(1, 1, 32);
    for (int l = 0; l < width; l++) set_lane(l, l[0], l[1], 8);
    command(CMD_ARM);
    for (int e = 0; e < 4; e++) begin
      void'(prbs_error_at(0, 1, $urandom_range(31)));
      prbs_wait(30);
    end
    phy.lanes[width - 1].stopped = 1'b1;
    prbs_wait(30);
    phy.lanes[width - 1].stopped = 1'b0;
    checks++;
    if (!model.align.lost[0]) fail("model: group 0 not lost after a stopped lane");
    triggers_before = model.completion_log.size();
    for (int e = 0; e < 6; e++) begin
      void'(prbs_error_at(0, 1, $urandom_range(31), 160, 1'b0));
      prbs_wait(30);
    end
    checks++;
    if (model.completion_log.size() != triggers_before) fail("model: completions while the group is lost");
    if (model.prbs.suppressed_bits < 3) fail($sformatf("model: only %0d error bits suppressed", model.prbs.suppressed_bits));
    prbs_marks_done(4);
    prbs_final(4);
  endtask

  // the lane after the group counts its errors and gives no events
  task automatic test_prbs_outside_group();
    int unsigned lane = prbs_width();
    prbs_setup(lane, 1, 32);
    command(CMD_ARM);
    for (int e = 0; e < 10; e++) begin
      phy.lanes[lane].error_at(phy.tx_front(lane, 1) + 80 + $urandom_range(40));
      prbs_wait(30);
    end
    checks++;
    if (model.prbs.outside_bits < 10) fail($sformatf("model: %0d error bits outside the group", model.prbs.outside_bits));
    if (model.prbs.error_count[lane] < 10) fail("model: errors outside the group not counted");
    if (model.completion_log.size() != 0) fail("model: completions from a lane outside every group");
    prbs_check_lane(lane, "outside the group");
    prbs_final(0);
  endtask

  // a group of one lane with no marker and no monitor locks at once and carries the errors
  task automatic test_prbs_only_lane();
    int unsigned lane = prbs_width();
    logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * 1);
    longint enable_edge;
    longint lock_edge = -1;
    prbs_setup(lane, 1, 32);
    set_group(1, lane, 1, 8, 0, 1'b0);
    write_reg(base + 16'h0C, '0);
    write_reg(base + 16'h10, '0);
    group_word[1][0] = 1'b1;
    write_timed(base, group_word[1], enable_edge);
    for (int c = 0; c < 200 && lock_edge < 0; c++) begin
      @(negedge clk);
      if (model.align.state[1] == ALIGN_LOCKED) lock_edge = model.cycle;
    end
    checks++;
    if (lock_edge < 0) fail("model: PRBS-only group did not lock");
    else $display("one-lane group without marker locked %0d cycles after its enable", lock_edge - enable_edge);
    command(CMD_ARM);
    for (int e = 0; e < 12; e++) begin
      phy.lanes[lane].error_at(phy.tx_front(lane, 1) + 96 + $urandom_range(31));
      prbs_wait(30);
    end
    checks++;
    if (model.completion_log.size() < 12) fail($sformatf("model: %0d completions for 12 errors", model.completion_log.size()));
    prbs_final(12);
  endtask

  // a stopped lane and polarity and bit order writes under locked checkers
  task automatic test_prbs_lane_events();
    int unsigned lane = 1;
    prbs_setup(lane, 1, 32);
    write_reg(pho_ref_top::REG_IRQ_ENABLE, 32'h1 << pho_ref_prbs::IRQ_LOSS);
    prbs_check_irq("locked");
    checks++;
    if (irq !== 1'b0) fail("irq high prior a loss");

    // polarity, then lane down, while locked
    set_lane(lane, 1'b0, 1'b0, 6);
    prbs_wait_locked(NUM_LANES, 300);
    prbs_check_lane(lane, "after the polarity write");
    phy.lanes[lane].stopped = 1'b1;
    prbs_wait(20);
    phy.lanes[lane].stopped = 1'b0;
    prbs_wait_locked(NUM_LANES, 300);
    prbs_check_lane(lane, "after the stopped lane");
    prbs_check_irq("after the stopped lane");
    checks++;
    if (model.prbs.loss_count[lane] != 2) fail($sformatf("model: %0d losses, expected 2", model.prbs.loss_count[lane]));
    if (irq !== 1'b1) fail("irq low after a PRBS loss");

    // W1C of the sticky flag and the interrupt
    write_reg(prbs_addr(lane, pho_ref_prbs::REG_EVENTS), 32'h1);
    write_reg(pho_ref_top::REG_IRQ_STATUS, 32'h1 << pho_ref_prbs::IRQ_LOSS);
    prbs_check_lane(lane, "after the clears", 1'b0);
    prbs_check_irq("after the clear");
    checks++;
    if (irq !== 1'b0) fail("irq high after the prbs_loss clear");

    // bit order, then the same setting again, which restarts nothing
    set_lane(lane, 1'b0, 1'b1, 6);
    prbs_wait_locked(NUM_LANES, 300);
    set_lane(lane, 1'b0, 1'b1, 6);
    prbs_wait(40);
    prbs_check_lane(lane, "after the bit order writes");
    checks++;
    if (model.prbs.loss_count[lane] != 3) fail($sformatf("model: %0d losses, expected 3", model.prbs.loss_count[lane]));
    prbs_final(0);
  endtask

  // kinds 0 to 7 and PRBS indexes up to the lane count
  task automatic test_prbs_selector_kinds();
    logic [15:0] base = 16'(pho_ref_top::REG_LEVEL_BASE + 4);
    logic [31:0] accepted = select_lane(NEVER);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    apply_reset(4);
    write_reg(base, accepted);
    for (int kind = 0; kind < 8; kind++) begin
      int unsigned indexes[] = '{0, 1, 3, NUM_LANES - 1, NUM_LANES, 8, 63};
      foreach (indexes[i]) begin
        logic [31:0] word = {1'b0, 1'(kind >> 2), 11'h5A5, 11'h2C3, 6'(indexes[i]), 2'(kind)};
        logic err;
        logic [31:0] rdata;
        apb_transfer(1'b1, base, word, 4'hF, rdata, err, setup_edge, done_edge);
        if (!err) accepted = word;
        read_reg(base, data, setup_edge, done_edge);
        checks++;
        if (data !== accepted) fail($sformatf("SELECT after a write of %08h reads %08h, expected %08h",
                                              word, data, accepted));
      end
    end
    // the reserved bit 31
    write_reg(base, 32'h8000_0000 | select_prbs(0));
    read_reg(base, data, setup_edge, done_edge);
    checks++;
    if (data !== select_prbs(0)) fail($sformatf("SELECT with bit 31 reads %08h", data));
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
  endtask

  // commits that swap the PRBS lane of level 0 in cycles with error events
  task automatic test_prbs_commit_error();
    int unsigned width = prbs_width();
    int unsigned landed = 0;
    prbs_setup(0, 1, 32);
    command(CMD_ARM);
    for (int round = 0; round < 24; round++) begin
      longint commit_edge;
      longint from;
      prbs_level(0, round[0] ? 2 : 0, 1, 0, 0, 0);
      from = phy.tx_front(0, width) + 64;
      for (int k = 0; k < 60; k++) begin
        phy.lanes[0].error_at(from + 5 * k);
        phy.lanes[2].error_at(from + 7 * k + 3);
      end
      prbs_wait(8 + $urandom_range(4));
      write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, commit_edge);
      if (model.cycle == commit_edge && (model.prbs.event_vector[0] != '0 || model.prbs.event_vector[2] != '0)) landed++;
      prbs_wait(30);
    end
    checks++;
    if (landed < 4) fail($sformatf("only %0d commits landed in a cycle with error events", landed));
    $display("%0d commits landed in a cycle with error events", landed);
    prbs_final(24);
  endtask

  // a level that counts N errors
  task automatic test_prbs_count();
    int unsigned lane = prbs_width() - 1;
    prbs_setup(lane, 5, 32);
    command(CMD_ARM);
    for (int round = 0; round < 8; round++) begin
      int unsigned prior = model.completion_log.size();
      int unsigned last_offset = 0;
      for (int e = 0; e < 5; e++) begin
        last_offset = $urandom_range(31);
        void'(prbs_error_at(0, lane, last_offset, 160 + 64 * e));
      end
      prbs_wait(80);
      checks++;
      if (model.completion_log.size() != prior + 1) begin
        fail($sformatf("model: %0d completions for five errors", model.completion_log.size() - prior));
      end else if (model.completion_log[prior].offset != last_offset) begin
        fail($sformatf("model: the fifth error completes at offset %0d, placed at %0d",
                       model.completion_log[prior].offset, last_offset));
      end
    end
    prbs_marks_done(40);
    prbs_final(8);
  endtask

  // reset while the checkers count, and a write in the first cycle after it
  task automatic test_prbs_reset();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    prbs_setup(1, 1, 32);
    command(CMD_ARM);
    for (int e = 0; e < 3; e++) begin
      void'(prbs_error_at(0, 1, $urandom_range(31)));
      prbs_wait(25);
    end
    fork
      apply_reset(3);
      begin
        logic err;
        wait_cycles(1);
        apb_transfer(1'b1, prbs_addr(1, pho_ref_prbs::REG_CONFIG), pho_ref_prbs::pack_config(1'b1, 0, 1, 2, 32),
                     4'hF, data, err, setup_edge, done_edge, 1'b1);
      end
    join
    checks++;
    if (apb_setup_edge != reset_edge + 1) fail("first access did not start right after reset");
    for (int l = 0; l < NUM_LANES; l++) prbs_check_lane(l, "after reset", 1'b0);
    prbs_check_irq("after reset");
    set_lane(1, 1'b1, 1'b0, 0);
    prbs_wait(300);
    checks++;
    if (model.prbs.state[1] != PRBS_LOCKED) fail("model: lane 1 not locked after reset");
    for (int e = 0; e < 3; e++) begin
      phy.lanes[1].error_at(phy.lanes[1].tx_position() + 64 + $urandom_range(31));
      prbs_wait(25);
    end
    prbs_check_lane(1, "counting after reset");
    read_reg(prbs_addr(1, pho_ref_prbs::REG_CONFIG), data, setup_edge, done_edge);
    prbs_final(0);
  endtask

  // snapshot and clear, alone and together, while errors flow
  task automatic test_prbs_snapshot_clear();
    int unsigned width = prbs_width();
    prbs_setup(1, 1, 1);
    for (int round = 0; round < 12; round++) begin
      int unsigned lane = $urandom_range(NUM_LANES - 1);
      for (int e = 0; e < 4; e++) phy.lanes[lane].error_at(phy.lanes[lane].tx_position() + 64 + $urandom_range(200));
      if (round % 4 == 3) begin
        // two errors in one word, over the threshold of 1
        longint ui = phy.lanes[lane].tx_position() + 96;
        phy.lanes[lane].error_at(ui);
        phy.lanes[lane].error_at(ui + 1);
      end
      prbs_wait($urandom_range(20));
      prbs_command(lane, round % 3 != 1, round % 3 != 0);
      prbs_check_lane(lane, $sformatf("round %0d", round), 1'b0);
      prbs_wait_locked(NUM_LANES, 300);
    end
    prbs_final(0);
  endtask

  // A snapshot written at edge W, then a read of a snapshot register whose setup phase is in
  // cycle W + gap, gap 0 being back to back with the write. The read must return the counts of
  // every word sampled up to edge W, whatever the gap. One bit error per round lands on either
  // side of W, and a third of the commands also clear.
  task automatic test_prbs_snapshot_read();
    localparam int unsigned ROUNDS = 96;
    localparam int unsigned GAPS = 4;
    int unsigned lane = (NUM_LANES >= 16) ? 13 : NUM_LANES - 1;
    int unsigned words[6] = '{pho_ref_prbs::REG_ERRORS_LO, pho_ref_prbs::REG_BITS_LO,
                              pho_ref_prbs::REG_ERRORS_LO, pho_ref_prbs::REG_ERRORS_HI,
                              pho_ref_prbs::REG_ERRORS_LO, pho_ref_prbs::REG_BITS_HI};
    int unsigned changed_errors[GAPS];
    int unsigned changed_bits[GAPS];
    int unsigned landed = 0;
    longint clear_edge;
    longint start;
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    prbs_setup(lane, 1, 32);
    foreach (changed_errors[g]) begin
      changed_errors[g] = 0;
      changed_bits[g]   = 0;
    end

    // PRBS7 on the lane, locked with the setting of the report
    start = phy.tx_front(lane, 1) + 64;
    phy.lanes[lane].set_prbs(0, 1'b0, start);
    prbs_wait(12);
    write_reg(prbs_addr(lane, pho_ref_prbs::REG_CONFIG), 32'h0028_0101);
    prbs_wait_locked(NUM_LANES, 300);
    write_timed(prbs_addr(lane, pho_ref_prbs::REG_COMMAND), 32'h2, clear_edge);

    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned gap = round % GAPS;
      int unsigned word = words[(round / GAPS) % 6];
      bit clear = (round % 3) == 2;
      logic [15:0] addr = prbs_addr(lane, word);
      logic [31:0] previous = model.prbs.read(addr);
      logic [31:0] expected;
      longint write_edge;
      longint sum = 0;
      bit at_edge = 1'b0;

      // one bit error in a word sampled a few cycles before or after the write completes
      phy.lanes[lane].error_at(phy.lanes[lane].tx_position() + 32 + $urandom_range(160));
      write_then_read(prbs_addr(lane, pho_ref_prbs::REG_COMMAND), {30'd0, clear, 1'b1}, addr, gap,
                      write_edge, data, setup_edge, done_edge);
      checks++;
      if (setup_edge != write_edge + gap + 1) begin
        fail($sformatf("read set up in cycle %0d, wanted cycle W + %0d = %0d", setup_edge - 1, gap,
                       write_edge + gap));
      end

      // the model's snapshot of edge W, and the errors of the words sampled since the last clear
      expected = model.prbs.read(addr);
      for (int i = 0; i < phy.lanes[lane].words(); i++) begin
        longint sampled = phy.lanes[lane].word_cycle[i];
        if (sampled <= clear_edge || sampled > write_edge) continue;
        sum += pho_ref_prbs::popcount(model.prbs.error_word[lane][i]);
        if (sampled == write_edge && model.prbs.error_word[lane][i] != '0) at_edge = 1'b1;
      end
      checks++;
      if (model.prbs.error_snapshot[lane] != longint'(sum)) begin
        fail($sformatf("model: error snapshot %0d at edge %0d, the words since the clear at %0d hold %0d",
                       model.prbs.error_snapshot[lane], write_edge, clear_edge, sum));
      end
      checks++;
      if (data !== expected) begin
        fail($sformatf({"round %0d: PRBS register %02h of lane %0d read with its setup phase in cycle W + %0d ",
                        "after a snapshot at edge W = %0d reads %08h, expected %08h (previous snapshot %08h)"},
                       round, word, lane, gap, write_edge, data, expected, previous));
      end
      if (expected != previous && word == pho_ref_prbs::REG_ERRORS_LO) changed_errors[gap]++;
      if (expected != previous && word == pho_ref_prbs::REG_BITS_LO) changed_bits[gap]++;
      if (at_edge) landed++;
      if (clear) clear_edge = write_edge;
      prbs_wait($urandom_range(6));
    end

    // the reads could tell the new snapshot from the previous one, also with the error at edge W
    for (int g = 0; g < GAPS; g++) begin
      checks++;
      if (changed_errors[g] < 3 || changed_bits[g] < 3) begin
        fail($sformatf("only %0d error and %0d bit snapshots changed for reads at W + %0d",
                       changed_errors[g], changed_bits[g], g));
      end
    end
    checks++;
    if (landed < 1) fail("no bit error in the word sampled at the snapshot edge");
    $display("snapshot reads: %0d rounds, error word sampled at edge W in %0d, changed errors %p bits %p",
             ROUNDS, landed, changed_errors, changed_bits);

    // The other commands of the block, read the same way: the sync-loss count after a clear, and
    // the state after a restart by a PRBS_CONFIG write. A read set up in cycle W + gap returns the
    // live values of the words sampled up to edge W + gap, so a restart reads SYNC at gap 0.
    for (int gap = 0; gap < GAPS; gap += 2) begin
      longint write_edge;
      logic [15:0] addr = prbs_addr(lane, pho_ref_prbs::REG_LOSS_COUNT);
      set_lane(lane, 1'b1, gap[1], 0);
      prbs_wait(8);
      prbs_wait_locked(NUM_LANES, 300);
      checks++;
      if (model.prbs.loss_count[lane] == 0) fail("model: no sync loss after a polarity write");
      write_then_read(prbs_addr(lane, pho_ref_prbs::REG_COMMAND), 32'h2, addr, gap, write_edge, data,
                      setup_edge, done_edge);
      checks++;
      if (data !== model.prbs.read_at(addr, write_edge + gap) || data !== '0) begin
        fail($sformatf("PRBS_LOSS_COUNT of lane %0d read at W + %0d after a clear at edge W = %0d reads %08h, expected %08h",
                       lane, gap, write_edge, data, model.prbs.read_at(addr, write_edge + gap)));
      end
      addr = prbs_addr(lane, pho_ref_prbs::REG_STATUS);
      write_then_read(prbs_addr(lane, pho_ref_prbs::REG_CONFIG), 32'h0028_0101, addr, gap, write_edge, data,
                      setup_edge, done_edge);
      checks++;
      if (data !== model.prbs.read_at(addr, write_edge + gap) || (gap == 0 && data !== {30'd0, PRBS_SYNC})) begin
        fail($sformatf("PRBS_STATUS of lane %0d read at W + %0d after a restart at edge W = %0d reads %08h, expected %08h",
                       lane, gap, write_edge, data, model.prbs.read_at(addr, write_edge + gap)));
      end
      set_lane(lane, 1'b0, 1'b0, 0);
      prbs_wait_locked(NUM_LANES, 300);
    end
    prbs_final(0);
  endtask

  // one-lane group g on `lane` with no compared marker bit, which locks on the lane's first word
  task automatic prbs_only_group(input int unsigned g, input int unsigned lane);
    logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g);
    set_group(g, lane, 1, 8, 0, 1'b0);
    write_reg(base + 16'h0C, '0);
    write_reg(base + 16'h10, '0);
    enable_group(g, 1'b1);
  endtask

  // a checker that never locked, after a snapshot: SYNC, nothing compared, counted or lost
  task automatic prbs_check_unlocked(input int unsigned lane, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned offsets[] = '{pho_ref_prbs::REG_EVENTS, pho_ref_prbs::REG_BITS_LO,
                               pho_ref_prbs::REG_BITS_HI, pho_ref_prbs::REG_ERRORS_LO,
                               pho_ref_prbs::REG_ERRORS_HI, pho_ref_prbs::REG_LOSS_COUNT};
    read_reg(prbs_addr(lane, pho_ref_prbs::REG_STATUS), data, setup_edge, done_edge);
    checks++;
    if (data !== {30'd0, PRBS_SYNC}) fail($sformatf("%s: lane %0d PRBS_STATUS reads %08h, not SYNC", what, lane, data));
    foreach (offsets[i]) begin
      read_reg(prbs_addr(lane, offsets[i]), data, setup_edge, done_edge);
      checks++;
      if (data !== '0) begin
        fail($sformatf("%s: lane %0d PRBS register %02h reads %08h, expected 0 for a checker that never locked",
                       what, lane, offsets[i], data));
      end
    end
  endtask

  // zeros and ones on lanes 0 and 1, each in a one-lane group without a marker, and on lanes 2
  // and 3 outside every group, under every sequence and invert with a lock count of 1; then
  // lane 0 switches to PRBS11, which must lock and complete the level its errors select
  task automatic test_prbs_constant();
    localparam int unsigned LANES = 4;
    localparam int unsigned WORDS = 3000;
    logic [31:0] select[4];
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    longint unsigned locks_before;
    longint start;
    prbs_mark_t mark;
    int unsigned polls = 0;
    bit locked_seen = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      phy.set_domain(l, 1, l, 85, 0);
      phy.lanes[l].set_constant(l[0], 0);
    end
    apply_reset(4);
    for (int l = 0; l < LANES; l++) set_lane(l, l[1], !l[0], 0);
    prbs_only_group(0, 0);
    prbs_only_group(1, 1);
    wait_locked(0, 200);
    wait_locked(1, 200);

    // level 0 on an error of either grouped lane, level 1 never
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    select[0] = select_prbs(0);
    select[1] = select_prbs(1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'h000E, 1, 0, 0, 0, 0, 0);
    set_simple_level(1, NEVER, 1, 0, 0, 0, 0);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    command(CMD_ARM);
    locks_before = model.prbs.cause_total[pho_ref_prbs::CAUSE_LOCK];

    for (int round = 0; round < 12; round++) begin
      int unsigned polynomial = round >> 1;
      bit invert = round[0];
      string what = $sformatf("sequence %0d invert %0b", polynomial, invert);
      int unsigned first_words[LANES];
      int unsigned fewest = 0;
      for (int l = 0; l < LANES; l++) begin
        first_words[l] = phy.lanes[l].words();
        write_reg(prbs_addr(l, pho_ref_prbs::REG_CONFIG), pho_ref_prbs::pack_config(1'b1, invert, polynomial, 1, 4));
      end
      while (fewest < WORDS) begin
        for (int l = 0; l < LANES; l++) begin
          read_reg(prbs_addr(l, pho_ref_prbs::REG_STATUS), data, setup_edge, done_edge);
          polls++;
          checks++;
          if (data !== {30'd0, PRBS_SYNC}) begin
            fail($sformatf("%s: lane %0d PRBS_STATUS reads %08h, not SYNC", what, l, data));
          end
        end
        fewest = WORDS;
        for (int l = 0; l < LANES; l++) begin
          if (phy.lanes[l].words() - first_words[l] < fewest) fewest = phy.lanes[l].words() - first_words[l];
        end
      end
      checks++;
      if (model.prbs.cause_total[pho_ref_prbs::CAUSE_LOCK] != locks_before) begin
        fail($sformatf("model: a constant lane locked under %s", what));
      end
      for (int l = 0; l < LANES; l++) begin
        checks++;
        if (model.prbs.words_checked[l] != 0) fail($sformatf("model: lane %0d checked %0d words under %s", l,
                                                             model.prbs.words_checked[l], what));
        prbs_check_lane(l, what);
        prbs_check_unlocked(l, what);
      end

      // disabled in SYNC before the next round enables them again
      if (round < 11) begin
        for (int l = 0; l < LANES; l++) begin
          write_reg(prbs_addr(l, pho_ref_prbs::REG_CONFIG), pho_ref_prbs::pack_config(1'b0, invert, polynomial, 1, 4));
          read_reg(prbs_addr(l, pho_ref_prbs::REG_STATUS), data, setup_edge, done_edge);
          checks++;
          if (data !== {30'd0, PRBS_OFF}) begin
            fail($sformatf("%s: lane %0d PRBS_STATUS reads %08h after a disable, not OFF", what, l, data));
          end
        end
      end
    end

    // no sync loss, no completion, no trigger
    prbs_check_irq("constant lanes");
    read_reg(pho_ref_top::REG_IRQ_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[pho_ref_prbs::IRQ_LOSS] !== 1'b0) fail("IRQ_STATUS.prbs_loss set by constant lanes");
    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[0] !== 1'b1 || data[10:8] !== 3'd0) begin
      fail($sformatf("constant lanes: STATUS reads armed %0b level %0d, expected armed at level 0", data[0],
                     data[10:8]));
    end
    checks++;
    if (model.completion_log.size() != 0) begin
      fail($sformatf("model: %0d completions on constant lanes", model.completion_log.size()));
    end
    if (triggers_seen != 0) fail($sformatf("%0d triggers from constant lanes", triggers_seen));
    $display("constant lanes: %0d PRBS_STATUS reads, none LOCKED", polls);

    // the same checks see a lock, a count and a completion
    start = phy.lanes[0].tx_position() + 64;
    phy.lanes[0].set_prbs(2, 1'b0, start);
    write_reg(prbs_addr(0, pho_ref_prbs::REG_CONFIG), pho_ref_prbs::pack_config(1'b1, 1'b0, 2, 1, 4));
    for (int r = 0; r < 100 && !locked_seen; r++) begin
      read_reg(prbs_addr(0, pho_ref_prbs::REG_STATUS), data, setup_edge, done_edge);
      if (data === {30'd0, PRBS_LOCKED}) locked_seen = 1'b1;
    end
    checks++;
    if (!locked_seen) fail("lane 0 never reads LOCKED after the switch to PRBS11");
    if (model.prbs.state[0] != PRBS_LOCKED) fail("model: lane 0 not locked after the switch to PRBS11");
    prbs_wait(20);
    prbs_check_lane(0, "PRBS11");
    read_reg(prbs_addr(0, pho_ref_prbs::REG_BITS_LO), data, setup_edge, done_edge);
    checks++;
    if (data == '0) fail("lane 0 compared no bit after its lock on PRBS11");
    // the lane is its group's unshifted reference, so its aligned words start at multiples of 32 UI
    mark.group        = 0;
    mark.lane         = 0;
    mark.offset       = $urandom_range(31);
    mark.ui           = phy.future_ui(0, 1, 0, mark.offset, 160, 0, 1);
    mark.expect_event = 1'b1;
    mark.done         = 1'b0;
    phy.lanes[0].error_at(mark.ui);
    prbs_marks.push_back(mark);
    prbs_wait(60);
    prbs_marks_done(1);
    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[10:8] !== 3'd1) fail($sformatf("STATUS reads level %0d after an error on PRBS11, expected 1", data[10:8]));
    checks++;
    if (model.completion_log.size() != 1) begin
      fail($sformatf("model: %0d completions for one error", model.completion_log.size()));
    end
    if (triggers_seen != 1) fail($sformatf("%0d triggers for one error", triggers_seen));
    prbs_final(1);
  endtask

  task automatic run_prbs_test(input string name, output bit found);
    found = 1'b1;
    prbs_marks.delete();
    prbs_marks_checked = 0;
    case (name)
      "prbs_sequences": test_prbs_sequences();
      "prbs_first_error": test_prbs_first_error();
      "prbs_level_pair": test_prbs_level_pair();
      "prbs_group_loss": test_prbs_group_loss();
      "prbs_outside_group": test_prbs_outside_group();
      "prbs_only_lane": test_prbs_only_lane();
      "prbs_lane_events": test_prbs_lane_events();
      "prbs_selector_kinds": test_prbs_selector_kinds();
      "prbs_commit_error": test_prbs_commit_error();
      "prbs_count": test_prbs_count();
      "prbs_reset": test_prbs_reset();
      "prbs_snapshot_clear": test_prbs_snapshot_clear();
      "prbs_snapshot_read": test_prbs_snapshot_read();
      "prbs_constant": test_prbs_constant();
      default: found = 1'b0;
    endcase
  endtask
