  // cross-trigger link: the block's own transmit port looped back to its receive links

  localparam logic [15:0] XLINK_SYNC = 16'h8000;
  localparam logic [15:0] XLINK_LATENCY = 16'h8004;
  localparam logic [15:0] XLINK_RX_ENABLE = 16'h8008;
  localparam logic [15:0] XLINK_STATUS = 16'h800C;
  localparam logic [15:0] XLINK_EVENTS = 16'h8010;
  localparam logic [15:0] XLINK_COMMAND = 16'h8014;
  localparam logic [15:0] XLINK_DROP_BASE = 16'h8020;
  localparam logic [15:0] XLINK_AGES_BASE = 16'h8030;
  localparam int unsigned XLINK_IRQ_SYNC_ERROR = 18;
  localparam int unsigned XLINK_IRQ_DROP = 19;
  localparam int unsigned XLINK_LOOP_LINK = 1;

  int unsigned xlink_latency;
  logic [7:0]  xlink_load;
  bit          xlink_continuous;
  logic [3:0]  xlink_rx_enable;
  longint      xlink_write_edge;
  int          xlink_spread_min;
  int          xlink_spread_max;
  int unsigned xlink_spread_count;
  int unsigned xlink_reads;

  // register access
  task automatic xlink_write(input logic [15:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] rdata;
    longint setup_edge;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err, setup_edge, xlink_write_edge);
  endtask

  task automatic xlink_set_latency(input int unsigned latency);
    logic err;
    xlink_write(XLINK_LATENCY, latency, err);
    checks++;
    if (err) fail($sformatf("latency %0d refused with every receive link disabled", latency));
    xlink_latency = latency;
  endtask

  task automatic xlink_set_rx(input logic [3:0] enable);
    logic err;
    xlink_write(XLINK_RX_ENABLE, {28'd0, enable}, err);
    xlink_rx_enable = enable;
  endtask

  task automatic xlink_set_sync(input bit enable, input bit continuous, input logic [7:0] load);
    logic err;
    xlink_write(XLINK_SYNC, {16'd0, load, 6'd0, continuous, enable}, err);
    xlink_load       = load;
    xlink_continuous = continuous;
  endtask

  // a sync pulse sampled high at `width` edges, the first of them the second edge after the call
  task automatic xlink_sync_pulse(input int unsigned width);
    @(negedge clk);
    sync_level = 1'b1;
    repeat (width) @(negedge clk);
    sync_level = 1'b0;
  endtask

  task automatic set_xtrig_link(input int unsigned i, input bit enable, input bit invert, input bit edge_detect,
                                input bit source, input logic [3:0] link_mask);
    write_reg(16'(pho_ref_top::REG_XTRIG_BASE + 4 * i),
              pho_ref_top::pack_xtrig(enable, invert, edge_detect, source, link_mask));
  endtask

  // a register of the link block against the model, as after edge W-3 for a read completing at W
  task automatic xlink_check_reg(input logic [15:0] addr, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(addr, data, setup_edge, done_edge);
    xlink_reads++;
    checks++;
    if (data !== model.link_read_at(addr, done_edge - 3)) begin
      fail($sformatf("%s: link register %04h reads %08h, model %08h after edge %0d", what, addr, data,
                     model.link_read_at(addr, done_edge - 3), done_edge - 3));
    end
  endtask

  task automatic xlink_check_all(input string what);
    xlink_check_reg(XLINK_SYNC, what);
    xlink_check_reg(XLINK_LATENCY, what);
    xlink_check_reg(XLINK_RX_ENABLE, what);
    xlink_check_reg(XLINK_STATUS, what);
    xlink_check_reg(XLINK_EVENTS, what);
    for (int i = 0; i < NUM_LINKS; i++) begin
      xlink_check_reg(16'(XLINK_DROP_BASE + 4 * i), what);
      xlink_check_reg(16'(XLINK_AGES_BASE + 4 * i), what);
    end
  endtask

  // Group 0 on lanes 0 to 3 without gaps, so that a word arrives in every cycle and two
  // completions in successive cycles keep their distance.
  task automatic xlink_phy();
    int unsigned skews[] = '{12, 0, 30, 7};
    phy_group(0, 4, skews, 100, 0, 1600, 24);
  endtask

  task automatic xlink_group();
    for (int l = 0; l < 4; l++) set_lane(l, 1'b0, 1'b0, 0);
    set_group(0, 0, 4, 64, 24, 1'b1);
    enable_group(0, 1'b1);
    set_matcher(NEVER, '0, '0, 8, 1'b1);
  endtask

  // one level on a cross-trigger input
  task automatic xlink_level(input int unsigned level, input int unsigned input_index, input int unsigned count,
                             input int unsigned timeout);
    logic [31:0] select[4];
    select[0] = select_xtrig(input_index);
    for (int s = 1; s < 4; s++) select[s] = select_lane(NEVER);
    set_level(level, select, 16'hAAAA, count, 0, 0, timeout, 0, 0);
  endtask

  // Level 0 on pin input 0 drives outputs 0 and 2, and the final level on link input 1 drives
  // output 1. Output 1 is left out of the link mask, so a release never loops again.
  task automatic xlink_chain(input int unsigned count, input bit invert, input bit edge_detect);
    xlink_level(0, 0, 1, 0);
    xlink_level(1, XLINK_LOOP_LINK, count, pho_ref_xlink::LATENCY_MAX + 100);
    set_seq(1, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 1);
    set_trig(2, 1'b1, 0);
    set_trig(3, 1'b0, 0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
    set_xtrig_link(XLINK_LOOP_LINK, 1'b1, invert, edge_detect, 1'b1, 4'b0001);
  endtask

  // reset, the group locked, the link synced with latency L and link 1 looped back
  task automatic xlink_bring_up(input int unsigned latency, input int unsigned delay_min, input int unsigned delay_max);
    xlink_phy();
    apply_reset(4);
    record_seen = 1'b1;
    xlink_group();
    xlink_set_latency(latency);
    xlink_set_sync(1'b1, 1'b0, 8'($urandom()));
    xlink_sync_pulse(1);
    wait_cycles(4);
    link_delay[XLINK_LOOP_LINK].set_range(delay_min, delay_max);
    link_delay[XLINK_LOOP_LINK].plan_mask = 4'b0001;
    link_loop[XLINK_LOOP_LINK] = 1'b1;
    xlink_set_rx(4'b0010);
    checks++;
    if (!model.link_synced()) fail("model: not synced after the first pulse");
    xlink_spread_min   = 1 << 30;
    xlink_spread_max   = -(1 << 30);
    xlink_spread_count = 0;
  endtask

  // pin input 0 sampled high at `width` edges from edge `first`
  task automatic xlink_pin_pulse(input int unsigned width, output longint first);
    @(negedge clk);
    first = edge_count + 2;
    xtrig_density[0] = 100;
    repeat (width) @(negedge clk);
    xtrig_density[0] = 0;
  endtask

  function automatic bit xlink_seen_at(input int unsigned out, input longint out_edge);
    foreach (seen[i]) if (seen[i].out == out && seen[i].out_edge == out_edge) return 1'b1;
    return 1'b0;
  endfunction

  // Every message of output 0 on the looped link: on time, output 1 pulses exactly L + 18
  // cycles after it was sent; late, it does not, and the message is counted as dropped.
  // Messages from `from_edge` on are checked, and the count of late ones is returned.
  function automatic int unsigned xlink_check_loop(input longint from_edge, input int unsigned latency,
                                                   output int unsigned on_time);
    int unsigned late = 0;
    on_time = 0;
    foreach (link_delay[XLINK_LOOP_LINK].log[i]) begin
      pho_link_delay::message_t message = link_delay[XLINK_LOOP_LINK].log[i];
      longint want = message.send_edge + latency + TRIGGER_LATENCY;
      if (message.send_edge < from_edge || !message.mask[0]) continue;
      checks++;
      if (message.delay <= latency - 1) begin
        on_time++;
        if (!xlink_seen_at(1, want)) begin
          fail($sformatf("looped trigger of edge %0d, delay %0d: no output 1 at edge %0d", message.send_edge,
                         message.delay, want));
        end else begin
          int spread = int'(want - TRIGGER_LATENCY - message.send_edge);
          xlink_spread_count++;
          if (spread < xlink_spread_min) xlink_spread_min = spread;
          if (spread > xlink_spread_max) xlink_spread_max = spread;
        end
      end else begin
        late++;
        if (xlink_seen_at(1, want)) begin
          fail($sformatf("late message of edge %0d, delay %0d, released at edge %0d", message.send_edge,
                         message.delay, want));
        end
      end
    end
    return late;
  endfunction

  function automatic int unsigned xlink_late_on(input int unsigned link, input longint from_edge,
                                               input int unsigned latency);
    int unsigned late = 0;
    foreach (link_delay[link].log[i]) begin
      if (link_delay[link].log[i].send_edge >= from_edge && link_delay[link].log[i].delay >= latency) late++;
    end
    return late;
  endfunction

  task automatic xlink_read_drops(input int unsigned link, input int unsigned want, input string what);
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    read_reg(16'(XLINK_DROP_BASE + 4 * link), data, setup_edge, done_edge);
    checks++;
    if (data[15:0] != want) fail($sformatf("%s: link %0d drop count %0d, %0d late messages were sent", what, link,
                                           data[15:0], want));
  endtask

  // a sweep of one message a delay over 1 to limit, each a chain of pin, output 0, the looped link
  // and output 1
  task automatic xlink_sweep(input int unsigned first, input int unsigned last, input int unsigned gap);
    longint c;
    for (int unsigned d = first; d <= last; d++) link_delay[XLINK_LOOP_LINK].planned.push_back(d);
    for (int unsigned d = first; d <= last; d++) begin
      xlink_pin_pulse(1, c);
      wait_cycles(xlink_latency + gap + $urandom_range(9));
    end
    // the late message leaves the final level waiting for its timeout
    command(CMD_REARM);
    wait_cycles(4);
    checks++;
    if (link_delay[XLINK_LOOP_LINK].planned.size() != 0) begin
      fail($sformatf("%0d planned delays left unsent", link_delay[XLINK_LOOP_LINK].planned.size()));
      link_delay[XLINK_LOOP_LINK].planned.delete();
    end
  endtask

  // the measured link latency of the looped messages at one L, printed, then started again
  function automatic void xlink_check_spread();
    $display("%s: link latency over %0d looped messages from %0d to %0d cycles at L = %0d, spread %0d", test_name,
             xlink_spread_count, xlink_spread_min, xlink_spread_max, xlink_latency,
             (xlink_spread_count == 0) ? 0 : xlink_spread_max - xlink_spread_min);
    checks++;
    if (xlink_spread_count == 0 || xlink_spread_min != int'(xlink_latency) || xlink_spread_max != int'(xlink_latency)) begin
      fail($sformatf("link latency from %0d to %0d at L = %0d", xlink_spread_min, xlink_spread_max, xlink_latency));
    end
    xlink_spread_min   = 1 << 30;
    xlink_spread_max   = -(1 << 30);
    xlink_spread_count = 0;
  endfunction

  // every on-time delay and the first late one at a small L, jitter, then the same edges at L = 63
  task automatic test_xlink_delays();
    int unsigned latency = 8 + $urandom_range(8);
    int unsigned on_time;
    int unsigned late;
    int unsigned late_total;
    logic err;
    longint c;
    xlink_bring_up(latency, 1, latency - 1);
    xlink_chain(1, 1'b0, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);

    xlink_sweep(1, latency, 90);
    for (int round = 0; round < 24; round++) begin
      xlink_pin_pulse(1, c);
      wait_cycles(latency + 60 + $urandom_range(30));
    end
    wait_cycles(latency + 40);
    late = xlink_check_loop(0, latency, on_time);
    checks++;
    if (late != 1 || on_time != latency - 1 + 24) begin
      fail($sformatf("%0d looped messages on time and %0d late, wanted %0d and 1", on_time, late, latency - 1 + 24));
    end
    late_total = xlink_late_on(XLINK_LOOP_LINK, 0, latency);
    checks++;
    if (late_total != 1) fail($sformatf("%0d late messages on the looped link at L = %0d, one planned", late_total, latency));
    xlink_read_drops(XLINK_LOOP_LINK, late_total, "small L");
    xlink_check_all("small L");
    xlink_check_spread();

    // L is refused while the link is enabled, then taken with it disabled
    xlink_write(XLINK_LATENCY, 63, err);
    checks++;
    if (!err) fail("latency written with receive link 1 enabled");
    xlink_set_rx(4'b0000);
    xlink_set_latency(63);
    link_delay[XLINK_LOOP_LINK].set_range(1, 62);
    xlink_set_rx(4'b0010);
    wait_cycles(4);
    begin
      longint from = edge_count;
      xlink_sweep(60, 63, 90);
      wait_cycles(63 + 40);
      late = xlink_check_loop(from, 63, on_time);
      checks++;
      if (late != 1 || on_time != 3) fail($sformatf("at L = 63 %0d looped messages on time and %0d late", on_time, late));
      late_total += xlink_late_on(XLINK_LOOP_LINK, from, 63);
    end
    xlink_read_drops(XLINK_LOOP_LINK, late_total, "L = 63");
    xlink_check_all("L = 63");
    xlink_check_spread();
    final_checks(2 * (latency + 24 + 4));
  endtask

  // Invert and edge_detect on a release of two successive cycles: outputs 0 and 2 pulse at
  // edges c+18 and c+19, both in the link mask. Output 1 then pulses at
  //   plain, count 2:            n+1 + 18
  //   edge_detect, count 1:      n + 18
  //   invert, count 1:           c+2 + 18 (the inverted link is high at once)
  //   invert and edge_detect:    n+2 + 18 (the inverted value rises after the release)
  // with n = c + 18 + L, because the final level enters after level 1 completes in c+1.
  task automatic test_xlink_edges();
    int unsigned latency = 6 + $urandom_range(10);
    int unsigned counts[4] = '{2, 1, 1, 1};
    int unsigned hits = 0;
    xlink_bring_up(latency, 1, latency - 1);
    link_delay[XLINK_LOOP_LINK].plan_mask = '0;
    xlink_level(0, 0, 1, 0);
    xlink_level(1, 0, 1, 0);
    set_seq(2, 1'b1);
    set_trig(0, 1'b1, 0);
    set_trig(1, 1'b1, 2);
    set_trig(2, 1'b1, 1);
    set_trig(3, 1'b0, 0);
    set_xtrig(0, 1'b1, 1'b0, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    xtrig_density[XLINK_LOOP_LINK] = 50;

    for (int round = 0; round < 16; round++) begin
      int unsigned mode = round % 4;
      bit invert = mode >= 2;
      bit edge_detect = mode == 1 || mode == 3;
      longint c;
      longint want;
      xlink_level(2, XLINK_LOOP_LINK, counts[mode], latency + 60);
      set_xtrig_link(XLINK_LOOP_LINK, 1'b1, invert, edge_detect, 1'b1, 4'b0101);
      command(CMD_COMMIT);
      wait_cycles(24);
      command((round == 0) ? CMD_ARM : CMD_REARM);
      wait_cycles(4 + $urandom_range(8));
      xlink_pin_pulse(2, c);
      wait_cycles(2 * latency + 80);
      case (mode)
        0: want = c + 18 + latency + 1;
        1: want = c + 18 + latency;
        2: want = c + 2;
        default: want = c + 18 + latency + 2;
      endcase
      want += TRIGGER_LATENCY;
      checks++;
      if (!xlink_seen_at(1, want)) begin
        string near = "";
        foreach (seen[i]) if (seen[i].out_edge >= c && seen[i].out_edge < c + 120) near = {near, $sformatf(" %0d:%0d", seen[i].out, seen[i].out_edge - c)};
        fail($sformatf("round %0d invert %0b edge_detect %0b: no output 1 at edge %0d for the pulse sampled at %0d, outputs:edges after it%s",
                       round, invert, edge_detect, want, c, near));
      end else begin
        hits++;
      end
    end
    xtrig_density[XLINK_LOOP_LINK] = 0;
    $display("%s: %0d of 16 rounds released on their edge (L = %0d)", test_name, hits, latency);
    xlink_check_all("end");
    final_checks(16 * 3);
  endtask

  // a commit whose write completes at edge target, so that it acts on reference cycle target
  task automatic xlink_commit_at(input longint target, output bit landed);
    longint done_edge;
    landed = 1'b0;
    if (edge_count >= target - 5) return;
    while (edge_count < target - 5) @(negedge clk);
    write_timed(pho_ref_top::REG_CONTROL, CMD_COMMIT, done_edge);
    landed = done_edge == target;
  endtask

  // Commits that change `source` of input 1 in the cycle of a release and next to it. Level 0
  // takes input 1 alone, because a commit enters level 0 in its cycle. The testbench stands in
  // for a peer with the same link time and sends one message a round, and the pin of input 1 is
  // high around the release in half of the rounds. Three commits in a release keep the source.
  task automatic test_xlink_commit_release();
    int unsigned latency = 12 + $urandom_range(12);
    int unsigned landed_count = 0;
    int unsigned on_release = 0;
    bit source = 1'b0;
    xlink_bring_up(latency, 2, latency - 1);
    link_delay[XLINK_LOOP_LINK].ignore_tx = 1'b1;
    xlink_level(0, XLINK_LOOP_LINK, 1, 0);
    set_seq(0, 1'b1);
    set_trig(0, 1'b0, 0);
    set_trig(1, 1'b1, 0);
    set_trig(2, 1'b0, 0);
    set_trig(3, 1'b0, 0);
    set_xtrig(0, 1'b0, 1'b0, 1'b0);
    set_xtrig_link(XLINK_LOOP_LINK, 1'b1, 1'b0, 1'b0, source, 4'b0001);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);

    for (int round = 0; round < 24; round++) begin
      int delta = (round % 3) - 1;
      bit pin = round[2];
      bit edge_detect = round[3];
      bit flip = !(round == 7 || round == 16 || round == 19);
      bit landed;
      longint t;
      longint n;
      int unsigned meets = model.link_commit_meets.size();

      // the other source first, then the new one in the shadow
      set_xtrig_link(XLINK_LOOP_LINK, 1'b1, 1'b0, edge_detect, source, 4'b0001);
      command(CMD_COMMIT);
      wait_cycles(24);
      if (flip) source = !source;
      set_xtrig_link(XLINK_LOOP_LINK, 1'b1, 1'b0, edge_detect, source, 4'b0001);
      wait_cycles(24);

      // one message of the link time of edge t, released in cycle n = t + L
      @(negedge clk);
      t = edge_count;
      n = t + latency;
      link_delay[XLINK_LOOP_LINK].inject(t, 4'(1 + 2 * $urandom_range(7)), model.link_time(),
                                         2 + $urandom_range(latency - 3));
      fork
        if (pin) begin
          while (edge_count < n - 3) @(negedge clk);
          xtrig_density[XLINK_LOOP_LINK] = 100;
          repeat (3) @(negedge clk);
          xtrig_density[XLINK_LOOP_LINK] = 0;
        end
        xlink_commit_at(n + delta, landed);
      join
      if (landed) landed_count++;
      if (landed && delta == 0) on_release++;
      wait_cycles(latency + 40);
      checks++;
      if (landed && delta == 0 && flip && model.link_commit_meets.size() == meets) begin
        fail($sformatf("model: the commit at %0d did not meet the release of cycle %0d", n + delta, n));
      end

      // In the commit cycle the new source decides: the release is an event, or the pin, high
      // since n-1, is one without edge_detect.
      if (landed && delta == 0) begin
        bit want = source || (pin && !edge_detect);
        checks++;
        if (xlink_seen_at(1, n + TRIGGER_LATENCY) != want) begin
          fail($sformatf("commit of source %0b in release cycle %0d (pin %0b, edge_detect %0b): output 1 at %0d %0b, wanted %0b",
                         source, n, pin, edge_detect, n + TRIGGER_LATENCY, !want, want));
        end
      end
    end
    $display("%s: %0d of 24 commits landed where aimed, %0d on the release cycle, %0d releases met a commit of source, %0d one that kept it",
             test_name, landed_count, on_release, model.link_commit_meets.size(),
             model.link_commit_meet_total - model.link_commit_meets.size());
    checks++;
    if (on_release < 8 || model.link_commit_meets.size() < 5 || model.link_commit_meet_total < model.link_commit_meets.size() + 2) begin
      fail($sformatf("only %0d commits landed on a release", on_release));
    end
    xlink_check_all("end");
    final_checks(8);
  endtask

  // the registers of the link block, and L refused with a link enabled or below 2
  task automatic test_xlink_registers();
    logic [31:0] data;
    longint setup_edge;
    longint done_edge;
    logic err;
    longint c;
    int unsigned refused[] = '{0, 1, 64, 66, 32'h0001_0002};
    int unsigned taken[] = '{2, 63, 17, 40};
    xlink_phy();
    apply_reset(4);
    record_seen = 1'b1;
    check_id();

    // reset values
    read_reg(XLINK_LATENCY, data, setup_edge, done_edge);
    checks++;
    if (data !== 32'd63) fail($sformatf("LINK_LATENCY reads %08h after reset", data));
    xlink_latency = 63;
    xlink_check_all("reset");

    // L below 2 refused, 2 to 63 taken
    foreach (refused[i]) begin
      xlink_write(XLINK_LATENCY, refused[i], err);
      checks++;
      if (!err) fail($sformatf("latency %0d taken", refused[i]));
      read_reg(XLINK_LATENCY, data, setup_edge, done_edge);
      checks++;
      if (data[5:0] != 6'(xlink_latency)) fail($sformatf("latency %0d changed the register to %0d", refused[i], data[5:0]));
    end
    foreach (taken[i]) begin
      xlink_set_latency(taken[i]);
      read_reg(XLINK_LATENCY, data, setup_edge, done_edge);
      checks++;
      if (data[5:0] != 6'(taken[i])) fail($sformatf("latency %0d reads %0d", taken[i], data[5:0]));
    end

    // refused with any receive link enabled, also for a value that is legal
    for (int i = 0; i < NUM_LINKS; i++) begin
      xlink_set_rx(4'(1 << i));
      xlink_write(XLINK_LATENCY, 5 + i, err);
      checks++;
      if (!err) fail($sformatf("latency written with receive link %0d enabled", i));
      xlink_write(XLINK_LATENCY, 1, err);
      checks++;
      if (!err) fail($sformatf("latency 1 taken with receive link %0d enabled", i));
      read_reg(XLINK_LATENCY, data, setup_edge, done_edge);
      checks++;
      if (data[5:0] != 6'(xlink_latency)) fail($sformatf("latency changed with receive link %0d enabled", i));
    end
    xlink_set_rx(4'b1111);
    xlink_check_all("all enabled");
    xlink_set_rx(4'b0000);
    xlink_set_latency(2);

    // settings read back
    xlink_set_sync(1'b1, 1'b1, 8'hA5);
    xlink_check_all("sync set");
    xlink_set_sync(1'b0, 1'b0, 8'h00);
    xlink_write(XLINK_SYNC, 32'hFFFF_FFFF, err);
    xlink_check_all("all ones");

    // drops while unsynced count on an enabled link, and the events and interrupt bits follow
    xlink_set_sync(1'b0, 1'b0, 8'h10);
    xlink_group();
    xlink_chain(1, 1'b0, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);
    write_reg(pho_ref_top::REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    link_delay[XLINK_LOOP_LINK].set_range(1, 1);
    link_loop[XLINK_LOOP_LINK] = 1'b1;
    xlink_set_rx(4'b0010);
    xlink_set_sync(1'b1, 1'b0, 8'h10);
    xlink_sync_pulse(1);
    wait_cycles(4);
    xlink_pin_pulse(1, c);
    wait_cycles(40);
    xlink_check_all("synced");

    // a second pulse off the link time sets sync_error
    xlink_sync_pulse(1);
    wait_cycles(4);
    xlink_check_all("second pulse");
    read_reg(pho_ref_top::REG_IRQ_STATUS, data, setup_edge, done_edge);
    checks++;
    if (data[XLINK_IRQ_SYNC_ERROR] !== model.link_sync_error()) fail($sformatf("IRQ_STATUS reads %08h", data));
    write_reg(XLINK_EVENTS, 32'h0000_00F1);
    xlink_check_all("events cleared");

    // a message in flight when sync_enable is cleared arrives unsynced, and is dropped
    xlink_set_rx(4'b0000);
    xlink_set_latency(40);
    link_delay[XLINK_LOOP_LINK].set_range(39, 39);
    xlink_set_rx(4'b0010);
    wait_cycles(100);
    xlink_pin_pulse(1, c);
    wait_cycles(TRIGGER_LATENCY + 6);
    xlink_set_sync(1'b0, 1'b0, 8'h10);
    wait_cycles(60);
    xlink_check_all("unsynced");
    xlink_read_drops(XLINK_LOOP_LINK, 1, "unsynced");
    write_reg(XLINK_COMMAND, 32'h0000_0F0F);
    wait_cycles(2);
    xlink_check_all("cleared");
    final_checks(0);
  endtask

  // sync modes in one block: a one-shot pulse off the time, continuous pulses that realign with
  // messages in the ring, a load that keeps the time, and messages while unsynced
  task automatic test_xlink_sync();
    int unsigned latency = 20 + $urandom_range(20);
    xlink_bring_up(latency, 1, latency - 1);
    link_delay[XLINK_LOOP_LINK].plan_mask = '0;
    xlink_chain(1, 1'b0, 1'b0);
    command(CMD_COMMIT);
    wait_locked(0, 600);
    command(CMD_ARM);
    write_reg(pho_ref_top::REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    xtrig_density[0] = 10;

    // one-shot: later pulses only checked
    for (int round = 0; round < 4; round++) begin
      wait_cycles(100 + $urandom_range(200));
      xlink_sync_pulse(1 + $urandom_range(3));
    end
    xlink_check_all("one-shot");

    // continuous: every pulse aligns, some in the cycle of a message, one wide
    xlink_set_sync(1'b1, 1'b1, xlink_load);
    for (int round = 0; round < 8; round++) begin
      wait_cycles(80 + $urandom_range(200));
      if (round == 3) xlink_sync_pulse(5);
      else xlink_sync_pulse(1);
    end
    xlink_check_all("continuous");

    // a pulse exactly 256 cycles after the last load keeps the time
    begin
      longint last = edge_count;
      while (model.link_time() != 8'(xlink_load - 2)) @(negedge clk);
      sync_level = 1'b1;
      @(negedge clk);
      sync_level = 1'b0;
      wait_cycles(40);
    end
    xlink_check_all("kept time");

    // unsynced: messages are dropped and counted
    xlink_set_sync(1'b0, 1'b0, xlink_load);
    wait_cycles(300);
    xlink_set_sync(1'b1, 1'b0, xlink_load);
    wait_cycles(200);
    xlink_sync_pulse(1);
    wait_cycles(300);
    xtrig_density[0] = 0;
    wait_cycles(latency + 60);
    xlink_check_all("end");
    final_checks(4);
  endtask

  // Link draws of the random test and the regression mix. They come from a generator of their
  // own, so that a run without the link keeps the draws and the timing of the rest.
  int unsigned xlink_percent;
  bit          xlink_random_active;
  int unsigned xlink_draw_state;
  bit          xlink_sync_held_off;
  int unsigned xlink_random_pulses;
  int unsigned xlink_random_sync_offs;
  int unsigned xlink_random_delay_changes;
  int unsigned xlink_random_latency_changes;
  int unsigned xlink_random_mode_changes;
  int unsigned xlink_random_commands;

  function automatic int unsigned xlink_draw(input int unsigned high);
    xlink_draw_state ^= xlink_draw_state << 13;
    xlink_draw_state ^= xlink_draw_state >> 17;
    xlink_draw_state ^= xlink_draw_state << 5;
    return xlink_draw_state % (high + 1);
  endfunction

  // delays mostly on time, with late ones on some links
  function automatic void xlink_random_delays(input int unsigned link);
    int unsigned low = 1 + xlink_draw(xlink_latency - 1);
    int unsigned high = low + xlink_draw(6);
    if (xlink_draw(3) != 0 && high > xlink_latency - 1) high = (low > xlink_latency - 1) ? low : xlink_latency - 1;
    link_delay[link].set_range(low, high);
    link_delay[link].plan_mask = '0;
  endfunction

  // before the first commit: L, sync mode and load, looped links and link sources of inputs
  task automatic xlink_random_setup();
    int unsigned seed;
    logic [3:0] enable = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("xlink_percent=%d", xlink_percent)) xlink_percent = 50;
    xlink_draw_state = seed * 32'h9E37_79B9 ^ 32'h5A17_C3E1;
    if (xlink_draw_state == 0) xlink_draw_state = 1;
    xlink_random_active          = xlink_draw(99) < xlink_percent;
    xlink_sync_held_off          = 1'b0;
    xlink_random_pulses          = 0;
    xlink_random_sync_offs       = 0;
    xlink_random_delay_changes   = 0;
    xlink_random_latency_changes = 0;
    xlink_random_mode_changes    = 0;
    xlink_random_commands        = 0;
    if (!xlink_random_active) return;

    xlink_set_latency(xlink_draw(1) ? 2 + xlink_draw(14) : 16 + xlink_draw(47));
    xlink_set_sync(1'b1, xlink_draw(1), 8'(xlink_draw(255)));
    for (int i = 0; i < NUM_LINKS; i++) begin
      link_loop[i] = xlink_draw(3) != 0;
      xlink_random_delays(i);
      enable[i] = link_loop[i] || xlink_draw(3) == 0;
    end
    for (int i = 0; i < NUM_XTRIG; i++) begin
      if (xlink_draw(1)) set_xtrig_link(i, xlink_draw(3) != 0, xlink_draw(1), xlink_draw(1), 1'b1, 4'(1 + xlink_draw(14)));
    end
    xlink_sync_pulse(1 + xlink_draw(2));
    wait_cycles(3);
    xlink_set_rx(enable);
    $display("xlink random setup: L %0d, %s, rx_enable %b, loops %0b%0b%0b%0b", xlink_latency,
             xlink_continuous ? "continuous" : "one-shot", enable, link_loop[3], link_loop[2], link_loop[1], link_loop[0]);
  endtask

  // one traffic step: now and then a sync pulse, sync_enable off or on, new delays, a change of
  // L, a change of mode, or commands with the registers read back
  task automatic xlink_random_tick();
    int unsigned pick;
    logic err;
    if (!xlink_random_active) return;
    pick = xlink_draw(999);
    if (pick < 15) begin
      xlink_sync_pulse(1 + xlink_draw(3));
      xlink_random_pulses++;
    end else if (pick < 20 || (xlink_sync_held_off && pick < 60)) begin
      xlink_sync_held_off = !xlink_sync_held_off;
      xlink_set_sync(!xlink_sync_held_off, xlink_continuous, xlink_load);
      xlink_random_sync_offs++;
    end else if (pick < 26) begin
      xlink_random_delays(xlink_draw(NUM_LINKS - 1));
      xlink_random_delay_changes++;
    end else if (pick < 29) begin
      logic [3:0] enable = xlink_rx_enable;
      if (enable != '0) begin
        xlink_write(XLINK_LATENCY, 2 + xlink_draw(61), err);
        checks++;
        if (!err) fail("latency written with a receive link enabled");
      end
      xlink_set_rx('0);
      xlink_set_latency(2 + xlink_draw(61));
      for (int i = 0; i < NUM_LINKS; i++) xlink_random_delays(i);
      xlink_set_rx(enable);
      xlink_random_latency_changes++;
    end else if (pick < 32) begin
      xlink_set_sync(!xlink_sync_held_off, !xlink_continuous, xlink_load);
      xlink_random_mode_changes++;
    end else if (pick < 37) begin
      write_reg(XLINK_EVENTS, {24'd0, 4'(xlink_draw(15)), 3'd0, 1'(xlink_draw(1))});
      write_reg(XLINK_COMMAND, {20'd0, 4'(xlink_draw(15)), 4'd0, 4'(xlink_draw(15))});
      xlink_check_all("traffic");
      xlink_random_commands++;
    end
  endtask

  task automatic xlink_random_final();
    if (!xlink_random_active) return;
    wait_cycles(80);
    xlink_check_all("end");
    $display("xlink random: %0d pulses, %0d sync_enable changes, %0d delay changes, %0d latency changes, %0d mode changes, %0d commands, %0d messages sent and checked",
             xlink_random_pulses, xlink_random_sync_offs, xlink_random_delay_changes, xlink_random_latency_changes,
             xlink_random_mode_changes, xlink_random_commands, link_tx_sent);
  endtask

  // the mix's link counter line, added up by the regression script like the others
  function automatic void xlink_regress_counters();
    string line = "regress: xlink counters";
    string names[$] = '{"xlink_runs", "xlink_sent", "xlink_released", "xlink_age_well", "xlink_age_limit",
                        "xlink_age_over", "xlink_drop_late", "xlink_drop_unsynced", "xlink_drop_cleared",
                        "xlink_align_one_shot", "xlink_align_continuous", "xlink_sync_errors",
                        "xlink_source_events", "xlink_release_commits", "xlink_latency_changes"};
    longint unsigned values[$];
    longint unsigned released = 0;
    longint unsigned drops[pho_ref_xlink::CAUSES] = '{0, 0, 0};
    for (int i = 0; i < NUM_LINKS; i++) begin
      released += model.link.released_total[i];
      for (int c = 0; c < pho_ref_xlink::CAUSES; c++) drops[c] += model.link.drop_total[i][c];
    end
    values = '{xlink_random_active, model.link.sent_total, released, model.link_age_class_total[0],
               model.link_age_class_total[1], model.link_age_class_total[2], drops[pho_ref_xlink::DROP_LATE],
               drops[pho_ref_xlink::DROP_UNSYNCED], drops[pho_ref_xlink::DROP_CLEARED], model.link_align_mode_total[0],
               model.link_align_mode_total[1], model.link.sync_error_total, model.link_source_events,
               model.link_commit_meet_total, xlink_random_latency_changes};
    foreach (names[i]) line = {line, $sformatf(" %s=%0d", names[i], values[i])};
    $display("%s", line);
  endfunction

  task automatic run_xlink_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "xlink_delays": test_xlink_delays();
      "xlink_edges": test_xlink_edges();
      "xlink_commit_release": test_xlink_commit_release();
      "xlink_registers": test_xlink_registers();
      "xlink_sync": test_xlink_sync();
      default: found = 1'b0;
    endcase
  endtask
