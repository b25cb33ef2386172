module pho_seq_shift
  import pho_pkg::*;
#(
    parameter int unsigned ENTRY_W  = OFFSET_W + 1,
    parameter int unsigned AMOUNT_W = OFFSET_W + 1,
    parameter int unsigned BIAS     = 0
) (
    input  logic [    WORD_W:0][ENTRY_W-1:0] shift_table,
    input  logic [AMOUNT_W-1:0]              shift_amount,
    output logic [  WORD_W-1:0][ENTRY_W-1:0] shift_result
);

  // result[o] = table[clamp(o + amount - BIAS, 0, WORD_W)], as a logarithmic shifter
  localparam int unsigned SPAN = WORD_W + (1 << AMOUNT_W);
  localparam int LOW = BIAS;
  localparam int HIGH = BIAS + WORD_W;

  logic [ENTRY_W-1:0] stage_entry[AMOUNT_W+1][SPAN];

  always_comb begin
    for (int j = 0; j < SPAN; j++) begin
      if (j < LOW) begin
        stage_entry[0][j] = shift_table[0];
      end else if (j > HIGH) begin
        stage_entry[0][j] = shift_table[WORD_W];
      end else begin
        stage_entry[0][j] = shift_table[j-LOW];
      end
    end
    for (int b = 0; b < AMOUNT_W; b++) begin
      for (int j = 0; j < SPAN; j++) begin
        int from;
        from = j + (1 << b);
        if (from > SPAN - 1) from = SPAN - 1;
        stage_entry[b+1][j] = shift_amount[b] ? stage_entry[b][from] : stage_entry[b][j];
      end
    end
    for (int offset = 0; offset < WORD_W; offset++) begin
      shift_result[offset] = stage_entry[AMOUNT_W][offset];
    end
  end

endmodule
