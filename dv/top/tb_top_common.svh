  // APB host, one request at a time
  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                              output longint setup_edge, output longint done_edge,
                              input bit after_reset = 1'b0);
    pho_apb_host::transfer(apb_request, write, addr, data, strb, after_reset);
    rdata      = apb_rdata;
    err        = apb_err;
    setup_edge = apb_setup_edge;
    done_edge  = apb_done_edge;
  endtask

  // a write, then a read set up `gap` cycles after the write's completion edge W (gap 0: setup
  // phase in cycle W, back to back); both must complete without pslverr
  task automatic write_then_read(input logic [15:0] write_addr, input logic [31:0] data,
                                 input logic [15:0] read_addr, input int unsigned gap,
                                 output longint write_done_edge, output logic [31:0] rdata,
                                 output longint read_setup_edge, output longint read_done_edge);
    pho_apb_host::transfer_pair(apb_request, 1'b1, write_addr, data, 4'hF, 1'b0, read_addr, '0, 4'h0,
                                gap);
    write_done_edge = apb_first_done_edge;
    rdata           = apb_rdata;
    read_setup_edge = apb_setup_edge;
    read_done_edge  = apb_done_edge;
    checks++;
    if (apb_first_err !== 1'b0) fail($sformatf("write of %08h to %04h answered with pslverr", data, write_addr));
    checks++;
    if (apb_err !== 1'b0) fail($sformatf("read of %04h answered with pslverr", read_addr));
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    longint done_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, done_edge);
  endtask

  task automatic write_timed(input logic [15:0] addr, input logic [31:0] data,
                             output longint done_edge);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, done_edge);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data, output longint setup_edge,
                          output longint done_edge);
    logic err;
    apb_transfer(1'b0, addr, '0, 4'h0, data, err, setup_edge, done_edge);
    checks++;
    if (err !== 1'b0) fail($sformatf("read of %04h answered with pslverr", addr));
  endtask

  // hit counter register of lane matcher m
  function automatic logic [15:0] match_hit_count_addr(input int unsigned m);
    return 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m + pho_ref_top::MATCH_HIT_COUNT);
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic command(input logic [31:0] bits);
    write_reg(pho_ref_top::REG_CONTROL, bits);
  endtask

  // reset, released at a falling edge so that edge R is known
  task automatic apply_reset(input int unsigned cycles);
    int unsigned count;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    count = reset_count;
    rst_n = 1'b1;
    wait (reset_count != count);
  endtask

  task automatic check_id();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(pho_ref_top::REG_ID, data, setup_edge, done_edge);
    checks++;
    if (data !== pho_ref_top::ID_VALUE) fail($sformatf("ID reads %08h", data));
    read_reg(pho_ref_top::REG_BUILD, data, setup_edge, done_edge);
    checks++;
    if (data !== {22'd0, CAPTURE_EN, DICT_EN, 3'd0, 5'(NUM_LANES)}) fail($sformatf("BUILD reads %08h", data));
  endtask

  // PHY setup. a skew can be raised later but never lowered, because the fill bits already sent
  // stay in the lane.
  function automatic void phy_group(input int unsigned first, input int unsigned count,
                                    input int unsigned skews[], input int unsigned rate,
                                    input int unsigned jitter, input longint marker_start,
                                    input int unsigned period_words);
    for (int unsigned i = 0; i < count; i++) phy.lanes[first + i].skew_ui = skews[i];
    phy.set_domain(first, count, first, rate, jitter);
    phy.set_marker(first, count, MARKER, 64, period_words, marker_start);
  endfunction

  // register setup
  task automatic set_lane(input int unsigned lane, input bit invert, input bit msb_first,
                          input int unsigned down_limit);
    phy.lanes[lane].invert    = invert;
    phy.lanes[lane].msb_first = msb_first;
    write_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * lane),
              pho_ref_top::pack_lane(invert, msb_first, down_limit));
  endtask

  task automatic set_group(input int unsigned g, input int unsigned first, input int unsigned count,
                           input int unsigned marker_len, input int unsigned period,
                           input bit auto_realign);
    logic [15:0] base = 16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g);
    group_word[g] = pho_ref_top::pack_group(1'b0, auto_realign, first, count, marker_len);
    write_reg(base, group_word[g]);
    write_reg(base + 16'h04, MARKER[31:0]);
    write_reg(base + 16'h08, MARKER[63:32]);
    write_reg(base + 16'h0C, 32'hFFFF_FFFF);
    write_reg(base + 16'h10, 32'hFFFF_FFFF);
    write_reg(base + 16'h14, period);
  endtask

  task automatic enable_group(input int unsigned g, input bit enable);
    group_word[g][0] = enable;
    write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g), group_word[g]);
  endtask

  task automatic realign_group(input int unsigned g);
    write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h20), 32'h1);
  endtask

  task automatic set_matcher(input int unsigned m, input logic [63:0] pattern, input logic [63:0] mask,
                             input int unsigned length, input bit not_equal);
    logic [15:0] base = 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * m);
    write_reg(base, pattern[31:0]);
    write_reg(base + 16'h04, pattern[63:32]);
    write_reg(base + 16'h08, mask[31:0]);
    write_reg(base + 16'h0C, mask[63:32]);
    write_reg(base + 16'h10, pho_ref_top::pack_match(length, not_equal));
  endtask

  function automatic logic [31:0] select_lane(input int unsigned m);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_LANE_MATCH;
    selector.index = 6'(m);
    return pho_ref_top::pack_selector(selector);
  endfunction

  function automatic logic [31:0] select_xtrig(input int unsigned i);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_XTRIG;
    selector.index = 6'(i);
    return pho_ref_top::pack_selector(selector);
  endfunction

  task automatic set_level(input int unsigned level, input logic [31:0] select[4],
                           input logic [15:0] truth, input int unsigned count,
                           input int unsigned min_distance, input int unsigned max_distance,
                           input int unsigned timeout, input int unsigned restart_level,
                           input int unsigned distance_group);
    logic [15:0] base = 16'(pho_ref_top::REG_LEVEL_BASE + pho_ref_top::LEVEL_STRIDE * level);
    for (int s = 0; s < 4; s++) write_reg(base + 16'(4 * s), select[s]);
    write_reg(base + 16'h10, {16'd0, truth});
    write_reg(base + 16'h14, count);
    write_reg(base + 16'h18, min_distance);
    write_reg(base + 16'h1C, max_distance);
    write_reg(base + 16'h20, timeout);
    write_reg(base + 16'h24, pho_ref_top::pack_level(restart_level, distance_group));
  endtask

  task automatic set_simple_level(input int unsigned level, input int unsigned m,
                                  input int unsigned count, input int unsigned min_distance,
                                  input int unsigned max_distance, input int unsigned restart_level,
                                  input int unsigned distance_group);
    logic [31:0] select[4];
    select[0] = select_lane(m);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(level, select, 16'hAAAA, count, min_distance, max_distance, 0, restart_level,
              distance_group);
  endtask

  task automatic set_seq(input int unsigned final_level, input bit continuous);
    write_reg(pho_ref_top::REG_SEQ_CONFIG, pho_ref_top::pack_seq(final_level, continuous));
  endtask

  task automatic set_trig(input int unsigned k, input bit enable, input int unsigned level);
    write_reg(16'(pho_ref_top::REG_TRIG_BASE + 4 * k), pho_ref_top::pack_trig(enable, level));
  endtask

  task automatic set_xtrig(input int unsigned i, input bit enable, input bit invert,
                           input bit edge_detect);
    write_reg(16'(pho_ref_top::REG_XTRIG_BASE + 4 * i),
              pho_ref_top::pack_xtrig(enable, invert, edge_detect));
  endtask

  task automatic wait_locked(input int unsigned g, input int unsigned limit);
    int unsigned waited = 0;
    while (model.align.state[g] != ALIGN_LOCKED) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("group %0d not locked after %0d cycles", g, limit));
        return;
      end
    end
  endtask

  // a pattern on the lanes of a locked group, its last bit at an aligned offset
  function automatic longint inject(input int unsigned g, input int unsigned lane,
                                    input int unsigned lanes, input logic [63:0] bits,
                                    input int unsigned length, input int unsigned end_offset,
                                    input int unsigned tail = 0);
    int unsigned first = model.align.cfg[g].first_lane;
    int unsigned count = model.align.cfg[g].lane_count;
    longint last_ui = phy.future_ui(first, count, model.align.byte_phase[g], end_offset,
                                    96 + length, length, 1 + tail);
    phy.force_range(lane, lanes, last_ui - (length - 1), bits, length);
    return last_ui;
  endfunction

  // group matchers and their selectors
  task automatic set_group_matcher(input int unsigned m, input logic [63:0] pattern,
                                   input logic [63:0] mask, input int unsigned length,
                                   input bit not_equal, input int unsigned g);
    logic [15:0] base = 16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m);
    write_reg(base, pattern[31:0]);
    write_reg(base + 16'h04, pattern[63:32]);
    write_reg(base + 16'h08, mask[31:0]);
    write_reg(base + 16'h0C, mask[63:32]);
    write_reg(base + 16'h10, pho_ref_group::pack_config(length, not_equal, g));
  endtask

  function automatic logic [31:0] select_group(input int unsigned m);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_GROUP_MATCH;
    selector.index = 6'(m);
    return pho_ref_top::pack_selector(selector);
  endfunction

  // tx UI of the last bit of byte s of a group's stream, counting from byte 0 of
  // the word whose byte 0 ends at tx UI zero_ui
  function automatic longint stream_byte_ui(input int unsigned g, input int s, input longint zero_ui,
                                            output int unsigned lane);
    int unsigned count = model.align.cfg[g].lane_count;
    int word = (s >= 0) ? s / int'(4 * count) : -((-s + int'(4 * count) - 1) / int'(4 * count));
    int index = s - word * int'(4 * count);
    lane = model.align.cfg[g].first_lane + index % count;
    return zero_ui + 32 * longint'(word) + 8 * longint'(index / int'(count));
  endfunction

  // places `bytes` bytes of `bits` (earliest in bit 0) in the stream of group g so
  // that the last one is byte `last_byte` of a future word, and returns the tx UI
  // of byte 0 of that word; with matcher below 8 the model must show its hit there
  function automatic longint inject_stream(input int unsigned g, input logic [63:0] bits,
                                           input int unsigned bytes, input int unsigned last_byte,
                                           input int matcher = -1, input int unsigned ahead = 160);
    int unsigned count = model.align.cfg[g].lane_count;
    int unsigned phase = model.align.byte_phase[g];
    int unsigned first = model.align.cfg[g].first_lane;
    longint zero_ui;
    longint first_ui = 0;
    longint last_ui = 0;
    bit taken = 1'b1;

    // the next word whose bytes are free of earlier injections
    for (int unsigned tries = 0; taken && tries < 64; tries++) begin
      zero_ui = phy.future_ui(first, count, phase, (phase + 7) % 8, ahead + 32 * tries, 96, 40);
      taken = 1'b0;
      for (int unsigned b = 0; b < bytes; b++) begin
        int unsigned lane;
        longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
        for (int k = 0; k < 8; k++) if (phy.forced_lanes[lane].is_forced(end_ui - k)) taken = 1'b1;
      end
    end
    for (int unsigned b = 0; b < bytes; b++) begin
      int unsigned lane;
      longint end_ui = stream_byte_ui(g, int'(last_byte) - int'(bytes) + 1 + int'(b), zero_ui, lane);
      phy.forced_lanes[lane].force_bits(end_ui - 7, 64'(bits[8 * b +: 8]), 8);
      if (b == 0) first_ui = end_ui - 7;
      last_ui = end_ui;
    end
    if (matcher >= 0) begin
      injection_t record;
      record.group       = g;
      record.matcher     = matcher;
      record.last_ui     = last_ui;
      record.last_byte   = last_byte;
      record.bytes       = bytes;
      record.bits        = bits;
      record.offset      = (phase + 7) % 8 + 8 * (last_byte / count);
      record.first_ui    = first_ui;
      record.first_cycle = -1;
      record.first_front = 0;
      record.done        = 1'b0;
      record.cycle       = -1;
      record.over_gap    = 1'b0;
      injections.push_back(record);
    end
    return zero_ui;
  endfunction

  task automatic check_injections_done(input int unsigned min_checked);
    int unsigned open = 0;
    foreach (injections[i]) if (!injections[i].done) open++;
    checks++;
    if (injections_checked < min_checked) begin
      fail($sformatf("only %0d of %0d injected patterns reached the model (%0d wanted)",
                     injections_checked, injections.size(), min_checked));
    end
    $display("%0d injected patterns checked, %0d spanning a group gap, %0d not delivered, %0d bits delivered while held lost",
             injections_checked, injections_over_gap, open, deliveries_lost);
  endtask

  // hit and suppressed counters against the model, within the read window
  task automatic check_counters(input string when);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    for (int m = 0; m < 4 * NUM_LANES; m++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(match_hit_count_addr(m), data, setup_edge, done_edge);
      low  = model.hit_count_at(m, setup_edge - 12);
      high = model.hit_count_at(m, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: hit counter %0d reads %0d, model %0d to %0d", when, m, data, low, high));
      end
    end
    for (int m = 0; m < NUM_GROUP_MATCHERS && group_counters; m++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_group::REG_BASE + pho_ref_group::STRIDE * m + pho_ref_group::REG_HIT_COUNT),
               data, setup_edge, done_edge);
      low  = model.group.hit_count_at(m, setup_edge - 12);
      high = model.group.hit_count_at(m, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: group matcher hit counter %0d reads %0d, model %0d to %0d", when, m, data,
                       low, high));
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      longint unsigned low;
      longint unsigned high;
      read_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g + 'h24), data,
               setup_edge, done_edge);
      low  = model.suppressed_count_at(g, setup_edge - 12);
      high = model.suppressed_count_at(g, done_edge - 12);
      checks++;
      if (data < low || data > high) begin
        fail($sformatf("%s: suppressed counter %0d reads %0d, model %0d to %0d", when, g, data, low, high));
      end
    end
  endtask

  // end of test: drain, counters, skews, summary
  task automatic final_checks(input int unsigned min_triggers);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    wait_cycles(40);

    // alignment status while the traffic runs
    for (int g = 0; g < NUM_GROUPS; g++) begin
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
        fail($sformatf("group %0d status reads state %0d phase %0d reference lane %0d, model %0s phase %0d lane %0d",
                       g, data[1:0], data[12:8], data[19:16], model.align.state[g].name(),
                       model.align.byte_phase[g], model.align.ref_lane[g]));
      end
    end

    check_counters("running");

    // counters read exactly once no group delivers words
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_word[g][0] = 1'b0;
      write_reg(16'(pho_ref_top::REG_GROUP_BASE + pho_ref_top::GROUP_STRIDE * g), group_word[g]);
    end
    wait_cycles(24);

    check_counters("stopped");

    for (int l = 0; l < NUM_LANES; l++) begin
      bit found = 1'b0;
      int seen;
      read_reg(16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * l + 'h4), data,
               setup_edge, done_edge);
      seen = pho_ref_top::lane_skew_field(data);
      for (longint c = setup_edge - 16; c <= done_edge; c++) begin
        if (model.skew_at(l, c) == seen) found = 1'b1;
      end
      checks++;
      if (!found) begin
        fail($sformatf("lane %0d skew reads %0d, model %0d", l, seen, model.skew_at(l, done_edge)));
      end
    end

    read_reg(pho_ref_top::REG_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[0] != model.seq.armed || (model.seq.armed && data[1] != model.seq.stopped)) begin
      fail($sformatf("status reads armed %0b stopped %0b, model %0b %0b", data[0], data[1],
                     model.seq.armed, model.seq.stopped));
    end
    if (model.seq.armed) begin
      bit found = 1'b0;
      for (longint c = setup_edge - 24; c <= done_edge; c++) begin
        if (model.level_at(c) == data[10:8]) found = 1'b1;
      end
      checks++;
      if (!found) fail($sformatf("status reads level %0d, model %0d", data[10:8], model.level_at(done_edge)));
    end

    wait_cycles(2);
    checks++;
    if (model.expected.size() != 0 && model.expected[0].out_edge < edge_count - 1) begin
      fail("expected triggers left unchecked");
    end
    if (model.model_errors != 0) fail($sformatf("%0d model consistency errors", model.model_errors));
    if (triggers_seen < min_triggers) begin
      fail($sformatf("only %0d triggers seen, the test needs %0d", triggers_seen, min_triggers));
    end
    if (triggers_seen != 0 && (latency_min != int'(TRIGGER_LATENCY) ||
                               latency_max != int'(TRIGGER_LATENCY))) begin
      fail($sformatf("trigger latency from %0d to %0d", latency_min, latency_max));
    end
    $display("%s: %0d triggers, latency %0d to %0d, %0d completions, %0d commits, %0d checks, %0d errors",
             test_name, triggers_seen, latency_min, latency_max, model.completion_log.size(),
             model.commit_log.size(), checks, errors);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      $display("  group %0d: %0d locks, %0d losses, %0d errors, %0d words, %0d suppressed, %0d partial windows, %0d frontiers inside a word",
               g, model.align.lock_count[g], model.align.loss_count[g], model.align.error_count[g],
               model.align.word_count[g], model.suppressed_count[g], model.align.partial_windows[g],
               model.align.inside_word_windows[g]);
    end
  endtask
