module pho_trig_top
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES      = 16,
    parameter bit          DICT_EN        = 1'b1,
    parameter bit          CAPTURE_EN     = 1'b1,
    parameter int unsigned AXI_ADDR_WIDTH = 40,
    parameter int unsigned AXI_ID_WIDTH   = 4
) (
    input logic clk,
    input logic rst_n,

    // receive PHY
    input logic [NUM_LANES-1:0][WORD_W-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0]             phy_rx_valid,

    // cross-trigger inputs
    input logic [NUM_XTRIG-1:0] xtrig_in,

    // trigger outputs
    output logic [NUM_TRIG_OUT-1:0]                  trig_valid,
    output logic [NUM_TRIG_OUT-1:0][   OFFSET_W-1:0] trig_offset,
    output logic [NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0] trig_timestamp,
    output logic [NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0] trig_group,

    // cross-trigger link
    input  logic                                      sync_in,
    output logic                                      xlink_tx_valid,
    output logic [NUM_TRIG_OUT-1:0]                   xlink_tx_mask,
    output logic [ LINK_TIME_W-1:0]                   xlink_tx_tag,
    input  logic [   NUM_LINKS-1:0]                   xlink_rx_valid,
    input  logic [   NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_rx_mask,
    input  logic [   NUM_LINKS-1:0][ LINK_TIME_W-1:0] xlink_rx_tag,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [APB_PROT_W-1:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // AXI4 write master
    // the trigger-only build has no reader of the ready and response inputs
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AXI_ID_WIDTH-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [     AXI_LEN_W-1:0] m_axi_awlen,
    output logic [    AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [   AXI_BURST_W-1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [   AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [    AXI_PROT_W-1:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [    AXI_DATA_W-1:0] m_axi_wdata,
    output logic [    AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [  AXI_ID_WIDTH-1:0] m_axi_bid,
    input  logic [    AXI_RESP_W-1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // interrupt
    output logic irq
);

  logic                                                            rst_sync_n;

  // register file outputs
  pho_lane_cfg_t        [         NUM_LANES-1:0]                   regs_ingress_lane_cfg;
  pho_group_cfg_t       [        NUM_GROUPS-1:0]                   regs_deskew_group_cfg;
  logic                 [        NUM_GROUPS-1:0]                   regs_deskew_realign;
  pho_match_cfg_t       [ NUM_LANE_MATCHERS-1:0]                   regs_match_shadow_cfg;
  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0]                   regs_group_shadow_cfg;
  pho_level_cfg_t       [        NUM_LEVELS-1:0]                   regs_seq_shadow_level_cfg;
  pho_seq_cfg_t                                                    regs_seq_shadow_cfg;
  pho_trig_out_cfg_t    [      NUM_TRIG_OUT-1:0]                   regs_io_shadow_trig_cfg;
  pho_xtrig_cfg_t       [         NUM_XTRIG-1:0]                   regs_io_shadow_xtrig_cfg;
  pho_xtrig_link_cfg_t  [         NUM_XTRIG-1:0]                   regs_io_shadow_xtrig_link_cfg;
  pho_ctrl_t                                                       regs_all_ctrl_s0;
  logic                                                            regs_merge_clear_hits;
  logic                                                            regs_merge_clear_suppressed;

  // checker settings and status of lanes past NUM_LANES are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  pho_prbs_cfg_t        [         MAX_LANES-1:0]                   regs_prbs_cfg;
  pho_prbs_cmd_t        [         MAX_LANES-1:0]                   regs_prbs_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  pho_prbs_status_t     [         MAX_LANES-1:0]                   prbs_regs_status;
  pho_xlink_cfg_t                                                  regs_xlink_cfg;
  pho_xlink_cmd_t                                                  regs_xlink_cmd;
  pho_xlink_status_t                                               xlink_regs_status;

  // read only by the dictionary and capture, which the trigger-only build leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  pho_dict_cfg_t                                                   regs_dict_shadow_cfg;
  pho_dict_cmd_t                                                   regs_dict_cmd;
  pho_capture_cfg_t                                                regs_capture_cfg;
  pho_group_stream_t                                               group_dict_stream_s4;
  pho_aligned_word_t    [         NUM_LANES-1:0]                   deskew_capture_word_s3;
  pho_level_report_t                                               seq_capture_trigger_s16;
  /* verilator lint_on UNUSEDSIGNAL */

  // datapath
  pho_word_t            [         NUM_LANES-1:0]                   ingress_deskew_word_s0;
  logic                 [         NUM_LANES-1:0]                   ingress_deskew_down_s0;
  logic                 [         NUM_LANES-1:0][      WORD_W-1:0] prbs_deskew_error_s1;
  logic                 [         NUM_LANES-1:0][      WORD_W-1:0] deskew_merge_error_s4;
  pho_lane_window_t     [         NUM_LANES-1:0]                   deskew_match_window_s3;
  pho_group_align_t     [        NUM_GROUPS-1:0]                   deskew_merge_align_s3;
  pho_group_status_t    [        NUM_GROUPS-1:0]                   deskew_regs_status;
  logic                 [         NUM_LANES-1:0][      SKEW_W-1:0] deskew_regs_skew;
  logic                 [ NUM_LANE_MATCHERS-1:0][      WORD_W-1:0] match_merge_hit_s7;
  pho_group_hit_t       [NUM_GROUP_MATCHERS-1:0]                   group_merge_hit_s6;
  pho_dict_hit_t        [    NUM_DICT_PORTS-1:0]                   dict_merge_hit_s7;
  logic                 [       GROUP_IDX_W-1:0]                   dict_merge_group_s7;
  pho_dict_status_t                                                dict_regs_status;
  pho_capture_status_t                                             capture_regs_status;
  logic                 [         NUM_XTRIG-1:0]                   io_merge_xtrig_s0;
  pho_events_t                                                     merge_seq_events_s8;
  logic                 [ NUM_LANE_MATCHERS-1:0][   COUNTER_W-1:0] merge_regs_hit_count;
  logic                 [NUM_GROUP_MATCHERS-1:0][   COUNTER_W-1:0] merge_regs_group_hit_count;
  logic                 [    NUM_DICT_PORTS-1:0][   COUNTER_W-1:0] merge_regs_dict_hit_count;
  logic                 [        NUM_GROUPS-1:0][   COUNTER_W-1:0] merge_regs_suppressed_count;
  pho_level_report_t    [        NUM_LEVELS-1:0]                   seq_io_report_s16;
  logic                 [       LEVEL_IDX_W-1:0]                   seq_regs_level;
  logic                                                            seq_regs_stopped;
  logic                 [      NUM_TRIG_OUT-1:0]                   io_regs_trigger;
  logic                 [      NUM_TRIG_OUT-1:0]                   io_xlink_trigger_s17;
  logic                 [         NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_io_release_s0;
  pho_link_message_t                                               xlink_peer_message;
  pho_link_message_t    [         NUM_LINKS-1:0]                   peer_xlink_message;

  // reset
  pho_sync_reset u_sync_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // lane ingress
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ingress
    pho_lane_ingress u_lane_ingress (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .regs_ingress_cfg      (regs_ingress_lane_cfg[lane]),
        .phy_ingress_data      (phy_rx_data[lane]),
        .phy_ingress_valid     (phy_rx_valid[lane]),
        .ingress_deskew_word_s0(ingress_deskew_word_s0[lane]),
        .ingress_deskew_down_s0(ingress_deskew_down_s0[lane])
    );

    pho_prbs_checker u_prbs_checker (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .regs_prbs_cfg       (regs_prbs_cfg[lane]),
        .regs_prbs_cmd       (regs_prbs_cmd[lane]),
        .ingress_prbs_word_s0(ingress_deskew_word_s0[lane]),
        .ingress_prbs_down_s0(ingress_deskew_down_s0[lane]),
        .prbs_deskew_error_s1(prbs_deskew_error_s1[lane]),
        .prbs_regs_status    (prbs_regs_status[lane])
    );
  end

  if (NUM_LANES < MAX_LANES) begin : g_no_prbs
    assign prbs_regs_status[MAX_LANES-1:NUM_LANES] = '0;
  end

  // deskew
  pho_deskew_top #(
      .NUM_LANES(NUM_LANES)
  ) u_deskew (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_deskew_group_cfg (regs_deskew_group_cfg),
      .regs_deskew_realign   (regs_deskew_realign),
      .ingress_deskew_word_s0(ingress_deskew_word_s0),
      .ingress_deskew_down_s0(ingress_deskew_down_s0),
      .prbs_deskew_error_s1  (prbs_deskew_error_s1),
      .deskew_match_word_s3  (deskew_capture_word_s3),
      .deskew_match_window_s3(deskew_match_window_s3),
      .deskew_merge_error_s4 (deskew_merge_error_s4),
      .deskew_merge_align_s3 (deskew_merge_align_s3),
      .deskew_regs_status    (deskew_regs_status),
      .deskew_regs_skew      (deskew_regs_skew)
  );

  // lane matchers
  pho_lane_match_array #(
      .NUM_LANES(NUM_LANES)
  ) u_lane_match (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_match_cfg        (regs_match_shadow_cfg),
      .regs_match_commit_s0  (regs_all_ctrl_s0.commit),
      .deskew_match_window_s3(deskew_match_window_s3),
      .match_merge_hit_s7    (match_merge_hit_s7)
  );

  // group de-striper and group matchers
  pho_group_match_top #(
      .NUM_LANES(NUM_LANES)
  ) u_group_match (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_group_cfg        (regs_group_shadow_cfg),
      .regs_group_dict_group (regs_dict_shadow_cfg.group),
      .regs_group_commit_s0  (regs_all_ctrl_s0.commit),
      .regs_group_lane_cfg   (regs_deskew_group_cfg),
      .deskew_group_window_s3(deskew_match_window_s3),
      .deskew_group_align_s3 (deskew_merge_align_s3),
      .group_dict_stream_s4  (group_dict_stream_s4),
      .group_merge_hit_s6    (group_merge_hit_s6)
  );

  // dictionary
  if (DICT_EN) begin : g_dict
    pho_dict_top u_dict (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .regs_dict_cfg       (regs_dict_shadow_cfg),
        .regs_dict_commit_s0 (regs_all_ctrl_s0.commit),
        .regs_dict_cmd       (regs_dict_cmd),
        .group_dict_stream_s4(group_dict_stream_s4),
        .dict_merge_hit_s7   (dict_merge_hit_s7),
        .dict_merge_group_s7 (dict_merge_group_s7),
        .dict_regs_status    (dict_regs_status)
    );
  end else begin : g_no_dict
    assign dict_merge_hit_s7   = '0;
    assign dict_merge_group_s7 = '0;
    assign dict_regs_status    = '0;
  end

  // event merge
  pho_event_merge #(
      .NUM_LANES(NUM_LANES)
  ) u_event_merge (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .regs_merge_group_cfg       (regs_deskew_group_cfg),
      .regs_merge_ctrl_s0         (regs_all_ctrl_s0),
      .regs_merge_clear_hits      (regs_merge_clear_hits),
      .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
      .deskew_merge_align_s3      (deskew_merge_align_s3),
      .deskew_merge_error_s4      (deskew_merge_error_s4),
      .match_merge_hit_s7         (match_merge_hit_s7),
      .group_merge_hit_s6         (group_merge_hit_s6),
      .dict_merge_hit_s7          (dict_merge_hit_s7),
      .dict_merge_group_s7        (dict_merge_group_s7),
      .io_merge_xtrig_s0          (io_merge_xtrig_s0),
      .merge_seq_events_s8        (merge_seq_events_s8),
      .merge_regs_hit_count       (merge_regs_hit_count),
      .merge_regs_group_hit_count (merge_regs_group_hit_count),
      .merge_regs_dict_hit_count  (merge_regs_dict_hit_count),
      .merge_regs_suppressed_count(merge_regs_suppressed_count)
  );

  // sequencer
  pho_seq_top u_seq (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_seq_level_cfg     (regs_seq_shadow_level_cfg),
      .regs_seq_cfg           (regs_seq_shadow_cfg),
      .regs_seq_match_cfg     (regs_match_shadow_cfg),
      .regs_seq_group_cfg     (regs_group_shadow_cfg),
      .regs_seq_ctrl_s0       (regs_all_ctrl_s0),
      .merge_seq_events_s8    (merge_seq_events_s8),
      .seq_io_report_s16      (seq_io_report_s16),
      .seq_regs_level         (seq_regs_level),
      .seq_regs_stopped       (seq_regs_stopped),
      .seq_capture_trigger_s16(seq_capture_trigger_s16)
  );

  // trigger outputs and cross-trigger inputs
  pho_trig_io u_trig_io (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_io_trig_cfg      (regs_io_shadow_trig_cfg),
      .regs_io_xtrig_cfg     (regs_io_shadow_xtrig_cfg),
      .regs_io_xtrig_link_cfg(regs_io_shadow_xtrig_link_cfg),
      .regs_io_commit_s0     (regs_all_ctrl_s0.commit),
      .xtrig_io_in           (xtrig_in),
      .xlink_io_release_s0   (xlink_io_release_s0),
      .io_merge_xtrig_s0     (io_merge_xtrig_s0),
      .seq_io_report_s16     (seq_io_report_s16),
      .io_out_valid          (trig_valid),
      .io_out_offset         (trig_offset),
      .io_out_timestamp      (trig_timestamp),
      .io_out_group          (trig_group),
      .io_regs_trigger       (io_regs_trigger),
      .io_xlink_trigger_s17  (io_xlink_trigger_s17)
  );

  // cross-trigger link
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_pins
    assign peer_xlink_message[link].valid = xlink_rx_valid[link];
    assign peer_xlink_message[link].mask  = xlink_rx_mask[link];
    assign peer_xlink_message[link].tag   = xlink_rx_tag[link];
  end

  pho_xlink u_xlink (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_xlink_cfg      (regs_xlink_cfg),
      .regs_xlink_cmd      (regs_xlink_cmd),
      .sync_xlink_pulse    (sync_in),
      .io_xlink_trigger_s17(io_xlink_trigger_s17),
      .xlink_peer_message  (xlink_peer_message),
      .peer_xlink_message  (peer_xlink_message),
      .xlink_io_release_s0 (xlink_io_release_s0),
      .xlink_regs_status   (xlink_regs_status)
  );

  assign xlink_tx_valid = xlink_peer_message.valid;
  assign xlink_tx_mask  = xlink_peer_message.mask;
  assign xlink_tx_tag   = xlink_peer_message.tag;

  // register file
  pho_regs #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (DICT_EN),
      .CAPTURE_EN(CAPTURE_EN)
  ) u_regs (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .psel                         (psel),
      .penable                      (penable),
      .pwrite                       (pwrite),
      .paddr                        (paddr),
      .pwdata                       (pwdata),
      .pstrb                        (pstrb),
      .pprot                        (pprot),
      .prdata                       (prdata),
      .pready                       (pready),
      .pslverr                      (pslverr),
      .regs_ingress_lane_cfg        (regs_ingress_lane_cfg),
      .regs_deskew_group_cfg        (regs_deskew_group_cfg),
      .regs_deskew_realign          (regs_deskew_realign),
      .regs_match_shadow_cfg        (regs_match_shadow_cfg),
      .regs_group_shadow_cfg        (regs_group_shadow_cfg),
      .regs_dict_shadow_cfg         (regs_dict_shadow_cfg),
      .regs_seq_shadow_level_cfg    (regs_seq_shadow_level_cfg),
      .regs_seq_shadow_cfg          (regs_seq_shadow_cfg),
      .regs_io_shadow_trig_cfg      (regs_io_shadow_trig_cfg),
      .regs_io_shadow_xtrig_cfg     (regs_io_shadow_xtrig_cfg),
      .regs_io_shadow_xtrig_link_cfg(regs_io_shadow_xtrig_link_cfg),
      .regs_dict_cmd                (regs_dict_cmd),
      .regs_capture_cfg             (regs_capture_cfg),
      .regs_all_ctrl_s0             (regs_all_ctrl_s0),
      .regs_merge_clear_hits        (regs_merge_clear_hits),
      .regs_merge_clear_suppressed  (regs_merge_clear_suppressed),
      .regs_prbs_cfg                (regs_prbs_cfg),
      .regs_prbs_cmd                (regs_prbs_cmd),
      .regs_xlink_cfg               (regs_xlink_cfg),
      .regs_xlink_cmd               (regs_xlink_cmd),
      .ingress_regs_down            (ingress_deskew_down_s0),
      .deskew_regs_status           (deskew_regs_status),
      .deskew_regs_skew             (deskew_regs_skew),
      .merge_regs_hit_count         (merge_regs_hit_count),
      .merge_regs_suppressed_count  (merge_regs_suppressed_count),
      .merge_regs_group_hit_count   (merge_regs_group_hit_count),
      .merge_regs_dict_hit_count    (merge_regs_dict_hit_count),
      .dict_regs_status             (dict_regs_status),
      .capture_regs_status          (capture_regs_status),
      .seq_regs_level               (seq_regs_level),
      .seq_regs_stopped             (seq_regs_stopped),
      .io_regs_trigger              (io_regs_trigger),
      .prbs_regs_status             (prbs_regs_status),
      .xlink_regs_status            (xlink_regs_status),
      .irq                          (irq)
  );

  // capture and DMA
  if (CAPTURE_EN) begin : g_capture
    pho_capture_top #(
        .NUM_LANES     (NUM_LANES),
        .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
        .AXI_ID_WIDTH  (AXI_ID_WIDTH)
    ) u_capture (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .regs_capture_cfg       (regs_capture_cfg),
        .regs_capture_ctrl_s0   (regs_all_ctrl_s0),
        .deskew_capture_word_s3 (deskew_capture_word_s3),
        .deskew_capture_align_s3(deskew_merge_align_s3),
        .seq_capture_trigger_s16(seq_capture_trigger_s16.complete),
        .seq_capture_report_s16 (seq_capture_trigger_s16),
        .capture_regs_status    (capture_regs_status),
        .m_axi_awvalid          (m_axi_awvalid),
        .m_axi_awready          (m_axi_awready),
        .m_axi_awid             (m_axi_awid),
        .m_axi_awaddr           (m_axi_awaddr),
        .m_axi_awlen            (m_axi_awlen),
        .m_axi_awsize           (m_axi_awsize),
        .m_axi_awburst          (m_axi_awburst),
        .m_axi_awlock           (m_axi_awlock),
        .m_axi_awcache          (m_axi_awcache),
        .m_axi_awprot           (m_axi_awprot),
        .m_axi_wvalid           (m_axi_wvalid),
        .m_axi_wready           (m_axi_wready),
        .m_axi_wdata            (m_axi_wdata),
        .m_axi_wstrb            (m_axi_wstrb),
        .m_axi_wlast            (m_axi_wlast),
        .m_axi_bvalid           (m_axi_bvalid),
        .m_axi_bready           (m_axi_bready),
        .m_axi_bid              (m_axi_bid),
        .m_axi_bresp            (m_axi_bresp)
    );
  end else begin : g_no_capture
    assign capture_regs_status = '0;
    assign m_axi_awvalid       = 1'b0;
    assign m_axi_awid          = '0;
    assign m_axi_awaddr        = '0;
    assign m_axi_awlen         = '0;
    assign m_axi_awsize        = '0;
    assign m_axi_awburst       = '0;
    assign m_axi_awlock        = 1'b0;
    assign m_axi_awcache       = '0;
    assign m_axi_awprot        = '0;
    assign m_axi_wvalid        = 1'b0;
    assign m_axi_wdata         = '0;
    assign m_axi_wstrb         = '0;
    assign m_axi_wlast         = 1'b0;
    assign m_axi_bready        = 1'b0;
  end

endmodule
