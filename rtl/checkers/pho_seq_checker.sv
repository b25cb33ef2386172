module pho_seq_checker
  import pho_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     loop_top_valid_s15,
    input logic              [       LEVEL_IDX_W-1:0]               loop_top_level_s15,
    input logic                                                     loop_top_first_s15,
    input logic              [          OFFSET_W-1:0]               loop_top_first_offset_s15,
    input logic              [       SEQ_CHAIN_W-1:0]               loop_top_chain_count_s15,
    input logic              [SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] loop_top_chain_offset_s15,
    input logic              [        NUM_LEVELS-1:0]               cfg_loop_final,
    input pho_level_report_t [        NUM_LEVELS-1:0]               seq_io_report_s16,
    input logic                                                     seq_capture_trigger_s16,
    input logic              [       LEVEL_IDX_W-1:0]               seq_regs_level,
    input logic                                                     seq_regs_stopped
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic [NUM_LEVELS-1:0] complete_s16;
  logic [           3:0] completions_s16;
  logic                  spaced_s16;
  logic                  contiguous_s16;
  logic                  spaced_s15;
  logic [NUM_LEVELS-1:0] final_s15;
  logic [NUM_LEVELS-1:0] final_s16;

  // final flags of the word in the loop's output and report registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_s15 <= '0;
      final_s16 <= '0;
    end else begin
      final_s15 <= cfg_loop_final;
      final_s16 <= final_s15;
    end
  end

  always_comb begin
    int   first;
    int   previous;
    logic ended;

    completions_s16 = '0;
    spaced_s16      = 1'b1;
    contiguous_s16  = 1'b1;
    first           = -1;
    previous        = -1;
    ended           = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      complete_s16[level] = seq_io_report_s16[level].complete;
      if (complete_s16[level]) begin
        completions_s16 = completions_s16 + 4'd1;
        if (ended) contiguous_s16 = 1'b0;
        if (first < 0) first = level;
        if (previous >= 0 && int'(seq_io_report_s16[level].offset) < previous + int'(MIN_DISTANCE_UI)) begin
          spaced_s16 = 1'b0;
        end
        previous = int'(seq_io_report_s16[level].offset);
      end else if (first >= 0) begin
        ended = 1'b1;
      end
    end

    // the chain from the loop, in the same terms
    spaced_s15 = 1'b1;
    previous   = int'(loop_top_first_offset_s15);
    for (int step = 0; step < 3; step++) begin
      if (step < int'(loop_top_chain_count_s15)) begin
        if (int'(loop_top_chain_offset_s15[step]) < previous + int'(MIN_DISTANCE_UI))
          spaced_s15 = 1'b0;
        previous = int'(loop_top_chain_offset_s15[step]);
      end
    end
  end

  // at most four advances in one word
  a_four_advances :
  assert property (@(posedge clk) disable iff (!rst_n) completions_s16 <= 4'd4);

  // advances of one word at least 8 UI apart, in level order
  a_spaced_reports :
  assert property (@(posedge clk) disable iff (!rst_n) spaced_s16);

  a_spaced_chain :
  assert property (@(posedge clk) disable iff (!rst_n) (loop_top_valid_s15 && loop_top_first_s15) |-> spaced_s15);

  // forward only: the levels completed in one word follow each other
  a_contiguous_levels :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous_s16);

  // level in range: the chain never runs past the last level
  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loop_top_valid_s15 && loop_top_first_s15) |->
      (int'(loop_top_level_s15) + int'(loop_top_chain_count_s15) <= NUM_LEVELS - 1));

  // a chain starts only from a level that is not final
  a_chain_after_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loop_top_valid_s15 && loop_top_chain_count_s15 != '0) |-> !final_s15[loop_top_level_s15]);

  // the capture trigger marks exactly the words in which a final level completes
  a_trigger_on_final :
  assert property (@(posedge clk) disable iff (!rst_n) seq_capture_trigger_s16 == |(complete_s16 & final_s16));

  // reports only from a running sequencer
  a_report_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) (complete_s16 != '0) |-> $past(
      loop_top_valid_s15 && loop_top_first_s15
  ));

  // a single-shot stop reads the highest level completed in the trigger word, and holds it
  logic                   stopped_q;
  logic [LEVEL_IDX_W-1:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      level_q   <= '0;
    end else begin
      stopped_q <= seq_regs_stopped;
      level_q   <= seq_regs_level;
    end
  end

  a_stop_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_regs_stopped && !stopped_q) |=>
      seq_capture_trigger_s16 && (complete_s16 >> level_q) == NUM_LEVELS'(1));

  a_stop_level_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_regs_stopped && stopped_q) |-> seq_regs_level == level_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind pho_seq_top pho_seq_checker u_seq_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .loop_top_valid_s15       (loop_top_valid_s15),
    .loop_top_level_s15       (loop_top_level_s15),
    .loop_top_first_s15       (loop_top_first_s15),
    .loop_top_first_offset_s15(loop_top_first_offset_s15),
    .loop_top_chain_count_s15 (loop_top_chain_count_s15),
    .loop_top_chain_offset_s15(loop_top_chain_offset_s15),
    .cfg_loop_final           (cfg_loop_final),
    .seq_io_report_s16        (seq_io_report_s16),
    .seq_capture_trigger_s16  (seq_capture_trigger_s16.complete),
    .seq_regs_level           (seq_regs_level),
    .seq_regs_stopped         (seq_regs_stopped)
);
