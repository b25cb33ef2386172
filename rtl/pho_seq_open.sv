module pho_seq_open
  import pho_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic          [NUM_LEVELS-1:0][OFFSET_W:0]             cfg_reduce_span_open,
    input  logic          [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_open_prefix_s12,
    output pho_seq_open_t [NUM_LEVELS-1:0]                         open_reduce_table_s13
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;

  // Every value that the reduction reads at an opening or wrap offset of the word after the loop's
  // is formed here a stage ahead, so the loop only selects it. Entry 0 of a wrap table stands for a
  // wrap at offset 32.
  pho_seq_open_t [NUM_LEVELS-1:0]                          table_next;
  logic          [NUM_LEVELS-1:0][  WORD_W:0][COUNT_W-1:0] prior;
  logic          [NUM_LEVELS-1:0][WORD_W-1:0][COUNT_W-1:0] prior_open;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    always_comb begin
      prior[level][0] = '0;
      for (int offset = 1; offset <= WORD_W; offset++) begin
        prior[level][offset] = top_open_prefix_s12[level][offset-1];
      end
    end

    // occurrences before the minimum opens again after a wrap at each offset
    pho_seq_shift u_shift_open (
        .shift_table (prior[level]),
        .shift_amount(cfg_reduce_span_open[level]),
        .shift_result(prior_open[level])
    );

    always_comb begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic [COUNT_W-1:0] gap;
        table_next[level].step[offset] = prior[level][WORD_W] - prior[level][offset];
        gap = (offset == 0) ? '0 : prior_open[level][offset] - prior[level][offset];
        table_next[level].gap[offset] = gap;
        table_next[level].wrap_step[offset] = prior[level][WORD_W] - gap;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_reduce_table_s13 <= '0;
    end else begin
      open_reduce_table_s13 <= table_next;
    end
  end

endmodule
