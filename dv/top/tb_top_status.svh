  // STATUS.level around a single-shot stop and the disarm that follows it

  // STATUS read against the model over the cycles the read can reflect, after checking that the
  // model is in the state the step needs; a negative want_level takes the model's level as it is
  task automatic status_level_check(input string what, input bit want_armed, input bit want_stopped,
                                    input int want_level);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    bit found = 1'b0;
    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (model.seq.armed != want_armed || model.seq.stopped != want_stopped ||
        (want_level >= 0 && model.level_at(done_edge) != want_level)) begin
      fail($sformatf("model: %s: armed %0b stopped %0b level %0d, the step needs %0b %0b %0d", what,
                     model.seq.armed, model.seq.stopped, model.level_at(done_edge), want_armed,
                     want_stopped, want_level));
    end
    for (longint c = setup_edge - 24; c <= done_edge; c++) if (model.level_at(c) == data[10:8]) found = 1'b1;
    checks++;
    if (data[0] !== want_armed || data[1] !== (want_armed && want_stopped) || !found) begin
      fail($sformatf("%s: status reads armed %0b stopped %0b level %0d, model armed %0b stopped %0b level %0d",
                     what, data[0], data[1], data[10:8], model.seq.armed, model.seq.stopped,
                     model.level_at(done_edge)));
    end
    $display("%0d: %s: status armed %0b stopped %0b level %0d", edge_count, what, data[0], data[1], data[10:8]);
  endtask

  // levels 0 to 3 on events at every offset; a level with a minimum of 40 UI completes a word
  // after the level before it
  task automatic status_levels(input bit [3:0] late);
    logic [31:0] select[4];
    select[0] = select_lane(0);
    select[1] = select_lane(1);
    select[2] = select_lane(NEVER);
    select[3] = select_lane(NEVER);
    for (int level = 0; level < 4; level++) set_level(level, select, 16'h000E, 1, late[level] ? 40 : 0, 0, 0, 5, 0);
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

  // Each round stops at level 3 from a trigger word that began at level 0, 1 or 3. The status is
  // read while stopped, through a commit while stopped, after the disarm, after a commit while
  // disarmed and after a rearm, which is ignored while disarmed.
  task automatic test_status_disarm_level();
    int unsigned skews[] = '{0, 40};
    bit [3:0] late[3] = '{4'b0000, 4'b0010, 4'b1110};
    int unsigned began[3] = '{0, 1, 3};
    phy_group(0, 2, skews, 100, 0, 1600, 24);
    apply_reset(4);
    set_lane(0, 1'b0, 1'b0, 0);
    set_lane(1, 1'b0, 1'b0, 0);
    set_group(0, 0, 2, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(0, 64'h80, 64'h80, 8, 1'b0);
    set_matcher(1, 64'h00, 64'h80, 8, 1'b0);
    set_seq(3, 1'b0);
    set_trig(0, 1'b1, 3);

    foreach (late[round]) begin
      string what;
      longint cycle;
      int unsigned first_level;
      int unsigned completed;
      status_levels(late[round]);
      command(CMD_COMMIT);
      if (round == 0) wait_locked(0, 600);
      wait_cycles(40);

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

      // the register map does not say which level a disarmed sequencer shows, so the model's is taken
      command(CMD_DISARM);
      wait_cycles(40);
      status_level_check({what, ", disarmed"}, 1'b0, 1'b0, -1);
      command(CMD_COMMIT);
      wait_cycles(40);
      status_level_check({what, ", commit while disarmed"}, 1'b0, 1'b0, -1);
      command(CMD_REARM);
      wait_cycles(40);
      status_level_check({what, ", rearm while disarmed"}, 1'b0, 1'b0, -1);
    end
    final_checks(3);
  endtask

  task automatic run_status_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "status_disarm_level": test_status_disarm_level();
      default: found = 1'b0;
    endcase
  endtask
