module pho_regs_checker
  import pho_pkg::*;
  import pho_regs_pkg::*;
#(
    parameter bit DICT_EN    = 1'b1,
    parameter bit CAPTURE_EN = 1'b1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          psel,
    input logic                                          penable,
    input logic                                          pwrite,
    input logic                 [        APB_ADDR_W-1:0] paddr,
    input logic                 [        APB_DATA_W-1:0] pwdata,
    input logic                 [        APB_STRB_W-1:0] pstrb,
    input logic                 [                   2:0] pprot,
    input logic                 [        APB_DATA_W-1:0] prdata,
    input logic                                          pready,
    input logic                                          pslverr,
    input pho_match_cfg_t       [ NUM_LANE_MATCHERS-1:0] regs_match_shadow_cfg,
    input pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_group_shadow_cfg,
    input pho_dict_cfg_t                                 regs_dict_shadow_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields that the refusal rules name are checked
    input pho_dict_cmd_t                                 regs_dict_cmd,
    input pho_capture_cfg_t                              regs_capture_cfg,
    input pho_dict_status_t                              dict_regs_status,
    input pho_capture_status_t                           capture_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input pho_level_cfg_t       [        NUM_LEVELS-1:0] regs_seq_shadow_level_cfg,
    input pho_seq_cfg_t                                  regs_seq_shadow_cfg,
    input pho_trig_out_cfg_t    [      NUM_TRIG_OUT-1:0] regs_io_shadow_trig_cfg,
    input pho_xtrig_cfg_t       [         NUM_XTRIG-1:0] regs_io_shadow_xtrig_cfg,
    input pho_prbs_cfg_t        [         MAX_LANES-1:0] regs_prbs_cfg,
    input pho_prbs_cmd_t        [         MAX_LANES-1:0] regs_prbs_cmd,
    input pho_ctrl_t                                     regs_all_ctrl_s0,
    input logic                                          regs_merge_clear_hits,
    input logic                                          regs_merge_clear_suppressed,
    input logic                                          irq,
    input logic                                          commit_hold,
    input logic                                          bank_write_valid
);

  localparam int unsigned AGE_W = $clog2(COMMIT_FLIGHT_CYCLES + 2);
  localparam logic [AGE_W-1:0] AGE_IDLE = AGE_W'(COMMIT_FLIGHT_CYCLES + 1);

  logic             access;
  logic             completion;
  logic             shadow_address;
  logic [AGE_W-1:0] commit_age_q;
  logic             token_in_flight;
  logic             group_match_shadow_address;
  logic             dict_shadow_address;
  logic             dict_command_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // the trigger-only build has no drain to check against
  logic             control_arm_write;
  /* verilator lint_on UNUSEDSIGNAL */

  assign access = psel && penable;
  assign completion = access && pready;

  // global sequencer setup and the matcher, level and trigger output windows
  // and the group matcher setup and the dictionary search setup
  assign group_match_shadow_address = (paddr[15:12] == 4'h4) && (paddr[4:2] != 3'h5);
  assign dict_shadow_address = (paddr == 16'h5018) || (paddr == 16'h501C);
  assign shadow_address             = (paddr == 16'h0018)
                                    || (paddr[15:12] inside {4'h1, 4'h2, 4'h3})
                                    || group_match_shadow_address
                                    || dict_shadow_address;

  // commands that a unit state refuses
  assign dict_command_write = completion && pwrite && (paddr == 16'h5000) && (pwdata[1:0] != '0);
  assign control_arm_write  = completion && pwrite && (paddr == 16'h0008)
                            && (pwdata[0] || pwdata[2]);

  // cycles since the last commit pulse, saturating once the token has landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_q <= AGE_IDLE;
    end else if (regs_all_ctrl_s0.commit) begin
      commit_age_q <= AGE_W'(1);
    end else if (commit_age_q != AGE_IDLE) begin
      commit_age_q <= commit_age_q + 1'b1;
    end
  end

  assign token_in_flight = regs_all_ctrl_s0.commit || (commit_age_q < AGE_W'(COMMIT_FLIGHT_CYCLES));

  // APB sequencing
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> access)
  else $error("setup phase not followed by access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access)
  else $error("access phase dropped before pready");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !completion |=> $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("request changed during a transfer");

  a_no_access_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) completion |=> !penable)
  else $error("access phase continues after completion");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("pready outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}))
  else $error("response unknown");

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) completion && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("read data unknown");

  // checked through reset from its second edge, because a flop whose reset is already low at
  // time zero in a random-start simulation only takes its reset value at the first edge
  a_no_pready_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !pready && !pslverr)
  else $error("pready while in reset");

  // commit token
  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_ctrl_s0.commit |-> commit_age_q > AGE_W'(COMMIT_FLIGHT_CYCLES))
  else $error("commit while a token is in flight");

  a_shadow_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion && pwrite && shadow_address |-> !token_in_flight)
  else $error("shadow write completed while a token is in flight");

  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_age_q <= AGE_W'(COMMIT_FLIGHT_CYCLES)
    |-> $stable(
      {
        regs_match_shadow_cfg,
        regs_group_shadow_cfg,
        regs_dict_shadow_cfg,
        regs_seq_shadow_level_cfg,
        regs_seq_shadow_cfg,
        regs_io_shadow_trig_cfg,
        regs_io_shadow_xtrig_cfg
      }
  ))
  else $error("shadow changed while a token is in flight");

  // command pulses
  a_arm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_ctrl_s0.arm |-> regs_all_ctrl_s0.armed && !regs_all_ctrl_s0.disarm)
  else $error("arm pulse without armed");

  a_disarm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_ctrl_s0.disarm |-> !regs_all_ctrl_s0.armed && !regs_all_ctrl_s0.rearm)
  else $error("disarm pulse while armed");

  a_rearm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_ctrl_s0.rearm |-> regs_all_ctrl_s0.armed)
  else $error("rearm pulse while disarmed");

  // dictionary commands
  a_dict_command_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_dict_cmd.valid |-> regs_dict_cmd.op != DICT_OP_NONE)
  else $error("dictionary command without an operation");

  a_dict_command_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_dict_cmd.valid |-> !dict_regs_status.busy)
  else $error("dictionary command issued while the engine is busy");

  a_dict_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_dict_cmd.valid |=> !regs_dict_cmd.valid ##1 !regs_dict_cmd.valid)
  else $error("dictionary commands closer than the engine takes them up");

  a_dict_command_refused :
  assert property (@(posedge clk) disable iff (!rst_n) dict_command_write && (!DICT_EN || $past(
      dict_regs_status.busy
  )) |-> pslverr)
  else $error("dictionary command accepted while the engine was busy");

  a_dict_command_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    dict_command_write && !pslverr |=> regs_dict_cmd.valid
                                       && regs_dict_cmd.op == pho_dict_op_e'($past(
      pwdata[1:0]
  )))
  else $error("accepted dictionary command gave no pulse");

  // arm and a running drain
  if (CAPTURE_EN) begin : g_capture
    a_arm_refused_while_draining :
    assert property (@(posedge clk) disable iff (!rst_n) control_arm_write && $past(
        capture_regs_status.state == CAPTURE_DRAINING
    ) |-> pslverr)
    else $error("arm accepted while a drain ran");

    a_no_arm_into_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_ctrl_s0.arm || regs_all_ctrl_s0.rearm
      |-> $past(
        capture_regs_status.state != CAPTURE_DRAINING, 2
    ))
    else $error("arm pulse from a transfer that met a running drain");
  end

  // capture settings hold their rules
  a_pretrigger_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(regs_capture_cfg.pretrigger_depth) <= PRETRIGGER_MAX)
  else $error("pre-trigger depth above its limit");

  a_dma_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_capture_cfg.dma_base[DMA_BASE_ALIGN_W-1:0] == '0)
  else $error("DMA base not aligned");

  a_single_cycle_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    |{regs_all_ctrl_s0.arm, regs_all_ctrl_s0.disarm, regs_all_ctrl_s0.rearm,
      regs_merge_clear_hits, regs_merge_clear_suppressed}
    |=> !(|{regs_all_ctrl_s0.arm, regs_all_ctrl_s0.disarm, regs_all_ctrl_s0.rearm,
            regs_merge_clear_hits, regs_merge_clear_suppressed}))
  else $error("command pulse longer than one cycle");

  // PRBS checker settings and commands
  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_prbs
    a_prbs_polynomial :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(regs_prbs_cfg[lane].polynomial) < 32'(PRBS_POLYNOMIAL_LIMIT))
    else $error("PRBS polynomial code %0d stored", regs_prbs_cfg[lane].polynomial);

    a_prbs_single_cycle_pulses :
    assert property (@(posedge clk) disable iff (!rst_n)
      |regs_prbs_cmd[lane] |=> !(|regs_prbs_cmd[lane]))
    else $error("PRBS command pulse longer than one cycle");

    a_prbs_restart_from_write :
    assert property (@(posedge clk) disable iff (!rst_n) regs_prbs_cmd[lane].restart |-> $past(
        completion && pwrite && !pslverr && paddr == 16'(16'h7000 + 16'h40 * lane)
    ))
    else $error("PRBS restart without an accepted settings write");
  end

  // transfer timing and error responses, also proved on the APB slave alone (dv/formal)
  logic unmapped_address;

  assign unmapped_address = (paddr[15:12] > 4'h8)
                          || (paddr[15:12] == 4'h8 && paddr[11:6] != '0)
                          || (paddr[15:12] == 4'h8 && paddr[5:3] == 3'b011)
                          || (paddr[15:12] == 4'h7 && paddr[11:10] != '0)
                          || (paddr[15:12] == 4'h0 && paddr[11:8] > 4'h2);

  a_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable && !pwrite |=> !pready ##1 !pready ##1 pready)
  else $error("read did not complete in the third access cycle");

  a_unheld_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable ##1 !commit_hold ##1 !commit_hold |-> !pready ##1 pready)
  else $error("transfer without a commit hold did not complete in the third access cycle");

  a_no_early_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready ##1 !pready)
  else $error("transfer completed before its third access cycle");

  a_misaligned_error :
  assert property (@(posedge clk) disable iff (!rst_n) completion && paddr[1:0] != '0 |-> pslverr)
  else $error("misaligned access completed without pslverr");

  a_strobe_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion && pwrite && pstrb != '1 |-> pslverr)
  else $error("write with a strobe low completed without pslverr");

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) completion && unmapped_address |-> pslverr)
  else $error("unmapped access completed without pslverr");

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion && !pwrite && pslverr |-> prdata == '0)
  else $error("refused read returned data");

  a_write_only_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_write_valid |-> completion && pwrite && !pslverr)
  else $error("register write outside an accepted write");

  a_ok_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion && pwrite && !pslverr |-> bank_write_valid)
  else $error("accepted write did not reach the registers");

endmodule

bind pho_regs pho_regs_checker #(
    .DICT_EN   (DICT_EN),
    .CAPTURE_EN(CAPTURE_EN)
) u_regs_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .psel                       (psel),
    .penable                    (penable),
    .pwrite                     (pwrite),
    .paddr                      (paddr),
    .pwdata                     (pwdata),
    .pstrb                      (pstrb),
    .pprot                      (pprot),
    .prdata                     (prdata),
    .pready                     (pready),
    .pslverr                    (pslverr),
    .regs_match_shadow_cfg      (regs_match_shadow_cfg),
    .regs_group_shadow_cfg      (regs_group_shadow_cfg),
    .regs_dict_shadow_cfg       (regs_dict_shadow_cfg),
    .regs_dict_cmd              (regs_dict_cmd),
    .regs_capture_cfg           (regs_capture_cfg),
    .dict_regs_status           (dict_regs_status),
    .capture_regs_status        (capture_regs_status),
    .regs_seq_shadow_level_cfg  (regs_seq_shadow_level_cfg),
    .regs_seq_shadow_cfg        (regs_seq_shadow_cfg),
    .regs_io_shadow_trig_cfg    (regs_io_shadow_trig_cfg),
    .regs_io_shadow_xtrig_cfg   (regs_io_shadow_xtrig_cfg),
    .regs_prbs_cfg              (regs_prbs_cfg),
    .regs_prbs_cmd              (regs_prbs_cmd),
    .regs_all_ctrl_s0           (regs_all_ctrl_s0),
    .regs_merge_clear_hits      (regs_merge_clear_hits),
    .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
    .irq                        (irq),
    .commit_hold                (global_apb_commit_hold),
    .bank_write_valid           (apb_bank_write.valid)
);
