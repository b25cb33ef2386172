module pho_seq_reduce_count
  import pho_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_LEVELS-1:0][COUNTER_W-1:0] cfg_loop_count,
    input  logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0] cfg_loop_timeout,
    input  logic [ SEQ_MODES-1:0]                loop_count_mode_hot,
    input  logic [NUM_LEVELS-1:0]                loop_count_level_hot,
    input  logic [    OFFSET_W:0]                loop_count_step,
    input  logic [    OFFSET_W:0]                loop_count_stay_step,
    input  logic [    OFFSET_W:0]                loop_count_fresh_count,
    output logic [          10:0]                count_reduce_remaining,
    output logic                                 count_reduce_narrow,
    output logic                                 count_reduce_last
);


  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned TARGET_W = 11;
  localparam int unsigned REMAINING_HIGH_W = COUNTER_W - TARGET_W;
  localparam int unsigned CYCLES_LOW_W = OFFSET_W + 1;
  localparam int unsigned CYCLES_HIGH_W = TIMEOUT_W - CYCLES_LOW_W;
  localparam int unsigned MIDDLE_W = TARGET_W - COUNT_W;

  // Remaining count and cycles left of the current level, written every cycle and read only after a
  // cycle in which the level stayed. The borrow of a low part selects an upper part decremented a
  // cycle ahead, or the one loaded with the entry in the first word of a stay.
  logic                        count_stayed;
  logic [        TARGET_W-1:0] count_remaining_low;
  logic [REMAINING_HIGH_W-1:0] count_remaining_high;
  logic [REMAINING_HIGH_W-1:0] count_remaining_high_less;
  logic                        count_remaining_high_zero;
  logic [REMAINING_HIGH_W-1:0] count_remaining_high_less_ahead;
  logic                        count_remaining_high_zero_ahead;
  logic [    CYCLES_LOW_W-1:0] count_cycles_low;
  logic [   CYCLES_HIGH_W-1:0] count_cycles_high;
  logic [   CYCLES_HIGH_W-1:0] count_cycles_high_less;
  logic                        count_cycles_high_zero;
  logic [   CYCLES_HIGH_W-1:0] count_cycles_high_less_ahead;
  logic                        count_cycles_high_zero_ahead;

  // count and timeout of a fresh or boundary entry, split where the loop selects them
  logic [        TARGET_W-1:0] count_low;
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
  logic                        timeout_two;
  logic                        timeout_three;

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
    timeout_two       = 1'b0;
    timeout_three     = 1'b0;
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
      high         = cfg_loop_count[level][COUNTER_W-1:TARGET_W];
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
      if (loop_count_level_hot[level]) begin
        count_low = count_low | cfg_loop_count[level][TARGET_W-1:0];
        count_middle_less = count_middle_less | (cfg_loop_count[level][TARGET_W-1:COUNT_W] - MIDDLE_W'(1));
        count_middle_zero = count_middle_zero | (cfg_loop_count[level][TARGET_W-1:COUNT_W] == '0);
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
        timeout_two = timeout_two | (cfg_loop_timeout[level] == TIMEOUT_W'(2));
        timeout_three = timeout_three | (cfg_loop_timeout[level] == TIMEOUT_W'(3));
      end
    end
  end

  // counters of the next word
  logic [        TARGET_W-1:0] remaining_low;
  logic [REMAINING_HIGH_W-1:0] remaining_high;
  logic [REMAINING_HIGH_W-1:0] remaining_high_less;
  logic                        remaining_high_zero;
  logic [REMAINING_HIGH_W-1:0] remaining_high_less_now;
  logic                        remaining_high_zero_now;
  logic [    CYCLES_LOW_W-1:0] cycles_low;
  logic [   CYCLES_HIGH_W-1:0] cycles_high;
  logic [   CYCLES_HIGH_W-1:0] cycles_high_less;
  logic                        cycles_high_zero;
  logic [   CYCLES_HIGH_W-1:0] cycles_high_less_now;
  logic                        cycles_high_zero_now;

  always_comb begin
    logic        [        COUNT_W:0] remaining_step_low;
    logic        [     MIDDLE_W-1:0] remaining_middle_less;
    logic        [     TARGET_W-1:0] remaining_step;
    logic                            remaining_borrow;
    logic signed [      COUNT_W+1:0] entry_step_low;
    logic        [     TARGET_W-1:0] entry_step;
    logic                            entry_borrow;
    logic        [ CYCLES_LOW_W-1:0] stay_cycles_low;
    logic        [CYCLES_HIGH_W-1:0] stay_cycles_high;

    // A level that stays counts the step of the previous word's descriptor, which the loop holds
    // in its own register, so the step is taken from there and not through the window select.
    remaining_step_low = {1'b0, count_remaining_low[COUNT_W-1:0]} - {1'b0, loop_count_stay_step};
    remaining_middle_less = count_remaining_low[TARGET_W-1:COUNT_W] - MIDDLE_W'(1);
    remaining_step = {
      remaining_step_low[COUNT_W] ? remaining_middle_less : count_remaining_low[TARGET_W-1:COUNT_W],
      remaining_step_low[COUNT_W-1:0]
    };
    remaining_borrow = remaining_step_low[COUNT_W] && count_remaining_low[TARGET_W-1:COUNT_W] == '0;
    entry_step_low = $signed({2'b0, count_low[COUNT_W-1:0]}) - $signed({2'b0, loop_count_step}) -
        (loop_count_mode_hot[SEQ_MODE_FRESH] ? $signed({2'b0, loop_count_fresh_count}) : '0);
    entry_step = {
      entry_step_low < 0 ? count_middle_less : count_low[TARGET_W-1:COUNT_W],
      entry_step_low[COUNT_W-1:0]
    };
    entry_borrow = entry_step_low < 0 && count_middle_zero;
    remaining_high_less_now = count_stayed ? count_remaining_high_less_ahead : count_remaining_high_less;
    remaining_high_zero_now = count_stayed ? count_remaining_high_zero_ahead : count_remaining_high_zero;
    remaining_high_less = entry_borrow ? count_high_least : count_high_less;
    remaining_high_zero = entry_borrow ? count_high_one : count_high_zero;
    if (loop_count_mode_hot[SEQ_MODE_PERSIST]) begin
      remaining_low  = remaining_step;
      remaining_high = remaining_borrow ? remaining_high_less_now : count_remaining_high;
    end else begin
      remaining_low  = entry_step;
      remaining_high = entry_borrow ? count_high_less : count_high;
    end
    count_reduce_remaining = remaining_step;
    count_reduce_narrow = loop_count_mode_hot[SEQ_MODE_PERSIST] && remaining_high_zero_now &&
                         !count_remaining_low[TARGET_W-1];

    // cycles left, which stop at zero
    cycles_high_less_now = count_stayed ? count_cycles_high_less_ahead : count_cycles_high_less;
    cycles_high_zero_now = count_stayed ? count_cycles_high_zero_ahead : count_cycles_high_zero;
    stay_cycles_low = count_cycles_low;
    stay_cycles_high = count_cycles_high;
    if (count_cycles_low != '0) begin
      stay_cycles_low = count_cycles_low - CYCLES_LOW_W'(1);
    end else if (!cycles_high_zero_now) begin
      stay_cycles_low  = '1;
      stay_cycles_high = cycles_high_less_now;
    end
    cycles_low       = '0;
    cycles_high      = '0;
    cycles_high_less = bound_cycles_less;
    cycles_high_zero = bound_cycles_zero;
    if (loop_count_mode_hot[SEQ_MODE_FRESH]) begin
      cycles_high_less = fresh_cycles_less;
      cycles_high_zero = fresh_cycles_zero;
    end
    if (loop_count_mode_hot[SEQ_MODE_PERSIST]) begin
      cycles_low  = stay_cycles_low;
      cycles_high = stay_cycles_high;
    end
    if (loop_count_mode_hot[SEQ_MODE_FRESH]) begin
      cycles_low  = fresh_cycles[CYCLES_LOW_W-1:0];
      cycles_high = fresh_cycles[TIMEOUT_W-1:CYCLES_LOW_W];
    end
    if (loop_count_mode_hot[SEQ_MODE_BOUNDARY]) begin
      cycles_low  = bound_cycles[CYCLES_LOW_W-1:0];
      cycles_high = bound_cycles[TIMEOUT_W-1:CYCLES_LOW_W];
    end
    count_reduce_last = (loop_count_mode_hot[SEQ_MODE_PERSIST] && cycles_high_zero_now &&
                         count_cycles_low == CYCLES_LOW_W'(2)) ||
                        (loop_count_mode_hot[SEQ_MODE_FRESH] && timeout_three) ||
                        (loop_count_mode_hot[SEQ_MODE_BOUNDARY] && timeout_two);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_stayed              <= 1'b0;
      count_remaining_low       <= '0;
      count_remaining_high      <= '0;
      count_remaining_high_less <= '0;
      count_remaining_high_zero <= 1'b0;
      count_cycles_low          <= '0;
      count_cycles_high         <= '0;
      count_cycles_high_less    <= '0;
      count_cycles_high_zero    <= 1'b0;
    end else begin
      count_stayed              <= loop_count_mode_hot[SEQ_MODE_PERSIST];
      count_remaining_low       <= remaining_low;
      count_remaining_high      <= remaining_high;
      count_remaining_high_less <= remaining_high_less;
      count_remaining_high_zero <= remaining_high_zero;
      count_cycles_low          <= cycles_low;
      count_cycles_high         <= cycles_high;
      count_cycles_high_less    <= cycles_high_less;
      count_cycles_high_zero    <= cycles_high_zero;
    end
  end

  // upper parts of the counters decremented a cycle ahead, read only once a level has stayed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_remaining_high_less_ahead <= '0;
      count_remaining_high_zero_ahead <= 1'b0;
      count_cycles_high_less_ahead    <= '0;
      count_cycles_high_zero_ahead    <= 1'b0;
    end else begin
      count_remaining_high_less_ahead <= count_remaining_high - REMAINING_HIGH_W'(1);
      count_remaining_high_zero_ahead <= count_remaining_high == '0;
      count_cycles_high_less_ahead    <= count_cycles_high - CYCLES_HIGH_W'(1);
      count_cycles_high_zero_ahead    <= count_cycles_high == '0;
    end
  end

endmodule
