module pho_seq_next
  import pho_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic [NUM_LEVELS-1:0][      DISTANCE_W:0]                   cfg_next_span_over,
    input  logic [NUM_LEVELS-1:0][    DISTANCE_W-1:0]                   cfg_next_span_under,
    input  logic [NUM_LEVELS-1:0][      DISTANCE_W:0]                   cfg_next_max_over,
    input  logic [NUM_LEVELS-1:0][    DISTANCE_W-1:0]                   cfg_next_max_under,
    input  logic [NUM_LEVELS-1:0][    DISTANCE_W-1:0]                   cfg_next_max,
    input  logic [NUM_LEVELS-1:0][     COUNTER_W-1:0]                   cfg_next_count,
    input  logic [NUM_LEVELS-1:0][     TIMEOUT_W-1:0]                   cfg_next_timeout,
    input  logic [NUM_LEVELS-1:0][    NUM_GROUPS-1:0]                   cfg_next_group_hot,
    input  logic [NUM_GROUPS-1:0][WINDOW_START_W-1:0]                   top_next_start_s11,
    input  logic [NUM_GROUPS-1:0][    DISTANCE_W+1:0]                   top_next_delta_s11,
    input  logic [NUM_GROUPS-1:0][        OFFSET_W:0]                   top_next_back_s11,
    input  logic [NUM_LEVELS-1:0][        WORD_W-1:0][      OFFSET_W:0] top_next_prefix_s12,
    input  logic [NUM_LEVELS-1:0][        WORD_W-1:0][      OFFSET_W:0] top_next_fresh_count_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0]                   next_loop_fresh_ok_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_target_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0]                   next_loop_fresh_exact_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_limit_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_step_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_carried_s14,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_count_s14,
    output logic [NUM_LEVELS-1:0]                                       next_loop_fresh_last_s14,
    output logic [NUM_LEVELS-1:0]                                       next_loop_bound_ok_s14,
    output logic [NUM_LEVELS-1:0][  SEQ_TARGET_W-1:0]                   next_loop_bound_target_s14,
    output logic [NUM_LEVELS-1:0]                                       next_loop_bound_exact_s14,
    output logic [NUM_LEVELS-1:0][        OFFSET_W:0]                   next_loop_bound_limit_s14,
    output logic [NUM_LEVELS-1:0][        OFFSET_W:0]                   next_loop_bound_step_s14,
    output logic [NUM_LEVELS-1:0][  SEQ_TARGET_W-1:0]                   next_loop_bound_carried_s14,
    output logic [NUM_LEVELS-1:0]                                       next_loop_bound_last_s14
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned DELTA_W = DISTANCE_W + 2;
  localparam int unsigned NARROW_W = 8;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);
  localparam logic [COUNTER_W-1:0] EXACT_LIMIT = COUNTER_W'(1 << (SEQ_TARGET_W - 1));

  // shift amounts of the entry tables, offsets -32 to 33 with a bias of 32
  localparam int unsigned SHIFT_BIAS = WORD_W;
  localparam int unsigned SHIFT_W = 7;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(SHIFT_BIAS + WORD_W + 1);
  localparam int unsigned ROW_BIAS = 2 * WORD_W;

  // table[clamp(amount - 32, 0, 32)]
  function automatic logic [COUNT_W-1:0] pick_of(logic [WORD_W:0][COUNT_W-1:0] table_in,
                                                 logic [SHIFT_W-1:0] amount);
    logic [SHIFT_W-1:0] index;
    index = (amount < SHIFT_W'(SHIFT_BIAS)) ? '0 :
            (amount > SHIFT_W'(SHIFT_BIAS + WORD_W)) ? SHIFT_W'(WORD_W) : amount - SHIFT_W'(SHIFT_BIAS);
    pick_of = '0;
    for (int k = 0; k <= WORD_W; k++) begin
      if (index == SHIFT_W'(k)) pick_of = table_in[k];
    end
  endfunction

  // stage 12: the setup of this word reduced against the step from the previous word
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_amount;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_left;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_amount_s12;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_left_s12;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] back_amount_s12;
  logic [NUM_LEVELS-1:0]                     max_enable_s12;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0] bound_limit_s12;
  logic [NUM_LEVELS-1:0]                     exact_s12;
  logic [NUM_LEVELS-1:0][  SEQ_TARGET_W-1:0] count_s12;
  logic [NUM_LEVELS-1:0]                     last_fresh_s12;
  logic [NUM_LEVELS-1:0]                     last_bound_s12;
  logic [NUM_LEVELS-1:0]                     word_valid_s12;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] start_s12;
  logic [NUM_LEVELS-1:0][      OFFSET_W+2:0] step_limit_s12;

  logic [NUM_LEVELS-1:0][       DELTA_W-1:0] level_delta;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0] level_back;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] here_start;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] prior_start;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] row_bias;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_over_row;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] shift_max_row;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_row_base;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_high_row;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0] below_s12;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_row;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_row_s12;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_back_row_s12;
  logic [NUM_LEVELS-1:0][      OFFSET_W+2:0] step_limit_row_s12;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_row;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_row_s12;
  // the shifter's own copy, which keeps the fan-out of the row adds off its select lines
  (* keep *)logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] span_shift_s12;
  logic [NUM_LEVELS-1:0][       SHIFT_W-1:0] back_row_s12;
  logic [NUM_LEVELS-1:0]                     back_s12;
  logic [NUM_LEVELS-1:0][      NARROW_W-1:0] max_back_s12;

  // step and start of each level's group
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      level_delta[level] = '0;
      level_back[level]  = '0;
      here_start[level]  = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (cfg_next_group_hot[level][g]) begin
          level_delta[level] = level_delta[level] | top_next_delta_s11[g];
          level_back[level]  = level_back[level] | top_next_back_s11[g];
          here_start[level]  = here_start[level] | top_next_start_s11[g];
        end
      end
    end
  end

  // The limits are compared with the step against thresholds prepared at load, so that only the
  // low bits of the difference are formed here.
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [DELTA_W-1:0] delta;
      delta = level_delta[level];

      // clamp for the shifter
      if (level_back[level] != '0) begin
        span_amount[level] = (cfg_next_span_over[level] > (DISTANCE_W + 1)'(SHIFT_MAX - SHIFT_W'(level_back[level]))) ?
                             SHIFT_MAX : cfg_next_span_over[level][SHIFT_W-1:0] + SHIFT_W'(level_back[level]);
      end else if (delta > DELTA_W'(cfg_next_span_over[level])) begin
        span_amount[level] = '0;
      end else if (delta < DELTA_W'(cfg_next_span_under[level])) begin
        span_amount[level] = SHIFT_MAX;
      end else begin
        span_amount[level] = SHIFT_W'(cfg_next_span_over[level][SHIFT_W-1:0] - delta[SHIFT_W-1:0]);
      end

      // the same less the start of the previous word, with a bias of 64, beside the clamp
      if (level_back[level] != '0) begin
        span_row[level] = (cfg_next_span_over[level] > (DISTANCE_W + 1)'(SHIFT_MAX - SHIFT_W'(level_back[level]))) ?
                          shift_max_row[level] : span_over_row[level] + SHIFT_W'(level_back[level]);
      end else if (delta > DELTA_W'(cfg_next_span_over[level])) begin
        span_row[level] = row_bias[level];
      end else if (delta < DELTA_W'(cfg_next_span_under[level])) begin
        span_row[level] = shift_max_row[level];
      end else begin
        span_row[level] = span_over_row[level] - delta[SHIFT_W-1:0];
      end
      if (delta > DELTA_W'(cfg_next_max_over[level])) begin
        max_left[level] = -NARROW_W'(signed'(33));
      end else if (delta < DELTA_W'(cfg_next_max_under[level])) begin
        max_left[level] = NARROW_W'(33);
      end else begin
        max_left[level] = cfg_next_max[level][NARROW_W-1:0] - delta[NARROW_W-1:0];
      end
      if (delta > DELTA_W'(cfg_next_max_over[level])) begin
        max_row[level] = -NARROW_W'(signed'(33)) - NARROW_W'(prior_start[level]);
      end else if (delta < DELTA_W'(cfg_next_max_under[level])) begin
        max_row[level] = max_high_row[level];
      end else begin
        max_row[level] = max_row_base[level] - delta[NARROW_W-1:0];
      end
    end
  end

  // The previous word's start, and the setup less it, are taken from this word's start a cycle
  // ahead. A commit changes the setup between the two words, but the loop then enters level 0 at
  // the boundary and reads no fresh entry of the previous word.
  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      prior_start[level] <= here_start[level];
      row_bias[level] <= SHIFT_W'(WORD_W) - SHIFT_W'(here_start[level]);
      span_over_row[level] <= cfg_next_span_over[level][SHIFT_W-1:0] + SHIFT_W'(WORD_W) -
                              SHIFT_W'(here_start[level]);
      shift_max_row[level] <= SHIFT_MAX + SHIFT_W'(WORD_W) - SHIFT_W'(here_start[level]);
      max_row_base[level] <= cfg_next_max[level][NARROW_W-1:0] - NARROW_W'(here_start[level]);
      max_high_row[level] <= NARROW_W'(33) - NARROW_W'(here_start[level]);
    end
  end

  // The step is negative when the start holds positions of this word above the entry, so the
  // maximum left is then the maximum plus the size of the step. It is formed beside the step's
  // limits and chosen a stage later.
  always_ff @(posedge clk) begin
    span_amount_s12 <= span_amount;
    span_row_s12    <= span_row;
    span_shift_s12  <= span_row;
    max_row_s12     <= max_row;
    max_left_s12    <= max_left;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [DELTA_W-1:0] delta;
      delta = level_delta[level];
      back_s12[level] <= level_back[level] != '0;
      begin
        logic back_over;
        back_over = cfg_next_max[level][DISTANCE_W-1:OFFSET_W+1] != '0 ||
                    (OFFSET_W + 2)'(cfg_next_max[level][OFFSET_W:0]) + (OFFSET_W + 2)'(level_back[level]) >
                    (OFFSET_W + 2)'(33);
        max_back_s12[level] <= back_over ? NARROW_W'(33) :
            cfg_next_max[level][NARROW_W-1:0] + NARROW_W'(level_back[level]);
        max_back_row_s12[level] <= back_over ? max_high_row[level] :
            max_row_base[level] + NARROW_W'(level_back[level]);
      end
      for (int offset = 0; offset < WORD_W; offset++) begin
        below_s12[level][offset] <= (OFFSET_W + 1)'(offset) < prior_start[level];
      end
      if (level_back[level] != '0) begin
        back_amount_s12[level] <= SHIFT_W'(WORD_W) + SHIFT_W'(level_back[level]);
        back_row_s12[level]    <= SHIFT_W'(WORD_W) + SHIFT_W'(level_back[level]) + row_bias[level];
      end else begin
        back_amount_s12[level] <= (delta > DELTA_W'(WORD_W)) ? '0 : SHIFT_W'(FULL - delta[OFFSET_W:0]);
        back_row_s12[level]    <= ((delta > DELTA_W'(WORD_W)) ? '0 : SHIFT_W'(FULL - delta[OFFSET_W:0])) +
                                  row_bias[level];
      end
      // an entry steps back when its distance is still below zero at the start of this word
      if (level_back[level] != '0) begin
        step_limit_s12[level] <= (OFFSET_W + 3)'(here_start[level]) - (OFFSET_W + 3)'(level_back[level]);
        step_limit_row_s12[level] <= (OFFSET_W + 3)'(here_start[level]) -
            (OFFSET_W + 3)'(level_back[level]) + (OFFSET_W + 3)'(prior_start[level]);
      end else begin
        step_limit_s12[level] <= (OFFSET_W + 3)'(here_start[level]) +
                                 ((delta > DELTA_W'(WORD_W)) ? (OFFSET_W + 3)'(WORD_W) : (OFFSET_W + 3)'(delta[OFFSET_W:0]));
        step_limit_row_s12[level] <= (OFFSET_W + 3)'(here_start[level]) + (OFFSET_W + 3)'(prior_start[level]) +
            ((delta > DELTA_W'(WORD_W)) ? (OFFSET_W + 3)'(WORD_W) : (OFFSET_W + 3)'(delta[OFFSET_W:0]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_enable_s12  <= '0;
      bound_limit_s12 <= '0;
      exact_s12       <= '0;
      count_s12       <= '0;
      last_fresh_s12  <= '0;
      last_bound_s12  <= '0;
      word_valid_s12  <= '0;
      start_s12       <= {NUM_LEVELS{WINDOW_START_W'(WORD_W)}};
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        max_enable_s12[level] <= cfg_next_max[level] != '0;
        if (cfg_next_max[level] == '0 || cfg_next_max[level] >= DISTANCE_W'(WORD_W - 1) ||
            (OFFSET_W + 2)'(cfg_next_max[level][OFFSET_W-1:0]) + (OFFSET_W + 2)'(here_start[level]) >=
            (OFFSET_W + 2)'(WORD_W - 1)) begin
          bound_limit_s12[level] <= FULL;
        end else begin
          bound_limit_s12[level] <= COUNT_W'(cfg_next_max[level]) + COUNT_W'(here_start[level]) + COUNT_W'(1);
        end
        exact_s12[level]      <= cfg_next_count[level] < EXACT_LIMIT;
        count_s12[level]      <= SEQ_TARGET_W'(cfg_next_count[level]);
        last_fresh_s12[level] <= cfg_next_timeout[level] == TIMEOUT_W'(2);
        last_bound_s12[level] <= cfg_next_timeout[level] == TIMEOUT_W'(1);
        word_valid_s12[level] <= here_start[level] != WINDOW_START_W'(WORD_W);
        start_s12[level]      <= here_start[level];
      end
    end
  end

  // stage 13: occurrences before the minimum window opens, and the maximum, at every entry offset
  logic [NUM_LEVELS-1:0][  WORD_W:0][COUNT_W-1:0] prior;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][COUNT_W-1:0] prior_span;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][COUNT_W-1:0] skipped;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][COUNT_W-1:0] prior_back;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][COUNT_W-1:0] counted_first;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ OFFSET_W:0] limit;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      prior[level][0] = '0;
      for (int offset = 1; offset <= WORD_W; offset++) begin
        prior[level][offset] = top_next_prefix_s12[level][offset-1];
      end
    end
  end

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_fresh
    // The rows are the entry offsets of the previous word, and an entry below that word's start
    // measures from the start. The shifts take the start off the row index, and the rows below it
    // take the count of an entry at the start, picked beside the shifts.
    pho_seq_shift #(
        .AMOUNT_W(SHIFT_W),
        .BIAS    (ROW_BIAS)
    ) u_shift_span (
        .shift_table (prior[level]),
        .shift_amount(span_shift_s12[level]),
        .shift_result(prior_span[level])
    );

    // occurrences before the point where a stepped-back distance wraps to zero
    pho_seq_shift #(
        .AMOUNT_W(SHIFT_W),
        .BIAS    (ROW_BIAS)
    ) u_shift_back (
        .shift_table (prior[level]),
        .shift_amount(back_row_s12[level]),
        .shift_result(prior_back[level])
    );

    // Positions of this word below its start are held at the start, so a window that opens or a
    // maximum that ends at or below the start does so at offset 0.
    always_comb begin
      logic [COUNT_W-1:0] start_span;
      logic [COUNT_W-1:0] start_back;
      start_span = pick_of(prior[level], span_amount_s12[level]);
      start_back = pick_of(prior[level], back_amount_s12[level]);
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic signed [NARROW_W-1:0] open_at;
        logic signed [NARROW_W-1:0] max_at;
        logic signed [NARROW_W-1:0] start;
        logic                       step_back;
        logic                       below;
        logic        [ COUNT_W-1:0] span_count;
        logic        [ COUNT_W-1:0] back_count;

        below      = below_s12[level][offset];
        span_count = below ? start_span : prior_span[level][offset];
        back_count = below ? start_back : prior_back[level][offset];

        // seen from the start of this word, for an entry at this row of the previous word
        // taken from the start for an entry below it, and with the start taken off the row
        // otherwise
        if (below) begin
          open_at = $signed(NARROW_W'(span_amount_s12[level])) - NARROW_W'(signed'(SHIFT_BIAS));
          max_at  = $signed(back_s12[level] ? max_back_s12[level] : max_left_s12[level]);
        end else begin
          open_at = $signed(NARROW_W'(span_row_s12[level])) - NARROW_W'(signed'(ROW_BIAS)) +
              NARROW_W'(offset);
          max_at = $signed(back_s12[level] ? max_back_row_s12[level] : max_row_s12[level]) +
              NARROW_W'(offset);
        end
        start = $signed(NARROW_W'(start_s12[level]));

        // a distance below zero at the start, huge modulo 2^48
        step_back = below ? $signed(NARROW_W'(step_limit_s12[level])) < 0 :
            $signed(NARROW_W'(offset)) > $signed(NARROW_W'(step_limit_row_s12[level]));

        // A distance that steps back wraps to zero within this word. The occurrences before the
        // wrap count and the minimum applies again after it.
        counted_first[level][offset] = '0;
        if (step_back && word_valid_s12[level] && !max_enable_s12[level]) begin
          counted_first[level][offset] = back_count;
          skipped[level][offset]       = span_count - back_count;
        end else if (step_back) begin
          skipped[level][offset] = '0;
        end else begin
          skipped[level][offset] = (open_at <= start) ? '0 : span_count;
        end

        if (!max_enable_s12[level]) begin
          limit[level][offset] = FULL;
        end else if (step_back || max_at < start) begin
          limit[level][offset] = '0;
        end else if (max_at >= NARROW_W'(signed'(WORD_W - 1))) begin
          limit[level][offset] = FULL;
        end else begin
          limit[level][offset] = COUNT_W'(max_at + NARROW_W'(signed'(1)));
        end
      end
    end
  end

  logic [NUM_LEVELS-1:0][      WORD_W-1:0][COUNT_W-1:0] skipped_s13;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][COUNT_W-1:0] counted_first_s13;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][ OFFSET_W:0] limit_s13;
  logic [NUM_LEVELS-1:0][     COUNT_W-1:0]              total_s13;
  logic [NUM_LEVELS-1:0][      OFFSET_W:0]              bound_limit_s13;
  logic [NUM_LEVELS-1:0]                                exact_s13;
  logic [NUM_LEVELS-1:0][SEQ_TARGET_W-1:0]              count_s13;
  logic [NUM_LEVELS-1:0]                                last_fresh_s13;
  logic [NUM_LEVELS-1:0]                                last_bound_s13;

  always_ff @(posedge clk) begin
    skipped_s13       <= skipped;
    counted_first_s13 <= counted_first;
    limit_s13         <= limit;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      total_s13[level] <= prior[level][WORD_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_limit_s13 <= '0;
      exact_s13       <= '0;
      count_s13       <= '0;
      last_fresh_s13  <= '0;
      last_bound_s13  <= '0;
    end else begin
      bound_limit_s13 <= bound_limit_s12;
      exact_s13       <= exact_s12;
      count_s13       <= count_s12;
      last_fresh_s13  <= last_fresh_s12;
      last_bound_s13  <= last_bound_s12;
    end
  end

  // stage 14: count targets, which need the occurrences of the entry word itself
  logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_TARGET_W-1:0] fresh_target;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_TARGET_W-1:0] fresh_carried;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][      OFFSET_W:0] fresh_step;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic [SEQ_TARGET_W-1:0] remaining;
        remaining = count_s13[level] - SEQ_TARGET_W'(top_next_fresh_count_s14[level][offset]);
        fresh_step[level][offset] = total_s13[level] - skipped_s13[level][offset];
        fresh_carried[level][offset] = remaining - SEQ_TARGET_W'(fresh_step[level][offset]);
        if (remaining <= SEQ_TARGET_W'(counted_first_s13[level][offset])) begin
          fresh_target[level][offset] = remaining;
        end else begin
          fresh_target[level][offset] = remaining + SEQ_TARGET_W'(skipped_s13[level][offset]);
        end
      end
    end
  end

  // tables of a fresh entry at every offset, and the word totals of a boundary entry
  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        next_loop_fresh_ok_s14[level][offset] <= exact_s13[level] &&
                                                 fresh_target[level][offset] < SEQ_TARGET_W'(1 << COUNT_W);
        next_loop_fresh_exact_s14[level][offset] <= exact_s13[level];
      end
      next_loop_bound_step_s14[level]    <= total_s13[level];
      next_loop_bound_carried_s14[level] <= count_s13[level] - SEQ_TARGET_W'(total_s13[level]);
    end
    next_loop_fresh_target_s14  <= fresh_target;
    next_loop_fresh_limit_s14   <= limit_s13;
    next_loop_fresh_step_s14    <= fresh_step;
    next_loop_fresh_carried_s14 <= fresh_carried;
    next_loop_fresh_count_s14   <= top_next_fresh_count_s14;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_loop_fresh_last_s14   <= '0;
      next_loop_bound_ok_s14     <= '0;
      next_loop_bound_target_s14 <= '0;
      next_loop_bound_exact_s14  <= '0;
      next_loop_bound_limit_s14  <= '0;
      next_loop_bound_last_s14   <= '0;
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        next_loop_bound_exact_s14[level] <= exact_s13[level];
        next_loop_bound_target_s14[level] <= count_s13[level];
        next_loop_bound_ok_s14[level]     <= exact_s13[level] && count_s13[level] < SEQ_TARGET_W'(1 << COUNT_W);
        next_loop_bound_limit_s14[level] <= bound_limit_s13[level];
      end
      next_loop_fresh_last_s14 <= last_fresh_s13;
      next_loop_bound_last_s14 <= last_bound_s13;
    end
  end

endmodule
