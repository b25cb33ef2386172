module pho_trig_io_formal
  import pho_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input pho_trig_out_cfg_t [NUM_TRIG_OUT-1:0]   regs_io_trig_cfg,
    input pho_xtrig_cfg_t    [   NUM_XTRIG-1:0]   regs_io_xtrig_cfg,
    input logic                                   regs_io_commit_s0,
    input logic              [   NUM_XTRIG-1:0]   xtrig_io_in,
    input logic [NUM_LINKS-1:0][NUM_TRIG_OUT-1:0] xlink_io_release_s0,
    input pho_level_report_t [  NUM_LEVELS-1:0]   seq_io_report_s16
);

  localparam int unsigned FORMAT_DEPTH = STAGE_TRIG_OUT - STAGE_LEVEL_REPORT;

  logic [   NUM_XTRIG-1:0]                  io_merge_xtrig_s0;
  logic [NUM_TRIG_OUT-1:0]                  io_out_valid;
  logic [NUM_TRIG_OUT-1:0][   OFFSET_W-1:0] io_out_offset;
  logic [NUM_TRIG_OUT-1:0][TIMESTAMP_W-1:0] io_out_timestamp;
  logic [NUM_TRIG_OUT-1:0][GROUP_IDX_W-1:0] io_out_group;
  logic [NUM_TRIG_OUT-1:0]                  io_regs_trigger;
  logic [NUM_TRIG_OUT-1:0]                  io_xlink_trigger_s17;

  pho_trig_io u_io (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_io_trig_cfg (regs_io_trig_cfg),
      .regs_io_xtrig_cfg(regs_io_xtrig_cfg),
      .regs_io_xtrig_link_cfg('0),
      .regs_io_commit_s0(regs_io_commit_s0),
      .xtrig_io_in      (xtrig_io_in),
      .xlink_io_release_s0(xlink_io_release_s0),
      .io_merge_xtrig_s0(io_merge_xtrig_s0),
      .seq_io_report_s16(seq_io_report_s16),
      .io_out_valid     (io_out_valid),
      .io_out_offset    (io_out_offset),
      .io_out_timestamp (io_out_timestamp),
      .io_out_group     (io_out_group),
      .io_regs_trigger  (io_regs_trigger),
      .io_xlink_trigger_s17(io_xlink_trigger_s17)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // the level report that each output selects under its active setup, carried to the output stage
  pho_level_report_t [NUM_TRIG_OUT-1:0] selected;
  logic              [NUM_TRIG_OUT-1:0] pulse;
  pho_level_report_t [FORMAT_DEPTH-1:0][NUM_TRIG_OUT-1:0] selected_delay_q;
  logic              [FORMAT_DEPTH-1:0][NUM_TRIG_OUT-1:0] pulse_delay_q;
  logic              [FORMAT_DEPTH:0] warm_q;

  always_comb begin
    for (int k = 0; k < NUM_TRIG_OUT; k++) begin
      selected[k] = seq_io_report_s16[u_io.trig_active_cfg[k].level];
      pulse[k]    = u_io.trig_active_cfg[k].enable && selected[k].complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_delay_q <= '0;
      pulse_delay_q    <= '0;
      warm_q           <= '0;
    end else begin
      selected_delay_q <= {selected_delay_q[FORMAT_DEPTH-2:0], selected};
      pulse_delay_q    <= {pulse_delay_q[FORMAT_DEPTH-2:0], pulse};
      warm_q           <= {warm_q[FORMAT_DEPTH-1:0], 1'b1};
    end
  end

  // a completion leaves exactly two cycles after its level report, with its own fields
  always_comb begin
    if (rst_n && warm_q[FORMAT_DEPTH-1]) begin
      a_pulse_latency : assert (io_out_valid == pulse_delay_q[FORMAT_DEPTH-1]);
      a_interrupt_latency : assert (io_regs_trigger == pulse_delay_q[FORMAT_DEPTH-1]);
    end
  end

  for (genvar k = 0; k < NUM_TRIG_OUT; k++) begin : g_output
    always_comb begin
      if (rst_n && io_out_valid[k]) begin
        a_fields_latency :
        assert (io_out_offset[k] == selected_delay_q[FORMAT_DEPTH-1][k].offset &&
                io_out_timestamp[k] == selected_delay_q[FORMAT_DEPTH-1][k].timestamp &&
                io_out_group[k] == selected_delay_q[FORMAT_DEPTH-1][k].group);
      end
    end
  end

endmodule
