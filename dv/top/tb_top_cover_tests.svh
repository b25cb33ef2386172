  // group status against the model, within the read window
  task automatic check_group_status(input int unsigned g, input string when);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h18), data,
             setup_edge, done_edge);
    for (longint c = setup_edge - 16; c <= done_edge; c++) begin
      pho_align_state_e state;
      int unsigned ref_lane;
      int unsigned phase;
      model.status_at(g, c, state, ref_lane, phase);
      if (data[1:0] == state && (state != ALIGN_LOCKED ||
                                 (data[12:8] == phase && data[19:16] == ref_lane))) found = 1'b1;
    end
    checks++;
    if (!found) begin
      fail($sformatf("%s: group %0d status reads state %0d phase %0d reference lane %0d, model %0s",
                     when, g, data[1:0], data[12:8], data[19:16], model.align.state[g].name()));
    end
  endtask

  // every group size from 1 to 16 that the other tests leave out, two groups at a time over
  // one PHY domain of all lanes, each group hit by its own group matchers (every split into
  // two groups in a build of fewer lanes)
  task automatic test_group_sizes();
    int unsigned larger[$];
    int unsigned skews[] = new[NUM_LANES];
    int unsigned injected = 0;
    logic [31:0] patterns[NUM_GROUP_MATCHERS];
    for (int unsigned size = (NUM_LANES >= 16) ? 9 : 1; size < NUM_LANES; size++) larger.push_back(size);
    foreach (skews[l]) skews[l] = $urandom_range(60);
    phy_group(0, NUM_LANES, skews, 85, 10, 1600, 20);
    apply_reset(4);
    group_counters = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) set_lane(l, l[0], l[1], 0);
    set_never_matcher();
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);

    foreach (larger[round]) begin
      int unsigned sizes[$] = '{larger[round], NUM_LANES - larger[round]};
      int unsigned groups = sizes.size();
      for (int g = 0; g < NUM_GROUPS; g++) enable_group(g, 1'b0);
      group_ranges_of(sizes);

      // even matchers take a 32-bit pattern of their group, odd ones a sparse byte
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        int unsigned g = (m / 2) % groups;
        patterns[m] = $urandom();
        if (m % 2 == 0) begin
          set_group_matcher(m, 64'(patterns[m]), 64'hFFFF_FFFF, 32, 1'b0, g);
        end else begin
          set_group_matcher(m, {$urandom(), $urandom()}, 64'h81, 8, 1'b0, g);
        end
      end
      for (int g = 0; g < int'(groups); g++) lock_at_phase(g, $urandom_range(31), 1'b1);
      group_levels(1'b0, round % groups);
      if (round == 0) command(CMD_COMMIT | CMD_ARM);
      else command(CMD_COMMIT);
      for (int g = 0; g < int'(groups); g++) wait_locked(g, 800);
      for (int g = 0; g < int'(groups); g++) begin
        checks++;
        if (model.align.cfg[g].lane_count != sizes[g]) begin
          fail($sformatf("test: group %0d set to %0d lanes, wanted %0d", g, model.align.cfg[g].lane_count,
                         sizes[g]));
        end
        check_group_status(g, $sformatf("partition %0d", round));
      end

      for (int shot = 0; shot < 2; shot++) begin
        wait_cycles(8);
        for (int m = 0; m < NUM_GROUP_MATCHERS; m += 2) begin
          int unsigned g = (m / 2) % groups;
          void'(inject_stream(g, 64'(patterns[m]), 4, $urandom_range(4 * group_ranges[g].count - 1), m,
                              160 + 96 * (m / 2)));
          injected++;
        end
        wait_cycles(30);
      end
      check_counters($sformatf("partition %0d", round));
    end
    check_injections_done(injected - 4);
    final_checks(2 * larger.size());
  endtask

  // inserts placed after exactly 1 and exactly 32 moves, each path worked out from its slots
  task automatic test_dict_moves();
    bit          used[256];
    logic [7:0]  c0;
    logic [7:0]  c1;
    logic [7:0]  c2;
    logic [63:0] first;
    logic [63:0] second;
    logic [63:0] fresh;
    logic [7:0]  chain[$];
    logic [63:0] entries[$];
    dict_start(2, 90, 10, 0, dict_positions(3, 7, 5, 1), '0, '0);
    for (int i = 0; i < 256; i++) used[i] = 1'b0;

    // first takes (0, c0) with (1, c1) free, second finds (0, c0) taken and takes (1, c2),
    // so the new entry on c0 and c2 moves first to (1, c1), one move (32-bit table)
    c0 = dict_fresh_index(used);
    c1 = dict_fresh_index(used);
    c2 = dict_fresh_index(used);
    first = dict_pattern_at(1, c0, c1);
    second = dict_pattern_at(1, c0, c2);
    do fresh = dict_pattern_at(1, c0, c2); while (fresh == second);
    dict_run(pho_ref_dict::OP_INSERT, 1, first, 11'h101);
    dict_expect_result("first entry", pho_ref_dict::RESULT_DONE, 0);
    dict_run(pho_ref_dict::OP_INSERT, 1, second, 11'h102);
    dict_expect_result("second entry", pho_ref_dict::RESULT_DONE, 0);
    dict_run(pho_ref_dict::OP_INSERT, 1, fresh, 11'h103);
    dict_expect_result("insert of one move", pho_ref_dict::RESULT_DONE, 1);
    dict_run(pho_ref_dict::OP_INSERT, 1, first, 11'h7EE);
    dict_expect_result("moved entry", pho_ref_dict::RESULT_PRESENT, 0);
    dict_run(pho_ref_dict::OP_INSERT, 1, second, 11'h7EE);
    dict_expect_result("second entry again", pho_ref_dict::RESULT_PRESENT, 0);
    dict_run(pho_ref_dict::OP_DELETE, 1, fresh, 11'h0);
    dict_expect_result("delete of the new entry", pho_ref_dict::RESULT_DONE, 0);

    // 32 entries on S_0 to S_31 of a chain (48-bit table); the last one sits in half 1 only
    // because a blocker held its half-0 slot S_32 while it was inserted, and the blocker
    // is then deleted, so that S_32 is free
    for (int i = 0; i < 256; i++) used[i] = 1'b0;
    for (int k = 0; k < 33; k++) chain.push_back(dict_fresh_index(used));
    first = dict_pattern_at(2, chain[32], dict_fresh_index(used));
    dict_run(pho_ref_dict::OP_INSERT, 2, first, 11'h2FE);
    dict_expect_result("blocker", pho_ref_dict::RESULT_DONE, 0);
    dict_build_chain(2, 0, chain, 11'h200, entries);
    dict_run(pho_ref_dict::OP_DELETE, 2, first, 11'h0);
    dict_expect_result("delete of the blocker", pho_ref_dict::RESULT_DONE, 0);
    do fresh = dict_pattern_at(2, chain[0], chain[1]); while (fresh == entries[0]);
    dict_run(pho_ref_dict::OP_INSERT, 2, fresh, 11'h2FF);
    dict_expect_result("insert of 32 moves", pho_ref_dict::RESULT_DONE, 32);
    foreach (entries[i]) begin
      dict_run(pho_ref_dict::OP_INSERT, 2, entries[i], 11'h7EE);
      dict_expect_result("insert of a moved entry", pho_ref_dict::RESULT_PRESENT, 0);
    end
    dict_run(pho_ref_dict::OP_INSERT, 2, fresh, 11'h7EE);
    dict_expect_result("insert of the placed entry", pho_ref_dict::RESULT_PRESENT, 0);
    dict_end(0);
  endtask

  task automatic run_cover_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "group_sizes": test_group_sizes();
      "dict_moves": test_dict_moves();
      default: found = 1'b0;
    endcase
  endtask
