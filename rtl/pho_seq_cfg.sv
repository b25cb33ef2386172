module pho_seq_cfg
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input pho_level_cfg_t [NUM_LEVELS-1:0] regs_seq_level_cfg,
    input pho_seq_cfg_t regs_seq_cfg,
    input pho_match_cfg_t [NUM_LANE_MATCHERS-1:0] regs_seq_match_cfg,
    input pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_seq_group_cfg,
    input logic top_cfg_load_cond,
    input logic top_cfg_load_next,
    input logic top_cfg_load_reduce,
    input logic top_cfg_load_loop,
    output pho_selector_cfg_t [NUM_LEVELS-1:0][NUM_SELECTORS-1:0] cfg_cond_selector,
    output logic [NUM_LEVELS-1:0][(1<<NUM_SELECTORS)-1:0] cfg_cond_truth_table,
    output logic [NUM_LEVELS-1:0][OFFSET_W:0] cfg_cond_span,
    output logic [NUM_LEVELS-1:0] cfg_cond_max_enable,
    output logic [NUM_LEVELS-1:0][OFFSET_W:0] cfg_cond_max,
    output logic [NUM_LEVELS-1:0][OFFSET_W:0] cfg_cond_count,
    output logic [NUM_LEVELS-1:0] cfg_cond_timeout_one,
    output logic [NUM_LEVELS-1:0] cfg_cond_final,
    output logic [NUM_LEVELS-1:0][GROUP_IDX_W-1:0] cfg_cond_group,
    output logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_next_span_over,
    output logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_next_span_under,
    output logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_next_max_over,
    output logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_next_max_under,
    output logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_next_max,
    output logic [NUM_LEVELS-1:0][COUNTER_W-1:0] cfg_next_count,
    output logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0] cfg_next_timeout,
    output logic [NUM_LEVELS-1:0][NUM_GROUPS-1:0] cfg_next_group_hot,
    output logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_reduce_span_over,
    output logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_reduce_span_under,
    output logic [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] cfg_reduce_span_low,
    output logic [NUM_LEVELS-1:0] cfg_reduce_span_wide,
    output logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_reduce_max_over,
    output logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_reduce_max_under,
    output logic [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] cfg_reduce_max_low,
    output logic [NUM_LEVELS-1:0][OFFSET_W:0] cfg_loop_span_low,
    output logic [NUM_LEVELS-1:0] cfg_loop_span_wide,
    output logic [NUM_LEVELS-1:0] cfg_loop_max_zero,
    output logic [NUM_LEVELS-1:0][COUNTER_W-1:0] cfg_loop_count,
    output logic [NUM_LEVELS-1:0][TIMEOUT_W-1:0] cfg_loop_timeout,
    output logic [NUM_LEVELS-1:0][LEVEL_IDX_W-1:0] cfg_loop_restart,
    output logic [NUM_LEVELS-1:0] cfg_loop_final,
    output logic cfg_loop_continuous
);

  localparam int unsigned TABLE_ROWS = 1 << NUM_SELECTORS;
  localparam logic [OFFSET_W:0] NARROW_LIMIT = (OFFSET_W + 1)'(WORD_W + 1);
  localparam logic [DISTANCE_W-1:0] SPAN_FLOOR = DISTANCE_W'(MIN_DISTANCE_UI);
  localparam int unsigned SPAN_BIAS = WORD_W;
  localparam int unsigned MAX_BOUND = WORD_W + 1;
  localparam int unsigned LEFT_HIGH = 63;

  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] shadow_span;
  logic [NUM_LEVELS-1:0][ COUNTER_W-1:0] shadow_count;
  logic [NUM_LEVELS-1:0]                 shadow_final;
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] span_q;
  logic [NUM_LEVELS-1:0][ COUNTER_W-1:0] count_q;
  logic [NUM_LEVELS-1:0]                 final_q;

  // effective minimum distance of the shadow setup, with the matcher spans picked a cycle ahead
  localparam int unsigned SEL_SPAN_W = PAIR_SPAN_W;

  logic [        NUM_LEVELS-1:0][NUM_SELECTORS-1:0][SEL_SPAN_W-1:0] sel_span_q;
  logic [        NUM_LEVELS-1:0][   SEL_SPAN_W-1:0]                 widest_q;
  logic [ NUM_LANE_MATCHERS-1:0][   SEL_SPAN_W-1:0]                 lane_span;
  logic [NUM_GROUP_MATCHERS-1:0][   SEL_SPAN_W-1:0]                 group_span;

  function automatic logic [SEL_SPAN_W-1:0] clamp_length(logic [PATTERN_LEN_W-1:0] length,
                                                         logic [PATTERN_LEN_W-1:0] floor);
    if (length < floor) return SEL_SPAN_W'(floor);
    if (length > PATTERN_LEN_W'(PATTERN_W)) return SEL_SPAN_W'(PATTERN_W);
    return SEL_SPAN_W'(length);
  endfunction

  // A chained tail spans its own 64 bits and the head's length. The chain bit of a head is
  // reserved, so a head keeps its single span.
  always_comb begin
    for (int pair = 0; pair < NUM_LANE_MATCHERS / 2; pair++) begin
      logic [PATTERN_LEN_W-1:0] head_length;
      logic [PATTERN_LEN_W-1:0] tail_length;
      head_length = regs_seq_match_cfg[2*pair].length;
      tail_length = regs_seq_match_cfg[2*pair+1].length;
      lane_span[2*pair] = clamp_length(head_length, PATTERN_LEN_W'(PATTERN_MIN_LEN));
      lane_span[2*pair+1] = regs_seq_match_cfg[2*pair+1].chain ?
                            SEL_SPAN_W'(PATTERN_W) + clamp_length(head_length, PATTERN_LEN_W'(1)) :
          clamp_length(tail_length, PATTERN_LEN_W'(PATTERN_MIN_LEN));
    end
    for (int pair = 0; pair < NUM_GROUP_MATCHERS / 2; pair++) begin
      logic [SEL_SPAN_W-1:0] head_bytes;
      head_bytes =
          clamp_length(regs_seq_group_cfg[2*pair].match.length, PATTERN_LEN_W'(PATTERN_MIN_LEN));
      head_bytes[$clog2(BYTE_W)-1:0] = '0;
      group_span[2*pair] = SEL_SPAN_W'(PATTERN_W);
      group_span[2*pair+1] = regs_seq_group_cfg[2*pair+1].match.chain ?
                             SEL_SPAN_W'(PATTERN_W) + head_bytes : SEL_SPAN_W'(PATTERN_W);
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int sel = 0; sel < NUM_SELECTORS; sel++) begin
        pho_sel_kind_e                          kind;
        logic          [LANE_MATCHER_IDX_W-1:0] index;
        logic                                   appears;
        kind    = regs_seq_level_cfg[level].selector[sel].kind;
        index   = regs_seq_level_cfg[level].selector[sel].index;
        appears = 1'b0;
        for (int row = 1; row < TABLE_ROWS; row++) begin
          if (regs_seq_level_cfg[level].truth_table[row] && ((row >> sel) & 1) == 1) appears = 1'b1;
        end
        if (!appears) begin
          sel_span_q[level][sel] <= '0;
        end else begin
          unique case (kind)
            SEL_LANE_MATCH:  sel_span_q[level][sel] <= lane_span[index];
            SEL_GROUP_MATCH: sel_span_q[level][sel] <= group_span[index[GROUP_MATCHER_IDX_W-1:0]];
            SEL_DICT:        sel_span_q[level][sel] <= SEL_SPAN_W'(PATTERN_W);
            default:         sel_span_q[level][sel] <= '0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [SEL_SPAN_W-1:0] widest;
      widest = SEL_SPAN_W'(MIN_DISTANCE_UI);
      for (int sel = 0; sel < NUM_SELECTORS; sel++) begin
        if (sel_span_q[level][sel] > widest) widest = sel_span_q[level][sel];
      end
      widest_q[level] <= widest;
    end
  end

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      shadow_span[level] = (regs_seq_level_cfg[level].min_distance > DISTANCE_W'(widest_q[level])) ?
                           regs_seq_level_cfg[level].min_distance : DISTANCE_W'(widest_q[level]);
      shadow_count[level] = (regs_seq_level_cfg[level].count == '0) ? COUNTER_W'(1) :
                                                                     regs_seq_level_cfg[level].count;
      shadow_final[level] = (LEVEL_IDX_W'(level) == regs_seq_cfg.final_level) ||
                            (level == NUM_LEVELS - 1);
    end
  end

  // The shadow holds still while a commit is in flight, so its derived values may lag four cycles.
  // They take no reset, because the earliest commit loads them seven cycles after reset.
  always_ff @(posedge clk) begin
    span_q  <= shadow_span;
    count_q <= shadow_count;
    final_q <= shadow_final;
  end

  // Thresholds on a distance at which a setting minus that distance leaves a narrow range. The
  // next-word copy uses -32..33, the reduction copy -64..63.
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] max_q;
  logic [NUM_LEVELS-1:0][  DISTANCE_W:0] span_over_q;
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] span_under_q;
  logic [NUM_LEVELS-1:0][  DISTANCE_W:0] max_over_q;
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] max_under_q;
  logic [NUM_LEVELS-1:0][  DISTANCE_W:0] span_wide_over_q;
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] span_wide_under_q;
  logic [NUM_LEVELS-1:0][  DISTANCE_W:0] max_wide_over_q;
  logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] max_wide_under_q;

  function automatic logic [DISTANCE_W:0] over_of(logic [DISTANCE_W-1:0] setting,
                                                  int unsigned bound);
    return (DISTANCE_W + 1)'(setting) + (DISTANCE_W + 1)'(bound);
  endfunction

  function automatic logic [DISTANCE_W-1:0] under_of(logic [DISTANCE_W-1:0] setting,
                                                     int unsigned bound);
    return (setting > DISTANCE_W'(bound)) ? setting - DISTANCE_W'(bound) : '0;
  endfunction

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      max_q[level]             <= regs_seq_level_cfg[level].max_distance;
      span_over_q[level]       <= over_of(span_q[level], SPAN_BIAS);
      span_under_q[level]      <= under_of(span_q[level], SPAN_BIAS + 1);
      max_over_q[level]        <= over_of(max_q[level], MAX_BOUND);
      max_under_q[level]       <= under_of(max_q[level], MAX_BOUND);
      span_wide_over_q[level]  <= over_of(span_q[level], LEFT_HIGH + 1);
      span_wide_under_q[level] <= under_of(span_q[level], LEFT_HIGH - 1);
      max_wide_over_q[level]   <= over_of(max_q[level], LEFT_HIGH + 1);
      max_wide_under_q[level]  <= under_of(max_q[level], LEFT_HIGH - 1);
    end
  end

  // condition stage copy, narrowed at load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_cond_selector    <= '0;
      cfg_cond_truth_table <= '0;
      cfg_cond_max_enable  <= '0;
      cfg_cond_max         <= '0;
      cfg_cond_timeout_one <= '0;
      cfg_cond_group       <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_cond_span[level]  <= (OFFSET_W + 1)'(MIN_DISTANCE_UI);
        cfg_cond_count[level] <= (OFFSET_W + 1)'(1);
        cfg_cond_final[level] <= (level == 0) || (level == NUM_LEVELS - 1);
      end
    end else if (top_cfg_load_cond) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_cond_selector[level] <= regs_seq_level_cfg[level].selector;
        cfg_cond_truth_table[level] <= regs_seq_level_cfg[level].truth_table;
        cfg_cond_span[level]        <= (span_q[level] > DISTANCE_W'(NARROW_LIMIT)) ?
                                       NARROW_LIMIT : span_q[level][OFFSET_W:0];
        cfg_cond_max_enable[level] <= regs_seq_level_cfg[level].max_distance != '0;
        cfg_cond_max[level]         <= (regs_seq_level_cfg[level].max_distance > DISTANCE_W'(NARROW_LIMIT)) ?
                                       NARROW_LIMIT : regs_seq_level_cfg[level].max_distance[OFFSET_W:0];
        cfg_cond_count[level]       <= (count_q[level] > COUNTER_W'(NARROW_LIMIT)) ?
                                       NARROW_LIMIT : count_q[level][OFFSET_W:0];
        cfg_cond_timeout_one[level] <= regs_seq_level_cfg[level].timeout == TIMEOUT_W'(1);
        cfg_cond_final[level] <= final_q[level];
        cfg_cond_group[level] <= regs_seq_level_cfg[level].distance_group;
      end
    end
  end

  // copy for the next-word descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_next_max_under  <= '0;
      cfg_next_max        <= '0;
      cfg_next_timeout    <= '0;
      cfg_next_span_under <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_next_span_over[level] <= (DISTANCE_W + 1)'(MIN_DISTANCE_UI + SPAN_BIAS);
        cfg_next_max_over[level]  <= (DISTANCE_W + 1)'(MAX_BOUND);
        cfg_next_count[level]     <= COUNTER_W'(1);
        cfg_next_group_hot[level] <= NUM_GROUPS'(1);
      end
    end else if (top_cfg_load_next) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_next_span_over[level]  <= span_over_q[level];
        cfg_next_span_under[level] <= span_under_q[level];
        cfg_next_max_over[level]   <= max_over_q[level];
        cfg_next_max_under[level]  <= max_under_q[level];
        cfg_next_max[level]        <= regs_seq_level_cfg[level].max_distance;
        cfg_next_count[level]      <= count_q[level];
        cfg_next_timeout[level]    <= regs_seq_level_cfg[level].timeout;
        cfg_next_group_hot[level]  <= NUM_GROUPS'(1) << regs_seq_level_cfg[level].distance_group;
      end
    end
  end

  // copy for the distances that the reduction prepares one word ahead of the loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_reduce_span_under <= '0;
      cfg_reduce_max_under  <= '0;
      cfg_reduce_max_low    <= '0;
      cfg_reduce_span_wide  <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_reduce_span_over[level] <= (DISTANCE_W + 1)'(MIN_DISTANCE_UI + LEFT_HIGH + 1);
        cfg_reduce_span_low[level]  <= SEQ_LEFT_W'(MIN_DISTANCE_UI);
        cfg_reduce_max_over[level]  <= (DISTANCE_W + 1)'(LEFT_HIGH + 1);
      end
    end else if (top_cfg_load_reduce) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_reduce_span_over[level]  <= span_wide_over_q[level];
        cfg_reduce_span_under[level] <= span_wide_under_q[level];
        cfg_reduce_span_low[level]   <= span_q[level][SEQ_LEFT_W-1:0];
        cfg_reduce_span_wide[level]  <= span_q[level] >= DISTANCE_W'(WORD_W);
        cfg_reduce_max_over[level]   <= max_wide_over_q[level];
        cfg_reduce_max_under[level]  <= max_wide_under_q[level];
        cfg_reduce_max_low[level]    <= max_q[level][SEQ_LEFT_W-1:0];
      end
    end
  end

  // copy for the state loop, which reads only the low bits of the span and whether a maximum is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_loop_span_wide  <= '0;
      cfg_loop_max_zero   <= '1;
      cfg_loop_timeout    <= '0;
      cfg_loop_restart    <= '0;
      cfg_loop_continuous <= 1'b0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_loop_span_low[level] <= SPAN_FLOOR[OFFSET_W:0];
        cfg_loop_count[level]    <= COUNTER_W'(1);
        cfg_loop_final[level]    <= (level == 0) || (level == NUM_LEVELS - 1);
      end
    end else if (top_cfg_load_loop) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        cfg_loop_span_low[level]  <= span_q[level][OFFSET_W:0];
        cfg_loop_span_wide[level] <= span_q[level] >= DISTANCE_W'(WORD_W);
        cfg_loop_max_zero[level]  <= regs_seq_level_cfg[level].max_distance == '0;
        cfg_loop_count[level]     <= count_q[level];
        cfg_loop_timeout[level]   <= regs_seq_level_cfg[level].timeout;
        cfg_loop_restart[level]   <= regs_seq_level_cfg[level].restart_level;
        cfg_loop_final[level]     <= final_q[level];
      end
      cfg_loop_continuous <= regs_seq_cfg.continuous;
    end
  end

endmodule
