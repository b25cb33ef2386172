module pho_deskew_fifo_checker
  import pho_pkg::*;
#(
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned CONSUME_W = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input pho_word_t                 ingress_fifo_word_s1,
    input logic      [   WORD_W-1:0] prbs_fifo_error_s1,
    input logic                      lane_fifo_start_s2,
    input logic      [          1:0] lane_fifo_back_s2,
    input logic                      lane_fifo_keep_s2,
    input logic                      group_fifo_hold_s2,
    input logic      [CONSUME_W-1:0] group_fifo_consume_s2,
    input logic                      group_fifo_rewind_s2,
    input logic                      rank_fifo_adjust,
    input logic                      rank_fifo_split,
    input logic      [  LEVEL_W-1:0] fifo_group_level_s2,
    input logic                      fifo_group_overflow_s2,
    input logic                      fifo_lane_drop_s2,
    input logic      [   WORD_W-1:0] fifo_shift_head_s2,
    input logic      [   WORD_W-1:0] fifo_shift_previous_s2,
    input logic      [   WORD_W-1:0] fifo_shift_head_error_s2,
    input logic      [   WORD_W-1:0] fifo_shift_previous_error_s2
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned UNREAD_LIMIT = FIFO_DEPTH;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned HISTORY = 1 << INDEX_W;

  // every kept word by its number, and the read number that the specification gives
  logic [ WORD_W-1:0] written_q            [HISTORY];
  logic [ WORD_W-1:0] written_error_q      [HISTORY];
  logic [INDEX_W-1:0] write_count_q;
  logic [INDEX_W-1:0] write_count_next;
  logic [INDEX_W-1:0] write_index;
  logic               newest_q;
  logic               drop_now;
  logic [INDEX_W-1:0] read_count_q;
  logic [INDEX_W-1:0] read_count_next;
  logic [INDEX_W-1:0] writes_since_reset_q;
  logic               placed_q;
  logic               overflowed_q;
  logic               overflow_now;
  logic [INDEX_W-1:0] level;
  logic [INDEX_W-1:0] head_count;
  logic [INDEX_W-1:0] head_distance;
  logic [INDEX_W-1:0] previous_distance;
  logic               head_known;
  logic               previous_known;
  logic               exact;

  // the newest word is numbered when written, and a drop a cycle later gives its number to the
  // next word
  assign write_index      = write_count_q - INDEX_W'(drop_now);
  assign write_count_next = write_index + INDEX_W'(ingress_fifo_word_s1.valid);

  always_ff @(posedge clk) begin
    if (ingress_fifo_word_s1.valid) begin
      written_q[write_index]       <= ingress_fifo_word_s1.data;
      written_error_q[write_index] <= prbs_fifo_error_s1;
    end
  end

  always_comb begin
    if (lane_fifo_start_s2) begin
      read_count_next = write_count_q - INDEX_W'(lane_fifo_back_s2) - INDEX_W'(1);
    end else begin
      read_count_next = read_count_q - INDEX_W'(group_fifo_rewind_s2) +
          INDEX_W'(group_fifo_consume_s2);
    end
  end

  assign level = write_count_q - read_count_q;

  // unread words: the level, the word given back by a rewind, and the word before the head
  // while the lane takes bits of it, less the word skipped by adjust
  assign overflow_now = 32'(level) + 32'(group_fifo_rewind_s2) + 32'(rank_fifo_split) -
      32'(rank_fifo_adjust) > UNREAD_LIMIT;

  // the word of the 17th unread word of a held lane is dropped, and only that word
  assign drop_now = overflow_now && group_fifo_hold_s2 && newest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q        <= '0;
      newest_q             <= 1'b0;
      read_count_q         <= '0;
      writes_since_reset_q <= '0;
      placed_q             <= 1'b1;
      overflowed_q         <= 1'b0;
    end else begin
      write_count_q <= write_count_next;
      newest_q      <= ingress_fifo_word_s1.valid;
      if (ingress_fifo_word_s1.valid) begin
        if (writes_since_reset_q != '1) begin
          writes_since_reset_q <= writes_since_reset_q + INDEX_W'(1);
        end
      end
      read_count_q <= read_count_next;
      placed_q <= lane_fifo_keep_s2 && (placed_q || lane_fifo_start_s2);
      overflowed_q <= lane_fifo_keep_s2 && !lane_fifo_start_s2 &&
          (overflowed_q || (overflow_now && !drop_now));
    end
  end

  // the head is read_count - rewind + adjust, the previous word the one before it
  assign exact = placed_q && !overflowed_q && (!overflow_now || drop_now);
  assign head_count = read_count_q - INDEX_W'(group_fifo_rewind_s2) + INDEX_W'(rank_fifo_adjust);
  assign head_distance = write_count_q - head_count;
  assign previous_distance = head_distance + INDEX_W'(1);
  assign head_known = exact && head_distance != '0 && head_distance <= INDEX_W'(FIFO_DEPTH + 1) &&
      head_distance <= writes_since_reset_q;
  assign previous_known = exact && rank_fifo_split && previous_distance <= INDEX_W'(FIFO_DEPTH + 1) &&
      previous_distance <= writes_since_reset_q;

  // no word lost, doubled or overwritten: the head and the word before it are the ones the read
  // number names, and the level counts the kept words from the read pointer to the newest word
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed_q && !overflowed_q |-> 32'(fifo_group_level_s2) == 32'(level))
  else $error("FIFO level differs from the words held");

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed_q && !overflowed_q |-> fifo_group_overflow_s2 == overflow_now)
  else $error("FIFO overflow flag differs from the unread words");

  a_fifo_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed_q && !overflowed_q |-> fifo_lane_drop_s2 == drop_now)
  else $error("FIFO drop flag differs from the dropped word");

  a_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_known |-> fifo_shift_head_s2 == written_q[head_count])
  else $error("FIFO head is not the word at the read pointer");

  a_fifo_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_known |-> fifo_shift_previous_s2 == written_q[head_count-INDEX_W'(1)])
  else $error("FIFO previous word is not the word before the head");

  // error vectors leave beside their own words
  a_fifo_head_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_known |-> fifo_shift_head_error_s2 == written_error_q[head_count])
  else $error("FIFO head error vector is not the one written with the head word");

  a_fifo_previous_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_known |-> fifo_shift_previous_error_s2 == written_error_q[head_count-INDEX_W'(1)])
  else $error("FIFO previous error vector is not the one written with the previous word");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind pho_deskew_fifo pho_deskew_fifo_checker #(
    .LEVEL_W  (LEVEL_W),
    .CONSUME_W(CONSUME_W)
) u_deskew_fifo_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ingress_fifo_word_s1        (ingress_fifo_word_s1),
    .prbs_fifo_error_s1          (prbs_fifo_error_s1),
    .lane_fifo_start_s2          (lane_fifo_start_s2),
    .lane_fifo_back_s2           (lane_fifo_back_s2),
    .lane_fifo_keep_s2           (lane_fifo_keep_s2),
    .group_fifo_hold_s2          (group_fifo_hold_s2),
    .group_fifo_consume_s2       (group_fifo_consume_s2),
    .group_fifo_rewind_s2        (group_fifo_rewind_s2),
    .rank_fifo_adjust            (rank_fifo_adjust),
    .rank_fifo_split             (rank_fifo_split),
    .fifo_group_level_s2         (fifo_group_level_s2),
    .fifo_group_overflow_s2      (fifo_group_overflow_s2),
    .fifo_lane_drop_s2           (fifo_lane_drop_s2),
    .fifo_shift_head_s2          (fifo_shift_head_s2),
    .fifo_shift_previous_s2      (fifo_shift_previous_s2),
    .fifo_shift_head_error_s2    (fifo_shift_head_error_s2),
    .fifo_shift_previous_error_s2(fifo_shift_previous_error_s2)
);
