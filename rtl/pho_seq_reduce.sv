module pho_seq_reduce
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LEVELS-1:0][OFFSET_W:0] cfg_loop_span_low,
    input logic [NUM_LEVELS-1:0] cfg_loop_span_wide,
    input logic [NUM_LEVELS-1:0] cfg_loop_max_zero,
    input logic [NUM_LEVELS-1:0][COUNTER_W-1:0] cfg_loop_count,
    input logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0] cfg_loop_timeout,
    input logic [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] cfg_reduce_span_low,
    input logic [NUM_LEVELS-1:0] cfg_reduce_span_wide,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_reduce_prefix_s12,
    input logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_reduce_ahead_start_s13,
    input logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_reduce_start_s12,
    input logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_reduce_back_start_s15,
    input logic [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_span_left_s14,
    input logic [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_max_left_s14,
    input logic [NUM_LEVELS-1:0][2:0][OFFSET_W+1:0] distance_reduce_held_low_s14,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_reduce_prefix_s13,
    input pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_ahead_s14,
    input pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_later_s14,
    input pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_latest_s14,
    input logic [SEQ_LEFT_W-1:0] distance_reduce_stay_span_left,
    input logic [SEQ_LEFT_W-1:0] distance_reduce_stay_max_left,
    input logic [OFFSET_W:0] distance_reduce_stay_wrap_at,
    input logic distance_reduce_stay_wrap,
    input logic [SEQ_MODES-1:0] loop_reduce_mode_hot,
    input logic [OFFSET_W-1:0] loop_reduce_entry_offset,
    input logic loop_reduce_boundary,
    input logic loop_reduce_exact,
    input logic [OFFSET_W:0] loop_reduce_step,
    input logic [SEQ_TARGET_W-1:0] loop_reduce_carried,
    input logic [OFFSET_W:0] loop_reduce_fresh_count,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_prior,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_wide,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_count,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_start,
    output logic reduce_loop_ok,
    output logic [SEQ_TARGET_W-1:0] reduce_loop_target,
    output logic reduce_loop_exact,
    output logic [OFFSET_W:0] reduce_loop_limit,
    output logic [OFFSET_W:0] reduce_loop_step,
    output logic [SEQ_TARGET_W-1:0] reduce_loop_carried,
    output logic reduce_loop_last
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned REMAINING_HIGH_W = COUNTER_W - SEQ_TARGET_W;
  localparam int unsigned CYCLES_LOW_W = OFFSET_W + 1;
  localparam int unsigned CYCLES_HIGH_W = TIMEOUT_W - CYCLES_LOW_W;
  localparam int unsigned MIDDLE_W = SEQ_TARGET_W - COUNT_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);

  // An 11-bit count plus or less a value below 64. Only the low six bits are added, and their carry
  // selects an upper part incremented or decremented beside them.
  function automatic logic [SEQ_TARGET_W-1:0] more_of(
      logic [SEQ_TARGET_W-1:0] value, logic [MIDDLE_W-1:0] upper_more, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} + {1'b0, amount};
    return {low[COUNT_W] ? upper_more : value[SEQ_TARGET_W-1:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  function automatic logic [SEQ_TARGET_W-1:0] less_of(
      logic [SEQ_TARGET_W-1:0] value, logic [MIDDLE_W-1:0] upper_less, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} - {1'b0, amount};
    return {low[COUNT_W] ? upper_less : value[SEQ_TARGET_W-1:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  // whether an 11-bit count plus a value below 64 stays below 64
  function automatic logic small_of(logic [SEQ_TARGET_W-1:0] value, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} + {1'b0, amount};
    return value[SEQ_TARGET_W-1:COUNT_W] == '0 && !low[COUNT_W];
  endfunction

  // Windows of the next word are given from its start. The prefix counts of that word are read
  // from its start on, so an opening only indexes them, and an end adds the start.
  function automatic logic [COUNT_W-1:0] open_of(logic signed [SEQ_LEFT_W-1:0] left);
    if (left <= 0) return '0;
    if (left >= SEQ_LEFT_W'(signed'(WORD_W))) return FULL;
    return COUNT_W'(left);
  endfunction

  function automatic logic [COUNT_W-1:0] limit_of(logic signed [SEQ_LEFT_W-1:0] left,
                                                  logic [WINDOW_START_W-1:0] start);
    logic signed [SEQ_LEFT_W:0] last;
    last = (SEQ_LEFT_W + 1)'(left) + (SEQ_LEFT_W + 1)'(start);
    if (left < 0) return '0;
    if (last >= (SEQ_LEFT_W + 1)'(signed'(WORD_W - 1))) return FULL;
    return COUNT_W'(last) + COUNT_W'(1);
  endfunction

  // The prior count at the offset where a fresh window opens, equal to prior[open_of(left + entry)].
  // Every offset inside the word is matched against the distance for each entry offset, so the
  // count is not selected behind the adder, which only decides the ends.
  function automatic logic [COUNT_W-1:0] entry_count_of(logic signed [SEQ_LEFT_W-1:0] left,
                                                        logic [OFFSET_W-1:0] entry,
                                                        logic [WORD_W:0][COUNT_W-1:0] prior);
    logic        [    WORD_W-1:0] entry_hot;
    logic signed [SEQ_LEFT_W-1:0] sum;
    logic        [   COUNT_W-1:0] count;
    entry_hot = WORD_W'(1) << entry;
    sum       = left + SEQ_LEFT_W'(entry);
    count     = '0;
    for (int open = 1; open < WORD_W; open++) begin
      logic opens;
      opens = 1'b0;
      for (int start = 0; start < WORD_W; start++) begin
        if (entry_hot[start] && left == SEQ_LEFT_W'(open - start)) opens = 1'b1;
      end
      if (opens) count = count | prior[open];
    end
    if (sum >= SEQ_LEFT_W'(signed'(WORD_W))) count = prior[WORD_W];
    return count;
  endfunction

  // Narrow state of a level that stays, written every cycle and read only after a cycle in which the
  // level stayed: the distance of the next word against the setup, the remaining count and the
  // cycles left. The borrow of a counter's low part selects an upper part decremented a cycle
  // ahead, or the one loaded with the entry in the first word of a stay.
  logic                                           reduce_stayed;
  logic signed [      SEQ_LEFT_W-1:0]             reduce_first_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             reduce_first_max_left;
  logic                                           reduce_first_wrap;
  logic        [         COUNT_W-1:0]             reduce_first_wrap_at;
  logic        [REMAINING_HIGH_W-1:0]             remaining_high_less_ahead;
  logic                                           remaining_high_zero_ahead;
  logic        [   CYCLES_HIGH_W-1:0]             cycles_high_less_ahead;
  logic                                           cycles_high_zero_ahead;
  logic signed [      SEQ_LEFT_W-1:0]             reduce_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             reduce_max_left;
  logic                                           reduce_wrap;
  logic        [         COUNT_W-1:0]             reduce_wrap_at;
  logic        [    SEQ_TARGET_W-1:0]             reduce_remaining_low;
  logic        [REMAINING_HIGH_W-1:0]             reduce_remaining_high;
  logic        [REMAINING_HIGH_W-1:0]             reduce_remaining_high_less;
  logic                                           reduce_remaining_high_zero;
  logic        [    CYCLES_LOW_W-1:0]             reduce_cycles_low;
  logic        [   CYCLES_HIGH_W-1:0]             reduce_cycles_high;
  logic        [   CYCLES_HIGH_W-1:0]             reduce_cycles_high_less;
  logic                                           reduce_cycles_high_zero;

  logic signed [      SEQ_LEFT_W-1:0]             span_left;
  logic signed [      SEQ_LEFT_W-1:0]             max_left;
  logic                                           wrap_next;
  logic        [         COUNT_W-1:0]             wrap_at_next;
  logic signed [      SEQ_LEFT_W-1:0]             first_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             first_max_left;
  logic                                           first_wrap;
  logic        [         COUNT_W-1:0]             first_wrap_at;
  logic        [REMAINING_HIGH_W-1:0]             remaining_high_less_now;
  logic                                           remaining_high_zero_now;
  logic        [   CYCLES_HIGH_W-1:0]             cycles_high_less_now;
  logic                                           cycles_high_zero_now;
  logic        [    SEQ_TARGET_W-1:0]             remaining_low;
  logic        [REMAINING_HIGH_W-1:0]             remaining_high;
  logic        [REMAINING_HIGH_W-1:0]             remaining_high_less;
  logic                                           remaining_high_zero;
  logic        [    CYCLES_LOW_W-1:0]             cycles_low;
  logic        [   CYCLES_HIGH_W-1:0]             cycles_high;
  logic        [   CYCLES_HIGH_W-1:0]             cycles_high_less;
  logic                                           cycles_high_zero;

  logic                                           span_wide;
  logic        [          OFFSET_W:0]             span_low;
  logic                                           timeout_two;
  logic                                           timeout_three;
  logic                                           max_zero;
  logic        [  WINDOW_START_W-1:0]             ahead_start;
  logic signed [      SEQ_LEFT_W-1:0]             held_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             held_max_left;
  logic        [        OFFSET_W+1:0]             held_low;
  logic signed [      SEQ_LEFT_W-1:0]             held_later_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             held_later_max_left;
  logic        [        OFFSET_W+1:0]             held_later_low;
  logic signed [      SEQ_LEFT_W-1:0]             held_latest_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             held_latest_max_left;
  logic        [        OFFSET_W+1:0]             held_latest_low;
  logic                                           ahead_valid;
  logic signed [      SEQ_LEFT_W-1:0]             bound_max_left;
  logic signed [      SEQ_LEFT_W-1:0]             fresh_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             fresh_max_left;
  logic        [          OFFSET_W:0]             fresh_low;
  logic                                           fresh_near_zero;
  logic                                           fresh_near_wrap;
  logic signed [      SEQ_LEFT_W-1:0]             bound_later_max_left;
  logic signed [      SEQ_LEFT_W-1:0]             fresh_later_span_left;
  logic signed [      SEQ_LEFT_W-1:0]             fresh_later_max_left;
  logic        [          OFFSET_W:0]             fresh_later_low;
  logic                                           fresh_later_near_zero;
  logic                                           fresh_later_near_wrap;
  logic        [          WORD_W-1:0][OFFSET_W:0] prior_next;
  logic        [    SEQ_TARGET_W-1:0]             carried;
  localparam int unsigned OPEN_SOURCES = 4;
  logic [OPEN_SOURCES-1:0][COUNT_W-1:0] open_counts;
  logic [OPEN_SOURCES-1:0]              open_hot;
  logic [        WORD_W:0][COUNT_W-1:0] prior;
  logic                                 reload;

  // setup and narrow distances of the current level, each group of loads on its own copy of the level
  always_comb begin
    span_wide       = 1'b0;
    span_low        = '0;
    timeout_two     = 1'b0;
    timeout_three   = 1'b0;
    max_zero        = 1'b0;
    bound_max_left  = '0;
    fresh_span_left = '0;
    fresh_max_left  = '0;
    fresh_low       = '0;
    fresh_near_zero = 1'b0;
    fresh_near_wrap = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot[level]) begin
        span_wide       = span_wide | cfg_loop_span_wide[level];
        span_low        = span_low | cfg_loop_span_low[level];
        timeout_two     = timeout_two | (cfg_loop_timeout[level] == TIMEOUT_W'(2));
        timeout_three   = timeout_three | (cfg_loop_timeout[level] == TIMEOUT_W'(3));
        max_zero        = max_zero | cfg_loop_max_zero[level];
        bound_max_left  = bound_max_left | distance_reduce_ahead_s14[level].bound_max_left;
        fresh_span_left = fresh_span_left | distance_reduce_ahead_s14[level].fresh_span_left;
        fresh_max_left  = fresh_max_left | distance_reduce_ahead_s14[level].fresh_max_left;
        fresh_low       = fresh_low | distance_reduce_ahead_s14[level].fresh_low;
        fresh_near_zero = fresh_near_zero | distance_reduce_ahead_s14[level].fresh_near_zero;
        fresh_near_wrap = fresh_near_wrap | distance_reduce_ahead_s14[level].fresh_near_wrap;
      end
    end
  end

  // starts of the current level and its distances from the start of the entry word, on a copy of
  // the level of their own
  logic above;

  always_comb begin
    ahead_start           = '0;
    ahead_valid           = 1'b0;
    above                 = 1'b0;
    held_span_left        = '0;
    held_max_left         = '0;
    held_low              = '0;
    held_later_span_left  = '0;
    held_later_max_left   = '0;
    held_later_low        = '0;
    held_latest_span_left = '0;
    held_latest_max_left  = '0;
    held_latest_low       = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_start[level]) begin
        ahead_start = ahead_start | top_reduce_ahead_start_s13[level];
        ahead_valid = ahead_valid | (top_reduce_ahead_start_s13[level] != WINDOW_START_W'(WORD_W));
        above = above | ({1'b0, loop_reduce_entry_offset} >= top_reduce_back_start_s15[level]);
        held_span_left = held_span_left | distance_reduce_held_span_left_s14[level][0];
        held_max_left = held_max_left | distance_reduce_held_max_left_s14[level][0];
        held_low = held_low | distance_reduce_held_low_s14[level][0];
        held_later_span_left = held_later_span_left | distance_reduce_held_span_left_s14[level][1];
        held_later_max_left = held_later_max_left | distance_reduce_held_max_left_s14[level][1];
        held_later_low = held_later_low | distance_reduce_held_low_s14[level][1];
        held_latest_span_left = held_latest_span_left | distance_reduce_held_span_left_s14[level][2];
        held_latest_max_left = held_latest_max_left | distance_reduce_held_max_left_s14[level][2];
        held_latest_low = held_latest_low | distance_reduce_held_low_s14[level][2];
      end
    end
  end

  always_comb begin
    prior_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_prior[level])
        prior_next = prior_next | top_reduce_prefix_s13[level];
    end
  end

  logic signed [SEQ_LEFT_W-1:0] bound_latest_max_left;
  logic signed [SEQ_LEFT_W-1:0] fresh_latest_span_left;
  logic signed [SEQ_LEFT_W-1:0] fresh_latest_max_left;
  logic        [    OFFSET_W:0] fresh_latest_low;
  logic                         fresh_latest_near_zero;
  logic                         fresh_latest_near_wrap;

  always_comb begin
    bound_latest_max_left  = '0;
    fresh_latest_span_left = '0;
    fresh_latest_max_left  = '0;
    fresh_latest_low       = '0;
    fresh_latest_near_zero = 1'b0;
    fresh_latest_near_wrap = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_wide[level]) begin
        bound_latest_max_left = bound_latest_max_left | distance_reduce_latest_s14[level].bound_max_left;
        fresh_latest_span_left = fresh_latest_span_left | distance_reduce_latest_s14[level].fresh_span_left;
        fresh_latest_max_left = fresh_latest_max_left | distance_reduce_latest_s14[level].fresh_max_left;
        fresh_latest_low = fresh_latest_low | distance_reduce_latest_s14[level].fresh_low;
        fresh_latest_near_zero = fresh_latest_near_zero | distance_reduce_latest_s14[level].fresh_near_zero;
        fresh_latest_near_wrap = fresh_latest_near_wrap | distance_reduce_latest_s14[level].fresh_near_wrap;
      end
    end
  end

  always_comb begin
    bound_later_max_left  = '0;
    fresh_later_span_left = '0;
    fresh_later_max_left  = '0;
    fresh_later_low       = '0;
    fresh_later_near_zero = 1'b0;
    fresh_later_near_wrap = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_wide[level]) begin
        bound_later_max_left = bound_later_max_left | distance_reduce_later_s14[level].bound_max_left;
        fresh_later_span_left = fresh_later_span_left | distance_reduce_later_s14[level].fresh_span_left;
        fresh_later_max_left = fresh_later_max_left | distance_reduce_later_s14[level].fresh_max_left;
        fresh_later_low = fresh_later_low | distance_reduce_later_s14[level].fresh_low;
        fresh_later_near_zero = fresh_later_near_zero | distance_reduce_later_s14[level].fresh_near_zero;
        fresh_later_near_wrap = fresh_later_near_wrap | distance_reduce_later_s14[level].fresh_near_wrap;
      end
    end
  end

  // Prior count of every level at the offset where the minimum opens again after a wrap at each
  // offset from the start, taken a stage ahead from the setup copy that loads a cycle before the
  // loop's copy.
  logic [NUM_LEVELS-1:0][    WORD_W:0][COUNT_W-1:0] reopen_s13;
  logic [      WORD_W:0][ COUNT_W-1:0]              reopen;
  logic [NUM_LEVELS-1:0][    WORD_W:0][COUNT_W-1:0] reopen_count;
  logic [NUM_LEVELS-1:0][  WORD_W-1:0][COUNT_W-1:0] reopen_reach;
  logic [NUM_LEVELS-1:0][OFFSET_W+1:0]              reopen_amount;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_reopen
    always_comb begin
      reopen_count[level][0] = '0;
      for (int place = 1; place <= WORD_W; place++) begin
        reopen_count[level][place] = top_reduce_prefix_s12[level][place-1];
      end
      reopen_amount[level] = (OFFSET_W + 2)'(cfg_reduce_span_low[level][OFFSET_W-1:0]) +
                             (OFFSET_W + 2)'(top_reduce_start_s12[level]);
    end

    pho_seq_shift #(
        .AMOUNT_W(OFFSET_W + 2)
    ) u_shift_reopen (
        .shift_table (reopen_count[level]),
        .shift_amount(reopen_amount[level]),
        .shift_result(reopen_reach[level])
    );
  end

  // a span of 32 or more reopens at the end of the word
  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic wide;
      wide = cfg_reduce_span_wide[level] || cfg_reduce_span_low[level][OFFSET_W];
      for (int at = 0; at < WORD_W; at++) begin
        reopen_s13[level][at] <= wide ? reopen_count[level][WORD_W] : reopen_reach[level][at];
      end
      reopen_s13[level][WORD_W] <= reopen_count[level][WORD_W];
    end
  end

  always_comb begin
    reopen = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_wide[level]) reopen = reopen | reopen_s13[level];
    end
  end

  // count and timeout of a fresh or boundary entry, split where the loop selects them
  logic [    SEQ_TARGET_W-1:0] count_low;
  logic [        MIDDLE_W-1:0] count_middle_less;
  logic                        count_middle_zero;
  logic [REMAINING_HIGH_W-1:0] count_high;
  logic [REMAINING_HIGH_W-1:0] count_high_less;
  logic [REMAINING_HIGH_W-1:0] count_high_least;
  logic                        count_high_zero;
  logic                        count_high_one;
  logic [       TIMEOUT_W-1:0] fresh_cycles;
  logic [   CYCLES_HIGH_W-1:0] fresh_cycles_less;
  logic                        fresh_cycles_zero;
  logic [       TIMEOUT_W-1:0] bound_cycles;
  logic [   CYCLES_HIGH_W-1:0] bound_cycles_less;
  logic                        bound_cycles_zero;

  always_comb begin
    count_low         = '0;
    count_middle_less = '0;
    count_middle_zero = 1'b0;
    count_high        = '0;
    count_high_less   = '0;
    count_high_least  = '0;
    count_high_zero   = 1'b0;
    count_high_one    = 1'b0;
    fresh_cycles      = '0;
    fresh_cycles_less = '0;
    fresh_cycles_zero = 1'b0;
    bound_cycles      = '0;
    bound_cycles_less = '0;
    bound_cycles_zero = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [REMAINING_HIGH_W-1:0] high;
      logic [   CYCLES_HIGH_W-1:0] upper;
      logic [   CYCLES_HIGH_W-1:0] upper_less;
      logic [   CYCLES_HIGH_W-1:0] upper_least;
      logic [    CYCLES_LOW_W-1:0] lower;
      logic                        upper_zero;
      logic                        upper_one;
      logic                        fresh_borrow;
      logic                        bound_borrow;
      logic                        fresh_none;
      logic                        bound_none;

      // timeout less two for a fresh entry and less one at a boundary, none left for 0 and 1
      high         = cfg_loop_count[level][COUNTER_W-1:SEQ_TARGET_W];
      upper        = cfg_loop_timeout[level][TIMEOUT_W-1:CYCLES_LOW_W];
      lower        = cfg_loop_timeout[level][CYCLES_LOW_W-1:0];
      upper_less   = upper - CYCLES_HIGH_W'(1);
      upper_least  = upper - CYCLES_HIGH_W'(2);
      upper_zero   = upper == '0;
      upper_one    = upper == CYCLES_HIGH_W'(1);
      fresh_borrow = lower < CYCLES_LOW_W'(2);
      bound_borrow = lower == '0;
      fresh_none   = upper_zero && fresh_borrow;
      bound_none   = upper_zero && bound_borrow;
      if (loop_reduce_level_hot_count[level]) begin
        count_low = count_low | cfg_loop_count[level][SEQ_TARGET_W-1:0];
        count_middle_less = count_middle_less | (cfg_loop_count[level][SEQ_TARGET_W-1:COUNT_W] - MIDDLE_W'(1));
        count_middle_zero = count_middle_zero | (cfg_loop_count[level][SEQ_TARGET_W-1:COUNT_W] == '0);
        count_high = count_high | high;
        count_high_less = count_high_less | (high - REMAINING_HIGH_W'(1));
        count_high_least = count_high_least | (high - REMAINING_HIGH_W'(2));
        count_high_zero = count_high_zero | (high == '0);
        count_high_one = count_high_one | (high == REMAINING_HIGH_W'(1));
        if (!fresh_none) begin
          fresh_cycles = fresh_cycles | {fresh_borrow ? upper_less : upper, lower - CYCLES_LOW_W'(2)};
        end
        fresh_cycles_less = fresh_cycles_less | (fresh_borrow ? upper_least : upper_less);
        fresh_cycles_zero = fresh_cycles_zero | fresh_none | (fresh_borrow ? upper_one : upper_zero);
        if (!bound_none) begin
          bound_cycles = bound_cycles | {bound_borrow ? upper_less : upper, lower - CYCLES_LOW_W'(1)};
        end
        bound_cycles_less = bound_cycles_less | (bound_borrow ? upper_least : upper_less);
        bound_cycles_zero = bound_cycles_zero | bound_none | (bound_borrow ? upper_one : upper_zero);
      end
    end
  end

  // the window of the next word for each way of entry, chosen by the mode only at the end
  always_comb begin
    logic        [     OFFSET_W-1:0]              offset;
    logic signed [   SEQ_LEFT_W-1:0]              entry_difference;
    logic                                         entry_under;
    logic        [      COUNT_W-1:0]              entry_count;
    logic        [      COUNT_W-1:0]              entry_limit;
    logic                                         entry_wrap;
    logic        [      COUNT_W-1:0]              gap_count_open;
    logic        [      COUNT_W-1:0]              gap_limit;
    logic                                         gap_wrap;
    logic signed [   SEQ_LEFT_W-1:0]              later_span_left;
    logic signed [   SEQ_LEFT_W-1:0]              later_max_left;
    logic        [     OFFSET_W+1:0]              later_low;
    logic signed [   SEQ_LEFT_W-1:0]              latest_span_left;
    logic signed [   SEQ_LEFT_W-1:0]              latest_max_left;
    logic        [     OFFSET_W+1:0]              latest_low;
    logic signed [   SEQ_LEFT_W-1:0]              later_difference;
    logic signed [   SEQ_LEFT_W-1:0]              latest_difference;
    logic                                         later_under;
    logic                                         latest_under;
    logic        [      COUNT_W-1:0]              persist_count;
    logic        [    SEQ_MODES-1:0][COUNT_W-1:0] mode_limit;
    logic        [    SEQ_MODES-1:0]              mode_wrap;
    logic        [    SEQ_MODES-1:0][COUNT_W-1:0] mode_wrap_at;
    logic        [         WORD_W:0][COUNT_W-1:0] wrap_gap;
    logic        [         WORD_W:0][COUNT_W-1:0] wrap_rest;
    logic        [      COUNT_W-1:0]              wrap_rest_count;
    logic                                         boundary_kind;
    logic                                         wrap;
    logic        [      COUNT_W-1:0]              first_count;
    logic        [      COUNT_W-1:0]              gap_count;
    logic        [ SEQ_TARGET_W-1:0]              wrap_target;
    logic        [        COUNT_W:0]              remaining_step_low;
    logic        [     MIDDLE_W-1:0]              remaining_middle_less;
    logic        [ SEQ_TARGET_W-1:0]              remaining_step;
    logic                                         remaining_borrow;
    logic signed [      COUNT_W+1:0]              entry_step_low;
    logic        [ SEQ_TARGET_W-1:0]              entry_step;
    logic                                         entry_borrow;
    logic        [     MIDDLE_W-1:0]              carried_more;
    logic        [     MIDDLE_W-1:0]              carried_less;
    logic                                         carried_within;
    logic        [ CYCLES_LOW_W-1:0]              stay_cycles_low;
    logic        [CYCLES_HIGH_W-1:0]              stay_cycles_high;

    // An entry below the start of its word measures from that start, as at offset 0 of a word
    // whose distances are not reduced by the start.
    offset   = above ? loop_reduce_entry_offset : '0;
    prior[0] = '0;
    for (int place = 1; place <= WORD_W; place++) begin
      prior[place] = prior_next[place-1];
    end

    // level that stays: distance prepared in the previous cycle
    persist_count = prior[open_of(reduce_span_left)];
    mode_limit[MODE_PERSIST] = limit_of(reduce_max_left, ahead_start);
    mode_wrap[MODE_PERSIST] = reduce_wrap && ahead_valid;
    mode_wrap_at[MODE_PERSIST] = reduce_wrap_at;

    // Fresh entry in the previous word: the entry offset shortens the distance. An offset beyond
    // a distance below 32 steps back, a huge distance modulo 2^48.
    entry_difference = $signed(SEQ_LEFT_W'(held_low)) -
        $signed(SEQ_LEFT_W'(loop_reduce_entry_offset));
    entry_under = fresh_near_zero && entry_difference < 0;
    entry_count = entry_under ? '0 :
        entry_count_of(held_span_left, loop_reduce_entry_offset, prior);
    entry_limit = entry_under ? '0 :
        limit_of(held_max_left + SEQ_LEFT_W'(loop_reduce_entry_offset), ahead_start);
    entry_wrap = entry_under || (fresh_near_wrap && entry_difference > SEQ_LEFT_W'(signed'(WORD_W)));

    // Below the start the offset is zero and the distance never steps back. The start of the level
    // picks between both forms at the end, because it arrives late.
    gap_count_open = entry_count_of(fresh_span_left, '0, prior);
    gap_limit = limit_of(fresh_max_left, ahead_start);
    gap_wrap = fresh_near_wrap && fresh_low > FULL;

    mode_limit[MODE_FRESH] = above ? entry_limit : gap_limit;
    mode_wrap[MODE_FRESH] = (above ? entry_wrap : gap_wrap) && ahead_valid;
    mode_wrap_at[MODE_FRESH] = FULL - COUNT_W'(entry_difference[OFFSET_W-1:0]);

    // boundary entry of this word, which opens at offset 0
    mode_limit[MODE_BOUNDARY] = limit_of(bound_max_left, ahead_start);
    mode_wrap[MODE_BOUNDARY] = 1'b0;
    mode_wrap_at[MODE_BOUNDARY] = '0;

    reduce_loop_limit = '0;
    open_counts = {gap_count_open, entry_count, persist_count, COUNT_W'(0)};
    open_hot[1] = loop_reduce_mode_hot[MODE_PERSIST] && !loop_reduce_boundary;
    open_hot[2] = loop_reduce_mode_hot[MODE_FRESH] && above;
    open_hot[3] = loop_reduce_mode_hot[MODE_FRESH] && !above;
    open_hot[0] = !open_hot[1] && !loop_reduce_mode_hot[MODE_FRESH];
    for (int mode = 0; mode < SEQ_MODES; mode++) begin
      if (loop_reduce_mode_hot[mode]) reduce_loop_limit = reduce_loop_limit | mode_limit[mode];
    end
    if (max_zero) reduce_loop_limit = FULL;

    // Narrow distance of the word after next. A boundary entry has no minimum and no wrap, so only
    // its maximum is kept.
    later_span_left  = above ? held_later_span_left : fresh_later_span_left;
    later_max_left   = above ? held_later_max_left : fresh_later_max_left;
    later_low        = above ? held_later_low : (OFFSET_W + 2)'(fresh_later_low);
    later_difference = $signed(SEQ_LEFT_W'(later_low)) - $signed(SEQ_LEFT_W'(offset));
    later_under      = fresh_later_near_zero && later_difference < 0;
    span_left        = '0;
    max_left         = '0;
    wrap_next        = 1'b0;
    wrap_at_next     = '0;
    if (loop_reduce_mode_hot[MODE_PERSIST]) begin
      span_left    = reduce_stayed ? distance_reduce_stay_span_left : reduce_first_span_left;
      max_left     = reduce_stayed ? distance_reduce_stay_max_left : reduce_first_max_left;
      wrap_next    = reduce_stayed ? distance_reduce_stay_wrap : reduce_first_wrap;
      wrap_at_next = reduce_stayed ? distance_reduce_stay_wrap_at : reduce_first_wrap_at;
    end
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      span_left = later_under ? -SEQ_LEFT_W'(signed'(64)) : later_span_left + SEQ_LEFT_W'(offset);
      max_left = later_under ? -SEQ_LEFT_W'(signed'(64)) : later_max_left + SEQ_LEFT_W'(offset);
      wrap_next = later_under || (fresh_later_near_wrap && later_difference > SEQ_LEFT_W'(signed'(WORD_W)));
      wrap_at_next = FULL - COUNT_W'(later_difference[OFFSET_W-1:0]);
    end
    if (loop_reduce_mode_hot[MODE_BOUNDARY]) begin
      max_left = bound_later_max_left;
    end

    // the same two words later, for the first word in which the level stays
    latest_span_left  = above ? held_latest_span_left : fresh_latest_span_left;
    latest_max_left   = above ? held_latest_max_left : fresh_latest_max_left;
    latest_low        = above ? held_latest_low : (OFFSET_W + 2)'(fresh_latest_low);
    latest_difference = $signed(SEQ_LEFT_W'(latest_low)) - $signed(SEQ_LEFT_W'(offset));
    latest_under      = fresh_latest_near_zero && latest_difference < 0;
    first_span_left   = '0;
    first_max_left    = bound_latest_max_left;
    first_wrap        = 1'b0;
    first_wrap_at     = '0;
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      first_span_left = latest_under ? -SEQ_LEFT_W'(signed'(64)) : latest_span_left + SEQ_LEFT_W'(offset);
      first_max_left = latest_under ? -SEQ_LEFT_W'(signed'(64)) : latest_max_left + SEQ_LEFT_W'(offset);
      first_wrap = latest_under || (fresh_latest_near_wrap && latest_difference > SEQ_LEFT_W'(signed'(WORD_W)));
      first_wrap_at = FULL - COUNT_W'(latest_difference[OFFSET_W-1:0]);
    end

    // remaining count of the next word, with the borrow of its low part selecting the upper part
    remaining_step_low = {1'b0, reduce_remaining_low[COUNT_W-1:0]} - {1'b0, loop_reduce_step};
    remaining_middle_less = reduce_remaining_low[SEQ_TARGET_W-1:COUNT_W] - MIDDLE_W'(1);
    remaining_step = {
      remaining_step_low[COUNT_W] ? remaining_middle_less :
                                                    reduce_remaining_low[SEQ_TARGET_W-1:COUNT_W],
      remaining_step_low[COUNT_W-1:0]
    };
    remaining_borrow = remaining_step_low[COUNT_W] && reduce_remaining_low[SEQ_TARGET_W-1:COUNT_W] == '0;
    entry_step_low = $signed({2'b0, count_low[COUNT_W-1:0]}) - $signed({2'b0, loop_reduce_step}) -
        (loop_reduce_mode_hot[MODE_FRESH] ? $signed({2'b0, loop_reduce_fresh_count}) : '0);
    entry_step = {
      entry_step_low < 0 ? count_middle_less : count_low[SEQ_TARGET_W-1:COUNT_W],
      entry_step_low[COUNT_W-1:0]
    };
    entry_borrow = entry_step_low < 0 && count_middle_zero;
    remaining_high_less_now = reduce_stayed ? remaining_high_less_ahead : reduce_remaining_high_less;
    remaining_high_zero_now = reduce_stayed ? remaining_high_zero_ahead : reduce_remaining_high_zero;
    remaining_high_less = entry_borrow ? count_high_least : count_high_less;
    remaining_high_zero = entry_borrow ? count_high_one : count_high_zero;
    if (loop_reduce_mode_hot[MODE_PERSIST]) begin
      remaining_low  = remaining_step;
      remaining_high = remaining_borrow ? remaining_high_less_now : reduce_remaining_high;
    end else begin
      remaining_low  = entry_step;
      remaining_high = entry_borrow ? count_high_less : count_high;
    end

    // cycles left, which stop at zero
    cycles_high_less_now = reduce_stayed ? cycles_high_less_ahead : reduce_cycles_high_less;
    cycles_high_zero_now = reduce_stayed ? cycles_high_zero_ahead : reduce_cycles_high_zero;
    stay_cycles_low      = reduce_cycles_low;
    stay_cycles_high     = reduce_cycles_high;
    if (reduce_cycles_low != '0) begin
      stay_cycles_low = reduce_cycles_low - CYCLES_LOW_W'(1);
    end else if (!cycles_high_zero_now) begin
      stay_cycles_low  = '1;
      stay_cycles_high = cycles_high_less_now;
    end
    cycles_low       = '0;
    cycles_high      = '0;
    cycles_high_less = bound_cycles_less;
    cycles_high_zero = bound_cycles_zero;
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      cycles_high_less = fresh_cycles_less;
      cycles_high_zero = fresh_cycles_zero;
    end
    if (loop_reduce_mode_hot[MODE_PERSIST]) begin
      cycles_low  = stay_cycles_low;
      cycles_high = stay_cycles_high;
    end
    if (loop_reduce_mode_hot[MODE_FRESH]) begin
      cycles_low  = fresh_cycles[CYCLES_LOW_W-1:0];
      cycles_high = fresh_cycles[TIMEOUT_W-1:CYCLES_LOW_W];
    end
    if (loop_reduce_mode_hot[MODE_BOUNDARY]) begin
      cycles_low  = bound_cycles[CYCLES_LOW_W-1:0];
      cycles_high = bound_cycles[TIMEOUT_W-1:CYCLES_LOW_W];
    end

    // A count too large for the narrow form is loaded from the wide register once it gets small.
    reload = !loop_reduce_exact && loop_reduce_mode_hot[MODE_PERSIST] && remaining_high_zero_now &&
             !reduce_remaining_low[SEQ_TARGET_W-1];
    if (loop_reduce_exact) begin
      carried = loop_reduce_carried;
    end else begin
      carried = remaining_step;
    end
    carried_more = carried[SEQ_TARGET_W-1:COUNT_W] + MIDDLE_W'(1);
    carried_less = carried[SEQ_TARGET_W-1:COUNT_W] - MIDDLE_W'(1);
    reduce_loop_exact = loop_reduce_exact || reload;

    // A distance that steps back wraps to zero within the next word. The occurrences before the
    // wrap count and the minimum applies again after it. This matters only without a maximum,
    // because a set maximum has already passed at offset 0.
    boundary_kind = loop_reduce_mode_hot[MODE_BOUNDARY] || (loop_reduce_mode_hot[MODE_PERSIST] && loop_reduce_boundary);
    wrap = 1'b0;
    for (int mode = 0; mode < SEQ_MODES; mode++) begin
      if (loop_reduce_mode_hot[mode]) wrap = wrap | mode_wrap[mode];
    end
    wrap = wrap && !boundary_kind && max_zero;

    // counts of a wrap at every offset, each picked by the wrap offset of its mode
    for (int at = 0; at <= WORD_W; at++) begin
      wrap_gap[at]  = reopen[at] - prior[at];
      wrap_rest[at] = prior[WORD_W] - wrap_gap[at];
    end
    // the fresh entry picks its counts at both wrap offsets, and the start chooses after the pick
    first_count     = '0;
    gap_count       = '0;
    wrap_rest_count = '0;
    for (int mode = 0; mode <= SEQ_MODES; mode++) begin
      logic [COUNT_W-1:0] at;
      logic               pick;
      if (mode == SEQ_MODES) begin
        at   = FULL - COUNT_W'(fresh_low[OFFSET_W-1:0]);
        pick = loop_reduce_mode_hot[MODE_FRESH] && !above;
      end else begin
        at   = mode_wrap_at[mode];
        pick = loop_reduce_mode_hot[mode] && (mode != int'(MODE_FRESH) || above);
      end
      if (pick) begin
        first_count = first_count | (at[OFFSET_W] ? prior[WORD_W] : prior[at[OFFSET_W-1:0]]);
        gap_count = gap_count | (at[OFFSET_W] ? wrap_gap[WORD_W] : wrap_gap[at[OFFSET_W-1:0]]);
        wrap_rest_count = wrap_rest_count |
            (at[OFFSET_W] ? wrap_rest[WORD_W] : wrap_rest[at[OFFSET_W-1:0]]);
      end
    end
    carried_within = carried[SEQ_TARGET_W-1:COUNT_W] == '0 && carried[COUNT_W-1:0] <= first_count;
    wrap_target    = carried_within ? carried : more_of(carried, carried_more, gap_count);

    if (wrap) begin
      reduce_loop_target  = wrap_target;
      reduce_loop_ok      = reduce_loop_exact && (carried_within || small_of(carried, gap_count));
      reduce_loop_step    = wrap_rest_count;
      reduce_loop_carried = less_of(carried, carried_less, wrap_rest_count);
    end else begin
      // each source of the opening count is taken through the adds, and the mode and the start
      // of the entry word choose only after them
      reduce_loop_target  = '0;
      reduce_loop_ok      = 1'b0;
      reduce_loop_step    = '0;
      reduce_loop_carried = '0;
      for (int source = 0; source < OPEN_SOURCES; source++) begin
        if (open_hot[source]) begin
          reduce_loop_target = reduce_loop_target |
              more_of(carried, carried_more, open_counts[source]);
          reduce_loop_ok = reduce_loop_ok |
              (reduce_loop_exact && small_of(carried, open_counts[source]));
          reduce_loop_step = reduce_loop_step | (prior[WORD_W] - open_counts[source]);
          reduce_loop_carried = reduce_loop_carried |
              less_of(carried, carried_less, prior[WORD_W] - open_counts[source]);
        end
      end
    end
    reduce_loop_last = (loop_reduce_mode_hot[MODE_PERSIST] && cycles_high_zero_now &&
                        reduce_cycles_low == CYCLES_LOW_W'(2)) ||
                       (loop_reduce_mode_hot[MODE_FRESH] && timeout_three) ||
                       (loop_reduce_mode_hot[MODE_BOUNDARY] && timeout_two);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_remaining_low       <= '0;
      reduce_remaining_high      <= '0;
      reduce_remaining_high_less <= '0;
      reduce_remaining_high_zero <= 1'b0;
      reduce_cycles_low          <= '0;
      reduce_cycles_high         <= '0;
      reduce_cycles_high_less    <= '0;
      reduce_cycles_high_zero    <= 1'b0;
      reduce_stayed              <= 1'b0;
    end else begin
      reduce_remaining_low       <= remaining_low;
      reduce_remaining_high      <= remaining_high;
      reduce_remaining_high_less <= remaining_high_less;
      reduce_remaining_high_zero <= remaining_high_zero;
      reduce_cycles_low          <= cycles_low;
      reduce_cycles_high         <= cycles_high;
      reduce_cycles_high_less    <= cycles_high_less;
      reduce_cycles_high_zero    <= cycles_high_zero;
      reduce_stayed              <= loop_reduce_mode_hot[MODE_PERSIST];
    end
  end

  always_ff @(posedge clk) begin
    reduce_span_left       <= span_left;
    reduce_max_left        <= max_left;
    reduce_wrap            <= wrap_next;
    reduce_wrap_at         <= wrap_at_next;
    reduce_first_span_left <= first_span_left;
    reduce_first_max_left  <= first_max_left;
    reduce_first_wrap      <= first_wrap;
    reduce_first_wrap_at   <= first_wrap_at;
  end

  // upper parts of the counters decremented a cycle ahead, read only once a level has stayed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_high_less_ahead <= '0;
      remaining_high_zero_ahead <= 1'b0;
      cycles_high_less_ahead    <= '0;
      cycles_high_zero_ahead    <= 1'b0;
    end else begin
      remaining_high_less_ahead <= reduce_remaining_high - REMAINING_HIGH_W'(1);
      remaining_high_zero_ahead <= reduce_remaining_high == '0;
      cycles_high_less_ahead    <= reduce_cycles_high - CYCLES_HIGH_W'(1);
      cycles_high_zero_ahead    <= reduce_cycles_high == '0;
    end
  end

endmodule
