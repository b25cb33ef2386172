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
  // one PHY domain of all lanes, each group hit by its own group matchers
  task automatic test_group_sizes();
    int unsigned larger[7] = '{9, 10, 11, 12, 13, 14, 15};
    int unsigned skews[] = new[NUM_LANES];
    int unsigned injected = 0;
    logic [31:0] patterns[NUM_GROUP_MATCHERS];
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
    final_checks(2 * $size(larger));
  endtask

  task automatic run_cover_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "group_sizes": test_group_sizes();
      default: found = 1'b0;
    endcase
  endtask
