module pho_prbs_checker_formal
  import pho_pkg::*;
#(
    parameter int unsigned BIT_COUNT_W   = 12,
    parameter int unsigned ERROR_COUNT_W = 9,
    parameter int unsigned LOSS_COUNT_W  = 3,
    parameter int unsigned COUNT_LOW_W   = 7
) (
    input logic          clk,
    input logic          rst_n,
    input pho_prbs_cfg_t regs_prbs_cfg,
    input pho_prbs_cmd_t regs_prbs_cmd,
    input pho_word_t     ingress_prbs_word_s0,
    input logic          ingress_prbs_down_s0
);

  localparam int unsigned SNAPSHOT_DELAY = 2;
  localparam int unsigned LOSS_CLEAR_DELAY = 2;
  localparam logic [ERROR_COUNT_W-1:0] ERROR_MAX = '1;
  localparam logic [LOSS_COUNT_W-1:0] LOSS_MAX = '1;

  logic             [WORD_W-1:0] prbs_deskew_error_s1;
  pho_prbs_status_t              prbs_regs_status;

  pho_prbs_checker #(
      .BIT_COUNT_W  (BIT_COUNT_W),
      .ERROR_COUNT_W(ERROR_COUNT_W),
      .LOSS_COUNT_W (LOSS_COUNT_W),
      .COUNT_LOW_W  (COUNT_LOW_W)
  ) u_checker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_prbs_cfg       (regs_prbs_cfg),
      .regs_prbs_cmd       (regs_prbs_cmd),
      .ingress_prbs_word_s0(ingress_prbs_word_s0),
      .ingress_prbs_down_s0(ingress_prbs_down_s0),
      .prbs_deskew_error_s1(prbs_deskew_error_s1),
      .prbs_regs_status    (prbs_regs_status)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // the register file refuses codes 6 and 7
  always_comb begin
    assume (regs_prbs_cfg.polynomial inside {PRBS_7, PRBS_9, PRBS_11, PRBS_15, PRBS_23, PRBS_31});
  end

  // A word sampled at edge n is checked in LOCKED when the state reported one cycle later, which
  // is the state before that word, is LOCKED. Its error vector leaves in the same cycle.
  logic                                              valid_q;
  logic                                              locked_word;
  logic [             5:0]                           error_bits;
  logic [     BIT_COUNT_W-1:0]                       bits_q;
  logic [     BIT_COUNT_W-1:0]                       bits_through;
  logic [   ERROR_COUNT_W-1:0]                       errors_q;
  logic [   ERROR_COUNT_W-1:0]                       errors_through;
  logic [     ERROR_COUNT_W:0]                       errors_sum;
  logic                                              clear_q;
  logic [  SNAPSHOT_DELAY:0]                         snapshot_delay_q;
  logic [  SNAPSHOT_DELAY:0]                         clear_delay_q;
  logic [  SNAPSHOT_DELAY:0]                         warm_q;
  logic [SNAPSHOT_DELAY-1:0][  BIT_COUNT_W-1:0]     bits_delay_q;
  logic [SNAPSHOT_DELAY-1:0][ERROR_COUNT_W-1:0]     errors_delay_q;
  logic [    LOSS_COUNT_W-1:0]                       loss_count_q;
  logic [    LOSS_COUNT_W-1:0]                       loss_expected;

  always_comb begin
    error_bits = '0;
    for (int k = 0; k < WORD_W; k++) error_bits = error_bits + 6'(prbs_deskew_error_s1[k]);
  end

  assign locked_word    = valid_q && (prbs_regs_status.state == PRBS_LOCKED);
  assign bits_through   = bits_q + (locked_word ? BIT_COUNT_W'(WORD_W) : '0);
  assign errors_sum     = {1'b0, errors_q} + (ERROR_COUNT_W + 1)'(error_bits);
  assign errors_through = errors_sum[ERROR_COUNT_W] ? ERROR_MAX : errors_sum[ERROR_COUNT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= 1'b0;
      clear_q          <= 1'b0;
      bits_q           <= '0;
      errors_q         <= '0;
      snapshot_delay_q <= '0;
      clear_delay_q    <= '0;
      warm_q           <= '0;
      bits_delay_q     <= '0;
      errors_delay_q   <= '0;
      loss_count_q     <= '0;
    end else begin
      valid_q          <= ingress_prbs_word_s0.valid;
      clear_q          <= regs_prbs_cmd.clear;
      bits_q           <= clear_q ? '0 : bits_through;
      errors_q         <= clear_q ? '0 : errors_through;
      snapshot_delay_q <= {snapshot_delay_q[SNAPSHOT_DELAY-1:0], regs_prbs_cmd.snapshot};
      clear_delay_q    <= {clear_delay_q[SNAPSHOT_DELAY-1:0], regs_prbs_cmd.clear};
      warm_q           <= {warm_q[SNAPSHOT_DELAY-1:0], 1'b1};
      bits_delay_q     <= {bits_delay_q[SNAPSHOT_DELAY-2:0], bits_through};
      errors_delay_q   <= {errors_delay_q[SNAPSHOT_DELAY-2:0], errors_through};
      loss_count_q     <= prbs_regs_status.loss_count[LOSS_COUNT_W-1:0];
    end
  end

  // a clear two cycles back zeroes the count, else each loss event adds one up to all ones
  assign loss_expected = clear_delay_q[LOSS_CLEAR_DELAY-1] ? '0 :
      (prbs_regs_status.loss_event && loss_count_q != LOSS_MAX) ? loss_count_q + 1'b1 : loss_count_q;

  // error bits only for words checked in LOCKED
  always_comb begin
    if (rst_n && warm_q[0] && !locked_word) begin
      a_error_only_locked : assert (prbs_deskew_error_s1 == '0);
    end
  end

  // the counters hold every emitted error bit and checked word once, from the next edge on, and a
  // clear drops the word that meets it
  always_comb begin
    if (rst_n && warm_q[0]) begin
      a_bits_counted : assert (u_checker.u_counters.bit_total == bits_q);
      a_errors_counted : assert (u_checker.u_counters.error_total == errors_q);
    end
  end

  always_comb begin
    if (rst_n && snapshot_delay_q[SNAPSHOT_DELAY-1] && warm_q[SNAPSHOT_DELAY-1]) begin
      a_snapshot_bits :
      assert (prbs_regs_status.bit_snapshot == PRBS_BIT_COUNT_W'(bits_delay_q[SNAPSHOT_DELAY-2]));
      a_snapshot_errors :
      assert (prbs_regs_status.error_snapshot ==
              PRBS_ERROR_COUNT_W'(errors_delay_q[SNAPSHOT_DELAY-2]));
    end
  end

  // Each increment held beside the bits above an add is their value plus one, or their value in the
  // cycle after a carry, when the added bits are below 32 and cannot carry again. These make the
  // induction see only reachable increments.
  always_comb begin
    if (rst_n) begin
      a_bit_increment :
      assert (u_checker.u_counters.bit_high_inc_q ==
              u_checker.u_counters.bit_high_q + (u_checker.u_counters.bit_carry_q ? 1'b0 : 1'b1));
      a_bit_carry_spaced :
      assert (!u_checker.u_counters.bit_carry_q || (u_checker.u_counters.bit_low_q < 32));
      a_error_tail_increment :
      assert (u_checker.u_counters.error_tail_inc_q ==
              u_checker.u_counters.error_low_q[COUNT_LOW_W-1:6]
              + (u_checker.u_counters.error_head_carry_q ? 1'b0 : 1'b1));
      a_error_carry_spaced :
      assert (!u_checker.u_counters.error_head_carry_q || (u_checker.u_counters.error_low_q[5:0] < 32));
      a_error_high_increment :
      assert (u_checker.u_counters.error_high_inc_q ==
              u_checker.u_counters.error_high_q + (u_checker.u_counters.error_carry_q ? 1'b0 : 1'b1));
      a_error_high_carry_spaced :
      assert (!u_checker.u_counters.error_carry_q || u_checker.u_counters.error_head_carry_q);
    end
  end

  always_comb begin
    if (rst_n && warm_q[0]) begin
      a_loss_counted : assert (prbs_regs_status.loss_count == PRBS_LOSS_COUNT_W'(loss_expected));
    end
  end

endmodule
