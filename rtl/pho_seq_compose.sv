module pho_seq_compose
  import pho_pkg::*;
(
    input logic clk,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] entry_compose_done_s12,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] entry_compose_offset_s12,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] entry_compose_restart_s12,
    input logic [NUM_LEVELS-1:0] top_compose_final_s12,
    output logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_W-1:0] compose_loop_count_s14,
    output logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] compose_loop_offset_s14,
    output pho_seq_end_e [NUM_LEVELS-1:0][WORD_W-1:0] compose_loop_end_s14,
    output logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] compose_loop_position_s14
);

  typedef struct packed {
    logic [SEQ_CHAIN_W-1:0]                      count;
    logic [SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] offset;
    pho_seq_end_e                                finish;
    logic [OFFSET_W-1:0]                         position;
  } chain_t;

  // one level
  chain_t [NUM_LEVELS-1:0][WORD_W-1:0] single;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic done;
        done = entry_compose_done_s12[level][offset];
        single[level][offset] = '0;
        single[level][offset].count = {1'b0, done};
        single[level][offset].offset[0] = entry_compose_offset_s12[level][offset];
        single[level][offset].position = done ? entry_compose_offset_s12[level][offset] : OFFSET_W'(offset);
        if (!done) begin
          single[level][offset].finish = entry_compose_restart_s12[level][offset] ? END_RESTART : END_PERSIST;
        end else begin
          single[level][offset].finish = top_compose_final_s12[level] ? END_TRIGGER : END_CONTINUE;
        end
      end
    end
  end

  // two levels
  chain_t [NUM_LEVELS-1:0][WORD_W-1:0] pair;
  chain_t [NUM_LEVELS-1:0][WORD_W-1:0] pair_s13;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        chain_t first;
        chain_t second;
        first  = single[level][offset];
        second = '0;
        if (level < NUM_LEVELS - 1) begin
          for (int later = offset + MIN_DISTANCE_UI; later < WORD_W; later++) begin
            if (first.position == OFFSET_W'(later)) second = second | single[level+1][later];
          end
        end
        pair[level][offset] = first;
        if (first.finish == END_CONTINUE) begin
          pair[level][offset].count     = first.count + second.count;
          pair[level][offset].offset[1] = second.offset[0];
          pair[level][offset].finish    = second.finish;
          pair[level][offset].position  = second.position;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pair_s13 <= pair;
  end

  // up to four levels, of which at most three complete from a fresh entry
  chain_t [NUM_LEVELS-1:0][WORD_W-1:0] chain;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        chain_t first;
        chain_t second;
        first  = pair_s13[level][offset];
        second = '0;
        if (level < NUM_LEVELS - 2) begin
          for (int later = offset + 2 * MIN_DISTANCE_UI; later < WORD_W; later++) begin
            if (first.position == OFFSET_W'(later)) second = second | pair_s13[level+2][later];
          end
        end
        chain[level][offset] = first;
        if (first.finish == END_CONTINUE) begin
          chain[level][offset].count     = first.count + second.count;
          chain[level][offset].offset[2] = second.offset[0];
          chain[level][offset].finish    = second.finish;
          chain[level][offset].position  = second.position;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        compose_loop_count_s14[level][offset]    <= chain[level][offset].count;
        compose_loop_offset_s14[level][offset]   <= chain[level][offset].offset;
        compose_loop_end_s14[level][offset]      <= chain[level][offset].finish;
        compose_loop_position_s14[level][offset] <= chain[level][offset].position;
      end
    end
  end

endmodule
