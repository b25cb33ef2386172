module pho_deskew_fifo
  import pho_pkg::*;
#(
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned CONSUME_W = 3,
    parameter int unsigned DEPTH     = FIFO_DEPTH
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  pho_word_t                 ingress_fifo_word_s1,
    input  logic      [   WORD_W-1:0] prbs_fifo_error_s1,
    input  logic                      lane_fifo_start_s2,
    input  logic      [          1:0] lane_fifo_back_s2,
    input  logic                      lane_fifo_keep_s2,
    input  logic                      group_fifo_hold_s2,
    input  logic      [CONSUME_W-1:0] group_fifo_consume_s2,
    input  logic                      group_fifo_rewind_s2,
    input  logic                      rank_fifo_adjust,
    input  logic                      rank_fifo_split,
    output logic      [  LEVEL_W-1:0] fifo_group_level_s2,
    output logic                      fifo_group_overflow_s2,
    output logic                      fifo_lane_drop_s2,
    output logic      [   WORD_W-1:0] fifo_shift_head_s2,
    output logic      [   WORD_W-1:0] fifo_shift_previous_s2,
    output logic      [   WORD_W-1:0] fifo_shift_head_error_s2,
    output logic      [   WORD_W-1:0] fifo_shift_previous_error_s2,
    output logic      [   WORD_W-1:0] fifo_window_next_s2,
    output logic      [   WORD_W-1:0] fifo_window_next_error_s2
);

  // unread words, the word before the head and the newest word, which is written a cycle
  // before its overflow is known
  localparam int unsigned RING_DEPTH = DEPTH + 2;
  localparam int unsigned UNREAD_LIMIT = DEPTH;
  localparam int unsigned OVER_CHOICES = 4;
  localparam int unsigned CONSUME_COUNT = 1 << CONSUME_W;
  localparam int unsigned ENTRY_W = 2 * WORD_W;

  // checker error vector of the word, read through its own shifter
  typedef struct packed {
    logic [WORD_W-1:0] error;
    logic [WORD_W-1:0] data;
  } fifo_entry_t;

  fifo_entry_t                  storage_q      [   RING_DEPTH];
  fifo_entry_t                  head_entry;
  fifo_entry_t                  previous_entry;
  fifo_entry_t                  next_entry;
  logic        [RING_DEPTH-1:0] write_hot_q;
  logic        [RING_DEPTH-1:0] write_hot_next;
  logic        [RING_DEPTH-1:0] write_select;
  logic                         written_q;
  logic                         drop;
  logic        [RING_DEPTH-1:0] read_hot_q;
  logic        [RING_DEPTH-1:0] read_hot_next;
  logic        [RING_DEPTH-1:0] head_hot;
  logic        [RING_DEPTH-1:0] previous_hot;
  logic        [RING_DEPTH-1:0] next_hot;
  logic        [   LEVEL_W-1:0] level_q;
  logic        [   LEVEL_W-1:0] level_next;
  logic        [   LEVEL_W-1:0] level_pop      [CONSUME_COUNT];
  logic        [   LEVEL_W-1:0] level_pop_drop [CONSUME_COUNT];
  logic        [RING_DEPTH-1:0] read_pop       [CONSUME_COUNT];

  // the pointers are one-hot over the ring, so that a ring position a few places on is a rotation
  // and a read select needs neither an add nor a compare
  function automatic logic [RING_DEPTH-1:0] ring_turn(input logic [RING_DEPTH-1:0] hot,
                                                      input int unsigned amount);
    int unsigned places;
    places = amount % RING_DEPTH;
    return (hot << places) | (hot >> (RING_DEPTH - places));
  endfunction

  // a word that overflows a held group is dropped, so the next word takes its slot
  assign drop = fifo_group_overflow_s2 && group_fifo_hold_s2 && written_q;

  always_comb begin
    write_select = drop ? ring_turn(write_hot_q, RING_DEPTH - 1) : write_hot_q;
    unique case ({
      drop, ingress_fifo_word_s1.valid
    })
      2'b01:   write_hot_next = ring_turn(write_hot_q, 1);
      2'b10:   write_hot_next = ring_turn(write_hot_q, RING_DEPTH - 1);
      default: write_hot_next = write_hot_q;
    endcase
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      if (ingress_fifo_word_s1.valid && write_select[slot]) begin
        storage_q[slot].data  <= ingress_fifo_word_s1.data;
        storage_q[slot].error <= prbs_fifo_error_s1;
      end
    end
  end

  // next level and read pointer for every pop count, so that the late pop count only selects
  always_comb begin
    logic [LEVEL_W-1:0] level_base;
    level_base = level_q + LEVEL_W'(group_fifo_rewind_s2) + LEVEL_W'(ingress_fifo_word_s1.valid);
    for (int count = 0; count < CONSUME_COUNT; count++) begin
      level_pop[count] = level_base - LEVEL_W'(count);
      level_pop_drop[count] = level_base - LEVEL_W'(count + 1);
      read_pop[count] = group_fifo_rewind_s2 ? ring_turn(read_hot_q, RING_DEPTH - 1 + count) :
          ring_turn(read_hot_q, count);
    end
  end

  always_comb begin
    if (lane_fifo_start_s2) begin
      level_next = LEVEL_W'(lane_fifo_back_s2) + LEVEL_W'(1) + LEVEL_W'(ingress_fifo_word_s1.valid);
      unique case (lane_fifo_back_s2)
        2'd0:    read_hot_next = ring_turn(write_hot_q, RING_DEPTH - 1);
        2'd1:    read_hot_next = ring_turn(write_hot_q, RING_DEPTH - 2);
        default: read_hot_next = ring_turn(write_hot_q, RING_DEPTH - 3);
      endcase
    end else begin
      level_next = drop ? level_pop_drop[group_fifo_consume_s2] : level_pop[group_fifo_consume_s2];
      read_hot_next = read_pop[group_fifo_consume_s2];
    end
    if (!lane_fifo_keep_s2) begin
      level_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hot_q <= RING_DEPTH'(1);
      written_q   <= 1'b0;
      read_hot_q  <= RING_DEPTH'(1);
      level_q     <= '0;
    end else begin
      write_hot_q <= write_hot_next;
      written_q   <= ingress_fifo_word_s1.valid;
      read_hot_q  <= read_hot_next;
      level_q     <= level_next;
    end
  end

  // head of the next aligned word, the word before it and the word after it, which the frontier
  // window reads; the pointers are offset ahead, so that the late rewind only selects one
  always_comb begin
    if (rank_fifo_adjust == group_fifo_rewind_s2) begin
      head_hot     = read_hot_q;
      previous_hot = ring_turn(read_hot_q, RING_DEPTH - 1);
      next_hot     = ring_turn(read_hot_q, 1);
    end else if (rank_fifo_adjust) begin
      head_hot     = ring_turn(read_hot_q, 1);
      previous_hot = read_hot_q;
      next_hot     = ring_turn(read_hot_q, 2);
    end else begin
      head_hot     = ring_turn(read_hot_q, RING_DEPTH - 1);
      previous_hot = ring_turn(read_hot_q, RING_DEPTH - 2);
      next_hot     = read_hot_q;
    end
  end

  // unread words: the level, the word given back by a rewind, and the word before the head
  // while it still holds bits of the next aligned word, less the word skipped by adjust
  // the sum is never formed, the three flags only pick one of four level thresholds
  always_comb begin
    logic [OVER_CHOICES-1:0] level_over;
    logic [             1:0] choice;
    for (int index = 0; index < OVER_CHOICES; index++) begin
      level_over[index] = level_q >= LEVEL_W'(UNREAD_LIMIT - 1 + index);
    end
    choice = 2'd2 + 2'(rank_fifo_adjust) - 2'(rank_fifo_split) - 2'(group_fifo_rewind_s2);
    fifo_group_overflow_s2 = level_over[choice];
  end

  assign fifo_group_level_s2 = level_q;
  assign fifo_lane_drop_s2   = drop;

  // read by the one-hot selects, so that no index past the ring is left to the tools
  always_comb begin
    head_entry     = '0;
    previous_entry = '0;
    next_entry     = '0;
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      head_entry |= {ENTRY_W{head_hot[slot]}} & storage_q[slot];
      previous_entry |= {ENTRY_W{previous_hot[slot]}} & storage_q[slot];
      next_entry |= {ENTRY_W{next_hot[slot]}} & storage_q[slot];
    end
  end

  assign fifo_shift_head_s2           = head_entry.data;
  assign fifo_shift_previous_s2       = previous_entry.data;
  assign fifo_shift_head_error_s2     = head_entry.error;
  assign fifo_shift_previous_error_s2 = previous_entry.error;
  assign fifo_window_next_s2          = next_entry.data;
  assign fifo_window_next_error_s2    = next_entry.error;

endmodule
