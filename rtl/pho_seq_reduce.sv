module pho_seq_reduce
  import pho_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W:0]           cfg_reduce_span_over,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_reduce_span_under,
  input  logic [NUM_LEVELS-1:0][7:0]                    cfg_reduce_span_low,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W:0]           cfg_reduce_max_over,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_reduce_max_under,
  input  logic [NUM_LEVELS-1:0][7:0]                    cfg_reduce_max_low,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_loop_span,
  input  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0]         cfg_loop_max,
  input  logic [NUM_LEVELS-1:0][COUNTER_W-1:0]          cfg_loop_count,
  input  logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0]          cfg_loop_timeout,
  input  logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0]        top_reduce_base_s9,
  input  logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0]        top_reduce_base_s10,
  input  logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0]        top_reduce_base_s11,
  input  logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0]        top_reduce_base_s12,
  input  logic [NUM_LEVELS-1:0][GROUP_IDX_W-1:0]        top_reduce_group_s12,
  input  logic [NUM_LEVELS-1:0]                         top_reduce_ahead_valid_s13,
  input  logic [NUM_LEVELS-1:0]                         top_reduce_back_valid_s15,
  input  logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_reduce_prefix_s13,
  input  logic [2:0]                                    loop_reduce_mode_hot,
  input  logic [OFFSET_W-1:0]                           loop_reduce_entry_offset,
  input  logic                                          loop_reduce_boundary,
  input  logic                                          loop_reduce_exact,
  input  logic [OFFSET_W:0]                             loop_reduce_step,
  input  logic [10:0]                                   loop_reduce_carried,
  input  logic [OFFSET_W:0]                             loop_reduce_fresh_count,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot_prior,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot_wide,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot_setup,
  input  logic [NUM_LEVELS-1:0]                         loop_reduce_level_hot_count,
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
  localparam int unsigned LEFT_W = 8;
  localparam int unsigned DIFF_W = DISTANCE_W + 3;
  localparam int unsigned HALF_W = TIMESTAMP_W / 2;
  localparam int unsigned PART_W = TIMESTAMP_W / 3;
  localparam int unsigned NEAR_W = DISTANCE_W + 1;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);
  localparam logic [COUNTER_W-1:0] EXACT_LIMIT = COUNTER_W'(1 << (TARGET_W - 1));

  // A setting minus a distance, saturated to -64..63. That range still decides every window once
  // an entry offset of up to 31 is added.
  function automatic logic signed [LEFT_W-1:0] left_of(logic [DISTANCE_W-1:0] setting,
                                                       logic [TIMESTAMP_W-1:0] distance);
    logic signed [DIFF_W-1:0] difference;
    if (distance[TIMESTAMP_W-1:DISTANCE_W+1] != '0) return -LEFT_W'(signed'(64));
    difference = $signed(DIFF_W'(setting)) - $signed(DIFF_W'(distance[DISTANCE_W:0]));
    if (difference < -DIFF_W'(signed'(64))) return -LEFT_W'(signed'(64));
    if (difference > DIFF_W'(signed'(63))) return LEFT_W'(signed'(63));
    return LEFT_W'(difference);
  endfunction

  function automatic logic [COUNT_W-1:0] open_of(logic signed [LEFT_W-1:0] left, logic word_valid);
    if (left <= 0) return '0;
    if (!word_valid || left >= LEFT_W'(signed'(WORD_W))) return FULL;
    return COUNT_W'(left);
  endfunction

  function automatic logic [COUNT_W-1:0] limit_of(logic signed [LEFT_W-1:0] left, logic word_valid);
    if (left < 0) return '0;
    if (!word_valid || left >= LEFT_W'(signed'(WORD_W - 1))) return FULL;
    return COUNT_W'(left) + COUNT_W'(1);
  endfunction

  // The position differences around the loop's word are taken in three parts, the borrows are joined a
  // stage later, and the narrow forms of the distances follow in a third stage.
  localparam int unsigned KINDS = 5;
  localparam int unsigned STEP = 0;
  localparam int unsigned BOUND_AHEAD = 1;
  localparam int unsigned FRESH_AHEAD = 2;
  localparam int unsigned BOUND_LATER = 3;
  localparam int unsigned FRESH_LATER = 4;

  logic [KINDS-1:0][NUM_GROUPS-1:0][PART_W:0]   low_s12;
  logic [KINDS-1:0][NUM_GROUPS-1:0][PART_W:0]   middle_s12;
  logic [KINDS-1:0][NUM_GROUPS-1:0][PART_W-1:0] high_s12;
  logic [KINDS-1:0][NUM_GROUPS-1:0][TIMESTAMP_W-1:0] difference_s13;
  logic [KINDS-1:0][NUM_LEVELS-1:0][NUM_GROUPS-1:0]  group_hot_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_s12    <= '0;
      middle_s12 <= '0;
      high_s12   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [KINDS-1:0][TIMESTAMP_W-1:0] minuend;
        logic [KINDS-1:0][TIMESTAMP_W-1:0] subtrahend;
        minuend[STEP] = top_reduce_base_s9[g];
        subtrahend[STEP] = top_reduce_base_s10[g];
        minuend[BOUND_AHEAD] = top_reduce_base_s10[g];
        subtrahend[BOUND_AHEAD] = top_reduce_base_s11[g];
        minuend[FRESH_AHEAD] = top_reduce_base_s10[g];
        subtrahend[FRESH_AHEAD] = top_reduce_base_s12[g];
        minuend[BOUND_LATER] = top_reduce_base_s9[g];
        subtrahend[BOUND_LATER] = top_reduce_base_s11[g];
        minuend[FRESH_LATER] = top_reduce_base_s9[g];
        subtrahend[FRESH_LATER] = top_reduce_base_s12[g];
        for (int kind = 0; kind < KINDS; kind++) begin
          low_s12[kind][g]    <= {1'b0, minuend[kind][PART_W-1:0]} - {1'b0, subtrahend[kind][PART_W-1:0]};
          middle_s12[kind][g] <= {1'b0, minuend[kind][2*PART_W-1:PART_W]} -
                                 {1'b0, subtrahend[kind][2*PART_W-1:PART_W]};
          high_s12[kind][g]   <= minuend[kind][TIMESTAMP_W-1:2*PART_W] - subtrahend[kind][TIMESTAMP_W-1:2*PART_W];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_s13 <= '0;
      group_hot_s13  <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          logic [PART_W:0] middle;
          middle = middle_s12[kind][g] - (PART_W + 1)'(low_s12[kind][g][PART_W]);
          difference_s13[kind][g] <= {high_s12[kind][g] - PART_W'(middle[PART_W]),
                                      middle[PART_W-1:0], low_s12[kind][g][PART_W-1:0]};
        end
        for (int level = 0; level < NUM_LEVELS; level++) begin
          group_hot_s13[kind][level] <= NUM_GROUPS'(1) << top_reduce_group_s12[level];
        end
      end
    end
  end

  // a distance against thresholds that the setup copy prepared, compared in halves
  function automatic logic at_least(logic [NEAR_W-1:0] value, logic [NEAR_W-1:0] bound);
    logic [NEAR_W-HALF_W-1:0] value_high;
    logic [NEAR_W-HALF_W-1:0] bound_high;
    value_high = value[NEAR_W-1:HALF_W];
    bound_high = bound[NEAR_W-1:HALF_W];
    return value_high > bound_high || (value_high == bound_high && value[HALF_W-1:0] >= bound[HALF_W-1:0]);
  endfunction

  function automatic logic signed [LEFT_W-1:0] near_left_of(logic [NEAR_W-1:0] over, logic [DISTANCE_W-1:0] under,
                                                            logic [7:0] low, logic [TIMESTAMP_W-1:0] distance);
    if (distance[TIMESTAMP_W-1:NEAR_W] != '0 || at_least(distance[NEAR_W-1:0], over)) return -LEFT_W'(signed'(64));
    if (!at_least(distance[NEAR_W-1:0], NEAR_W'(under))) return LEFT_W'(signed'(63));
    return low - distance[7:0];
  endfunction

  // distances of every level one word ahead of the loop, on the setup of the loop's word
  logic [NUM_LEVELS-1:0][TIMESTAMP_W-1:0]   step_s14;
  logic [NUM_LEVELS-1:0][TIMESTAMP_W-1:0]   bound_distance_s14;
  logic [NUM_LEVELS-1:0][TIMESTAMP_W-1:0]   fresh_distance_s14;
  logic [NUM_LEVELS-1:0][LEFT_W-1:0]        bound_max_left_s14;
  logic [NUM_LEVELS-1:0][LEFT_W-1:0]        fresh_span_left_s14;
  logic [NUM_LEVELS-1:0][LEFT_W-1:0]        fresh_max_left_s14;
  logic [NUM_LEVELS-1:0][OFFSET_W:0]        fresh_low_s14;
  logic [NUM_LEVELS-1:0]                    fresh_near_zero_s14;
  logic [NUM_LEVELS-1:0]                    fresh_near_wrap_s14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s14            <= '0;
      bound_distance_s14  <= '0;
      fresh_distance_s14  <= '0;
      bound_max_left_s14  <= '0;
      fresh_span_left_s14 <= '0;
      fresh_max_left_s14  <= '0;
      fresh_low_s14       <= '0;
      fresh_near_zero_s14 <= '0;
      fresh_near_wrap_s14 <= '0;
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        logic [KINDS-1:0][TIMESTAMP_W-1:0] distance;
        distance = '0;
        for (int kind = 0; kind < KINDS; kind++) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if (group_hot_s13[kind][level][g]) distance[kind] = distance[kind] | difference_s13[kind][g];
          end
        end
        step_s14[level]            <= distance[STEP];
        bound_distance_s14[level]  <= distance[BOUND_LATER];
        fresh_distance_s14[level]  <= distance[FRESH_LATER];
        bound_max_left_s14[level]  <= near_left_of(cfg_reduce_max_over[level], cfg_reduce_max_under[level],
                                                   cfg_reduce_max_low[level], distance[BOUND_AHEAD]);
        fresh_span_left_s14[level] <= near_left_of(cfg_reduce_span_over[level], cfg_reduce_span_under[level],
                                                   cfg_reduce_span_low[level], distance[FRESH_AHEAD]);
        fresh_max_left_s14[level]  <= near_left_of(cfg_reduce_max_over[level], cfg_reduce_max_under[level],
                                                   cfg_reduce_max_low[level], distance[FRESH_AHEAD]);
        fresh_low_s14[level]       <= distance[FRESH_AHEAD][OFFSET_W:0];
        fresh_near_zero_s14[level] <= distance[FRESH_AHEAD][TIMESTAMP_W-1:OFFSET_W+1] == '0;
        fresh_near_wrap_s14[level] <= &distance[FRESH_AHEAD][TIMESTAMP_W-1:OFFSET_W+1];
      end
    end
  end

  // Distance state of a level that stays, written every cycle and read only after a cycle in which
  // the level stayed. It holds the distance of the next word and its narrow forms.
  logic [TIMESTAMP_W-1:0]   reduce_distance;
  logic signed [LEFT_W-1:0] reduce_span_left;
  logic signed [LEFT_W-1:0] reduce_max_left;
  logic                     reduce_wrap;
  logic [COUNT_W-1:0]       reduce_wrap_at;
  logic [COUNTER_W-1:0]     reduce_remaining;
  logic [TIMEOUT_W-1:0]     reduce_cycles_left;

  logic [TIMESTAMP_W-1:0]   distance;
  logic [COUNTER_W-1:0]     remaining;
  logic [TIMEOUT_W-1:0]     cycles_left;
  logic [DISTANCE_W-1:0]    span;
  logic [DISTANCE_W-1:0]    max;
  logic [COUNTER_W-1:0]     count;
  logic                     span_wide;
  logic [OFFSET_W:0]        span_low;
  logic                     timeout_two;
  logic                     timeout_three;
  logic                     max_zero;
  logic                     ahead_valid;
  logic                     back_valid;
  logic [TIMESTAMP_W-1:0]   step;
  logic [TIMESTAMP_W-1:0]   bound_distance;
  logic [TIMESTAMP_W-1:0]   fresh_distance;
  logic signed [LEFT_W-1:0] bound_max_left;
  logic signed [LEFT_W-1:0] fresh_span_left;
  logic signed [LEFT_W-1:0] fresh_max_left;
  logic [OFFSET_W:0]        fresh_low;
  logic                     fresh_near_zero;
  logic                     fresh_near_wrap;
  logic [WORD_W-1:0][OFFSET_W:0] prior_next;
  logic [TARGET_W-1:0]      carried;
  logic [WORD_W:0][TARGET_W-1:0] candidate;
  logic [WORD_W:0]          candidate_small;
  logic [WORD_W:0][TARGET_W-1:0] candidate_carried;
  logic [WORD_W:0][COUNT_W-1:0]  open_step;
  logic [COUNT_W-1:0]       open_offset;
  logic [WORD_W:0][COUNT_W-1:0] prior;
  logic                     reload;

  // setup and distances of the current level, each group of loads on its own copy of the level
  always_comb begin
    span_wide = 1'b0;
    span_low = '0;
    timeout_two = 1'b0;
    timeout_three = 1'b0;
    max_zero = 1'b0;
    ahead_valid = 1'b0;
    back_valid = 1'b0;
    bound_max_left = '0;
    fresh_span_left = '0;
    fresh_max_left = '0;
    fresh_low = '0;
    fresh_near_zero = 1'b0;
    fresh_near_wrap = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot[level]) begin
        span_wide = span_wide | (cfg_loop_span[level] >= DISTANCE_W'(WORD_W));
        span_low = span_low | cfg_loop_span[level][OFFSET_W:0];
        timeout_two = timeout_two | (cfg_loop_timeout[level] == TIMEOUT_W'(2));
        timeout_three = timeout_three | (cfg_loop_timeout[level] == TIMEOUT_W'(3));
        max_zero = max_zero | (cfg_loop_max[level] == '0);
        ahead_valid = ahead_valid | top_reduce_ahead_valid_s13[level];
        back_valid = back_valid | top_reduce_back_valid_s15[level];
        bound_max_left = bound_max_left | bound_max_left_s14[level];
        fresh_span_left = fresh_span_left | fresh_span_left_s14[level];
        fresh_max_left = fresh_max_left | fresh_max_left_s14[level];
        fresh_low = fresh_low | fresh_low_s14[level];
        fresh_near_zero = fresh_near_zero | fresh_near_zero_s14[level];
        fresh_near_wrap = fresh_near_wrap | fresh_near_wrap_s14[level];
      end
    end
  end

  always_comb begin
    prior_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_prior[level]) prior_next = prior_next | top_reduce_prefix_s13[level];
    end
  end

  always_comb begin
    step = '0;
    bound_distance = '0;
    fresh_distance = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_wide[level]) begin
        step = step | step_s14[level];
        bound_distance = bound_distance | bound_distance_s14[level];
        fresh_distance = fresh_distance | fresh_distance_s14[level];
      end
    end
  end

  always_comb begin
    span = '0;
    max = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_setup[level]) begin
        span = span | cfg_loop_span[level];
        max = max | cfg_loop_max[level];
      end
    end
  end

  // the timeout counts of a fresh or boundary entry, decremented ahead of the level choice
  logic [TIMEOUT_W-1:0] fresh_cycles;
  logic [TIMEOUT_W-1:0] bound_cycles;

  always_comb begin
    count = '0;
    fresh_cycles = '0;
    bound_cycles = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [TIMEOUT_W-1:0] timeout;
      timeout = cfg_loop_timeout[level];
      if (loop_reduce_level_hot_count[level]) begin
        count = count | cfg_loop_count[level];
        fresh_cycles = fresh_cycles | ((timeout <= TIMEOUT_W'(1)) ? '0 : timeout - TIMEOUT_W'(2));
        bound_cycles = bound_cycles | ((timeout == '0) ? '0 : timeout - TIMEOUT_W'(1));
      end
    end
  end

  // the window of the next word for each way of entry, chosen by the mode only at the end
  always_comb begin
    logic [OFFSET_W-1:0]         offset;
    logic signed [LEFT_W-1:0]    low_difference;
    logic                        under;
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

    offset = back_valid ? loop_reduce_entry_offset : '0;

    // level that stays: distance prepared in the previous cycle
    mode_open[MODE_PERSIST] = open_of(reduce_span_left, ahead_valid);
    mode_limit[MODE_PERSIST] = limit_of(reduce_max_left, ahead_valid);
    mode_wrap[MODE_PERSIST] = reduce_wrap && ahead_valid;
    mode_wrap_at[MODE_PERSIST] = reduce_wrap_at;

    // Fresh entry in the previous word: the entry offset shortens the distance. An offset beyond
    // a distance below 32 steps back, a huge distance modulo 2^48.
    low_difference = $signed(LEFT_W'(fresh_low)) - $signed(LEFT_W'(offset));
    under = fresh_near_zero && low_difference < 0;
    if (under) begin
      mode_open[MODE_FRESH] = '0;
      mode_limit[MODE_FRESH] = '0;
    end else if (back_valid) begin
      mode_open[MODE_FRESH] = open_of(fresh_span_left + LEFT_W'(loop_reduce_entry_offset), ahead_valid);
      mode_limit[MODE_FRESH] = limit_of(fresh_max_left + LEFT_W'(loop_reduce_entry_offset), ahead_valid);
    end else begin
      mode_open[MODE_FRESH] = open_of(fresh_span_left, ahead_valid);
      mode_limit[MODE_FRESH] = limit_of(fresh_max_left, ahead_valid);
    end
    mode_wrap[MODE_FRESH] = (under || (fresh_near_wrap && low_difference > LEFT_W'(signed'(WORD_W)))) &&
                            ahead_valid;
    mode_wrap_at[MODE_FRESH] = FULL - COUNT_W'(low_difference[OFFSET_W-1:0]);

    // boundary entry of this word
    mode_open[MODE_BOUNDARY] = '0;
    mode_limit[MODE_BOUNDARY] = limit_of(bound_max_left, ahead_valid);
    mode_wrap[MODE_BOUNDARY] = 1'b0;
    mode_wrap_at[MODE_BOUNDARY] = '0;

    open_offset = '0;
    reduce_loop_limit = '0;
    if (loop_reduce_mode_hot[MODE_PERSIST] && !loop_reduce_boundary) open_offset = mode_open[MODE_PERSIST];
    if (loop_reduce_mode_hot[MODE_FRESH]) open_offset = mode_open[MODE_FRESH];
    for (int mode = 0; mode < 3; mode++) begin
      if (loop_reduce_mode_hot[mode]) reduce_loop_limit = reduce_loop_limit | mode_limit[mode];
    end
    if (max_zero) reduce_loop_limit = FULL;

    // wide state for the next word
    distance = '0;
    remaining = '0;
    cycles_left = '0;
    if (loop_reduce_mode_hot[MODE_PERSIST]) begin
      distance = reduce_distance + step;
      remaining = reduce_remaining;
      cycles_left = (reduce_cycles_left == '0) ? '0 : reduce_cycles_left - TIMEOUT_W'(1);
    end
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      distance = fresh_distance - TIMESTAMP_W'(offset);
      remaining = count - COUNTER_W'(loop_reduce_fresh_count);
      cycles_left = fresh_cycles;
    end
    if (loop_reduce_mode_hot[MODE_BOUNDARY]) begin
      distance = bound_distance;
      remaining = count;
      cycles_left = bound_cycles;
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
    wrap = wrap && !boundary_kind && max_zero;
    if (span_wide || wrap_at + span_low > COUNT_W'(WORD_W)) begin
      wrap_open = COUNT_W'(WORD_W);
    end else begin
      wrap_open = wrap_at + span_low;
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
                       (loop_reduce_mode_hot[MODE_FRESH] && timeout_three) ||
                       (loop_reduce_mode_hot[MODE_BOUNDARY] && timeout_two);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_distance    <= '0;
      reduce_span_left   <= '0;
      reduce_max_left    <= '0;
      reduce_wrap        <= 1'b0;
      reduce_wrap_at     <= '0;
      reduce_remaining   <= '0;
      reduce_cycles_left <= '0;
    end else begin
      reduce_distance    <= distance;
      reduce_span_left   <= left_of(span, distance);
      reduce_max_left    <= left_of(max, distance);
      reduce_wrap        <= (&distance[TIMESTAMP_W-1:OFFSET_W]) && distance[OFFSET_W-1:0] != '0;
      reduce_wrap_at     <= FULL - COUNT_W'(distance[OFFSET_W-1:0]);
      reduce_remaining   <= remaining - COUNTER_W'(loop_reduce_step);
      reduce_cycles_left <= cycles_left;
    end
  end

endmodule
