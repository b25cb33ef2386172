module pho_regs_checker
  import pho_pkg::*;
  import pho_regs_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   psel,
  input logic                                   penable,
  input logic                                   pwrite,
  input logic [APB_ADDR_W-1:0]                  paddr,
  input logic [APB_DATA_W-1:0]                  pwdata,
  input logic [APB_STRB_W-1:0]                  pstrb,
  input logic [2:0]                             pprot,
  input logic [APB_DATA_W-1:0]                  prdata,
  input logic                                   pready,
  input logic                                   pslverr,
  input pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] regs_match_shadow_cfg,
  input pho_level_cfg_t [NUM_LEVELS-1:0]        regs_seq_shadow_level_cfg,
  input pho_seq_cfg_t                           regs_seq_shadow_cfg,
  input pho_trig_out_cfg_t [NUM_TRIG_OUT-1:0]   regs_io_shadow_trig_cfg,
  input pho_xtrig_cfg_t [NUM_XTRIG-1:0]         regs_io_shadow_xtrig_cfg,
  input pho_ctrl_t                              regs_all_ctrl_s0,
  input logic                                   regs_merge_clear_hits,
  input logic                                   regs_merge_clear_suppressed,
  input logic                                   irq
);

  localparam int unsigned AGE_W = $clog2(COMMIT_FLIGHT_CYCLES + 2);
  localparam logic [AGE_W-1:0] AGE_IDLE = AGE_W'(COMMIT_FLIGHT_CYCLES + 1);

  logic                  access;
  logic                  completion;
  logic                  shadow_address;
  logic [AGE_W-1:0]      commit_age_q;
  logic                  token_in_flight;

  assign access     = psel && penable;
  assign completion = access && pready;

  // global sequencer setup and the matcher, level and trigger output windows
  assign shadow_address = (paddr == 16'h0018) || (paddr[15:12] inside {4'h1, 4'h2, 4'h3});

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

  assign token_in_flight = regs_all_ctrl_s0.commit
                         || (commit_age_q < AGE_W'(COMMIT_FLIGHT_CYCLES));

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
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !completion |=> $stable({pwrite, paddr, pwdata, pstrb, pprot}))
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
  assert property (@(posedge clk) disable iff (!rst_n) completion && !pwrite |-> !$isunknown(prdata))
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
    |-> $stable({regs_match_shadow_cfg, regs_seq_shadow_level_cfg, regs_seq_shadow_cfg,
                 regs_io_shadow_trig_cfg, regs_io_shadow_xtrig_cfg}))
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

  a_single_cycle_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    |{regs_all_ctrl_s0.arm, regs_all_ctrl_s0.disarm, regs_all_ctrl_s0.rearm,
      regs_merge_clear_hits, regs_merge_clear_suppressed}
    |=> !(|{regs_all_ctrl_s0.arm, regs_all_ctrl_s0.disarm, regs_all_ctrl_s0.rearm,
            regs_merge_clear_hits, regs_merge_clear_suppressed}))
  else $error("command pulse longer than one cycle");

endmodule

bind pho_regs pho_regs_checker u_regs_checker (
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
  .regs_seq_shadow_level_cfg  (regs_seq_shadow_level_cfg),
  .regs_seq_shadow_cfg        (regs_seq_shadow_cfg),
  .regs_io_shadow_trig_cfg    (regs_io_shadow_trig_cfg),
  .regs_io_shadow_xtrig_cfg   (regs_io_shadow_xtrig_cfg),
  .regs_all_ctrl_s0           (regs_all_ctrl_s0),
  .regs_merge_clear_hits      (regs_merge_clear_hits),
  .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
  .irq                        (irq)
);
