module pho_seq_reduce
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_loop_max,
    input logic [NUM_LEVELS-1:0] report_reduce_ahead_valid_s13,
    input logic [NUM_LEVELS-1:0] report_reduce_back_valid_s15,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W:0] top_reduce_prefix_s13,
    input pho_seq_open_t [NUM_LEVELS-1:0] open_reduce_table_s13,
    // the fresh entry of the word ahead is read in its form for every offset instead
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_seq_distance_t [SEQ_DISTANCE_WORDS-1:0][NUM_LEVELS-1:0] distance_reduce_word_s14,
    /* verilator lint_on UNUSEDSIGNAL */
    input pho_seq_fresh_t [NUM_LEVELS-1:0][WORD_W-1:0] distance_reduce_fresh_s14,
    input logic [SEQ_LEFT_W-1:0] distance_reduce_stay_span_left,
    input logic [SEQ_LEFT_W-1:0] distance_reduce_stay_max_left,
    input logic [OFFSET_W-1:0] distance_reduce_stay_wrap_index,
    input logic distance_reduce_stay_wrap,
    input logic [SEQ_TARGET_W-1:0] count_reduce_remaining,
    input logic count_reduce_narrow,
    input logic count_reduce_last,
    input logic [SEQ_MODES-1:0] loop_reduce_mode_hot,
    input logic [OFFSET_W-1:0] loop_reduce_entry_offset,
    input logic loop_reduce_boundary,
    input logic loop_reduce_exact,
    input logic [SEQ_TARGET_W-1:0] loop_reduce_carried,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_prior,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_wide,
    input logic [NUM_LEVELS-1:0] loop_reduce_level_hot_table,
    input logic [NUM_LEVELS-1:0][WORD_W-1:0] loop_reduce_entry_hot,
    output logic reduce_loop_ok,
    output logic [SEQ_TARGET_W-1:0] reduce_loop_target,
    output logic reduce_loop_exact,
    output logic [OFFSET_W:0] reduce_loop_limit,
    output logic [OFFSET_W:0] reduce_loop_step,
    output logic [SEQ_TARGET_W-1:0] reduce_loop_carried,
    output logic reduce_loop_last
);


  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned TARGET_W = 11;
  localparam int unsigned LEFT_W = SEQ_LEFT_W;
  localparam int unsigned MIDDLE_W = TARGET_W - COUNT_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);
  localparam logic signed [LEFT_W-1:0] LEFT_FLOOR = -LEFT_W'(signed'(64));

  // An 11-bit count plus or less a value below 64. Only the low six bits are added, and their carry
  // selects an upper part incremented or decremented beside them.
  function automatic logic [TARGET_W-1:0] more_of(
      logic [TARGET_W-1:0] value, logic [MIDDLE_W-1:0] upper_more, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} + {1'b0, amount};
    return {low[COUNT_W] ? upper_more : value[TARGET_W-1:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  function automatic logic [TARGET_W-1:0] less_of(
      logic [TARGET_W-1:0] value, logic [MIDDLE_W-1:0] upper_less, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} - {1'b0, amount};
    return {low[COUNT_W] ? upper_less : value[TARGET_W-1:COUNT_W], low[COUNT_W-1:0]};
  endfunction

  // whether an 11-bit count plus a value below 64 stays below 64
  function automatic logic small_of(logic [TARGET_W-1:0] value, logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] low;
    low = {1'b0, value[COUNT_W-1:0]} + {1'b0, amount};
    return value[TARGET_W-1:COUNT_W] == '0 && !low[COUNT_W];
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

  // Narrow distance of the next word for a level that stays, written every cycle and read only after
  // a cycle in which the level stayed. The first word of a stay reads the form prepared at entry.
  logic                                          reduce_stayed;
  logic signed       [  LEFT_W-1:0]              reduce_span_left;
  logic signed       [  LEFT_W-1:0]              reduce_max_left;
  logic                                          reduce_wrap;
  logic              [OFFSET_W-1:0]              reduce_wrap_index;
  logic signed       [  LEFT_W-1:0]              reduce_first_span_left;
  logic signed       [  LEFT_W-1:0]              reduce_first_max_left;
  logic                                          reduce_first_wrap;
  logic              [OFFSET_W-1:0]              reduce_first_wrap_index;

  // setup, distances and counts of the current level, each group of loads on its own copy of the level
  logic                                          max_zero;
  logic                                          ahead_valid;
  logic                                          back_valid;
  logic signed       [  LEFT_W-1:0]              bound_max_left;
  pho_seq_fresh_t                                fresh;
  pho_seq_distance_t                             later;
  pho_seq_distance_t                             latest;
  logic              [  WORD_W-1:0][COUNT_W-1:0] prefix_next;
  pho_seq_open_t                                 table_next;

  always_comb begin
    max_zero       = 1'b0;
    ahead_valid    = 1'b0;
    back_valid     = 1'b0;
    bound_max_left = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot[level]) begin
        max_zero = max_zero | (cfg_loop_max[level] == '0);
        ahead_valid = ahead_valid | report_reduce_ahead_valid_s13[level];
        back_valid = back_valid | report_reduce_back_valid_s15[level];
        bound_max_left = bound_max_left | distance_reduce_word_s14[SEQ_WORD_AHEAD][level].bound_max_left;
      end
    end
  end

  always_comb begin
    fresh = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        if (loop_reduce_entry_hot[level][offset])
          fresh = fresh | distance_reduce_fresh_s14[level][offset];
      end
    end
  end

  always_comb begin
    later  = '0;
    latest = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_wide[level]) begin
        later  = later | distance_reduce_word_s14[SEQ_WORD_LATER][level];
        latest = latest | distance_reduce_word_s14[SEQ_WORD_LATEST][level];
      end
    end
  end

  always_comb begin
    prefix_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_prior[level])
        prefix_next = prefix_next | top_reduce_prefix_s13[level];
    end
  end

  always_comb begin
    table_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_reduce_level_hot_table[level])
        table_next = table_next | open_reduce_table_s13[level];
    end
  end

  // window of the next word for each way of entry, chosen by the mode only at the end
  logic signed [  LEFT_W-1:0] span_left;
  logic signed [  LEFT_W-1:0] max_left;
  logic                       wrap_next;
  logic        [OFFSET_W-1:0] wrap_index_next;
  logic signed [  LEFT_W-1:0] first_span_left;
  logic signed [  LEFT_W-1:0] first_max_left;
  logic                       first_wrap;
  logic        [OFFSET_W-1:0] first_wrap_index;
  logic        [ COUNT_W-1:0] open_offset;
  logic                       wrap;
  logic        [OFFSET_W-1:0] wrap_index;

  always_comb begin
    logic        [ OFFSET_W-1:0]               offset;
    logic signed [   LEFT_W-1:0]               later_difference;
    logic signed [   LEFT_W-1:0]               latest_difference;
    logic                                      later_under;
    logic                                      latest_under;
    logic        [SEQ_MODES-1:0][ COUNT_W-1:0] mode_open;
    logic        [SEQ_MODES-1:0][ COUNT_W-1:0] mode_limit;
    logic        [SEQ_MODES-1:0]               mode_wrap;
    logic        [SEQ_MODES-1:0][OFFSET_W-1:0] mode_wrap_index;
    logic                                      boundary_kind;

    offset                             = back_valid ? loop_reduce_entry_offset : '0;

    // level that stays: distance prepared in the previous cycle
    mode_open[SEQ_MODE_PERSIST]        = open_of(reduce_span_left, ahead_valid);
    mode_limit[SEQ_MODE_PERSIST]       = limit_of(reduce_max_left, ahead_valid);
    mode_wrap[SEQ_MODE_PERSIST]        = reduce_wrap && ahead_valid;
    mode_wrap_index[SEQ_MODE_PERSIST]  = reduce_wrap_index;

    // fresh entry in the previous word, prepared for every level and entry offset
    mode_open[SEQ_MODE_FRESH]          = fresh.open;
    mode_limit[SEQ_MODE_FRESH]         = fresh.limit;
    mode_wrap[SEQ_MODE_FRESH]          = fresh.wrap;
    mode_wrap_index[SEQ_MODE_FRESH]    = fresh.wrap_index;

    // boundary entry of this word
    mode_open[SEQ_MODE_BOUNDARY]       = '0;
    mode_limit[SEQ_MODE_BOUNDARY]      = limit_of(bound_max_left, ahead_valid);
    mode_wrap[SEQ_MODE_BOUNDARY]       = 1'b0;
    mode_wrap_index[SEQ_MODE_BOUNDARY] = '0;

    open_offset                        = '0;
    reduce_loop_limit                  = '0;
    if (loop_reduce_mode_hot[SEQ_MODE_PERSIST] && !loop_reduce_boundary)
      open_offset = mode_open[SEQ_MODE_PERSIST];
    if (loop_reduce_mode_hot[SEQ_MODE_FRESH]) open_offset = mode_open[SEQ_MODE_FRESH];
    for (int mode = 0; mode < 3; mode++) begin
      if (loop_reduce_mode_hot[mode]) reduce_loop_limit = reduce_loop_limit | mode_limit[mode];
    end
    if (max_zero) reduce_loop_limit = FULL;

    // A distance that steps back wraps to zero within the next word. This matters only without a
    // maximum, because a set maximum has already passed at offset 0.
    boundary_kind = loop_reduce_mode_hot[SEQ_MODE_BOUNDARY] || (loop_reduce_mode_hot[SEQ_MODE_PERSIST] && loop_reduce_boundary);
    wrap = 1'b0;
    wrap_index = '0;
    for (int mode = 0; mode < 3; mode++) begin
      if (loop_reduce_mode_hot[mode]) begin
        wrap       = wrap | mode_wrap[mode];
        wrap_index = wrap_index | mode_wrap_index[mode];
      end
    end
    wrap             = wrap && !boundary_kind && max_zero;

    // Narrow distance of the word after next. A boundary entry has no minimum and no wrap, so only
    // its maximum is kept.
    later_difference = $signed(LEFT_W'(later.fresh_low)) - $signed(LEFT_W'(offset));
    later_under      = later.fresh_near_zero && later_difference < 0;
    span_left        = '0;
    max_left         = '0;
    wrap_next        = 1'b0;
    wrap_index_next  = '0;
    if (loop_reduce_mode_hot[SEQ_MODE_PERSIST]) begin
      span_left       = reduce_stayed ? distance_reduce_stay_span_left : reduce_first_span_left;
      max_left        = reduce_stayed ? distance_reduce_stay_max_left : reduce_first_max_left;
      wrap_next       = reduce_stayed ? distance_reduce_stay_wrap : reduce_first_wrap;
      wrap_index_next = reduce_stayed ? distance_reduce_stay_wrap_index : reduce_first_wrap_index;
    end
    if (loop_reduce_mode_hot[SEQ_MODE_FRESH]) begin
      span_left = later_under ? LEFT_FLOOR : later.fresh_span_left + LEFT_W'(offset);
      max_left = later_under ? LEFT_FLOOR : later.fresh_max_left + LEFT_W'(offset);
      wrap_next = later_under || (later.fresh_near_wrap && later_difference > LEFT_W'(signed'(WORD_W)));
      wrap_index_next = OFFSET_W'(0) - later_difference[OFFSET_W-1:0];
    end
    if (loop_reduce_mode_hot[SEQ_MODE_BOUNDARY]) begin
      max_left = later.bound_max_left;
    end

    // the same two words later, for the first word in which the level stays
    latest_difference = $signed(LEFT_W'(latest.fresh_low)) - $signed(LEFT_W'(offset));
    latest_under      = latest.fresh_near_zero && latest_difference < 0;
    first_span_left   = '0;
    first_max_left    = latest.bound_max_left;
    first_wrap        = 1'b0;
    first_wrap_index  = '0;
    if (loop_reduce_mode_hot[SEQ_MODE_FRESH]) begin
      first_span_left = latest_under ? LEFT_FLOOR : latest.fresh_span_left + LEFT_W'(offset);
      first_max_left = latest_under ? LEFT_FLOOR : latest.fresh_max_left + LEFT_W'(offset);
      first_wrap = latest_under || (latest.fresh_near_wrap && latest_difference > LEFT_W'(signed'(WORD_W)));
      first_wrap_index = OFFSET_W'(0) - latest_difference[OFFSET_W-1:0];
    end
  end

  // count target of the next word, for every opening offset and at a wrap, picked once the offset is
  // known; the counts at those offsets come ready from the table of the next word
  always_comb begin
    logic [    WORD_W:0][ COUNT_W-1:0] prior;
    logic [    WORD_W:0][ COUNT_W-1:0] open_step;
    logic [TARGET_W-1:0]               carried;
    logic [MIDDLE_W-1:0]               carried_more;
    logic [MIDDLE_W-1:0]               carried_less;
    logic [    WORD_W:0][TARGET_W-1:0] candidate;
    logic [    WORD_W:0]               candidate_small;
    logic [    WORD_W:0][TARGET_W-1:0] candidate_carried;
    logic [  WORD_W-1:0][TARGET_W-1:0] wrap_target;
    logic [  WORD_W-1:0]               wrap_ok;
    logic [  WORD_W-1:0][TARGET_W-1:0] wrap_carried;
    logic                              reload;

    prior[0] = '0;
    for (int place = 1; place <= WORD_W; place++) begin
      prior[place] = prefix_next[place-1];
    end
    for (int open = 0; open < WORD_W; open++) begin
      open_step[open] = table_next.step[open];
    end
    open_step[WORD_W] = '0;

    // a count too large for the narrow form is loaded from the counter once it gets small
    reload            = !loop_reduce_exact && count_reduce_narrow;
    carried           = loop_reduce_exact ? loop_reduce_carried : count_reduce_remaining;
    carried_more      = carried[TARGET_W-1:COUNT_W] + MIDDLE_W'(1);
    carried_less      = carried[TARGET_W-1:COUNT_W] - MIDDLE_W'(1);
    reduce_loop_exact = loop_reduce_exact || reload;

    for (int open = 0; open <= WORD_W; open++) begin
      candidate[open]         = more_of(carried, carried_more, prior[open]);
      candidate_small[open]   = small_of(carried, prior[open]);
      candidate_carried[open] = less_of(carried, carried_less, open_step[open]);
    end

    // The occurrences before the wrap count and the minimum applies again after it, so the target
    // is chosen on either side of the gap. Every wrap offset has its candidate, like every opening.
    for (int index = 0; index < WORD_W; index++) begin
      logic [COUNT_W-1:0] first_count;
      logic               carried_within;
      first_count = (index == 0) ? prior[WORD_W] : prior[index];
      carried_within = carried[TARGET_W-1:COUNT_W] == '0 && carried[COUNT_W-1:0] <= first_count;
      wrap_target[index] = carried_within ? carried :
          more_of(carried, carried_more, table_next.gap[index]);
      wrap_ok[index] = carried_within || small_of(carried, table_next.gap[index]);
      wrap_carried[index] = less_of(carried, carried_less, table_next.wrap_step[index]);
    end

    if (wrap) begin
      reduce_loop_target  = wrap_target[wrap_index];
      reduce_loop_ok      = reduce_loop_exact && wrap_ok[wrap_index];
      reduce_loop_step    = table_next.wrap_step[wrap_index];
      reduce_loop_carried = wrap_carried[wrap_index];
    end else begin
      reduce_loop_target = open_offset[OFFSET_W] ? candidate[WORD_W] : candidate[open_offset[OFFSET_W-1:0]];
      reduce_loop_ok = reduce_loop_exact &&
                       (open_offset[OFFSET_W] ? candidate_small[WORD_W] : candidate_small[{1'b0, open_offset[OFFSET_W-1:0]}]);
      reduce_loop_step = open_offset[OFFSET_W] ? open_step[WORD_W] : open_step[open_offset[OFFSET_W-1:0]];
      reduce_loop_carried = open_offset[OFFSET_W] ? candidate_carried[WORD_W] :
                                                    candidate_carried[open_offset[OFFSET_W-1:0]];
    end
  end

  assign reduce_loop_last = count_reduce_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_stayed           <= 1'b0;
      reduce_span_left        <= '0;
      reduce_max_left         <= '0;
      reduce_wrap             <= 1'b0;
      reduce_wrap_index       <= '0;
      reduce_first_span_left  <= '0;
      reduce_first_max_left   <= '0;
      reduce_first_wrap       <= 1'b0;
      reduce_first_wrap_index <= '0;
    end else begin
      reduce_stayed           <= loop_reduce_mode_hot[SEQ_MODE_PERSIST];
      reduce_span_left        <= span_left;
      reduce_max_left         <= max_left;
      reduce_wrap             <= wrap_next;
      reduce_wrap_index       <= wrap_index_next;
      reduce_first_span_left  <= first_span_left;
      reduce_first_max_left   <= first_max_left;
      reduce_first_wrap       <= first_wrap;
      reduce_first_wrap_index <= first_wrap_index;
    end
  end

endmodule
