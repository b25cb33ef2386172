module pho_dict_top
  import pho_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // the de-striper applies the group field
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_dict_cfg_t                          regs_dict_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   regs_dict_commit_s0,
    input  pho_dict_cmd_t                          regs_dict_cmd,
    input  pho_group_stream_t                      group_dict_stream_s4,
    output pho_dict_hit_t     [NUM_DICT_PORTS-1:0] dict_merge_hit_s7,
    output logic              [   GROUP_IDX_W-1:0] dict_merge_group_s7,
    output pho_dict_status_t                       dict_regs_status
);

  localparam int unsigned READY_DELAY = 3;

  logic                              commit_s1;
  logic                              commit_s2;
  logic                              commit_s3;
  logic            [GROUP_IDX_W-1:0] group_s5;
  logic            [GROUP_IDX_W-1:0] group_s6;
  logic                              clear_started;
  logic            [READY_DELAY-1:0] clear_done_delay;
  pho_dict_write_t                   insert_lookup_write;

  // commit token, which loads the ports' positions at stage 3 for the word of the commit cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s1 <= 1'b0;
      commit_s2 <= 1'b0;
      commit_s3 <= 1'b0;
    end else begin
      commit_s1 <= regs_dict_commit_s0;
      commit_s2 <= commit_s1;
      commit_s3 <= commit_s2;
    end
  end

  // searched group, for suppression in the merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_s5            <= '0;
      group_s6            <= '0;
      dict_merge_group_s7 <= '0;
    end else begin
      group_s5            <= group_dict_stream_s4.group;
      group_s6            <= group_s5;
      dict_merge_group_s7 <= group_s6;
    end
  end

  // the RAMs hold no defined entry until the clear after reset ends
  // ready follows the fall of busy by three cycles, because a last clear write issued in the
  // cycle in which busy falls is registered at the tables and lands one edge later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_started    <= 1'b0;
      clear_done_delay <= '0;
    end else begin
      if (dict_regs_status.busy) begin
        clear_started <= 1'b1;
      end
      clear_done_delay <= {
        clear_done_delay[READY_DELAY-2:0],
        clear_done_delay[0] || (clear_started && !dict_regs_status.busy)
      };
    end
  end

  pho_dict_insert u_insert (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dict_cmd      (regs_dict_cmd),
      .insert_lookup_write(insert_lookup_write),
      .dict_regs_status   (dict_regs_status)
  );

  for (genvar port = 0; port < NUM_DICT_PORTS; port++) begin : g_port
    pho_dict_lookup_port #(
        .RESET_POSITION(DICT_POSITION_W'(port))
    ) u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .regs_port_position  (regs_dict_cfg.position[port]),
        .top_port_load_s3    (commit_s3),
        .top_port_ready      (clear_done_delay[READY_DELAY-1]),
        .group_dict_stream_s4(group_dict_stream_s4),
        .insert_lookup_write (insert_lookup_write),
        .port_merge_hit_s7   (dict_merge_hit_s7[port])
    );
  end

endmodule
