module pho_xlink_checker
  import pho_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // fields that no assertion reads
    input pho_xlink_cfg_t                                         regs_xlink_cfg,
    input pho_xlink_cmd_t                                         regs_xlink_cmd,
    input logic              [NUM_TRIG_OUT-1:0]                   io_xlink_trigger_s17,
    input pho_link_message_t                                      xlink_peer_message,
    input pho_link_message_t [   NUM_LINKS-1:0]                   peer_xlink_message,
    input logic              [   NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_io_release_s0,
    input pho_xlink_status_t                                      xlink_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [ LINK_TIME_W-1:0]                   link_time_q,
    input logic              [ LINK_TIME_W-1:0]                   link_time_next,
    input logic                                                   synced_q,
    input logic                                                   synced_next,
    input logic                                                   pulse_aligns,
    input logic                                                   load_clear,
    input logic              [   NUM_LINKS-1:0][  LINK_SLOTS-1:0] ring_occupied
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned TIMES = 1 << LINK_TIME_W;
  localparam int unsigned SUM_W = LINK_DROP_COUNT_W + 1;

  // transmit
  a_tx_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> xlink_peer_message == '0);

  a_tx_quiet_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n) !synced_q |-> xlink_peer_message == '0);

  a_tx_message :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
      xlink_peer_message.valid == (synced_q && $past(
      io_xlink_trigger_s17 != '0
  )));

  a_tx_fields :
  assert property (@(posedge clk) disable iff (!rst_n) xlink_peer_message.valid |->
      xlink_peer_message.tag == link_time_q
      && xlink_peer_message.mask == $past(
      io_xlink_trigger_s17
  ));

  // link time, checked against copies taken at the edge
  logic                   warm_q;
  logic                   aligns_q;
  logic [LINK_TIME_W-1:0] load_value_q;
  logic [LINK_TIME_W-1:0] time_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q        <= 1'b0;
      aligns_q      <= 1'b0;
      load_value_q  <= '0;
      time_before_q <= '0;
    end else begin
      warm_q        <= 1'b1;
      aligns_q      <= pulse_aligns;
      load_value_q  <= regs_xlink_cfg.sync_load;
      time_before_q <= link_time_q;
    end
  end

  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) warm_q |->
      link_time_q == (aligns_q ? load_value_q : time_before_q + 1'b1));

  a_synced_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) synced_q |-> $past(
      regs_xlink_cfg.sync_enable
  ));

  // each link against a table of pending releases indexed by the whole link time
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic [            TIMES-1:0][NUM_TRIG_OUT-1:0] pending_q;
    logic [     NUM_TRIG_OUT-1:0]                   expected_q;
    logic [      LINK_TIME_W-1:0]                   age;
    logic [      LINK_TIME_W-1:0]                   release_time;
    logic [      LINK_TIME_W-1:0]                   due_time;
    logic                                           taken;
    logic                                           on_time;
    logic                                           cleared;
    logic [                  7:0]                   drops;
    logic [                  7:0]                   drops_q;
    logic [                  7:0]                   drops_counted_q;
    logic [            SUM_W-1:0]                   count_sum;
    logic                                           clear_only_q;
    logic [LINK_DROP_COUNT_W-1:0]                   count_q;

    assign taken = peer_xlink_message[link].valid && regs_xlink_cfg.rx_enable[link];
    assign age = link_time_next - peer_xlink_message[link].tag;
    assign on_time = synced_next && (32'(age) + LINK_RELEASE_CYCLES <= 32'(regs_xlink_cfg.latency));
    assign release_time = peer_xlink_message[link].tag + LINK_TIME_W'(regs_xlink_cfg.latency);
    assign due_time = link_time_q + 1'b1;
    assign cleared = load_clear || !regs_xlink_cfg.rx_enable[link];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_only_q <= 1'b0;
      end else begin
        clear_only_q <= load_clear && !(taken && on_time);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q  <= '0;
        expected_q <= '0;
      end else begin
        logic [TIMES-1:0][NUM_TRIG_OUT-1:0] pending;
        pending = pending_q;
        expected_q <= cleared ? '0 : pending[due_time];
        if (cleared) begin
          pending = '0;
        end else begin
          pending[due_time] = '0;
        end
        if (taken && on_time) begin
          pending[release_time] = pending[release_time] | peer_xlink_message[link].mask;
        end
        pending_q <= pending;
      end
    end

    // every on-time message exactly at tag + L, nothing else
    a_release :
    assert property (@(posedge clk) disable iff (!rst_n) xlink_io_release_s0[link] == expected_q);

    a_ring_cleared_by_load :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 clear_only_q |->
        ring_occupied[link] == '0);

    a_ring_empty_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 !$past(
        regs_xlink_cfg.rx_enable[link]
    ) |-> ring_occupied[link] == '0);

    // drop count, two edges after the drops
    always_comb begin
      drops = 8'(taken && !on_time);
      if (load_clear && regs_xlink_cfg.rx_enable[link]) begin
        drops = drops + 8'($countones(ring_occupied[link]));
      end
    end

    assign count_sum = SUM_W'(count_q) + SUM_W'(drops_counted_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drops_q         <= '0;
        drops_counted_q <= '0;
        count_q         <= '0;
      end else begin
        drops_q         <= drops;
        drops_counted_q <= drops_q;
        if (regs_xlink_cmd.clear_drops[link]) begin
          count_q <= LINK_DROP_COUNT_W'(drops_counted_q);
        end else if (count_sum[LINK_DROP_COUNT_W]) begin
          count_q <= '1;
        end else begin
          count_q <= count_sum[LINK_DROP_COUNT_W-1:0];
        end
      end
    end

    a_drop_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        xlink_regs_status.link[link].drop_count == count_q);

    a_drop_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        xlink_regs_status.link[link].drop_event == (drops_counted_q != '0));

    a_ages_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) xlink_regs_status.link[link].ages.seen |->
        xlink_regs_status.link[link].ages.min_age <= xlink_regs_status.link[link].ages.max_age);
  end

endmodule

bind pho_xlink pho_xlink_checker u_xlink_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_xlink_cfg(regs_xlink_cfg),
    .regs_xlink_cmd(regs_xlink_cmd),
    .io_xlink_trigger_s17(io_xlink_trigger_s17),
    .xlink_peer_message(xlink_peer_message),
    .peer_xlink_message(peer_xlink_message),
    .xlink_io_release_s0(xlink_io_release_s0),
    .xlink_regs_status(xlink_regs_status),
    .link_time_q(link_time_q),
    .link_time_next(link_time_next),
    .synced_q(synced_q),
    .synced_next(synced_next),
    .pulse_aligns(pulse_aligns),
    .load_clear(load_clear),
    .ring_occupied({
      g_link[3].u_ring.occupied_q,
      g_link[2].u_ring.occupied_q,
      g_link[1].u_ring.occupied_q,
      g_link[0].u_ring.occupied_q
    })
);
