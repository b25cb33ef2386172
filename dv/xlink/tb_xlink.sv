package pho_xlink_tb_pkg;
  `include "pho_ref_xlink.svh"
endpackage

module tb_xlink;
  import pho_pkg::*;
  import pho_xlink_tb_pkg::*;

  localparam int unsigned LINKS = pho_ref_xlink::LINKS;
  localparam int unsigned OUTPUTS = pho_ref_xlink::OUTPUTS;
  localparam int unsigned TIME_W = pho_ref_xlink::TIME_W;
  localparam int unsigned TIMES = pho_ref_xlink::TIMES;
  localparam int unsigned LATENCY_MIN = pho_ref_xlink::LATENCY_MIN;
  localparam int unsigned LATENCY_MAX = pho_ref_xlink::LATENCY_MAX;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // unit inputs
  logic                                  rst_n;
  logic                                  sync_in;
  logic              [OUTPUTS-1:0]       trig;
  logic              [  LINKS-1:0]       rx_valid;
  logic              [  LINKS-1:0][OUTPUTS-1:0] rx_mask;
  logic              [  LINKS-1:0][ TIME_W-1:0] rx_tag;
  logic                                  sync_enable;
  logic                                  continuous;
  logic              [ TIME_W-1:0]       sync_load;
  logic              [  LINKS-1:0]       rx_enable;
  logic              [LINK_LATENCY_W-1:0] latency;
  logic              [  LINKS-1:0]       clear_ages;
  logic              [  LINKS-1:0]       clear_drops;
  pho_xlink_cfg_t                        cfg;
  pho_xlink_cmd_t                        cmd;
  pho_link_message_t [  LINKS-1:0]       rx;

  // unit outputs
  pho_link_message_t                     tx;
  logic              [  LINKS-1:0][OUTPUTS-1:0] release_mask;
  pho_xlink_status_t                     status;

  always_comb begin
    cfg.sync_enable = sync_enable;
    cfg.continuous  = continuous;
    cfg.sync_load   = sync_load;
    cfg.latency     = latency;
    cfg.rx_enable   = rx_enable;
    cmd.clear_ages  = clear_ages;
    cmd.clear_drops = clear_drops;
    for (int i = 0; i < LINKS; i++) begin
      rx[i].valid = rx_valid[i];
      rx[i].mask  = rx_mask[i];
      rx[i].tag   = rx_tag[i];
    end
  end

  pho_xlink u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_xlink_cfg      (cfg),
      .regs_xlink_cmd      (cmd),
      .sync_xlink_pulse    (sync_in),
      .io_xlink_trigger_s17(trig),
      .xlink_peer_message  (tx),
      .peer_xlink_message  (rx),
      .xlink_io_release_s0 (release_mask),
      .xlink_regs_status   (status)
  );

  pho_ref_xlink                       model;
  pho_ref_xlink::message_t            arrivals     [LINKS][longint];
  longint                             last_arrival [LINKS];
  longint                             cycle;
  int                                 errors;
  longint                             checks;
  longint                             released_bits;
  longint                             sent_messages;

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // every output against the model after each edge; the unit gives the sticky bits of the
  // register file as events one edge ahead of them
  function automatic void check_outputs();
    checks++;
    if (tx.valid !== model.tx.valid || tx.mask !== model.tx.mask || tx.tag !== model.tx.tag) begin
      fail($sformatf("tx valid %b mask %b tag %0d, expected %b %b %0d", tx.valid, tx.mask, tx.tag,
                     model.tx.valid, model.tx.mask, model.tx.tag));
    end
    for (int i = 0; i < LINKS; i++) begin
      if (release_mask[i] !== model.release_mask[i]) begin
        fail($sformatf("link %0d released %b, expected %b (link time %0d)", i, release_mask[i],
                       model.release_mask[i], model.link_time));
      end
      released_bits += $countones(model.release_mask[i]);
    end
    if (status.synced !== model.synced || status.link_time !== model.link_time) begin
      fail($sformatf("synced %b link time %0d, expected %b %0d", status.synced, status.link_time,
                     model.synced, model.link_time));
    end
    if (status.pulse_time !== model.pulse_time ||
        status.sync_error_event !== model.sync_error_event()) begin
      fail($sformatf("pulse time %0d sync error event %b, expected %0d %b", status.pulse_time,
                     status.sync_error_event, model.pulse_time, model.sync_error_event()));
    end
    check_link_status("");
  endfunction

  function automatic void check_link_status(string where);
    for (int i = 0; i < LINKS; i++) begin
      pho_link_status_t link;
      link = status.link[i];
      checks++;
      if (link.drop_count !== 16'(model.drop_count[i]) ||
          link.drop_event !== model.drop_event(i)) begin
        fail($sformatf("%slink %0d drops %0d event %b, expected %0d %b", where, i,
                       link.drop_count, link.drop_event, model.drop_count[i],
                       model.drop_event(i)));
      end
      if (link.ages.seen !== model.age_seen[i] || link.ages.min_age !== model.min_age[i] ||
          link.ages.max_age !== model.max_age[i]) begin
        fail($sformatf("%slink %0d ages %0d to %0d seen %b, expected %0d to %0d %b", where, i,
                       link.ages.min_age, link.ages.max_age, link.ages.seen,
                       model.min_age[i], model.max_age[i], model.age_seen[i]));
      end
    end
  endfunction

  // one edge: the inputs set before it, the model stepped at it, the outputs checked after it
  task automatic tick();
    pho_ref_xlink::links_t sampled;
    for (int i = 0; i < LINKS; i++) begin
      if (arrivals[i].exists(cycle + 1)) begin
        rx_valid[i] = 1'b1;
        rx_mask[i]  = arrivals[i][cycle+1].mask;
        rx_tag[i]   = arrivals[i][cycle+1].tag;
        arrivals[i].delete(cycle + 1);
      end
      sampled[i].valid = rx_valid[i];
      sampled[i].mask  = rx_mask[i];
      sampled[i].tag   = rx_tag[i];
    end
    model.sync_enable = sync_enable;
    model.continuous  = continuous;
    model.sync_load   = sync_load;
    model.rx_enable   = rx_enable;
    model.latency     = latency;
    if (clear_ages != '0 || clear_drops != '0) begin
      void'(model.write(16'h8014, {20'd0, clear_drops, 4'd0, clear_ages}));
    end

    @(posedge clk);
    cycle++;
    void'(model.step(sync_in, trig, sampled));
    if (model.tx.valid) sent_messages++;

    @(negedge clk);
    check_outputs();
    trig             = '0;
    rx_valid         = '0;
    rx_mask          = LINKS * OUTPUTS'($urandom());
    rx_tag           = LINKS * TIME_W'($urandom());
    clear_ages       = '0;
    clear_drops      = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // a message on the link in the next cycle, judged with the given age
  task automatic send_now(int unsigned link, int unsigned age, logic [OUTPUTS-1:0] mask);
    rx_valid[link] = 1'b1;
    rx_mask[link]  = mask;
    rx_tag[link]   = model.next_link_time() - TIME_W'(age);
  endtask

  // a message for a later cycle, kept in order behind the link's last one
  function automatic void schedule(int unsigned link, longint arrival, logic [TIME_W-1:0] tag,
                                   logic [OUTPUTS-1:0] mask);
    pho_ref_xlink::message_t message;
    if (arrival <= last_arrival[link]) arrival = last_arrival[link] + 1;
    message.valid        = 1'b1;
    message.mask         = mask;
    message.tag          = tag;
    arrivals[link][arrival] = message;
    last_arrival[link]   = arrival;
  endfunction

  function automatic logic [OUTPUTS-1:0] any_mask();
    return OUTPUTS'($urandom_range((1 << OUTPUTS) - 1, 1));
  endfunction

  // With noise, messages and a high sync_in arrive during the reset, and sync_in stays high
  // into the first edge after it.
  task automatic reset_all(bit noise = 1'b0);
    rst_n            = 1'b0;
    sync_in          = noise;
    trig             = noise ? '1 : '0;
    rx_valid         = noise ? '1 : '0;
    rx_mask          = '1;
    rx_tag           = '0;
    sync_enable      = noise;
    continuous       = 1'b0;
    sync_load        = '0;
    rx_enable        = noise ? '1 : '0;
    latency          = 6'(LATENCY_MAX);
    clear_ages       = '0;
    clear_drops      = '0;
    model.reset();
    for (int i = 0; i < LINKS; i++) begin
      arrivals[i].delete();
      last_arrival[i] = cycle;
    end
    repeat (2) begin
      @(posedge clk);
      #3;
      check_reset_outputs();
      rx_tag = LINKS * TIME_W'($urandom());
    end
    @(negedge clk);
    rx_valid = '0;
    trig     = '0;
    rst_n    = 1'b1;
  endtask

  function automatic void check_reset_outputs();
    checks++;
    if (tx !== '0 || release_mask !== '0 || status.synced !== 1'b0 || status.link_time !== '0 ||
        status.pulse_time !== '0 || status.sync_error_event !== 1'b0) begin
      fail($sformatf("in reset: tx %h released %h synced %b link time %0d pulse time %0d", tx,
                     release_mask, status.synced, status.link_time, status.pulse_time));
    end
    check_link_status("in reset: ");
  endfunction

  // a sync pulse of the given width, starting at the next edge
  task automatic pulse(int unsigned width = 1);
    sync_in = 1'b1;
    idle(width);
    sync_in = 1'b0;
  endtask

  // synced with the link time at load after the load edge
  task automatic align(logic [TIME_W-1:0] load, logic continuous_mode = 1'b0);
    sync_enable = 1'b1;
    continuous  = continuous_mode;
    sync_load   = load;
    pulse();
    idle(1);
    if (!model.synced) fail("align: not synced after the pulse");
  endtask

  // cycles until the link time after an edge is the given value
  function automatic int unsigned cycles_to(logic [TIME_W-1:0] target);
    return int'(TIME_W'(target - model.link_time));
  endfunction

  // every age up to the on-time limit and beyond it, on every link, for a few latencies
  task automatic run_ages();
    int unsigned latencies[5] = '{LATENCY_MIN, 3, 17, 40, LATENCY_MAX};
    foreach (latencies[n]) begin
      int unsigned limit;
      sync_enable = 1'b0;
      rx_enable   = '0;
      idle(2);
      latency   = 6'(latencies[n]);
      rx_enable = '1;
      align(TIME_W'($urandom()));
      limit = latencies[n] - 1;
      for (int age = 0; age <= int'(limit) + 2; age++) begin
        int unsigned        link_age[LINKS];
        logic [OUTPUTS-1:0] mask    [LINKS];
        longint             sent;
        link_age = '{age, (age <= int'(limit)) ? limit - age : TIMES - 1, limit + 1, TIMES - 1 - age};
        for (int i = 0; i < LINKS; i++) begin
          mask[i] = (i == 1 && age % 5 == 4) ? '0 : any_mask();
          send_now(i, link_age[i], mask[i]);
        end
        sent = cycle + 1;
        for (int c = 0; c < int'(latencies[n]) + 2; c++) begin
          tick();
          for (int i = 0; i < LINKS; i++) begin
            logic [OUTPUTS-1:0] expected;
            expected = (link_age[i] <= limit && cycle == sent + latencies[n] - link_age[i]) ?
                mask[i] : '0;
            if (release_mask[i] !== expected) begin
              fail($sformatf("L %0d link %0d age %0d: released %b %0d cycles after arrival",
                             latencies[n], i, link_age[i], release_mask[i], cycle - sent));
            end
          end
        end
      end
      for (int age = 0; age < int'(TIMES); age += 1 + $urandom_range(6)) begin
        send_now($urandom_range(LINKS - 1), age, any_mask());
        idle(latencies[n] + 2);
      end
    end
  endtask

  // the link time wraps through 255 and the ring through slot 63 while messages wait
  task automatic run_wrap();
    latency   = 6'($urandom_range(LATENCY_MAX, 30));
    rx_enable = '1;
    align(8'd200);
    peer_traffic(3 * TIMES, 50, '{1, 20, latency - 3, 1}, '{latency - 1, latency + 1, latency, 4});
    idle(LATENCY_MAX + 2);
  endtask

  // A peer on the same time base triggers at random, and its messages reach each link with a
  // delay that wanders within the link's range by up to 2 cycles a message. The links keep the
  // order of the messages, so a message can wait behind the one before it.
  task automatic peer_traffic(int unsigned cycles, int unsigned trigger_percent,
                              int unsigned delay_min[LINKS], int unsigned delay_max[LINKS]);
    int delay[LINKS];
    for (int i = 0; i < LINKS; i++) delay[i] = $urandom_range(delay_max[i], delay_min[i]);
    for (int c = 0; c < int'(cycles); c++) begin
      logic               peer;
      logic [OUTPUTS-1:0] mask;
      peer = $urandom_range(99) < trigger_percent;
      mask = any_mask();
      if ($urandom_range(99) < trigger_percent) trig = any_mask();
      tick();
      if (peer) begin
        for (int i = 0; i < LINKS; i++) begin
          delay[i] += $urandom_range(4) - 2;
          if (delay[i] < int'(delay_min[i])) delay[i] = delay_min[i];
          if (delay[i] > int'(delay_max[i])) delay[i] = delay_max[i];
          schedule(i, cycle + delay[i], model.link_time, mask);
        end
      end
    end
  endtask

  task automatic run_jitter();
    int unsigned delay_min[LINKS];
    int unsigned delay_max[LINKS];
    latency   = 6'($urandom_range(LATENCY_MAX, 24));
    rx_enable = '1;
    align(TIME_W'($urandom()));
    delay_min = '{1, 3, 10, latency - 6};
    delay_max = '{latency - 1, 12, latency - 1, latency + 3};
    peer_traffic(4000, 30, delay_min, delay_max);
    delay_min = '{1, 1, 1, 1};
    delay_max = '{2, latency, latency - 1, 3};
    peer_traffic(2000, 90, delay_min, delay_max);
    idle(2 * LATENCY_MAX);
  endtask

  // all four outputs pulse at once and all four links release in one cycle
  task automatic run_four();
    latency   = 6'($urandom_range(LATENCY_MAX, LATENCY_MIN));
    rx_enable = '1;
    align(TIME_W'($urandom()));
    for (int round = 0; round < 20; round++) begin
      int unsigned age;
      trig = '1;
      age  = $urandom_range(latency - 1);
      for (int i = 0; i < LINKS; i++) send_now(i, age, '1);
      tick();
      if (model.tx.mask != '1) fail("four outputs at once not sent in the model");
      idle(latency - age);
      if (model.release_mask[0] != '1 || model.release_mask[3] != '1) begin
        fail("four links did not release together in the model");
      end
      idle(3);
    end
  endtask

  // a pulse sampled at the edge after which the link time is one below pulse_time
  task automatic pulse_at(logic [TIME_W-1:0] pulse_time, int unsigned width = 1);
    idle(cycles_to(pulse_time - 2));
    pulse(width);
  endtask

  // the first pulse after reset aligns without an error; later ones are checked
  task automatic run_oneshot();
    longint unsigned aligns;
    longint unsigned errors_seen;
    aligns      = model.align_total;
    errors_seen = model.sync_error_total;
    rx_enable   = '1;
    latency     = 6'(20);
    idle($urandom_range(40, 3));
    align(8'd77);
    if (model.sync_error_total != errors_seen) fail("first alignment after reset set sync_error");
    peer_traffic(100, 40, '{1, 1, 1, 1}, '{19, 19, 19, 19});
    pulse_at(8'd77);
    idle(3);
    if (model.sync_error_total != errors_seen || model.align_total != aligns + 1) begin
      fail("a pulse on time realigned or set sync_error");
    end
    peer_traffic(100, 40, '{1, 1, 1, 1}, '{19, 19, 19, 19});
    pulse_at(8'd78);
    idle(3);
    if (model.sync_error_total != errors_seen + 1) fail("a pulse one cycle late set no sync_error");
    peer_traffic(50, 40, '{1, 1, 1, 1}, '{19, 19, 19, 19});
    pulse_at(8'd76);
    idle(3);
    if (model.sync_error_total != errors_seen + 2 || model.align_total != aligns + 1) begin
      fail("a pulse one cycle early did not set sync_error alone");
    end

    // messages while unsynced, then the first pulse after enable
    sync_enable = 1'b0;
    peer_traffic(30, 50, '{1, 1, 1, 1}, '{4, 4, 4, 4});
    if (model.drop_total[0][pho_ref_xlink::DROP_UNSYNCED] == 0) fail("no message while unsynced");
    sync_load   = 8'd3;
    sync_enable = 1'b1;
    peer_traffic(20, 50, '{1, 1, 1, 1}, '{4, 4, 4, 4});
    sync_in = 1'b1;
    peer_traffic(1, 50, '{1, 1, 1, 1}, '{4, 4, 4, 4});
    sync_in = 1'b0;
    peer_traffic(100, 40, '{1, 1, 1, 1}, '{19, 19, 19, 19});
    if (model.sync_error_total != errors_seen + 2 || model.align_total != aligns + 2) begin
      fail("first pulse after enable did not align alone");
    end

    // sync_enable set at the edge that samples the pulse, and one edge after it
    for (int late = 0; late < 2; late++) begin
      sync_enable = 1'b0;
      peer_traffic(10, 50, '{1, 1, 1, 1}, '{19, 19, 19, 19});
      aligns  = model.align_total;
      sync_in = 1'b1;
      tick();
      sync_in = 1'b0;
      if (late) tick();
      sync_enable = 1'b1;
      peer_traffic(40, 50, '{1, 1, 1, 1}, '{19, 19, 19, 19});
      if (model.align_total != aligns + (late ? 0 : 1)) fail("sync_enable around a pulse");
    end
    pulse();
    peer_traffic(40, 50, '{1, 1, 1, 1}, '{19, 19, 19, 19});
  endtask

  // every rising edge aligns; one that moves the time drops the messages in every ring
  task automatic run_continuous();
    rx_enable = '1;
    latency   = 6'(32);
    align(8'd10, 1'b1);
    for (int offset = -2; offset <= 2; offset++) begin
      int unsigned wait_cycles;
      peer_traffic(100, 60, '{1, 5, 20, 30}, '{10, 25, 31, 31});
      wait_cycles = cycles_to(8'd8) + TIMES + offset;
      peer_traffic(wait_cycles, 60, '{2, 5, 20, 30}, '{2, 25, 31, 31});
      sync_in = 1'b1;
      peer_traffic(1, 100, '{1, 1, 1, 1}, '{1, 1, 1, 1});
      sync_in = 1'b0;
      trig    = '1;
      peer_traffic(1, 100, '{1, 1, 1, 1}, '{1, 1, 1, 1});
      if ((offset != 0) != model.load_changed_now) fail("realigning load not as intended");
      if (offset != 0 && model.drops_now[0][pho_ref_xlink::DROP_CLEARED] == 0) begin
        fail("realigning load cleared no message");
      end
      if ((offset != 0) != model.sync_error_now) fail("sync_error not as intended");
      peer_traffic(40, 60, '{1, 1, 1, 1}, '{31, 31, 31, 31});
    end

    // two messages merged into one slot count once when a load clears them, and a message with
    // a mask of 0 counts too
    idle(LATENCY_MAX);
    sync_load = model.link_time + 8'd100;
    send_now(3, 2, 4'b0000);
    send_now(1, 3, 4'b0001);
    send_now(2, 5, any_mask());
    tick();
    send_now(1, 4, 4'b0010);
    send_now(2, 20, any_mask());
    sync_in = 1'b1;
    tick();
    sync_in = 1'b0;
    tick();
    if (!model.load_changed_now || model.drops_now[1][pho_ref_xlink::DROP_CLEARED] != 1 ||
        model.drops_now[2][pho_ref_xlink::DROP_CLEARED] != 2 ||
        model.drops_now[3][pho_ref_xlink::DROP_CLEARED] != 1) begin
      fail("merged slot not cleared as one drop in the model");
    end
    idle(LATENCY_MAX);
  endtask

  // a wide pulse aligns once, in both modes
  task automatic run_wide();
    longint unsigned aligns;
    longint unsigned errors_seen;
    rx_enable = '1;
    latency   = 6'(12);
    for (int mode = 0; mode < 2; mode++) begin
      sync_enable = 1'b0;
      idle(3);
      sync_enable = 1'b1;
      continuous  = mode[0];
      sync_load   = TIME_W'($urandom());
      aligns      = model.align_total;
      errors_seen = model.sync_error_total;
      sync_in     = 1'b1;
      peer_traffic(2 + $urandom_range(300), 30, '{1, 1, 1, 1}, '{13, 11, 3, 11});
      sync_in     = 1'b0;
      if (model.sync_error_total != errors_seen || !model.synced ||
          model.align_total != aligns + 1) begin
        fail("a wide pulse did not align once");
      end
      peer_traffic(300, 30, '{1, 1, 1, 1}, '{13, 11, 3, 11});
    end
  endtask

  // a link disabled and enabled again with messages in its ring
  task automatic run_disable();
    latency   = 6'(40);
    rx_enable = '1;
    align(TIME_W'($urandom()));
    for (int round = 0; round < 8; round++) begin
      int unsigned link;
      link = $urandom_range(LINKS - 1);
      peer_traffic(60, 70, '{5, 5, 5, 5}, '{20, 20, 20, 20});
      if (model.held(link) == 0) fail($sformatf("disable: no message in the ring of link %0d, enable %b synced %b L %0d", link, rx_enable, model.synced, latency));
      rx_enable[link] = 1'b0;
      peer_traffic($urandom_range(50, 1), 70, '{5, 5, 5, 5}, '{20, 20, 20, 20});
      rx_enable[link] = 1'b1;
      peer_traffic(20, 70, '{5, 5, 5, 5}, '{20, 20, 20, 20});
    end
    idle(LATENCY_MAX);
  endtask

  // a disable, a clear of the drops and a clear of the ages at the edge of a changing load
  task automatic run_meet();
    latency   = 6'(30);
    rx_enable = '1;
    align(TIME_W'($urandom()), 1'b1);
    for (int round = 0; round < 16; round++) begin
      peer_traffic(60, 60, '{2, 2, 2, 2}, '{12, 12, 12, 12});
      sync_load = model.link_time + 8'd77;
      sync_in   = 1'b1;
      peer_traffic(1, 100, '{1, 1, 1, 1}, '{1, 1, 1, 1});
      sync_in = 1'b0;
      rx_enable[round % LINKS] = 1'b0;
      clear_drops = LINKS'($urandom());
      clear_ages  = LINKS'($urandom());
      if (model.held(round % LINKS) == 0) fail("meet: no message in the ring");
      peer_traffic(1, 100, '{1, 1, 1, 1}, '{1, 1, 1, 1});
      if (!model.load_changed_now) fail("meet: the load did not change the link time");
      rx_enable = '1;
    end
    idle(LATENCY_MAX);
  endtask

  // clear commands meeting drops and ages, and the sticky flags
  task automatic run_clear();
    latency   = 6'(8);
    rx_enable = '1;
    align(TIME_W'($urandom()));
    for (int round = 0; round < 200; round++) begin
      for (int i = 0; i < LINKS; i++) begin
        if ($urandom_range(1)) send_now(i, $urandom_range(1) ? 0 : $urandom_range(TIMES - 1, 8), any_mask());
      end
      clear_ages  = LINKS'($urandom()) & LINKS'($urandom());
      clear_drops = LINKS'($urandom()) & LINKS'($urandom());
      if ($urandom_range(7) == 0) pulse();
      tick();
      if ($urandom_range(3) == 0) check_link_status("clear");
    end
  endtask

  // late messages on every link until the drop counts saturate
  task automatic run_saturate();
    latency   = 6'(2);
    rx_enable = '1;
    align(TIME_W'($urandom()));
    for (int c = 0; c < (1 << 16) + 8; c++) begin
      for (int i = 0; i < LINKS; i++) send_now(i, 2 + $urandom_range(200), any_mask());
      tick();
    end
    check_link_status("saturated");
    for (int i = 0; i < LINKS; i++) begin
      if (model.drop_count[i] != pho_ref_xlink::DROP_COUNT_MAX) fail("model count not saturated");
    end
    clear_drops = 4'b0101;
    tick();
    idle(2);
  endtask

  // an asynchronous reset in the middle of traffic, then the first pulse after it
  task automatic run_reset();
    longint unsigned errors_seen;
    longint unsigned aligns;
    latency   = 6'(25);
    rx_enable = '1;
    align(TIME_W'($urandom()));
    fork
      peer_traffic(300, 60, '{1, 1, 1, 1}, '{24, 30, 20, 10});
      begin
        repeat ($urandom_range(280, 100)) @(posedge clk);
        #3;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    model.reset();
    #1;
    check_reset_outputs();
    aligns      = model.align_total;
    errors_seen = model.sync_error_total;
    reset_all(1'b1);
    sync_load = TIME_W'($urandom());
    latency   = 6'(25);
    tick();
    sync_in = 1'b0;
    peer_traffic(20, 50, '{1, 1, 1, 1}, '{4, 4, 4, 4});
    if (model.align_total != aligns + 1 || model.sync_error_total != errors_seen) begin
      fail("a sync_in high through the reset did not align once at its first sample");
    end
    peer_traffic(300, 60, '{1, 1, 1, 1}, '{24, 30, 20, 10});

    // a quiet reset, then the first pulse after it
    reset_all();
    idle($urandom_range(30, 1));
    latency   = 6'(25);
    rx_enable = '1;
    peer_traffic(20, 50, '{1, 1, 1, 1}, '{4, 4, 4, 4});
    errors_seen = model.sync_error_total;
    align(TIME_W'($urandom()));
    if (model.sync_error_total != errors_seen) fail("first alignment after a reset set sync_error");
    peer_traffic(300, 60, '{1, 1, 1, 1}, '{24, 30, 20, 10});
  endtask

  // everything at random
  task automatic run_random(int unsigned cycles);
    int unsigned delay_min[LINKS];
    int unsigned delay_max[LINKS];
    logic        peer;
    latency   = 6'($urandom_range(LATENCY_MAX, LATENCY_MIN));
    rx_enable = LINKS'($urandom());
    sync_load = TIME_W'($urandom());
    for (int i = 0; i < LINKS; i++) begin
      delay_min[i] = $urandom_range(20, 1);
      delay_max[i] = delay_min[i] + $urandom_range(50);
    end
    align(sync_load, 1'($urandom()));
    for (int c = 0; c < int'(cycles); c++) begin
      if ($urandom_range(99) < 40) trig = any_mask();
      if ($urandom_range(299) == 0) sync_in = ~sync_in;
      if ($urandom_range(999) == 0) continuous = ~continuous;
      if ($urandom_range(1999) == 0) sync_enable = ~sync_enable;
      if ($urandom_range(99) == 0) sync_load = model.next_link_time() + TIME_W'($urandom_range(2));
      if ($urandom_range(499) == 0) rx_enable[$urandom_range(LINKS - 1)] ^= 1'b1;
      if ($urandom_range(1999) == 0 && rx_enable == '0) begin
        latency = 6'($urandom_range(LATENCY_MAX, LATENCY_MIN));
      end
      if ($urandom_range(2999) == 0) rx_enable = '0;
      if ($urandom_range(199) == 0) clear_ages = LINKS'($urandom());
      if ($urandom_range(199) == 0) clear_drops = LINKS'($urandom());
      peer = $urandom_range(99) < 40;
      tick();
      if (peer) begin
        for (int i = 0; i < LINKS; i++) begin
          schedule(i, cycle + $urandom_range(delay_max[i], delay_min[i]), model.link_time,
                   any_mask());
        end
      end
    end
    sync_in = 1'b0;
    idle(LATENCY_MAX + 2);
  endtask

  initial begin
    int    seed;
    int    cycles;
    string scenario;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    void'($urandom(seed));

    model         = new();
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    released_bits = 0;
    sent_messages = 0;
    reset_all();

    if (scenario == "all" || scenario == "ages") run_ages();
    if (scenario == "all" || scenario == "wrap") run_wrap();
    if (scenario == "all" || scenario == "jitter") run_jitter();
    if (scenario == "all" || scenario == "four") run_four();
    if (scenario == "all" || scenario == "oneshot") begin
      reset_all();
      run_oneshot();
    end
    if (scenario == "all" || scenario == "continuous") run_continuous();
    if (scenario == "all" || scenario == "wide") run_wide();
    if (scenario == "all" || scenario == "disable") run_disable();
    if (scenario == "all" || scenario == "clear") run_clear();
    if (scenario == "all" || scenario == "meet") run_meet();
    if (scenario == "saturate") run_saturate();
    if (scenario == "all" || scenario == "reset") run_reset();
    if (scenario == "all" || scenario == "random") run_random(cycles);
    idle(4);
    check_link_status("end");

    $display("scenario %s: %0d checks, %0d messages sent, %0d bits released, %0d aligns, %0d sync errors",
             scenario, checks, sent_messages, released_bits, model.align_total,
             model.sync_error_total);
    for (int i = 0; i < LINKS; i++) begin
      $display("link %0d: %0d on time, %0d released, drops late %0d unsynced %0d cleared %0d", i,
               model.on_time_total[i], model.released_total[i],
               model.drop_total[i][pho_ref_xlink::DROP_LATE],
               model.drop_total[i][pho_ref_xlink::DROP_UNSYNCED],
               model.drop_total[i][pho_ref_xlink::DROP_CLEARED]);
    end
    if (scenario != "saturate" && released_bits == 0) fail("nothing was released");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
