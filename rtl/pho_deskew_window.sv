module pho_deskew_window
  import pho_pkg::*;
#(
    parameter int unsigned TERM_W = OFFSET_W + 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic             [        TERM_W-1:0] group_window_term_s1,
    input  logic             [               1:0] group_window_step_s1,
    input  logic             [      OFFSET_W-1:0] lane_window_phase,
    input  logic                                  lane_window_rewind_s2,
    input  logic                                  lane_window_adjust_s2,
    input  logic             [        WORD_W-1:0] fifo_window_previous_s2,
    input  logic             [        WORD_W-1:0] fifo_window_head_s2,
    input  logic             [        WORD_W-1:0] fifo_window_next_s2,
    input  logic             [        WORD_W-1:0] fifo_window_previous_error_s2,
    input  logic             [        WORD_W-1:0] fifo_window_head_error_s2,
    input  logic             [        WORD_W-1:0] fifo_window_next_error_s2,
    input  logic             [WINDOW_START_W-1:0] group_window_start_s2,
    input  logic                                  group_window_first_s2,
    output pho_lane_window_t                      deskew_match_window_s3,
    output logic             [        WORD_W-1:0] deskew_merge_error_s4
);

  localparam int unsigned PAIR_W = 2 * WORD_W;
  localparam int unsigned WORDS_W = TERM_W - OFFSET_W;

  logic [        TERM_W-1:0] amount_base;
  logic [        TERM_W-1:0] amount_q;
  logic [       WORDS_W-1:0] word_pick;
  logic [      OFFSET_W-1:0] bit_pick;
  logic [        PAIR_W-1:0] data_pair;
  logic [        PAIR_W-1:0] error_pair;
  logic [        WORD_W-1:0] start_mask;
  logic [        WORD_W-1:0] data_window;
  logic [        WORD_W-1:0] data_q;
  logic [WINDOW_START_W-1:0] start_q;
  logic                      first_q;
  logic [        PAIR_W-1:0] error_pair_q;
  logic [      OFFSET_W-1:0] bit_pick_q;
  logic [        WORD_W-1:0] error_mask;
  logic [        WORD_W-1:0] error_q;

  // bits below the window's start were delivered in earlier cycles; a start of 32 masks all
  function automatic logic [WORD_W-1:0] mask_from(input logic [WINDOW_START_W-1:0] start);
    logic [WORD_W-1:0] mask;
    for (int position = 0; position < WORD_W; position++) begin
      mask[position] = WINDOW_START_W'(position) >= start;
    end
    return mask;
  endfunction

  // window amount, the place of the frontier in {next, head, previous, zeros} less 32, formed a
  // cycle ahead: the group's term with the lane's marker phase gives the frontier from the word at
  // the read pointer, and the group's pops and rewinds of the cycle before step its upper bits.
  // The lane's adjust and the rewind of the window's own cycle move the head and so the amount
  // by one word; they are registered signals and only step the two word bits.
  assign amount_base = TERM_W'(WORD_W) + group_window_term_s1 + TERM_W'(lane_window_phase);

  always_ff @(posedge clk) begin
    amount_q <= {amount_base[TERM_W-1:OFFSET_W] + group_window_step_s1, amount_base[OFFSET_W-1:0]};
  end

  assign word_pick = amount_q[TERM_W-1:OFFSET_W] + WORDS_W'(lane_window_rewind_s2) -
      WORDS_W'(lane_window_adjust_s2);
  assign bit_pick = amount_q[OFFSET_W-1:0];

  // the two words that hold the window, picked by its word amount; the window's bits below the
  // previous word were delivered in earlier cycles and read as zero
  always_comb begin
    unique case (word_pick)
      2'd0:    data_pair = {fifo_window_previous_s2, {WORD_W{1'b0}}};
      2'd1:    data_pair = {fifo_window_head_s2, fifo_window_previous_s2};
      2'd2:    data_pair = {fifo_window_next_s2, fifo_window_head_s2};
      default: data_pair = {{WORD_W{1'b0}}, fifo_window_next_s2};
    endcase
    unique case (word_pick)
      2'd0:    error_pair = {fifo_window_previous_error_s2, {WORD_W{1'b0}}};
      2'd1:    error_pair = {fifo_window_head_error_s2, fifo_window_previous_error_s2};
      2'd2:    error_pair = {fifo_window_next_error_s2, fifo_window_head_error_s2};
      default: error_pair = {{WORD_W{1'b0}}, fifo_window_next_error_s2};
    endcase
  end

  assign start_mask  = mask_from(group_window_start_s2);
  assign data_window = WORD_W'(data_pair >> bit_pick) & start_mask;

  // stage 3: the data window, and the error words with their bit amount for the stage after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= WINDOW_START_W'(WORD_W);
      first_q <= 1'b0;
    end else begin
      start_q <= group_window_start_s2;
      first_q <= group_window_first_s2;
    end
  end

  // loaded in every cycle; a start of 32 masks the data, so they need no reset
  always_ff @(posedge clk) begin
    data_q       <= data_window;
    error_pair_q <= error_pair;
    bit_pick_q   <= bit_pick;
  end

  // stage 4: the error window, barrelled a stage after the data
  assign error_mask = mask_from(start_q);

  always_ff @(posedge clk) begin
    error_q <= WORD_W'(error_pair_q >> bit_pick_q) & error_mask;
  end

  assign deskew_match_window_s3.start = start_q;
  assign deskew_match_window_s3.first = first_q;
  assign deskew_match_window_s3.data  = data_q;
  assign deskew_merge_error_s4        = error_q;

endmodule
