module pho_deskew_fifo_formal
  import pho_pkg::*;
#(
    parameter bit          INVARIANTS = 1'b1,
    parameter int unsigned LEVEL_W    = 5,
    parameter int unsigned CONSUME_W  = 3,
    parameter int unsigned DEPTH      = FIFO_DEPTH
) (
    input logic                 clk,
    input logic                 rst_n,
    input pho_word_t            ingress_fifo_word_s1,
    input logic [   WORD_W-1:0] prbs_fifo_error_s1,
    input logic                 lane_fifo_start_s2,
    input logic [          1:0] lane_fifo_back_s2,
    input logic                 lane_fifo_keep_s2,
    input logic                 group_fifo_hold_s2,
    input logic [CONSUME_W-1:0] group_fifo_consume_s2,
    input logic                 group_fifo_rewind_s2,
    input logic                 rank_fifo_adjust,
    input logic                 rank_fifo_split,
    input logic                 track_pick
);

  localparam int unsigned MODEL_W = 8;
  localparam int unsigned RING_DEPTH = DEPTH + 2;
  localparam int unsigned POINTER_W = $clog2(RING_DEPTH);
  localparam logic signed [MODEL_W-1:0] UNREAD_LIMIT = MODEL_W'(DEPTH);

  logic [LEVEL_W-1:0] fifo_group_level_s2;
  logic               fifo_group_overflow_s2;
  logic [ WORD_W-1:0] fifo_shift_head_s2;
  logic [ WORD_W-1:0] fifo_shift_previous_s2;
  logic [ WORD_W-1:0] fifo_shift_head_error_s2;
  logic [ WORD_W-1:0] fifo_shift_previous_error_s2;
  logic [ WORD_W-1:0] fifo_window_next_s2;
  logic [ WORD_W-1:0] fifo_window_next_error_s2;

  pho_deskew_fifo #(
      .LEVEL_W  (LEVEL_W),
      .CONSUME_W(CONSUME_W),
      .DEPTH    (DEPTH)
  ) u_fifo (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingress_fifo_word_s1  (ingress_fifo_word_s1),
      .prbs_fifo_error_s1    (prbs_fifo_error_s1),
      .lane_fifo_start_s2    (lane_fifo_start_s2),
      .lane_fifo_back_s2     (lane_fifo_back_s2),
      .lane_fifo_keep_s2     (lane_fifo_keep_s2),
      .group_fifo_hold_s2    (group_fifo_hold_s2),
      .group_fifo_consume_s2 (group_fifo_consume_s2),
      .group_fifo_rewind_s2  (group_fifo_rewind_s2),
      .rank_fifo_adjust      (rank_fifo_adjust),
      .rank_fifo_split       (rank_fifo_split),
      .fifo_group_level_s2   (fifo_group_level_s2),
      .fifo_group_overflow_s2(fifo_group_overflow_s2),
      .fifo_lane_drop_s2     (),
      .fifo_shift_head_s2    (fifo_shift_head_s2),
      .fifo_shift_previous_s2(fifo_shift_previous_s2),
      .fifo_shift_head_error_s2(fifo_shift_head_error_s2),
      .fifo_shift_previous_error_s2(fifo_shift_previous_error_s2),
      .fifo_window_next_s2   (fifo_window_next_s2),
      .fifo_window_next_error_s2(fifo_window_next_error_s2)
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
  logic                      written_q;
  logic        [ WORD_W-1:0] written_data_q;
  logic        [ WORD_W-1:0] written_error_q;
  logic                      overflow_now;
  logic                      drop_now;
  logic                      overflowed_q;
  logic                      overflowed_next;
  logic                      placed_q;
  logic                      exact;

  assign held = level_q + MODEL_W'(group_fifo_rewind_s2);

  // unread words: the level, the word given back by a rewind, and the word before the head
  // while it still holds bits of the aligned word, less the word skipped by adjust
  assign unread = held + MODEL_W'(rank_fifo_split) - MODEL_W'(rank_fifo_adjust);
  assign overflow_now = unread > UNREAD_LIMIT;

  // the newest word, written at the last edge, is dropped at the 17th unread word of a held lane
  assign drop_now = overflow_now && group_fifo_hold_s2 && written_q;
  assign exact = placed_q && !overflowed_q;

  always_comb begin
    if (lane_fifo_start_s2) begin
      level_next = MODEL_W'(lane_fifo_back_s2) + MODEL_W'(1) + MODEL_W'(ingress_fifo_word_s1.valid);
    end else begin
      level_next = held + MODEL_W'(ingress_fifo_word_s1.valid) - MODEL_W'(group_fifo_consume_s2) -
          MODEL_W'(drop_now);
    end
    overflowed_next = !lane_fifo_start_s2 && (overflowed_q || (overflow_now && !drop_now));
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
      written_q    <= 1'b0;
    end else begin
      level_q      <= level_next;
      overflowed_q <= overflowed_next;
      placed_q     <= lane_fifo_keep_s2 && (placed_q || lane_fifo_start_s2);
      written_q    <= ingress_fifo_word_s1.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_fifo_word_s1.valid) begin
      written_data_q  <= ingress_fifo_word_s1.data;
      written_error_q <= prbs_fifo_error_s1;
    end
  end

  // consumer as the group drives it: a marker is at most two words back, no pop takes a word that
  // is not held, a lane whose head is one word on (adjust) takes bits of the word before it
  // (split), and only a locked lane is held
  // while a lane keeps its words, split only falls, adjust only rises and a rewind follows a pop
  // and no start, so that its unread words grow by the new word at most
  logic                 keep_q;
  logic                 split_q;
  logic                 adjust_q;
  logic [CONSUME_W-1:0] consume_q;
  logic                 start_q;
  logic                 rewind_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= 1'b0;
      rewind_q  <= 1'b0;
      keep_q    <= 1'b0;
      split_q   <= 1'b1;
      adjust_q  <= 1'b0;
      consume_q <= '0;
    end else begin
      start_q   <= lane_fifo_start_s2;
      rewind_q  <= group_fifo_rewind_s2;
      keep_q    <= lane_fifo_keep_s2;
      split_q   <= rank_fifo_split;
      adjust_q  <= rank_fifo_adjust;
      consume_q <= group_fifo_consume_s2;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (lane_fifo_back_s2 <= 2'd2);
      assume (!rank_fifo_adjust || rank_fifo_split);
      assume (!group_fifo_hold_s2 || (lane_fifo_keep_s2 && !lane_fifo_start_s2));
      if (group_fifo_consume_s2 != '0) begin
        assume (held >= MODEL_W'(group_fifo_consume_s2) + MODEL_W'(rank_fifo_adjust));
      end
      if (keep_q && !start_q && !lane_fifo_start_s2) begin
        assume (split_q || !rank_fifo_split);
        assume (!adjust_q || rank_fifo_adjust);
      end
      assume (!group_fifo_rewind_s2 ||
              (keep_q && !start_q && !lane_fifo_start_s2 && consume_q != '0 && !rewind_q));
    end
  end

  // one kept word chosen freely in the cycle after its write, once its drop is decided, and
  // followed by its place relative to the read pointer and the number of words kept after it
  logic                      tracking_q;
  logic        [ WORD_W-1:0] tracked_data_q;
  logic        [ WORD_W-1:0] tracked_error_q;
  logic signed [MODEL_W-1:0] place_q;
  logic signed [MODEL_W-1:0] age_q;
  logic signed [MODEL_W-1:0] place_next;
  logic signed [MODEL_W-1:0] pick_place;
  logic signed [MODEL_W-1:0] head_offset;
  logic                      follow;
  logic                      kept_now;

  assign head_offset = MODEL_W'(rank_fifo_adjust) - MODEL_W'(group_fifo_rewind_s2);
  assign follow = tracking_q && lane_fifo_keep_s2 && !overflowed_next;
  assign kept_now = written_q && !drop_now;

  always_comb begin
    if (lane_fifo_start_s2) begin
      place_next = MODEL_W'(lane_fifo_back_s2) - age_q - MODEL_W'(written_q);
      pick_place = MODEL_W'(lane_fifo_back_s2);
    end else begin
      place_next = place_q + MODEL_W'(group_fifo_rewind_s2) - MODEL_W'(group_fifo_consume_s2);
      pick_place = level_q - MODEL_W'(1) + MODEL_W'(group_fifo_rewind_s2) -
          MODEL_W'(group_fifo_consume_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q     <= 1'b0;
      tracked_data_q <= '0;
      tracked_error_q <= '0;
      place_q        <= '0;
      age_q          <= '0;
    end else if (!tracking_q) begin
      if (track_pick && kept_now && lane_fifo_keep_s2 && (exact || lane_fifo_start_s2) &&
          !overflowed_next) begin
        tracking_q     <= 1'b1;
        tracked_data_q <= written_data_q;
        tracked_error_q <= written_error_q;
        place_q        <= pick_place;
        age_q          <= '0;
      end
    end else begin
      // a word behind the word before the head is never read again
      if (!lane_fifo_keep_s2 || overflowed_next || place_next < -MODEL_W'(2)) begin
        tracking_q <= 1'b0;
      end
      place_q <= place_next;
      if (kept_now) begin
        age_q <= age_q + MODEL_W'(1);
      end
    end
  end

  // invariants that make the proof inductive, on the FIFO's own pointers and storage
  logic [POINTER_W-1:0] tracked_slot;
  logic [POINTER_W-1:0] pointer_distance;

  // narrow modulo, so that the solver sees no 32-bit division
  function automatic logic [POINTER_W-1:0] ring_index(input logic signed [MODEL_W-1:0] value);
    logic [MODEL_W-1:0] wrapped;
    wrapped = MODEL_W'(value + MODEL_W'(2 * RING_DEPTH));
    for (int round = 0; round < 3; round++) begin
      if (wrapped >= MODEL_W'(RING_DEPTH)) wrapped = wrapped - MODEL_W'(RING_DEPTH);
    end
    return POINTER_W'(wrapped);
  endfunction

  // the FIFO's one-hot pointers as ring positions
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;

  always_comb begin
    read_pointer  = '0;
    write_pointer = '0;
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      if (u_fifo.read_hot_q[slot]) read_pointer = POINTER_W'(slot);
      if (u_fifo.write_hot_q[slot]) write_pointer = POINTER_W'(slot);
    end
  end

  assign tracked_slot = ring_index(MODEL_W'(read_pointer) + place_q);
  assign pointer_distance = ring_index(MODEL_W'(write_pointer) - MODEL_W'(read_pointer));

  always_comb begin
    if (rst_n && INVARIANTS) begin
      a_pointer_range :
      assert (u_fifo.write_hot_q != '0 && (u_fifo.write_hot_q & (u_fifo.write_hot_q - 1'b1)) == '0 &&
              u_fifo.read_hot_q != '0 && (u_fifo.read_hot_q & (u_fifo.read_hot_q - 1'b1)) == '0);
      a_written_flag : assert (u_fifo.written_q == written_q);
    end
    if (rst_n && INVARIANTS && exact) begin
      a_pointer_distance :
      assert (pointer_distance == POINTER_W'(level_q) && level_q >= 0 &&
              level_q <= UNREAD_LIMIT + MODEL_W'(1));
      a_unread_bound :
      assert (!keep_q || start_q ||
              level_q - MODEL_W'(written_q) + MODEL_W'(consume_q) + MODEL_W'(split_q) -
              MODEL_W'(adjust_q) <= UNREAD_LIMIT);
      a_newest_word :
      assert (!written_q || level_q < 1 ||
              u_fifo.storage_q[ring_index(
      MODEL_W'(write_pointer) - MODEL_W'(1)
  )] == {written_error_q, written_data_q});
    end
    if (rst_n && INVARIANTS && tracking_q) begin
      a_tracking_placed : assert (exact && age_q >= 0 && age_q <= UNREAD_LIMIT + MODEL_W'(1));
      a_place_in_range :
      assert (place_q >= -MODEL_W'(2) && place_q < level_q &&
              place_q == level_q - MODEL_W'(1) - age_q - MODEL_W'(written_q));
      // a word two places back is read only in a rewind cycle, which follows a pop that moved it
      // there from a place the last write left alone
      a_slot_holds_word :
      assert ((place_q < -MODEL_W'(1) && level_q > UNREAD_LIMIT - MODEL_W'(2) &&
               (consume_q == '0 || rewind_q || start_q || !keep_q)) ||
              u_fifo.storage_q[tracked_slot] == {tracked_error_q, tracked_data_q});
    end
  end

  // no word lost, doubled or overwritten: the chosen word is the head exactly at its place, the
  // word before the head while the lane takes bits of it, and the word after the head, which the
  // frontier window reads, whenever it is held; the level follows the drop rule,
  // so the word of the cycle of the 17th unread word is dropped and no other
  always_comb begin
    if (rst_n) begin
      a_level_exact : assert (!exact || fifo_group_level_s2 == LEVEL_W'(level_q));
      a_overflow_flag : assert (!exact || fifo_group_overflow_s2 == overflow_now);
      a_head_word :
      assert (!(follow && place_q == head_offset) || fifo_shift_head_s2 == tracked_data_q);
      a_previous_word :
      assert (!(follow && rank_fifo_split && place_q == head_offset - MODEL_W'(1)) ||
              fifo_shift_previous_s2 == tracked_data_q);
      a_head_error :
      assert (!(follow && place_q == head_offset) || fifo_shift_head_error_s2 == tracked_error_q);
      a_previous_error :
      assert (!(follow && rank_fifo_split && place_q == head_offset - MODEL_W'(1)) ||
              fifo_shift_previous_error_s2 == tracked_error_q);
      a_next_word :
      assert (!(follow && place_q == head_offset + MODEL_W'(1)) ||
              fifo_window_next_s2 == tracked_data_q);
      a_next_error :
      assert (!(follow && place_q == head_offset + MODEL_W'(1)) ||
              fifo_window_next_error_s2 == tracked_error_q);
    end
  end

endmodule
