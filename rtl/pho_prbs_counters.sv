module pho_prbs_counters
  import pho_pkg::*;
#(
    parameter int unsigned BIT_COUNT_W   = PRBS_BIT_COUNT_W,
    parameter int unsigned ERROR_COUNT_W = PRBS_ERROR_COUNT_W,
    parameter int unsigned LOSS_COUNT_W  = PRBS_LOSS_COUNT_W,
    parameter int unsigned COUNT_LOW_W   = WORD_W,
    parameter int unsigned ADDEND_W      = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     checker_counters_valid_s1,
    input  logic [     ADDEND_W-1:0] checker_counters_errors_s1,
    input  logic                     checker_counters_loss_s1,
    input  logic                     checker_counters_snapshot_s1,
    input  logic                     checker_counters_clear_s1,
    output logic [  BIT_COUNT_W-1:0] counters_regs_bit_snapshot,
    output logic [ERROR_COUNT_W-1:0] counters_regs_error_snapshot,
    output logic [ LOSS_COUNT_W-1:0] counters_regs_loss_count
);

  localparam int unsigned BIT_HIGH_W = BIT_COUNT_W - COUNT_LOW_W;
  localparam int unsigned ERROR_HIGH_W = ERROR_COUNT_W - COUNT_LOW_W;

  logic                     valid_s2_q;
  logic [     ADDEND_W-1:0] errors_s2_q;
  logic                     snapshot_s2_q;
  logic                     clear_s2_q;
  logic                     snapshot_s3_q;
  logic                     clear_s3_q;

  logic [  COUNT_LOW_W-1:0] bit_low_q;
  logic [  COUNT_LOW_W-1:0] bit_low_base;
  logic [    COUNT_LOW_W:0] bit_low_sum;
  logic                     bit_carry_q;
  logic [   BIT_HIGH_W-1:0] bit_high_q;
  logic [   BIT_HIGH_W-1:0] bit_high_next;
  logic [  COUNT_LOW_W-1:0] error_low_q;
  logic [  COUNT_LOW_W-1:0] error_low_base;
  logic [    COUNT_LOW_W:0] error_low_sum;
  logic                     error_carry_q;
  logic [ ERROR_HIGH_W-1:0] error_high_q;
  logic [ ERROR_HIGH_W-1:0] error_high_next;
  logic                     error_full_q;
  logic                     error_full_next;
  logic [  BIT_COUNT_W-1:0] bit_total;
  logic [ERROR_COUNT_W-1:0] error_total;
  logic [ LOSS_COUNT_W-1:0] loss_count_q;

  // stage 2 carries the word to the low adds, stage 3 holds its carries and its commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q    <= 1'b0;
      snapshot_s2_q <= 1'b0;
      clear_s2_q    <= 1'b0;
      snapshot_s3_q <= 1'b0;
      clear_s3_q    <= 1'b0;
    end else begin
      valid_s2_q    <= checker_counters_valid_s1;
      snapshot_s2_q <= checker_counters_snapshot_s1;
      clear_s2_q    <= checker_counters_clear_s1;
      snapshot_s3_q <= snapshot_s2_q;
      clear_s3_q    <= clear_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (checker_counters_valid_s1) begin
      errors_s2_q <= checker_counters_errors_s1;
    end
  end

  // A command of the word now in stage 3 acts on the low half that already holds that word, while
  // the next word is added on top. A clear therefore zeroes the base of that add and drops the
  // carry still pending for the high half.
  assign bit_low_base    = clear_s3_q ? '0 : bit_low_q;
  assign error_low_base  = clear_s3_q ? '0 : error_low_q;
  assign bit_low_sum     = {1'b0, bit_low_base} + (COUNT_LOW_W + 1)'(WORD_W);
  assign error_low_sum   = {1'b0, error_low_base} + (COUNT_LOW_W + 1)'(errors_s2_q);

  assign bit_high_next   = bit_high_q + BIT_HIGH_W'(bit_carry_q);
  assign error_high_next = error_high_q + ERROR_HIGH_W'(error_carry_q);
  assign error_full_next = error_full_q || (error_carry_q && (error_high_q == '1));

  // counts of every word up to stage 3, pending carries included
  assign bit_total       = {bit_high_next, bit_low_q};
  assign error_total     = error_full_next ? '1 : {error_high_next, error_low_q};

  // low halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_low_q     <= '0;
      bit_carry_q   <= 1'b0;
      error_low_q   <= '0;
      error_carry_q <= 1'b0;
    end else begin
      if (valid_s2_q || clear_s3_q) begin
        bit_low_q     <= valid_s2_q ? bit_low_sum[COUNT_LOW_W-1:0] : '0;
        bit_carry_q   <= valid_s2_q && bit_low_sum[COUNT_LOW_W];
        error_low_q   <= valid_s2_q ? error_low_sum[COUNT_LOW_W-1:0] : '0;
        error_carry_q <= valid_s2_q && error_low_sum[COUNT_LOW_W];
      end else if (bit_carry_q || error_carry_q) begin
        bit_carry_q   <= 1'b0;
        error_carry_q <= 1'b0;
      end
    end
  end

  // high halves take the carry one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_high_q   <= '0;
      error_high_q <= '0;
      error_full_q <= 1'b0;
    end else if (clear_s3_q) begin
      bit_high_q   <= '0;
      error_high_q <= '0;
      error_full_q <= 1'b0;
    end else if (bit_carry_q || error_carry_q) begin
      bit_high_q   <= bit_high_next;
      error_high_q <= error_high_next;
      error_full_q <= error_full_next;
    end
  end

  // snapshot before a clear of the same command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_regs_bit_snapshot   <= '0;
      counters_regs_error_snapshot <= '0;
    end else if (snapshot_s3_q) begin
      counters_regs_bit_snapshot   <= bit_total;
      counters_regs_error_snapshot <= error_total;
    end
  end

  // Losses arrive one cycle after their cause, like the commands of stage 1, so a clear of the
  // same cycle also drops them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_count_q <= '0;
    end else if (checker_counters_clear_s1) begin
      loss_count_q <= '0;
    end else if (checker_counters_loss_s1 && (loss_count_q != '1)) begin
      loss_count_q <= loss_count_q + 1'b1;
    end
  end

  assign counters_regs_loss_count = loss_count_q;

endmodule
