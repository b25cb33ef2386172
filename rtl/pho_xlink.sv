module pho_xlink
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and commands
    input pho_xlink_cfg_t regs_xlink_cfg,
    input pho_xlink_cmd_t regs_xlink_cmd,

    // sync pulse and the trigger outputs of stage 17
    input logic                    sync_xlink_pulse,
    input logic [NUM_TRIG_OUT-1:0] io_xlink_trigger_s17,

    // messages out and in
    output pho_link_message_t                 xlink_peer_message,
    input  pho_link_message_t [NUM_LINKS-1:0] peer_xlink_message,

    // released masks and status
    output logic              [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_io_release_s0,
    output pho_xlink_status_t                                   xlink_regs_status
);

  logic                   sync_sample_q;
  logic                   sync_before_q;
  logic                   pulse_taken;
  logic                   pulse_aligns;
  logic                   pulse_off;
  logic [LINK_TIME_W-1:0] pulse_time;
  logic [LINK_TIME_W-1:0] pulse_time_q;
  logic                   load_clear;

  logic [LINK_TIME_W-1:0] link_time_q;
  logic [LINK_TIME_W-1:0] link_time_count_q;
  logic [LINK_TIME_W-1:0] link_time_next;
  logic                   synced_q;
  logic                   synced_next;
  logic                   sync_error_q;
  logic                   send;

  // sync samples, the one before the first after reset taken as 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_sample_q <= 1'b0;
      sync_before_q <= 1'b0;
    end else begin
      sync_sample_q <= sync_xlink_pulse;
      sync_before_q <= sync_sample_q;
    end
  end

  // align or check on a rising edge
  assign pulse_taken    = regs_xlink_cfg.sync_enable && sync_sample_q && !sync_before_q;
  assign pulse_aligns   = pulse_taken && (regs_xlink_cfg.continuous || !synced_q);
  assign pulse_time     = link_time_count_q;
  assign pulse_off      = (pulse_time != regs_xlink_cfg.sync_load);
  assign load_clear     = pulse_aligns && pulse_off;

  assign link_time_next = pulse_aligns ? regs_xlink_cfg.sync_load : pulse_time;
  assign synced_next    = regs_xlink_cfg.sync_enable && (synced_q || pulse_aligns);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_time_q       <= '0;
      link_time_count_q <= LINK_TIME_W'(1);
      synced_q          <= 1'b0;
      sync_error_q      <= 1'b0;
    end else begin
      link_time_q       <= link_time_next;
      link_time_count_q <= link_time_next + 1'b1;
      synced_q          <= synced_next;
      sync_error_q      <= pulse_taken && synced_q && pulse_off;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_time_q <= '0;
    end else if (pulse_taken) begin
      pulse_time_q <= pulse_time;
    end
  end

  // transmit beside trig_valid, tagged with the time after the same edge
  assign send = synced_next && (io_xlink_trigger_s17 != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlink_peer_message <= '0;
    end else begin
      xlink_peer_message.valid <= send;
      xlink_peer_message.mask  <= send ? io_xlink_trigger_s17 : '0;
      xlink_peer_message.tag   <= send ? link_time_next : '0;
    end
  end

  // receive links
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    pho_xlink_ring u_ring (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .regs_ring_enable      (regs_xlink_cfg.rx_enable[link]),
        .regs_ring_latency     (regs_xlink_cfg.latency),
        .regs_ring_clear_ages  (regs_xlink_cmd.clear_ages[link]),
        .regs_ring_clear_drops (regs_xlink_cmd.clear_drops[link]),
        .sync_ring_time_count  (link_time_count_q),
        .sync_ring_time_load   (regs_xlink_cfg.sync_load),
        .sync_ring_time_loads  (pulse_aligns),
        .sync_ring_synced_next (synced_next),
        .sync_ring_load_clear  (load_clear),
        .sync_ring_release_slot(LINK_SLOT_W'(pulse_time)),
        .peer_ring_valid       (peer_xlink_message[link].valid),
        .peer_ring_mask        (peer_xlink_message[link].mask),
        .peer_ring_tag         (peer_xlink_message[link].tag),
        .ring_io_release_s0    (xlink_io_release_s0[link]),
        .ring_regs_drop_event  (xlink_regs_status.link[link].drop_event),
        .ring_regs_drop_count  (xlink_regs_status.link[link].drop_count),
        .ring_regs_age_seen    (xlink_regs_status.link[link].ages.seen),
        .ring_regs_min_age     (xlink_regs_status.link[link].ages.min_age),
        .ring_regs_max_age     (xlink_regs_status.link[link].ages.max_age)
    );
  end

  // status
  assign xlink_regs_status.synced           = synced_q;
  assign xlink_regs_status.link_time        = link_time_q;
  assign xlink_regs_status.pulse_time       = pulse_time_q;
  assign xlink_regs_status.sync_error_event = sync_error_q;

endmodule
