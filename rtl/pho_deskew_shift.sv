module pho_deskew_shift
  import pho_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic              [  WORD_W-1:0] fifo_shift_head_s2,
    input  logic              [  WORD_W-1:0] fifo_shift_previous_s2,
    input  logic              [OFFSET_W-1:0] rank_shift_take,
    input  logic                             group_shift_valid_s2,
    input  logic                             group_shift_first_s2,
    output pho_aligned_word_t                deskew_match_word_s3
);

  localparam int unsigned PAIR_W = 2 * WORD_W;
  localparam int unsigned AMOUNT_W = OFFSET_W + 1;

  logic [  PAIR_W-1:0] pair;
  logic [  WORD_W-1:0] aligned;
  logic [AMOUNT_W-1:0] amount;
  logic                valid_q;
  logic                first_q;
  logic [  WORD_W-1:0] data_q;

  // the low take bits come from the end of the previous word
  assign pair    = {fifo_shift_head_s2, fifo_shift_previous_s2};
  assign amount  = AMOUNT_W'(WORD_W) - AMOUNT_W'(rank_shift_take);
  assign aligned = WORD_W'(pair >> amount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      valid_q <= group_shift_valid_s2;
      first_q <= group_shift_valid_s2 && group_shift_first_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (group_shift_valid_s2) begin
      data_q <= aligned;
    end
  end

  assign deskew_match_word_s3.valid = valid_q;
  assign deskew_match_word_s3.first = first_q;
  assign deskew_match_word_s3.data  = data_q;

endmodule
