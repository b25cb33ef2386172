  // capture and DMA
  localparam logic [63:0] CAPTURE_BASE = 64'h0000_004A_5C37_0000;
  localparam int unsigned CAPTURE_WAIT_LIMIT = 30000;
  localparam int unsigned DRAIN_RATE_PERCENT = 90;
  localparam int unsigned DRAIN_WAIT_SLACK = 4000;
  localparam logic [31:0] IRQ_DRAIN_BITS = 32'h0000_C000;

  // register access
  task automatic capture_read(input logic [15:0] addr, output logic [31:0] data);
    longint setup_edge;
    longint done_edge;
    read_reg(addr, data, setup_edge, done_edge);
  endtask

  // a write whose PSLVERR the test states itself, besides the model's view
  task automatic capture_write_expect(input logic [15:0] addr, input logic [31:0] data,
                                      input bit refused, input string what);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    longint done_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, done_edge);
    checks++;
    if (err !== refused) fail($sformatf("%s: write of %08h to %04h gave pslverr %0b", what, data, addr, err));
  endtask

  task automatic capture_settings(input bit enable, input int unsigned depth, input logic [63:0] base);
    write_reg(pho_ref_capture::REG_CONFIG, {31'd0, enable});
    write_reg(pho_ref_capture::REG_DEPTH, depth);
    write_reg(pho_ref_capture::REG_DMA_LO, base[31:0]);
    write_reg(pho_ref_capture::REG_DMA_HI, base[63:32]);
  endtask

  // memory behaviour for the next drain
  function automatic void memory_timing(input int unsigned aw_ready, input int unsigned w_ready,
                                        input int unsigned spread);
    axi_mem.aw_ready_percent = aw_ready;
    axi_mem.w_ready_percent  = w_ready;
    axi_mem.response_cycles  = pho_axi_mem::RESPONSE_CYCLES;
    axi_mem.response_spread  = spread;
  endfunction

  // arm or rearm with an empty memory; error responses are set after this
  task automatic capture_arm(input logic [31:0] bits);
    checks++;
    if (model.capture.state == CAPTURE_DRAINING) fail("test arms while the model drains");
    axi_mem.clear();
    axi_errors_passed = 0;
    write_timed(pho_ref_top::REG_CONTROL, bits, capture_origin);
  endtask

  // cross-trigger input 0 as the only event of level 0, the final level
  task automatic capture_levels(input int unsigned count, input bit continuous);
    logic [31:0] select[4];
    select[0] = select_xtrig(0);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(0, select, 16'hAAAA, count, 0, 0, 0, 0, 0);
    set_seq(0, continuous);
    set_trig(0, 1'b1, 0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
  endtask

  // input 0 level from the next edge on; a level set after edge P is sampled at edge P+2
  task automatic xtrig_hold(input bit high);
    @(negedge clk);
    xtrig_density[0] = high ? 100 : 0;
  endtask

  task automatic xtrig_pulse();
    xtrig_hold(1'b1);
    xtrig_hold(1'b0);
  endtask

  // one-cycle event whose cycle has exactly `entries` entries before it; every cycle must carry an entry
  task automatic capture_trigger_after(input int unsigned entries);
    if (entries == 0) $fatal(1, "capture_trigger_after needs at least one entry");
    @(negedge clk);
    while (model.capture.entries_before + 1 < entries) @(negedge clk);
    checks++;
    if (model.capture.entries_before + 1 != entries) begin
      fail($sformatf("test: %0d entries before the trigger already", model.capture.entries_before));
    end
    xtrig_density[0] = 100;
    xtrig_hold(1'b0);
    wait_cycles(2);
    checks++;
    if (!model.capture.marker_written || model.capture.entries_before != entries) begin
      fail($sformatf("test: trigger entry after %0d entries (written %0b), %0d wanted",
                     model.capture.entries_before, model.capture.marker_written, entries));
    end
  endtask

  task automatic capture_wait_state(input pho_capture_state_e state, input string what,
                                    input int unsigned limit = CAPTURE_WAIT_LIMIT);
    int unsigned waited = 0;
    while (model.capture.state != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (model.capture.state != state) begin
      fail($sformatf("%s: capture %0s after %0d cycles, waiting for %0s; memory has %0d of %0d bursts, %0d beats, %0d responses",
                     what, model.capture.state.name(), waited, state.name(), axi_mem.bursts.size(),
                     model.capture.total_bursts(), axi_mem.accepted_beats, axi_mem.resp_next));
    end
  endtask

  // the drain under way, with `beats` beats accepted
  task automatic wait_beats(input int unsigned beats, input string what, input int unsigned limit = 4000);
    int unsigned waited = 0;
    while (axi_mem.accepted_beats < beats && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (axi_mem.accepted_beats < beats) begin
      fail($sformatf("%s: %0d beats accepted after %0d cycles, waiting for %0d", what,
                     axi_mem.accepted_beats, waited, beats));
    end
  endtask

  task automatic capture_expect_status(input pho_capture_state_e state, input bit with_count,
                                       input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(pho_ref_capture::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[1:0] != state || (with_count && data[27:16] != model.capture.count)) begin
      fail($sformatf("%s: status reads state %0d count %0d, expected state %0d count %0d", what,
                     data[1:0], data[27:16], state, with_count ? model.capture.count : 0));
    end
    capture_status_matches(data, done_edge, what);
  endtask

  // a CAPTURE_STATUS read against the model's status of its first access cycle; the count of
  // an abandoned capture is not given, so it is not compared in IDLE
  function automatic bit capture_status_matches(input logic [31:0] data, input longint done_edge,
                                                input string what);
    bit exact;
    logic [31:0] want = model.capture.status_read(done_edge, exact);
    logic [31:0] compared = (want[1:0] == CAPTURE_IDLE) ? 32'h0000_0007 : 32'h0FFF_0007;
    checks++;
    if (exact && (data & compared) !== (want & compared)) begin
      fail($sformatf("%s: status read at edge %0d gives state %0d skipped %0b count %0d, model state %0d skipped %0b count %0d",
                     what, done_edge, data[1:0], data[2], data[27:16], want[1:0], want[2], want[27:16]));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // a full drain against a memory that is rarely ready outlasts the fixed limit, so the wait
  // grows with the ready cycles the DMA needs at its guaranteed rate, over the memory's ready rate
  function automatic int unsigned drain_wait_limit();
    longint unsigned ready_cycles;
    longint unsigned cycles;
    if (axi_mem.w_ready_percent == 0) return CAPTURE_WAIT_LIMIT;
    ready_cycles = longint'(model.capture.total_beats()) * 100 / DRAIN_RATE_PERCENT;
    cycles = ready_cycles * 100 / axi_mem.w_ready_percent + axi_mem.response_cycles +
        axi_mem.response_spread + DRAIN_WAIT_SLACK;
    return (cycles > CAPTURE_WAIT_LIMIT) ? int'(cycles) : CAPTURE_WAIT_LIMIT;
  endfunction

  // host memory byte for byte, the bursts, status, error count and interrupts
  task automatic capture_check(input string what, input int unsigned injected);
    int unsigned total;
    int unsigned reported = 0;
    int unsigned found = 0;
    logic [31:0] data;

    capture_wait_state(CAPTURE_DONE, what, drain_wait_limit());
    wait_cycles(4);
    total = model.capture.total_beats();
    checks++;
    if (axi_mem.violations != 0) fail($sformatf("%s: %0d AXI protocol violations", what, axi_mem.violations));
    if (model.capture.model_errors != 0) fail($sformatf("%s: capture model errors", what));
    if (axi_mem.bursts.size() != model.capture.total_bursts()) begin
      fail($sformatf("%s: %0d bursts, expected %0d", what, axi_mem.bursts.size(), model.capture.total_bursts()));
    end
    foreach (axi_mem.bursts[b]) begin
      longint unsigned addr = model.capture.image_base + pho_ref_capture::BURST_BYTES * b;
      checks++;
      if (b < model.capture.total_bursts() &&
          (axi_mem.bursts[b].addr != addr || axi_mem.bursts[b].len != model.capture.burst_len(b))) begin
        if (reported++ < 4) begin
          fail($sformatf("%s: burst %0d at %0h len %0d, expected %0h len %0d", what, b,
                         axi_mem.bursts[b].addr, axi_mem.bursts[b].len, addr, model.capture.burst_len(b)));
        end
      end
    end

    reported = 0;
    for (int unsigned j = 0; j < total; j++) begin
      longint unsigned addr = model.capture.image_base + pho_ref_capture::BEAT_BYTES * j;
      checks++;
      if (!axi_mem.beat_data.exists(addr)) begin
        if (reported++ < 6) fail($sformatf("%s: beat %0d at %0h never written (%s)", what, j, addr,
                                           model.capture.describe(j)));
        continue;
      end
      found++;
      if (axi_mem.beat_data[addr] !== model.capture.image[j] || axi_mem.beat_writes[addr] != 1) begin
        if (reported++ < 6) begin
          fail($sformatf("%s: beat %0d at %0h (%s), written %0d times, reads %032h, expected %032h",
                         what, j, addr, model.capture.describe(j), axi_mem.beat_writes[addr],
                         axi_mem.beat_data[addr], model.capture.image[j]));
        end
      end
    end
    checks++;
    if (axi_mem.beat_data.size() != found) begin
      fail($sformatf("%s: %0d beats written outside the %0d records", what, axi_mem.beat_data.size() - found,
                     model.capture.count));
    end
    if (reported > 6) fail($sformatf("%s: %0d beats wrong in all", what, reported));

    capture_expect_status(CAPTURE_DONE, 1'b1, what);
    capture_read(pho_ref_capture::REG_ERRORS, data);
    checks++;
    if (data != model.capture.error_count || data != injected || axi_mem.error_responses != injected) begin
      fail($sformatf("%s: error count reads %0d, model %0d, %0d injected, %0d given", what, data,
                     model.capture.error_count, injected, axi_mem.error_responses));
    end
    read_irq_drain(data);
    checks++;
    if (data[pho_ref_capture::IRQ_DRAIN_DONE] !== 1'b1 || !model.capture.irq_done ||
        data[pho_ref_capture::IRQ_DRAIN_ERROR] !== (injected != 0) ||
        model.capture.irq_error != (injected != 0)) begin
      fail($sformatf("%s: drain interrupt status %02b, expected 1%0b", what, data[15:14], injected != 0));
    end
    $display("%s: %0d records, %0d beats in %0d bursts, %0d error responses, peak %0d outstanding, trigger entry of cycle %0d after %0d entries",
             what, model.capture.count, total, axi_mem.bursts.size(), axi_mem.error_responses,
             axi_mem.peak_outstanding, model.capture.trigger_entry_cycle, model.capture.entries_before);
    if (capture_derived) capture_derived_check(what);
    captures_checked++;
  endtask

  task automatic read_irq_drain(output logic [31:0] data);
    capture_read(pho_ref_top::REG_IRQ_STATUS, data);
  endtask

  // clears both drain bits and reads them back as 0
  task automatic clear_irq_drain(input string what);
    logic [31:0] data;
    write_reg(pho_ref_top::REG_IRQ_STATUS, IRQ_DRAIN_BITS);
    model.capture.irq_done  = 1'b0;
    model.capture.irq_error = 1'b0;
    read_irq_drain(data);
    checks++;
    if ((data & IRQ_DRAIN_BITS) != 0) fail($sformatf("%s: drain interrupt status %02b after its clear", what, data[15:14]));
  endtask

  // group 0 on lanes 0 to 3 with a word in every cycle, so that entries follow cycles
  task automatic capture_dense_setup(input int unsigned aw_ready, input int unsigned w_ready,
                                     input int unsigned spread, input int unsigned count = 1);
    int unsigned skews[] = '{35, 0, 70, 12};
    phy_group(0, 4, skews, 100, 0, 1600, 24);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(aw_ready, w_ready, spread);
    capture_dense_config(count);
  endtask

  task automatic capture_dense_config(input int unsigned count);
    for (int l = 0; l < 4; l++) set_lane(l, l[0], l[1], 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    capture_levels(count, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
  endtask

  task automatic capture_end_checks(input int unsigned min_captures, input int unsigned min_triggers);
    checks++;
    if (CAPTURE_EN && captures_checked < min_captures) fail($sformatf("only %0d captures checked", captures_checked));
    $display("%0d captures ended, %0d checked, %0d abandoned by a disarm", model.capture.captures_ended,
             captures_checked, model.capture.captures_abandoned);
    if (axi_mem.violations != 0) begin
      foreach (axi_mem.messages[i]) $display("  axi: %s", axi_mem.messages[i]);
    end
    final_checks(min_triggers);
  endtask

  // data trigger on group 0, a second group with its own gaps where the build has the lanes,
  // status while running and draining, arm refused in a drain, disarm in a drain, the interrupt pin
  task automatic test_capture_basic();
    int unsigned skews1[] = '{12, 0, 60};
    bit second = NUM_LANES >= 7;
    logic [31:0] data;
    smoke_phy();
    if (second) phy_group(4, 3, skews1, 70, 20, 1650, 24);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(60, 75, 40);
    smoke_setup();
    if (second) begin
      for (int l = 4; l < 7; l++) set_lane(l, 1'b0, l == 5, 0);
      set_group(1, 4, 3, 64, 24, 1'b1);
      enable_group(1, 1'b1);
      wait_locked(1, 800);
    end
    write_reg(pho_ref_top::REG_IRQ_ENABLE, IRQ_DRAIN_BITS);
    capture_expect_status(CAPTURE_IDLE, 1'b0, "before arm");

    // captures abandoned by a disarm, before and after the trigger, start no drain
    capture_settings(1'b1, 1900, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    wait_cycles(200);
    capture_expect_status(CAPTURE_RUNNING, 1'b0, "running without a trigger");
    command(CMD_DISARM);
    wait_cycles(100);
    capture_expect_status(CAPTURE_IDLE, 1'b0, "disarmed without a trigger");
    capture_arm(CMD_ARM);
    wait_cycles(100);
    void'(inject(0, 0, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
    for (int unsigned waited = 0; waited < 1000 && !model.capture.marker_written; waited++) @(posedge clk);
    wait_cycles(40);
    capture_expect_status(CAPTURE_RUNNING, 1'b0, "running after the trigger");
    command(CMD_DISARM);
    checks++;
    if (model.capture.captures_abandoned != 2 || model.capture.drain_started) begin
      fail("test: the second capture was not abandoned after its trigger");
    end
    wait_cycles(400);
    capture_expect_status(CAPTURE_IDLE, 1'b0, "disarmed after the trigger");

    // settings written while running belong to the next arm
    capture_arm(CMD_ARM);
    wait_cycles(200);
    capture_settings(1'b1, 1800, CAPTURE_BASE + 64'h0001_0F00);
    capture_expect_status(CAPTURE_RUNNING, 1'b0, "running");
    void'(inject(0, 0, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
    capture_wait_state(CAPTURE_DRAINING, "first capture", 2000);
    wait_beats(300, "first capture");
    capture_expect_status(CAPTURE_DRAINING, 1'b1, "draining");
    capture_write_expect(pho_ref_top::REG_CONTROL, CMD_ARM, 1'b1, "arm while draining");
    capture_write_expect(pho_ref_top::REG_CONTROL, CMD_REARM | CMD_COMMIT, 1'b1, "rearm while draining");
    command(CMD_DISARM);
    checks++;
    if (irq !== 1'b0) fail("irq high before the drain ends");
    capture_check("first capture", 0);
    checks++;
    if (irq !== 1'b1) fail("irq low after the drain ends with drain_done enabled");
    clear_irq_drain("first capture");
    wait_cycles(2);
    checks++;
    if (irq !== 1'b0) fail("irq high after the drain interrupt clear");

    // fewer entries before the trigger than the depth, at the base written while running
    capture_arm(CMD_ARM);
    wait_cycles(150);
    void'(inject(0, 0, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
    capture_check("second capture", 0);
    checks++;
    if (model.capture.entries_before >= 1800) fail("second capture: the trigger came after the depth");
    capture_end_checks(2, 2);
  endtask

  // reset values, read back, refused values that keep the register, read-only and unmapped addresses
  task automatic test_capture_registers();
    logic [15:0] unmapped[6] = '{16'h6038, 16'h603C, 16'h6100, 16'h6FFC, 16'h6002, 16'h6011};
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    smoke_phy();
    apply_reset(4);
    axi_port_checks = 1'b1;

    for (logic [15:0] addr = pho_ref_capture::REG_CONFIG; addr <= pho_ref_capture::REG_ERRORS; addr += 4) begin
      capture_read(addr, data);
      checks++;
      if (data !== '0) fail($sformatf("capture register %04h reads %08h after reset", addr, data));
    end

    capture_settings(1'b1, 1234, CAPTURE_BASE);
    check_capture_settings("written");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 2032, 1'b0, "depth at the limit");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 2033, 1'b1, "depth one above the limit");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 2047, 1'b1, "largest depth field");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 32'h0000_0805, 1'b1, "depth 5 with a reserved bit");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 32'h8000_0000, 1'b1, "depth 0 with bit 31");
    check_capture_settings("refused depths");
    capture_read(pho_ref_capture::REG_DEPTH, data);
    checks++;
    if (data !== 32'd2032) fail($sformatf("depth reads %0d after refused writes, 2032 kept", data));
    capture_write_expect(pho_ref_capture::REG_DEPTH, 0, 1'b0, "depth 0");
    capture_write_expect(pho_ref_capture::REG_DMA_LO, 32'h1234_5680, 1'b1, "base with bit 7 set");
    capture_write_expect(pho_ref_capture::REG_DMA_LO, 32'h1234_5601, 1'b1, "base with bit 0 set");
    capture_write_expect(pho_ref_capture::REG_DMA_LO, 32'hABCD_EF00, 1'b0, "aligned base");
    capture_write_expect(pho_ref_capture::REG_DMA_HI, 32'h0000_00FE, 1'b0, "base high word");
    check_capture_settings("base");
    capture_write_expect(pho_ref_capture::REG_STATUS, 32'h0000_0003, 1'b1, "status is read-only");
    capture_write_expect(pho_ref_capture::REG_ERRORS, 32'h0000_0001, 1'b1, "error count is read-only");

    // a write without all strobes has no effect
    apb_transfer(1'b1, pho_ref_capture::REG_DEPTH, 32'd77, 4'h7, data, err, setup_edge, done_edge);
    checks++;
    if (err !== 1'b1) fail("depth write with strobes 0111 completed without pslverr");
    check_capture_settings("partial strobes");

    foreach (unmapped[i]) begin
      apb_transfer(1'b0, unmapped[i], '0, 4'h0, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1 || data !== '0) fail($sformatf("read of %04h: pslverr %0b data %08h", unmapped[i], err, data));
      apb_transfer(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1) fail($sformatf("write of %04h completed without pslverr", unmapped[i]));
    end
    check_capture_settings("unmapped writes");
    capture_expect_status(CAPTURE_IDLE, 1'b1, "never armed");
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(3);
    final_checks(3);
  endtask

  task automatic check_capture_settings(input string what);
    logic [15:0] settings[4] = '{pho_ref_capture::REG_CONFIG, pho_ref_capture::REG_DEPTH,
                                 pho_ref_capture::REG_DMA_LO, pho_ref_capture::REG_DMA_HI};
    logic [31:0] data;
    foreach (settings[i]) begin
      capture_read(settings[i], data);
      checks++;
      if (data !== model.capture.read_setting(settings[i])) begin
        fail($sformatf("%s: capture register %04h reads %08h, expected %08h", what, settings[i], data,
                       model.capture.read_setting(settings[i])));
      end
    end
  endtask

  // depth 0 and depth 2,032, each with a full buffer before the trigger
  task automatic test_capture_depth();
    capture_dense_setup(100, 100, 16);
    capture_settings(1'b1, 0, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    capture_trigger_after(2100);
    capture_check("depth 0", 0);
    checks++;
    if (model.capture.count != 2048 || !model.capture.held[0].trigger) begin
      fail("model: depth 0 does not hold 2048 records from the trigger");
    end

    // a refused depth keeps 2,032 for the next arm
    capture_write_expect(pho_ref_capture::REG_DEPTH, 2032, 1'b0, "depth at the limit");
    capture_write_expect(pho_ref_capture::REG_DEPTH, 2033, 1'b1, "depth one above the limit");
    clear_irq_drain("depth 0");
    capture_arm(CMD_ARM);
    capture_trigger_after(2300);
    capture_check("depth 2032", 0);
    checks++;
    if (model.capture.count != 2048 || !model.capture.held[2032].trigger) begin
      fail("model: depth 2032 does not hold 2032 records before the trigger");
    end
    capture_end_checks(2, 2);
  endtask

  // triggers in the arm cycle and the cycle after it, then a trigger with fewer entries than the
  // depth on the 2,048th entry written since reset
  task automatic test_capture_wrap();
    longint arm_edge;
    int unsigned written = 0;
    capture_dense_setup(100, 100, 16);
    capture_settings(1'b1, 2032, CAPTURE_BASE);

    xtrig_hold(1'b1);
    wait_cycles(4);
    capture_arm(CMD_ARM);
    xtrig_hold(1'b0);
    capture_check("trigger at arm", 0);
    checks++;
    if (model.capture.trigger_cycle != model.capture.image_arm_cycle || model.capture.count != 16) begin
      fail($sformatf("test: trigger in cycle Ta+%0d with %0d records, wanted Ta and 16",
                     model.capture.trigger_cycle - model.capture.image_arm_cycle, model.capture.count));
    end
    written += model.capture.count;
    clear_irq_drain("trigger at arm");

    // the arm completes at edge P+5 for a request placed after edge P
    axi_mem.clear();
    axi_errors_passed = 0;
    @(negedge clk);
    fork
      write_timed(pho_ref_top::REG_CONTROL, CMD_ARM, capture_origin);
      begin
        repeat (4) @(negedge clk);
        xtrig_density[0] = 100;
        @(negedge clk);
        xtrig_density[0] = 0;
      end
    join
    arm_edge = capture_origin;
    capture_check("trigger after arm", 0);
    checks++;
    if (model.capture.trigger_cycle != arm_edge + 1) begin
      fail($sformatf("test: trigger in cycle Ta+%0d, wanted Ta+1", model.capture.trigger_cycle - arm_edge));
    end
    written += model.capture.count;
    clear_irq_drain("trigger after arm");

    capture_arm(CMD_ARM);
    capture_trigger_after(2048 - written);
    capture_check("trigger at the wrap", 0);
    checks++;
    if (model.capture.entries_before >= 2032) fail("test: the wrap trigger has the whole depth before it");
    capture_end_checks(3, 3);
  endtask

  // a commit whose cycle is the one before, the same as or the one after the second of two events
  // that complete the final level, so that the commit's restart decides the trigger entry
  task automatic test_capture_commit();
    int deltas[6] = '{-1, 0, 1, 0, -1, 1};
    int unsigned same_cycle = 0;
    capture_dense_setup(90, 90, 24, 2);
    foreach (deltas[round]) begin
      longint commit_edge;
      longint event_cycle;
      capture_settings(1'b1, 2032 - 100 * round, CAPTURE_BASE + 64'h0010_0000 * round);
      capture_arm(CMD_ARM);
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
      event_cycle = commit_edge + deltas[round];
      wait_cycles(4);
      checks++;
      if (model.commit_log.size() == 0 || model.commit_log[$] != commit_edge) begin
        fail($sformatf("test: commit of edge %0d not in the model", commit_edge));
      end else if (deltas[round] < 0 && model.capture.trigger_cycle != event_cycle) begin
        fail($sformatf("test: event before the commit gave trigger cycle %0d, wanted %0d",
                       model.capture.trigger_cycle, event_cycle));
      end else if (deltas[round] >= 0 && model.capture.triggered) begin
        fail($sformatf("test: event at commit+%0d completed the level in cycle %0d", deltas[round],
                       model.capture.trigger_cycle));
      end
      if (deltas[round] == 0) same_cycle++;
      wait_cycles(15);
      xtrig_pulse();
      wait_cycles(8);
      xtrig_pulse();
      capture_check((deltas[round] < 0) ? "event before the commit" :
                    (deltas[round] == 0) ? "event with the commit" : "event after the commit", 0);
      clear_irq_drain("commit");
    end
    checks++;
    if (same_cycle < 2) fail("too few commits in the cycle of an event");
    capture_end_checks(6, 6);
  endtask

  // a bit slip on a lane of each group while capturing, one group realigning and one staying lost
  task automatic test_capture_slip();
    int unsigned width = slip_width();
    int unsigned skews0[] = '{30, 0, 120, 64};
    int unsigned skews1[] = '{5, 90, 0, 40};
    int unsigned lost[2] = '{0, 0};
    int unsigned firsts = 0;
    int unsigned gaps = 0;
    phy_group(0, width, skews0, 90, 10, 1600, 24);
    phy_group(width, width, skews1, 95, 5, 1650, 20);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(70, 80, 40);
    for (int l = 0; l < 2 * width; l++) set_lane(l, 1'b0, l[0], 0);
    set_group(0, 0, width, 64, 24, 1'b1);
    set_group(1, width, width, 64, 20, 1'b0);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    capture_levels(1, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);

    capture_settings(1'b1, 1500, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    wait_cycles(200);
    phy.lanes[width / 2].slip(1'b0);
    wait_cycles(500);
    phy.lanes[width + width / 2].slip(1'b1);
    wait_cycles(300);
    wait_locked(0, 800);
    wait_cycles(100);
    xtrig_pulse();
    capture_check("bit slip", 0);

    foreach (model.capture.held[r]) begin
      for (int g = 0; g < 2; g++) if (model.capture.held[r].group_lost[g]) lost[g]++;
      if (r != 0 && model.capture.held[r].group_first[0]) firsts++;
      if (!model.capture.held[r].group_valid[0] && model.capture.held[r].group_valid[1]) gaps++;
    end
    checks++;
    if (lost[0] == 0 || lost[1] == 0 || firsts == 0 || gaps == 0) begin
      fail($sformatf("model: records with group 0 lost %0d, group 1 lost %0d, relock %0d, group 0 absent %0d",
                     lost[0], lost[1], firsts, gaps));
    end
    $display("bit slip: %0d and %0d lost records, %0d relocks, %0d records without group 0", lost[0],
             lost[1], firsts, gaps);
    realign_group(1);
    wait_locked(1, 800);
    capture_end_checks(1, 1);
  endtask

  // SLVERR and DECERR on the first, a middle and the last burst, then a drain without errors
  task automatic test_capture_bresp();
    int unsigned last;
    logic [31:0] data;
    capture_dense_setup(80, 85, 30);
    write_reg(pho_ref_top::REG_IRQ_ENABLE, IRQ_DRAIN_BITS);

    // a response with no burst outstanding is taken and ignored
    axi_mem.stray_pending = 1;
    wait_cycles(20);
    read_irq_drain(data);
    checks++;
    if (axi_mem.strays_given != 1) fail("a response with no burst outstanding was not taken");
    if ((data & IRQ_DRAIN_BITS) != 0) fail($sformatf("drain interrupt status %02b after a stray response", data[15:14]));

    capture_settings(1'b1, 1900, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    axi_mem.error_resp[0] = pho_axi_mem::RESP_SLVERR;
    axi_mem.error_resp[3] = pho_axi_mem::RESP_DECERR;
    axi_mem.error_resp[4] = pho_axi_mem::RESP_DECERR;
    capture_trigger_after(300);
    capture_wait_state(CAPTURE_DRAINING, "error responses", 400);
    last = model.capture.total_bursts() - 1;
    axi_mem.error_resp[last] = pho_axi_mem::RESP_SLVERR;

    // a SLVERR with another ID during the drain matches no outstanding burst
    wait_beats(600, "error responses");
    axi_mem.stray_pending = 1;
    capture_check("error responses", 4);
    checks++;
    if (axi_mem.strays_given != 1) fail("the stray response during the drain was not taken");
    checks++;
    if (irq !== 1'b1) fail("irq low after a drain with errors");
    clear_irq_drain("error responses");
    wait_cycles(2);
    checks++;
    if (irq !== 1'b0) fail("irq high after the drain interrupt clear");

    // the count restarts with the next drain
    capture_settings(1'b1, 1980, CAPTURE_BASE + 64'h0000_0100);
    capture_arm(CMD_ARM);
    capture_trigger_after(120);
    capture_check("no error responses", 0);
    capture_end_checks(2, 2);
  endtask

  // a reset in mid-drain, a status read set up in the first cycle after it, then a full capture
  task automatic test_capture_reset_drain();
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    capture_dense_setup(50, 50, 60);
    capture_settings(1'b1, 1000, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    capture_trigger_after(500);
    capture_wait_state(CAPTURE_DRAINING, "before the reset", 1200);
    wait_beats(1200, "before the reset");
    checks++;
    if (axi_mem.resp_next >= model.capture.total_bursts()) fail("test: the drain ended before the reset");

    fork
      apply_reset(3);
      begin
        wait_cycles(1);
        apb_transfer(1'b0, pho_ref_capture::REG_STATUS, '0, 4'h0, data, err, setup_edge, done_edge, 1'b1);
      end
    join
    checks++;
    if (setup_edge != reset_edge + 1) fail($sformatf("status read set up at %0d, edge R is %0d", setup_edge, reset_edge));
    if (err !== 1'b0 || data !== '0) fail($sformatf("status read after reset: pslverr %0b data %08h", err, data));
    capture_read(pho_ref_capture::REG_ERRORS, data);
    checks++;
    if (data !== '0) fail($sformatf("error count reads %0d after reset", data));
    read_irq_drain(data);
    checks++;
    if ((data & IRQ_DRAIN_BITS) != 0) fail("drain interrupt status set after reset");
    check_capture_settings("after reset");
    wait_cycles(600);
    checks++;
    if (axi_mem.bursts.size() != 0) fail($sformatf("%0d bursts after the reset", axi_mem.bursts.size()));

    memory_timing(90, 90, 40);
    capture_dense_config(1);
    capture_settings(1'b1, 2000, CAPTURE_BASE + 64'h0000_2000_0000);
    capture_arm(CMD_ARM);
    capture_trigger_after(60);
    capture_check("after reset", 0);
    capture_end_checks(1, 1);
  endtask

  // W beats over the cycles with WREADY offered, from the first AW to the last B
  task automatic test_capture_rate();
    real rate;
    capture_dense_setup(60, 70, 64);
    capture_settings(1'b1, 1024, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    capture_trigger_after(1500);
    capture_check("drain rate", 0);
    rate = (axi_mem.window_ready == 0) ? 0.0 : 100.0 * real'(axi_mem.window_beats) / real'(axi_mem.window_ready);
    $display("drain rate: %0d beats accepted in %0d cycles with WREADY offered, edges %0d to %0d: %0.2f%%",
             axi_mem.window_beats, axi_mem.window_ready, axi_mem.first_aw_edge, axi_mem.last_b_edge, rate);
    checks++;
    if (axi_mem.window_beats != model.capture.total_beats()) begin
      fail($sformatf("drain rate window holds %0d of %0d beats", axi_mem.window_beats, model.capture.total_beats()));
    end
    if (rate < real'(DRAIN_RATE_PERCENT)) fail($sformatf("drain rate %0.2f%% below %0d%%", rate, DRAIN_RATE_PERCENT));

    // the 500 ns responses leave room for the whole window of outstanding bursts
    checks++;
    if (axi_mem.peak_outstanding < pho_axi_mem::MAX_OUTSTANDING) begin
      fail($sformatf("drain rate: peak of %0d bursts outstanding, the drain must reach %0d",
                     axi_mem.peak_outstanding, pho_axi_mem::MAX_OUTSTANDING));
    end
    $display("drain rate: peak of %0d bursts outstanding", axi_mem.peak_outstanding);
    capture_end_checks(1, 1);
  endtask

  // every arm restarts the RAM at index 0, so a trigger entry with 2,048 entries before it is
  // the first one written over, and one with 2,047 before it fills the last index
  task automatic test_capture_ram_wrap();
    int unsigned triggers[3] = '{2048, 2047, 2048};
    int unsigned depths[3] = '{2032, 2032, 0};
    capture_dense_setup(100, 100, 16);

    for (int c = 0; c < 3; c++) begin
      string what = $sformatf("trigger after %0d entries, depth %0d", triggers[c], depths[c]);
      capture_settings(1'b1, depths[c], CAPTURE_BASE);
      capture_arm(CMD_ARM);
      capture_trigger_after(triggers[c]);
      capture_check(what, 0);
      checks++;
      if (model.capture.count != 2048 || !model.capture.held[depths[c]].trigger ||
          model.capture.entries_before != triggers[c]) begin
        fail($sformatf("model: %s holds %0d records, %0d entries before the trigger", what,
                       model.capture.count, model.capture.entries_before));
      end
      clear_irq_drain(what);
    end
    capture_end_checks(3, 3);
  endtask

  // group 1 with its own gaps carries the trigger, and group 0 is disabled during the capture,
  // so that entries are written for the words of group 1 alone
  task automatic test_capture_groups();
    int unsigned width = NUM_LANES / 2;
    int unsigned matcher = MATCHERS_PER_LANE * width;
    int unsigned skews0[] = new[width];
    int unsigned skews1[] = new[NUM_LANES - width];
    int unsigned alone = 0;
    int unsigned shared = 0;
    int unsigned trigger_entries = 0;
    int unsigned depth = 1200;
    foreach (skews0[i]) skews0[i] = $urandom_range(90);
    foreach (skews1[i]) skews1[i] = $urandom_range(90);
    phy_group(0, width, skews0, 90, 10, 1600, 24);
    phy_group(width, NUM_LANES - width, skews1, 70, 20, 1650, 24);
    apply_reset(4);
    axi_port_checks = 1'b1;
    memory_timing(60, 75, 40);
    for (int l = 0; l < int'(NUM_LANES); l++) set_lane(l, l[0] && l != width, l[1] && l != width, 0);
    set_group(0, 0, width, 64, 24, 1'b1);
    set_group(1, width, NUM_LANES - width, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    enable_group(1, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
    set_matcher(matcher, SMOKE_PATTERN, 64'hFF_FFFF, 24, 1'b0);
    set_simple_level(0, matcher, 1, 0, 0, 0, 1);
    set_seq(0, 1'b0);
    set_trig(0, 1'b1, 0);
    command(CMD_COMMIT);
    wait_locked(0, 800);
    wait_locked(1, 800);

    // both groups, then group 1 alone up to the trigger and after it
    capture_settings(1'b1, depth, CAPTURE_BASE);
    capture_arm(CMD_ARM);
    wait_cycles(300);
    enable_group(0, 1'b0);
    wait_cycles(300);
    void'(inject(1, width, 1, SMOKE_PATTERN, 24, $urandom_range(31)));
    capture_check("group 1", 0);

    foreach (model.capture.held[r]) begin
      if (model.capture.held[r].group_valid[1] && !model.capture.held[r].group_valid[0]) alone++;
      if (model.capture.held[r].group_valid == 4'b0011) shared++;
      if (model.capture.held[r].trigger) begin
        trigger_entries++;
        checks++;
        if (!model.capture.held[r].group_valid[1] || model.capture.held[r].group_valid[0]) begin
          fail($sformatf("model: trigger entry of cycle %0d has group valid %04b", model.capture.held[r].cycle,
                         model.capture.held[r].group_valid));
        end
      end
    end
    checks++;
    if (alone < pho_ref_capture::ENTRIES - depth || shared == 0 || trigger_entries != 1) begin
      fail($sformatf("model: %0d records of group 1 alone, %0d of both groups, %0d trigger entries", alone,
                     shared, trigger_entries));
    end
    $display("groups: %0d records of group 1 alone, %0d of both groups", alone, shared);
    capture_end_checks(1, 1);
  endtask

  // no capture or dictionary: idle AXI outputs, error responses from both windows, triggers as usual
  task automatic test_trig_only();
    logic [15:0] windows[10] = '{pho_ref_capture::REG_CONFIG, pho_ref_capture::REG_DEPTH,
                                 pho_ref_capture::REG_DMA_LO, pho_ref_capture::REG_STATUS,
                                 pho_ref_capture::REG_ERRORS, pho_ref_dict::REG_COMMAND,
                                 pho_ref_dict::REG_PATTERN_LO, pho_ref_dict::REG_STATUS,
                                 pho_ref_dict::REG_SEARCH, pho_ref_dict::REG_HIT_COUNT};
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    smoke_phy();
    apply_reset(4);
    axi_port_checks = 1'b1;
    capture_read(pho_ref_top::REG_BUILD, data);
    checks++;
    if (data[4:0] != NUM_LANES || data[8] !== DICT_EN || data[9] !== CAPTURE_EN) begin
      fail($sformatf("BUILD reads %08h", data));
    end
    foreach (windows[i]) begin
      apb_transfer(1'b0, windows[i], '0, 4'h0, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1 || data !== '0) fail($sformatf("read of %04h: pslverr %0b data %08h", windows[i], err, data));
      apb_transfer(1'b1, windows[i], 32'h0000_0001, 4'hF, data, err, setup_edge, done_edge);
      checks++;
      if (err !== 1'b1) fail($sformatf("write of %04h completed without pslverr", windows[i]));
    end
    write_reg(pho_ref_top::REG_IRQ_ENABLE, 32'h0000_E000);
    capture_read(pho_ref_top::REG_IRQ_ENABLE, data);
    checks++;
    if (data[15:13] !== 3'b000) fail($sformatf("interrupt enable reads %08h after a write of 0000e000", data));
    smoke_setup();
    command(CMD_ARM);
    smoke_traffic(8);
    read_irq_drain(data);
    checks++;
    if (data[15:13] !== 3'b000) fail($sformatf("interrupt status %08h has a dictionary or drain bit", data));
    if (irq !== 1'b0) fail("irq high with only the dictionary and drain interrupts enabled");
    final_checks(8);
  endtask

  // level 0 whose dictionary selectors must stay false without the dictionary, beside a lane
  // matcher that hits in most words
  task automatic dict_false_level(input logic [15:0] truth, input string what);
    logic [31:0] select[4];
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    select[0] = select_dict(11'h000, 11'h000);
    select[1] = select_lane(1);
    select[2] = select_dict(DICT_ID_ALL, DICT_ID_ALL);
    select[3] = select_dict(11'h2A5, 11'h0F0);
    set_level(0, select, truth, 1, 0, 0, 0, 0, 0);
    command(CMD_COMMIT);
    wait_cycles(24);

    // a refused selector would keep the lane matcher of the reset value
    for (int s = 0; s < 4; s++) begin
      read_reg(16'(pho_ref_top::REG_LEVEL_BASE + 4 * s), data, setup_edge, done_edge);
      checks++;
      if (data !== select[s]) fail($sformatf("%s: selector %0d reads %08h, %08h was written", what, s, data, select[s]));
    end
  endtask

  task automatic test_trig_only_dict_false();
    logic [15:0] any_dict = '0;
    longint hits;
    int unsigned triggers;
    int unsigned completions;
    for (int i = 0; i < 16; i++) if ((i & 'b1101) != 0) any_dict[i] = 1'b1;
    smoke_phy();
    apply_reset(4);
    smoke_setup();
    set_matcher(1, 64'h5, 64'h7, 8, 1'b0);

    // an event from any dictionary selector, with or without the lane matcher
    dict_false_level(any_dict, "dictionary events");
    command(CMD_ARM);
    hits = model.hit_count_at(1, edge_count - 12);
    triggers = triggers_seen;
    completions = model.completion_log.size();
    wait_cycles(800);
    hits = model.hit_count_at(1, edge_count - 12) - hits;
    checks++;
    if (hits < 400) fail($sformatf("test: lane matcher 1 hit only %0d times", hits));
    if (model.completion_log.size() != completions) begin
      fail($sformatf("model: %0d completions of a level that needs a dictionary selector",
                     model.completion_log.size() - completions));
    end
    if (triggers_seen != triggers) fail($sformatf("%0d triggers from dictionary selectors", triggers_seen - triggers));
    $display("dictionary events: %0d hits of lane matcher 1, %0d triggers", hits, triggers_seen - triggers);

    // the lane matcher with every dictionary selector false completes the level
    dict_false_level(16'h0004, "lane events");
    triggers = triggers_seen;
    wait_cycles(800);
    checks++;
    if (triggers_seen - triggers < 200) begin
      fail($sformatf("only %0d triggers from the lane matcher with the dictionary selectors false",
                     triggers_seen - triggers));
    end
    $display("lane events: %0d triggers", triggers_seen - triggers);
    final_checks(200);
  endtask

  task automatic run_capture_test(input string name, output bit found);
    found = 1'b1;
    if (CAPTURE_EN && name.substr(0, 7) == "capture_") capture_derived_on();
    case (name)
      "capture_basic": test_capture_basic();
      "capture_registers": test_capture_registers();
      "capture_depth": test_capture_depth();
      "capture_wrap": test_capture_wrap();
      "capture_commit": test_capture_commit();
      "capture_slip": test_capture_slip();
      "capture_bresp": test_capture_bresp();
      "capture_reset_drain": test_capture_reset_drain();
      "capture_rate": test_capture_rate();
      "capture_ram_wrap": test_capture_ram_wrap();
      "capture_groups": test_capture_groups();
      "trig_only": test_trig_only();
      "trig_only_dict_false": test_trig_only_dict_false();
      default: found = 1'b0;
    endcase
  endtask
