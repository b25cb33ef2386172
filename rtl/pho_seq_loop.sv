module pho_seq_loop
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LEVELS-1:0][LEVEL_IDX_W-1:0] cfg_loop_restart,
    input logic [NUM_LEVELS-1:0] cfg_loop_final,
    input logic cfg_loop_continuous,
    // the loop keeps its own armed state, because rearm must see it in the same word
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_ctrl_t top_loop_ctrl_s13,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] top_loop_cond_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_loop_prefix_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_W-1:0] compose_loop_count_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] compose_loop_offset_s14,
    input pho_seq_end_e [NUM_LEVELS-1:0][WORD_W-1:0] compose_loop_end_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] compose_loop_position_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] next_loop_fresh_ok_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_target_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] next_loop_fresh_exact_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] next_loop_fresh_limit_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] next_loop_fresh_step_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_carried_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] next_loop_fresh_count_s14,
    input logic [NUM_LEVELS-1:0] next_loop_fresh_last_s14,
    input logic [NUM_LEVELS-1:0] next_loop_bound_ok_s14,
    input logic [NUM_LEVELS-1:0][SEQ_TARGET_W-1:0] next_loop_bound_target_s14,
    input logic [NUM_LEVELS-1:0] next_loop_bound_exact_s14,
    input logic [NUM_LEVELS-1:0][OFFSET_W:0] next_loop_bound_limit_s14,
    input logic [NUM_LEVELS-1:0][OFFSET_W:0] next_loop_bound_step_s14,
    input logic [NUM_LEVELS-1:0][SEQ_TARGET_W-1:0] next_loop_bound_carried_s14,
    input logic [NUM_LEVELS-1:0] next_loop_bound_last_s14,
    input logic reduce_loop_ok,
    input logic [SEQ_TARGET_W-1:0] reduce_loop_target,
    input logic reduce_loop_exact,
    input logic [OFFSET_W:0] reduce_loop_limit,
    input logic [OFFSET_W:0] reduce_loop_step,
    input logic [SEQ_TARGET_W-1:0] reduce_loop_carried,
    input logic reduce_loop_last,
    output logic [SEQ_MODES-1:0] loop_reduce_mode_hot,
    output logic [OFFSET_W-1:0] loop_reduce_entry_offset,
    output logic loop_reduce_boundary,
    output logic loop_reduce_exact,
    output logic [OFFSET_W:0] loop_reduce_step,
    output logic [SEQ_TARGET_W-1:0] loop_reduce_carried,
    output logic [OFFSET_W:0] loop_reduce_fresh_count,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot_prior,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot_wide,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot_setup,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot_count,
    output logic [NUM_LEVELS-1:0] loop_reduce_level_hot_start,
    output logic loop_top_valid_s15,
    output logic [LEVEL_IDX_W-1:0] loop_top_level_s15,
    output logic loop_top_first_s15,
    output logic [OFFSET_W-1:0] loop_top_first_offset_s15,
    output logic [SEQ_CHAIN_W-1:0] loop_top_chain_count_s15,
    output logic [SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] loop_top_chain_offset_s15,
    output logic loop_top_trigger_s15,
    output logic [LEVEL_IDX_W-1:0] loop_top_level,
    output logic loop_top_armed,
    output logic loop_top_stopped
);

  localparam logic [OFFSET_W:0] FULL = (OFFSET_W + 1)'(WORD_W);

  typedef struct packed {
    logic                    ok;
    logic [SEQ_TARGET_W-1:0] target;
    logic                    exact;
    logic [OFFSET_W:0]       limit;
    logic [OFFSET_W:0]       step;
    logic [SEQ_TARGET_W-1:0] carried;
    logic                    last;
  } window_t;

  // narrow state, with level, entry offset and mode also one-hot for the lookups
  logic                                                 loop_armed;
  logic                                                 loop_stopped;
  logic          [       LEVEL_IDX_W-1:0]               loop_level;
  logic          [        NUM_LEVELS-1:0]               loop_level_hot;
  pho_seq_mode_e                                        loop_mode;
  logic          [         SEQ_MODES-1:0]               loop_mode_hot;
  logic          [          OFFSET_W-1:0]               loop_entry_offset;

  // Keep these copies as registers of their own. Each drives one group of loads, which keeps the
  // fan-out trees at the head of the loop short.
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_compare;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_window;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_reduce;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_prior;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_wide;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_setup;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_count;
  (* keep *)logic          [        NUM_LEVELS-1:0]               loop_level_hot_start;
  (* keep *)logic          [         SEQ_MODES-1:0]               loop_mode_hot_reduce;
  (* keep *)logic          [        NUM_LEVELS-1:0][  WORD_W-1:0] loop_entry_hot_compare;
  (* keep *)logic          [            WORD_W-1:0]               loop_entry_hot_reduce;
  logic                                                 loop_boundary;
  window_t                                              loop_window;

  logic                                                 run;
  window_t                                              window;
  logic          [            OFFSET_W:0]               fresh_count;
  logic          [            WORD_W-1:0]               hit;
  logic                                                 done;
  logic          [          OFFSET_W-1:0]               first_offset;
  logic                                                 is_final;
  logic          [        NUM_LEVELS-1:0]               chain_hot;
  logic          [       LEVEL_IDX_W-1:0]               chain_level;
  logic          [       SEQ_CHAIN_W-1:0]               chain_count;
  logic          [SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] chain_offset;
  logic          [         SEQ_END_W-1:0]               chain_end;
  logic          [          OFFSET_W-1:0]               chain_position;

  logic                                                 next_armed;
  logic                                                 next_stopped;
  logic          [       LEVEL_IDX_W-1:0]               next_level;
  logic          [        NUM_LEVELS-1:0]               next_level_hot;
  pho_seq_mode_e                                        next_mode;
  logic          [          OFFSET_W-1:0]               next_entry_offset;
  logic                                                 next_boundary;

  assign run = loop_armed && !loop_stopped;

  function automatic logic [LEVEL_IDX_W-1:0] restart_of(
      logic [NUM_LEVELS-1:0] level_hot, logic [NUM_LEVELS-1:0][LEVEL_IDX_W-1:0] restart);
    restart_of = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      restart_of = restart_of | ({LEVEL_IDX_W{level_hot[level]}} & restart[level]);
    end
  endfunction

  function automatic logic [NUM_LEVELS-1:0] hot_of(logic [LEVEL_IDX_W-1:0] level);
    hot_of        = '0;
    hot_of[level] = 1'b1;
  endfunction

  // window of every level in this word, so that the level is chosen only after the compare
  window_t [NUM_LEVELS-1:0]             level_window;
  logic    [NUM_LEVELS-1:0][OFFSET_W:0] level_fresh_count;
  logic    [NUM_LEVELS-1:0][WORD_W-1:0] level_hit;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      window_t fresh;
      window_t bound;

      fresh                    = '0;
      level_fresh_count[level] = '0;
      for (int offset = 0; offset < WORD_W; offset++) begin
        if (loop_entry_hot_compare[level][offset]) begin
          fresh.ok = fresh.ok | next_loop_fresh_ok_s14[level][offset];
          fresh.limit = fresh.limit | next_loop_fresh_limit_s14[level][offset];
          fresh.target[OFFSET_W:0] = fresh.target[OFFSET_W:0] |
                                     next_loop_fresh_target_s14[level][offset][OFFSET_W:0];
        end
        if (loop_entry_hot_reduce[offset]) begin
          fresh.target[SEQ_TARGET_W-1:OFFSET_W+1] =
              fresh.target[SEQ_TARGET_W-1:OFFSET_W+1] |
              next_loop_fresh_target_s14[level][offset][SEQ_TARGET_W-1:OFFSET_W+1];
          fresh.exact = fresh.exact | next_loop_fresh_exact_s14[level][offset];
          fresh.step = fresh.step | next_loop_fresh_step_s14[level][offset];
          fresh.carried = fresh.carried | next_loop_fresh_carried_s14[level][offset];
          level_fresh_count[level] = level_fresh_count[level] | next_loop_fresh_count_s14[level][offset];
        end
      end
      fresh.last = next_loop_fresh_last_s14[level];
      bound.ok = next_loop_bound_ok_s14[level];
      bound.target = next_loop_bound_target_s14[level];
      bound.exact = next_loop_bound_exact_s14[level];
      bound.limit = next_loop_bound_limit_s14[level];
      bound.step = next_loop_bound_step_s14[level];
      bound.carried = next_loop_bound_carried_s14[level];
      bound.last = next_loop_bound_last_s14[level];
      level_window[level] = ({$bits(window_t) {loop_mode_hot[MODE_FRESH]}} & fresh) |
          ({$bits(window_t) {loop_mode_hot[MODE_BOUNDARY]}} & bound) |
          ({$bits(window_t) {loop_mode_hot[MODE_PERSIST]}} & loop_window);

      for (int offset = 0; offset < WORD_W; offset++) begin
        level_hit[level][offset] = level_window[level].ok && top_loop_cond_s14[level][offset] &&
                                   top_loop_prefix_s14[level][offset] == level_window[level].target[OFFSET_W:0] &&
                                   (OFFSET_W + 1)'(offset) < level_window[level].limit;
      end
    end
  end

  always_comb begin
    window      = '0;
    fresh_count = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_level_hot_window[level]) begin
        window      = window | level_window[level];
        fresh_count = fresh_count | level_fresh_count[level];
      end
    end
  end

  // completion of the current level: at most one offset matches the target
  always_comb begin
    hit = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_level_hot_compare[level] && run) hit = hit | level_hit[level];
    end
    done         = |hit;
    first_offset = '0;
    for (int offset = 0; offset < WORD_W; offset++) begin
      first_offset = first_offset | ({OFFSET_W{hit[offset]}} & OFFSET_W'(offset));
    end
    is_final = |(loop_level_hot & cfg_loop_final);
  end

  // further advances from the composed table of the next level, its row chosen ahead of the hit
  always_comb begin
    logic [WORD_W-1:0][       SEQ_CHAIN_W-1:0]               row_count;
    logic [WORD_W-1:0][SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] row_offset;
    logic [WORD_W-1:0][         SEQ_END_W-1:0]               row_end;
    logic [WORD_W-1:0][          OFFSET_W-1:0]               row_position;

    chain_hot    = {loop_level_hot[NUM_LEVELS-2:0], 1'b0};
    chain_level  = loop_level + LEVEL_IDX_W'(1);
    row_count    = '0;
    row_offset   = '0;
    row_end      = '0;
    row_position = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (chain_hot[level]) begin
        row_count    = row_count | compose_loop_count_s14[level];
        row_offset   = row_offset | compose_loop_offset_s14[level];
        row_end      = row_end | compose_loop_end_s14[level];
        row_position = row_position | compose_loop_position_s14[level];
      end
    end
    chain_count    = '0;
    chain_offset   = '0;
    chain_end      = '0;
    chain_position = '0;
    for (int offset = 0; offset < WORD_W; offset++) begin
      if (hit[offset]) begin
        chain_count    = chain_count | row_count[offset];
        chain_offset   = chain_offset | row_offset[offset];
        chain_end      = chain_end | row_end[offset];
        chain_position = chain_position | row_position[offset];
      end
    end
  end

  // next state, then the commands of the next word
  always_comb begin
    logic [SEQ_CHAIN_ADVANCES:0][LEVEL_IDX_W-1:0] fresh_level;
    logic [SEQ_CHAIN_ADVANCES:0][ NUM_LEVELS-1:0] fresh_hot;
    logic [SEQ_CHAIN_ADVANCES:0][LEVEL_IDX_W-1:0] restart_last;
    logic [SEQ_CHAIN_ADVANCES:0][ NUM_LEVELS-1:0] restart_last_hot;
    logic [SEQ_CHAIN_ADVANCES:0][LEVEL_IDX_W-1:0] restart_final;
    logic [SEQ_CHAIN_ADVANCES:0][ NUM_LEVELS-1:0] restart_final_hot;
    logic [     LEVEL_IDX_W-1:0]                  restart_here;
    logic [      NUM_LEVELS-1:0]                  restart_here_hot;

    // levels for every chain length, formed before the completion is known
    restart_here     = restart_of(loop_level_hot, cfg_loop_restart);
    restart_here_hot = hot_of(restart_here);
    for (int count = 0; count <= SEQ_CHAIN_ADVANCES; count++) begin
      fresh_level[count] = chain_level + LEVEL_IDX_W'(count);
      fresh_hot[count] = hot_of(fresh_level[count]);
      restart_last[count] = restart_of(chain_hot << count, cfg_loop_restart);
      restart_last_hot[count] = hot_of(restart_last[count]);
      restart_final[count] =
          restart_of(chain_hot << ((count == 0) ? 0 : count - 1), cfg_loop_restart);
      restart_final_hot[count] = hot_of(restart_final[count]);
    end

    next_armed        = loop_armed;
    next_stopped      = loop_stopped;
    next_level        = loop_level;
    next_level_hot    = loop_level_hot;
    next_mode         = loop_mode;
    next_entry_offset = loop_entry_offset;
    next_boundary     = loop_boundary;

    if (run) begin
      if (!done) begin
        if (window.limit != FULL || window.last) begin
          next_mode      = MODE_BOUNDARY;
          next_level     = restart_here;
          next_level_hot = restart_here_hot;
        end else begin
          next_mode = MODE_PERSIST;
        end
      end else if (is_final) begin
        if (cfg_loop_continuous) begin
          next_mode      = MODE_BOUNDARY;
          next_level     = restart_here;
          next_level_hot = restart_here_hot;
        end else begin
          next_stopped = 1'b1;
        end
      end else begin
        unique case (chain_end)
          END_RESTART: begin
            next_mode      = MODE_BOUNDARY;
            next_level     = restart_last[chain_count];
            next_level_hot = restart_last_hot[chain_count];
          end
          END_TRIGGER: begin
            if (cfg_loop_continuous) begin
              next_mode      = MODE_BOUNDARY;
              next_level     = restart_final[chain_count];
              next_level_hot = restart_final_hot[chain_count];
            end else begin
              next_stopped = 1'b1;
            end
          end
          default: begin
            next_mode         = MODE_FRESH;
            next_level        = fresh_level[chain_count];
            next_level_hot    = fresh_hot[chain_count];
            next_entry_offset = chain_position;
          end
        endcase
      end
    end

    if (top_loop_ctrl_s13.disarm) begin
      next_armed   = 1'b0;
      next_stopped = 1'b1;
    end else if (top_loop_ctrl_s13.arm || (top_loop_ctrl_s13.rearm && loop_armed)) begin
      next_armed     = 1'b1;
      next_stopped   = 1'b0;
      next_mode      = MODE_BOUNDARY;
      next_level     = '0;
      next_level_hot = NUM_LEVELS'(1);
    end else if (top_loop_ctrl_s13.commit && loop_armed) begin
      next_mode      = MODE_BOUNDARY;
      next_level     = '0;
      next_level_hot = NUM_LEVELS'(1);
    end
    if (next_mode == MODE_BOUNDARY) next_boundary = 1'b1;
    if (next_mode == MODE_FRESH) next_boundary = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_armed             <= 1'b0;
      loop_stopped           <= 1'b0;
      loop_level             <= '0;
      loop_level_hot         <= NUM_LEVELS'(1);
      loop_mode              <= MODE_BOUNDARY;
      loop_mode_hot          <= SEQ_MODES'(1 << MODE_BOUNDARY);
      loop_entry_offset      <= '0;
      loop_level_hot_compare <= NUM_LEVELS'(1);
      loop_level_hot_window  <= NUM_LEVELS'(1);
      loop_level_hot_reduce  <= NUM_LEVELS'(1);
      loop_level_hot_prior   <= NUM_LEVELS'(1);
      loop_level_hot_wide    <= NUM_LEVELS'(1);
      loop_level_hot_setup   <= NUM_LEVELS'(1);
      loop_level_hot_count   <= NUM_LEVELS'(1);
      loop_level_hot_start   <= NUM_LEVELS'(1);
      loop_mode_hot_reduce   <= SEQ_MODES'(1 << MODE_BOUNDARY);
      loop_entry_hot_compare <= {NUM_LEVELS{WORD_W'(1)}};
      loop_entry_hot_reduce  <= WORD_W'(1);
      loop_boundary          <= 1'b1;
    end else begin
      loop_armed             <= next_armed;
      loop_stopped           <= next_stopped;
      loop_level             <= next_level;
      loop_level_hot         <= next_level_hot;
      loop_mode              <= next_mode;
      loop_mode_hot          <= SEQ_MODES'(1 << next_mode);
      loop_entry_offset      <= next_entry_offset;
      loop_level_hot_compare <= next_level_hot;
      loop_level_hot_window  <= next_level_hot;
      loop_level_hot_reduce  <= next_level_hot;
      loop_level_hot_prior   <= next_level_hot;
      loop_level_hot_wide    <= next_level_hot;
      loop_level_hot_setup   <= next_level_hot;
      loop_level_hot_count   <= next_level_hot;
      loop_level_hot_start   <= next_level_hot;
      loop_mode_hot_reduce   <= SEQ_MODES'(1 << next_mode);
      loop_entry_hot_compare <= {NUM_LEVELS{WORD_W'(1) << next_entry_offset}};
      loop_entry_hot_reduce  <= WORD_W'(1) << next_entry_offset;
      loop_boundary          <= next_boundary;
    end
  end

  // the stay descriptor is written every cycle and read only after a cycle that stayed
  always_ff @(posedge clk) begin
    loop_window.ok      <= reduce_loop_ok;
    loop_window.target  <= reduce_loop_target;
    loop_window.exact   <= reduce_loop_exact;
    loop_window.limit   <= reduce_loop_limit;
    loop_window.step    <= reduce_loop_step;
    loop_window.carried <= reduce_loop_carried;
    loop_window.last    <= reduce_loop_last;
  end

  // completions of this word for the report stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_top_valid_s15        <= 1'b0;
      loop_top_level_s15        <= '0;
      loop_top_first_s15        <= 1'b0;
      loop_top_first_offset_s15 <= '0;
      loop_top_chain_count_s15  <= '0;
      loop_top_chain_offset_s15 <= '0;
      loop_top_trigger_s15      <= 1'b0;
    end else begin
      loop_top_valid_s15        <= run;
      loop_top_level_s15        <= loop_level;
      loop_top_first_s15        <= done;
      loop_top_first_offset_s15 <= first_offset;
      loop_top_chain_count_s15  <= (done && !is_final) ? chain_count : SEQ_CHAIN_W'(0);
      loop_top_chain_offset_s15 <= chain_offset;
      loop_top_trigger_s15      <= done && (is_final || chain_end == END_TRIGGER);
    end
  end

  assign loop_reduce_level_hot       = loop_level_hot_reduce;
  assign loop_reduce_level_hot_prior = loop_level_hot_prior;
  assign loop_reduce_level_hot_wide  = loop_level_hot_wide;
  assign loop_reduce_level_hot_setup = loop_level_hot_setup;
  assign loop_reduce_level_hot_count = loop_level_hot_count;
  assign loop_reduce_level_hot_start = loop_level_hot_start;
  assign loop_reduce_mode_hot        = loop_mode_hot_reduce;
  assign loop_reduce_entry_offset    = loop_entry_offset;
  assign loop_reduce_boundary        = loop_boundary;
  assign loop_reduce_exact           = window.exact;
  assign loop_reduce_step            = window.step;
  assign loop_reduce_carried         = window.carried;
  assign loop_reduce_fresh_count     = fresh_count;
  assign loop_top_level              = loop_level;
  assign loop_top_armed              = loop_armed;
  assign loop_top_stopped            = loop_armed && loop_stopped;

endmodule
