module pho_deskew_fifo
  import pho_pkg::*;
#(
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned CONSUME_W = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  pho_word_t                 ingress_fifo_word_s1,
    input  logic                      lane_fifo_start_s2,
    input  logic      [          1:0] lane_fifo_back_s2,
    input  logic                      lane_fifo_keep_s2,
    input  logic      [CONSUME_W-1:0] group_fifo_consume_s2,
    input  logic                      group_fifo_rewind_s2,
    input  logic                      rank_fifo_adjust,
    input  logic                      rank_fifo_split,
    output logic      [  LEVEL_W-1:0] fifo_group_level_s2,
    output logic                      fifo_group_overflow_s2,
    output logic      [   WORD_W-1:0] fifo_shift_head_s2,
    output logic      [   WORD_W-1:0] fifo_shift_previous_s2
);

  localparam int unsigned POINTER_W = $clog2(FIFO_DEPTH);
  localparam int unsigned UNREAD_LIMIT = FIFO_DEPTH;
  // any level above the largest legal one reads as an overflow
  localparam int unsigned LEVEL_CAP = UNREAD_LIMIT + 1;
  localparam int unsigned OVER_CHOICES = 4;
  localparam int unsigned CONSUME_COUNT = 1 << CONSUME_W;

  logic [   WORD_W-1:0] storage_q      [   FIFO_DEPTH];
  logic [POINTER_W-1:0] write_q;
  logic [POINTER_W-1:0] read_q;
  logic [POINTER_W-1:0] read_next;
  logic [POINTER_W-1:0] head_index;
  logic [POINTER_W-1:0] previous_index;
  logic [  LEVEL_W-1:0] level_q;
  logic [  LEVEL_W-1:0] level_next;
  logic [    LEVEL_W:0] level_sum      [CONSUME_COUNT];
  logic [  LEVEL_W-1:0] level_pop      [CONSUME_COUNT];
  logic [POINTER_W-1:0] read_pop       [CONSUME_COUNT];

  // every valid word is written, the read pointer is placed on a marker hit
  always_ff @(posedge clk) begin
    if (ingress_fifo_word_s1.valid) begin
      storage_q[write_q] <= ingress_fifo_word_s1.data;
    end
  end

  // next level and read pointer for every pop count, so that the late pop count only selects
  always_comb begin
    logic [    LEVEL_W:0] level_base;
    logic [POINTER_W-1:0] read_base;
    level_base = (LEVEL_W + 1)'(level_q) + (LEVEL_W + 1)'(group_fifo_rewind_s2) +
        (LEVEL_W + 1)'(ingress_fifo_word_s1.valid);
    read_base = read_q - POINTER_W'(group_fifo_rewind_s2);
    for (int count = 0; count < CONSUME_COUNT; count++) begin
      level_sum[count] = level_base - (LEVEL_W + 1)'(count);
      level_pop[count] = (level_sum[count] > (LEVEL_W + 1)'(LEVEL_CAP)) ?
          LEVEL_W'(LEVEL_CAP) : LEVEL_W'(level_sum[count]);
      read_pop[count] = read_base + POINTER_W'(count);
    end
  end

  always_comb begin
    if (lane_fifo_start_s2) begin
      level_next = LEVEL_W'(lane_fifo_back_s2) + LEVEL_W'(1) + LEVEL_W'(ingress_fifo_word_s1.valid);
      read_next = write_q - POINTER_W'(lane_fifo_back_s2) - POINTER_W'(1);
    end else begin
      level_next = level_pop[group_fifo_consume_s2];
      read_next  = read_pop[group_fifo_consume_s2];
    end
    if (!lane_fifo_keep_s2) begin
      level_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      level_q <= '0;
    end else begin
      if (ingress_fifo_word_s1.valid) begin
        write_q <= write_q + 1'b1;
      end
      read_q  <= read_next;
      level_q <= level_next;
    end
  end

  // head of the next aligned word and the word before it
  // the pointers are offset ahead, so that the late rewind only selects one
  always_comb begin
    if (rank_fifo_adjust == group_fifo_rewind_s2) begin
      head_index     = read_q;
      previous_index = read_q - POINTER_W'(1);
    end else if (rank_fifo_adjust) begin
      head_index     = read_q + POINTER_W'(1);
      previous_index = read_q;
    end else begin
      head_index     = read_q - POINTER_W'(1);
      previous_index = read_q - POINTER_W'(2);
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

  assign fifo_group_level_s2    = level_q;
  assign fifo_shift_head_s2     = storage_q[head_index];
  assign fifo_shift_previous_s2 = storage_q[previous_index];

endmodule
