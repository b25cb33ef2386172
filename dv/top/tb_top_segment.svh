  // segmented capture
  localparam logic [15:0] SEGMENT_COUNT_ADDR = 16'h6018;
  localparam logic [15:0] SEGMENT_STATUS_ADDR = 16'h601C;
  localparam logic [15:0] SEGMENT_MISSED_ADDR = 16'h6020;
  localparam logic [15:0] SEGMENT_INDEX_ADDR = 16'h6024;
  localparam logic [15:0] SEGMENT_ENTRIES_ADDR = 16'h6028;
  localparam logic [15:0] SEGMENT_TRIGGER_ADDR = 16'h602C;
  localparam logic [15:0] SEGMENT_STAMP_LO_ADDR = 16'h6030;
  localparam logic [15:0] SEGMENT_STAMP_HI_ADDR = 16'h6034;
  localparam int unsigned SEGMENT_ROWS = 32;
  localparam int unsigned SEGMENT_MARGIN = 16;
  localparam int unsigned IRQ_SEGMENT_DONE = 17;
  localparam logic [31:0] IRQ_SEGMENT_BIT = 32'h0002_0000;

  typedef struct packed {
    int unsigned     entries;
    int unsigned     oldest;
    int unsigned     offset;
    int unsigned     group;
    longint unsigned timestamp;
  } segment_row_t;

  // model view
  function automatic int unsigned segment_ended();
    return model.capture.rows.size();
  endfunction

  function automatic longint unsigned segment_missed();
    return model.capture.not_captured;
  endfunction

  function automatic int unsigned segment_active_count();
    return model.capture.active_segments;
  endfunction

  function automatic segment_row_t segment_model_row(input int unsigned index);
    segment_row_t row = '0;
    if (index >= segment_ended()) return row;
    row.entries   = model.capture.rows[index].entries;
    row.oldest    = model.capture.rows[index].oldest;
    row.offset    = model.capture.rows[index].offset;
    row.group     = model.capture.rows[index].group;
    row.timestamp = model.capture.rows[index].timestamp;
    return row;
  endfunction

  // entries written into the segment in progress, and whether its trigger entry is among them
  function automatic int unsigned segment_written();
    return model.capture.segment_written;
  endfunction

  function automatic bit segment_has_trigger();
    return model.capture.marker_written;
  endfunction

  // entries of the segment in progress written before its trigger entry, and that entry's cycle
  function automatic int unsigned segment_before_trigger();
    return model.capture.entries_before;
  endfunction

  function automatic longint segment_trigger_cycle();
    return model.capture.trigger_entry_cycle;
  endfunction

  function automatic bit segment_irq();
    return model.capture.irq_segment;
  endfunction

  // largest legal depth for S segments
  function automatic int unsigned segment_depth_max(input int unsigned count);
    return pho_ref_capture::ENTRIES / count - SEGMENT_MARGIN;
  endfunction

  // S and D in the order that keeps D within E - 16 after each write
  task automatic segment_settings(input bit enable, input int unsigned count, input int unsigned depth,
                                  input logic [63:0] base);
    logic [31:0] data;
    capture_read(pho_ref_capture::REG_DEPTH, data);
    if (depth < data) begin
      write_reg(pho_ref_capture::REG_DEPTH, depth);
      write_reg(SEGMENT_COUNT_ADDR, count);
    end else begin
      write_reg(SEGMENT_COUNT_ADDR, count);
      write_reg(pho_ref_capture::REG_DEPTH, depth);
    end
    write_reg(pho_ref_capture::REG_CONFIG, {31'd0, enable});
    write_reg(pho_ref_capture::REG_DMA_LO, base[31:0]);
    write_reg(pho_ref_capture::REG_DMA_HI, base[63:32]);
  endtask

  // a segment register against the model's value of the read's first access cycle
  task automatic segment_read_check(input logic [15:0] addr, input string what, output logic [31:0] data);
    longint setup_edge;
    longint done_edge;
    logic [31:0] want;
    read_reg(addr, data, setup_edge, done_edge);
    want = model.capture.segment_read(addr, done_edge, model.capture.segment_index);
    checks++;
    if (data !== want) begin
      fail($sformatf("%s: %04h (row %0d) reads %08h, model %08h", what, addr, model.capture.segment_index, data, want));
    end
  endtask

  // one table row through the index register
  task automatic segment_read_row(input int unsigned index, input string what, output segment_row_t row);
    logic [31:0] data;
    write_reg(SEGMENT_INDEX_ADDR, index);
    segment_read_check(SEGMENT_ENTRIES_ADDR, what, data);
    row.entries = data[11:0];
    row.oldest  = data[26:16];
    segment_read_check(SEGMENT_TRIGGER_ADDR, what, data);
    row.offset = data[4:0];
    row.group  = data[9:8];
    segment_read_check(SEGMENT_STAMP_LO_ADDR, what, data);
    row.timestamp = data;
    segment_read_check(SEGMENT_STAMP_HI_ADDR, what, data);
    row.timestamp[47:32] = data[15:0];
  endtask

  // ended count, triggers not captured and every row against the model
  task automatic segment_table_check(input string what, output segment_row_t rows[SEGMENT_ROWS]);
    logic [31:0] data;
    segment_read_check(SEGMENT_STATUS_ADDR, what, data);
    segment_read_check(SEGMENT_MISSED_ADDR, what, data);
    for (int unsigned i = 0; i < SEGMENT_ROWS; i++) segment_read_row(i, what, rows[i]);
  endtask

  task automatic segment_check_table(input string what);
    segment_row_t rows[SEGMENT_ROWS];
    segment_table_check(what, rows);
  endtask

  // host records of each segment hold one trigger record, and with a word in every cycle the
  // rows' timestamps and the records' cycles share the arm's origin
  task automatic segment_check_origin(input string what, input bit every_cycle);
    segment_row_t rows[SEGMENT_ROWS];
    int unsigned first = 0;
    int unsigned beats = model.capture.record_beats();
    longint origin = 0;
    segment_table_check(what, rows);
    for (int unsigned k = 0; k < segment_ended(); k++) begin
      int unsigned markers = 0;
      longint cycle = -1;
      longint here;
      for (int unsigned r = first; r < first + rows[k].entries; r++) begin
        longint unsigned addr = model.capture.image_base + pho_ref_capture::BEAT_BYTES * (beats * r + beats - 1);
        logic [127:0] meta;
        if (!axi_mem.beat_data.exists(addr)) continue;
        meta = axi_mem.beat_data[addr];
        if (meta[31]) begin
          markers++;
          cycle = longint'(meta[79:32]);
        end
      end
      first += rows[k].entries;
      checks++;
      if (markers != 1) begin
        fail($sformatf("%s: segment %0d has %0d trigger records in host memory", what, k, markers));
        continue;
      end
      if (!every_cycle) continue;
      here = longint'(rows[k].timestamp) - rows[k].offset - 32 * cycle;
      if (k == 0) origin = here;
      checks++;
      if (here != origin) begin
        fail($sformatf("%s: segment %0d trigger at Ta+%0d timestamp %0d offset %0d, origin %0d UI where segment 0 has %0d",
                       what, k, cycle, rows[k].timestamp, rows[k].offset, here, origin));
      end
    end
    checks++;
    if (first != model.capture.count) fail($sformatf("%s: rows hold %0d entries, %0d records drained", what, first, model.capture.count));
  endtask

  task automatic segment_check_settings(input string what);
    logic [31:0] data;
    check_capture_settings(what);
    capture_read(SEGMENT_COUNT_ADDR, data);
    checks++;
    if (data !== model.capture.read_setting(SEGMENT_COUNT_ADDR)) begin
      fail($sformatf("%s: segment count reads %0d, expected %0d", what, data, model.capture.read_setting(SEGMENT_COUNT_ADDR)));
    end
  endtask

  // the interrupt bit against the model, then cleared
  task automatic segment_irq_check(input string what, input bit clear);
    logic [31:0] data;
    read_irq_drain(data);
    checks++;
    if (data[IRQ_SEGMENT_DONE] !== segment_irq()) begin
      fail($sformatf("%s: segment_done reads %0b, model %0b", what, data[IRQ_SEGMENT_DONE], segment_irq()));
    end
    if (!clear) return;
    write_reg(pho_ref_top::REG_IRQ_STATUS, IRQ_SEGMENT_BIT);
    model.capture.irq_segment = 1'b0;
    read_irq_drain(data);
    checks++;
    if (data[IRQ_SEGMENT_DONE] !== segment_irq()) begin
      fail($sformatf("%s: segment_done reads %0b after its clear, model %0b", what, data[IRQ_SEGMENT_DONE], segment_irq()));
    end
  endtask

  // software's loop: poll segment_done, clear it
  task automatic segment_wait_done(input int unsigned ended, input string what, input int unsigned limit = 8000);
    logic [31:0] data;
    int unsigned polls = 0;
    data = '0;
    while (!data[IRQ_SEGMENT_DONE] && polls < limit / 8) begin
      read_irq_drain(data);
      polls++;
    end
    checks++;
    if (!data[IRQ_SEGMENT_DONE]) fail($sformatf("%s: no segment_done after %0d polls", what, polls));
    write_reg(pho_ref_top::REG_IRQ_STATUS, IRQ_SEGMENT_BIT);
    model.capture.irq_segment = 1'b0;
    checks++;
    if (segment_ended() != ended) fail($sformatf("%s: model has %0d segments ended, the test wants %0d", what, segment_ended(), ended));
  endtask

  // entries per cycle decide the trigger entry, so the dense group of the capture tests is used
  task automatic segment_setup(input int unsigned count, input bit continuous, input int unsigned rate = 100);
    int unsigned skews[] = '{35, 0, 70, 12};
    phy_group(0, 4, skews, rate, (rate == 100) ? 0 : 10, 1600, 24);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(85, 90, 30);
    for (int l = 0; l < 4; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    capture_levels(count, continuous);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    write_reg(pho_ref_top::REG_IRQ_ENABLE, IRQ_DRAIN_BITS | IRQ_SEGMENT_BIT);
  endtask

  // one event whose cycle has `entries` entries of the segment in progress before its entry
  task automatic segment_trigger_after(input int unsigned entries, input string what);
    int unsigned waited = 0;
    @(negedge clk);
    while (segment_written() + 1 < entries && waited++ < 2 * pho_ref_capture::ENTRIES) @(negedge clk);
    xtrig_density[0] = 100;
    xtrig_hold(1'b0);
    wait_cycles(2);
    checks++;
    if (!segment_has_trigger() || segment_before_trigger() != entries) begin
      fail($sformatf("test: %s: trigger entry after %0d entries (written %0b), %0d wanted", what,
                     segment_before_trigger(), segment_has_trigger(), entries));
    end
  endtask

  // a new segment in progress, `ended` segments behind it
  task automatic segment_wait_ended(input int unsigned ended, input string what, input int unsigned limit = 12000);
    int unsigned waited = 0;
    while (segment_ended() < ended && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (segment_ended() < ended) fail($sformatf("test: %s: %0d segments ended after %0d cycles, %0d wanted", what,
                                                segment_ended(), waited, ended));
  endtask

  // S = 2, 4 or 32 with a continuous sequencer: pulses at random spacing, some inside the
  // post-trigger part, so that triggers are also left out
  task automatic test_segment_continuous(input int unsigned count);
    int unsigned entries = pho_ref_capture::ENTRIES / count;
    int unsigned depths[2];
    depths[0] = $urandom_range(segment_depth_max(count));
    depths[1] = segment_depth_max(count);
    segment_setup(1, 1'b1);
    foreach (depths[round]) begin
      string what = $sformatf("S %0d depth %0d", count, depths[round]);
      int unsigned pulses = 0;
      segment_settings(1'b1, count, depths[round], CAPTURE_BASE + 64'h0020_0000 * round);
      capture_arm(CMD_ARM);
      while (model.capture.state == CAPTURE_RUNNING) begin
        int unsigned spacing = ($urandom_range(2) == 0) ? 2 + $urandom_range(entries - depths[round]) :
                                                         $urandom_range(entries + 40);
        for (int unsigned i = 0; i < spacing && model.capture.state == CAPTURE_RUNNING; i++) @(posedge clk);
        if (model.capture.state != CAPTURE_RUNNING) break;
        xtrig_pulse();
        pulses++;
      end
      capture_check(what, 0);
      segment_check_origin(what, 1'b1);
      segment_irq_check(what, 1'b1);
      checks++;
      if (segment_ended() != count || segment_active_count() != count) begin
        fail($sformatf("model: %s ended %0d segments of %0d", what, segment_ended(), segment_active_count()));
      end
      $display("%s: %0d pulses, %0d triggers not captured", what, pulses, segment_missed());
      clear_irq_drain(what);
    end
    capture_end_checks(2, 2 * count);
  endtask

  // single shot: one trigger a segment, rearmed after each segment_done at random spacing, with
  // bit-exact events of a lane pattern so that the offsets differ
  task automatic test_segment_rearm();
    int unsigned count = 4;
    int unsigned depth = 300;
    segment_setup(1, 1'b0);
    set_matcher(0, SMOKE_PATTERN, 64'hFF_FFFF, 24, 1'b0);
    set_simple_level(0, 0, 1, 0, 0, 0, 0);
    command(CMD_COMMIT);
    wait_cycles(30);
    segment_settings(1'b1, count, depth, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    for (int unsigned k = 0; k < count; k++) begin
      wait_cycles(200 + $urandom_range(1500));
      void'(inject(0, 0, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
      segment_wait_done(k + 1, $sformatf("segment %0d", k));
      checks++;
      if (k + 1 < count && model.capture.state != CAPTURE_RUNNING) fail("test: the capture stopped before its last segment");
      if (k + 1 < count) command(CMD_REARM);
    end
    capture_check("rearmed segments", 0);
    segment_check_origin("rearmed segments", 1'b1);
    capture_end_checks(1, count);
  endtask

  // arm in the cycle after a trigger of a cycle without an entry; the sequencer runs before the
  // capture is enabled, and the PHY holds every lane's valid low for the one cycle before the arm
  task automatic test_segment_arm_after_gap(input int unsigned count);
    int unsigned hits = 0;
    int unsigned tries = 0;
    segment_setup(1, 1'b1);
    capture_settings(1'b0, 0, CAPTURE_BASE);
    command(CMD_ARM);
    segment_settings(1'b1, count, segment_depth_max(count), CAPTURE_BASE);
    while (hits < 3 && tries < 6) begin
      longint arm_edge;
      bit gap;
      bit trigger = 1'b0;
      string what;
      xtrig_hold(1'b1);
      wait_cycles(3 + $urandom_range(4));
      axi_mem.clear();
      axi_errors_passed = 0;

      // a write placed after edge P completes at edge P + 5, and the words of edge P + 4 are
      // driven at edge P + 3
      @(negedge clk);
      fork
        write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, capture_origin);
        begin
          repeat (2) @(negedge clk);
          phy.domain_rate[0] = 0;
          @(negedge clk);
          phy.domain_rate[0] = 100;
        end
      join
      arm_edge = capture_origin;
      gap = 1'b1;
      for (int i = 0; i < word_cycles[0].size(); i++) if (word_cycles[0][i] == arm_edge - 1) gap = 1'b0;
      foreach (model.trigger_cycles[i]) if (model.trigger_cycles[i] == arm_edge - 1) trigger = 1'b1;
      wait_cycles($urandom_range(3));
      xtrig_hold(1'b0);
      tries++;
      if (gap && trigger) hits++;
      what = $sformatf("S %0d arm %0d, trigger %0s entry in the cycle before", count, tries, gap ? "without" : "with");
      for (int unsigned k = 1; k < count; k++) begin
        segment_wait_ended(k, what);
        wait_cycles($urandom_range(40));
        xtrig_pulse();
      end
      capture_check(what, 0);
      segment_check_origin(what, 1'b0);
      clear_irq_drain(what);
      write_reg(pho_ref_top::REG_IRQ_STATUS, IRQ_SEGMENT_BIT);
      model.capture.irq_segment = 1'b0;
    end
    checks++;
    if (hits < 3) fail($sformatf("test: only %0d of %0d arms followed a trigger without an entry", hits, tries));
    $display("arm after a trigger without an entry: %0d of %0d arms", hits, tries);
    capture_end_checks(hits, hits);
  endtask

  // single shot, two segments, depth 0: rearms before segment 0 ends stop on triggers in its
  // post-trigger part, which are counted; the rearm after segment_done fills segment 1
  task automatic test_segment_early_rearm();
    logic [31:0] data;
    segment_setup(1, 1'b0);
    segment_settings(1'b1, 2, 0, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    wait_cycles(100);
    xtrig_pulse();
    for (int i = 0; i < 3; i++) begin
      wait_cycles(30 + $urandom_range(40));
      command(CMD_REARM);
      wait_cycles(30 + $urandom_range(40));
      xtrig_pulse();
      wait_cycles(30);
      segment_read_check(SEGMENT_MISSED_ADDR, $sformatf("early rearm %0d", i), data);
      checks++;
      if (data != i + 1) fail($sformatf("early rearm %0d: %0d triggers not captured, %0d expected", i, data, i + 1));
      segment_read_check(SEGMENT_STATUS_ADDR, $sformatf("early rearm %0d", i), data);
      checks++;
      if (data !== 32'd0) fail($sformatf("early rearm %0d: %0d segments ended", i, data));
    end

    // the stopped sequencer waits for software
    segment_wait_done(1, "segment 0");
    checks++;
    if (!model.seq.stopped) fail("model: sequencer not stopped after segment 0");
    wait_cycles(300);
    xtrig_pulse();
    wait_cycles(30);
    checks++;
    if (segment_missed() != 3) fail($sformatf("model: %0d triggers not captured while stopped", segment_missed()));
    command(CMD_REARM);
    wait_cycles(50);
    xtrig_pulse();
    capture_check("early rearm", 0);
    segment_check_origin("early rearm", 1'b1);
    capture_end_checks(1, 5);
  endtask

  // two segments of 1,024 at depth 100 with the second trigger long after the first segment
  // ended, then an arm that ends a capture with ended segments and starts no capture, and
  // settings written while that drain runs
  task automatic test_segment_late();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    int unsigned gaps = 0;
    segment_setup(1, 1'b1);
    segment_settings(1'b1, 2, 100, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    segment_trigger_after(300, "segment 0");
    segment_wait_ended(1, "segment 0");
    wait_cycles(2000);
    xtrig_pulse();
    capture_check("late second trigger", 0);
    segment_check_origin("late second trigger", 1'b1);
    foreach (model.capture.held[r]) begin
      if (r != 0 && model.capture.held[r].cycle != model.capture.held[r - 1].cycle + 1) gaps++;
    end
    checks++;
    if (gaps != 1) fail($sformatf("model: %0d gaps in the records' cycles, one wanted", gaps));
    clear_irq_drain("late second trigger");

    // arm with two of four segments ended
    segment_settings(1'b1, 4, 200, CAPTURE_BASE + 64'h0040_0000);
    capture_arm(CMD_ARM);
    for (int k = 0; k < 2; k++) begin
      segment_trigger_after(100 + $urandom_range(300), $sformatf("segment %0d of 4", k));
      segment_wait_ended(k + 1, $sformatf("segment %0d of 4", k));
    end
    wait_cycles(50);
    xtrig_pulse();
    wait_cycles(40);
    command(CMD_ARM);
    wait_cycles(20);
    read_reg(pho_ref_capture::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (!capture_status_matches(data, done_edge, "arm with ended segments") || data[2] !== 1'b1) begin
      fail($sformatf("arm with ended segments: status %08h, skipped wanted", data));
    end

    // new settings while the drain runs belong to the next arm
    segment_settings(1'b1, 8, 20, CAPTURE_BASE + 64'h0080_0000);
    capture_write_expect(pho_ref_top::REG_CONTROL, CMD_ARM, 1'b1, "arm while draining");
    segment_check_table("settings written in the drain");
    capture_check("arm with ended segments", 0);
    segment_check_origin("arm with ended segments", 1'b1);
    segment_check_settings("after the drain");
    checks++;
    if (segment_active_count() != 4 || model.capture.count != segment_model_row(0).entries + segment_model_row(1).entries) begin
      fail("model: the drain after the arm is not the two ended segments of four");
    end
    clear_irq_drain("arm with ended segments");

    // the next arm takes the settings written in the drain
    capture_arm(CMD_ARM);
    for (int k = 0; k < int'(segment_active_count()); k++) begin
      wait_cycles(20 + $urandom_range(300));
      xtrig_pulse();
      segment_wait_ended(k + 1, "segments after the drain");
    end
    capture_check("segments after the drain", 0);
    segment_check_origin("segments after the drain", 1'b1);
    clear_irq_drain("segments after the drain");

    // an arm a few cycles after the last segment's end, before the state reads DRAINING
    segment_settings(1'b1, 2, 300, CAPTURE_BASE + 64'h00C0_0000);
    capture_arm(CMD_ARM);
    segment_trigger_after(100, "segment 0 of 2");
    segment_wait_ended(1, "segment 0 of 2");
    segment_command_at_end(CMD_ARM, 3, "arm after the last segment");
    wait_cycles(10);
    read_reg(pho_ref_capture::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (!capture_status_matches(data, done_edge, "arm after the last segment") || data[2] !== 1'b1 ||
        data[1:0] != CAPTURE_DRAINING) begin
      fail($sformatf("arm after the last segment: status %08h, draining and skipped wanted", data));
    end
    segment_settings(1'b1, 32, 40, CAPTURE_BASE + 64'h0100_0000);
    capture_check("arm after the last segment", 0);
    segment_check_origin("arm after the last segment", 1'b1);
    checks++;
    if (segment_active_count() != 2 || segment_ended() != 2) fail("model: the drain is not the two segments of the last capture");
    capture_end_checks(4, 11);
  endtask

  // disarm with two of four segments ended and a trigger in the third; a disarm with none ended
  task automatic test_segment_disarm();
    segment_setup(1, 1'b1);
    segment_settings(1'b1, 4, 150, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    for (int k = 0; k < 2; k++) begin
      segment_trigger_after(50 + $urandom_range(200), $sformatf("segment %0d", k));
      segment_wait_ended(k + 1, $sformatf("segment %0d", k));
    end
    segment_trigger_after(200, "segment 2");
    wait_cycles(100);
    command(CMD_DISARM);
    capture_check("disarm after two segments", 0);
    segment_check_origin("disarm after two segments", 1'b1);
    checks++;
    if (segment_ended() != 2) fail($sformatf("model: %0d segments ended at the disarm", segment_ended()));
    clear_irq_drain("disarm after two segments");

    // no ended segment: abandoned, no drain, the table of the last drain cleared by the arm
    capture_arm(CMD_ARM);
    segment_trigger_after(100, "segment 0 again");
    wait_cycles(60);
    command(CMD_DISARM);
    wait_cycles(200);
    capture_expect_status(CAPTURE_IDLE, 1'b0, "disarm without an ended segment");
    segment_check_table("disarm without an ended segment");
    checks++;
    if (axi_mem.bursts.size() != 0) fail($sformatf("%0d bursts after an abandoned capture", axi_mem.bursts.size()));
    capture_end_checks(1, 4);
  endtask

  // a trigger on the entry that wraps its segment and one on the segment's last index, one with
  // fewer entries than the depth before it, then a held input, which puts every later trigger on
  // the first entry of its segment and leaves the rest of each segment's triggers out
  task automatic test_segment_wrap();
    int unsigned count = 8;
    int unsigned depth = 200;
    int unsigned entries = pho_ref_capture::ENTRIES / count;
    segment_setup(1, 1'b1);
    segment_settings(1'b1, count, depth, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    segment_trigger_after(entries, "segment 0 at its wrap");
    segment_wait_ended(1, "segment 0");
    segment_trigger_after(entries - 1, "segment 1 on its last index");
    segment_wait_ended(2, "segment 1");
    segment_trigger_after(3, "segment 2 after three entries");
    wait_cycles(20);
    xtrig_hold(1'b1);
    capture_wait_state(CAPTURE_DRAINING, "held input", 2 * pho_ref_capture::ENTRIES);
    xtrig_hold(1'b0);
    capture_check("wrap and short segments", 0);
    segment_check_origin("wrap and short segments", 1'b1);
    checks++;
    if (segment_missed() < 20) fail($sformatf("model: %0d triggers left out while the input was held", segment_missed()));
    for (int k = 3; k < int'(count); k++) begin
      checks++;
      if (segment_model_row(k).entries != entries - depth) begin
        fail($sformatf("model: segment %0d holds %0d entries with its trigger first", k, segment_model_row(k).entries));
      end
    end
    capture_end_checks(1, count);
  endtask

  // a commit in the cycle before, of and after the second of two events that complete the
  // final level in segment 1, so that the commit's restart decides that segment's trigger
  task automatic segment_event_pair();
    xtrig_pulse();
    wait_cycles(8);
    xtrig_pulse();
  endtask

  task automatic test_segment_commit();
    int deltas[4] = '{-1, 0, 1, 0};
    segment_setup(2, 1'b1);
    foreach (deltas[round]) begin
      longint commit_edge;
      int unsigned depth = 100 + 50 * round;
      string what = $sformatf("commit %0d cycles after the event", -deltas[round]);
      segment_settings(1'b1, 4, depth, CAPTURE_BASE + 64'h0010_0000 * round);
      capture_arm(CMD_ARM);
      wait_cycles(150);
      segment_event_pair();
      segment_wait_ended(1, "segment 0");
      wait_cycles(20 + $urandom_range(20));
      xtrig_pulse();
      wait_cycles(10 + $urandom_range(10));
      @(negedge clk);
      fork
        write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, commit_edge);
        begin
          repeat (3 + deltas[round]) @(negedge clk);
          xtrig_density[0] = 100;
          @(negedge clk);
          xtrig_density[0] = 0;
        end
      join
      wait_cycles(4);
      checks++;
      if (model.commit_log.size() == 0 || model.commit_log[$] != commit_edge) begin
        fail($sformatf("test: commit of edge %0d not in the model", commit_edge));
      end else if ((deltas[round] < 0) != segment_has_trigger()) begin
        fail($sformatf("model: event %0d cycles after the commit %0s segment 1's trigger", deltas[round],
                       segment_has_trigger() ? "gave" : "did not give"));
      end
      while (model.capture.state == CAPTURE_RUNNING) begin
        wait_cycles(15);
        segment_event_pair();
        for (int i = 0; i < 600 - int'(depth) && model.capture.state == CAPTURE_RUNNING; i++) @(posedge clk);
      end
      capture_check(what, 0);
      segment_check_origin(what, 1'b1);
      clear_irq_drain(what);
    end
    capture_end_checks(4, 16);
  endtask

  // reset in mid-capture and in mid-drain, each with a read set up in the first cycle after it
  task automatic segment_reset_read(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    fork
      apply_reset(3);
      begin
        wait_cycles(1);
        apb_transfer(1'b0, addr, '0, 4'h0, data, err, setup_edge, done_edge, 1'b1);
      end
    join
    checks++;
    if (setup_edge != reset_edge + 1) fail($sformatf("%s: read set up at %0d, edge R is %0d", what, setup_edge, reset_edge));
    if (err !== 1'b0 || data !== want) fail($sformatf("%s: read of %04h after reset: pslverr %0b data %08h, expected %08h",
                                                      what, addr, err, data, want));
  endtask

  task automatic segment_reset_values(input string what);
    logic [15:0] zero[7] = '{SEGMENT_STATUS_ADDR, SEGMENT_MISSED_ADDR, SEGMENT_INDEX_ADDR, SEGMENT_ENTRIES_ADDR,
                             SEGMENT_TRIGGER_ADDR, SEGMENT_STAMP_LO_ADDR, SEGMENT_STAMP_HI_ADDR};
    logic [31:0] data;
    capture_read(SEGMENT_COUNT_ADDR, data);
    checks++;
    if (data !== 32'd1) fail($sformatf("%s: segment count reads %08h", what, data));
    foreach (zero[i]) begin
      capture_read(zero[i], data);
      checks++;
      if (data !== '0) fail($sformatf("%s: %04h reads %08h", what, zero[i], data));
    end
    read_irq_drain(data);
    checks++;
    if (data[IRQ_SEGMENT_DONE] !== 1'b0) fail($sformatf("%s: segment_done set", what));
  endtask

  task automatic test_segment_reset();
    segment_setup(1, 1'b1);
    segment_settings(1'b1, 4, 300, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    segment_trigger_after(400, "segment 0");
    segment_wait_ended(1, "segment 0");
    wait_cycles(100);
    segment_reset_read(SEGMENT_STATUS_ADDR, 32'd0, "mid-capture");
    segment_reset_values("after the reset in mid-capture");
    check_capture_settings("after the reset in mid-capture");
    wait_cycles(300);
    checks++;
    if (axi_mem.bursts.size() != 0) fail($sformatf("%0d bursts after the reset in mid-capture", axi_mem.bursts.size()));

    capture_dense_config(1);
    set_seq(0, 1'b1);
    command(CMD_COMMIT);
    memory_timing(40, 40, 60);
    segment_settings(1'b1, 2, 800, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    for (int k = 0; k < 2; k++) begin
      segment_trigger_after(900, $sformatf("segment %0d before the drain", k));
      segment_wait_ended(k + 1, "before the drain");
    end
    capture_wait_state(CAPTURE_DRAINING, "before the reset", 400);
    wait_beats(800, "before the reset");
    checks++;
    if (axi_mem.resp_next >= model.capture.total_bursts()) fail("test: the drain ended before the reset");
    segment_reset_read(SEGMENT_COUNT_ADDR, 32'd1, "mid-drain");
    segment_reset_values("after the reset in mid-drain");
    wait_cycles(600);
    checks++;
    if (axi_mem.bursts.size() != 0) fail($sformatf("%0d bursts after the reset in mid-drain", axi_mem.bursts.size()));

    memory_timing(90, 90, 40);
    capture_dense_config(1);
    set_seq(0, 1'b1);
    command(CMD_COMMIT);
    segment_settings(1'b1, 16, 40, CAPTURE_BASE + 64'h0000_2000_0000);
    capture_arm(CMD_ARM);
    for (int k = 0; k < 16; k++) begin
      wait_cycles(10 + $urandom_range(150));
      xtrig_pulse();
      segment_wait_ended(k + 1, "after the resets");
    end
    capture_check("after the resets", 0);
    segment_check_origin("after the resets", 1'b1);
    capture_end_checks(1, 16);
  endtask

  // reset values, legal and refused writes of S and D, read-only and unmapped addresses
  task automatic test_segment_registers();
    int unsigned legal[6] = '{1, 2, 4, 8, 16, 32};
    logic [31:0] refused_counts[7] = '{0, 3, 5, 6, 64, 33, 32'h0000_0102};
    logic [15:0] read_only[5] = '{SEGMENT_STATUS_ADDR, SEGMENT_MISSED_ADDR, SEGMENT_ENTRIES_ADDR,
                                  SEGMENT_TRIGGER_ADDR, SEGMENT_STAMP_LO_ADDR};
    logic [15:0] unmapped[4] = '{16'h6038, 16'h603C, 16'h6026, 16'h6FFC};
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    smoke_phy();
    apply_reset(4);
    axi_port_checks = 1'b1;
    segment_reset_values("after reset");

    // every legal S at D = 0, then the largest D of each
    write_reg(pho_ref_capture::REG_DEPTH, 0);
    foreach (legal[i]) begin
      capture_write_expect(SEGMENT_COUNT_ADDR, legal[i], 1'b0, "legal segment count");
      segment_check_settings($sformatf("S %0d", legal[i]));
    end
    foreach (refused_counts[i]) begin
      capture_write_expect(SEGMENT_COUNT_ADDR, refused_counts[i], 1'b1, "illegal segment count");
      segment_check_settings($sformatf("S %0d refused", refused_counts[i]));
    end
    for (int i = 5; i >= 0; i--) begin
      int unsigned count = legal[i];
      int unsigned limit = segment_depth_max(count);
      capture_write_expect(SEGMENT_COUNT_ADDR, count, 1'b0, "segment count, depth below");
      capture_write_expect(pho_ref_capture::REG_DEPTH, limit + 1, 1'b1, "depth one above E - 16");
      capture_write_expect(pho_ref_capture::REG_DEPTH, limit, 1'b0, "depth at E - 16");
      segment_check_settings($sformatf("S %0d at its largest depth", count));
      if (i != 0) begin
        // a larger S with this depth is refused, and so is every S above
        for (int j = i + 1; j < 6; j++) capture_write_expect(SEGMENT_COUNT_ADDR, legal[j], 1'b1, "S too large for the depth");
        segment_check_settings($sformatf("larger S refused at depth %0d", limit));
      end
    end
    capture_write_expect(SEGMENT_COUNT_ADDR, 2, 1'b1, "S 2 with depth 2032");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 1008, 1'b0, "depth 1008");
    capture_write_expect(SEGMENT_COUNT_ADDR, 2, 1'b0, "S 2 with depth 1008");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 1009, 1'b1, "depth 1009 at S 2");
    capture_write_expect(SEGMENT_COUNT_ADDR, 4, 1'b1, "S 4 with depth 1008");
    segment_check_settings("S 2 depth 1008");

    // partial strobes refuse the write
    apb_transfer(1'b1, SEGMENT_COUNT_ADDR, 32'd1, 4'h1, data, err, setup_edge, done_edge);
    checks++;
    if (err !== 1'b1) fail("segment count write with strobes 0001 completed without pslverr");
    segment_check_settings("partial strobes");

    foreach (read_only[i]) capture_write_expect(read_only[i], 32'h0000_0001, 1'b1, "read-only segment register");
    capture_write_expect(SEGMENT_STAMP_HI_ADDR, 32'h0000_0001, 1'b1, "read-only timestamp high word");

    // the index keeps five bits, and rows of a capture never run read 0
    for (int unsigned i = 0; i < SEGMENT_ROWS; i += 7) begin
      segment_row_t row;
      segment_read_row(i, "before any capture", row);
      checks++;
      if (row != '0) fail($sformatf("row %0d not 0 before any capture", i));
      capture_read(SEGMENT_INDEX_ADDR, data);
      checks++;
      if (data !== 32'(i)) fail($sformatf("index reads %0d after a write of %0d", data, i));
    end
    foreach (unmapped[i]) begin
      apb_transfer(1'b0, unmapped[i], '0, 4'h0, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1 || data !== '0) fail($sformatf("read of %04h: pslverr %0b data %08h", unmapped[i], err, data));
      apb_transfer(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1) fail($sformatf("write of %04h completed without pslverr", unmapped[i]));
    end
    segment_check_settings("unmapped writes");
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(3);
    final_checks(3);
  endtask

  // a command in the cycle of a segment end, one before and one after; the end cycle is known
  // once the trigger entry is written, since every cycle carries an entry
  task automatic segment_command_at_end(input logic [31:0] bits, input int delta, input string what);
    longint trigger_cycle;
    longint end_cycle;
    longint done_edge;
    int unsigned post = pho_ref_capture::ENTRIES / segment_active_count() - model.capture.active_depth;
    segment_trigger_after(50 + $urandom_range(50), what);
    trigger_cycle = segment_trigger_cycle();
    end_cycle = trigger_cycle + post - 1;

    // a write placed after edge P completes at edge P + 5
    @(negedge clk);
    while (edge_count < end_cycle + delta - 5) @(negedge clk);
    write_timed(pho_ref_top::REG_CONTROL, bits, done_edge);
    checks++;
    if (done_edge != end_cycle + delta) fail($sformatf("test: %s at edge %0d, segment end at %0d", what, done_edge, end_cycle));
  endtask

  task automatic test_segment_command_end();
    string names[3] = '{"arm", "disarm", "rearm"};
    logic [31:0] bits[3] = '{CMD_ARM, CMD_DISARM, CMD_REARM};
    segment_setup(1, 1'b0);
    foreach (bits[c]) begin
      for (int delta = -1; delta <= 1; delta++) begin
        string what = $sformatf("%s %0d cycles after a segment end", names[c], delta);
        segment_settings(1'b1, 4, 100, CAPTURE_BASE);
        capture_arm(CMD_ARM);
        segment_trigger_after(60, "segment 0");
        segment_wait_ended(1, "segment 0");
        command(CMD_REARM);
        segment_command_at_end(bits[c], delta, what);
        wait_cycles(40);
        if (model.capture.state == CAPTURE_RUNNING) begin
          // a rearm leaves the capture running
          for (int k = segment_ended(); k < 4; k++) begin
            command(CMD_REARM);
            wait_cycles(30 + $urandom_range(60));
            xtrig_pulse();
            segment_wait_ended(k + 1, what);
          end
        end
        if (model.capture.state != CAPTURE_IDLE) begin
          capture_check(what, 0);
          segment_check_origin(what, 1'b1);
        end else begin
          segment_check_table(what);
        end
        clear_irq_drain(what);
        write_reg(pho_ref_top::REG_IRQ_STATUS, IRQ_SEGMENT_BIT);
        model.capture.irq_segment = 1'b0;
        wait_cycles(20);
      end
    end
    capture_end_checks(9, 18);
  endtask

  // the build without capture answers every capture address with an error, the new ones too
  task automatic test_segment_trig_only();
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    smoke_phy();
    apply_reset(4);
    axi_port_checks = 1'b1;
    for (logic [15:0] addr = pho_ref_capture::REG_CONFIG; addr <= SEGMENT_STAMP_HI_ADDR + 16'h8; addr += 4) begin
      apb_transfer(1'b0, addr, '0, 4'h0, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1 || data !== '0) fail($sformatf("read of %04h: pslverr %0b data %08h", addr, err, data));
      apb_transfer(1'b1, addr, 32'h0000_0002, 4'hF, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1) fail($sformatf("write of %04h completed without pslverr", addr));
    end
    write_reg(pho_ref_top::REG_IRQ_ENABLE, IRQ_SEGMENT_BIT);
    capture_read(pho_ref_top::REG_IRQ_ENABLE, data);
    checks++;
    if (data[IRQ_SEGMENT_DONE] !== 1'b0) fail($sformatf("interrupt enable reads %08h after a write of segment_done", data));
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(4);
    command(CMD_REARM);
    smoke_traffic(2);
    read_irq_drain(data);
    checks++;
    if (data[IRQ_SEGMENT_DONE] !== 1'b0) fail($sformatf("interrupt status %08h has segment_done", data));
    final_checks(6);
  endtask

  // a rearm right behind the arm that set the segmented state, and a few cycles later
  task automatic test_segment_rearm_after_arm();
    int unsigned gaps[3] = '{0, 3, 12};
    segment_setup(1, 1'b1);
    foreach (gaps[i]) begin
      string what = $sformatf("rearm %0d cycles after the arm's write", gaps[i]);
      segment_settings(1'b1, 2, 100, CAPTURE_BASE + 64'h0010_0000 * i);
      capture_arm(CMD_ARM);
      wait_cycles(gaps[i]);
      command(CMD_REARM);
      for (int k = 0; k < 2; k++) begin
        if (k != 0) wait_cycles(40 + $urandom_range(40));
        xtrig_pulse();
        segment_wait_ended(k + 1, what);
      end
      capture_check(what, 0);
      segment_check_origin(what, 1'b1);
      clear_irq_drain(what);
    end

    // the segmented state lasts past the drain, until the next arm or disarm
    segment_settings(1'b1, 2, 1000, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    for (int k = 0; k < 2; k++) begin
      wait_cycles(30);
      xtrig_pulse();
      segment_wait_ended(k + 1, "short segments");
    end
    capture_check("short segments", 0);
    checks++;
    if (!model.capture.segmented) fail("model: segmented state cleared by the drain");
    command(CMD_REARM);
    xtrig_pulse();
    wait_cycles(40);
    wait_cycles(200);
    xtrig_pulse();
    wait_cycles(40);

    // a rearm while the state is 0 acts as an arm, so with S above 1 it sets the state, and the
    // next rearm keeps its origin
    command(CMD_DISARM);
    segment_settings(1'b1, 1, 1000, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    wait_cycles(50);
    command(CMD_DISARM);
    command(CMD_ARM);
    segment_settings(1'b1, 2, 1000, CAPTURE_BASE);
    capture_arm(CMD_REARM);
    checks++;
    if (!model.capture.segmented) fail("model: a rearm acting as an arm with S 2 left the segmented state 0");
    wait_cycles(200);
    command(CMD_REARM);
    xtrig_pulse();
    wait_cycles(300);
    xtrig_pulse();
    capture_check("rearm acting as an arm", 0);
    segment_check_origin("rearm acting as an arm", 1'b1);
    capture_end_checks(5, 12);
  endtask

  task automatic run_segment_test(input string name, output bit found);
    found = 1'b1;
    if (CAPTURE_EN && name.substr(0, 7) == "segment_") capture_derived_on();
    case (name)
      "segment_continuous_2": test_segment_continuous(2);
      "segment_continuous_4": test_segment_continuous(4);
      "segment_continuous_32": test_segment_continuous(32);
      "segment_rearm": test_segment_rearm();
      "segment_arm_after_gap_1": test_segment_arm_after_gap(1);
      "segment_arm_after_gap_4": test_segment_arm_after_gap(4);
      "segment_early_rearm": test_segment_early_rearm();
      "segment_late": test_segment_late();
      "segment_disarm": test_segment_disarm();
      "segment_wrap": test_segment_wrap();
      "segment_commit": test_segment_commit();
      "segment_reset": test_segment_reset();
      "segment_registers": test_segment_registers();
      "segment_command_end": test_segment_command_end();
      "segment_trig_only": test_segment_trig_only();
      "segment_rearm_after_arm": test_segment_rearm_after_arm();
      default: found = 1'b0;
    endcase
  endtask
