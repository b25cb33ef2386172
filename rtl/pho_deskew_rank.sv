module pho_deskew_rank
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned LEVEL_W   = 5,
    parameter int unsigned LEAD_W    = SKEW_W + 1,
    parameter int unsigned TERM_W    = OFFSET_W + 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [ NUM_LANES-1:0]                  cfg_rank_member_s2,
    input  logic [ NUM_LANES-1:0][GROUP_IDX_W-1:0] cfg_rank_group_s2,
    input  logic [NUM_GROUPS-1:0][ LANE_IDX_W-1:0] cfg_rank_first_lane,
    input  logic [ NUM_LANES-1:0][    LEVEL_W-1:0] fifo_rank_level_s2,
    input  logic [ NUM_LANES-1:0]                  ingress_rank_valid_s1,
    input  logic [ NUM_LANES-1:0]                  ingress_rank_valid_s0,
    input  logic [ NUM_LANES-1:0][   OFFSET_W-1:0] lane_rank_phase,
    input  logic [ NUM_LANES-1:0][            1:0] lane_rank_back,
    input  logic [NUM_GROUPS-1:0]                  group_rank_settle_s2,
    input  logic [NUM_GROUPS-1:0]                  group_rank_first_s2,
    input  logic [NUM_GROUPS-1:0]                  group_rank_last_s2,
    output logic [ NUM_LANES-1:0]                  rank_lane_adjust,
    output logic [ NUM_LANES-1:0]                  rank_lane_split,
    output logic [ NUM_LANES-1:0][   OFFSET_W-1:0] rank_lane_take,
    output logic [ NUM_LANES-1:0][     SKEW_W-1:0] rank_lane_skew,
    output logic [ NUM_LANES-1:0]                  rank_lane_skew_update,
    output logic [NUM_GROUPS-1:0]                  rank_group_limit_fail,
    output logic [NUM_GROUPS-1:0]                  rank_group_rewind,
    output logic [NUM_GROUPS-1:0][     OFFSET_W:0] rank_group_delta,
    output logic [NUM_GROUPS-1:0][     LEAD_W-1:0] rank_group_lead,
    output logic [NUM_GROUPS-1:0][ LANE_IDX_W-1:0] rank_group_ref_lane,
    output logic [NUM_GROUPS-1:0][   OFFSET_W-1:0] rank_group_phase,
    output logic [NUM_GROUPS-1:0][            1:0] rank_group_back,
    output logic [NUM_GROUPS-1:0][     TERM_W-1:0] rank_group_term
);

  localparam int unsigned SCORE_W = $clog2(SETTLE_CYCLES) + 1;
  localparam int unsigned DIFF_W = SCORE_W + 2;
  localparam int unsigned SPAN_W = LEAD_W + 1;
  localparam int unsigned AHEAD_W = LEVEL_W + 1;
  localparam int unsigned PICK_W = 3;
  localparam int unsigned TOTAL_OFFSETS = 1 << PICK_W;
  localparam int LIMIT_UI = SKEW_LIMIT_UI + WANDER_UI;
  localparam int LIMIT_WORDS = LIMIT_UI / WORD_W;
  localparam int SKEW_HIGH = (1 << (SKEW_W - 1)) - 1;
  localparam int SKEW_LOW = -(1 << (SKEW_W - 1));

  if (LIMIT_UI % WORD_W != 0) begin : g_limit_check
    $error("the skew limit plus the wander allowance must be a whole number of words");
  end

  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             same;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             not_later;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             phase_above;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             beats;
  logic [ NUM_LANES-1:0]                              settle;
  logic [ NUM_LANES-1:0]                              restart;
  logic [ NUM_LANES-1:0]                              restart_q;
  logic [ NUM_LANES-1:0]                              last;
  logic [ NUM_LANES-1:0]                              lowest;
  logic [ NUM_LANES-1:0]                              lowest_q;
  logic [ NUM_LANES-1:0]                              winner;
  logic [ NUM_LANES-1:0]                              adjust_next;
  logic [ NUM_LANES-1:0]                              split_next;
  logic [ NUM_LANES-1:0]                              split_q;
  logic [ NUM_LANES-1:0][   OFFSET_W-1:0]             take_next;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0][DIFF_W-1:0] score_lead_q;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0][DIFF_W-1:0] score_lead_next;
  logic [ NUM_LANES-1:0]                              ref_q;
  logic [ NUM_LANES-1:0][    LEVEL_W-1:0]             snapshot_q;
  logic [ NUM_LANES-1:0]                              measured_q;
  logic [ NUM_LANES-1:0]                              skew_update_q;
  logic [ NUM_LANES-1:0][GROUP_IDX_W-1:0]             group_end_q;
  logic [ NUM_LANES-1:0][   OFFSET_W-1:0]             phase_end_q;
  logic [ NUM_LANES-1:0][    LEVEL_W-1:0]             ref_level_q;
  logic [ NUM_LANES-1:0][   OFFSET_W-1:0]             ref_phase_q;
  logic [ NUM_LANES-1:0]                              adjust_q;
  logic [ NUM_LANES-1:0][   OFFSET_W-1:0]             take_q;

  logic [ NUM_LANES-1:0][    AHEAD_W-1:0]             ahead_level_q;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             ahead_not_later;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             ahead_level_not_above;
  logic [ NUM_LANES-1:0][  NUM_LANES-1:0]             ahead_far;
  logic [ NUM_LANES-1:0]                              ahead_lowest;
  logic [ NUM_LANES-1:0]                              ahead_lowest_level;
  logic [ NUM_LANES-1:0]                              ahead_far_if_ref;
  logic [ NUM_LANES-1:0]                              ahead_rewind_if_ref;
  logic [ NUM_LANES-1:0][     LEAD_W-1:0]             ahead_lead_if_ref;
  logic [ NUM_LANES-1:0]                              lowest_ahead_q;
  logic [ NUM_LANES-1:0]                              far_if_ref_q;
  logic [ NUM_LANES-1:0]                              rewind_if_ref_q;
  logic [ NUM_LANES-1:0][     LEAD_W-1:0]             lead_if_ref_q;

  logic [NUM_GROUPS-1:0]                              limit_fail_next;
  logic [NUM_GROUPS-1:0]                              rewind_next;
  logic [NUM_GROUPS-1:0][     OFFSET_W:0]             delta_next;
  logic [NUM_GROUPS-1:0][     LEAD_W-1:0]             lead_next;
  logic [NUM_GROUPS-1:0]                              limit_fail_q;
  logic [NUM_GROUPS-1:0]                              rewind_q;
  logic [NUM_GROUPS-1:0][     OFFSET_W:0]             delta_q;
  logic [NUM_GROUPS-1:0][     LEAD_W-1:0]             lead_q;
  logic [NUM_GROUPS-1:0][ LANE_IDX_W-1:0]             ref_lane_next;
  logic [NUM_GROUPS-1:0][   OFFSET_W-1:0]             phase_next;
  logic [NUM_GROUPS-1:0][            1:0]             back_next;
  logic [NUM_GROUPS-1:0][ LANE_IDX_W-1:0]             ref_lane_q;
  logic [NUM_GROUPS-1:0][   OFFSET_W-1:0]             phase_q;
  logic [NUM_GROUPS-1:0][            1:0]             back_q;

  logic [ NUM_LANES-1:0][    AHEAD_W-1:0]             frontier_level;
  logic [ NUM_LANES-1:0]                              frontier_lowest;
  logic [ NUM_LANES-1:0]                              frontier_lowest_q;
  logic [ NUM_LANES-1:0][     TERM_W-1:0]             frontier_term_q;

  // distance in UI between two lanes, from FIFO levels and marker phases
  function automatic logic signed [SPAN_W-1:0] span(
      input logic [AHEAD_W-1:0] level_a, input logic [OFFSET_W-1:0] phase_a,
      input logic [AHEAD_W-1:0] level_b, input logic [OFFSET_W-1:0] phase_b);
    logic signed [SPAN_W-1:0] words;
    logic signed [SPAN_W-1:0] bits;
    words = SPAN_W'(level_a) - SPAN_W'(level_b);
    bits  = SPAN_W'(phase_a) - SPAN_W'(phase_b);
    return (words <<< OFFSET_W) - bits;
  endfunction

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      settle[lane]  = cfg_rank_member_s2[lane] && group_rank_settle_s2[cfg_rank_group_s2[lane]];
      restart[lane] = group_rank_first_s2[cfg_rank_group_s2[lane]];
      last[lane]    = settle[lane] && group_rank_last_s2[cfg_rank_group_s2[lane]];
    end
  end

  // pairwise order of the lanes in this cycle, for the scores
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        same[lane][other] = cfg_rank_member_s2[lane] && cfg_rank_member_s2[other] &&
            (cfg_rank_group_s2[lane] == cfg_rank_group_s2[other]) && (lane != other);
        not_later[lane][other] = (fifo_rank_level_s2[lane] < fifo_rank_level_s2[other]) ||
            ((fifo_rank_level_s2[lane] == fifo_rank_level_s2[other]) &&
             (lane_rank_phase[lane] >= lane_rank_phase[other]));
        phase_above[lane][other] = lane_rank_phase[lane] > lane_rank_phase[other];
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lowest[lane] = 1'b1;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (same[lane][other] && !not_later[lane][other]) lowest[lane] = 1'b0;
      end
    end
  end

  // next score leads, each point added one cycle after its settle cycle
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        logic [DIFF_W-1:0] base;
        logic [DIFF_W-1:0] base_up;
        logic [DIFF_W-1:0] base_down;
        base      = restart_q[lane] ? '0 : score_lead_q[lane][other];
        base_up   = base + DIFF_W'(1);
        base_down = base - DIFF_W'(1);
        unique case ({
          lowest_q[lane], lowest_q[other]
        })
          2'b10:   score_lead_next[lane][other] = base_up;
          2'b01:   score_lead_next[lane][other] = base_down;
          default: score_lead_next[lane][other] = base;
        endcase
      end
    end
  end

  // levels two cycles ahead
  // the group pops the same count from all its lanes, so the level differences two cycles on
  // are those of this level plus the valid words of the next two cycles, and need not wait for
  // the pops
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ahead_level_q[lane] <= AHEAD_W'(fifo_rank_level_s2[lane]) +
          AHEAD_W'(ingress_rank_valid_s1[lane]) + AHEAD_W'(ingress_rank_valid_s0[lane]);
    end
  end

  // the order of those levels, registered for the final choice in the cycle after
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        logic signed [AHEAD_W:0] words;
        ahead_not_later[lane][other] = (ahead_level_q[lane] < ahead_level_q[other]) ||
            ((ahead_level_q[lane] == ahead_level_q[other]) &&
             (lane_rank_phase[lane] >= lane_rank_phase[other]));
        ahead_level_not_above[lane][other] = ahead_level_q[lane] <= ahead_level_q[other];
        // the limit is a whole number of words, so the phases decide only at exactly that many
        words = (AHEAD_W + 1)'(ahead_level_q[lane]) - (AHEAD_W + 1)'(ahead_level_q[other]);
        ahead_far[lane][other] = (words > (AHEAD_W + 1)'(LIMIT_WORDS)) ||
            (words < -(AHEAD_W + 1)'(LIMIT_WORDS)) ||
            ((words == (AHEAD_W + 1)'(LIMIT_WORDS)) && phase_above[other][lane]) ||
            ((words == -(AHEAD_W + 1)'(LIMIT_WORDS)) && phase_above[lane][other]);
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ahead_lowest[lane]       = 1'b1;
      ahead_lowest_level[lane] = 1'b1;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (same[lane][other] && !ahead_not_later[lane][other]) ahead_lowest[lane] = 1'b0;
        if (same[lane][other] && !ahead_level_not_above[lane][other]) begin
          ahead_lowest_level[lane] = 1'b0;
        end
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned first;
      first                     = int'(cfg_rank_first_lane[cfg_rank_group_s2[lane]]);
      first                     = (first < NUM_LANES) ? first : 0;
      ahead_far_if_ref[lane]    = 1'b0;
      ahead_rewind_if_ref[lane] = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (same[lane][other] && ahead_far[other][lane]) ahead_far_if_ref[lane] = 1'b1;
        if (same[lane][other] && phase_above[other][lane] && ahead_lowest_level[other]) begin
          ahead_rewind_if_ref[lane] = 1'b1;
        end
      end
      ahead_lead_if_ref[lane] = LEAD_W'(span(ahead_level_q[first], lane_rank_phase[first],
                                             ahead_level_q[lane], lane_rank_phase[lane]));
    end
  end

  // winner of the final score; the scores are kept as pairwise leads, so that the winner needs
  // no subtraction
  // at t_end the leads hold the cycles up to t_end-2, and the points of t_end-1 and t_end are
  // still in lowest_q and lowest_ahead_q, so the final lead is compared by offset
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        logic signed [       DIFF_W-1:0] lead;
        logic        [TOTAL_OFFSETS-1:0] lead_at_least;
        logic        [       PICK_W-1:0] pick;
        lead = signed'(score_lead_q[lane][other]);
        for (int index = 0; index < TOTAL_OFFSETS; index++) begin
          lead_at_least[index] = lead >= DIFF_W'(index - 2);
        end
        // the lower lane wins a tie, so the higher one needs a lead of one; the pick is the
        // needed lead plus 2, from 0 to 5
        pick = PICK_W'(2) + PICK_W'(lane > other) - PICK_W'(lowest_q[lane]) +
            PICK_W'(lowest_q[other]) - PICK_W'(lowest_ahead_q[lane]) + PICK_W'(lowest_ahead_q[other]);
        beats[lane][other] = lead_at_least[pick];
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      winner[lane] = cfg_rank_member_s2[lane];
      for (int other = 0; other < NUM_LANES; other++) begin
        if (same[lane][other] && !beats[lane][other]) winner[lane] = 1'b0;
      end
    end
  end

  // lane results for every candidate reference lane, picked by the one-hot winner
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      adjust_next[lane] = 1'b0;
      split_next[lane]  = 1'b0;
      take_next[lane]   = '0;
      for (int other = 0; other < NUM_LANES; other++) begin
        logic pick;
        pick = winner[other] && same[lane][other];
        adjust_next[lane] |= pick && phase_above[lane][other];
        split_next[lane] |= pick && (phase_above[lane][other] || phase_above[other][lane]);
        take_next[lane] |= {OFFSET_W{pick}} & (lane_rank_phase[other] - lane_rank_phase[lane]);
      end
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int unsigned first;
      first = (int'(cfg_rank_first_lane[group]) < NUM_LANES) ? int'(cfg_rank_first_lane[group]) : 0;
      limit_fail_next[group] = 1'b0;
      rewind_next[group] = 1'b0;
      ref_lane_next[group] = '0;
      phase_next[group] = '0;
      back_next[group] = '0;
      delta_next[group] = '0;
      lead_next[group] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic pick;
        pick = winner[lane] && (cfg_rank_group_s2[lane] == GROUP_IDX_W'(group));
        limit_fail_next[group] |= pick && far_if_ref_q[lane];
        rewind_next[group] |= pick && rewind_if_ref_q[lane];
        ref_lane_next[group] |= {LANE_IDX_W{pick}} & LANE_IDX_W'(lane);
        phase_next[group] |= {OFFSET_W{pick}} & lane_rank_phase[lane];
        back_next[group] |= {2{pick}} & lane_rank_back[lane];
        delta_next[group] |= {(OFFSET_W + 1){pick}} &
            ((OFFSET_W + 1)'(lane_rank_phase[first]) - (OFFSET_W + 1)'(lane_rank_phase[lane]));
        lead_next[group] |= {LEAD_W{pick}} & lead_if_ref_q[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        restart_q[lane] <= settle[lane] && restart[lane];
      end
    end
  end

  // loaded in every cycle without a reset, since only the values at t_end are used, at least
  // two cycles after the settle start, and the settle state would be a late enable for all
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lowest_q[lane]        <= lowest[lane];
      lowest_ahead_q[lane]  <= ahead_lowest[lane];
      far_if_ref_q[lane]    <= ahead_far_if_ref[lane];
      rewind_if_ref_q[lane] <= ahead_rewind_if_ref[lane];
      lead_if_ref_q[lane]   <= ahead_lead_if_ref[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_lead_q <= '0;
      ref_q        <= '0;
      group_end_q  <= '0;
      adjust_q     <= '0;
      split_q      <= '0;
      take_q       <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int other = 0; other < NUM_LANES; other++) begin
          if (settle[lane] && !restart[lane]) begin
            score_lead_q[lane][other] <= score_lead_next[lane][other];
          end
        end
        if (last[lane]) begin
          ref_q[lane]       <= winner[lane];
          group_end_q[lane] <= cfg_rank_group_s2[lane];
          adjust_q[lane]    <= adjust_next[lane];
          split_q[lane]     <= split_next[lane];
          take_q[lane]      <= take_next[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_fail_q <= '0;
      rewind_q     <= '0;
      delta_q      <= '0;
      lead_q       <= '0;
      ref_lane_q   <= '0;
      phase_q      <= '0;
      back_q       <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (group_rank_last_s2[group]) begin
          limit_fail_q[group] <= limit_fail_next[group];
          rewind_q[group]     <= rewind_next[group];
          delta_q[group]      <= delta_next[group];
          lead_q[group]       <= lead_next[group];
          ref_lane_q[group]   <= ref_lane_next[group];
          phase_q[group]      <= phase_next[group];
          back_q[group]       <= back_next[group];
        end
      end
    end
  end

  // frontier term of each group, min over its lanes of (32 level - marker phase), for the level
  // of two cycles on. The level two cycles on is this level plus the valid words of the next two
  // cycles, less the pops and plus the rewinds of this cycle and the next, which are the same on
  // all lanes of a group and are added by the group. The order of the lanes is registered here,
  // in the cycle of the stage-0 valid, and the next cycle only picks the lowest lane's term.
  // Only the low bits of the term are kept: the frontier is within two words of the first
  // undelivered word, so the group resolves it modulo four words.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      frontier_level[lane] = AHEAD_W'(fifo_rank_level_s2[lane]) +
          AHEAD_W'(ingress_rank_valid_s1[lane]) + AHEAD_W'(ingress_rank_valid_s0[lane]);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      frontier_lowest[lane] = 1'b1;
      for (int other = 0; other < NUM_LANES; other++) begin
        // the lane's bit count is not above the other's: fewer words, or as many with a
        // marker phase not below
        if (same[lane][other] && !((frontier_level[lane] < frontier_level[other]) ||
            ((frontier_level[lane] == frontier_level[other]) &&
             (lane_rank_phase[lane] >= lane_rank_phase[other])))) begin
          frontier_lowest[lane] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      frontier_lowest_q[lane] <= frontier_lowest[lane];
      frontier_term_q[lane] <= {frontier_level[lane][TERM_W-OFFSET_W-1:0], {OFFSET_W{1'b0}}} -
          TERM_W'(lane_rank_phase[lane]);
    end
  end

  // lanes of equal terms may both be lowest, and their terms are equal
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      rank_group_term[group] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rank_group_term[group] |= {TERM_W{frontier_lowest_q[lane] && cfg_rank_member_s2[lane] &&
            (cfg_rank_group_s2[lane] == GROUP_IDX_W'(group))}} & frontier_term_q[lane];
      end
    end
  end

  // level and phase of every lane at t_end, read only for the skew report
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (last[lane]) begin
        snapshot_q[lane]  <= fifo_rank_level_s2[lane];
        phase_end_q[lane] <= lane_rank_phase[lane];
      end
    end
  end

  // skew report, with the reference lane's level and phase picked in the cycle after t_end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_q    <= '0;
      skew_update_q <= '0;
    end else begin
      measured_q    <= last;
      skew_update_q <= measured_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (measured_q[lane]) begin
        logic [ LEVEL_W-1:0] level;
        logic [OFFSET_W-1:0] phase;
        level = '0;
        phase = '0;
        for (int other = 0; other < NUM_LANES; other++) begin
          if (measured_q[other] && ref_q[other] && (group_end_q[other] == group_end_q[lane])) begin
            level = snapshot_q[other];
            phase = phase_end_q[other];
          end
        end
        ref_level_q[lane] <= level;
        ref_phase_q[lane] <= phase;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [SPAN_W-1:0] skew;
      skew = span(
        AHEAD_W'(snapshot_q[lane]),
        phase_end_q[lane],
        AHEAD_W'(ref_level_q[lane]),
        ref_phase_q[lane]
      );
      if (skew > SPAN_W'(SKEW_HIGH)) begin
        rank_lane_skew[lane] = SKEW_W'(SKEW_HIGH);
      end else if (skew < SPAN_W'(SKEW_LOW)) begin
        rank_lane_skew[lane] = SKEW_W'(SKEW_LOW);
      end else begin
        rank_lane_skew[lane] = SKEW_W'(skew);
      end
    end
  end

  // the lanes of each settle that ended, whatever their membership now
  assign rank_lane_skew_update = skew_update_q;
  assign rank_lane_adjust      = adjust_q;
  // take is nonzero, so the aligned word starts in the word before the head
  assign rank_lane_split       = split_q;
  assign rank_lane_take        = take_q;
  assign rank_group_limit_fail = limit_fail_q;
  assign rank_group_rewind     = rewind_q;
  assign rank_group_delta      = delta_q;
  assign rank_group_lead       = lead_q;
  // registered with the winner, and read by the group only in the cycle after
  assign rank_group_ref_lane   = ref_lane_q;
  assign rank_group_phase      = phase_q;
  assign rank_group_back       = back_q;

endmodule
