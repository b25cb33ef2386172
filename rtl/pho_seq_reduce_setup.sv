module pho_seq_reduce_setup
  import pho_pkg::*;
(
    input  logic                 [NUM_LEVELS-1:0][COUNTER_W-1:0] cfg_loop_count,
    input  logic                 [NUM_LEVELS-1:0][TIMEOUT_W-1:0] cfg_loop_timeout,
    input  logic                 [NUM_LEVELS-1:0]                loop_setup_level_hot,
    output pho_seq_entry_count_t                                 setup_reduce_count
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned TARGET_W = SEQ_TARGET_W;
  localparam int unsigned REMAINING_HIGH_W = COUNTER_W - TARGET_W;
  localparam int unsigned CYCLES_LOW_W = OFFSET_W + 1;
  localparam int unsigned CYCLES_HIGH_W = TIMEOUT_W - CYCLES_LOW_W;
  localparam int unsigned MIDDLE_W = TARGET_W - COUNT_W;

  // count and timeout of a fresh or boundary entry, split where the loop selects them
  always_comb begin
    setup_reduce_count.count_low         = '0;
    setup_reduce_count.count_middle_less = '0;
    setup_reduce_count.count_middle_zero = 1'b0;
    setup_reduce_count.count_high        = '0;
    setup_reduce_count.count_high_less   = '0;
    setup_reduce_count.count_high_least  = '0;
    setup_reduce_count.count_high_zero   = 1'b0;
    setup_reduce_count.count_high_one    = 1'b0;
    setup_reduce_count.fresh_cycles      = '0;
    setup_reduce_count.fresh_cycles_less = '0;
    setup_reduce_count.fresh_cycles_zero = 1'b0;
    setup_reduce_count.bound_cycles      = '0;
    setup_reduce_count.bound_cycles_less = '0;
    setup_reduce_count.bound_cycles_zero = 1'b0;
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
      if (loop_setup_level_hot[level]) begin
        setup_reduce_count.count_low = setup_reduce_count.count_low | cfg_loop_count[level][TARGET_W-1:0];
        setup_reduce_count.count_middle_less = setup_reduce_count.count_middle_less | (cfg_loop_count[level][TARGET_W-1:COUNT_W] - MIDDLE_W'(1));
        setup_reduce_count.count_middle_zero = setup_reduce_count.count_middle_zero | (cfg_loop_count[level][TARGET_W-1:COUNT_W] == '0);
        setup_reduce_count.count_high = setup_reduce_count.count_high | high;
        setup_reduce_count.count_high_less = setup_reduce_count.count_high_less | (high - REMAINING_HIGH_W'(1));
        setup_reduce_count.count_high_least = setup_reduce_count.count_high_least | (high - REMAINING_HIGH_W'(2));
        setup_reduce_count.count_high_zero = setup_reduce_count.count_high_zero | (high == '0);
        setup_reduce_count.count_high_one = setup_reduce_count.count_high_one | (high == REMAINING_HIGH_W'(1));
        if (!fresh_none) begin
          setup_reduce_count.fresh_cycles = setup_reduce_count.fresh_cycles | {fresh_borrow ? upper_less : upper, lower - CYCLES_LOW_W'(2)};
        end
        setup_reduce_count.fresh_cycles_less = setup_reduce_count.fresh_cycles_less | (fresh_borrow ? upper_least : upper_less);
        setup_reduce_count.fresh_cycles_zero = setup_reduce_count.fresh_cycles_zero | fresh_none | (fresh_borrow ? upper_one : upper_zero);
        if (!bound_none) begin
          setup_reduce_count.bound_cycles = setup_reduce_count.bound_cycles | {bound_borrow ? upper_less : upper, lower - CYCLES_LOW_W'(1)};
        end
        setup_reduce_count.bound_cycles_less = setup_reduce_count.bound_cycles_less | (bound_borrow ? upper_least : upper_less);
        setup_reduce_count.bound_cycles_zero = setup_reduce_count.bound_cycles_zero | bound_none | (bound_borrow ? upper_one : upper_zero);
      end
    end
  end


endmodule
