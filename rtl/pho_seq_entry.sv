module pho_seq_entry
  import pho_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic [NUM_LEVELS-1:0][        WORD_W-1:0]               cond_entry_cond_s9,
    input  logic [NUM_LEVELS-1:0][        OFFSET_W:0]               top_entry_span_s9,
    input  logic [NUM_LEVELS-1:0]                                   top_entry_max_enable_s9,
    input  logic [NUM_LEVELS-1:0][        OFFSET_W:0]               top_entry_max_s9,
    input  logic [NUM_LEVELS-1:0][        OFFSET_W:0]               top_entry_count_s9,
    input  logic [NUM_LEVELS-1:0]                                   top_entry_timeout_one_s9,
    input  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0]               top_entry_start_s9,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0]               entry_top_cond_s12,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][  OFFSET_W:0] entry_top_prefix_s12,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][  OFFSET_W:0] entry_top_fresh_count_s12,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0]               entry_compose_done_s12,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W-1:0] entry_compose_offset_s12,
    output logic [NUM_LEVELS-1:0][        WORD_W-1:0]               entry_compose_restart_s12
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned TARGET_W = OFFSET_W + 2;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);

  // stage 10: prefix popcounts
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][COUNT_W-1:0] prefix;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0]              cond_s10;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][COUNT_W-1:0] prefix_s10;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0]              span_s10;
  logic [NUM_LEVELS-1:0]                                  max_enable_s10;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0]              limit_amount_s10;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0]              count_s10;
  logic [NUM_LEVELS-1:0]                                  timeout_one_s10;
  logic [NUM_LEVELS-1:0]                                  word_valid_s10;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0]              start_s10;
  logic [NUM_LEVELS-1:0][      OFFSET_W+1:0]              start_span_s10;
  logic [NUM_LEVELS-1:0][      OFFSET_W+1:0]              start_reach_s10;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [WORD_W-1:0][COUNT_W-1:0] sum;
      for (int offset = 0; offset < WORD_W; offset++) begin
        sum[offset] = COUNT_W'(cond_entry_cond_s9[level][offset]);
      end
      for (int step = 1; step < WORD_W; step = step * 2) begin
        for (int offset = WORD_W - 1; offset >= step; offset--) begin
          sum[offset] = sum[offset] + sum[offset-step];
        end
      end
      prefix[level] = sum;
    end
  end

  always_ff @(posedge clk) begin
    cond_s10   <= cond_entry_cond_s9;
    prefix_s10 <= prefix;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_s10         <= '0;
      max_enable_s10   <= '0;
      limit_amount_s10 <= '0;
      count_s10        <= '0;
      timeout_one_s10  <= '0;
      word_valid_s10   <= '0;
      start_s10        <= {NUM_LEVELS{WINDOW_START_W'(WORD_W)}};
      start_span_s10   <= '0;
      start_reach_s10  <= '0;
    end else begin
      span_s10       <= top_entry_span_s9;
      max_enable_s10 <= top_entry_max_enable_s9;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        limit_amount_s10[level] <= top_entry_max_enable_s9[level] ?
                                   top_entry_max_s9[level] + (OFFSET_W + 1)'(1) : (OFFSET_W + 1)'(WORD_W + 1);
      end
      count_s10       <= top_entry_count_s9;
      timeout_one_s10 <= top_entry_timeout_one_s9;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        logic [OFFSET_W:0] amount;
        amount = top_entry_max_enable_s9[level] ? top_entry_max_s9[level] + (OFFSET_W + 1)'(1) :
                                                  (OFFSET_W + 1)'(WORD_W + 1);
        word_valid_s10[level] <= top_entry_start_s9[level] != WINDOW_START_W'(WORD_W);
        start_s10[level] <= top_entry_start_s9[level];
        start_span_s10[level]  <= (OFFSET_W + 2)'(top_entry_start_s9[level]) +
                                  (OFFSET_W + 2)'(top_entry_span_s9[level]);
        start_reach_s10[level] <= (OFFSET_W + 2)'(amount) + (OFFSET_W + 2)'(top_entry_start_s9[level]);
      end
    end
  end

  // stage 11: count target and window of a fresh entry at every offset
  logic [NUM_LEVELS-1:0][  WORD_W:0][ COUNT_W-1:0] prior;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] prior_low;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] prior_limit;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][TARGET_W-1:0] target;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][  OFFSET_W:0] limit;
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               expire;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] low_held;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] limit_held;

  function automatic logic [COUNT_W-1:0] pick_of(logic [WORD_W:0][COUNT_W-1:0] table_in,
                                                 logic [OFFSET_W+1:0] amount);
    pick_of = table_in[WORD_W];
    for (int k = 0; k < WORD_W; k++) begin
      if (amount == (OFFSET_W + 2)'(k)) pick_of = table_in[k];
    end
  endfunction

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_window
    always_comb begin
      prior[level][0] = '0;
      for (int offset = 1; offset <= WORD_W; offset++) begin
        prior[level][offset] = prefix_s10[level][offset-1];
      end
    end

    pho_seq_shift u_shift_low (
        .shift_table (prior[level]),
        .shift_amount(span_s10[level]),
        .shift_result(prior_low[level])
    );

    pho_seq_shift u_shift_limit (
        .shift_table (prior[level]),
        .shift_amount(limit_amount_s10[level]),
        .shift_result(prior_limit[level])
    );

    // An entry below the start measures from the start, because every position below it is
    // held there, so those rows take the row of the start, picked beside the shifters.
    always_comb begin
      logic [ COUNT_W-1:0] start_low;
      logic [ COUNT_W-1:0] start_limit;
      logic [TARGET_W-1:0] start_target;
      logic [  OFFSET_W:0] start_bound;
      logic                start_expire;

      start_low = pick_of(prior[level], start_span_s10[level]);
      start_limit = pick_of(prior[level], start_reach_s10[level]);
      start_target = TARGET_W'(count_s10[level]) + TARGET_W'(start_low);
      start_bound  = (start_reach_s10[level] > (OFFSET_W + 2)'(WORD_W)) ? FULL :
                                                                        start_reach_s10[level][OFFSET_W:0];
      start_expire = max_enable_s10[level] && word_valid_s10[level] &&
                     start_reach_s10[level] < (OFFSET_W + 2)'(WORD_W);
      for (int offset = 0; offset < WORD_W; offset++) begin
        logic [OFFSET_W+1:0] reach;
        reach = (OFFSET_W + 2)'(offset) + (OFFSET_W + 2)'(limit_amount_s10[level]);
        if ((OFFSET_W + 1)'(offset) < start_s10[level]) begin
          target[level][offset]     = start_target;
          limit[level][offset]      = start_bound;
          expire[level][offset]     = start_expire;
          low_held[level][offset]   = start_low;
          limit_held[level][offset] = start_limit;
        end else begin
          target[level][offset] = TARGET_W'(count_s10[level]) + TARGET_W'(prior_low[level][offset]);
          limit[level][offset] = (reach > (OFFSET_W + 2)'(WORD_W)) ? FULL : reach[OFFSET_W:0];
          expire[level][offset] = max_enable_s10[level] && word_valid_s10[level] &&
                                  reach < (OFFSET_W + 2)'(WORD_W);
          low_held[level][offset] = prior_low[level][offset];
          limit_held[level][offset] = prior_limit[level][offset];
        end
      end
    end
  end

  logic [NUM_LEVELS-1:0][WORD_W-1:0]               cond_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] prefix_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][TARGET_W-1:0] target_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][  OFFSET_W:0] limit_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] prior_low_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][ COUNT_W-1:0] prior_limit_s11;
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               expire_s11;
  logic [NUM_LEVELS-1:0]                           timeout_one_s11;
  logic [NUM_LEVELS-1:0]                           word_valid_s11;

  always_ff @(posedge clk) begin
    cond_s11        <= cond_s10;
    prefix_s11      <= prefix_s10;
    target_s11      <= target;
    limit_s11       <= limit;
    prior_low_s11   <= low_held;
    prior_limit_s11 <= limit_held;
    expire_s11      <= expire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_one_s11 <= '0;
      word_valid_s11  <= '0;
    end else begin
      timeout_one_s11 <= timeout_one_s10;
      word_valid_s11  <= word_valid_s10;
    end
  end

  // stage 12: completion of a fresh entry, one compare per later offset
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               done;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] done_offset;
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               restart;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        done[level][offset]        = 1'b0;
        done_offset[level][offset] = '0;
        for (int later = offset + MIN_DISTANCE_UI; later < WORD_W; later++) begin
          logic hit;
          hit = word_valid_s11[level] && cond_s11[level][later] &&
                TARGET_W'(prefix_s11[level][later]) == target_s11[level][offset] &&
                (OFFSET_W + 1)'(later) < limit_s11[level][offset];
          done[level][offset] = done[level][offset] | hit;
          done_offset[level][offset] = done_offset[level][offset] | ({OFFSET_W{hit}} & OFFSET_W'(later));
        end
        restart[level][offset] = !done[level][offset] && (expire_s11[level][offset] || timeout_one_s11[level]);
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_top_cond_s12   <= cond_s11;
    entry_top_prefix_s12 <= prefix_s11;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        entry_top_fresh_count_s12[level][offset] <=
            (word_valid_s11[level] && prior_limit_s11[level][offset] > prior_low_s11[level][offset]) ?
            prior_limit_s11[level][offset] - prior_low_s11[level][offset] : '0;
      end
    end
    entry_compose_done_s12    <= done;
    entry_compose_offset_s12  <= done_offset;
    entry_compose_restart_s12 <= restart;
  end

endmodule
