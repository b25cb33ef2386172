  // common setup: group 0 on lanes 0 to 3, one matcher, one level, output 0
  localparam logic [63:0] SMOKE_PATTERN = 64'h0000_0000_00C6_3A95;

  task automatic smoke_phy();
    int unsigned skews[] = '{40, 0, 90, 17};
    phy_group(0, 4, skews, 85, 15, 1600, 24);
  endtask

  task automatic smoke_setup();
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b1, 1'b0, 0);
    set_lane(2, 1'b0, 1'b1, 0);
    set_lane(3, 1'b1, 1'b1, 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, SMOKE_PATTERN, 64'hFF_FFFF, 24, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
  endtask

  task automatic smoke_traffic(input int unsigned patterns);
    for (int i = 0; i < patterns; i++) begin
      void'(inject(0, 0, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
      wait_cycles(40 + $urandom_range(40));
    end
  endtask

  task automatic test_smoke();
    smoke_phy();
    apply_reset(4);
    check_id();
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(12);
    final_checks(12);
  endtask

  // LANE_STATUS.skew of every lane of a group against the lag that the PHY applied and against
  // the model, the reference lane being the latest lane
  task automatic skew_check_lanes(input int unsigned g, input string what);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned count = model.align.cfg[g].lane_count;
    longint latest = phy.lanes[first].lag_ui();
    for (int unsigned l = first + 1; l < first + count; l++) begin
      if (phy.lanes[l].lag_ui() > latest) latest = phy.lanes[l].lag_ui();
    end
    for (int unsigned l = first; l < first + count; l++) begin
      logic [31:0] data;
      longint setup_edge;
      longint done_edge;
      int expected = int'(latest - phy.lanes[l].lag_ui());
      int seen;
      bit found = 1'b0;
      read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * l + 'h4), data, setup_edge,
               done_edge);
      seen = pho_ref_top::lane_skew_field(data);
      for (longint c = setup_edge - 4; c <= done_edge; c++) begin
        if (model.skew_at(l, c) == seen) found = 1'b1;
      end
      checks++;
      if (!found || seen != expected || model.align.lane_skew[l] != expected) begin
        fail($sformatf("%s: lane %0d skew reads %0d, model %0d, PHY lag gives %0d", what, l, seen,
                       model.align.lane_skew[l], expected));
      end
    end
  endtask

  // GROUP_STATUS against the model over the read, and LOCKED or not as the test expects
  task automatic skew_check_state(input int unsigned g, input bit locked, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data, setup_edge,
             done_edge);
    for (longint c = setup_edge - 16; c <= done_edge; c++) begin
      pho_align_state_e state;
      int unsigned ref_lane;
      int unsigned phase;
      model.status_at(g, c, state, ref_lane, phase);
      if (data[1:0] == state && (state != ALIGN_LOCKED || (data[12:8] == phase && data[19:16] == ref_lane))) begin
        found = 1'b1;
      end
    end
    checks++;
    if (!found || (data[1:0] == ALIGN_LOCKED) != locked) begin
      fail($sformatf("%s: group %0d status reads state %0d reference lane %0d phase %0d, model %0s lane %0d phase %0d",
                     what, g, data[1:0], data[19:16], data[12:8], model.align.state[g].name(),
                     model.align.ref_lane[g], model.align.byte_phase[g]));
    end
  endtask

  // two groups with lanes exactly 256 UI apart and no wander, group 0 without gaps and group 1
  // with gaps common to its lanes, of four lanes each or of two in the 4-lane build
  task automatic test_skew_limit();
    int unsigned width = (NUM_LANES >= 8) ? 4 : 2;
    int unsigned skews0[] = '{0, 256, 128, 256};
    int unsigned skews1[] = '{256, 0, 3, 255};
    int unsigned second = 4 * (width + 1);
    int unsigned last = 4 * (2 * width - 1) + width - 1;
    phy_group(0, width, skews0, 100, 0, 1600, 24);
    phy_group(width, width, skews1, 85, 0, 1700, 24);
    apply_reset(4);
    for (int l = 0; l < 2 * width; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, width, 64, 24, 1'b1);
    set_group(1, width, width, 48, 24, 1'b1);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h05, 64'h0F, 8, 1'b0);
    set_matcher(second, 64'h0A3, 64'h0F3, 12, 1'b0);
    set_matcher(4 * (width - 1), 64'h8000_0000_0000_0001, 64'h8000_0000_0000_0001, 64, 1'b0);
    set_matcher(last, 64'h1, 64'h3, 8, 1'b1);
    set_simple_level(0, 0, 3, 0, 0, 0, 0);
    set_simple_level(1, second, 1, 40, 3000, 0, 1);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 1);
    set_trig(1, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);
    wait_cycles(40);

    // the lock measured the PHY skews exactly
    for (int g = 0; g < 2; g++) begin
      int low = 0;
      int high = 0;
      for (int unsigned l = g * width; l < (g + 1) * width; l++) begin
        if (model.align.lane_skew[l] < low) low = model.align.lane_skew[l];
        if (model.align.lane_skew[l] > high) high = model.align.lane_skew[l];
      end
      checks++;
      if (high - low != int'(SKEW_LIMIT_UI)) begin
        fail($sformatf("group %0d measured skews from %0d to %0d, the test wants %0d apart", g, low, high,
                       SKEW_LIMIT_UI));
      end
      skew_check_lanes(g, "locked");
      skew_check_state(g, 1'b1, "locked");
    end

    wait_cycles(1500);
    for (int g = 0; g < 2; g++) begin
      checks++;
      if (model.align.state[g] != ALIGN_LOCKED || model.align.loss_count[g] != 0) begin
        fail($sformatf("model: group %0d in %0s after %0d losses", g, model.align.state[g].name(),
                       model.align.loss_count[g]));
      end
      skew_check_lanes(g, "after the traffic");
    end
    final_checks(20);
  endtask

  // 320 UI on group 0 and 321 UI on group 1, without wander. the marker period of 24 words keeps
  // the lanes of group 1 from pairing on different markers. a word that group 1 delivers is caught
  // by the hit counter of matcher 8, because its triggers can share cycles with those of group 0.
  task automatic test_skew_beyond_limit();
    int unsigned skews0[] = '{0, 320};
    int unsigned skews1[] = '{0, 321};
    int unsigned rejects = 0;
    logic [31:0] select[4];
    phy_group(0, 2, skews0, 100, 0, 1600, 24);
    phy_group(2, 2, skews1, 100, 0, 1700, 24);
    apply_reset(4);
    for (int l = 0; l < 4; l++) set_lane(l, l[1], l[0], 0);
    set_group(0, 0, 2, 64, 24, 1'b1);
    set_group(1, 2, 2, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h5, 64'h7, 8, 1'b0);
    set_matcher(8, 64'h5, 64'h7, 8, 1'b0);
    select[0] = select_lane(0);
    select[1] = select_lane(8);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'hEEEE, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);
    wait_cycles(40);

    // group 0 at 320 UI
    checks++;
    if (model.align.lane_skew[0] != int'(SKEW_LIMIT_UI + WANDER_UI) || model.align.ref_lane[0] != 1) begin
      fail($sformatf("group 0 locked with lane 0 at %0d UI and reference lane %0d", model.align.lane_skew[0],
                     model.align.ref_lane[0]));
    end
    skew_check_lanes(0, "320 UI");
    skew_check_state(0, 1'b1, "320 UI");

    // group 1 ends each settle over the limit and searches again
    while (rejects < 3 && model.cycle < 4000) begin
      pho_align_state_e previous;
      previous = model.align.state[1];
      @(negedge clk);
      if (previous == ALIGN_SETTLE && model.align.state[1] == ALIGN_SEARCH) begin
        rejects++;
        checks++;
        if (model.align.lane_skew[2] != int'(SKEW_LIMIT_UI + WANDER_UI) + 1 || model.align.lane_skew[3] != 0) begin
          fail($sformatf("model: group 1 left settle with skews %0d and %0d", model.align.lane_skew[2],
                         model.align.lane_skew[3]));
        end
        wait_cycles(4);
        skew_check_lanes(1, $sformatf("attempt %0d at 321 UI", rejects));
        skew_check_state(1, 1'b0, $sformatf("attempt %0d at 321 UI", rejects));
        plan_check_events(1, 4'b0010, $sformatf("attempt %0d at 321 UI", rejects));
      end
    end
    checks++;
    if (rejects < 3 || model.align.lock_count[1] != 0) begin
      fail($sformatf("model: group 1 rejected %0d attempts at 321 UI and locked %0d times", rejects,
                     model.align.lock_count[1]));
    end
    plan_check_events(0, {2'b00, model.align.error_count[0] != 0, 1'b0}, "320 UI");
    checks++;
    if (model.align.lock_count[0] != 1 || model.align.loss_count[0] != 0) begin
      fail($sformatf("model: group 0 locked %0d times with %0d losses", model.align.lock_count[0],
                     model.align.loss_count[0]));
    end
    final_checks(100);
  endtask

  // levels 0 to 3 complete in one word, each minimum distance met exactly
  localparam logic [63:0] ADVANCE_P0 = 64'hC3A1_5E7D_0B96_24F9;
  localparam logic [7:0] ADVANCE_P2 = 8'h5A;
  localparam logic [7:0] ADVANCE_P3 = 8'hC9;

  // pulses of levels 0 to 3 (outputs 1, 2, 3 and 0) for the level ends at last_ui + 8 L, from
  // edge `since` on
  function automatic void advance_pulses(input longint last_ui, input longint since, output longint edges[4],
                                         output int unsigned offsets[4]);
    for (int level = 0; level < 4; level++) begin
      edges[level]   = -1;
      offsets[level] = 0;
    end
    foreach (seen[i]) begin
      int unsigned level = (seen[i].out + 3) % 4;
      if (seen[i].out_edge < since) continue;
      if (latency_stamp_ui(0, 0, seen[i].timestamp) != last_ui + 8 * longint'(level)) continue;
      edges[level]   = seen[i].out_edge;
      offsets[level] = seen[i].offset;
    end
  endfunction

  // levels 0 to 3 end at offsets 2, 10, 18 and 26 of one aligned word, or level 1 is one UI short
  task automatic advance_round(input string label, input bit short, input bit steady, output bit together);
    longint since = edge_count;
    longint last_ui = inject(0, 0, 1, ADVANCE_P0, 64, 2, 24);
    longint edges[4];
    longint done[4];
    int unsigned offsets[4];
    int unsigned others = 0;
    phy.force_range(0, 1, last_ui + 1, short ? 64'h7F : 64'hFF, 8);
    phy.force_range(0, 1, last_ui + 9, 64'(ADVANCE_P2), 8);
    phy.force_range(0, 1, last_ui + 17, 64'(ADVANCE_P3), 8);
    wait_cycles(150);

    advance_pulses(last_ui, since, edges, offsets);
    for (int level = 0; level < 4; level++) done[level] = latency_sampled(0, 2, last_ui + 8 * longint'(level));
    together = done[0] >= 0 && done[1] == done[0] && done[2] == done[0] && done[3] == done[0];
    checks++;
    if (steady && !together) begin
      fail($sformatf("test: %s: the level ends completed at edges %0d, %0d, %0d and %0d, the setup wants one", label,
                     done[0], done[1], done[2], done[3]));
    end
    foreach (seen[i]) begin
      if (seen[i].out_edge >= since && seen[i].out_edge <= done[3] + LATENCY && seen[i].out != 1) others++;
    end
    for (int level = 0; level < (short ? 1 : 4); level++) begin
      checks++;
      if (edges[level] != done[level] + LATENCY || offsets[level] != 2 + 8 * level) begin
        fail($sformatf("%s: level %0d pulsed at edge %0d with offset %0d, its end at offset %0d completed at edge %0d",
                       label, level, edges[level], offsets[level], 2 + 8 * level, done[level]));
      end
    end
    checks++;
    if (short && others != 0) begin
      fail($sformatf("%s: %0d pulses of levels 1 to 3 up to the last level end with level 1 one UI short", label, others));
    end
    $display("%s: level ends completed at edges %0d, %0d, %0d and %0d, pulses at %0d, %0d, %0d and %0d", label,
             done[0], done[1], done[2], done[3], edges[0], edges[1], edges[2], edges[3]);
  endtask

  // Levels 0 to 3 advance at offsets 2, 10, 18 and 26 of one word, first under wander, then with
  // level 1 one UI short, then with no lane a word behind, where all four must share one cycle.
  task automatic test_four_advances();
    int unsigned skews[] = '{0, 33};
    int unsigned waited = 0;
    bit together;
    phy_group(0, 2, skews, 85, 15, 1600, 24);
    for (int l = 0; l < 2; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, ADVANCE_P0, '1, 64, 1'b0);
    set_matcher(1, 64'hFF, 64'hFF, 8, 1'b0);
    set_matcher(2, 64'(ADVANCE_P2), 64'hFF, 8, 1'b0);
    set_matcher(3, 64'(ADVANCE_P3), 64'hFF, 8, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_simple_level(1, 1, 1, 0, 0, 0, 0);
    set_simple_level(2, 2, 1, 0, 8, 0, 0);
    set_simple_level(3, 3, 1, 0, 8, 0, 0);
    set_seq(3, 1'b0);
    set_trig(0, 1'b1, 3);
    set_trig(1, 1'b1, 0);
    set_trig(2, 1'b1, 1);
    set_trig(3, 1'b1, 2);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);
    wait_cycles(20);
    advance_round("wander", 1'b0, 1'b0, together);

    command(CMD_REARM);
    wait_cycles(20);
    advance_round("level 1 short", 1'b1, 1'b0, together);

    // steady state: gaps common to both lanes once neither is a word behind
    phy.set_domain(0, 2, 0, 85, 0);
    while ((phy.lane_behind[0] || phy.lane_behind[1]) && waited++ < 400) wait_cycles(1);
    command(CMD_REARM);
    wait_cycles(20);
    advance_round("steady", 1'b0, 1'b1, together);
    final_checks(9);
  endtask

  // commits that land in cycles with completions
  task automatic test_commit_trigger();
    int unsigned skews[] = '{10, 70, 0, 45};
    int unsigned landed = 0;
    longint commit_edge;
    longint write_edge;
    phy_group(0, 4, skews, 90, 10, 1600, 24);
    apply_reset(4);
    for (int l = 0; l < 4; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h01, 64'h01, 8, 1'b0);
    set_matcher(1, 64'h3C, 64'hFF, 8, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b0, 0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);

    for (int round = 0; round < 10; round++) begin
      wait_cycles(20 + $urandom_range(40));
      set_trig(0, round[0], 0);
      set_trig(1, !round[0], 0);
      set_simple_level(0, round[0] ? 0 : 1, round[1] ? 2 : 1, 0, 0, 0, 0);
      write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, commit_edge);
      if (round % 3 == 2) begin
        // a shadow write and a second commit while the first is in flight
        write_timed(16'(pho_ref_top::REG_TRIG_BASE + 8), pho_ref_top::pack_trig(1'b1, 0), write_edge);
        command(CMD_COMMIT);
      end
    end
    wait_cycles(50);

    foreach (model.commit_log[i]) begin
      foreach (model.trigger_cycles[j]) begin
        if (model.trigger_cycles[j] == model.commit_log[i]) landed++;
      end
    end
    checks++;
    if (landed == 0) fail("no commit landed in a cycle with a trigger");
    if (commit_holds < 3) fail($sformatf("only %0d transfers held behind a commit", commit_holds));
    $display("%0d of %0d commits landed on a trigger cycle", landed, model.commit_log.size());
    final_checks(100);
  endtask

  // dense events on the groups that lose alignment: group 0 on lanes 0 to w-1, group 1 on
  // lanes w to 2w-1, with w = slip_width
  function automatic int unsigned slip_width();
    return (NUM_LANES >= 8) ? 4 : 2;
  endfunction

  task automatic slip_setup(input bit down_detect);
    int unsigned width = slip_width();
    int unsigned middle = 4 * (width / 2);
    int unsigned second = 4 * (width + 1);
    for (int l = 0; l < 2 * width; l++) set_lane(l, 1'b0, l[0], down_detect ? 8 : 0);
    set_group(0, 0, width, 64, 24, 1'b1);
    set_group(1, width, width, 64, 20, 1'b0);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(middle, 64'h0001, 64'h8001, 16, 1'b0);
    set_matcher(middle + 1, 64'h15, 64'h1F, 8, 1'b0);
    set_matcher(second, 64'h2, 64'h3, 8, 1'b0);
    begin
      logic [31:0] select[4];
      select[0] = select_lane(middle);
      select[1] = select_lane(second);
      select[2] = select_lane(NEVER);
      select[3] = select_lane(NEVER);
      set_level(0, select, 16'hEEEE, 50, 0, 0, 0, 0, 0);
    end
    set_simple_level(1, middle + 1, 2, 0, 0, 0, 1);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 1);
    set_trig(1, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);
  endtask

  task automatic test_bit_slip();
    int unsigned width = slip_width();
    int unsigned skews0[] = '{30, 0, 120, 64};
    int unsigned skews1[] = '{5, 90, 0, 40};
    phy_group(0, width, skews0, 85, 15, 1600, 24);
    phy_group(width, width, skews1, 90, 10, 1650, 20);
    apply_reset(4);
    slip_setup(1'b0);
    wait_cycles(300);
    phy.lanes[width / 2].slip(1'b0);
    wait_cycles(500);
    phy.lanes[width + width / 2].slip(1'b1);
    wait_cycles(400);
    realign_group(1);
    wait_locked(1, 800);
    wait_cycles(300);
    checks++;
    if (model.align.loss_count[0] < 1 || model.align.lock_count[0] < 2) fail("group 0 did not lose and relock");
    if (model.align.loss_count[1] < 1 || model.align.lock_count[1] < 2) fail("group 1 did not lose and relock");
    if (model.suppressed_count[0] == 0 || model.suppressed_count[1] == 0) fail("no suppressed events");
    final_checks(5);
  endtask

  task automatic test_stopped_lane();
    int unsigned width = slip_width();
    int unsigned skews0[] = '{30, 0, 120, 64};
    int unsigned skews1[] = '{5, 90, 0, 40};
    phy_group(0, width, skews0, 90, 10, 1600, 24);
    phy_group(width, width, skews1, 90, 10, 1650, 20);
    apply_reset(4);
    slip_setup(1'b1);
    wait_cycles(300);
    phy.lanes[1].stopped = 1'b1;
    wait_cycles(30);
    phy.lanes[1].stopped = 1'b0;
    wait_cycles(300);
    wait_locked(0, 800);
    phy.lanes[width + 1].stopped = 1'b1;
    wait_cycles(20);
    phy.lanes[width + 1].stopped = 1'b0;
    wait_cycles(200);
    realign_group(1);
    wait_locked(1, 800);
    wait_cycles(300);
    checks++;
    if (model.align.loss_count[0] < 1 || model.align.lock_count[0] < 2) fail("group 0 did not lose and relock");
    if (model.align.loss_count[1] < 1 || model.align.lock_count[1] < 2) fail("group 1 did not lose and relock");
    final_checks(5);
  endtask

  // byte phases 0 to 31, eight rounds of four groups of two lanes, or of one lane in the
  // 4-lane build; the last lane of a group is its reference lane
  task automatic test_marker_phases();
    int unsigned span = (NUM_LANES >= 8) ? 2 : 1;
    bit covered[32];
    int unsigned missing = 0;
    for (int g = 0; g < 4; g++) begin
      int unsigned skews[] = '{10 * g, 10 * g + 120};
      if (span == 1) skews[0] = skews[1];
      phy_group(span * g, span, skews, 85, 15, longint'(1) << 40, 20);
    end
    apply_reset(4);
    for (int l = 0; l < 4 * span; l++) set_lane(l, l[1], l[0], 0);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    begin
      logic [31:0] select[4];
      for (int g = 0; g < 4; g++) begin
        set_matcher(4 * span * g, 64'h2A5, 64'h2A5, 10, 1'b0);
        select[g] = select_lane(4 * span * g);
      end
      set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    end
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);

    for (int round = 0; round < 8; round++) begin
      for (int g = 0; g < 4; g++) enable_group(g, 1'b0);
      for (int g = 0; g < 4; g++) begin
        int unsigned phase = 4 * round + g;
        longint start = phy.tx_front(span * g, span) + 200;
        start += ((longint'(phase) - (start + phy.lanes[span * g + span - 1].skew_ui)) % 32 + 32) % 32;
        phy.set_marker(span * g, span, MARKER, 64, 20, start);
        set_group(g, span * g, span, 64, 20, 1'b1);
        enable_group(g, 1'b1);
      end
      for (int g = 0; g < 4; g++) wait_locked(g, 600);
      for (int g = 0; g < 4; g++) begin
        covered[model.align.byte_phase[g]] = 1'b1;
        checks++;
        if (model.align.byte_phase[g] != 4 * round + g) begin
          fail($sformatf("group %0d locked at phase %0d, wanted %0d", g, model.align.byte_phase[g],
                         4 * round + g));
        end
      end
      begin
        logic [31:0] select[4];
        for (int g = 0; g < 4; g++) select[g] = select_lane(4 * span * g);
        set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, round % 4);
      end
      if (round == 0) command(CMD_COMMIT | CMD_ARM);
      else command(CMD_COMMIT);
      wait_cycles(120);
    end
    for (int p = 0; p < 32; p++) if (!covered[p]) missing++;
    checks++;
    if (missing != 0) fail($sformatf("%0d byte phases not reached", missing));
    final_checks(100);
  endtask

  // a slip on the group that measures distances; the second group has two lanes in the
  // 4-lane build
  task automatic test_timebase_slip();
    int unsigned width = (NUM_LANES >= 6) ? 4 : 2;
    int unsigned skews0[] = '{0, 50};
    int unsigned skews1[] = '{20, 0, 100, 60};
    int unsigned searching = 0;
    phy_group(0, 2, skews0, 90, 10, 1600, 20);
    phy_group(2, width, skews1, 85, 15, 1700, 24);
    apply_reset(4);
    for (int l = 0; l < 2 + width; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 20, 1'b1);
    set_group(1, 2, width, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(8, 64'h15, 64'h1F, 8, 1'b0);
    set_matcher(12, 64'h2A, 64'h3F, 8, 1'b0);
    set_simple_level(0, 8, 1, 0, 0, 0, 0);
    set_simple_level(1, 12, 1, 16, 300, 0, 0);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 1);
    set_trig(1, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    wait_locked(1, 600);
    command(CMD_ARM);
    wait_cycles(500);
    phy.lanes[1].slip(1'b0);
    wait_cycles(600);
    phy.lanes[0].slip(1'b1);
    wait_cycles(600);
    foreach (model.completion_log[i]) begin
      if (model.completion_log[i].group == 0 && model.completion_log[i].level == 0) searching++;
    end
    checks++;
    if (model.align.loss_count[0] < 2 || model.align.lock_count[0] < 3) fail("the timebase group did not realign twice");
    if (searching == 0) fail("no completions measured on the timebase group");
    final_checks(20);
  endtask

  // reset in mid-traffic, an access in the first cycle after reset, then traffic again
  task automatic test_reset_traffic();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned count_before;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(6);
    count_before = triggers_seen;
    checks++;
    if (count_before == 0) fail("no trigger before the reset");
    wait_cycles($urandom_range(9));

    // first access right after edge R
    fork
      apply_reset(3);
      begin
        logic err;
        wait_cycles(1);
        apb_transfer(1'b1, 16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * 1),
                     pho_ref_top::pack_lane(1'b1, 1'b0, 0), 4'hF, data, err, setup_edge, done_edge,
                     1'b1);
      end
    join
    checks++;
    if (apb_setup_edge != reset_edge + 1) fail("first access did not start right after reset");
    read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * 1), data, setup_edge, done_edge);
    checks++;
    if (data !== pho_ref_top::pack_lane(1'b1, 1'b0, 0)) fail($sformatf("lane 1 setup reads %08h after reset", data));
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(3);

    // an access that waits through a reset
    fork
      begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        wait_cycles(2);
        read_reg(pho_ref_top::REG_ID, data, setup_edge, done_edge);
        checks++;
        if (data !== pho_ref_top::ID_VALUE) fail($sformatf("ID read through reset gives %08h", data));
        if (done_edge <= reset_edge) fail("read completed inside reset");
      end
    join
    smoke_setup();
    command(CMD_ARM);
    count_before = triggers_seen;
    smoke_traffic(6);
    checks++;
    if (triggers_seen - count_before < 6) fail("too few triggers after the last reset");
    final_checks(12);
  endtask

  // random setup of groups, matchers, levels and cross-triggers
  typedef struct {
    int unsigned first;
    int unsigned count;
    int unsigned period;
    int unsigned marker_len;
    bit          auto_realign;
  } random_group_t;

  // a lane matcher as written, to rebuild a window that it hits
  typedef struct {
    logic [63:0] pattern;
    logic [63:0] mask;
    int unsigned length;
    bit          not_equal;
  } random_setting_t;

  random_group_t   random_groups[$];
  int unsigned     random_matchers[$];
  bit              matcher_live[int unsigned];
  random_setting_t matcher_setting[int unsigned];
  int              level_matcher[NUM_LEVELS] = '{default: -1};
  int unsigned     random_placed;

  // an empty mask never hits, so neither a level's s0 nor the last live matcher gets one
  task automatic random_matcher(input int unsigned m);
    int unsigned length = $urandom_range(127);
    int unsigned effective = pho_ref_match::effective_length(length);
    bit keep_live = 1'b1;
    int unsigned pick;
    logic [63:0] mask = '0;
    logic [63:0] pattern = {$urandom(), $urandom()};
    bit not_equal = $urandom_range(9) == 0;
    if (chain_draw(m)) begin
      chain_random_pair(m);
      return;
    end
    foreach (random_matchers[i]) begin
      if (random_matchers[i] != m && matcher_live.exists(random_matchers[i]) &&
          matcher_live[random_matchers[i]]) keep_live = 1'b0;
    end
    foreach (level_matcher[l]) if (level_matcher[l] == int'(m)) keep_live = 1'b1;
    pick = keep_live ? 1 + $urandom_range(14) : $urandom_range(15);
    if (pick == 1) begin
      mask      = pho_ref_match::length_mask(effective);
      not_equal = 1'b1;
    end else if (pick != 0) begin
      for (int i = 0; i < 3 + $urandom_range(2); i++) mask[$urandom_range(effective - 1)] = 1'b1;
    end
    matcher_live[m]    = pick != 0;
    matcher_setting[m] = '{pattern: pattern, mask: mask, length: effective, not_equal: not_equal};
    set_matcher(m, pattern, mask, length, not_equal);
    if (m % 2 == 0 && model.match.shadow[m + 1].chain) begin
      matcher_live[m]           = 1'b0;
      matcher_setting[m].length = pho_ref_match::head_length(length);
    end
  endtask

  // window bits, earliest in bit 0, that matcher m hits on
  function automatic logic [63:0] random_window(input int unsigned m);
    random_setting_t setting = matcher_setting[m];
    logic [63:0] window = setting.pattern;
    if (setting.not_equal) begin
      for (int k = 0; k < int'(setting.length); k++) begin
        if (setting.mask[k]) begin
          window[k] = ~window[k];
          break;
        end
      end
    end
    return window;
  endfunction

  // every row in which s0 is true and no quiet selector is true
  function automatic logic [15:0] random_truth(input bit quiet[4]);
    logic [15:0] truth = (16'($urandom()) & 16'hFFFE) | 16'h0002;
    for (int r = 1; r < 16; r += 2) begin
      bit reachable = 1'b1;
      for (int s = 1; s < 4; s++) if (quiet[s] && r[s]) reachable = 1'b0;
      if (reachable) truth[r] = 1'b1;
    end
    return truth;
  endfunction

  // s0 of a level is a live matcher whose window random_traffic places on its lane
  task automatic random_first_selector(input int unsigned level, output logic [31:0] select);
    int unsigned live[$];
    foreach (random_matchers[i]) begin
      if (matcher_live[random_matchers[i]]) live.push_back(random_matchers[i]);
    end
    if (live.size() == 0) begin
      random_matcher(random_matchers[0]);
      live.push_back(random_matchers[0]);
    end
    level_matcher[level] = live[$urandom_range(live.size() - 1)];
    select = select_lane(level_matcher[level]);
  endtask

  // distances with room for count windows at the placement interval plus under 30 cycles of
  // latency, and a truth table that the placed windows meet
  task automatic random_level_write(input int unsigned level, input logic [31:0] select[4],
                                    input bit quiet[4], input int unsigned groups);
    int unsigned count;
    int unsigned max_distance;
    int unsigned timeout;
    count        = 1 + $urandom_range(2);
    max_distance = ($urandom_range(2) == 0) ? 640 * (count + 2) + $urandom_range(3000) : 0;
    timeout      = ($urandom_range(2) == 0) ? 16 * (count + 2) + 24 + $urandom_range(400) : 0;
    set_level(level, select, random_truth(quiet), count,
              ($urandom_range(3) == 0) ? $urandom_range(100) : 0, max_distance, timeout,
              $urandom_range(level), $urandom_range(groups - 1));
  endtask

  task automatic random_levels(input int unsigned final_level);
    for (int level = 0; level <= int'(final_level); level++) begin
      logic [31:0] select[4];
      bit quiet[4];
      random_first_selector(level, select[0]);
      quiet[0] = 1'b0;
      for (int s = 1; s < 4; s++) begin
        int unsigned pick = $urandom_range(99);
        if (pick < 70) begin
          int unsigned m = random_matchers[$urandom_range(random_matchers.size() - 1)];
          select[s] = select_lane(m);
          quiet[s]  = !matcher_live[m];
        end else if (pick < 85) begin
          select[s] = select_xtrig($urandom_range(NUM_XTRIG - 1));
          quiet[s]  = 1'b0;
        end else begin
          select[s] = select_lane(NEVER);
          quiet[s]  = 1'b1;
        end
        if (prbs_pick_selector(select[s])) quiet[s] = 1'b0;
      end
      random_level_write(level, select, quiet, random_groups.size());
    end
  endtask

  // a window of the current level's s0, ending at a random offset of a coming word of its lane
  function automatic void random_place();
    int unsigned level = model.seq.level;
    int unsigned lane;
    int unsigned m;
    if (level >= NUM_LEVELS || level_matcher[level] < 0) return;
    m    = level_matcher[level];
    lane = m / 4;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int unsigned first = model.align.cfg[g].first_lane;
      if (model.align.state[g] != ALIGN_LOCKED || model.align.lost[g] || lane < first ||
          lane >= first + model.align.cfg[g].lane_count) continue;
      if (chain_tail_drawn(m)) begin
        int unsigned length;
        logic [127:0] window = chain_random_window(m, length);
        if (place_window(g, lane, window, length, $urandom_range(31))) random_placed++;
      end else if (place_window(g, lane, 128'(random_window(m)), matcher_setting[m].length, $urandom_range(31))) begin
        random_placed++;
      end
      return;
    end
  endfunction

  // traffic with a window placed every 6 to 12 cycles
  task automatic random_traffic(input int unsigned cycles);
    int unsigned waited = 0;
    while (waited < cycles) begin
      int unsigned step = 6 + $urandom_range(6);
      if (step > cycles - waited) step = cycles - waited;
      prbs_random_tick();
      xlink_random_tick();
      random_place();
      wait_cycles(step);
      waited += step;
    end
  endtask

  task automatic test_random();
    int unsigned groups = 2 + $urandom_range(2);
    int unsigned next_lane = 0;
    int unsigned final_level = $urandom_range(3);
    int unsigned cycles;
    int unsigned completed[4] = '{0, 0, 0, 0};
    int unsigned rearm_completions = 0;
    longint rearm_edge;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 2400;

    // lanes, skews and gaps before the clock starts
    for (int g = 0; g < int'(groups) && next_lane < NUM_LANES - 1; g++) begin
      random_group_t group;
      int unsigned skews[];
      group.count = 1 + $urandom_range(3);
      if (next_lane + group.count > NUM_LANES) group.count = NUM_LANES - next_lane;
      group.first        = next_lane;
      group.period       = ($urandom_range(2) == 0) ? 0 : 20 + $urandom_range(10);
      group.marker_len   = 32 + $urandom_range(32);
      group.auto_realign = $urandom_range(3) != 0;
      skews = new[group.count];
      foreach (skews[i]) skews[i] = $urandom_range(200);
      phy_group(group.first, group.count, skews, 70 + $urandom_range(30), $urandom_range(25),
                1500 + $urandom_range(500), (group.period == 0) ? 24 : group.period);
      random_groups.push_back(group);
      next_lane += group.count + $urandom_range(1);
    end
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_density[i] = $urandom_range(50);
    prbs_plan(random_groups, 0);

    apply_reset(4);
    foreach (random_groups[g]) begin
      for (int unsigned l = random_groups[g].first; l < random_groups[g].first + random_groups[g].count; l++) begin
        set_lane(l, $urandom_range(1), $urandom_range(1), 0);
        for (int k = 0; k < 4; k++) begin
          if (4 * l + k != NEVER && $urandom_range(2) == 0) random_matchers.push_back(4 * l + k);
        end
      end
      set_group(g, random_groups[g].first, random_groups[g].count, random_groups[g].marker_len,
                random_groups[g].period, random_groups[g].auto_realign);
      enable_group(g, 1'b1);
    end
    prbs_random_setup(random_groups);
    if (random_matchers.size() == 0) random_matchers.push_back(4 * random_groups[0].first + $urandom_range(2));
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    foreach (random_matchers[i]) random_matcher(random_matchers[i]);
    random_levels(final_level);
    set_seq(final_level, $urandom_range(4) != 0);
    for (int k = 0; k < NUM_TRIG_OUT; k++) set_trig(k, k == 0 || $urandom_range(9) != 0, $urandom_range(final_level));
    for (int i = 0; i < NUM_XTRIG; i++) set_xtrig(i, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    xlink_random_setup();
    command(CMD_COMMIT);
    $display("random setup: %0d groups, final level %0d, matchers %p, first selectors %0d %0d %0d %0d",
             random_groups.size(), final_level, random_matchers, level_matcher[0], level_matcher[1],
             level_matcher[2], level_matcher[3]);
    foreach (random_groups[g]) wait_locked(g, 800);
    command(CMD_ARM);

    random_traffic(cycles / 3);
    for (int i = 0; i < 3 && random_matchers.size() != 0; i++) begin
      random_matcher(random_matchers[$urandom_range(random_matchers.size() - 1)]);
    end
    random_levels(final_level);
    command(CMD_COMMIT);
    random_traffic(cycles / 6);
    command(CMD_CLEAR_HITS | CMD_CLEAR_SUPPRESSED);
    foreach (random_groups[g]) begin
      if (random_groups[g].period != 0 && $urandom_range(1)) phy.lanes[random_groups[g].first].slip($urandom_range(1));
    end
    random_traffic(cycles / 6);

    // held groups stay lost after a slip, so realign them before the rearm
    foreach (random_groups[g]) begin
      if (!random_groups[g].auto_realign && model.align.lost[g]) realign_group(g);
    end
    wait_cycles(4);
    foreach (random_groups[g]) wait_locked(g, 1600);
    write_timed(pho_ref_top::REG_CONTROL, CMD_REARM, rearm_edge);
    random_traffic(cycles / 3);
    foreach (random_groups[g]) begin
      if (!random_groups[g].auto_realign) realign_group(g);
    end
    random_traffic(100);
    $display("%0d windows of a level's first selector placed", random_placed);

    // every level completes, also after the rearm
    foreach (model.completion_log[i]) begin
      if (model.completion_log[i].level <= final_level) completed[model.completion_log[i].level]++;
      if (model.completion_log[i].cycle >= rearm_edge) rearm_completions++;
    end
    $display("completions of levels 0 to %0d: %0d %0d %0d %0d, %0d after the rearm", final_level, completed[0],
             completed[1], completed[2], completed[3], rearm_completions);
    checks++;
    if (random_placed == 0) fail("no window of a level's first selector was placed");
    for (int level = 0; level <= int'(final_level); level++) begin
      checks++;
      if (completed[level] == 0) fail($sformatf("model: level %0d never completed", level));
    end
    checks++;
    if (rearm_completions == 0) fail("model: no completion after the rearm");
    prbs_random_final();
    xlink_random_final();
    final_checks(1);
  endtask

  // windows that reach back before the first aligned word after each lock
  // The first trigger after each lock needs the whole 64-bit window, so its last bit lies 63 bits
  // after the stream's first bit at the earliest, which is the first bit not sampled on every lane
  // at t_end.
  task automatic test_first_window();
    int unsigned skews[] = '{70, 0, 150};
    int unsigned covered = 0;
    logic [31:0] select[4];
    longint settle_ends[$];
    phy_group(0, 3, skews, 85, 10, 1600, 24);
    for (int l = 0; l < 3; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    apply_reset(4);
    for (int l = 0; l < 3; l++) set_lane(l, 1'b0, l == 2, 0);
    set_group(0, 0, 3, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);

    // zero fill, one fill and stale history would each make one of these hit
    set_matcher(0, 64'h0, 64'h1, 64, 1'b0);
    set_matcher(1, 64'h1, 64'h1, 64, 1'b0);
    set_matcher(4, 64'h0, '1, 64, 1'b1);
    set_matcher(8, 64'h0, 64'h8000_0000_0000_0000, 64, 1'b1);
    set_matcher(9, 64'h5, 64'h7, 40, 1'b0);
    select[0] = select_lane(4);
    select[1] = select_lane(0);
    select[2] = select_lane(9);
    select[3] = select_lane(NEVER);
    set_level(0, select, 16'hAAAA, 1, 0, 0, 0, 0, 0);
    set_simple_level(1, 1, 1, 0, 0, 0, 0);
    set_simple_level(2, 8, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    command(CMD_ARM);

    for (int round = 0; round < 6; round++) begin
      longint prior;
      int unsigned waited = 0;
      wait_cycles(60 + $urandom_range(60));
      prior = model.align.lock_cycle[0];
      if (round == 2) begin
        enable_group(0, 1'b0);
        enable_group(0, 1'b1);
      end else if (round == 4) begin
        phy.lanes[1].slip(1'b0);
      end else begin
        realign_group(0);
      end
      while ((model.align.lock_cycle[0] == prior || model.align.state[0] != ALIGN_LOCKED) && waited++ < 1000) begin
        @(posedge clk);
      end
      checks++;
      if (model.align.state[0] != ALIGN_LOCKED) fail($sformatf("round %0d: group 0 not locked again", round));
      settle_ends.push_back(model.align.lock_cycle[0] + SETTLE_CYCLES);
      if (round == 3) begin
        set_seq(2, 1'b1);
        set_trig(1, 1'b1, 1);
        set_trig(2, 1'b1, 2);
        command(CMD_COMMIT);
      end
    end
    wait_cycles(100);

    foreach (settle_ends[i]) begin
      longint settle_end = settle_ends[i];
      longint stream_first = latency_stream_start(0, 3, 2, settle_end);
      longint first_edge = -1;
      longint first_ui = -1;
      foreach (seen[j]) begin
        longint ui;
        if (seen[j].out_edge <= settle_end + LATENCY) continue;
        if (first_edge >= 0 && seen[j].out_edge > first_edge) continue;
        ui = latency_stamp_ui(0, 0, seen[j].timestamp);
        if (first_edge < 0 || seen[j].out_edge < first_edge || ui < first_ui) begin
          first_edge = seen[j].out_edge;
          first_ui   = ui;
        end
      end
      checks++;
      if (stream_first < 0 || first_ui < stream_first + 63) begin
        fail($sformatf("lock %0d: first trigger at edge %0d for UI %0d, before the whole window after the stream's first bit %0d",
                       i, first_edge, first_ui, stream_first));
      end else if (first_ui == stream_first + 63 && first_edge == latency_sampled(0, 3, first_ui) + LATENCY) begin
        covered++;
      end
    end
    checks++;
    if (settle_ends.size() < 6) fail($sformatf("only %0d locks", settle_ends.size()));
    if (covered < 4) fail($sformatf("only %0d locks were followed by a trigger on the 64th bit of the stream", covered));
    $display("%0d locks, %0d with the first trigger on the 64th bit of the stream", settle_ends.size(), covered);
    final_checks(20);
  endtask

  // timestamps after arm on a group whose first lane leads the reference lane by 256 UI, with UI 0
  // at bit 0 of the first aligned word whose bit 31 is sampled on every lane at or after the arm
  task automatic test_arm_timestamp();
    int unsigned skews[] = '{0, 256, 120};
    int unsigned gap_arms = 0;
    int unsigned rounds_checked = 0;
    latency_matcher_t entry;
    phy_group(0, 3, skews, 80, 10, 1600, 24);
    for (int l = 0; l < 3; l++) phy.lanes[l].keep_tx_index = 1'b1;
    apply_reset(4);
    for (int l = 0; l < 3; l++) set_lane(l, l == 1, 1'b0, 0);
    set_group(0, 0, 3, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    latency_matcher(0, 64'h0, 64'hFF, 8, entry, 1'b1);
    latency_selected.delete();
    latency_selected.push_back(entry);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    checks++;
    if (model.align.ref_lane[0] != 1 || model.align.lane_skew[0] < int'(SKEW_LIMIT_UI - WANDER_UI)) begin
      fail($sformatf("reference lane %0d, lane 0 leads by %0d UI", model.align.ref_lane[0],
                     model.align.lane_skew[0]));
    end
    record_seen = 1'b1;

    for (int round = 0; round < 12; round++) begin
      longint arm_edge;
      longint anchor;
      bit word_at_arm;
      int unsigned wrapped = 0;
      wait_cycles(20 + $urandom_range(30));
      write_timed(pho_ref_top::REG_CONTROL, (round == 0) ? CMD_ARM : CMD_REARM, arm_edge);
      wait_cycles(60);

      // pulses of this arm only, placed by the anchor that the records give
      anchor = latency_record_anchor(0, 3, 1, arm_edge, word_at_arm);
      seen = seen.find(pulse) with (pulse.out_edge >= arm_edge + LATENCY);
      foreach (seen[i]) if (seen[i].timestamp >= (longint'(1) << (TIMESTAMP_W - 1))) wrapped++;
      if (!word_at_arm) gap_arms++;
      checks++;
      if (anchor < 0 || wrapped != 0) begin
        fail($sformatf("arm at %0d: anchor %0d, %0d timestamps below 0", arm_edge, anchor, wrapped));
        continue;
      end
      latency_anchor = anchor;
      latency_check($sformatf("arm at %0d", arm_edge), 0, 0, 3, 1, arm_edge, arm_edge + 38, 4'b0001, 20);
      latency_anchor = -1;
      rounds_checked++;
    end
    record_seen = 1'b0;
    $display("%0d arms checked, %0d of them in a cycle without an aligned word", rounds_checked, gap_arms);
    final_checks(200);
  endtask

  // group matcher tests: groups whose last lane is the latest by a wide margin,
  // so that it is the reference lane and the byte phase can be chosen
  typedef struct {
    int unsigned first;
    int unsigned count;
  } lane_range_t;

  lane_range_t group_ranges[$];
  int unsigned never_lane_matcher;

  function automatic void group_ranges_of(input int unsigned sizes[$]);
    int unsigned next = 0;
    group_ranges.delete();
    foreach (sizes[g]) begin
      lane_range_t range;
      range.first = next;
      range.count = sizes[g];
      group_ranges.push_back(range);
      next += sizes[g];
    end
  endfunction

  // skews and gaps before the clock starts, the reference lane `late` UI behind the others
  function automatic void group_phy(input int unsigned g, input int unsigned rate,
                                    input int unsigned jitter, input int unsigned late);
    int unsigned skews[];
    skews = new[group_ranges[g].count];
    foreach (skews[i]) skews[i] = $urandom_range(40);
    skews[group_ranges[g].count - 1] = late + $urandom_range(20);
    phy_group(group_ranges[g].first, group_ranges[g].count, skews, rate, jitter, 1600 + 40 * g, 20);
  endfunction

  // relock group g at byte phase `phase`
  task automatic lock_at_phase(input int unsigned g, input int unsigned phase, input bit auto_realign);
    int unsigned first = group_ranges[g].first;
    int unsigned count = group_ranges[g].count;
    pho_phy_lane reference = phy.lanes[first + count - 1];
    longint late;
    longint start;
    set_group(g, first, count, 64, 20, auto_realign);
    late  = -reference.word_tx_first[reference.words() - 1];
    start = phy.tx_front(first, count) + 200;
    start += ((longint'(phase) - (start + late)) % 32 + 32) % 32;
    phy.set_marker(first, count, MARKER, 64, 20, start);
    enable_group(g, 1'b1);
  endtask

  task automatic check_phase(input int unsigned g, input int unsigned phase);
    checks++;
    if (model.align.state[g] != ALIGN_LOCKED || model.align.byte_phase[g] != phase ||
        model.align.ref_lane[g] != group_ranges[g].first + group_ranges[g].count - 1) begin
      fail($sformatf("group %0d: state %0s phase %0d reference lane %0d, wanted phase %0d lane %0d", g,
                     model.align.state[g].name(), model.align.byte_phase[g], model.align.ref_lane[g],
                     phase, group_ranges[g].first + group_ranges[g].count - 1));
    end
  endtask

  task automatic set_never_matcher();
    set_matcher(never_lane_matcher, '0, '0, 8, 1'b1);
  endtask

  // levels 0 and 1 over the group matchers: level 0 on the even (injected) ones,
  // level 1 on the odd (dense) ones, or level 0 alone on the dense ones
  task automatic group_levels(input bit dense_only, input int unsigned distance_group);
    logic [31:0] select[4];
    for (int s = 0; s < 4; s++) select[s] = select_group(dense_only ? 2 * s + 1 : 2 * s);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, distance_group);
    for (int s = 0; s < 4; s++) select[s] = select_group(2 * s + 1);
    set_level(1, select, 16'hFFFE, 1, 0, 0, 0, 0, distance_group);
    set_seq(dense_only ? 0 : 1, 1'b1);
  endtask

  // every byte phase on groups of the given sizes, with injected and dense matchers
  task automatic test_group_phases(input int unsigned sizes[$], input int unsigned rounds);
    int unsigned groups;
    logic [31:0] patterns[NUM_GROUP_MATCHERS];
    bit covered[NUM_GROUPS][32];
    group_ranges_of(sizes);
    groups = group_ranges.size();
    for (int g = 0; g < int'(groups); g++) group_phy(g, 80 + 5 * g, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) set_lane(l, l[0], l[1], 0);
    set_never_matcher();

    // matcher m works on group (m / 2) mod groups, even ones a 32-bit pattern
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
      int unsigned g = (m / 2) % groups;
      patterns[m] = $urandom();
      if (m % 2 == 0) begin
        set_group_matcher(m, 64'(patterns[m]), 64'hFFFF_FFFF, 32, 1'b0, g);
      end else begin
        logic [63:0] mask = '0;
        for (int i = 0; i < 3 + m % 3; i++) mask[$urandom_range(7)] = 1'b1;
        set_group_matcher(m, {$urandom(), $urandom()}, mask, 8, m % 4 == 3, g);
      end
    end
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);

    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned phases[NUM_GROUPS];
      for (int g = 0; g < int'(groups); g++) enable_group(g, 1'b0);
      for (int g = 0; g < int'(groups); g++) begin
        phases[g] = (round + 8 * g + 3 * (g / 4)) % 32;
        lock_at_phase(g, phases[g], 1'b1);
      end
      group_levels(round % 3 == 2, round % groups);
      if (round == 0) command(CMD_COMMIT | CMD_ARM);
      else command(CMD_COMMIT);
      for (int g = 0; g < int'(groups); g++) wait_locked(g, 800);
      for (int g = 0; g < int'(groups); g++) begin
        check_phase(g, phases[g]);
        covered[g][model.align.byte_phase[g]] = 1'b1;
      end

      // a pattern ending at a random byte of each group, twice
      for (int shot = 0; shot < 2; shot++) begin
        wait_cycles(8);
        for (int m = 0; m < NUM_GROUP_MATCHERS; m += 2) begin
          int unsigned g = (m / 2) % groups;
          void'(inject_stream(g, 64'(patterns[m]), 4, $urandom_range(4 * group_ranges[g].count - 1), m,
                              160 + 96 * (m / 2)));
        end
        wait_cycles(30);
      end
      if (round % 8 == 7) check_counters($sformatf("round %0d", round));
    end

    for (int g = 0; g < int'(groups); g++) begin
      int unsigned missing = 0;
      for (int p = 0; p < 32; p++) if (!covered[g][p]) missing++;
      checks++;
      if (rounds >= 32 && missing != 0) fail($sformatf("group %0d of %0d lanes missed %0d byte phases", g,
                                                       group_ranges[g].count, missing));
    end
    check_injections_done(8 * rounds - 4);
    final_checks(rounds * 2);
  endtask

  // window lengths over three group words of a one-lane group, valid gaps, invalid
  // first bytes and not-equal mode
  task automatic test_group_windows();
    logic [63:0] pattern[NUM_GROUP_MATCHERS];
    int unsigned lengths[NUM_GROUP_MATCHERS] = '{64, 63, 13, 100, 64, 40, 24, 3};
    int unsigned bytes_of[NUM_GROUP_MATCHERS] = '{8, 7, 1, 8, 0, 5, 0, 0};
    int unsigned phases[6] = '{3, 0, 13, 22, 31, 8};
    logic [15:0] unmapped[6] = '{16'h4018, 16'h401C, 16'h40F8, 16'h4100, 16'h4FFC, 16'h4012};
    logic [31:0] data;
    logic [31:0] select[4];
    longint setup_edge;
    longint done_edge;
    int unsigned sizes[$] = '{1, 2};
    group_ranges_of(sizes);
    group_phy(0, 55, 0, 0);
    group_phy(1, 70, 15, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < 3; l++) set_lane(l, l == 1, l == 2, 0);
    set_never_matcher();

    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) pattern[m] = {$urandom(), $urandom()};
    set_group_matcher(0, pattern[0], '1, lengths[0], 1'b0, 0);
    set_group_matcher(1, pattern[1], '1, lengths[1], 1'b0, 0);
    set_group_matcher(2, pattern[2], 64'hFFFF_0000_0000_00FF, lengths[2], 1'b0, 0);
    set_group_matcher(3, pattern[3], 64'hF7DE_BA99_6EFF_3CB7, lengths[3], 1'b0, 0);
    set_group_matcher(4, '0, '1, lengths[4], 1'b1, 0);
    set_group_matcher(5, pattern[5], 64'hFF_FFFF_FFFF, lengths[5], 1'b0, 1);
    set_group_matcher(6, pattern[6], 64'h01_0101, lengths[6], 1'b1, 1);
    set_group_matcher(7, pattern[7], 64'hFF, lengths[7], 1'b0, 1);

    // setup read back, the unmapped part of the window, and the read-only counter
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
      for (int r = 0; r < 5; r++) begin
        logic [15:0] addr = 16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m + 4 * r);
        read_reg(addr, data, setup_edge, done_edge);
        checks++;
        if (data !== model.group.read_setup(addr)) begin
          fail($sformatf("group matcher register %04h reads %08h, expected %08h", addr, data,
                         model.group.read_setup(addr)));
        end
      end
    end
    foreach (unmapped[i]) begin
      logic err;
      apb_transfer(1'b0, unmapped[i], '0, 4'h0, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1 || data !== '0) fail($sformatf("read of %04h: pslverr %0b data %08h", unmapped[i], err, data));
    end
    write_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::REG_HIT_COUNT), 32'h55);
    write_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * 7 + pho_ref_group::REG_HIT_COUNT), 32'h1);

    select[0] = select_group(4);
    select[1] = select_group(2);
    select[2] = select_group(6);
    select[3] = select_group(7);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    select[0] = select_group(0);
    select[1] = select_group(1);
    select[2] = select_group(3);
    select[3] = select_group(5);
    set_level(1, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    command(CMD_COMMIT);
    lock_at_phase(1, 5, 1'b1);

    foreach (phases[round]) begin
      enable_group(0, 1'b0);
      lock_at_phase(0, phases[round], 1'b1);
      if (round == 0) command(CMD_ARM);
      wait_locked(0, 800);
      wait_locked(1, 800);
      check_phase(0, phases[round]);
      for (int shot = 0; shot < 6; shot++) begin
        for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
          int unsigned g = (m < 5) ? 0 : 1;
          if (bytes_of[m] == 0) continue;
          void'(inject_stream(g, pattern[m], bytes_of[m], (shot == 0) ? 0 : $urandom_range(4 * group_ranges[g].count - 1), m));
          wait_cycles(12 + $urandom_range(10));
        end
      end
      wait_cycles(20);
    end
    checks++;
    if (injections_over_gap < 10) fail($sformatf("only %0d patterns spanned a group gap", injections_over_gap));
    check_injections_done(170);
    final_checks(100);
  endtask

  // several byte hits at one offset, a group lost with its matchers bound to it, not-equal mode;
  // the groups have four lanes each, or two in the 4-lane build
  localparam logic [7:0] BYTE_PATTERN = 8'hBC;

  task automatic test_group_bytes();
    int unsigned width = (NUM_LANES >= 8) ? 4 : 2;
    int unsigned sizes[$] = '{4, 4};
    logic [31:0] select[4];
    logic [63:0] long_pattern = {$urandom(), $urandom()};
    int unsigned rows = 0;
    sizes[0] = width;
    sizes[1] = width;
    group_ranges_of(sizes);
    group_phy(0, 90, 10, 150);
    group_phy(1, 85, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < 2 * width; l++) set_lane(l, l[1], l[2], 0);
    set_never_matcher();
    set_group_matcher(0, 64'(BYTE_PATTERN), 64'hFF, 8, 1'b0, 0);
    set_group_matcher(1, 64'h00, 64'h81, 8, 1'b1, 0);
    set_group_matcher(2, 64'(BYTE_PATTERN), 64'hFF, 8, 1'b0, 1);
    set_group_matcher(3, 64'h0, 64'h0100, 16, 1'b1, 1);
    set_group_matcher(4, long_pattern, '1, 64, 1'b0, 1);
    set_group_matcher(5, '0, '0, 64, 1'b1, 2);

    // level 0 counts 2 within one word, so byte hits at 2 offsets complete it at the second
    select[0] = select_group(0);
    select[1] = select_group(5);
    select[2] = select_group(5);
    select[3] = select_group(5);
    set_level(0, select, 16'hAAAA, 2, 0, 0, 1, 0, 0);
    select[0] = select_group(3);
    select[1] = select_group(4);
    select[2] = select_group(1);
    set_level(1, select, 16'hFFFE, 1, 0, 0, 40, 0, 1);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    command(CMD_COMMIT);
    lock_at_phase(0, 11, 1'b1);
    lock_at_phase(1, 2, 1'b0);
    wait_locked(0, 800);
    wait_locked(1, 800);
    check_phase(0, 11);
    check_phase(1, 2);
    command(CMD_ARM);

    for (int round = 0; round < 12; round++) begin
      // 0xBC in the bytes of the first two offsets of group 0, and a long pattern in group 1
      // while it is aligned
      void'(inject_stream(0, {8{BYTE_PATTERN}}, 2 * width, 2 * width - 1, 0));
      if (round < 4 || round >= 9) void'(inject_stream(1, long_pattern, 8, $urandom_range(4 * width - 1), 4, 320));
      else begin
        // while lost: 0xBC in every byte of a word, one vector bit per offset to suppress. With four
        // lanes byte 7 lies on lane 3 of the group, which never slips, so its delivery is checked.
        // With two it lies on the slipped lane, which may be the reference lane, so it is not.
        void'(inject_stream(1, {8{BYTE_PATTERN}}, 8, 15));
        void'(inject_stream(1, {8{BYTE_PATTERN}}, 8, 7, (width >= 4) ? 2 : -1));
        void'(inject_stream(1, long_pattern, 8, $urandom_range(4 * width - 1), -1, 320));
      end
      wait_cycles(40 + $urandom_range(20));
      if (round == 4) begin
        phy.lanes[width + 1].slip(1'b0);
        wait_cycles(60);
      end
      if (round == 6) check_counters("lost");
      if (round == 8) begin
        checks++;
        if (!model.align.lost[1]) fail("group 1 did not lose alignment");
        realign_group(1);
        wait_locked(1, 800);
      end
    end
    wait_cycles(40);

    // the model's own view of the two-offset case
    foreach (injections[i]) begin
      if (injections[i].matcher != 0 || !injections[i].done) continue;
      foreach (model.completion_log[j]) begin
        if (model.completion_log[j].cycle == injections[i].cycle && model.completion_log[j].level == 0 &&
            model.completion_log[j].offset == injections[i].offset) rows++;
      end
    end
    checks++;
    if (rows < 8) fail($sformatf("only %0d of 12 words with %0d byte hits completed level 0 at their second offset", rows,
                                 2 * width));
    if (model.group.shared_offsets[0] < (2 * width - 2) * 10) fail("too few byte hits shared an offset");
    if (model.group.total_suppressed[2] < 8 || model.group.total_suppressed[3] == 0) fail("too few suppressed group hits");
    $display("%0d two-offset completions, %0d shared byte hits, suppressed %0d %0d %0d", rows,
             model.group.shared_offsets[0], model.group.total_suppressed[2], model.group.total_suppressed[3],
             model.group.total_suppressed[4]);
    check_injections_done(18);
    final_checks(20);
  endtask

  // commits that change the group matchers in cycles with group hits
  task automatic test_group_commit();
    int unsigned sizes[$] = '{4, 2};
    logic [31:0] select[4];
    int unsigned landed = 0;
    if (NUM_LANES < 6) sizes[0] = 2;
    group_ranges_of(sizes);
    group_phy(0, 90, 10, 150);
    group_phy(1, 85, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < sizes[0] + sizes[1]; l++) set_lane(l, 1'b0, l[0], 0);
    set_never_matcher();
    set_group_matcher(0, 64'h5, 64'h7, 8, 1'b0, 0);
    set_group_matcher(1, 64'h30, 64'h31, 8, 1'b0, 1);
    select[0] = select_group(0);
    select[1] = select_group(1);
    select[2] = select_group(2);
    select[3] = select_group(2);
    set_level(0, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 0);
    command(CMD_COMMIT);
    lock_at_phase(0, 6, 1'b1);
    lock_at_phase(1, 17, 1'b1);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);

    // about 30 commits, to keep the floors clear of random data
    for (int round = 0; round < 24; round++) begin
      logic [63:0] mask = '0;
      int unsigned bound = $urandom_range(1);
      wait_cycles(15 + $urandom_range(30));
      mask[$urandom_range(5)] = 1'b1;
      mask[$urandom_range(5)] = 1'b1;
      mask[$urandom_range(15)] = 1'b1;
      set_group_matcher(0, {$urandom(), $urandom()}, mask, 8 + 8 * $urandom_range(1), $urandom_range(3) == 0, bound);
      select[0] = select_group(round % 3 == 1 ? 1 : 0);
      select[1] = select_group(round % 3 == 2 ? 0 : 1);
      set_level(0, select, (round % 2) ? 16'h0002 : 16'h000E, 1, 0, 0, 0, 0, bound);
      set_trig(1, round[1], 0);
      command(CMD_COMMIT);
      if (round % 4 == 3) command(CMD_COMMIT | CMD_CLEAR_HITS);
    end
    wait_cycles(50);

    foreach (model.commit_log[i]) begin
      foreach (model.completion_log[j]) begin
        if (model.completion_log[j].cycle == model.commit_log[i]) landed++;
      end
    end
    checks++;
    if (commits_on_group_hits < 12 || landed < 8) begin
      fail($sformatf("only %0d commits landed in a cycle with a group hit, %0d with a completion",
                     commits_on_group_hits, landed));
    end
    $display("%0d of %0d commits landed in a cycle with a group hit, %0d with a completion",
             commits_on_group_hits, model.commit_log.size(), landed);
    final_checks(200);
  endtask

  // lane, group and cross-trigger events with four advances in one word
  task automatic test_group_mixed();
    int unsigned sizes[$] = '{2, 3};
    logic [31:0] select[4];
    logic [31:0] group_pattern = $urandom();
    logic [7:0] lane_a = 8'h6D;
    logic [7:0] lane_b = 8'hB3;
    logic [7:0] lane_c = 8'h1E;
    logic [7:0] blocker = 8'h9A;
    int unsigned four = 0;
    int unsigned blocked = 0;
    int unsigned rounds = 16;
    int unsigned steady_four = 0;
    int unsigned waited = 0;
    longint zero[$];
    if (NUM_LANES < 5) sizes[1] = 2;
    group_ranges_of(sizes);
    group_phy(0, 90, 10, 150);
    group_phy(1, 100, 0, 150);
    for (int l = 0; l < 2; l++) phy.lanes[l].keep_tx_index = 1'b1;
    record_seen = 1'b1;
    for (int i = 0; i < NUM_XTRIG; i++) xtrig_density[i] = (i == 0) ? 90 : 20;
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < sizes[0] + sizes[1]; l++) set_lane(l, l[0], 1'b0, 0);
    set_never_matcher();
    set_group_matcher(0, 64'(group_pattern), 64'hFFFF_FFFF, 32, 1'b0, 0);
    set_group_matcher(1, {48'd0, lane_b, blocker}, 64'hFFFF, 16, 1'b0, 0);
    set_group_matcher(2, 64'h3, 64'h3, 8, 1'b1, 1);
    set_matcher(0, 64'(lane_a), 64'hFF, 8, 1'b0);
    set_matcher(4, 64'(lane_b), 64'hFF, 8, 1'b0);
    set_matcher(5, 64'(lane_c), 64'hFF, 8, 1'b0);
    set_matcher(8, 64'h1, 64'h1, 8, 1'b0);
    for (int i = 0; i < NUM_XTRIG; i++) set_xtrig(i, 1'b1, 1'b0, 1'b0);

    // level 0 a group matcher, 1 a lane matcher with an input, 2 a lane matcher
    // unless a group matcher hits, 3 a lane matcher or an input
    select[0] = select_group(0);
    select[1] = select_group(2);
    select[2] = select_lane(never_lane_matcher);
    select[3] = select_lane(never_lane_matcher);
    set_level(0, select, 16'h000A, 1, 0, 0, 0, 0, 0);
    select[0] = select_lane(0);
    select[1] = select_xtrig(0);
    set_level(1, select, 16'h0008, 1, 0, 0, 20, 0, 0);
    select[0] = select_lane(4);
    select[1] = select_group(1);
    set_level(2, select, 16'h0002, 1, 0, 0, 20, 0, 0);
    select[0] = select_lane(5);
    select[1] = select_xtrig(1);
    select[2] = select_lane(8);
    set_level(3, select, 16'h00EE, 1, 0, 0, 300, 0, 1);
    set_seq(3, 1'b1);
    for (int k = 0; k < NUM_TRIG_OUT; k++) set_trig(k, 1'b1, 3 - k);
    command(CMD_COMMIT);
    lock_at_phase(0, 21, 1'b1);
    lock_at_phase(1, 9, 1'b1);
    wait_locked(0, 800);
    wait_locked(1, 800);
    command(CMD_ARM);

    // the second half in steady state on group 0: gaps common to its lanes once neither is a word behind
    for (int round = 0; round < int'(rounds); round++) begin
      longint zero_ui;
      if (round == rounds / 2) begin
        phy.set_domain(0, 2, 0, 90, 0);
        while ((phy.lane_behind[0] || phy.lane_behind[1]) && waited++ < 400) wait_cycles(1);
      end
      wait_cycles(30 + $urandom_range(20));
      // the group pattern ends at byte 0 (lane 0, offset e0), lane hits 8, 16 and 24 UI later
      zero_ui = inject_stream(0, 64'(group_pattern), 4, 0, 0);
      phy.force_range(0, 1, zero_ui + 1, 64'(lane_a), 8);
      phy.force_range(1, 1, zero_ui + 9, 64'(lane_b), 8);
      phy.force_range(0, 1, zero_ui + 9, 64'(round[0] ? blocker : ~blocker), 8);
      phy.force_range(1, 1, zero_ui + 17, 64'(lane_c), 8);
      zero.push_back(zero_ui);
    end
    wait_cycles(60);

    // Level ends on group 0 at e0, e0+8, e0+16 and e0+24 against the pulses of levels 0 to 3 on
    // outputs 3 to 0. Level 3 measures on group 1, which stays on word boundaries, so its offset is
    // the window position of its end on group 0, and it tells lane_c from input 1 at position 31.
    foreach (zero[i]) begin
      longint done[4];
      longint edges[4];
      int unsigned offsets[4];
      int unsigned positions[4];
      longint window_position;
      bit one_cycle;
      for (int level = 0; level < 4; level++) begin
        done[level]  = latency_sampled(0, 2, zero[i] + 8 * longint'(level));
        edges[level] = -1;
        void'(latency_word(1, zero[i] + 8 * longint'(level), positions[level]));
      end
      foreach (seen[j]) begin
        int unsigned level = 3 - seen[j].out;
        if (level == 3) begin
          if (seen[j].out_edge != done[3] + LATENCY) continue;
          edges[3]   = seen[j].out_edge;
          offsets[3] = seen[j].offset;
        end else if (latency_stamp_ui(0, 0, seen[j].timestamp) == zero[i] + 8 * longint'(level)) begin
          edges[level]   = seen[j].out_edge;
          offsets[level] = seen[j].offset;
        end
      end
      one_cycle = done[1] == done[0] && done[2] == done[0] && done[3] == done[0];
      window_position = zero[i] + 24 - latency_stream_start(0, 2, 1, done[3]) + 32;
      checks++;
      if (i >= rounds / 2 && !one_cycle) begin
        fail($sformatf("test: round %0d: the level ends on group 0 completed at edges %0d, %0d, %0d and %0d, the setup wants one",
                       i, done[0], done[1], done[2], done[3]));
      end
      for (int level = 0; level < 3; level++) begin
        checks++;
        if (edges[level] >= 0 && (edges[level] != done[level] + LATENCY || offsets[level] != positions[level])) begin
          fail($sformatf("round %0d: level %0d pulsed at edge %0d with offset %0d, its end at offset %0d completed at edge %0d",
                         i, level, edges[level], offsets[level], positions[level], done[level]));
        end
      end
      if (i % 2 == 0 && one_cycle && edges[0] >= 0 && edges[1] == edges[0] && edges[2] == edges[0] &&
          edges[3] == edges[0] && longint'(offsets[3]) == window_position) begin
        four++;
        if (i >= rounds / 2) steady_four++;
      end
      if (i % 2 == 1 && edges[1] >= 0 && edges[2] < 0) blocked++;
    end
    checks++;
    if (four < 3 || steady_four < 1) begin
      fail($sformatf("only %0d rounds with four advances in one cycle at e0, e0+8, e0+16 and e0+24, %0d of them steady",
                     four, steady_four));
    end
    if (blocked < 3) fail($sformatf("only %0d rounds where the group matcher held level 2", blocked));
    $display("%0d rounds with four advances in one cycle (%0d steady), %0d held at level 2", four, steady_four, blocked);
    check_injections_done(rounds - 1);
    final_checks(4 * 3);
  endtask

  // the 4-lane build: groups of 2, 1 and 1 lanes, then one of 4
  task automatic test_group_lanes4();
    int unsigned sizes[$] = '{2, 1, 1};
    int unsigned wide[$] = '{4};
    int unsigned skews_pair[] = '{10, 140};
    int unsigned skews_one[] = '{60};
    int unsigned skews_last[] = '{250};
    logic [31:0] select[4];
    logic [31:0] patterns[4];
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    phy_group(0, 2, skews_pair, 85, 10, 1600, 20);
    phy_group(2, 1, skews_one, 80, 0, 1640, 20);
    phy_group(3, 1, skews_last, 90, 0, 1680, 20);
    phy.set_domain(0, 4, 0, 85, 10);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < 4; l++) set_lane(l, l[0], l[1], 0);
    set_never_matcher();

    // the highest lane matcher and group matcher indexes exist, the next ones are refused
    apb_transfer(1'b1, 16'(pho_ref_top::REG_LEVEL_BASE + 4), select_lane(4 * NUM_LANES), 4'hF, data, err,
                 setup_edge, done_edge);
    apb_transfer(1'b1, 16'(pho_ref_top::REG_LEVEL_BASE + 8), select_group(NUM_GROUP_MATCHERS), 4'hF, data, err,
                 setup_edge, done_edge);
    apb_transfer(1'b0, 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * 4 * NUM_LANES), '0, 4'h0,
                 data, err, setup_edge, done_edge);

    for (int m = 0; m < 4; m++) patterns[m] = $urandom();
    for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
      int unsigned g = m % 3;
      if (m < 3) set_group_matcher(m, 64'(patterns[m]), 64'hFFFF_FFFF, 32, 1'b0, g);
      else set_group_matcher(m, {$urandom(), $urandom()}, 64'h0301 << (m % 4), 16, m == 5, g);
    end
    set_matcher(12, 64'h15, 64'h1F, 8, 1'b0);
    select[0] = select_group(0);
    select[1] = select_group(1);
    select[2] = select_group(2);
    select[3] = select_lane(12);
    set_level(0, select, 16'hFFFE, 1, 0, 0, 0, 0, 0);
    for (int s = 0; s < 4; s++) select[s] = select_group(3 + s);
    set_level(1, select, 16'hFFFE, 2, 0, 0, 0, 0, 1);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    command(CMD_COMMIT);

    for (int round = 0; round < 8; round++) begin
      for (int g = 0; g < 3; g++) enable_group(g, 1'b0);
      group_ranges_of(sizes);
      for (int g = 0; g < 3; g++) lock_at_phase(g, (5 * round + 11 * g) % 32, 1'b1);
      if (round == 0) command(CMD_ARM);
      for (int g = 0; g < 3; g++) wait_locked(g, 800);
      for (int g = 0; g < 3; g++) check_phase(g, (5 * round + 11 * g) % 32);
      for (int shot = 0; shot < 3; shot++) begin
        for (int m = 0; m < 3; m++) begin
          void'(inject_stream(m, 64'(patterns[m]), 4, $urandom_range(4 * group_ranges[m].count - 1), m));
        end
        wait_cycles(30);
      end
    end
    check_counters("three groups");

    // one group of all four lanes
    for (int g = 0; g < 3; g++) enable_group(g, 1'b0);
    group_ranges_of(wide);
    for (int round = 0; round < 4; round++) begin
      enable_group(0, 1'b0);
      lock_at_phase(0, 7 * round + 2, 1'b1);
      wait_locked(0, 800);
      check_phase(0, 7 * round + 2);
      for (int shot = 0; shot < 3; shot++) begin
        void'(inject_stream(0, 64'(patterns[0]), 4, $urandom_range(15), 0));
        wait_cycles(30);
      end
    end
    check_injections_done(8 * 9 + 12 - 4);
    final_checks(40);
  endtask

  // restart_level above final_level: the levels above advance, and level 7 acts as final
  localparam logic [15:0] RESTART_P0 = 16'hA51C;
  localparam logic [15:0] RESTART_P1 = 16'h3E94;
  localparam logic [15:0] RESTART_P5 = 16'hC2D7;
  localparam logic [15:0] RESTART_P6 = 16'h5B08;

  task automatic restart_inject(input logic [15:0] bits, input int unsigned lane);
    void'(inject(0, lane, 1, 64'(bits), 16, $urandom_range(31)));
    wait_cycles(24);
  endtask

  // levels of the completions from cycle `from` on, in order
  function automatic string levels_since(input longint from);
    string text = "";
    foreach (model.completion_log[i]) begin
      if (model.completion_log[i].cycle >= from) text = {text, $sformatf("%0d", model.completion_log[i].level)};
    end
    return text;
  endfunction

  task automatic test_restart_above_final();
    int unsigned sizes[$] = '{2};
    logic [31:0] select[4];
    logic [31:0] group_pattern = $urandom();
    longint start;
    string seen_levels;
    group_ranges_of(sizes);
    group_phy(0, 90, 10, 150);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < 2; l++) set_lane(l, 1'b0, l[0], 0);
    set_never_matcher();
    set_matcher(0, 64'(RESTART_P0), 64'hFFFF, 16, 1'b0);
    set_matcher(1, 64'(RESTART_P1), 64'hFFFF, 16, 1'b0);
    set_matcher(4, 64'(RESTART_P5), 64'hFFFF, 16, 1'b0);
    set_matcher(5, 64'(RESTART_P6), 64'hFFFF, 16, 1'b0);
    set_group_matcher(0, 64'(group_pattern), 64'hFFFF_FFFF, 32, 1'b0, 0);
    for (int s = 0; s < 4; s++) select[s] = select_lane(never_lane_matcher);
    select[0] = select_lane(0);
    set_level(0, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    select[0] = select_lane(1);
    set_level(1, select, 16'h0002, 1, 0, 20, 0, 5, 0);
    select[0] = select_lane(4);
    set_level(5, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    select[0] = select_lane(5);
    set_level(6, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    select[0] = select_group(0);
    set_level(7, select, 16'h0002, 1, 0, 0, 0, 0, 0);
    set_seq(1, 1'b0);
    set_trig(0, 1'b1, 7);
    set_trig(1, 1'b1, 5);
    set_trig(2, 1'b1, 1);
    set_trig(3, 1'b1, 6);
    command(CMD_COMMIT);
    lock_at_phase(0, 19, 1'b1);
    wait_locked(0, 800);
    command(CMD_ARM);

    // single-shot: level 1 passes its maximum and restarts at level 5, above the final level
    start = edge_count;
    restart_inject(RESTART_P0, 0);
    restart_inject(RESTART_P5, 1);
    restart_inject(RESTART_P6, 1);
    void'(inject_stream(0, 64'(group_pattern), 4, $urandom_range(7), 0));
    wait_cycles(30);
    restart_inject(RESTART_P0, 0);
    seen_levels = levels_since(start);
    checks++;
    if (seen_levels != "0567" || !model.seq.stopped) begin
      fail($sformatf("model: single-shot levels %s stopped %0b, expected 0567 and stopped", seen_levels,
                     model.seq.stopped));
    end
    check_counters("single-shot");

    // continuous: the final level restarts at 5 and level 7 restarts at 0
    set_seq(1, 1'b1);
    select[0] = select_lane(1);
    set_level(1, select, 16'h0002, 1, 0, 0, 0, 5, 0);
    command(CMD_COMMIT | CMD_REARM);
    start = edge_count;
    for (int round = 0; round < 3; round++) begin
      restart_inject(RESTART_P0, 0);
      restart_inject(RESTART_P1, 0);
      restart_inject(RESTART_P5, 1);
      restart_inject(RESTART_P6, 1);
      void'(inject_stream(0, 64'(group_pattern), 4, $urandom_range(7), 0));
      wait_cycles(30);
    end
    seen_levels = levels_since(start);
    checks++;
    if (seen_levels != "015670156701567" || model.seq.stopped) begin
      fail($sformatf("model: continuous levels %s stopped %0b, expected 015670156701567", seen_levels,
                     model.seq.stopped));
    end
    check_injections_done(4);
    final_checks(12);
  endtask

  task automatic run_test(input string name);
    int unsigned sizes_small[$] = '{1, 2, 3, 5};
    int unsigned sizes_wide[$] = '{8, 5, 2, 1};
    int unsigned sizes_whole[$] = '{NUM_LANES};
    never_lane_matcher = NEVER;
    if (NUM_LANES < 16) begin
      sizes_small = '{1, 1, 1, 1};
      sizes_wide  = '{3, 1};
    end
    case (name)
      "smoke": test_smoke();
      "skew_limit": test_skew_limit();
      "skew_beyond_limit": test_skew_beyond_limit();
      "four_advances": test_four_advances();
      "commit_trigger": test_commit_trigger();
      "bit_slip": test_bit_slip();
      "stopped_lane": test_stopped_lane();
      "marker_phases": test_marker_phases();
      "timebase_slip": test_timebase_slip();
      "reset_traffic": test_reset_traffic();
      "first_window": test_first_window();
      "arm_timestamp": test_arm_timestamp();
      "random": test_random();
      "group_phases_small": test_group_phases(sizes_small, 32);
      "group_phases_wide": test_group_phases(sizes_wide, 32);
      "group_phases_whole": test_group_phases(sizes_whole, 32);
      "group_windows": test_group_windows();
      "group_bytes": test_group_bytes();
      "group_commit": test_group_commit();
      "group_mixed": test_group_mixed();
      "group_lanes4": test_group_lanes4();
      "restart_above_final": test_restart_above_final();
      default: begin
        bit found;
        run_dict_test(name, found);
        if (!found) run_capture_test(name, found);
        if (!found) run_plan_test(name, found);
        if (!found) run_cover_test(name, found);
        if (!found) run_regress_test(name, found);
        if (!found) run_status_test(name, found);
        if (!found) run_relock_test(name, found);
        if (!found) run_chain_test(name, found);
        if (!found) run_prbs_test(name, found);
        if (!found) run_segment_test(name, found);
        if (!found) run_xlink_test(name, found);
        if (!found) run_latency_test(name, found);
        if (!found) run_frontier_dict_test(name, found);
        if (!found) run_frontier_commit_test(name, found);
        if (!found) run_frontier_realign_test(name, found);
        if (!found) run_frontier_arm_test(name, found);
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
