module pho_trig_io
  import pho_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  pho_trig_out_cfg_t   [NUM_TRIG_OUT-1:0]                   regs_io_trig_cfg,
    input  pho_xtrig_cfg_t      [   NUM_XTRIG-1:0]                   regs_io_xtrig_cfg,
    input  pho_xtrig_link_cfg_t [   NUM_XTRIG-1:0]                   regs_io_xtrig_link_cfg,
    input  logic                                                     regs_io_commit_s0,
    input  logic                [   NUM_XTRIG-1:0]                   xtrig_io_in,
    input  logic                [   NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_io_release_s0,
    output logic                [   NUM_XTRIG-1:0]                   io_merge_xtrig_s0,
    input  pho_level_report_t   [  NUM_LEVELS-1:0]                   seq_io_report_s16,
    output logic                [NUM_TRIG_OUT-1:0]                   io_out_valid,
    output logic                [NUM_TRIG_OUT-1:0][    OFFSET_W-1:0] io_out_offset,
    output logic                [NUM_TRIG_OUT-1:0][ TIMESTAMP_W-1:0] io_out_timestamp,
    output logic                [NUM_TRIG_OUT-1:0][ GROUP_IDX_W-1:0] io_out_group,
    output logic                [NUM_TRIG_OUT-1:0]                   io_regs_trigger,
    output logic                [NUM_TRIG_OUT-1:0]                   io_xlink_trigger_s17
);

  localparam int unsigned COMMIT_DEPTH = STAGE_LEVEL_REPORT - STAGE_INGRESS;

  logic                [   NUM_XTRIG-1:0]                   xtrig_sample_s0;
  logic                [   NUM_XTRIG-1:0]                   xtrig_sample_s1;
  logic                [   NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] link_release_s1;
  pho_xtrig_cfg_t      [   NUM_XTRIG-1:0]                   xtrig_active_cfg;
  pho_xtrig_cfg_t      [   NUM_XTRIG-1:0]                   xtrig_cfg_s0;
  pho_xtrig_link_cfg_t [   NUM_XTRIG-1:0]                   link_active_cfg;
  pho_xtrig_link_cfg_t [   NUM_XTRIG-1:0]                   link_cfg_s0;
  logic                [COMMIT_DEPTH-1:1]                   commit_delay;
  pho_trig_out_cfg_t   [NUM_TRIG_OUT-1:0]                   trig_active_cfg;
  pho_trigger_t        [NUM_TRIG_OUT-1:0]                   trigger_s16;
  pho_trigger_t        [NUM_TRIG_OUT-1:0]                   trigger_s17;

  // cross-trigger sampling on the lane word edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xtrig_sample_s0 <= '0;
      xtrig_sample_s1 <= '0;
      link_release_s1 <= '0;
    end else begin
      xtrig_sample_s0 <= xtrig_io_in;
      xtrig_sample_s1 <= xtrig_sample_s0;
      link_release_s1 <= xlink_io_release_s0;
    end
  end

  // the commit cycle itself is stage 0 here, so the shadow is used directly in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xtrig_active_cfg <= '0;
      link_active_cfg  <= '0;
    end else if (regs_io_commit_s0) begin
      xtrig_active_cfg <= regs_io_xtrig_cfg;
      link_active_cfg  <= regs_io_xtrig_link_cfg;
    end
  end

  assign xtrig_cfg_s0 = regs_io_commit_s0 ? regs_io_xtrig_cfg : xtrig_active_cfg;
  assign link_cfg_s0  = regs_io_commit_s0 ? regs_io_xtrig_link_cfg : link_active_cfg;

  always_comb begin
    for (int i = 0; i < NUM_XTRIG; i++) begin
      logic level;
      logic level_before;
      if (link_cfg_s0[i].source) begin
        level        = |(xlink_io_release_s0[i] & link_cfg_s0[i].link_mask);
        level_before = |(link_release_s1[i] & link_cfg_s0[i].link_mask);
      end else begin
        level        = xtrig_sample_s0[i];
        level_before = xtrig_sample_s1[i];
      end
      level = level ^ xtrig_cfg_s0[i].invert;
      level_before = level_before ^ xtrig_cfg_s0[i].invert;
      io_merge_xtrig_s0[i] = xtrig_cfg_s0[i].enable && level &&
                             !(xtrig_cfg_s0[i].edge_detect && level_before);
    end
  end

  // output setup follows the commit to stage 16
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_delay <= '0;
    end else begin
      commit_delay <= {commit_delay[COMMIT_DEPTH-2:1], regs_io_commit_s0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_active_cfg <= '0;
    end else if (commit_delay[COMMIT_DEPTH-1]) begin
      trig_active_cfg <= regs_io_trig_cfg;
    end
  end

  // level select
  always_comb begin
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // beyond_word is read by the capture only
      pho_level_report_t report;
      /* verilator lint_on UNUSEDSIGNAL */
      report                   = seq_io_report_s16[trig_active_cfg[k].level];
      trigger_s16[k].valid     = trig_active_cfg[k].enable && report.complete;
      trigger_s16[k].offset    = report.offset;
      trigger_s16[k].timestamp = report.timestamp;
      trigger_s16[k].group     = report.group;
    end
  end

  // format and output registers, fields held between pulses
  for (genvar k = 0; k < NUM_TRIG_OUT; k++) begin : g_output
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trigger_s17[k].valid <= 1'b0;
        io_out_valid[k]      <= 1'b0;
      end else begin
        trigger_s17[k].valid <= trigger_s16[k].valid;
        io_out_valid[k]      <= trigger_s17[k].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (trigger_s16[k].valid) begin
        trigger_s17[k].offset    <= trigger_s16[k].offset;
        trigger_s17[k].timestamp <= trigger_s16[k].timestamp;
        trigger_s17[k].group     <= trigger_s16[k].group;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        io_out_offset[k]    <= '0;
        io_out_timestamp[k] <= '0;
        io_out_group[k]     <= '0;
      end else if (trigger_s17[k].valid) begin
        io_out_offset[k]    <= trigger_s17[k].offset;
        io_out_timestamp[k] <= trigger_s17[k].timestamp;
        io_out_group[k]     <= trigger_s17[k].group;
      end
    end
  end

  assign io_regs_trigger = io_out_valid;

  for (genvar k = 0; k < NUM_TRIG_OUT; k++) begin : g_link_trigger
    assign io_xlink_trigger_s17[k] = trigger_s17[k].valid;
  end

endmodule
