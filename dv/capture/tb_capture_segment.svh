  localparam int unsigned SEGMENT_COUNTS[6] = '{1, 2, 4, 8, 16, 32};
  localparam int unsigned DECISION_LAG = 16;

  function automatic int unsigned segment_span(int unsigned count);
    return CAPTURE_ENTRIES / count;
  endfunction

  function automatic longint random_base();
    return {$urandom, $urandom} & ((64'd1 << ADDR_W) - 1) & ~64'hFF;
  endfunction

  // an arm of S segments of depth D; a rearm stands in for it while it still acts as an arm
  task automatic arm_segments(int unsigned count, int unsigned depth, longint base, bit enable = 1'b1,
                              bit trigger = 1'b0);
    segment_mode = 1'b1;
    trigger_now = trigger;
    cfg = '0;
    cfg.enable = enable;
    cfg.segment_shift = SEGMENT_SHIFT_W'($clog2(count));
    cfg.pretrigger_depth = CAPTURE_IDX_W'(depth);
    cfg.dma_base = HOST_ADDR_W'(base);
    if (armed && !segmented && $urandom_range(1)) rearm_now = 1'b1;
    else arm_now = 1'b1;
    step();
  endtask

  // the register file spaces commands, so a command of the next cycle must keep that spacing
  function automatic bit command_allowed();
    return edge_count + 1 >= last_command + COMMAND_SPACING;
  endfunction

  // the next step() takes reference cycle edge_count + 1
  task automatic run_until(longint cycle);
    while (edge_count + 1 < cycle) step();
  endtask

  task automatic trigger_at(longint cycle);
    run_until(cycle);
    trigger_now = 1'b1;
    step();
    check(edge_count == cycle, $sformatf("test: trigger of cycle %0d went to cycle %0d", cycle, edge_count));
  endtask

  // a trigger whose entry has `ahead` entries of the current segment before it
  task automatic trigger_after(int unsigned ahead);
    int unsigned segment;
    segment = capture_model.segment;
    while (capture_model.state == CAPTURE_RUNNING && capture_model.segment == segment &&
           capture_model.segment_written < ahead) begin
      step();
    end
    check(capture_model.state == CAPTURE_RUNNING && capture_model.segment == segment &&
              capture_model.segment_written == ahead, $sformatf(
          "test: segment %0d has %0d entries, a trigger after %0d wanted", segment,
          capture_model.segment_written, ahead));
    trigger_now = 1'b1;
    step();
  endtask

  task automatic wait_segment_end();
    int unsigned ended;
    ended = capture_model.rows.size();
    while (capture_model.state == CAPTURE_RUNNING && capture_model.rows.size() == ended) step();
  endtask

  // the last entry of the current segment, known once its trigger entry is written with
  // every later cycle carrying an entry
  function automatic longint segment_last_cycle();
    return capture_model.trigger_entry_cycle + capture_model.span - capture_model.active_depth - 1;
  endfunction

  task automatic expect_rows(int unsigned rows, string what);
    check(capture_model.rows.size() == rows, $sformatf("%s: %0d segments ended in the model, %0d expected", what,
                                                       capture_model.rows.size(), rows));
  endtask

  task automatic finish_capture(string what);
    wait_drain();
    check(model_state == CAPTURE_DONE, $sformatf("%s: capture did not reach DONE", what));
  endtask

  // every S at D = 0 and at E - 16, each segment with its own distance to its trigger
  task automatic test_segment_counts();
    foreach (SEGMENT_COUNTS[c]) begin
      for (int unsigned deep = 0; deep < 2; deep++) begin
        int unsigned count;
        int unsigned span;
        int unsigned depth;
        int unsigned missed_before;
        string what;
        count = SEGMENT_COUNTS[c];
        span = segment_span(count);
        depth = deep ? span - PRETRIGGER_MARGIN : 0;
        what = $sformatf("S %0d D %0d", count, depth);
        deliver_percent = deep ? 100 : 65;
        arm_segments(count, depth, random_base());
        for (int unsigned s = 0; s < count; s++) begin
          int unsigned ahead;
          case (s % 4)
            0: ahead = depth + 1 + $urandom_range(3);
            1: ahead = $urandom_range(2 * span);
            2: ahead = (depth == 0) ? 0 : $urandom_range(depth - 1);
            default: ahead = span + $urandom_range(span);
          endcase
          trigger_after(ahead);
          // a second trigger in the same segment is counted, not captured
          if (s % 3 == 1) begin
            missed_before = capture_model.missed.size() + capture_model.missed_pending.size();
            run($urandom_range(span - depth - PRETRIGGER_MARGIN));
            trigger_now = 1'b1;
            step();
            check(capture_model.missed.size() + capture_model.missed_pending.size() == missed_before + 1,
                  $sformatf("%s: second trigger of segment %0d not counted by the model", what, s));
          end
          wait_segment_end();
        end
        expect_rows(count, what);
        finish_capture(what);
        check(capture_model.shown_segments == count && capture_model.shown_depth == depth,
              $sformatf("%s: the drained capture had S %0d D %0d", what, capture_model.shown_segments,
                        capture_model.shown_depth));
      end
    end
  endtask

  // segments written around their own entries several times before the trigger, and triggers
  // whose entry is the last or the first of the segment's range
  task automatic test_segment_wrap();
    int unsigned span;
    deliver_percent = 80;
    arm_segments(4, 100, random_base());
    span = segment_span(4);
    trigger_after(3 * span + 77);
    wait_segment_end();
    trigger_after(span - 1);
    wait_segment_end();
    trigger_after(span);
    wait_segment_end();
    trigger_after(span + 1);
    wait_segment_end();
    expect_rows(4, "wrap, S 4");
    check(capture_model.rows[0].oldest == (3 * span + 77 - 100) % span && capture_model.rows[1].oldest == span + span - 101 &&
              capture_model.rows[2].oldest == 2 * span + span - 100 && capture_model.rows[3].oldest == 3 * span + span - 99,
          "test: the model's oldest entries after a wrap");
    finish_capture("wrap, S 4");

    // D = E - 16, so the segment's oldest entry is 16 ahead of the write index after a wrap
    deliver_percent = 100;
    arm_segments(16, segment_span(16) - PRETRIGGER_MARGIN, random_base());
    span = segment_span(16);
    for (int unsigned s = 0; s < 16; s++) begin
      trigger_after(span + s * 7);
      wait_segment_end();
    end
    expect_rows(16, "wrap, S 16");
    finish_capture("wrap, S 16");
  endtask

  // fewer than D entries before the trigger entry of a segment
  task automatic test_segment_short();
    int unsigned aheads[8] = '{0, 1, 50, 199, 200, 201, 0, 3};
    // the first trigger comes in the arm's cycle, which carries an entry
    deliver_percent = 100;
    arm_segments(8, 200, random_base(), 1'b1, 1'b1);
    deliver_percent = 70;
    foreach (aheads[s]) begin
      if (s != 0) trigger_after(aheads[s]);
      wait_segment_end();
    end
    expect_rows(8, "short pre-trigger");
    foreach (aheads[s]) begin
      int unsigned held;
      held = (aheads[s] < 200 ? aheads[s] : 200) + segment_span(8) - 200;
      check(capture_model.rows[s].entries == held && capture_model.rows[s].oldest == s * segment_span(8) +
                aheads[s] - (aheads[s] < 200 ? aheads[s] : 200), $sformatf(
            "test: model segment %0d holds %0d from %0d, %0d expected", s, capture_model.rows[s].entries,
            capture_model.rows[s].oldest, held));
    end
    finish_capture("short pre-trigger");
  endtask

  // segment ends within the decision lag. A trigger of a cycle up to Tl is decided after its
  // segment ended and is counted, and one of a later cycle is taken by the next segment.
  task automatic test_segment_lag();
    int offsets[6] = '{0, -1, -12, -15, 1, 13};
    deliver_percent = 100;
    for (int unsigned depth = 0; depth <= 20; depth += 20) begin
      arm_segments(8, depth, random_base());
      trigger_after(30);
      foreach (offsets[k]) begin
        longint last;
        int unsigned missed_before;
        int unsigned segment;
        segment = capture_model.segment;
        last = segment_last_cycle();
        missed_before = capture_model.missed.size() + capture_model.missed_pending.size();
        if (offsets[k] <= 0) begin
          trigger_at(last + offsets[k]);
          while (capture_model.state == CAPTURE_RUNNING && capture_model.segment == segment) step();
          trigger_after(10 + k);
        end else begin
          trigger_at(last - 3);
          trigger_at(last + offsets[k]);
          check(capture_model.segment == segment + 1 && capture_model.triggered &&
                    capture_model.trigger_cycle == last + offsets[k] &&
                    capture_model.entries_before == offsets[k] - 1, $sformatf(
                "test: trigger of Tl+%0d not taken by the next segment", offsets[k]));
        end
        check(capture_model.missed.size() + capture_model.missed_pending.size() == missed_before + 1, $sformatf(
              "test: trigger of Tl plus %0d not counted by the model", offsets[k]));
      end
      while (capture_model.state == CAPTURE_RUNNING) begin
        if (!capture_model.triggered) trigger_after(capture_model.segment_written);
        wait_segment_end();
      end
      finish_capture("lag");
    end

    // a trigger in every cycle of a segment's post-trigger part, several hundred not captured
    arm_segments(2, 0, random_base());
    trigger_after(3);
    for (int unsigned k = 0; k < 700; k++) begin
      trigger_now = 1'b1;
      step();
    end
    run(DECISION_LAG + 4);
    check(capture_model.not_captured == 700, $sformatf("test: %0d triggers not captured, 700 expected",
                                                       capture_model.not_captured));
    wait_segment_end();
    trigger_after(1);
    wait_segment_end();
    finish_capture("many triggers not captured");

    // in the last segment a trigger up to Tl is counted and one after it is not
    arm_segments(2, 0, random_base());
    trigger_after(5);
    wait_segment_end();
    trigger_after(9);
    begin
      longint last;
      last = segment_last_cycle();
      trigger_at(last);
      trigger_at(last + 1);
      trigger_at(last + 5);
    end
    run(40);
    check(capture_model.not_captured == 1, $sformatf("test: %0d triggers not captured, 1 expected",
                                                     capture_model.not_captured));
    finish_capture("last segment");
  endtask

  // disarm and arm with and without ended segments, rearms of a segmented capture, arms during
  // a segmented drain, and triggers in the cycles before a command
  task automatic test_segment_commands();
    longint ta;
    int unsigned count;

    // disarm after two of four segments ended
    deliver_percent = 90;
    arm_segments(4, 40, random_base());
    trigger_after(70);
    wait_segment_end();
    trigger_after(10);
    wait_segment_end();
    trigger_after(20);
    run(30);
    disarm_now = 1'b1;
    step();
    check(model_state == CAPTURE_DRAINING && capture_model.rows.size() == 2, "test: disarm with two segments ended");
    finish_capture("disarm after two segments");

    // disarm with none ended is an abandon
    arm_segments(4, 40, random_base());
    trigger_after(70);
    run(50);
    disarm_now = 1'b1;
    step();
    run(100);
    check(model_state == CAPTURE_IDLE && !drain_seen, "test: disarm before any segment ended");

    // an arm with segments ended drains them with the settings of their capture and starts none
    arm_segments(8, 100, random_base());
    ta = model_ta;
    for (int unsigned s = 0; s < 3; s++) begin
      trigger_after(100 + s);
      wait_segment_end();
    end
    trigger_after(4);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.segment_shift = 1;
    cfg.pretrigger_depth = 7;
    cfg.dma_base = 64'h5500;
    arm_now = 1'b1;
    step();
    check(model_state == CAPTURE_DRAINING && model_skipped && capture_model.shown_segments == 8 &&
              capture_model.arm_cycle == ta, "test: arm with three segments ended");

    // an arm and a segmented rearm while the drain runs change nothing
    run(STATUS_LAG + 20);
    arm_now = 1'b1;
    step();
    run(30);
    rearm_now = 1'b1;
    step();
    check(capture_model.rows.size() == 3 && capture_model.shown_span == segment_span(8), "test: table kept through the drain");
    finish_capture("arm after three segments");

    // the rearm of a segmented capture leaves Ta and the segment in progress alone, and it is
    // no command for the triggers before it, so the trigger five cycles before it counts
    arm_segments(4, 30, random_base());
    ta = model_ta;
    trigger_after(200);
    run(100);
    trigger_now = 1'b1;
    step();
    run(4);
    rearm_now = 1'b1;
    step();
    run(DECISION_LAG + 4);
    check(capture_model.arm_cycle == ta && capture_model.segment == 0 && capture_model.triggered &&
              capture_model.not_captured == 1, "test: rearm of a segmented capture changed it");
    wait_segment_end();
    trigger_after(50);
    wait_segment_end();
    rearm_now = 1'b1;
    step();
    trigger_after(600);
    wait_segment_end();
    trigger_after(1);
    wait_segment_end();
    finish_capture("segmented rearms");

    // an arm with capture disabled keeps the table and the counts of the last capture
    count = capture_model.rows.size();
    arm_segments(2, 0, random_base(), 1'b0);
    run(100);
    check(model_state == CAPTURE_IDLE && capture_model.rows.size() == count && !segmented,
          "test: arm without capture changed the table");

    // a rearm that acts as an arm, with S above 1 written, starts a segmented capture
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.segment_shift = 2;
    cfg.pretrigger_depth = 12;
    cfg.dma_base = random_base();
    rearm_now = 1'b1;
    step();
    check(model_state == CAPTURE_RUNNING && segmented && capture_model.active_segments == 4,
          "test: rearm as arm with four segments");
    for (int unsigned s = 0; s < 4; s++) begin
      trigger_after(40);
      wait_segment_end();
    end
    finish_capture("rearm as arm");

    // a trigger of W - 16 before an arm or disarm of cycle W is counted, and those of W - 15 to
    // W - 1 are not
    for (int unsigned kind = 0; kind < 2; kind++) begin
      longint command;
      deliver_percent = 100;
      arm_segments(2, 10, random_base());
      trigger_after(20);
      command = edge_count + 60;
      trigger_at(command - DECISION_LAG);
      trigger_at(command - DECISION_LAG + 1);
      trigger_at(command - 1);
      run_until(command);
      if (kind == 0) begin
        disarm_now = 1'b1;
      end else begin
        cfg = '0;
        cfg.enable = 1'b0;
        arm_now = 1'b1;
      end
      step();
      run(40);
      check(capture_model.not_captured == 1, $sformatf("test: %0d triggers counted before command %0d",
                                                       capture_model.not_captured, kind));
      check(model_state == CAPTURE_IDLE, "test: capture before the command was not abandoned");
    end

    // a command shortly after the capture ended by itself still forgets a trigger of W - 15 or
    // later, here one decided after the end
    for (int unsigned kind = 0; kind < 2; kind++) begin
      longint last;
      deliver_percent = 100;
      arm_segments(2, 4, random_base());
      trigger_after(9);
      wait_segment_end();
      trigger_after(20);
      last = segment_last_cycle();
      trigger_at(last - 20);
      trigger_at(last - 2);
      run_until(last + 3);
      if (kind == 0) begin
        disarm_now = 1'b1;
      end else begin
        arm_now = 1'b1;
      end
      step();
      run(40);
      check(capture_model.not_captured == 1 && model_state == CAPTURE_DRAINING, $sformatf(
            "test: %0d triggers counted with command %0d after the end", capture_model.not_captured, kind));
      finish_capture("command after the end");
    end

    // a command up to Tl ends the capture without that segment, and one after Tl drains it
    for (int offset = -2; offset <= 3; offset++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        longint last;
        deliver_percent = 100;
        arm_segments(4, 8, random_base());
        trigger_after(12);
        wait_segment_end();
        trigger_after(30);
        last = segment_last_cycle();
        run_until(last + offset);
        if (kind == 0) begin
          disarm_now = 1'b1;
        end else begin
          cfg = '0;
          cfg.enable = 1'b1;
          cfg.segment_shift = 3;
          cfg.dma_base = random_base();
          arm_now = 1'b1;
        end
        step();
        check(capture_model.rows.size() == ((offset > 0) ? 2 : 1) && model_state == CAPTURE_DRAINING,
              $sformatf("test: command %0d at Tl plus %0d", kind, offset));
        finish_capture("command at a segment end");
      end
    end
  endtask

  // reset while segments are captured and while they drain
  task automatic test_segment_reset();
    deliver_percent = 80;
    arm_segments(8, 50, random_base());
    for (int unsigned s = 0; s < 3; s++) begin
      trigger_after(60);
      wait_segment_end();
    end
    run(20);
    apply_reset(3);
    run(30);
    check(status.segments_ended == 0 && status.not_captured == 0 && status.row == '0,
          "segment status not cleared by reset");
    arm_segments(8, 50, random_base());
    for (int unsigned s = 0; s < 8; s++) begin
      trigger_after(1 + s * 30);
      wait_segment_end();
    end
    while (model_state != CAPTURE_DRAINING) step();
    run($urandom_range(50, 1500));
    apply_reset(4);
    run(30);
    check(status.segments_ended == 0 && status.row == '0, "segment status not cleared by reset in a drain");
    arm_segments(2, 500, random_base());
    trigger_after(800);
    wait_segment_end();
    trigger_after(100);
    wait_segment_end();
    finish_capture("after reset");
  endtask

  task automatic trigger_beyond_at(longint cycle);
    run_until(cycle);
    trigger_now = 1'b1;
    beyond_now  = 1'b1;
    step();
    check(edge_count == cycle && ring_report[cycle%RING].beyond_word, $sformatf(
          "test: trigger beyond its word of cycle %0d went to cycle %0d", cycle, edge_count));
  endtask

  // triggers beyond the word of their distance group at the ends of segments. One of Tl goes to
  // the next segment, one of Tl - 1 meets the segment that ended, and in the last segment one of
  // Tl is neither captured nor counted.
  task automatic test_segment_beyond();
    longint markers[4];
    longint last;
    deliver_percent = 100;
    arm_segments(4, 8, random_base());

    trigger_after(20);
    markers[0] = edge_count;
    last = segment_last_cycle();
    trigger_beyond_at(last);
    step();
    check(capture_model.segment == 1 && capture_model.triggered && capture_model.trigger_cycle == last &&
              capture_model.trigger_entry_cycle == last + 1, "test: trigger of Tl beyond its word not taken by the next segment");
    markers[1] = last + 1;

    last = segment_last_cycle();
    trigger_beyond_at(last - 1);
    trigger_at(last);
    check(capture_model.segment == 2 && !capture_model.triggered, "test: segment 1 did not end at its Tl");

    run(30);
    trigger_beyond_at(edge_count + 1);
    markers[2] = edge_count + 3;
    deliver_percent = 0;
    run(2);
    deliver_percent = 100;
    wait_segment_end();

    trigger_after(5);
    markers[3] = edge_count;
    last = segment_last_cycle();
    trigger_beyond_at(last - 1);
    trigger_beyond_at(last);
    run(DECISION_LAG + 4);
    check(capture_model.not_captured == 3, $sformatf("test: %0d triggers not captured, 3 expected",
                                                     capture_model.not_captured));
    check(status.not_captured == 3, $sformatf("%0d triggers not captured in the status, 3 expected",
                                              status.not_captured));
    finish_capture("beyond_word at segment ends");
    check(drained_markers.size() == 4, $sformatf("%0d markers drained, 4 expected", drained_markers.size()));
    foreach (markers[s]) begin
      if (s < drained_markers.size()) begin
        check(drained_markers[s] == markers[s], $sformatf("segment %0d: marker on the entry of cycle %0d, expected %0d",
                                                           s, drained_markers[s], markers[s]));
      end
    end
  endtask

  // random S, D, delivery, triggers and commands
  task automatic test_segment_random(int unsigned rounds);
    check_rate = 1'b1;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned count;
      int unsigned span;
      int unsigned depth;
      int unsigned density;
      longint limit;
      count = SEGMENT_COUNTS[$urandom_range(5)];
      span = segment_span(count);
      depth = ($urandom_range(3) == 0) ? span - PRETRIGGER_MARGIN : $urandom_range(span - PRETRIGGER_MARGIN);
      density = $urandom_range(1, 40);
      deliver_percent = $urandom_range(10, 100);
      aw_ready_percent = $urandom_range(20, 100);
      w_ready_percent = $urandom_range(20, 100);
      error_percent = $urandom_range(0, 10);
      spurious_permille = $urandom_range(0, 10);
      beyond_percent = $urandom_range(0, 60);
      arm_segments(count, depth, random_base());
      limit = edge_count + 60000;
      while (model_state == CAPTURE_RUNNING && edge_count < limit) begin
        if ($urandom_range(999) < density) trigger_now = 1'b1;
        if (command_allowed() && $urandom_range(19999) == 0) begin
          if ($urandom_range(1)) disarm_now = 1'b1;
          else arm_segments(SEGMENT_COUNTS[$urandom_range(5)], 0, random_base());
        end
        if (command_allowed() && segmented && $urandom_range(1999) == 0) rearm_now = 1'b1;
        step();
      end
      if (model_state == CAPTURE_RUNNING) begin
        while (!command_allowed()) step();
        disarm_now = 1'b1;
        step();
      end
      if (model_state == CAPTURE_DRAINING) finish_capture($sformatf("random round %0d", round));
      run($urandom_range(40));
    end
  endtask

  // drain rate of 32 segments of 64 entries beside one full segment, under the memory of the
  // released rate test
  task automatic test_segment_rate();
    int unsigned percents[3] = '{100, 80, 50};
    real worst_full;
    real worst_segments;
    longint full_bubbles;
    check_rate = 1'b1;
    error_percent = 5;
    worst_full = 1.0;
    worst_segments = 1.0;
    foreach (percents[k]) begin
      w_ready_percent  = percents[k];
      aw_ready_percent = percents[k];
      deliver_percent = 60;
      arm_segments(1, 1000, random_base());
      trigger_after(1500);
      wait_segment_end();
      finish_capture("full buffer");
      $display("drain rate: full buffer, memory ready %0d%%: %.2f%%, %0d ready cycles without a beat", percents[k],
               100.0 * last_rate, last_bubbles);
      if (last_rate < worst_full) worst_full = last_rate;
      full_bubbles = last_bubbles;

      arm_segments(32, 48, random_base());
      for (int unsigned s = 0; s < 32; s++) begin
        trigger_after(48 + $urandom_range(80));
        wait_segment_end();
      end
      finish_capture("32 segments");
      check(expect_count == CAPTURE_ENTRIES, $sformatf("test: 32 segments drained %0d records", expect_count));
      $display("drain rate: 32 segments of 64 entries, memory ready %0d%%: %.2f%%, %0d ready cycles without a beat",
               percents[k], 100.0 * last_rate, last_bubbles);
      if (last_rate < worst_segments) worst_segments = last_rate;

      // the move to the next segment adds no cycle without a beat to those of the full buffer
      if (full_bubbles == 0) begin
        check(last_bubbles == 0, $sformatf("%0d ready cycles without a beat in the drain of 32 segments",
                                           last_bubbles));
      end
    end
    $display("drain rate: lowest %.2f%% for the full buffer and %.2f%% for 32 segments of 64 entries, target %.0f%%",
             100.0 * worst_full, 100.0 * worst_segments, 100.0 * RATE_TARGET);
  endtask
