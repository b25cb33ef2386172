module pho_regs
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 16,
    parameter bit          DICT_EN    = 1'b1,
    parameter bit          CAPTURE_EN = 1'b1
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // the bound checker samples the reset in its assertions
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // every access is served alike, whatever its protection level
    input  logic [APB_PROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // lane and group setup, not shadowed
    output pho_lane_cfg_t  [ NUM_LANES-1:0] regs_ingress_lane_cfg,
    output pho_group_cfg_t [NUM_GROUPS-1:0] regs_deskew_group_cfg,
    output logic           [NUM_GROUPS-1:0] regs_deskew_realign,

    // trigger setup, shadowed
    output pho_match_cfg_t       [ NUM_LANE_MATCHERS-1:0] regs_match_shadow_cfg,
    output pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_group_shadow_cfg,
    output pho_dict_cfg_t                                 regs_dict_shadow_cfg,
    output pho_level_cfg_t       [        NUM_LEVELS-1:0] regs_seq_shadow_level_cfg,
    output pho_seq_cfg_t                                  regs_seq_shadow_cfg,
    output pho_trig_out_cfg_t    [      NUM_TRIG_OUT-1:0] regs_io_shadow_trig_cfg,
    output pho_xtrig_cfg_t       [         NUM_XTRIG-1:0] regs_io_shadow_xtrig_cfg,
    output pho_xtrig_link_cfg_t  [         NUM_XTRIG-1:0] regs_io_shadow_xtrig_link_cfg,

    // dictionary commands and capture settings
    output pho_dict_cmd_t    regs_dict_cmd,
    output pho_capture_cfg_t regs_capture_cfg,

    // PRBS checker settings and commands, not shadowed
    output pho_prbs_cfg_t [MAX_LANES-1:0] regs_prbs_cfg,
    output pho_prbs_cmd_t [MAX_LANES-1:0] regs_prbs_cmd,

    // link settings and commands, not shadowed
    output pho_xlink_cfg_t regs_xlink_cfg,
    output pho_xlink_cmd_t regs_xlink_cmd,

    // commands
    output pho_ctrl_t regs_all_ctrl_s0,
    output logic      regs_merge_clear_hits,
    output logic      regs_merge_clear_suppressed,

    // status
    input  logic                [         NUM_LANES-1:0]                ingress_regs_down,
    input  pho_group_status_t   [        NUM_GROUPS-1:0]                deskew_regs_status,
    input  logic                [         NUM_LANES-1:0][   SKEW_W-1:0] deskew_regs_skew,
    input  logic                [ NUM_LANE_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_hit_count,
    input  logic                [        NUM_GROUPS-1:0][COUNTER_W-1:0] merge_regs_suppressed_count,
    input  logic                [NUM_GROUP_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_group_hit_count,
    /* verilator lint_off UNUSEDSIGNAL */
    // the trigger-only build reads neither the dictionary nor the capture
    input  logic                [    NUM_DICT_PORTS-1:0][COUNTER_W-1:0] merge_regs_dict_hit_count,
    input  pho_dict_status_t                                            dict_regs_status,
    input  pho_capture_status_t                                         capture_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [       LEVEL_IDX_W-1:0]                seq_regs_level,
    input  logic                                                        seq_regs_stopped,
    input  logic                [      NUM_TRIG_OUT-1:0]                io_regs_trigger,
    input  pho_prbs_status_t    [         MAX_LANES-1:0]                prbs_regs_status,
    input  pho_xlink_status_t                                           xlink_regs_status,
    output logic                                                        irq
);

  logic            [      BANK_INDEX_W-1:0]                  apb_bank_read_index_p1;
  logic            [       BANK_WORD_W-1:0]                  apb_bank_read_offset_p1;
  logic                                                      apb_bank_read_enable_p1;
  logic            [      BANK_INDEX_W-1:0]                  apb_bank_read_index_p2;
  logic            [       BANK_WORD_W-1:0]                  apb_bank_read_offset_p2;
  logic            [    NUM_READ_BANKS-1:0][ APB_DATA_W-1:0] bank_apb_read_word_p2;
  pho_regs_write_t                                           apb_bank_write;
  logic                                                      global_apb_commit_hold;
  logic                                                      dict_apb_busy;
  logic                                                      capture_apb_draining;
  logic                                                      capture_global_segmented;
  logic                                                      prbs_global_loss_event;
  logic                                                      xlink_apb_rx_enabled;
  logic                                                      xlink_global_sync_error;
  logic                                                      xlink_global_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lane matcher bank has no group field
  logic            [ NUM_LANE_MATCHERS-1:0][GROUP_IDX_W-1:0] match_shadow_group;
  /* verilator lint_on UNUSEDSIGNAL */
  pho_match_cfg_t  [NUM_GROUP_MATCHERS-1:0]                  group_match_shadow_cfg;
  logic            [NUM_GROUP_MATCHERS-1:0][GROUP_IDX_W-1:0] group_match_shadow_group;

  // bus interface
  pho_regs_apb #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (DICT_EN),
      .CAPTURE_EN(CAPTURE_EN)
  ) u_apb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .apb_bank_read_index_p1 (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1(apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1(apb_bank_read_enable_p1),
      .apb_bank_read_index_p2 (apb_bank_read_index_p2),
      .apb_bank_read_offset_p2(apb_bank_read_offset_p2),
      .bank_apb_read_word_p2  (bank_apb_read_word_p2),
      .apb_bank_write         (apb_bank_write),
      .global_apb_commit_hold (global_apb_commit_hold),
      .dict_apb_busy          (dict_apb_busy),
      .capture_apb_draining   (capture_apb_draining),
      .capture_apb_cfg        (regs_capture_cfg),
      .xlink_apb_rx_enabled   (xlink_apb_rx_enabled)
  );

  // bank codes without registers read as 0
  assign bank_apb_read_word_p2[BANK_NONE]                        = '0;
  assign bank_apb_read_word_p2[NUM_READ_BANKS-1:FIRST_FREE_BANK] = '0;

  // control, status and interrupts
  pho_regs_global #(
      .NUM_LANES (NUM_LANES),
      .DICT_EN   (DICT_EN),
      .CAPTURE_EN(CAPTURE_EN)
  ) u_global (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_bank_read_offset_p1    (apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1    (apb_bank_read_enable_p1),
      .global_apb_read_word_p2    (bank_apb_read_word_p2[BANK_GLOBAL]),
      .apb_bank_write             (apb_bank_write),
      .global_apb_commit_hold     (global_apb_commit_hold),
      .regs_seq_shadow_cfg        (regs_seq_shadow_cfg),
      .regs_all_ctrl_s0           (regs_all_ctrl_s0),
      .regs_merge_clear_hits      (regs_merge_clear_hits),
      .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
      .deskew_regs_status         (deskew_regs_status),
      .seq_regs_level             (seq_regs_level),
      .seq_regs_stopped           (seq_regs_stopped),
      .io_regs_trigger            (io_regs_trigger),
      .dict_regs_done             (dict_regs_status.done),
      .capture_regs_drain_done    (capture_regs_status.drain_done),
      .capture_regs_drain_error   (capture_regs_status.drain_error),
      .capture_regs_segment_done  (capture_regs_status.segment_done),
      .capture_global_segmented   (capture_global_segmented),
      .prbs_global_loss_event     (prbs_global_loss_event),
      .xlink_global_sync_error    (xlink_global_sync_error),
      .xlink_global_drop          (xlink_global_drop),
      .irq                        (irq)
  );

  // lanes and groups
  pho_regs_config #(
      .NUM_LANES(NUM_LANES)
  ) u_config (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_bank_read_index_p1     (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1    (apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1    (apb_bank_read_enable_p1),
      .lane_apb_read_word_p2      (bank_apb_read_word_p2[BANK_LANE]),
      .group_apb_read_word_p2     (bank_apb_read_word_p2[BANK_GROUP]),
      .apb_bank_write             (apb_bank_write),
      .regs_ingress_lane_cfg      (regs_ingress_lane_cfg),
      .regs_deskew_group_cfg      (regs_deskew_group_cfg),
      .regs_deskew_realign        (regs_deskew_realign),
      .ingress_regs_down          (ingress_regs_down),
      .deskew_regs_status         (deskew_regs_status),
      .deskew_regs_skew           (deskew_regs_skew),
      .merge_regs_suppressed_count(merge_regs_suppressed_count)
  );

  // lane matchers
  pho_regs_match #(
      .NUM_MATCHERS(NUM_LANE_MATCHERS),
      .NUM_MAPPED  (NUM_LANES * MATCHERS_PER_LANE),
      .BANK        (BANK_MATCH),
      .GROUP_FIELD (1'b0)
  ) u_match (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_bank_read_index_p1 (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1(apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1(apb_bank_read_enable_p1),
      .match_apb_read_word_p2 (bank_apb_read_word_p2[BANK_MATCH]),
      .apb_bank_write         (apb_bank_write),
      .regs_match_shadow_cfg  (regs_match_shadow_cfg),
      .regs_match_shadow_group(match_shadow_group),
      .merge_regs_hit_count   (merge_regs_hit_count)
  );

  // group matchers
  pho_regs_match #(
      .NUM_MATCHERS(NUM_GROUP_MATCHERS),
      .NUM_MAPPED  (NUM_GROUP_MATCHERS),
      .BANK        (BANK_GROUP_MATCH),
      .GROUP_FIELD (1'b1)
  ) u_group_match (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_bank_read_index_p1 (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1(apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1(apb_bank_read_enable_p1),
      .match_apb_read_word_p2 (bank_apb_read_word_p2[BANK_GROUP_MATCH]),
      .apb_bank_write         (apb_bank_write),
      .regs_match_shadow_cfg  (group_match_shadow_cfg),
      .regs_match_shadow_group(group_match_shadow_group),
      .merge_regs_hit_count   (merge_regs_group_hit_count)
  );

  for (genvar matcher = 0; matcher < NUM_GROUP_MATCHERS; matcher++) begin : g_group_match
    assign regs_group_shadow_cfg[matcher].match = group_match_shadow_cfg[matcher];
    assign regs_group_shadow_cfg[matcher].group = group_match_shadow_group[matcher];
  end

  // dictionary
  if (DICT_EN) begin : g_dict
    pho_regs_dict u_dict (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .apb_bank_read_offset_p1  (apb_bank_read_offset_p1),
        .apb_bank_read_enable_p1  (apb_bank_read_enable_p1),
        .dict_apb_read_word_p2    (bank_apb_read_word_p2[BANK_DICT]),
        .apb_bank_write           (apb_bank_write),
        .dict_apb_busy            (dict_apb_busy),
        .regs_dict_shadow_cfg     (regs_dict_shadow_cfg),
        .regs_dict_cmd            (regs_dict_cmd),
        .dict_regs_status         (dict_regs_status),
        .merge_regs_dict_hit_count(merge_regs_dict_hit_count)
    );
  end else begin : g_no_dict
    assign bank_apb_read_word_p2[BANK_DICT] = '0;
    assign dict_apb_busy                    = 1'b0;
    assign regs_dict_shadow_cfg             = '0;
    assign regs_dict_cmd                    = '0;
  end

  // capture and DMA
  if (CAPTURE_EN) begin : g_capture
    pho_regs_capture u_capture (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .apb_bank_read_offset_p1 (apb_bank_read_offset_p1),
        .apb_bank_read_enable_p1 (apb_bank_read_enable_p1),
        .capture_apb_read_word_p2(bank_apb_read_word_p2[BANK_CAPTURE]),
        .apb_bank_write          (apb_bank_write),
        .regs_capture_cfg        (regs_capture_cfg),
        .capture_regs_status     (capture_regs_status)
    );

    assign capture_apb_draining = (capture_regs_status.state == CAPTURE_DRAINING);
    assign capture_global_segmented = regs_capture_cfg.enable &&
        (regs_capture_cfg.segment_shift != '0);
  end else begin : g_no_capture
    assign bank_apb_read_word_p2[BANK_CAPTURE] = '0;
    assign capture_apb_draining                = 1'b0;
    assign capture_global_segmented            = 1'b0;
    assign regs_capture_cfg                    = '0;
  end

  // PRBS checkers
  pho_regs_prbs #(
      .NUM_LANES(NUM_LANES)
  ) u_prbs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_bank_read_index_p2 (apb_bank_read_index_p2),
      .apb_bank_read_offset_p2(apb_bank_read_offset_p2),
      .prbs_apb_read_word_p2  (bank_apb_read_word_p2[BANK_PRBS]),
      .apb_bank_write         (apb_bank_write),
      .config_prbs_lane_cfg   (regs_ingress_lane_cfg),
      .regs_prbs_cfg          (regs_prbs_cfg),
      .regs_prbs_cmd          (regs_prbs_cmd),
      .prbs_regs_status       (prbs_regs_status),
      .prbs_global_loss_event (prbs_global_loss_event)
  );

  // sequencer levels
  pho_regs_level u_level (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_bank_read_index_p1   (apb_bank_read_index_p1),
      .apb_bank_read_offset_p1  (apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1  (apb_bank_read_enable_p1),
      .level_apb_read_word_p2   (bank_apb_read_word_p2[BANK_LEVEL]),
      .apb_bank_write           (apb_bank_write),
      .regs_seq_shadow_level_cfg(regs_seq_shadow_level_cfg)
  );

  // trigger outputs and cross-trigger inputs
  pho_regs_io u_io (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .apb_bank_read_offset_p1      (apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1      (apb_bank_read_enable_p1),
      .io_apb_read_word_p2          (bank_apb_read_word_p2[BANK_IO]),
      .apb_bank_write               (apb_bank_write),
      .regs_io_shadow_trig_cfg      (regs_io_shadow_trig_cfg),
      .regs_io_shadow_xtrig_cfg     (regs_io_shadow_xtrig_cfg),
      .regs_io_shadow_xtrig_link_cfg(regs_io_shadow_xtrig_link_cfg)
  );

  // cross-trigger link
  pho_regs_xlink u_xlink (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_bank_read_offset_p1(apb_bank_read_offset_p1),
      .apb_bank_read_enable_p1(apb_bank_read_enable_p1),
      .xlink_apb_read_word_p2 (bank_apb_read_word_p2[BANK_XLINK]),
      .apb_bank_write         (apb_bank_write),
      .xlink_apb_rx_enabled   (xlink_apb_rx_enabled),
      .regs_xlink_cfg         (regs_xlink_cfg),
      .regs_xlink_cmd         (regs_xlink_cmd),
      .xlink_regs_status      (xlink_regs_status),
      .xlink_global_sync_error(xlink_global_sync_error),
      .xlink_global_drop      (xlink_global_drop)
  );

endmodule
