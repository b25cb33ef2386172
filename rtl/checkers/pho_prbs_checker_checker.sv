module pho_prbs_checker_checker
  import pho_pkg::*;
#(
    parameter int unsigned BIT_COUNT_W   = PRBS_BIT_COUNT_W,
    parameter int unsigned ERROR_COUNT_W = PRBS_ERROR_COUNT_W,
    parameter int unsigned LOSS_COUNT_W  = PRBS_LOSS_COUNT_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input pho_prbs_cmd_t                       regs_prbs_cmd,
    input logic                                word_valid,
    input pho_prbs_state_e                     mode_q,
    input pho_prbs_state_e                     mode_word,
    input pho_prbs_state_e                     mode_report_q,
    // only the polynomial is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_prbs_cfg_t                       cfg_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                check_s0,
    input logic                                loss_s1,
    input logic            [       WORD_W-1:0] prbs_deskew_error_s1,
    input logic            [  BIT_COUNT_W-1:0] bit_total,
    input logic            [ERROR_COUNT_W-1:0] error_total,
    input logic            [  BIT_COUNT_W-1:0] bit_snapshot,
    input logic            [ERROR_COUNT_W-1:0] error_snapshot,
    input logic            [ LOSS_COUNT_W-1:0] loss_count
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned SNAPSHOT_DELAY = 2;
  localparam logic [ERROR_COUNT_W-1:0] ERROR_MAX = '1;

  logic [  BIT_COUNT_W-1:0] bits_expected_q;
  logic [  BIT_COUNT_W-1:0] bits_through;
  logic [  ERROR_COUNT_W:0] errors_expected_q;
  logic [  ERROR_COUNT_W:0] errors_through;
  logic [ERROR_COUNT_W-1:0] errors_through_view;
  logic                     check_s1_q;
  logic                     clear_s1_q;

  // counts of every word emitted at stage 1, kept from the outputs alone; the top bit of the error
  // count is never set, since the count saturates
  always_comb begin
    bits_through   = bits_expected_q + (check_s1_q ? BIT_COUNT_W'(WORD_W) : '0);
    errors_through = errors_expected_q + (ERROR_COUNT_W + 1)'($countones(prbs_deskew_error_s1));
    if (errors_through > (ERROR_COUNT_W + 1)'(ERROR_MAX)) begin
      errors_through = (ERROR_COUNT_W + 1)'(ERROR_MAX);
    end
    errors_through_view = errors_through[ERROR_COUNT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s1_q        <= 1'b0;
      clear_s1_q        <= 1'b0;
      bits_expected_q   <= '0;
      errors_expected_q <= '0;
    end else begin
      check_s1_q <= check_s0;
      clear_s1_q <= regs_prbs_cmd.clear;
      if (clear_s1_q) begin
        bits_expected_q   <= '0;
        errors_expected_q <= '0;
      end else begin
        bits_expected_q   <= bits_through;
        errors_expected_q <= errors_through;
      end
    end
  end

  // legal states
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_q inside {PRBS_OFF, PRBS_SYNC, PRBS_LOCKED});

  a_report_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_report_q inside {PRBS_OFF, PRBS_SYNC, PRBS_LOCKED});

  a_polynomial_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_q.polynomial inside {PRBS_7, PRBS_9,
                                                                                 PRBS_11, PRBS_15,
                                                                                 PRBS_23, PRBS_31});

  // error bits only for valid words checked in LOCKED
  a_error_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(word_valid && mode_word == PRBS_LOCKED) |=> prbs_deskew_error_s1 == '0);

  a_restart_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prbs_cmd.restart |=> mode_q inside {PRBS_OFF, PRBS_SYNC});

  a_lane_change_leaves_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prbs_cmd.lane_changed |=> mode_q != PRBS_LOCKED);

  a_report_follows :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> mode_report_q == $past(mode_word));

  // no error bit or compared word lost or counted twice: the counters take the word of stage 1
  // and a clear of stage 1 at the same edge as the counts kept here
  a_bits_counted :
  assert property (@(posedge clk) disable iff (!rst_n) bit_total == bits_expected_q);

  a_errors_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_total == errors_expected_q[ERROR_COUNT_W-1:0]);

  a_snapshot_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_prbs_cmd.snapshot |-> ##SNAPSHOT_DELAY bit_snapshot == $past(
      bits_through, SNAPSHOT_DELAY - 1
  ) && error_snapshot == $past(
      errors_through_view, SNAPSHOT_DELAY - 1
  ));

  // counts never fall except by a clear, and the loss count saturates
  a_bits_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      clear_s1_q
  ) |-> bit_total >= $past(
      bit_total
  ) || $past(
      bit_total[BIT_COUNT_W-1]
  ));

  a_errors_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      clear_s1_q
  ) |-> error_total >= $past(
      error_total
  ));

  a_loss_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_s1_q |=> loss_count == $past(
      loss_count
  ) + (($past(
      loss_s1
  ) && $past(
      loss_count
  ) != '1) ? LOSS_COUNT_W'(1) : '0));

  a_loss_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_s1_q |=> loss_count == '0);

endmodule

bind pho_prbs_checker pho_prbs_checker_checker #(
    .BIT_COUNT_W  (BIT_COUNT_W),
    .ERROR_COUNT_W(ERROR_COUNT_W),
    .LOSS_COUNT_W (LOSS_COUNT_W)
) u_prbs_checker_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_prbs_cmd       (regs_prbs_cmd),
    .word_valid          (ingress_prbs_word_s0.valid),
    .mode_q              (mode_q),
    .mode_word           (mode_word),
    .mode_report_q       (mode_report_q),
    .cfg_q               (cfg_q),
    .check_s0            (check_s0),
    .loss_s1             (loss_s1),
    .prbs_deskew_error_s1(prbs_deskew_error_s1),
    .bit_total           (u_counters.bit_total),
    .error_total         (u_counters.error_total),
    .bit_snapshot        (bit_snapshot),
    .error_snapshot      (error_snapshot),
    .loss_count          (loss_count)
);
