module pho_seq_checker
  import pho_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           loop_top_valid_s15,
    input logic              [       LEVEL_IDX_W-1:0]                     loop_top_level_s15,
    input logic                                                           loop_top_first_s15,
    input logic              [          OFFSET_W-1:0]                     loop_top_first_offset_s15,
    input logic              [       SEQ_CHAIN_W-1:0]                     loop_top_chain_count_s15,
    input logic              [SEQ_CHAIN_ADVANCES-1:0][      OFFSET_W-1:0] loop_top_chain_offset_s15,
    input logic              [        NUM_LEVELS-1:0]                     cfg_loop_final,
    input logic              [        NUM_LEVELS-1:0][    SEQ_LEFT_W-1:0] cfg_reduce_span_low,
    input logic              [        NUM_LEVELS-1:0]                     cfg_reduce_span_wide,
    input logic              [        NUM_LEVELS-1:0][        OFFSET_W:0] cfg_loop_span_low,
    input logic              [        NUM_LEVELS-1:0]                     cfg_loop_span_wide,
    input logic              [        NUM_LEVELS-1:0][WINDOW_START_W-1:0] level_start_s15,
    input logic              [        NUM_LEVELS-1:0][      OFFSET_W-1:0] level_phase_s15,
    input pho_level_report_t [        NUM_LEVELS-1:0]                     seq_io_report_s16,
    input logic                                                           seq_capture_trigger_s16,
    input logic              [       LEVEL_IDX_W-1:0]                     seq_regs_level,
    input logic                                                           seq_regs_stopped
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic [NUM_LEVELS-1:0]               complete_s16;
  logic [           3:0]               completions_s16;
  logic                                spaced_s16;
  logic                                contiguous_s16;
  logic                                spaced_s15;
  logic [NUM_LEVELS-1:0]               final_s15;
  logic [NUM_LEVELS-1:0]               final_s16;
  logic [NUM_LEVELS-1:0][OFFSET_W-1:0] position_s16;
  logic [NUM_LEVELS-1:0][OFFSET_W-1:0] offset_s16;
  logic                                offsets_s16;

  // window position and reported offset of every level in the loop's chain
  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [LEVEL_IDX_W-1:0] rank;
      logic [   OFFSET_W-1:0] position;
      logic [   OFFSET_W-1:0] held;
      rank = LEVEL_IDX_W'(level) - loop_top_level_s15;
      unique case (rank)
        3'd1:    position = loop_top_chain_offset_s15[0];
        3'd2:    position = loop_top_chain_offset_s15[1];
        3'd3:    position = loop_top_chain_offset_s15[2];
        default: position = loop_top_first_offset_s15;
      endcase
      held = ({1'b0, position} < level_start_s15[level]) ? level_start_s15[level][OFFSET_W-1:0] : position;
      position_s16[level] <= position;
      offset_s16[level]   <= held + level_phase_s15[level];
    end
  end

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
    offsets_s16     = 1'b1;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      complete_s16[level] = seq_io_report_s16[level].complete;
      if (complete_s16[level]) begin
        completions_s16 = completions_s16 + 4'd1;
        if (ended) contiguous_s16 = 1'b0;
        if (first < 0) first = level;
        if (previous >= 0 && int'(position_s16[level]) < previous + int'(MIN_DISTANCE_UI)) begin
          spaced_s16 = 1'b0;
        end
        if (seq_io_report_s16[level].offset != offset_s16[level]) offsets_s16 = 1'b0;
        previous = int'(position_s16[level]);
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

  // advances of one word at least 8 positions apart, in level order
  a_spaced_reports :
  assert property (@(posedge clk) disable iff (!rst_n) spaced_s16);

  a_spaced_chain :
  assert property (@(posedge clk) disable iff (!rst_n) (loop_top_valid_s15 && loop_top_first_s15) |-> spaced_s15);

  // the offset of a report names the position of its completion, held at the start below it
  a_report_offsets :
  assert property (@(posedge clk) disable iff (!rst_n) offsets_s16);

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

  // The reduction builds its reopen table from the span copy of the previous cycle, so the loop's
  // copy must follow it by exactly one cycle.
  logic [NUM_LEVELS-1:0][OFFSET_W:0] reduce_span_low_q;
  logic [NUM_LEVELS-1:0]             reduce_span_wide_q;

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      reduce_span_low_q[level] <= cfg_reduce_span_low[level][OFFSET_W:0];
    end
    reduce_span_wide_q <= cfg_reduce_span_wide;
  end

  a_reopen_span :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> reduce_span_low_q == cfg_loop_span_low && reduce_span_wide_q == cfg_loop_span_wide);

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
    .cfg_reduce_span_low      (cfg_reduce_span_low),
    .cfg_reduce_span_wide     (cfg_reduce_span_wide),
    .cfg_loop_span_low        (cfg_loop_span_low),
    .cfg_loop_span_wide       (cfg_loop_span_wide),
    .level_start_s15          (level_start_s15),
    .level_phase_s15          (level_phase_s15),
    .seq_io_report_s16        (seq_io_report_s16),
    .seq_capture_trigger_s16  (seq_capture_trigger_s16.complete),
    .seq_regs_level           (seq_regs_level),
    .seq_regs_stopped         (seq_regs_stopped)
);
