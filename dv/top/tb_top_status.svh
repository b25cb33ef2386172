  // STATUS.level after reset and around the disarm of a stopped or running sequencer

  // STATUS read against the model over the cycles the read can reflect, after checking that the
  // model holds the state the step needs over all of them
  task automatic status_level_check(input string what, input bit want_armed, input bit want_stopped,
                                    input int unsigned want_level);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit steady = 1'b1;
    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    for (longint c = setup_edge - 24; c <= done_edge; c++) if (model.level_at(c) != want_level) steady = 1'b0;
    checks++;
    if (model.seq.armed != want_armed || model.seq.stopped != want_stopped || !steady) begin
      fail($sformatf("model: %s: armed %0b stopped %0b level %0d, the step needs %0b %0b %0d", what,
                     model.seq.armed, model.seq.stopped, model.level_at(done_edge), want_armed,
                     want_stopped, want_level));
    end
    checks++;
    if (data[0] !== want_armed || data[1] !== (want_armed && want_stopped) ||
        data[10:8] !== 3'(model.level_at(done_edge))) begin
      fail($sformatf("%s: status reads armed %0b stopped %0b level %0d, model armed %0b stopped %0b level %0d",
                     what, data[0], data[1], data[10:8], model.seq.armed, model.seq.stopped,
                     model.level_at(done_edge)));
    end
    $display("%0d: %s: status armed %0b stopped %0b level %0d", edge_count, what, data[0], data[1], data[10:8]);
  endtask

  // levels 0 to 3 on events at every offset; a level with a minimum of 40 UI completes a word
  // after the level before it, and the level given as stall never completes
  task automatic status_levels(input bit [3:0] late, input int unsigned stall);
    logic [31:0] select[4];
    logic [31:0] never[4];
    select[0] = select_lane(0);
    select[1] = select_lane(1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    foreach (never[s]) never[s] = select_lane(NEVER);
    for (int level = 0; level < 4; level++) begin
      if (level == stall) set_level(level, never, 16'h000E, 1, 0, 0, 0, 5, 0);
      else set_level(level, select, 16'h000E, 1, late[level] ? 40 : 0, 0, 0, 5, 0);
    end
  endtask

  // the levels of the model's last trigger word, and the level that began it
  function automatic void status_trigger_word(output longint cycle, output int unsigned first_level,
                                              output int unsigned completed);
    cycle       = -1;
    first_level = 0;
    completed   = 0;
    if (model.completion_log.size() == 0) return;
    cycle = model.completion_log[$].cycle;
    foreach (model.completion_log[i]) begin
      if (model.completion_log[i].cycle != cycle) continue;
      if (completed == 0) first_level = model.completion_log[i].level;
      completed++;
    end
  endfunction

  // the reads that follow a disarm: a commit and a rearm while disarmed change nothing
  task automatic status_disarmed(input string what);
    command(CMD_DISARM);
    wait_cycles(40);
    status_level_check({what, ", disarmed"}, 1'b0, 1'b0, 0);
    command(CMD_COMMIT);
    wait_cycles(40);
    status_level_check({what, ", commit while disarmed"}, 1'b0, 1'b0, 0);
    command(CMD_REARM);
    wait_cycles(40);
    status_level_check({what, ", rearm while disarmed"}, 1'b0, 1'b0, 0);
  endtask

  // two lanes of group 0 with events at every offset, read once after reset
  task automatic status_setup();
    int unsigned skews[] = '{0, 40};
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    apply_reset(4);
    wait_cycles(8);
    status_level_check("after reset", 1'b0, 1'b0, 0);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h80, 64'h80, 8, 1'b0);
    set_matcher(1, 64'h00, 64'h80, 8, 1'b0);
    set_seq(3, 1'b0);
    set_trig(0, 1'b1, 3);
  endtask

  // Each round stops at level 3 from a trigger word that began at level 0, 1 or 3. The status is
  // read before the first arm with the group locked, then while stopped, through a commit while
  // stopped, after the disarm, after a commit while disarmed and after a rearm, which is ignored
  // while disarmed.
  task automatic test_status_disarm_level();
    bit [3:0] late[3] = '{4'b0000, 4'b0010, 4'b1110};
    int unsigned began[3] = '{0, 1, 3};
    status_setup();

    foreach (late[round]) begin
      string what;
      longint cycle;
      int unsigned first_level;
      int unsigned completed;
      status_levels(late[round], 4);
      command(CMD_COMMIT);
      if (round == 0) wait_locked(0, 600);
      wait_cycles(40);
      if (round == 0) status_level_check("locked, before the first arm", 1'b0, 1'b0, 0);

      command(CMD_ARM);
      wait_cycles(60);
      status_trigger_word(cycle, first_level, completed);
      what = $sformatf("trigger word from level %0d", began[round]);
      checks++;
      if (first_level != began[round] || first_level + completed != 4) begin
        fail($sformatf("model: %s: the last trigger word completed %0d levels from level %0d", what,
                       completed, first_level));
      end
      status_level_check({what, ", stopped"}, 1'b1, 1'b1, 3);
      command(CMD_COMMIT);
      wait_cycles(40);
      status_level_check({what, ", commit while stopped"}, 1'b1, 1'b1, 3);
      status_disarmed(what);
    end
    final_checks(3);
  endtask

  // Each round runs at level 1, 2 or 3, whose selectors are never true, and is read while running,
  // after the disarm, after a commit while disarmed and after a rearm. Output 1 fires on level 0,
  // so every arm must enter level 0.
  task automatic test_status_disarm_running();
    int unsigned stalls[3] = '{1, 2, 3};
    status_setup();
    set_trig(1, 1'b1, 0);

    foreach (stalls[round]) begin
      string what = $sformatf("running at level %0d", stalls[round]);
      int unsigned logged = model.completion_log.size();
      status_levels(4'b0000, stalls[round]);
      command(CMD_COMMIT);
      if (round == 0) wait_locked(0, 600);
      wait_cycles(40);
      if (round == 0) status_level_check("locked, before the first arm", 1'b0, 1'b0, 0);

      command(CMD_ARM);
      wait_cycles(60);
      checks++;
      if (model.completion_log.size() != logged + stalls[round]) begin
        fail($sformatf("model: %s: %0d levels completed after the arm", what,
                       model.completion_log.size() - logged));
      end
      status_level_check(what, 1'b1, 1'b0, stalls[round]);
      status_disarmed(what);
    end
    final_checks(3);
  endtask

  task automatic run_status_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "status_disarm_level": test_status_disarm_level();
      "status_disarm_running": test_status_disarm_running();
      default: found = 1'b0;
    endcase
  endtask
