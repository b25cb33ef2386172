module pho_trig_io_checker
  import pho_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input pho_trig_out_cfg_t [      NUM_TRIG_OUT-1:0]                  regs_io_trig_cfg,
    input logic              [         NUM_XTRIG-1:0]                  io_merge_xtrig_s0,
    input pho_level_report_t [        NUM_LEVELS-1:0]                  seq_io_report_s16,
    input logic              [      NUM_TRIG_OUT-1:0]                  io_out_valid,
    input logic              [      NUM_TRIG_OUT-1:0][   OFFSET_W-1:0] io_out_offset,
    input logic              [      NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0] io_out_timestamp,
    input logic              [      NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0] io_out_group,
    input logic              [      NUM_TRIG_OUT-1:0]                  io_regs_trigger,
    input pho_trig_out_cfg_t [      NUM_TRIG_OUT-1:0]                  trig_active_cfg,
    input pho_xtrig_cfg_t    [         NUM_XTRIG-1:0]                  xtrig_cfg_s0,
    input logic              [STAGE_LEVEL_REPORT-1:1]                  commit_delay
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned FORMAT_DEPTH = STAGE_TRIG_OUT - STAGE_LEVEL_REPORT;

  logic                                 warm;
  pho_level_report_t [NUM_TRIG_OUT-1:0] selected_report;
  logic              [NUM_TRIG_OUT-1:0] selected_pulse;

  always_comb begin
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      selected_report[k] = seq_io_report_s16[trig_active_cfg[k].level];
      selected_pulse[k]  = trig_active_cfg[k].enable && selected_report[k].complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= 1'b0;
    end else begin
      warm <= 1'b1;
    end
  end

  // outputs
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> io_out_valid == '0 && io_regs_trigger == '0);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(io_out_valid));

  a_interrupt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) io_regs_trigger == io_out_valid);

  for (genvar k = 0; k < NUM_TRIG_OUT; k++) begin : g_output
    a_fields_held :
    assert property (@(posedge clk) disable iff (!rst_n) !io_out_valid[k] |-> $stable(
        io_out_offset[k]
    ) && $stable(
        io_out_timestamp[k]
    ) && $stable(
        io_out_group[k]
    ));

    a_pulse_from_level :
    assert property (@(posedge clk) disable iff (!rst_n) warm |-> io_out_valid[k] == $past(
        selected_pulse[k], FORMAT_DEPTH
    ));

    a_fields_from_level :
    assert property (@(posedge clk) disable iff (!rst_n) io_out_valid[k] |->
        io_out_offset[k] == $past(
        selected_report[k].offset, FORMAT_DEPTH
    ) && io_out_timestamp[k] == $past(
        selected_report[k].timestamp, FORMAT_DEPTH
    ) && io_out_group[k] == $past(
        selected_report[k].group, FORMAT_DEPTH
    ));
  end

  // cross-trigger inputs
  for (genvar i = 0; i < NUM_XTRIG; i++) begin : g_xtrig
    a_xtrig_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        io_merge_xtrig_s0[i] |-> xtrig_cfg_s0[i].enable);
  end

  // the shadow must hold while the commit token is on its way
  a_trig_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n) |commit_delay |-> $stable(regs_io_trig_cfg));

endmodule

bind pho_trig_io pho_trig_io_checker u_trig_io_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_io_trig_cfg (regs_io_trig_cfg),
    .io_merge_xtrig_s0(io_merge_xtrig_s0),
    .seq_io_report_s16(seq_io_report_s16),
    .io_out_valid     (io_out_valid),
    .io_out_offset    (io_out_offset),
    .io_out_timestamp (io_out_timestamp),
    .io_out_group     (io_out_group),
    .io_regs_trigger  (io_regs_trigger),
    .trig_active_cfg  (trig_active_cfg),
    .xtrig_cfg_s0     (xtrig_cfg_s0),
    .commit_delay     (commit_delay)
);
