module pho_deskew_group_ctrl
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned CONSUME_W = 3,
    parameter int unsigned LEAD_W    = SKEW_W + 1,
    parameter int unsigned COUNT_W   = TIMESTAMP_W - OFFSET_W,
    parameter int unsigned TERM_W    = OFFSET_W + 2
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        cfg_group_active_s1,
    input  logic                                                        cfg_group_accept_s1,
    input  logic                                                        cfg_group_realign_s1,
    input  logic                                                        cfg_group_active_s2,
    input  logic                                                        cfg_group_accept_s2,
    input  logic                                                        cfg_group_realign_s2,
    input  logic                                                        cfg_group_auto_realign,
    input  logic              [MARKER_PERIOD_W-1:0]                     cfg_group_period,
    input  logic                                                        cfg_group_period_refused,
    input  logic                                                        cfg_group_overlap_refused,
    input  logic              [      NUM_LANES-1:0]                     cfg_group_member_s2,
    input  logic              [      NUM_LANES-1:0]                     lane_group_hit_s2,
    input  logic              [      NUM_LANES-1:0]                     lane_group_mismatch_s2,
    input  logic              [      NUM_LANES-1:0]                     ingress_group_down_s2,
    input  logic              [      NUM_LANES-1:0]                     fifo_group_overflow_s2,
    input  logic              [      NUM_LANES-1:0][(1<<CONSUME_W)-2:0] fifo_group_ready_s2,
    input  logic              [      NUM_LANES-1:0][(1<<CONSUME_W)-2:0] fifo_group_adjusted_s2,
    input  logic              [      NUM_LANES-1:0][(1<<CONSUME_W)-2:0] fifo_group_rewound_s2,
    input  logic                                                        lane_group_first_start_s2,
    input  logic              [                1:0]                     lane_group_first_back_s2,
    input  logic              [        COUNT_W-1:0]                     lane_group_first_count_s2,
    input  logic                                                        rank_group_limit_fail,
    input  logic                                                        rank_group_rewind,
    input  logic              [         OFFSET_W:0]                     rank_group_delta,
    input  logic              [         LEAD_W-1:0]                     rank_group_lead,
    input  logic              [     LANE_IDX_W-1:0]                     rank_group_ref_lane,
    input  logic              [       OFFSET_W-1:0]                     rank_group_phase,
    input  logic              [                1:0]                     rank_group_back,
    input  logic              [         TERM_W-1:0]                     rank_group_term,
    output logic                                                        group_lane_search_s2,
    output logic                                                        group_lane_fresh_s2,
    output logic                                                        group_lane_keep_s2,
    output logic                                                        group_lane_clear_s2,
    output logic                                                        group_lane_locked_s1,
    output logic                                                        group_fifo_hold_s2,
    output logic              [      CONSUME_W-1:0]                     group_fifo_consume_s2,
    output logic                                                        group_fifo_rewind_s2,
    output logic                                                        group_rank_settle_s2,
    output logic                                                        group_rank_first_s2,
    output logic                                                        group_rank_last_s2,
    output logic                                                        group_shift_valid_s2,
    output logic                                                        group_shift_first_s2,
    output logic                                                        group_check_locked,
    output logic                                                        group_check_lost,
    output logic              [         OFFSET_W:0]                     group_check_frontier,
    output logic              [       OFFSET_W-1:0]                     group_check_offset,
    output logic              [         TERM_W-1:0]                     group_window_term_s1,
    output logic              [                1:0]                     group_window_step_s1,
    output logic              [ WINDOW_START_W-1:0]                     group_window_start_s2,
    output logic                                                        group_window_first_s2,
    output pho_group_align_t                                            group_merge_align_s3,
    output pho_group_status_t                                           group_regs_status
);

  localparam int unsigned CONSUME_MAX = (1 << CONSUME_W) - 1;
  localparam int unsigned WINDOW_W = $clog2(SEARCH_WINDOW_CYCLES + 1);
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES);
  localparam int unsigned CONSUMED_W = 6;
  localparam int unsigned ADJUST_W = CONSUMED_W + 2;
  localparam int unsigned STEP_W = CONSUME_W + 2;
  localparam int unsigned CORRECTION_W = STEP_W + OFFSET_W + 2;
  localparam int unsigned BASE_LOW_W = 8;
  localparam int unsigned BASE_HIGH_W = COUNT_W - BASE_LOW_W;
  localparam int unsigned SMALL_W = ((LEAD_W + 1) > CORRECTION_W) ? LEAD_W + 1 : CORRECTION_W;
  localparam int unsigned MONITOR_LOW_W = CONSUME_W + 1;

  pho_align_state_e                       state_q;
  pho_align_state_e                       state_live_q;
  pho_align_state_e                       state_live_next;
  pho_align_state_e                       state_now;
  pho_align_state_e                       state_next;
  logic                                   window_open_q;
  logic             [       WINDOW_W-1:0] window_count_q;
  logic             [       SETTLE_W-1:0] settle_count_q;
  logic                                   check_q;
  logic                                   check_live_q;
  logic                                   check_live_next;
  logic                                   first_q;
  logic                                   lost_q;
  logic                                   pending_q;
  logic             [MARKER_PERIOD_W-1:0] monitor_q;
  logic             [     CONSUMED_W-1:0] consumed_q;
  logic             [       OFFSET_W-1:0] phase_q;
  logic             [     LANE_IDX_W-1:0] ref_lane_q;

  logic                                   window_open_next;
  logic             [       WINDOW_W-1:0] window_count_next;
  logic             [       SETTLE_W-1:0] settle_count_next;
  logic                                   check_next;
  logic                                   first_next;
  logic                                   lost_next;
  logic                                   pending_next;
  logic             [MARKER_PERIOD_W-1:0] monitor_next;
  logic             [     CONSUMED_W-1:0] consumed_next;

  logic                                   restart;
  logic                                   searching;
  logic                                   settling;
  logic                                   locked_now;
  logic                                   checking;
  logic                                   rewind;
  logic                                   window_open;
  logic                                   all_hit;
  logic                                   any_hit;
  logic             [    CONSUME_MAX-1:0] ready_all;
  logic             [      CONSUME_W-1:0] consume_ready;
  logic             [      CONSUME_W-1:0] consume;
  logic                                   pop_ready;
  logic                                   pop;
  logic signed      [       ADJUST_W-1:0] monitor_adjust;
  logic             [MARKER_PERIOD_W-1:0] monitor_base;
  logic                                   monitor_zero;
  logic             [MARKER_PERIOD_W-1:0] monitor_stepped;
  logic                                   check_pop;
  logic                                   mismatch_any;
  logic                                   down_any;
  logic                                   overflow_any;
  logic                                   loss;
  logic                                   lost_now;
  logic                                   error;
  logic                                   clear;
  logic                                   first_word;

  logic             [        COUNT_W-1:0] base_q;
  logic             [     BASE_LOW_W-1:0] base_low_q;
  logic             [    BASE_HIGH_W-1:0] base_high_q;
  logic             [    BASE_HIGH_W-1:0] base_high_next;
  logic             [                1:0] base_carry_q;
  logic             [       BASE_LOW_W:0] base_low_sum;
  logic             [         STEP_W-1:0] base_low_step;
  logic             [     BASE_LOW_W-1:0] base_low_from;
  logic                                   start_pending_q;
  logic             [        COUNT_W-1:0] start_count_q;
  logic             [                1:0] start_back_q;
  logic             [         STEP_W-1:0] base_step;
  logic             [         STEP_W-1:0] step_q;
  logic             [         STEP_W-1:0] step_previous_q;
  logic             [   CORRECTION_W-1:0] correction;
  logic             [    TIMESTAMP_W-1:0] ui_locked;
  logic             [    TIMESTAMP_W-1:0] ui_open;
  pho_group_align_t                       align_q;
  logic             [         TERM_W-1:0] term_base;
  logic             [                1:0] term_step;
  logic             [                1:0] term_step_q;
  logic             [         OFFSET_W:0] term_q;
  logic             [         OFFSET_W:0] term_next;
  logic             [       OFFSET_W-1:0] term_previous_q;
  logic             [         OFFSET_W:0] frontier;
  logic             [       OFFSET_W-1:0] frontier_phase;
  logic             [       OFFSET_W-1:0] word_offset;
  logic             [ WINDOW_START_W-1:0] window_start;
  logic             [   CORRECTION_W-1:0] frontier_correction;
  logic             [    TIMESTAMP_W-1:0] ui_frontier;
  logic                                   loss_event_q;
  logic                                   error_event_q;

  // a step of one up or down as flips of the bits whose lower bits are all ones or all zeros
  // the prefixes are formed in doubling spans, which keeps a carry chain off the wide counts
  function automatic logic [TIMESTAMP_W-1:0] step_one(input logic [TIMESTAMP_W-1:0] value,
                                                      input logic up, input logic down);
    logic [TIMESTAMP_W-1:0] ones;
    logic [TIMESTAMP_W-1:0] zeros;
    ones  = {value[TIMESTAMP_W-2:0], 1'b1};
    zeros = {~value[TIMESTAMP_W-2:0], 1'b1};
    for (int span = 1; span < TIMESTAMP_W; span = span * 2) begin
      ones  = ones & ((ones << span) | ((TIMESTAMP_W'(1) << span) - TIMESTAMP_W'(1)));
      zeros = zeros & ((zeros << span) | ((TIMESTAMP_W'(1) << span) - TIMESTAMP_W'(1)));
    end
    return value ^ (({TIMESTAMP_W{up}} & ones) | ({TIMESTAMP_W{down}} & zeros));
  endfunction

  // a wide count plus a small signed value, with the upper part chosen by the low carry
  function automatic logic [TIMESTAMP_W-1:0] add_small(input logic [TIMESTAMP_W-1:0] wide,
                                                       input logic [SMALL_W-1:0] offset);
    logic [              SMALL_W:0] low;
    logic [TIMESTAMP_W-SMALL_W-1:0] high;
    logic [TIMESTAMP_W-SMALL_W-1:0] high_up;
    logic [TIMESTAMP_W-SMALL_W-1:0] high_down;
    low       = {1'b0, wide[SMALL_W-1:0]} + {1'b0, offset};
    high      = wide[TIMESTAMP_W-1:SMALL_W];
    high_up   = (TIMESTAMP_W - SMALL_W)'(step_one(TIMESTAMP_W'(high), 1'b1, 1'b0));
    high_down = (TIMESTAMP_W - SMALL_W)'(step_one(TIMESTAMP_W'(high), 1'b0, 1'b1));
    unique case ({
      offset[SMALL_W-1], low[SMALL_W]
    })
      2'b01:   high = high_up;
      2'b10:   high = high_down;
      default: high = wide[TIMESTAMP_W-1:SMALL_W];
    endcase
    return {high, low[SMALL_W-1:0]};
  endfunction

  // state seen by this reference cycle
  assign restart = cfg_group_active_s2 && (cfg_group_accept_s2 ||
      (cfg_group_realign_s2 && (state_q != ALIGN_DISABLED)) || (check_q && rank_group_limit_fail));

  // the enable, grant and realign of the cycle are applied a cycle ahead from their stage 1
  // copies, so that only the limit check of the lock is left after the register; check_q is
  // set only with the next state LOCKED
  always_comb begin
    if (check_q && rank_group_limit_fail && (state_live_q == ALIGN_LOCKED)) begin
      state_now = ALIGN_SEARCH;
    end else begin
      state_now = state_live_q;
    end
  end

  assign searching   = state_now == ALIGN_SEARCH;
  assign settling    = state_now == ALIGN_SETTLE;
  assign locked_now  = state_now == ALIGN_LOCKED;
  // check_q is only set on the way into LOCKED, so the flops give the first locked cycle directly
  // check_live_q is check_q with the settings of the same cycle, registered from their stage 1
  // copies, because the rewind is on the path of the head read and check_q drives many selects
  assign checking    = check_live_q && !rank_group_limit_fail;
  assign rewind      = checking && rank_group_rewind;
  assign window_open = window_open_q && !restart;

  // marker hits of the search
  assign all_hit     = (&(lane_group_hit_s2 | ~cfg_group_member_s2)) && (|cfg_group_member_s2);
  assign any_hit     = |(lane_group_hit_s2 & cfg_group_member_s2);

  // pop when every lane holds the word it needs
  // a lane applies its adjust only while locked, and the rewind follows the lock, so the lanes
  // are combined for each case first and the late state and rewind only pick one
  always_comb begin
    logic [CONSUME_MAX-1:0] ready_plain;
    logic [CONSUME_MAX-1:0] ready_adjust;
    logic [CONSUME_MAX-1:0] ready_rewind;
    ready_plain  = '1;
    ready_adjust = '1;
    ready_rewind = '1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (cfg_group_member_s2[lane]) begin
        ready_plain &= fifo_group_ready_s2[lane];
        ready_adjust &= fifo_group_adjusted_s2[lane];
        ready_rewind &= fifo_group_rewound_s2[lane];
      end
    end
    if (rewind) begin
      ready_all = ready_rewind;
    end else if (state_q == ALIGN_LOCKED) begin
      ready_all = ready_adjust;
    end else begin
      ready_all = ready_plain;
    end
    consume_ready = '0;
    for (int count = 0; count < CONSUME_MAX; count++) begin
      if (ready_all[count]) begin
        consume_ready = CONSUME_W'(count + 1);
      end
    end
  end

  assign pop_ready = (state_q == ALIGN_LOCKED) && (consume_ready != '0);
  assign consume = (settling || locked_now) ? consume_ready : '0;
  assign pop = locked_now && (consume_ready != '0);

  // marker monitor and loss of alignment
  // the first count after lock is the period plus a narrow signed adjustment, so its zero test
  // is an equality with the negated adjustment and the wide add stays off the check path
  assign monitor_adjust = ADJUST_W'(rank_group_back) + ADJUST_W'(rank_group_rewind) -
      ADJUST_W'(consumed_q);
  assign monitor_zero = check_q ?
      (cfg_group_period == MARKER_PERIOD_W'(-monitor_adjust)) : (monitor_q == '0);
  // the stepped count is used only while locked, where the pop count is not gated by the state
  // the late pop count is taken from the low bits only, and their borrow picks the upper part
  assign monitor_base = check_q ? cfg_group_period + MARKER_PERIOD_W'(monitor_adjust) : monitor_q;

  always_comb begin
    logic [                  MONITOR_LOW_W:0] low;
    logic [MARKER_PERIOD_W-MONITOR_LOW_W-1:0] high;
    logic [MARKER_PERIOD_W-MONITOR_LOW_W-1:0] high_down;
    low             = {1'b0, monitor_base[MONITOR_LOW_W-1:0]} - (MONITOR_LOW_W + 1)'(consume_ready);
    high            = monitor_base[MARKER_PERIOD_W-1:MONITOR_LOW_W];
    high_down       = (MARKER_PERIOD_W - MONITOR_LOW_W)'(step_one(TIMESTAMP_W'(high), 1'b0, 1'b1));
    monitor_stepped = {low[MONITOR_LOW_W] ? high_down : high, low[MONITOR_LOW_W-1:0]};
  end
  assign check_pop = pop_ready && (cfg_group_period != '0) && monitor_zero;
  assign mismatch_any = |(lane_group_mismatch_s2 & cfg_group_member_s2);
  assign down_any = |(ingress_group_down_s2 & cfg_group_member_s2);
  assign overflow_any = |(fifo_group_overflow_s2 & cfg_group_member_s2);
  assign loss = cfg_group_active_s2 && (state_q == ALIGN_LOCKED) && !lost_q &&
      !(check_q && rank_group_limit_fail) &&
      ((check_pop && (pending_q || mismatch_any)) || down_any || overflow_any);
  assign lost_now = locked_now && (lost_q || loss);
  assign first_word = pop && (first_q || checking);

  // next state
  always_comb begin
    state_next        = state_now;
    window_open_next  = 1'b0;
    window_count_next = window_count_q;
    settle_count_next = settle_count_q;
    check_next        = 1'b0;
    first_next        = 1'b0;
    lost_next         = 1'b0;
    pending_next      = 1'b0;
    monitor_next      = monitor_q;
    consumed_next     = consumed_q;
    error             = 1'b0;
    clear             = 1'b0;
    unique case (state_now)
      ALIGN_SEARCH: begin
        if (all_hit) begin
          state_next        = ALIGN_SETTLE;
          settle_count_next = '0;
          consumed_next     = '0;
        end else if (window_open) begin
          if (window_count_q == WINDOW_W'(SEARCH_WINDOW_CYCLES - 1)) begin
            error = 1'b1;
            clear = 1'b1;
          end else begin
            window_open_next  = 1'b1;
            window_count_next = window_count_q + 1'b1;
          end
        end else if (any_hit) begin
          window_open_next  = 1'b1;
          window_count_next = '0;
        end
      end
      ALIGN_SETTLE: begin
        pending_next = pending_q || mismatch_any;
        consumed_next = (consumed_q > CONSUMED_W'((1 << CONSUMED_W) - 1 - CONSUME_MAX)) ?
            consumed_q : consumed_q + CONSUMED_W'(consume);
        if (overflow_any) begin
          state_next = ALIGN_SEARCH;
          error      = 1'b1;
          clear      = 1'b1;
        end else if (settle_count_q == SETTLE_W'(SETTLE_CYCLES - 1)) begin
          state_next = ALIGN_LOCKED;
          check_next = 1'b1;
        end else begin
          settle_count_next = settle_count_q + 1'b1;
        end
      end
      ALIGN_LOCKED: begin
        first_next   = (first_q || checking) && !pop;
        pending_next = !check_pop && (pending_q || mismatch_any);
        monitor_next = check_pop ? cfg_group_period - 1'b1 : monitor_stepped;
        lost_next    = lost_q || loss;
        if ((lost_q || loss) && cfg_group_auto_realign) begin
          state_next = ALIGN_SEARCH;
          clear      = 1'b1;
          lost_next  = 1'b0;
        end
      end
      default: begin
        state_next = ALIGN_DISABLED;
      end
    endcase
  end

  // state and check flag of the next cycle with its stage 1 settings applied
  assign check_live_next = check_next && cfg_group_active_s1 && !cfg_group_accept_s1 &&
      !cfg_group_realign_s1;

  always_comb begin
    logic restart_next;
    restart_next = cfg_group_accept_s1 || (cfg_group_realign_s1 && (state_next != ALIGN_DISABLED));
    if (!cfg_group_active_s1) begin
      state_live_next = ALIGN_DISABLED;
    end else if (restart_next) begin
      state_live_next = ALIGN_SEARCH;
    end else begin
      state_live_next = state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ALIGN_DISABLED;
      state_live_q   <= ALIGN_DISABLED;
      window_open_q  <= 1'b0;
      window_count_q <= '0;
      settle_count_q <= '0;
      check_q        <= 1'b0;
      check_live_q   <= 1'b0;
      first_q        <= 1'b0;
      lost_q         <= 1'b0;
      pending_q      <= 1'b0;
      monitor_q      <= '0;
      consumed_q     <= '0;
      phase_q        <= '0;
      ref_lane_q     <= '0;
    end else begin
      state_q        <= state_next;
      state_live_q   <= state_live_next;
      window_open_q  <= window_open_next;
      window_count_q <= window_count_next;
      settle_count_q <= settle_count_next;
      check_q        <= check_next;
      check_live_q   <= check_live_next;
      first_q        <= first_next;
      lost_q         <= lost_next;
      pending_q      <= pending_next;
      monitor_q      <= monitor_next;
      consumed_q     <= consumed_next;
      if (checking) begin
        phase_q    <= rank_group_phase;
        ref_lane_q <= rank_group_ref_lane;
      end
    end
  end

  // words of the first lane before its read pointer, two cycles late
  // the low part takes the step of the last cycle and passes its carry or borrow to the high part
  // a cycle later, and base_q is the sum of both parts a cycle after that, so that no adder wider
  // than the low part sees a value formed in the same cycle; the first lane's hit is taken a cycle
  // late, and the count is read only when locked, at least 17 cycles after a hit
  assign base_step = STEP_W'(consume) - STEP_W'(rewind);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
    end else begin
      start_pending_q <= lane_group_first_start_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_group_first_start_s2) begin
      start_count_q <= lane_group_first_count_s2;
      start_back_q  <= lane_group_first_back_s2;
    end
  end

  always_comb begin
    if (start_pending_q) begin
      base_low_from = start_count_q[BASE_LOW_W-1:0];
      base_low_step = step_q - STEP_W'(start_back_q) - STEP_W'(1);
    end else begin
      base_low_from = base_low_q;
      base_low_step = step_q;
    end
    base_low_sum = {1'b0, base_low_from} + {1'b0, BASE_LOW_W'(signed'(base_low_step))};
  end

  assign base_high_next = BASE_HIGH_W'(step_one(
      TIMESTAMP_W'(base_high_q), base_carry_q == 2'b01, base_carry_q == 2'b11
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_low_q      <= '0;
      base_high_q     <= '0;
      base_carry_q    <= '0;
      base_q          <= '0;
      step_q          <= '0;
      step_previous_q <= '0;
    end else begin
      base_low_q <= base_low_sum[BASE_LOW_W-1:0];
      // a negative step borrows where a positive one would carry
      unique case ({
        base_low_step[STEP_W-1], base_low_sum[BASE_LOW_W]
      })
        2'b01:   base_carry_q <= 2'b01;
        2'b10:   base_carry_q <= 2'b11;
        default: base_carry_q <= 2'b00;
      endcase
      if (start_pending_q) begin
        base_high_q <= start_count_q[COUNT_W-1:BASE_LOW_W];
      end else begin
        base_high_q <= base_high_next;
      end
      base_q          <= {base_high_next, base_low_q};
      step_q          <= lane_group_first_start_s2 ? '0 : base_step;
      step_previous_q <= step_q;
    end
  end

  // first lane UI count
  // the first lane's words before its read pointer are its word count less its FIFO level
  assign correction = ((CORRECTION_W'(signed'(step_q)) + CORRECTION_W'(signed'(step_previous_q))) <<
      OFFSET_W) +
      CORRECTION_W'(signed'(rank_group_delta)) - (CORRECTION_W'(rewind) << OFFSET_W);
  assign ui_locked = add_small({base_q, {OFFSET_W{1'b0}}}, SMALL_W'(signed'(correction)));
  assign ui_open = add_small(
      {lane_group_first_count_s2, {OFFSET_W{1'b0}}}, -SMALL_W'(signed'(rank_group_lead))
  );

  // frontier window
  // r = F - 32n, n the first aligned word not delivered before this cycle, is the group's
  // min over its lanes of (32 level - marker phase) plus p, with the word given back by a rewind.
  // The rank gives the min for the levels of two cycles on without their pops and rewinds; the
  // pop and rewind of the cycle before are added here from a register, those of this cycle as a
  // two-bit step on the upper bits, so that the late pop count only selects. r lies in 0 to 63
  // while locked, so the term is kept modulo 128.
  assign term_base = rank_group_term + {term_step_q, {OFFSET_W{1'b0}}};
  assign term_step = 2'(rewind) - consume[1:0];
  assign term_next = {term_base[OFFSET_W] ^ term_step[0], term_base[OFFSET_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_step_q     <= '0;
      term_q          <= '0;
      term_previous_q <= '0;
    end else begin
      term_step_q     <= term_step;
      term_q          <= term_next;
      term_previous_q <= term_q[OFFSET_W-1:0];
    end
  end

  // r of this cycle, its phase, and the word offset e = F(T-1) - 32n, which is the phase of the
  // frontier of the cycle before; c = r - e and the window starts at s = 32 - c. The frontier
  // of t_end, the stream's start, is formed like every other, so the first locked cycle needs
  // no special case.
  assign frontier = (OFFSET_W + 1)'(rank_group_phase) + term_q + {rewind, {OFFSET_W{1'b0}}};
  assign frontier_phase = frontier[OFFSET_W-1:0];
  assign word_offset = rank_group_phase + term_previous_q;
  assign window_start = WINDOW_START_W'(WORD_W) + WINDOW_START_W'(word_offset) -
      WINDOW_START_W'(frontier);

  assign group_window_term_s1 = term_base;
  assign group_window_step_s1 = term_step;
  assign group_window_start_s2 = locked_now ? window_start : WINDOW_START_W'(WORD_W);
  assign group_window_first_s2 = checking;

  // first new UI, first_lane_ui + e, by the same small add
  assign frontier_correction = correction + CORRECTION_W'(word_offset);
  assign ui_frontier = add_small(
      {base_q, {OFFSET_W{1'b0}}}, SMALL_W'(signed'(frontier_correction))
  );

  // stage 3 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q       <= '0;
      // no window outside LOCKED
      align_q.start <= WINDOW_START_W'(WORD_W);
      loss_event_q  <= 1'b0;
      error_event_q <= 1'b0;
    end else begin
      align_q.state         <= state_now;
      align_q.word_valid    <= pop;
      align_q.first_word    <= first_word;
      align_q.lost          <= lost_now;
      align_q.byte_phase    <= checking ? rank_group_phase : locked_now ? phase_q : '0;
      align_q.ref_lane      <= checking ? rank_group_ref_lane : locked_now ? ref_lane_q : '0;
      align_q.first_lane_ui <= locked_now ? ui_locked : ui_open;
      align_q.start         <= group_window_start_s2;
      align_q.phase         <= locked_now ? frontier_phase : '0;
      align_q.word_offset   <= locked_now ? word_offset : '0;
      align_q.stream_first  <= checking;
      align_q.frontier_ui   <= locked_now ? ui_frontier : ui_open;
      loss_event_q          <= loss;
      error_event_q         <= error || (cfg_group_active_s2 && check_q && rank_group_limit_fail);
    end
  end

  assign group_lane_search_s2 = searching;
  assign group_lane_fresh_s2 = restart;
  assign group_lane_keep_s2 = (settling || locked_now) && !clear;
  assign group_lane_clear_s2 = clear;
  assign group_lane_locked_s1 = state_next == ALIGN_LOCKED;
  // a held group goes on reading its stored words, so an overflowing word is dropped
  assign group_fifo_hold_s2 = locked_now && !cfg_group_auto_realign;
  assign group_fifo_consume_s2 = consume;
  assign group_fifo_rewind_s2 = rewind;
  assign group_rank_settle_s2 = settling;
  assign group_rank_first_s2 = settle_count_q == '0;
  assign group_rank_last_s2 = settling && (settle_count_q == SETTLE_W'(SETTLE_CYCLES - 1));
  assign group_shift_valid_s2 = pop;
  assign group_shift_first_s2 = first_word;
  assign group_check_locked = locked_now;
  assign group_check_lost = lost_q;
  assign group_check_frontier = frontier;
  assign group_check_offset = word_offset;

  assign group_merge_align_s3 = align_q;

  assign group_regs_status.state = align_q.state;
  assign group_regs_status.byte_phase = phase_q;
  assign group_regs_status.ref_lane = ref_lane_q;
  assign group_regs_status.loss_event = loss_event_q;
  assign group_regs_status.error_event = error_event_q;
  assign group_regs_status.period_refused = cfg_group_period_refused;
  assign group_regs_status.overlap_refused = cfg_group_overlap_refused;

endmodule
