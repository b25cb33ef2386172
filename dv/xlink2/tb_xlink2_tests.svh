  localparam logic [15:0] LINK_SYNC = 16'h8000;
  localparam logic [15:0] LINK_LATENCY = 16'h8004;
  localparam logic [15:0] LINK_RX_ENABLE = 16'h8008;
  localparam logic [15:0] LINK_STATUS = 16'h800C;
  localparam logic [15:0] LINK_EVENTS = 16'h8010;
  localparam logic [15:0] LINK_COMMAND = 16'h8014;
  localparam logic [15:0] LINK_DROP_COUNT = 16'h8020 + 4 * PEER_LINK;
  localparam logic [15:0] LINK_AGES = 16'h8030 + 4 * PEER_LINK;
  localparam int unsigned NEVER = 4 * NUM_LANES - 1;

  int unsigned latency;
  logic [7:0]  load_base;
  logic [7:0]  load[NODES];
  bit          continuous[NODES];
  int          spread_min;
  int          spread_max;
  int unsigned spread_count;
  int unsigned spread_missing;
  longint      last_sync_edge;

  // APB
  task automatic apb(input int unsigned n, input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err, output longint setup_edge, output longint done_edge,
                     input bit after_reset = 1'b0);
    xlink2_apb_host::transfer(apb_bus[n], write, addr, data, after_reset);
    rdata      = apb_rdata[n];
    err        = apb_err[n];
    setup_edge = apb_setup_edge[n];
    done_edge  = apb_done_edge[n];
  endtask

  task automatic write_reg(input int unsigned n, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    longint setup_edge;
    longint done_edge;
    apb(n, 1'b1, addr, data, rdata, err, setup_edge, done_edge);
  endtask

  task automatic write_err(input int unsigned n, input logic [15:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] rdata;
    longint setup_edge;
    longint done_edge;
    apb(n, 1'b1, addr, data, rdata, err, setup_edge, done_edge);
  endtask

  task automatic read_reg(input int unsigned n, input logic [15:0] addr, output logic [31:0] data,
                          output longint done_edge);
    logic err;
    longint setup_edge;
    apb(n, 1'b0, addr, '0, data, err, setup_edge, done_edge);
    checks++;
    if (err !== 1'b0) fail($sformatf("node %0d read of %04h answered with pslverr", n, addr));
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // both nodes write in turn; the second lands a few cycles after the first
  task automatic both_write(input logic [15:0] addr, input logic [31:0] data);
    for (int n = 0; n < NODES; n++) write_reg(n, addr, data);
  endtask

  task automatic apply_reset(input int unsigned n, input int unsigned cycles);
    int unsigned count;
    @(negedge clk);
    rst_n[n] = 1'b0;
    repeat (cycles) @(negedge clk);
    count = reset_count[n];
    rst_n[n] = 1'b1;
    wait (reset_count[n] != count);
  endtask

  task automatic reset_both();
    int unsigned count[NODES];
    @(negedge clk);
    rst_n = '0;
    repeat (4) @(negedge clk);
    for (int n = 0; n < NODES; n++) count[n] = reset_count[n];
    rst_n = '1;
    wait (reset_count[0] != count[0] && reset_count[1] != count[1]);
  endtask

  // group 0 on the four lanes, without gaps
  function automatic void node_phy(input int unsigned n);
    int unsigned skews[4] = '{8 + 10 * n, 0, 25, 3 * n};
    for (int l = 0; l < 4; l++) phy[n].lanes[l].skew_ui = skews[l];
    phy[n].set_domain(0, 4, 0, 100, 0);
    phy[n].set_marker(0, 4, MARKER, 64, 24, 1600 + 40 * n);
  endfunction

  task automatic node_group(input int unsigned n);
    logic [15:0] base = pho_ref_top::REG_GROUP_BASE;
    for (int l = 0; l < 4; l++) write_reg(n, 16'(pho_ref_top::REG_LANE_BASE + pho_ref_top::LANE_STRIDE * l),
                                          pho_ref_top::pack_lane(1'b0, 1'b0, 0));
    write_reg(n, base, pho_ref_top::pack_group(1'b0, 1'b1, 0, 4, 64));
    write_reg(n, base + 16'h04, MARKER[31:0]);
    write_reg(n, base + 16'h08, MARKER[63:32]);
    write_reg(n, base + 16'h0C, 32'hFFFF_FFFF);
    write_reg(n, base + 16'h10, 32'hFFFF_FFFF);
    write_reg(n, base + 16'h14, 24);
    write_reg(n, base, pho_ref_top::pack_group(1'b1, 1'b1, 0, 4, 64));
    base = 16'(pho_ref_top::REG_MATCH_BASE + pho_ref_top::MATCH_STRIDE * NEVER);
    for (int w = 0; w < 4; w++) write_reg(n, base + 16'(4 * w), '0);
    write_reg(n, base + 16'h10, pho_ref_top::pack_match(8, 1'b1));
  endtask

  task automatic wait_locked(input int unsigned n);
    int unsigned waited = 0;
    while (model[n].align.state[0] != ALIGN_LOCKED) begin
      @(posedge clk);
      waited++;
      if (waited > 800) begin
        fail($sformatf("node %0d group 0 not locked", n));
        return;
      end
    end
  endtask

  function automatic logic [31:0] select_xtrig(input int unsigned i);
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_XTRIG;
    selector.index = 6'(i);
    return pho_ref_top::pack_selector(selector);
  endfunction

  function automatic logic [31:0] select_never();
    pho_selector_cfg_t selector = '0;
    selector.kind  = SEL_LANE_MATCH;
    selector.index = 6'(NEVER);
    return pho_ref_top::pack_selector(selector);
  endfunction

  task automatic set_level(input int unsigned n, input int unsigned level, input int unsigned input_index,
                           input int unsigned timeout);
    logic [15:0] base = 16'(pho_ref_top::REG_LEVEL_BASE + pho_ref_top::LEVEL_STRIDE * level);
    write_reg(n, base, select_xtrig(input_index));
    for (int s = 1; s < 4; s++) write_reg(n, base + 16'(4 * s), select_never());
    write_reg(n, base + 16'h10, 32'hAAAA);
    write_reg(n, base + 16'h14, 1);
    write_reg(n, base + 16'h18, 0);
    write_reg(n, base + 16'h1C, 0);
    write_reg(n, base + 16'h20, timeout);
    write_reg(n, base + 16'h24, pho_ref_top::pack_level(0, 0));
  endtask

  task automatic set_outputs(input int unsigned n, input int levels[NUM_TRIG_OUT]);
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      write_reg(n, 16'(pho_ref_top::REG_TRIG_BASE + 4 * k), pho_ref_top::pack_trig(levels[k] >= 0, (levels[k] < 0) ? 0 : levels[k]));
    end
  endtask

  task automatic set_inputs(input int unsigned n, input bit edge_detect);
    write_reg(n, pho_ref_top::REG_XTRIG_BASE, pho_ref_top::pack_xtrig(1'b1, 1'b0, 1'b0));
    write_reg(n, 16'(pho_ref_top::REG_XTRIG_BASE + 4 * PEER_LINK),
              pho_ref_top::pack_xtrig(1'b1, 1'b0, edge_detect, 1'b1, 4'b0001));
  endtask

  // Level 0 on the node's own pin drives outputs 0 and 2, and level 1 on the peer's output 0
  // drives output 1, so a message of output 1 releases nothing in the peer.
  task automatic program_chain(input int unsigned n);
    int levels[NUM_TRIG_OUT] = '{0, 1, 0, -1};
    set_level(n, 0, 0, 0);
    set_level(n, 1, PEER_LINK, latency + 80);
    write_reg(n, pho_ref_top::REG_SEQ_CONFIG, pho_ref_top::pack_seq(1, 1'b1));
    set_outputs(n, levels);
    set_inputs(n, 1'b0);
    write_reg(n, pho_ref_top::REG_CONTROL, 32'h08);
  endtask

  // every event of the own pin pulses outputs 0 and 2
  task automatic program_sender(input int unsigned n);
    int levels[NUM_TRIG_OUT] = '{0, -1, 0, -1};
    set_level(n, 0, 0, 0);
    write_reg(n, pho_ref_top::REG_SEQ_CONFIG, pho_ref_top::pack_seq(0, 1'b1));
    set_outputs(n, levels);
    set_inputs(n, 1'b0);
    write_reg(n, pho_ref_top::REG_CONTROL, 32'h08);
  endtask

  // every release of the peer's output 0 pulses output 1
  task automatic program_receiver(input int unsigned n);
    int levels[NUM_TRIG_OUT] = '{-1, 0, -1, -1};
    set_level(n, 0, PEER_LINK, 0);
    write_reg(n, pho_ref_top::REG_SEQ_CONFIG, pho_ref_top::pack_seq(0, 1'b1));
    set_outputs(n, levels);
    set_inputs(n, 1'b0);
    write_reg(n, pho_ref_top::REG_CONTROL, 32'h08);
  endtask

  task automatic arm(input int unsigned n);
    write_reg(n, pho_ref_top::REG_CONTROL, 32'h01);
  endtask

  task automatic set_sync(input int unsigned n, input bit enable, input bit cont, input logic [7:0] value);
    write_reg(n, LINK_SYNC, {16'd0, value, 6'd0, cont, enable});
    load[n]       = value;
    continuous[n] = cont;
  endtask

  task automatic set_latency(input int unsigned n, input int unsigned value);
    logic err;
    write_err(n, LINK_LATENCY, value, err);
    checks++;
    if (err) fail($sformatf("node %0d: latency %0d refused with its links disabled", n, value));
  endtask

  // A shared sync pulse. Node n samples it first at edge g + skew of n, where g is returned.
  task automatic sync_pulse(input int unsigned width, output longint g);
    @(negedge clk);
    sync_level = 1'b1;
    g = edge_count + 1;
    repeat (width) @(negedge clk);
    sync_level = 1'b0;
    last_sync_edge = g;
  endtask

  // the pulse sampled first at edge g by a node without skew
  task automatic sync_pulse_at(input longint g, input int unsigned width);
    longint at;
    while (edge_count < g - 2) @(negedge clk);
    sync_pulse(width, at);
    if (at != g) fail($sformatf("test: sync pulse for edge %0d sampled first at %0d", g, at));
  endtask

  // the first edge of a pulse a whole number of link time periods after the last aligning one
  function automatic longint next_period_edge();
    longint next = last_sync_edge + 256 * ((edge_count - last_sync_edge) / 256 + 1);
    if (next < edge_count + 8) next += 256;
    return next;
  endfunction

  // skews drawn and cancelled by sync_load, so that both link times agree
  function automatic void draw_skews();
    load_base = 8'($urandom());
    sync_skew[0] = $urandom_range(SKEW_MAX);
    sync_skew[1] = (sync_skew[0] + 1 + $urandom_range(SKEW_MAX - 1)) % (SKEW_MAX + 1);
    for (int n = 0; n < NODES; n++) load[n] = load_base + 8'(sync_skew[n]);
  endfunction

  // reset, groups locked, L set, synced by one pulse, the peer links enabled
  task automatic bring_up(input bit cont, input int miscalibration = 0);
    longint g;
    draw_skews();
    node_phy(0);
    node_phy(1);
    reset_both();
    for (int n = 0; n < NODES; n++) begin
      node_group(n);
      set_latency(n, latency);
      set_sync(n, 1'b1, cont, load[n] + ((n == 1) ? 8'(miscalibration) : 8'd0));
    end
    sync_pulse(1, g);
    wait_cycles(SKEW_MAX + 4);
    for (int n = 0; n < NODES; n++) begin
      checks++;
      if (!model[n].link_synced()) fail($sformatf("model: node %0d not synced after the pulse", n));
      write_reg(n, LINK_RX_ENABLE, 32'(1 << PEER_LINK));
      wait_locked(n);
    end
    checks++;
    if (miscalibration == 0 && model[0].link_time() != model[1].link_time()) begin
      fail($sformatf("model: link times %0d and %0d after the pulse with skews %0d and %0d", model[0].link_time(),
                     model[1].link_time(), sync_skew[0], sync_skew[1]));
    end
    spread_min     = 1 << 30;
    spread_max     = -(1 << 30);
    spread_count   = 0;
    spread_missing = 0;
  endtask

  // pin input 0 of node n sampled high at `width` edges from the second edge after the call
  task automatic pin_pulse(input int unsigned n, input int unsigned width);
    @(negedge clk);
    xtrig_density[n][0] = 100;
    repeat (width) @(negedge clk);
    xtrig_density[n][0] = 0;
  endtask

  function automatic bit seen_at(input int unsigned n, input int unsigned out, input longint out_edge);
    foreach (seen[n][i]) if (seen[n][i].out == out && seen[n][i].out_edge == out_edge) return 1'b1;
    return 1'b0;
  endfunction

  // Every message of output 0 that node `from` sent since edge `since`, judged on time by the
  // receiver, releases an output 1 pulse there at its send edge + L + 18. The spread collects
  // the release cycle minus the send edge, taken from the nearest output 1 pulse when it is off.
  function automatic void measure(input int unsigned from, input longint since, input longint last_edge,
                                  input int unsigned expect_latency, input int unsigned window = 8);
    int unsigned to = 1 - from;
    foreach (link_delay[from].log[i]) begin
      pho_link_delay::message_t message = link_delay[from].log[i];
      longint want = message.send_edge + expect_latency + TRIGGER_LATENCY;
      bit found = 1'b0;
      if (message.send_edge < since || message.send_edge > last_edge || !message.mask[0]) continue;
      if (message.delay > expect_latency - 1 || want + window >= edge_count) continue;
      checks++;
      for (int off = 0; off <= int'(window) && !found; off++) begin
        for (int sign = 0; sign < 2 && !found; sign++) begin
          longint at = want + (sign ? -off : off);
          if (seen_at(to, 1, at)) begin
            int spread = int'(at - TRIGGER_LATENCY - message.send_edge);
            found = 1'b1;
            spread_count++;
            if (spread < spread_min) spread_min = spread;
            if (spread > spread_max) spread_max = spread;
            if (off != 0) fail($sformatf("node %0d message of edge %0d (delay %0d) released %0d cycles after it, L is %0d",
                                         from, message.send_edge, message.delay, spread, expect_latency));
          end
        end
      end
      if (!found) begin
        spread_missing++;
        fail($sformatf("node %0d message of edge %0d (delay %0d): no output 1 in node %0d near edge %0d", from,
                       message.send_edge, message.delay, to, want));
      end
    end
  endfunction

  function automatic void print_spread(input string what);
    $display("%s: %s: link latency over %0d messages from %0d to %0d cycles, spread %0d, %0d not released",
             test_name, what, spread_count, spread_min, spread_max,
             (spread_count == 0) ? 0 : spread_max - spread_min, spread_missing);
  endfunction

  function automatic void check_spread(input int unsigned expect_latency, input string what);
    print_spread(what);
    checks++;
    if (spread_count == 0) fail($sformatf("%s: no message measured", what));
    else if (spread_min != int'(expect_latency) || spread_max != int'(expect_latency)) begin
      fail($sformatf("%s: link latency %0d to %0d, L is %0d", what, spread_min, spread_max, expect_latency));
    end
  endfunction

  function automatic void reset_spread();
    spread_min     = 1 << 30;
    spread_max     = -(1 << 30);
    spread_count   = 0;
    spread_missing = 0;
  endfunction

  // link register of node n against its model, as after edge W-3 for a read completing at W
  task automatic check_reg(input int unsigned n, input logic [15:0] addr, input string what,
                           output logic [31:0] data);
    longint done_edge;
    read_reg(n, addr, data, done_edge);
    checks++;
    if (data !== model[n].link_read_at(addr, done_edge - 3)) begin
      fail($sformatf("%s: node %0d link register %04h reads %08h, model %08h after edge %0d", what, n, addr, data,
                     model[n].link_read_at(addr, done_edge - 3), done_edge - 3));
    end
  endtask

  task automatic check_link(input int unsigned n, input string what);
    logic [31:0] data;
    logic [15:0] addrs[] = '{LINK_SYNC, LINK_LATENCY, LINK_RX_ENABLE, LINK_STATUS, LINK_EVENTS, LINK_DROP_COUNT,
                             LINK_AGES};
    foreach (addrs[i]) check_reg(n, addrs[i], what, data);
  endtask

  // one pulse of each pin a round, the second node's within a few cycles of the first
  task automatic chain_rounds(input int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned lag = $urandom_range(4);
      int unsigned first = $urandom_range(1);
      fork
        pin_pulse(first, 1);
        begin
          wait_cycles(lag);
          pin_pulse(1 - first, 1);
        end
      join
      wait_cycles(2 * latency + 60 + $urandom_range(40));
    end
  endtask

  // the ages both ways read from the registers
  task automatic read_ages(output int min_age[NODES], output int max_age[NODES], output bit any[NODES]);
    logic [31:0] data;
    for (int n = 0; n < NODES; n++) begin
      check_reg(n, LINK_AGES, "ages", data);
      min_age[n] = data[7:0];
      max_age[n] = data[15:8];
      any[n]     = data[16];
    end
  endtask

  function automatic void delay_bounds(input int unsigned from, input longint since, output int low, output int high);
    low  = 1 << 30;
    high = -1;
    foreach (link_delay[from].log[i]) begin
      if (link_delay[from].log[i].send_edge < since) continue;
      if (int'(link_delay[from].log[i].delay) < low) low = link_delay[from].log[i].delay;
      if (int'(link_delay[from].log[i].delay) > high) high = link_delay[from].log[i].delay;
    end
  endfunction

  task automatic final_checks(input int unsigned min_triggers);
    wait_cycles(latency + 60);
    for (int n = 0; n < NODES; n++) begin
      check_link(n, "end");
      checks++;
      if (model[n].expected.size() != 0 && model[n].expected[0].out_edge < edge_count - 1) fail("expected triggers left unchecked");
      if (model[n].model_errors != 0) fail($sformatf("node %0d: %0d model consistency errors", n, model[n].model_errors));
      if (triggers_seen[n] < min_triggers) fail($sformatf("node %0d: only %0d triggers seen", n, triggers_seen[n]));
    end
    if (latency_min != int'(TRIGGER_LATENCY) || latency_max != int'(TRIGGER_LATENCY)) begin
      fail($sformatf("trigger latency from %0d to %0d", latency_min, latency_max));
    end
    $display("%s: triggers %0d and %0d, latency %0d to %0d, link messages checked %0d and %0d, %0d checks, %0d errors",
             test_name, triggers_seen[0], triggers_seen[1], latency_min, latency_max, tx_checked[0], tx_checked[1],
             checks, errors);
  endtask

  // sync skews cancelled by sync_load, different delays and jitter both ways
  task automatic test_skew();
    int min_age[NODES];
    int max_age[NODES];
    bit any[NODES];
    latency = 16 + $urandom_range(24);
    link_delay[0].set_range(1 + $urandom_range(3), latency - 1 - $urandom_range(4));
    link_delay[1].set_range(2 + $urandom_range(6), latency - 1);
    bring_up(1'b0);
    for (int n = 0; n < NODES; n++) program_chain(n);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    chain_rounds(24);
    wait_cycles(2 * latency + 40);
    measure(0, 0, edge_count, latency);
    measure(1, 0, edge_count, latency);
    check_spread(latency, "skews cancelled");

    // with the times aligned the ages are the delays of each direction
    read_ages(min_age, max_age, any);
    for (int n = 0; n < NODES; n++) begin
      int low;
      int high;
      delay_bounds(1 - n, 0, low, high);
      checks++;
      if (!any[n] || min_age[n] != low || max_age[n] != high) begin
        fail($sformatf("node %0d ages %0d to %0d (seen %0b), delays of the link from %0d to %0d", n, min_age[n],
                       max_age[n], any[n], low, high));
      end
    end
    $display("%s: skews %0d and %0d, L %0d, ages %0d to %0d and %0d to %0d", test_name, sync_skew[0], sync_skew[1],
             latency, min_age[0], max_age[0], min_age[1], max_age[1]);

    // a later pulse whole periods after the first is only checked, and finds both in time
    sync_pulse_at(next_period_edge(), 1);
    wait_cycles(SKEW_MAX + 8);
    for (int n = 0; n < NODES; n++) begin
      checks++;
      if (model[n].link_sync_error()) fail($sformatf("model: node %0d sync_error after a pulse in time", n));
    end
    final_checks(24);
  endtask

  // continuous mode and wide pulses: one alignment each, whatever the width
  task automatic test_wide_pulse();
    longint g;
    latency = 12 + $urandom_range(20);
    link_delay[0].set_range(1, latency - 1);
    link_delay[1].set_range(1, latency - 1);
    bring_up(1'b1);
    for (int n = 0; n < NODES; n++) program_chain(n);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    for (int round = 0; round < 6; round++) begin
      int unsigned width = 2 + $urandom_range(5);
      // pulses at a multiple of 256 keep the time, others realign both nodes alike
      if (round % 2 == 0) sync_pulse_at(next_period_edge(), width);
      else begin
        wait_cycles(30 + $urandom_range(60));
        sync_pulse(width, g);
      end
      wait_cycles(width + SKEW_MAX + 4);
      checks++;
      if (model[0].link_time() != model[1].link_time()) begin
        fail($sformatf("model: link times %0d and %0d after a pulse %0d wide", model[0].link_time(),
                       model[1].link_time(), width));
      end
      for (int n = 0; n < NODES; n++) check_link(n, $sformatf("pulse %0d wide", width));
      begin
        longint from = edge_count;
        chain_rounds(3);
        wait_cycles(2 * latency + 40);
        measure(0, from, edge_count, latency);
        measure(1, from, edge_count, latency);
      end
    end
    check_spread(latency, "wide pulses");
    final_checks(12);
  endtask

  // node 1 loaded `error` cycles ahead: the ages of the two directions show it, and a corrected
  // load realigns the times
  task automatic test_miscalibrated();
    int min_age[NODES];
    int max_age[NODES];
    bit any[NODES];
    int error = 1 + $urandom_range(3);
    int delay;
    int found;
    longint g;
    if ($urandom_range(1)) error = -error;
    latency = 20 + $urandom_range(20);
    delay = 5 + $urandom_range(latency - 10);
    link_delay[0].set_range(delay, delay);
    link_delay[1].set_range(delay, delay);
    bring_up(1'b0, error);
    for (int n = 0; n < NODES; n++) program_chain(n);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    chain_rounds(6);
    read_ages(min_age, max_age, any);
    found = (min_age[1] - min_age[0]) / 2;
    $display("%s: sync_load of node 1 off by %0d, equal delays %0d, ages %0d (0 to 1) and %0d (1 to 0), found %0d",
             test_name, error, delay, min_age[1], min_age[0], found);
    checks++;
    if (!any[0] || !any[1] || min_age[0] != max_age[0] || min_age[1] != max_age[1] || found != error ||
        min_age[1] != delay + error || min_age[0] != delay - error) begin
      fail($sformatf("ages %0d to %0d and %0d to %0d for an error of %0d and delays %0d", min_age[0], max_age[0],
                     min_age[1], max_age[1], error, delay));
    end

    // the corrected load, taken by a continuous pulse in both, then clean ages
    for (int n = 0; n < NODES; n++) set_sync(n, 1'b1, 1'b1, load_base + 8'(sync_skew[n]));
    sync_pulse(1, g);
    wait_cycles(SKEW_MAX + latency + 4);
    for (int n = 0; n < NODES; n++) write_reg(n, LINK_COMMAND, 32'h0000_000F);
    wait_cycles(4);
    reset_spread();
    begin
      longint from = edge_count;
      chain_rounds(6);
      wait_cycles(2 * latency + 40);
      measure(0, from, edge_count, latency);
      measure(1, from, edge_count, latency);
    end
    read_ages(min_age, max_age, any);
    checks++;
    if (min_age[0] != delay || min_age[1] != delay || max_age[0] != delay || max_age[1] != delay) begin
      fail($sformatf("after the correction ages %0d to %0d and %0d to %0d, delays %0d", min_age[0], max_age[0],
                     min_age[1], max_age[1], delay));
    end
    check_spread(latency, "corrected");
    final_checks(12);
  endtask

  // A realigning pulse while node 0 sends in every cycle: messages in flight, in the ring, at the
  // sample edge and at the load edge of node 1, and triggers of node 0 around its load edge.
  task automatic test_realign();
    bit stage_flight = 1'b0;
    bit stage_ring = 1'b0;
    bit stage_sample = 1'b0;
    bit stage_load = 1'b0;
    bit trig_before = 1'b0;
    bit trig_after = 1'b0;
    int unsigned cleared = 0;
    latency = 16 + $urandom_range(16);
    link_delay[0].set_range(1, latency - 1);
    link_delay[1].set_range(1, latency - 1);
    bring_up(1'b1);
    program_sender(0);
    program_receiver(1);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);

    for (int round = 0; round < 6; round++) begin
      longint g;
      longint s;
      longint s0;
      longint drops_before = model[1].link.drop_total[PEER_LINK][pho_ref_xlink::DROP_CLEARED];
      fork
        pin_pulse(0, 3 * latency + 20);
        begin
          wait_cycles(2 * latency + $urandom_range(8));
          @(negedge clk);
          sync_level = 1'b1;
          g = edge_count + 1;
          s = g + sync_skew[1];
          s0 = g + sync_skew[0];
          @(negedge clk);
          sync_level = 1'b0;
          last_sync_edge = g;
          // the model of node 1 after its sample edge s and its load edge s+1
          while (edge_count < s) @(negedge clk);
          if (model[1].link.verdict[PEER_LINK] != pho_ref_xlink::RX_NONE) stage_sample = 1'b1;
          if (model[1].link.held(PEER_LINK) != 0) stage_ring = 1'b1;
          if (link_delay[0].in_flight.size() != 0) stage_flight = 1'b1;
          @(negedge clk);
          if (model[1].link.verdict[PEER_LINK] != pho_ref_xlink::RX_NONE && model[1].link.load_changed_now) stage_load = 1'b1;
        end
      join
      wait_cycles(2 * latency + 40);
      foreach (link_delay[0].log[i]) begin
        if (link_delay[0].log[i].send_edge == s0) trig_before = 1'b1;
        if (link_delay[0].log[i].send_edge == s0 + 1) trig_after = 1'b1;
      end
      cleared += model[1].link.drop_total[PEER_LINK][pho_ref_xlink::DROP_CLEARED] - drops_before;
      check_link(1, $sformatf("realign %0d", round));
    end
    $display("%s: stages reached: in flight %0b, ring %0b, sample edge %0b, load edge %0b; triggers at the sample %0b and load %0b edges; %0d messages cleared by loads",
             test_name, stage_flight, stage_ring, stage_sample, stage_load, trig_before, trig_after, cleared);
    checks++;
    if (!(stage_flight && stage_ring && stage_sample && stage_load && trig_before && trig_after) || cleared == 0) begin
      fail("a stage of the receive path was not reached at a realigning load");
    end
    final_checks(20);
  endtask

  // bursts at one L, a refused change while enabled, a change with the links disabled
  task automatic test_latency_change();
    int unsigned values[3];
    logic [31:0] data;
    longint done_edge;
    logic err;
    values[0] = 10 + $urandom_range(20);
    values[1] = 40 + $urandom_range(23);
    values[2] = 3 + $urandom_range(6);
    latency = values[0];
    link_delay[0].set_range(1, latency - 1);
    link_delay[1].set_range(1, latency - 1);
    bring_up(1'b0);
    for (int n = 0; n < NODES; n++) program_chain(n);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    foreach (values[v]) begin
      longint from;
      if (v != 0) begin
        for (int n = 0; n < NODES; n++) begin
          write_err(n, LINK_LATENCY, values[v], err);
          checks++;
          if (!err) fail($sformatf("node %0d: latency written with its link enabled", n));
          read_reg(n, LINK_LATENCY, data, done_edge);
          checks++;
          if (data != latency) fail($sformatf("node %0d: latency reads %0d after a refused write", n, data));
        end
        for (int n = 0; n < NODES; n++) write_reg(n, LINK_RX_ENABLE, 0);
        latency = values[v];
        for (int n = 0; n < NODES; n++) begin
          set_latency(n, latency);
          write_reg(n, LINK_RX_ENABLE, 32'(1 << PEER_LINK));
        end
        link_delay[0].set_range(1, latency - 1);
        link_delay[1].set_range(1, latency - 1);
        for (int n = 0; n < NODES; n++) program_chain(n);
        wait_cycles(30);
      end
      reset_spread();
      from = edge_count;
      chain_rounds(8);
      wait_cycles(2 * latency + 40);
      measure(0, from, edge_count, latency);
      measure(1, from, edge_count, latency);
      check_spread(latency, $sformatf("burst at L = %0d", latency));
      for (int n = 0; n < NODES; n++) check_link(n, $sformatf("L = %0d", latency));
    end
    final_checks(24);
  endtask

  // the smallest L: only the wire delay is on time, a delay of 2 is late
  task automatic test_min_latency();
    int unsigned late = 0;
    logic [31:0] data;
    latency = 2;
    link_delay[0].set_range(1, 2);
    link_delay[1].set_range(1, 1);
    bring_up(1'b0);
    program_sender(0);
    program_receiver(1);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    for (int round = 0; round < 40; round++) begin
      pin_pulse(0, 1 + $urandom_range(3));
      wait_cycles(10 + $urandom_range(30));
    end
    wait_cycles(40);
    measure(0, 0, edge_count, latency);
    foreach (link_delay[0].log[i]) if (link_delay[0].log[i].delay >= 2) late++;
    check_reg(1, LINK_DROP_COUNT, "smallest L", data);
    checks++;
    if (data[15:0] != late || late == 0) fail($sformatf("node 1 drop count %0d, %0d late messages sent", data[15:0], late));
    check_spread(latency, "L = 2");
    final_checks(20);
  endtask

  // Node 1 reset alone while node 0 sends. A read is set up in the first cycle after the reset,
  // node 1 is set up again, and the next periodic pulse aligns it while node 0 only checks.
  task automatic test_reset_one();
    logic [31:0] data;
    logic err;
    longint setup_edge;
    longint done_edge;
    int unsigned accesses;
    latency = 12 + $urandom_range(20);
    link_delay[0].set_range(1, latency - 1);
    link_delay[1].set_range(1, latency - 1);
    bring_up(1'b0);
    program_sender(0);
    program_receiver(1);
    wait_cycles(24);
    for (int n = 0; n < NODES; n++) arm(n);
    xtrig_density[0][0] = 20;
    wait_cycles(300);
    measure(0, 0, edge_count, latency);

    fork
      apply_reset(1, 3 + $urandom_range(5));
      begin
        accesses = first_access_checked;
        apb(1, 1'b0, LINK_STATUS, '0, data, err, setup_edge, done_edge, 1'b1);
      end
    join
    checks++;
    if (setup_edge != reset_edge[1] + 1 || first_access_checked != accesses + 1) begin
      fail($sformatf("the read after the reset was set up at %0d, the reset ended at %0d", setup_edge, reset_edge[1]));
    end
    if (err || data !== model[1].link_read_at(LINK_STATUS, done_edge - 3)) begin
      fail($sformatf("LINK_STATUS in the first cycle after the reset reads %08h (pslverr %0b), model %08h", data, err,
                     model[1].link_read_at(LINK_STATUS, done_edge - 3)));
    end
    wait_cycles(200);
    check_link(0, "peer reset");
    check_link(1, "after reset");

    // node 1 again, aligned by the next periodic pulse
    node_group(1);
    set_latency(1, latency);
    program_receiver(1);
    set_sync(1, 1'b1, 1'b0, load[1]);
    write_reg(1, LINK_RX_ENABLE, 32'(1 << PEER_LINK));
    wait_locked(1);
    arm(1);
    sync_pulse_at(next_period_edge(), 1);
    wait_cycles(SKEW_MAX + 4);
    checks++;
    if (model[0].link_sync_error() || !model[1].link_synced() || model[0].link_time() != model[1].link_time()) begin
      fail($sformatf("model: after the periodic pulse sync_error %0b, node 1 synced %0b, times %0d and %0d",
                     model[0].link_sync_error(), model[1].link_synced(), model[0].link_time(), model[1].link_time()));
    end
    reset_spread();
    begin
      longint from = edge_count;
      wait_cycles(400);
      xtrig_density[0][0] = 0;
      wait_cycles(latency + 40);
      measure(0, from, edge_count, latency);
    end
    check_spread(latency, "after the reset of node 1");
    final_checks(10);
  endtask

  task automatic run_test(input string name);
    case (name)
      "xlink2_skew": test_skew();
      "xlink2_wide_pulse": test_wide_pulse();
      "xlink2_miscalibrated": test_miscalibrated();
      "xlink2_realign": test_realign();
      "xlink2_latency_change": test_latency_change();
      "xlink2_min_latency": test_min_latency();
      "xlink2_reset_one": test_reset_one();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
