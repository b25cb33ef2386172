module pho_deskew_fifo_formal
  import pho_pkg::*;
#(
    parameter bit          INVARIANTS = 1'b1,
    parameter int unsigned LEVEL_W    = 5,
    parameter int unsigned CONSUME_W  = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input pho_word_t            ingress_fifo_word_s1,
    input logic                 lane_fifo_start_s2,
    input logic [          1:0] lane_fifo_back_s2,
    input logic                 lane_fifo_keep_s2,
    input logic [CONSUME_W-1:0] group_fifo_consume_s2,
    input logic                 group_fifo_rewind_s2,
    input logic                 rank_fifo_adjust,
    input logic                 rank_fifo_split,
    input logic                 track_pick
);

  localparam int unsigned MODEL_W = 8;
  localparam int unsigned POINTER_W = $clog2(FIFO_DEPTH);
  localparam logic signed [MODEL_W-1:0] UNREAD_LIMIT = MODEL_W'(FIFO_DEPTH);
  localparam logic signed [MODEL_W-1:0] DEPTH = MODEL_W'(FIFO_DEPTH);

  logic [LEVEL_W-1:0] fifo_group_level_s2;
  logic               fifo_group_overflow_s2;
  logic [ WORD_W-1:0] fifo_shift_head_s2;
  logic [ WORD_W-1:0] fifo_shift_previous_s2;

  pho_deskew_fifo #(
      .LEVEL_W  (LEVEL_W),
      .CONSUME_W(CONSUME_W)
  ) u_fifo (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingress_fifo_word_s1  (ingress_fifo_word_s1),
      .lane_fifo_start_s2    (lane_fifo_start_s2),
      .lane_fifo_back_s2     (lane_fifo_back_s2),
      .lane_fifo_keep_s2     (lane_fifo_keep_s2),
      .group_fifo_consume_s2 (group_fifo_consume_s2),
      .group_fifo_rewind_s2  (group_fifo_rewind_s2),
      .rank_fifo_adjust      (rank_fifo_adjust),
      .rank_fifo_split       (rank_fifo_split),
      .fifo_group_level_s2   (fifo_group_level_s2),
      .fifo_group_overflow_s2(fifo_group_overflow_s2),
      .fifo_shift_head_s2    (fifo_shift_head_s2),
      .fifo_shift_previous_s2(fifo_shift_previous_s2)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // the level as the specification defines it: words from the read pointer to the newest word
  // a cleared level holds again once the next start places the read pointer
  logic signed [MODEL_W-1:0] level_q;
  logic signed [MODEL_W-1:0] level_next;
  logic signed [MODEL_W-1:0] held;
  logic signed [MODEL_W-1:0] unread;
  logic                      overflow_now;
  logic                      overflowed_q;
  logic                      overflowed_next;
  logic                      placed_q;

  assign held = level_q + MODEL_W'(group_fifo_rewind_s2);

  // unread words: the level, the word given back by a rewind, and the word before the head
  // while it still holds bits of the aligned word, less the word skipped by adjust
  assign unread = held + MODEL_W'(rank_fifo_split) - MODEL_W'(rank_fifo_adjust);
  assign overflow_now = unread > UNREAD_LIMIT;

  always_comb begin
    if (lane_fifo_start_s2) begin
      level_next = MODEL_W'(lane_fifo_back_s2) + MODEL_W'(1) + MODEL_W'(ingress_fifo_word_s1.valid);
    end else begin
      level_next = held + MODEL_W'(ingress_fifo_word_s1.valid) - MODEL_W'(group_fifo_consume_s2);
    end
    overflowed_next = !lane_fifo_start_s2 && (overflowed_q || overflow_now);
    if (!lane_fifo_keep_s2) begin
      level_next      = '0;
      overflowed_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q      <= '0;
      overflowed_q <= 1'b0;
      placed_q     <= 1'b1;
    end else begin
      level_q      <= level_next;
      overflowed_q <= overflowed_next;
      placed_q     <= lane_fifo_keep_s2 && (placed_q || lane_fifo_start_s2);
    end
  end

  // consumer: a marker is at most two words back, no pop takes a word that is not held, and a
  // lane whose head is one word on (adjust) always takes bits of the word before it (split)
  always_comb begin
    if (rst_n) begin
      assume (lane_fifo_back_s2 <= 2'd2);
      assume (!rank_fifo_adjust || rank_fifo_split);
      if (group_fifo_consume_s2 != '0) begin
        assume (held >= MODEL_W'(group_fifo_consume_s2) + MODEL_W'(rank_fifo_adjust));
      end
    end
  end

  // one written word chosen freely, followed by its place relative to the read pointer and the
  // number of words written after it
  logic                      tracking_q;
  logic        [ WORD_W-1:0] tracked_data_q;
  logic signed [MODEL_W-1:0] place_q;
  logic signed [MODEL_W-1:0] age_q;
  logic signed [MODEL_W-1:0] place_next;
  logic signed [MODEL_W-1:0] head_offset;
  logic                      follow;

  assign head_offset = MODEL_W'(rank_fifo_adjust) - MODEL_W'(group_fifo_rewind_s2);
  assign follow = tracking_q && lane_fifo_keep_s2 && !overflow_now;

  always_comb begin
    if (lane_fifo_start_s2) begin
      place_next = MODEL_W'(lane_fifo_back_s2) - age_q;
    end else begin
      place_next = place_q + MODEL_W'(group_fifo_rewind_s2) - MODEL_W'(group_fifo_consume_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q     <= 1'b0;
      tracked_data_q <= '0;
      place_q        <= '0;
      age_q          <= '0;
    end else if (!tracking_q) begin
      if (track_pick && ingress_fifo_word_s1.valid && lane_fifo_keep_s2 &&
          (placed_q || lane_fifo_start_s2) && !overflowed_next) begin
        tracking_q     <= 1'b1;
        tracked_data_q <= ingress_fifo_word_s1.data;
        age_q          <= '0;
        if (lane_fifo_start_s2) begin
          place_q <= MODEL_W'(lane_fifo_back_s2) + MODEL_W'(1);
        end else begin
          place_q <= held - MODEL_W'(group_fifo_consume_s2);
        end
      end
    end else begin
      // the 16th word written after it takes its entry, by then it is no longer read
      if (!lane_fifo_keep_s2 || overflowed_next || place_next < -MODEL_W'(2) ||
          (ingress_fifo_word_s1.valid && age_q == DEPTH - MODEL_W'(1))) begin
        tracking_q <= 1'b0;
      end
      place_q <= place_next;
      if (ingress_fifo_word_s1.valid) begin
        age_q <= age_q + MODEL_W'(1);
      end
    end
  end

  // invariants that make the proof inductive, on the FIFO's own pointers and storage
  logic [POINTER_W-1:0] tracked_slot;
  assign tracked_slot = u_fifo.read_q + POINTER_W'(place_q);

  always_comb begin
    if (rst_n && INVARIANTS && placed_q && !overflowed_q) begin
      a_pointer_distance :
      assert (POINTER_W'(u_fifo.write_q - u_fifo.read_q) == POINTER_W'(level_q) &&
              level_q >= 0 && level_q <= DEPTH + MODEL_W'(1));
    end
    if (rst_n && INVARIANTS && tracking_q) begin
      a_tracking_placed : assert (placed_q && !overflowed_q && age_q >= 0 && age_q < DEPTH);
      a_place_in_range :
      assert (place_q >= -MODEL_W'(2) && place_q < level_q && place_q == level_q - MODEL_W'(1) - age_q);
      a_slot_holds_word : assert (u_fifo.storage_q[tracked_slot] == tracked_data_q);
    end
  end

  // no word lost, no word doubled: the chosen word is the head exactly at its place, and the
  // word before the head while the lane takes bits of it
  always_comb begin
    if (rst_n) begin
      a_level_exact : assert (overflowed_q || !placed_q || fifo_group_level_s2 == LEVEL_W'(level_q));
      a_overflow_flag : assert (overflowed_q || !placed_q || fifo_group_overflow_s2 == overflow_now);
      a_head_word :
      assert (!(follow && place_q == head_offset) || fifo_shift_head_s2 == tracked_data_q);
      a_previous_word :
      assert (!(follow && rank_fifo_split && place_q == head_offset - MODEL_W'(1)) ||
              fifo_shift_previous_s2 == tracked_data_q);
    end
  end

endmodule
