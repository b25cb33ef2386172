module pho_seq_distance
  import pho_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_reduce_span_over,
    input logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_reduce_span_under,
    input logic [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] cfg_reduce_span_low,
    input logic [NUM_LEVELS-1:0][DISTANCE_W:0] cfg_reduce_max_over,
    input logic [NUM_LEVELS-1:0][DISTANCE_W-1:0] cfg_reduce_max_under,
    input logic [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] cfg_reduce_max_low,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s8,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s9,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s10,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s11,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s12,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s13,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s14,
    input logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] top_distance_base_s15,
    input logic [NUM_GROUPS-1:0][WINDOW_START_W-1:0] top_distance_start_s15,
    input logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_distance_entry_start_s13,
    input logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_distance_entry_start_s14,
    input logic [NUM_LEVELS-1:0][GROUP_IDX_W-1:0] top_distance_group_s12,
    input logic [SEQ_MODES-1:0] loop_distance_mode_hot,
    input logic [OFFSET_W-1:0] loop_distance_entry_offset,
    input logic loop_distance_boundary,
    input logic [NUM_LEVELS-1:0] loop_distance_level_hot_wide,
    input logic [NUM_LEVELS-1:0] loop_distance_level_hot_setup,
    output pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_ahead_s14,
    output pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_later_s14,
    output pho_seq_near_t [NUM_LEVELS-1:0] distance_reduce_latest_s14,
    output logic [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_span_left_s14,
    output logic [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_max_left_s14,
    output logic [NUM_LEVELS-1:0][2:0][OFFSET_W+1:0] distance_reduce_held_low_s14,
    output logic [SEQ_LEFT_W-1:0] distance_reduce_stay_span_left,
    output logic [SEQ_LEFT_W-1:0] distance_reduce_stay_max_left,
    output logic [OFFSET_W:0] distance_reduce_stay_wrap_at,
    output logic distance_reduce_stay_wrap
);

  localparam int unsigned COUNT_W = OFFSET_W + 1;
  localparam int unsigned HALF_W = TIMESTAMP_W / 2;
  localparam int unsigned PART_W = TIMESTAMP_W / 3;
  localparam int unsigned NEAR_W = DISTANCE_W + 1;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(WORD_W);

  // The position differences around the loop's word are taken in three parts, the borrows are joined a
  // stage later, and the narrow forms of the distances follow in a third stage.
  localparam int unsigned KINDS = 6;
  localparam int unsigned BOUND_AHEAD = 0;
  localparam int unsigned FRESH_AHEAD = 1;
  localparam int unsigned BOUND_LATER = 2;
  localparam int unsigned FRESH_LATER = 3;
  localparam int unsigned BOUND_LATEST = 4;
  localparam int unsigned FRESH_LATEST = 5;

  typedef struct packed {
    logic [PART_W:0]   low;
    logic [PART_W:0]   middle;
    logic [PART_W-1:0] high;
  } parts_t;

  function automatic parts_t parts_of(logic [TIMESTAMP_W-1:0] minuend,
                                      logic [TIMESTAMP_W-1:0] subtrahend);
    parts_t parts;
    parts.low    = {1'b0, minuend[PART_W-1:0]} - {1'b0, subtrahend[PART_W-1:0]};
    parts.middle = {1'b0, minuend[2*PART_W-1:PART_W]} - {1'b0, subtrahend[2*PART_W-1:PART_W]};
    parts.high   = minuend[TIMESTAMP_W-1:2*PART_W] - subtrahend[TIMESTAMP_W-1:2*PART_W];
    return parts;
  endfunction

  function automatic logic [TIMESTAMP_W-1:0] joined(parts_t parts);
    logic [PART_W:0] middle;
    middle = parts.middle - (PART_W + 1)'(parts.low[PART_W]);
    return {parts.high - PART_W'(middle[PART_W]), middle[PART_W-1:0], parts.low[PART_W-1:0]};
  endfunction

  parts_t [KINDS-1:0][NUM_GROUPS-1:0]                  parts_s12;
  logic   [KINDS-1:0][NUM_GROUPS-1:0][TIMESTAMP_W-1:0] difference_s13;
  logic   [KINDS-1:0][NUM_LEVELS-1:0][ NUM_GROUPS-1:0] group_hot_s13;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [KINDS-1:0][TIMESTAMP_W-1:0] minuend;
      logic [KINDS-1:0][TIMESTAMP_W-1:0] subtrahend;
      minuend[BOUND_AHEAD]     = top_distance_base_s10[g];
      subtrahend[BOUND_AHEAD]  = top_distance_base_s11[g];
      minuend[FRESH_AHEAD]     = top_distance_base_s10[g];
      subtrahend[FRESH_AHEAD]  = top_distance_base_s12[g];
      minuend[BOUND_LATER]     = top_distance_base_s9[g];
      subtrahend[BOUND_LATER]  = top_distance_base_s11[g];
      minuend[FRESH_LATER]     = top_distance_base_s9[g];
      subtrahend[FRESH_LATER]  = top_distance_base_s12[g];
      minuend[BOUND_LATEST]    = top_distance_base_s8[g];
      subtrahend[BOUND_LATEST] = top_distance_base_s11[g];
      minuend[FRESH_LATEST]    = top_distance_base_s8[g];
      subtrahend[FRESH_LATEST] = top_distance_base_s12[g];
      for (int kind = 0; kind < KINDS; kind++) begin
        parts_s12[kind][g] <= parts_of(minuend[kind], subtrahend[kind]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        difference_s13[kind][g] <= joined(parts_s12[kind][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hot_s13 <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int level = 0; level < NUM_LEVELS; level++) begin
          group_hot_s13[kind][level] <= NUM_GROUPS'(1) << top_distance_group_s12[level];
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

  // A setting minus a distance, saturated to -64..63. That range still decides every window once
  // an entry offset of up to 31 is added.
  function automatic logic signed [SEQ_LEFT_W-1:0] near_left_of(
      logic [NEAR_W-1:0] over, logic [DISTANCE_W-1:0] under, logic [SEQ_LEFT_W-1:0] low,
      logic [TIMESTAMP_W-1:0] distance);
    if (distance[TIMESTAMP_W-1:NEAR_W] != '0 || at_least(distance[NEAR_W-1:0], over))
      return -SEQ_LEFT_W'(signed'(64));
    if (!at_least(distance[NEAR_W-1:0], NEAR_W'(under))) return SEQ_LEFT_W'(signed'(63));
    return low - distance[SEQ_LEFT_W-1:0];
  endfunction

  // the same less a start, which is taken off the setting and both saturated values
  function automatic logic signed [SEQ_LEFT_W-1:0] held_left_of(
      logic [NEAR_W-1:0] over, logic [DISTANCE_W-1:0] under, logic [SEQ_LEFT_W-1:0] low,
      logic [SEQ_LEFT_W-1:0] start, logic [TIMESTAMP_W-1:0] distance);
    if (distance[TIMESTAMP_W-1:NEAR_W] != '0 || at_least(distance[NEAR_W-1:0], over))
      return -SEQ_LEFT_W'(signed'(64)) - start;
    if (!at_least(distance[NEAR_W-1:0], NEAR_W'(under))) return SEQ_LEFT_W'(signed'(63)) - start;
    return low - distance[SEQ_LEFT_W-1:0];
  endfunction

  // narrow distances of every level for the three words after a fresh or boundary entry
  localparam int unsigned WORDS = 3;
  localparam int unsigned WORD_AHEAD = 0;
  localparam int unsigned WORD_LATER = 1;
  localparam int unsigned WORD_LATEST = 2;

  pho_seq_near_t [     WORDS-1:0][NUM_LEVELS-1:0] near_s14;

  // The same, less the start of the entry word, for an entry at or above that start. The reduction
  // then adds the entry offset as it is. The settings less that start are taken a stage ahead,
  // while the entry word is at stage 13.
  logic          [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] span_low_held;
  logic          [NUM_LEVELS-1:0][SEQ_LEFT_W-1:0] max_low_held;

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      span_low_held[level] <= cfg_reduce_span_low[level] - SEQ_LEFT_W'(top_distance_entry_start_s13[level]);
      max_low_held[level]  <= cfg_reduce_max_low[level] - SEQ_LEFT_W'(top_distance_entry_start_s13[level]);
    end
  end

  logic [NUM_LEVELS-1:0][     WORDS-1:0][SEQ_LEFT_W-1:0] held_span_left_s14;
  logic [NUM_LEVELS-1:0][     WORDS-1:0][SEQ_LEFT_W-1:0] held_max_left_s14;
  logic [NUM_LEVELS-1:0][     WORDS-1:0][  OFFSET_W+1:0] held_low_s14;
  logic [NUM_LEVELS-1:0][NUM_GROUPS-1:0]                 group_hot_s14;

  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [KINDS-1:0][TIMESTAMP_W-1:0] distance;
      distance = '0;
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (group_hot_s13[kind][level][g])
            distance[kind] = distance[kind] | difference_s13[kind][g];
        end
      end
      for (int word = 0; word < WORDS; word++) begin
        logic [TIMESTAMP_W-1:0] bound;
        logic [TIMESTAMP_W-1:0] fresh;
        // the kinds come in pairs, bound then fresh, one pair a word
        bound = distance[2*word];
        fresh = distance[2*word+1];
        near_s14[word][level].bound_max_left <= near_left_of(
            cfg_reduce_max_over[level],
            cfg_reduce_max_under[level],
            cfg_reduce_max_low[level],
            bound
        );
        near_s14[word][level].fresh_span_left <= near_left_of(
            cfg_reduce_span_over[level],
            cfg_reduce_span_under[level],
            cfg_reduce_span_low[level],
            fresh
        );
        near_s14[word][level].fresh_max_left <= near_left_of(
            cfg_reduce_max_over[level],
            cfg_reduce_max_under[level],
            cfg_reduce_max_low[level],
            fresh
        );
        near_s14[word][level].fresh_low <= fresh[OFFSET_W:0];
        held_span_left_s14[level][word] <= held_left_of(
            cfg_reduce_span_over[level],
            cfg_reduce_span_under[level],
            span_low_held[level],
            SEQ_LEFT_W'(top_distance_entry_start_s14[level]),
            fresh
        );
        held_max_left_s14[level][word] <= held_left_of(
            cfg_reduce_max_over[level],
            cfg_reduce_max_under[level],
            max_low_held[level],
            SEQ_LEFT_W'(top_distance_entry_start_s14[level]),
            fresh
        );
        held_low_s14[level][word] <= (OFFSET_W + 2)'(fresh[OFFSET_W:0]) +
                                     (OFFSET_W + 2)'(top_distance_entry_start_s14[level]);
        near_s14[word][level].fresh_near_zero <= fresh[TIMESTAMP_W-1:OFFSET_W+1] == '0;
        near_s14[word][level].fresh_near_wrap <= &fresh[TIMESTAMP_W-1:OFFSET_W+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hot_s14 <= '0;
    end else begin
      group_hot_s14 <= group_hot_s13[BOUND_AHEAD];
    end
  end

  // group and thresholds of the current level
  logic [NUM_GROUPS-1:0] current_group_hot;
  logic [    NEAR_W-1:0] current_span_over;
  logic [DISTANCE_W-1:0] current_span_under;
  logic [SEQ_LEFT_W-1:0] current_span_low;
  logic [    NEAR_W-1:0] current_max_over;
  logic [DISTANCE_W-1:0] current_max_under;
  logic [SEQ_LEFT_W-1:0] current_max_low;

  always_comb begin
    current_group_hot  = '0;
    current_span_over  = '0;
    current_span_under = '0;
    current_span_low   = '0;
    current_max_over   = '0;
    current_max_under  = '0;
    current_max_low    = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (loop_distance_level_hot_wide[level])
        current_group_hot = current_group_hot | group_hot_s14[level];
      if (loop_distance_level_hot_setup[level]) begin
        current_span_over  = current_span_over | cfg_reduce_span_over[level];
        current_span_under = current_span_under | cfg_reduce_span_under[level];
        current_span_low   = current_span_low | cfg_reduce_span_low[level];
        current_max_over   = current_max_over | cfg_reduce_max_over[level];
        current_max_under  = current_max_under | cfg_reduce_max_under[level];
        current_max_low    = current_max_low | cfg_reduce_max_low[level];
      end
    end
  end

  // Entry position and start of a stay on every group, taken in the first word of the stay from
  // its entry word. That word reads them directly.
  logic [NUM_GROUPS-1:0][   TIMESTAMP_W-1:0] entry_position;
  logic [NUM_GROUPS-1:0][   TIMESTAMP_W-1:0] entry_position_now;
  logic [NUM_GROUPS-1:0][WINDOW_START_W-1:0] entry_start;
  logic [NUM_GROUPS-1:0][WINDOW_START_W-1:0] entry_start_now;

  always_comb begin
    entry_position_now = entry_position;
    entry_start_now    = entry_start;
    if (loop_distance_mode_hot[MODE_FRESH]) begin
      entry_position_now = top_distance_base_s15;
      entry_start_now    = top_distance_start_s15;
    end
    if (loop_distance_mode_hot[MODE_BOUNDARY]) entry_position_now = top_distance_base_s14;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_start <= '0;
    end else begin
      entry_start <= entry_start_now;
    end
  end

  always_ff @(posedge clk) begin
    entry_position <= entry_position_now;
  end

  // Distance of a stay from its entry word, two words ahead of the loop's word, with the entry offset
  // still to subtract. The compares take the next stage. The first word of a stay reads the
  // precomputed form instead.
  //
  // Each difference is taken in parts a cycle or two ahead, because a 48-bit subtraction in the cycle
  // of the mode select missed the clock. A level that stays measures from the entry position that the
  // mode of the previous cycle loaded. From a boundary entry in this cycle the distance is the latest
  // fresh kind above.
  parts_t [NUM_GROUPS-1:0]                  fresh_parts;
  parts_t [NUM_GROUPS-1:0]                  fresh_prior_parts;
  parts_t [NUM_GROUPS-1:0]                  kept_parts;
  logic   [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] fresh_gap;
  logic   [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] fresh_prior_gap;
  // only the fresh and boundary bits of the previous mode are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ SEQ_MODES-1:0]                  prior_mode_hot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      fresh_parts[g]       <= parts_of(top_distance_base_s8[g], top_distance_base_s13[g]);
      fresh_prior_parts[g] <= parts_of(top_distance_base_s8[g], top_distance_base_s14[g]);
      kept_parts[g]        <= parts_of(top_distance_base_s9[g], entry_position[g]);
      fresh_gap[g]         <= joined(fresh_parts[g]);
      fresh_prior_gap[g]   <= joined(fresh_prior_parts[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_mode_hot <= SEQ_MODES'(1 << MODE_BOUNDARY);
    end else begin
      prior_mode_hot <= loop_distance_mode_hot;
    end
  end

  logic [NUM_GROUPS-1:0][TIMESTAMP_W-1:0] stay_distance;
  logic [  OFFSET_W-1:0]                  stay_offset;
  logic [NUM_GROUPS-1:0]                  stay_group_hot;
  logic [    NEAR_W-1:0]                  stay_span_over;
  logic [DISTANCE_W-1:0]                  stay_span_under;
  logic [SEQ_LEFT_W-1:0]                  stay_span_low;
  logic [    NEAR_W-1:0]                  stay_max_over;
  logic [DISTANCE_W-1:0]                  stay_max_under;
  logic [SEQ_LEFT_W-1:0]                  stay_max_low;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (loop_distance_mode_hot[MODE_BOUNDARY]) begin
        stay_distance[g] <= difference_s13[FRESH_LATEST][g];
      end else if (loop_distance_mode_hot[MODE_FRESH] || prior_mode_hot[MODE_BOUNDARY]) begin
        stay_distance[g] <= fresh_gap[g];
      end else if (prior_mode_hot[MODE_FRESH]) begin
        stay_distance[g] <= fresh_prior_gap[g];
      end else begin
        stay_distance[g] <= joined(kept_parts[g]);
      end
    end
    // the entry measures from the start of its word when it lies below it
    begin
      logic [WINDOW_START_W-1:0] start;
      start = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (current_group_hot[g]) start = start | entry_start_now[g];
      end
      stay_offset <= (loop_distance_boundary || {1'b0, loop_distance_entry_offset} <= start) ? '0 :
                     loop_distance_entry_offset - start[OFFSET_W-1:0];
    end
    stay_group_hot  <= current_group_hot;
    stay_span_over  <= current_span_over;
    stay_span_under <= current_span_under;
    stay_span_low   <= current_span_low;
    stay_max_over   <= current_max_over;
    stay_max_under  <= current_max_under;
    stay_max_low    <= current_max_low;
  end

  // distance of a level that stays, against the thresholds of its level
  logic signed [SEQ_LEFT_W-1:0] stay_span_left;
  logic signed [SEQ_LEFT_W-1:0] stay_max_left;
  logic                         stay_wrap;
  logic        [   COUNT_W-1:0] stay_wrap_at;

  always_ff @(posedge clk) begin
    logic        [TIMESTAMP_W-1:0] distance;
    logic signed [ SEQ_LEFT_W-1:0] difference;
    logic                          under;
    distance = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (stay_group_hot[g]) distance = distance | stay_distance[g];
    end
    difference = $signed(SEQ_LEFT_W'(distance[OFFSET_W:0])) - $signed(SEQ_LEFT_W'(stay_offset));
    under      = distance[TIMESTAMP_W-1:OFFSET_W+1] == '0 && difference < 0;
    stay_span_left <= under ? -SEQ_LEFT_W'(signed'(64)) : near_left_of(
        stay_span_over, stay_span_under, stay_span_low, distance
    ) + SEQ_LEFT_W'(stay_offset);
    stay_max_left <= under ? -SEQ_LEFT_W'(signed'(64)) : near_left_of(
        stay_max_over, stay_max_under, stay_max_low, distance
    ) + SEQ_LEFT_W'(stay_offset);
    stay_wrap <= under || ((&distance[TIMESTAMP_W-1:OFFSET_W+1]) && difference > SEQ_LEFT_W'(signed'(WORD_W)));
    stay_wrap_at <= FULL - COUNT_W'(difference[OFFSET_W-1:0]);
  end

  assign distance_reduce_ahead_s14          = near_s14[WORD_AHEAD];
  assign distance_reduce_later_s14          = near_s14[WORD_LATER];
  assign distance_reduce_latest_s14         = near_s14[WORD_LATEST];
  assign distance_reduce_held_span_left_s14 = held_span_left_s14;
  assign distance_reduce_held_max_left_s14  = held_max_left_s14;
  assign distance_reduce_held_low_s14       = held_low_s14;
  assign distance_reduce_stay_span_left     = stay_span_left;
  assign distance_reduce_stay_max_left      = stay_max_left;
  assign distance_reduce_stay_wrap_at       = stay_wrap_at;
  assign distance_reduce_stay_wrap          = stay_wrap;

endmodule
