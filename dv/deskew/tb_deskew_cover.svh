  // a held group whose fullest lanes drop words while another lane is stopped, in a gap domain,
  // so that some drops meet a cycle without a valid word; words are checked against the words
  // each lane keeps
  task automatic test_drop_gap();
    bit [63:0] marker[GROUPS];
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 8; l++) begin
      phy.lanes[l].skew_ui = (l % 4 == 1) ? 0 : 160 + $urandom_range(96);
    end
    phy_group(0, 4, marker[0], 64, 20, 70, 0);
    phy_group(4, 4, marker[1], 64, 20, 55, 0);
    apply_reset(4);
    run(3);
    enable_group(0, make_group(0, 4, marker[0], 64, 0, 1'b0));
    enable_group(1, make_group(4, 4, marker[1], 64, 0, 1'b0));
    run_until_locked(0, 1000);
    run_until_locked(1, 1000);
    run(50);

    for (int g = 0; g < 2; g++) begin
      int unsigned stopped_lane = model.ref_lane[g];
      int unsigned dropped_last[LANES];
      bit dropped_before[LANES];
      int drops_before = drop_total[g];
      int drop_then_gap = 0;
      drop_check[g] = 1'b1;
      overflow_expected[g] = 1'b1;
      loose[g] = 1'b1;
      loose_start[g] = cycle;
      loose_loss_seen[g] = -1;
      loose_lost_seen[g] = -1;
      slipped[g] = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        dropped_last[l] = model.dropped_count[l];
        dropped_before[l] = 1'b0;
      end
      phy.lanes[stopped_lane].stopped = 1'b1;

      // count the drops of one evaluated cycle that the next one follows without a word
      for (int c = 0; c < 80; c++) begin
        step();
        for (int l = 0; l < LANES; l++) begin
          if (!model.in_group(g, l)) continue;
          if (dropped_before[l] && !model.lane_valid[l]) drop_then_gap++;
          dropped_before[l] = model.dropped_count[l] != dropped_last[l];
          dropped_last[l] = model.dropped_count[l];
        end
      end
      phy.lanes[stopped_lane].stopped = 1'b0;
      run(200);
      check(drop_total[g] > drops_before && drop_then_gap > 0,
            $sformatf("stimulus: group %0d dropped %0d words, %0d of them before a gap", g,
                      drop_total[g] - drops_before, drop_then_gap));
      $display("%s: group %0d dropped %0d words, %0d of them before a gap", test_name, g,
               drop_total[g] - drops_before, drop_then_gap);

      realign[g] = 1'b1;
      overflow_expected[g] = 1'b0;
      loose[g] = 1'b0;
      loose_end[g] = cycle;
      loose_skew_end[g] = -1;
      run_until_locked(g, 1000);
      run(100);
    end
  endtask

  // groups enabled in one cycle: a range that overlaps a lower group enabled in the same cycle
  // is refused, and one that does not is granted
  task automatic test_enable_pair();
    bit [63:0] marker[GROUPS];
    int unsigned refused_before[GROUPS];
    for (int g = 0; g < GROUPS; g++) marker[g] = random_marker();
    for (int l = 0; l < 16; l++) phy.lanes[l].skew_ui = $urandom_range(200);
    phy_group(0, 8, marker[0], 64, 20, 100, 0);
    phy_group(8, 8, marker[2], 64, 24, 100, 0);
    apply_reset(4);
    run(3);

    // groups 0 and 1 overlap on lanes 4 to 7, groups 2 and 3 do not touch
    foreach (refused_before[g]) refused_before[g] = model.refused_count[g];
    enable_group(0, make_group(0, 8, marker[0], 64, 20, 1'b1));
    enable_group(1, make_group(4, 8, marker[0], 64, 20, 1'b1));
    enable_group(2, make_group(8, 4, marker[2], 64, 24, 1'b1));
    enable_group(3, make_group(12, 4, marker[2], 64, 24, 1'b1));
    run_until_locked(0, 1000);
    run_until_locked(2, 1000);
    run_until_locked(3, 1000);
    check(model.state[1] == ALIGN_DISABLED && model.refused_count[1] == refused_before[1] + 1 &&
          model.refused_count[0] == refused_before[0] && model.refused_count[2] == refused_before[2] &&
          model.refused_count[3] == refused_before[3],
          $sformatf("stimulus: group 1 %s after %0d refusals", model.state[1].name(),
                    model.refused_count[1] - refused_before[1]));
    run(100);

    // the same pair the other way round: the lower group takes the range, the upper is refused
    for (int g = 0; g < GROUPS; g++) disable_group(g);
    run(4);
    foreach (refused_before[g]) refused_before[g] = model.refused_count[g];
    enable_group(2, make_group(4, 4, marker[0], 64, 20, 1'b1));
    enable_group(3, make_group(0, 6, marker[0], 64, 20, 1'b1));
    run_until_locked(2, 1000);
    check(model.state[3] == ALIGN_DISABLED && model.refused_count[3] == refused_before[3] + 1 &&
          model.refused_count[2] == refused_before[2],
          $sformatf("stimulus: group 3 %s after %0d refusals", model.state[3].name(),
                    model.refused_count[3] - refused_before[3]));
    run(100);
  endtask

  // a 4-lane instance, in which the lanes outside every group point to group 0 while group 0
  // holds a first lane past the last lane: group 1 aligns lanes 0 and 1, group 0's enable is
  // refused, and group 0 then aligns lanes 2 and 3
  task automatic test_lanes4_outside();
    bit [63:0] marker = random_marker();
    int unsigned refused_before;
    if (LANES != 4) $fatal(1, "%s: needs the 4-lane instance, not %0d lanes", test_name, LANES);
    for (int l = 0; l < 4; l++) phy.lanes[l].skew_ui = $urandom_range(200);
    phy_group(0, 4, marker, 64, 20, 90, 0);

    // lanes past the last one sample no word, so a group whose first lane is one of them
    // counts no UI while it is disabled
    for (int l = LANES; l < MAX_LANES; l++) phy.lanes[l].stopped = 1'b1;
    apply_reset(4);
    group_cfg[0] = make_group(12, 4, marker, 64, 20, 1'b1);
    group_cfg[2] = make_group(6, 2, marker, 64, 20, 1'b1);
    group_cfg[3] = make_group(15, 1, marker, 64, 20, 1'b1);
    run(3);
    enable_group(1, make_group(0, 2, marker, 64, 20, 1'b1));
    run_until_locked(1, 1000);
    run(200);

    refused_before = model.refused_count[0];
    enable_group(0, group_cfg[0]);
    run(20);
    check(model.state[0] == ALIGN_DISABLED && model.refused_count[0] == refused_before + 1,
          $sformatf("stimulus: group 0 with first lane 12 %s after %0d refusals",
                    model.state[0].name(), model.refused_count[0] - refused_before));
    disable_group(0);
    run(2);
    enable_group(0, make_group(2, 2, marker, 64, 20, 1'b1));
    run_until_locked(0, 1000);
    run(200);
    check(model.lock_count[0] == 1 && model.lock_count[1] == 1 && model.loss_count[1] == 0,
          $sformatf("stimulus: locks %0d and %0d, %0d losses of group 1", model.lock_count[0],
                    model.lock_count[1], model.loss_count[1]));
  endtask

  // a lane that carries only a PRBS sequence, alone in a group with marker mask 0 and period 0
  // every offset matches, so the first valid word in SEARCH hits at end offset 0 and the group
  // locks after the settle interval, at byte phase (1 - length) mod 32 of the clamped length
  localparam int unsigned prbs_lane = 6;
  localparam int unsigned prbs_lock_edges = 19;

  task automatic test_prbs_only();
    bit [63:0] marker = random_marker();
    int unsigned lengths[6] = '{0, 8, 32, 33, 64, 100};
    pho_group_cfg_t c;
    for (int l = 0; l < 4; l++) phy.lanes[l].skew_ui = $urandom_range(200);
    phy_group(0, 4, marker, 64, 20, 92, 8);
    phy.set_domain(prbs_lane, 1, prbs_lane, 100, 0);
    apply_reset(4);
    run(5);
    enable_group(0, make_group(0, 4, marker, 64, 20, 1'b1));

    foreach (lengths[i]) begin
      longint enable_edge;
      longint locked_edge = -1;
      longint first_edge = -1;
      int unsigned length = (lengths[i] < PATTERN_MIN_LEN) ? PATTERN_MIN_LEN :
          (lengths[i] > PATTERN_W) ? PATTERN_W : lengths[i];
      int unsigned phase = (65 - length) % 32;
      c = make_group(prbs_lane, 1, random_marker(), 64, 0, 1'b1);
      c.marker_len  = lengths[i];
      c.marker_mask = '0;
      group_cfg[1] = c;
      run(3);
      enable_group(1, c);
      enable_edge = cycle + 1;
      for (int n = 0; n < 3 * prbs_lock_edges; n++) begin
        step();
        if (locked_edge < 0 && align_s3[1].state == ALIGN_LOCKED) begin
          locked_edge = cycle;
          check(align_s3[1].byte_phase == phase && align_s3[1].ref_lane == prbs_lane,
                $sformatf("length %0d: locked at byte phase %0d reference lane %0d, expected %0d and %0d",
                          lengths[i], align_s3[1].byte_phase, align_s3[1].ref_lane, phase, prbs_lane));
        end
        if (first_edge < 0 && align_s3[1].first_word) first_edge = cycle;
      end
      $display("%s: marker length %0d locked %0d edges after the enable, first word %0d, phase %0d",
               test_name, lengths[i], locked_edge - enable_edge, first_edge - enable_edge,
               align_s3[1].byte_phase);
      check(locked_edge - enable_edge == prbs_lock_edges && first_edge == locked_edge,
            $sformatf("length %0d: LOCKED %0d and first word %0d edges after the enable, expected %0d",
                      lengths[i], locked_edge - enable_edge, first_edge - enable_edge, prbs_lock_edges));
      run(40);
      disable_group(1);
      run(3);
    end

    // with valid gaps the group waits for the lane's next word, and a down lane relocks
    lane_cfg[prbs_lane].down_limit = 12;
    phy.set_domain(prbs_lane, 1, prbs_lane, 60, 10);
    c.marker_len = 64;
    enable_group(1, c);
    run_until_locked(1, 200);
    run(100);
    phy.lanes[prbs_lane].stopped = 1'b1;
    run(40);
    phy.lanes[prbs_lane].stopped = 1'b0;
    run_until_locked(1, 200);
    run(100);
    check(model.lock_count[1] >= 8 && model.loss_count[1] >= 1 && model.lock_count[0] >= 1,
          $sformatf("stimulus: PRBS group locked %0d times with %0d losses", model.lock_count[1],
                    model.loss_count[1]));
  endtask
