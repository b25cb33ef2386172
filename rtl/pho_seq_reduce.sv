module pho_seq_reduce
  import pho_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_loop_span,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_loop_max,
  input  logic [NUM_LEVELS-1:0][COUNTER_W-1:0]          cfg_loop_count,
  input  logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0]          cfg_loop_timeout,
  input  pho_group_position_t [NUM_LEVELS-1:0]          top_reduce_position_s13,
  input  pho_group_position_t [NUM_LEVELS-1:0]          top_reduce_position_s14,
  input  pho_group_position_t [NUM_LEVELS-1:0]          top_reduce_position_s15,
  input  logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_reduce_prefix_s13,
  input  logic [2:0]                                    loop_reduce_mode_hot,
  input  logic [OFFSET_W-1:0]                           loop_reduce_entry_offset,
  input  logic                                          loop_reduce_boundary,
  input  logic                                          loop_reduce_exact,
  input  logic [OFFSET_W:0]                             loop_reduce_step,
  input  logic [10:0]                                   loop_reduce_carried,
  input  logic [OFFSET_W:0]                             loop_reduce_fresh_count,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot,
  output logic                                          reduce_loop_ok,
  output logic [10:0]                                   reduce_loop_target,
  output logic                                          reduce_loop_exact,
  output logic [OFFSET_W:0]                             reduce_loop_limit,
  output logic [OFFSET_W:0]                             reduce_loop_step,
  output logic [10:0]                                   reduce_loop_carried,
  output logic                                          reduce_loop_last
);

  localparam logic [1:0] MODE_PERSIST = 2'd0;
  localparam logic [1:0] MODE_FRESH = 2'd1;
  localparam logic [1:0] MODE_BOUNDARY = 2'd2;

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned TARGET_W = 11;
  localparam int unsigned WIDE_W = TIMESTAMP_W + 2;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);
  localparam logic [COUNTER_W-1:0] EXACT_LIMIT = COUNTER_W'(1 << (TARGET_W - 1));

  // wide state of a level that stays for more than one word, written every cycle and read only
  // after a cycle in which the level stayed
  logic [TIMESTAMP_W-1:0] reduce_entry_ui;
  logic [COUNTER_W-1:0]   reduce_remaining;
  logic [TIMEOUT_W-1:0]   reduce_cycles_left;

  logic [TIMESTAMP_W-1:0] entry_ui;
  logic [COUNTER_W-1:0]   remaining;
  logic [TIMEOUT_W-1:0]   cycles_left;
  logic [TIMEOUT_W-1:0]   timeout;
  logic [DISTANCE_W-1:0]  span;
  logic [DISTANCE_W-1:0]  max;
  logic [COUNTER_W-1:0]   count;
  pho_group_position_t    back;
  logic [TIMESTAMP_W-1:0] here_ui;
  pho_group_position_t    ahead;
  logic [WORD_W-1:0][OFFSET_W:0] prior_next;
  logic                   word_valid_next;
  logic [TARGET_W-1:0]    carried;
  logic [WORD_W:0][TARGET_W-1:0] candidate;
  logic [WORD_W:0]        candidate_small;
  logic [WORD_W:0][TARGET_W-1:0] candidate_carried;
  logic [WORD_W:0][COUNT_W-1:0]  open_step;
  logic [COUNT_W-1:0]     open_offset;
  logic [WORD_W:0][COUNT_W-1:0] prior;
  logic                   reload;

  // setup and positions of the current level
  always_comb begin
    span = '0;
    max = '0;
    count = '0;
    timeout = '0;
    back = '0;
    here_ui = '0;
    ahead = '0;
    prior_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot[level]) begin
        span = span | cfg_loop_span[level];
        max = max | cfg_loop_max[level];
        count = count | cfg_loop_count[level];
        timeout = timeout | cfg_loop_timeout[level];
        back = back | top_reduce_position_s15[level];
        here_ui = here_ui | top_reduce_position_s14[level].base_ui;
        ahead = ahead | top_reduce_position_s13[level];
        prior_next = prior_next | top_reduce_prefix_s13[level];
      end
    end
  end

  // the window of the next word for each way of entry, chosen by the mode only at the end
  function automatic logic [COUNT_W-1:0] open_of(logic signed [WIDE_W-1:0] left, logic word_valid);
    if (left <= 0) return '0;
    if (!word_valid || left >= WIDE_W'(signed'(WORD_W))) return FULL;
    return COUNT_W'(left);
  endfunction

  function automatic logic [COUNT_W-1:0] limit_of(logic signed [WIDE_W-1:0] left, logic word_valid);
    if (left < 0) return '0;
    if (!word_valid || left >= WIDE_W'(signed'(WORD_W - 1))) return FULL;
    return COUNT_W'(left) + COUNT_W'(1);
  endfunction

  always_comb begin
    logic [2:0][TIMESTAMP_W-1:0] base;
    logic [2:0][OFFSET_W-1:0]    offset;
    logic [2:0][COUNT_W-1:0]     mode_open;
    logic [2:0][COUNT_W-1:0]     mode_limit;
    logic [2:0]                  mode_wrap;
    logic [2:0][COUNT_W-1:0]     mode_wrap_at;
    logic                        boundary_kind;
    logic                        wrap;
    logic [COUNT_W-1:0]          wrap_at;
    logic [COUNT_W-1:0]          wrap_open;
    logic [COUNT_W-1:0]          first_count;
    logic [COUNT_W-1:0]          gap_count;
    logic [TARGET_W-1:0]         wrap_target;

    word_valid_next = ahead.word_valid;
    base[MODE_PERSIST] = reduce_entry_ui;
    base[MODE_FRESH] = back.base_ui;
    base[MODE_BOUNDARY] = here_ui;
    offset = '0;
    offset[MODE_FRESH] = back.word_valid ? loop_reduce_entry_offset : '0;

    // Each sum runs over all its terms to keep one carry chain, and the multiple of 2^48 that the
    // modulo distance drops is put back at the top afterwards.
    for (int mode = 0; mode < 3; mode++) begin
      logic [WIDE_W-1:0]        distance;
      logic signed [WIDE_W-1:0] wrap_back;
      logic signed [WIDE_W-1:0] span_left;
      logic signed [WIDE_W-1:0] max_left;
      distance = WIDE_W'(ahead.base_ui) - WIDE_W'(base[mode]) - WIDE_W'(offset[mode]);
      wrap_back = $signed({distance[WIDE_W-1:TIMESTAMP_W], {TIMESTAMP_W{1'b0}}});
      span_left = $signed(WIDE_W'(span) + WIDE_W'(base[mode]) + WIDE_W'(offset[mode]) - WIDE_W'(ahead.base_ui)) +
                  wrap_back;
      max_left = $signed(WIDE_W'(max) + WIDE_W'(base[mode]) + WIDE_W'(offset[mode]) - WIDE_W'(ahead.base_ui)) +
                 wrap_back;
      mode_open[mode] = open_of(span_left, word_valid_next);
      mode_limit[mode] = limit_of(max_left, word_valid_next);
      mode_wrap[mode] = (&distance[TIMESTAMP_W-1:OFFSET_W]) && distance[OFFSET_W-1:0] != '0 && word_valid_next;
      mode_wrap_at[mode] = COUNT_W'(WORD_W) - COUNT_W'(distance[OFFSET_W-1:0]);
    end

    open_offset = '0;
    reduce_loop_limit = '0;
    if (loop_reduce_mode_hot[MODE_PERSIST] && !loop_reduce_boundary) open_offset = mode_open[MODE_PERSIST];
    if (loop_reduce_mode_hot[MODE_FRESH]) open_offset = mode_open[MODE_FRESH];
    for (int mode = 0; mode < 3; mode++) begin
      if (loop_reduce_mode_hot[mode]) reduce_loop_limit = reduce_loop_limit | mode_limit[mode];
    end
    if (max == '0) reduce_loop_limit = FULL;

    // wide state for the next word
    entry_ui = '0;
    remaining = '0;
    cycles_left = '0;
    if (loop_reduce_mode_hot[MODE_PERSIST]) begin
      entry_ui = reduce_entry_ui;
      remaining = reduce_remaining;
      cycles_left = reduce_cycles_left;
    end
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      entry_ui = back.base_ui + TIMESTAMP_W'(offset[MODE_FRESH]);
      remaining = count - COUNTER_W'(loop_reduce_fresh_count);
      cycles_left = (timeout == '0) ? '0 : timeout - TIMEOUT_W'(1);
    end
    if (loop_reduce_mode_hot[MODE_BOUNDARY]) begin
      entry_ui = here_ui;
      remaining = count;
      cycles_left = timeout;
    end

    // A count too large for the narrow form is loaded from the wide register once it gets small.
    prior[0] = '0;
    for (int place = 1; place <= WORD_W; place++) begin
      prior[place] = prior_next[place-1];
    end
    reload = !loop_reduce_exact && loop_reduce_mode_hot[MODE_PERSIST] && reduce_remaining < EXACT_LIMIT;
    if (loop_reduce_exact) begin
      carried = loop_reduce_carried;
    end else begin
      carried = TARGET_W'(reduce_remaining) - TARGET_W'(loop_reduce_step);
    end

    // count target for every opening offset, picked once the offset is known
    for (int open = 0; open <= WORD_W; open++) begin
      open_step[open] = prior[WORD_W] - prior[open];
    end
    for (int open = 0; open <= WORD_W; open++) begin
      candidate[open] = carried + TARGET_W'(prior[open]);
      candidate_small[open] = candidate[open] < TARGET_W'(1 << COUNT_W);
      candidate_carried[open] = carried - TARGET_W'(open_step[open]);
    end
    reduce_loop_exact = loop_reduce_exact || reload;

    // A distance that steps back wraps to zero within the next word. The occurrences before the
    // wrap count and the minimum applies again after it. This matters only without a maximum,
    // because a set maximum has already passed at offset 0.
    boundary_kind = loop_reduce_mode_hot[MODE_BOUNDARY] || (loop_reduce_mode_hot[MODE_PERSIST] && loop_reduce_boundary);
    wrap = 1'b0;
    wrap_at = '0;
    for (int mode = 0; mode < 3; mode++) begin
      if (loop_reduce_mode_hot[mode]) begin
        wrap = wrap | mode_wrap[mode];
        wrap_at = wrap_at | mode_wrap_at[mode];
      end
    end
    wrap = wrap && !boundary_kind && max == '0;
    if (span >= DISTANCE_W'(WORD_W) || wrap_at + COUNT_W'(span) > COUNT_W'(WORD_W)) begin
      wrap_open = COUNT_W'(WORD_W);
    end else begin
      wrap_open = wrap_at + COUNT_W'(span);
    end
    first_count = wrap_at[OFFSET_W] ? prior[WORD_W] : prior[wrap_at[OFFSET_W-1:0]];
    gap_count = (wrap_open[OFFSET_W] ? prior[WORD_W] : prior[wrap_open[OFFSET_W-1:0]]) - first_count;
    wrap_target = (carried <= TARGET_W'(first_count)) ? carried : carried + TARGET_W'(gap_count);

    if (wrap) begin
      reduce_loop_target = wrap_target;
      reduce_loop_ok = reduce_loop_exact && wrap_target < TARGET_W'(1 << COUNT_W);
      reduce_loop_step = prior[WORD_W] - gap_count;
      reduce_loop_carried = carried + TARGET_W'(gap_count) - TARGET_W'(prior[WORD_W]);
    end else begin
      reduce_loop_target = open_offset[OFFSET_W] ? candidate[WORD_W] : candidate[open_offset[OFFSET_W-1:0]];
      reduce_loop_ok = reduce_loop_exact &&
                       (open_offset[OFFSET_W] ? candidate_small[WORD_W] : candidate_small[{1'b0, open_offset[OFFSET_W-1:0]}]);
      reduce_loop_step = prior[WORD_W] - (open_offset[OFFSET_W] ? prior[WORD_W] : prior[open_offset[OFFSET_W-1:0]]);
      reduce_loop_carried = open_offset[OFFSET_W] ? candidate_carried[WORD_W] :
                                                    candidate_carried[open_offset[OFFSET_W-1:0]];
    end
    reduce_loop_last = (loop_reduce_mode_hot[MODE_PERSIST] && reduce_cycles_left == TIMEOUT_W'(2)) ||
                       (loop_reduce_mode_hot[MODE_FRESH] && timeout == TIMEOUT_W'(3)) ||
                       (loop_reduce_mode_hot[MODE_BOUNDARY] && timeout == TIMEOUT_W'(2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_entry_ui    <= '0;
      reduce_remaining   <= '0;
      reduce_cycles_left <= '0;
    end else begin
      reduce_entry_ui    <= entry_ui;
      reduce_remaining   <= remaining - COUNTER_W'(loop_reduce_step);
      reduce_cycles_left <= (cycles_left == '0) ? '0 : cycles_left - TIMEOUT_W'(1);
    end
  end

endmodule
