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
  localparam int unsigned ERROR_TAIL_W = COUNT_LOW_W - ADDEND_W;

  logic [  COUNT_LOW_W-1:0] bit_low_q;
  logic [    COUNT_LOW_W:0] bit_low_sum;
  logic                     bit_carry;
  logic [   BIT_HIGH_W-1:0] bit_high_q;
  logic [   BIT_HIGH_W-1:0] bit_high_inc_q;
  logic                     bit_carry_q;
  logic [   BIT_HIGH_W-1:0] bit_high_next;
  logic [  COUNT_LOW_W-1:0] error_low_q;
  logic [       ADDEND_W:0] error_head_sum;
  logic                     error_head_carry;
  logic                     error_head_carry_q;
  logic [ ERROR_TAIL_W-1:0] error_tail_inc_q;
  logic [ ERROR_TAIL_W-1:0] error_tail_next;
  logic [  COUNT_LOW_W-1:0] error_low_next;
  logic                     error_carry;
  logic [ ERROR_HIGH_W-1:0] error_high_q;
  logic [ ERROR_HIGH_W-1:0] error_high_inc_q;
  logic                     error_carry_q;
  logic [ ERROR_HIGH_W-1:0] error_high_next;
  logic                     error_full_q;
  logic                     error_full_next;
  // read by the bound checker and the proof only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  BIT_COUNT_W-1:0] bit_total;
  logic [ERROR_COUNT_W-1:0] error_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  BIT_COUNT_W-1:0] bit_total_next;
  logic [ERROR_COUNT_W-1:0] error_total_next;
  logic [ LOSS_COUNT_W-1:0] loss_count_q;

  // The word of stage 1 is added in its own cycle, so the counters hold every word sampled up to
  // edge n from edge n+2 on, with no carry left pending, and a snapshot of stage 1 takes them with
  // that word. The addend reaches only the low half, whose add is the one carry chain of the stage.
  // The bits above an add take its carry by a select between their value and their increment,
  // which a register holds ready, so that no second carry chain follows the first.
  assign bit_low_sum = {1'b0, bit_low_q}
                     + (COUNT_LOW_W + 1)'(checker_counters_valid_s1 ? WORD_W : 0);
  assign bit_carry = bit_low_sum[COUNT_LOW_W];

  // The error count of a word follows a popcount in its cycle, so its add is kept to the lowest
  // ADDEND_W bits of the low half, and the bits above them take its carry by such a select.
  assign error_head_sum = {1'b0, error_low_q[ADDEND_W-1:0]}
                        + (ADDEND_W + 1)'(checker_counters_valid_s1 ? checker_counters_errors_s1 : '0);
  assign error_head_carry = error_head_sum[ADDEND_W];
  assign error_tail_next = error_head_carry ? error_tail_inc_q : error_low_q[COUNT_LOW_W-1:ADDEND_W];
  assign error_low_next = {error_tail_next, error_head_sum[ADDEND_W-1:0]};
  assign error_carry = error_head_carry && (error_low_q[COUNT_LOW_W-1:ADDEND_W] == '1);

  assign bit_high_next = bit_carry ? bit_high_inc_q : bit_high_q;
  assign error_high_next = error_carry ? error_high_inc_q : error_high_q;
  assign error_full_next = error_full_q || (error_carry && (error_high_q == '1));

  // counts of every word up to stage 1 before this edge, and with the word of stage 1
  assign bit_total = {bit_high_q, bit_low_q};
  assign error_total = error_full_q ? '1 : {error_high_q, error_low_q};
  assign bit_total_next = {bit_high_next, bit_low_sum[COUNT_LOW_W-1:0]};
  assign error_total_next = error_full_next ? '1 : {error_high_next, error_low_next};

  // A command of stage 1 meets the word of stage 1, the word sampled at the command's edge W: the
  // snapshot takes it and the clear drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_low_q    <= '0;
      error_low_q  <= '0;
      error_full_q <= 1'b0;
    end else if (checker_counters_clear_s1) begin
      bit_low_q    <= '0;
      error_low_q  <= '0;
      error_full_q <= 1'b0;
    end else if (checker_counters_valid_s1) begin
      bit_low_q    <= bit_low_sum[COUNT_LOW_W-1:0];
      error_low_q  <= error_low_next;
      error_full_q <= error_full_next;
    end
  end

  // A carry loads the increment into the bits above the add, and the increment steps at the next
  // edge, from the registered carry, so its own add starts at registers. No carry comes in that
  // cycle: an addend of at most 32 leaves the added bits below 32 after a carry, so that the next
  // word cannot carry again while they are 6 bits or more (ADDEND_W of 6, and COUNT_LOW_W of 7 or
  // more, which leaves the error count bits above its add).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_high_q     <= '0;
      bit_high_inc_q <= BIT_HIGH_W'(1);
      bit_carry_q    <= 1'b0;
    end else if (checker_counters_clear_s1) begin
      bit_high_q     <= '0;
      bit_high_inc_q <= BIT_HIGH_W'(1);
      bit_carry_q    <= 1'b0;
    end else begin
      if (bit_carry) bit_high_q <= bit_high_inc_q;
      if (bit_carry_q) bit_high_inc_q <= bit_high_inc_q + 1'b1;
      bit_carry_q <= bit_carry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_tail_inc_q   <= ERROR_TAIL_W'(1);
      error_head_carry_q <= 1'b0;
    end else if (checker_counters_clear_s1) begin
      error_tail_inc_q   <= ERROR_TAIL_W'(1);
      error_head_carry_q <= 1'b0;
    end else begin
      if (error_head_carry_q) error_tail_inc_q <= error_tail_inc_q + 1'b1;
      error_head_carry_q <= error_head_carry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_high_q     <= '0;
      error_high_inc_q <= ERROR_HIGH_W'(1);
      error_carry_q    <= 1'b0;
    end else if (checker_counters_clear_s1) begin
      error_high_q     <= '0;
      error_high_inc_q <= ERROR_HIGH_W'(1);
      error_carry_q    <= 1'b0;
    end else begin
      if (error_carry) error_high_q <= error_high_inc_q;
      if (error_carry_q) error_high_inc_q <= error_high_inc_q + 1'b1;
      error_carry_q <= error_carry;
    end
  end

  // snapshot before a clear of the same command, loaded at edge W+2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_regs_bit_snapshot   <= '0;
      counters_regs_error_snapshot <= '0;
    end else if (checker_counters_snapshot_s1) begin
      counters_regs_bit_snapshot   <= bit_total_next;
      counters_regs_error_snapshot <= error_total_next;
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
