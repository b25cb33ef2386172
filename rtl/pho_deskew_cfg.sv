module pho_deskew_cfg
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  pho_group_cfg_t [NUM_GROUPS-1:0]                      regs_deskew_group_cfg,
    input  logic           [NUM_GROUPS-1:0]                      regs_deskew_realign,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_active_s1,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_accept_s1,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_realign_s1,
    output logic           [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] cfg_group_first_live_s1,
    output logic           [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] cfg_group_first_lane,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_auto_realign,
    output logic           [NUM_GROUPS-1:0][MARKER_PERIOD_W-1:0] cfg_group_period,
    output logic           [NUM_GROUPS-1:0][  PATTERN_LEN_W-1:0] cfg_group_marker_len,
    output logic           [NUM_GROUPS-1:0][      PATTERN_W-1:0] cfg_group_pattern,
    output logic           [NUM_GROUPS-1:0][      PATTERN_W-1:0] cfg_group_mask,
    output logic           [NUM_GROUPS-1:0][         WORD_W-1:0] cfg_group_reach_one,
    output logic           [NUM_GROUPS-1:0][         WORD_W-1:0] cfg_group_reach_two,
    output logic           [ NUM_LANES-1:0]                      cfg_lane_member_s1,
    output logic           [ NUM_LANES-1:0][    GROUP_IDX_W-1:0] cfg_lane_group_s1,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_period_refused,
    output logic           [NUM_GROUPS-1:0]                      cfg_group_overlap_refused
);

  // a count of up to 31 lanes moved up by up to 15
  localparam int unsigned SPAN_W = (1 << LANE_COUNT_W) + (1 << LANE_IDX_W);
  localparam int unsigned SHIFT_W = $clog2(PATTERN_W);

  logic [NUM_GROUPS-1:0]                    enable_last_q;
  logic [NUM_GROUPS-1:0]                    active_q;
  logic [NUM_GROUPS-1:0]                    enable_now;
  logic [NUM_GROUPS-1:0]                    rising;
  logic [NUM_GROUPS-1:0]                    overlap;
  logic [NUM_GROUPS-1:0]                    period_bad;
  logic [NUM_GROUPS-1:0]                    accept;
  logic [NUM_GROUPS-1:0]                    active_next;
  logic [NUM_GROUPS-1:0][   LANE_IDX_W-1:0] first_q;
  logic [NUM_GROUPS-1:0][PATTERN_LEN_W-1:0] length_port;
  logic [NUM_GROUPS-1:0][    PATTERN_W-1:0] pattern_port;
  logic [NUM_GROUPS-1:0][    PATTERN_W-1:0] mask_port;
  logic [NUM_GROUPS-1:0][       WORD_W-1:0] reach_one_port;
  logic [NUM_GROUPS-1:0][       WORD_W-1:0] reach_two_port;
  logic [NUM_GROUPS-1:0][    NUM_LANES-1:0] range_new;
  logic [NUM_GROUPS-1:0][    NUM_LANES-1:0] range_held_q;
  logic [NUM_GROUPS-1:0]                    range_outside;
  logic [ NUM_LANES-1:0]                    kept_member_next;
  logic [ NUM_LANES-1:0][  GROUP_IDX_W-1:0] kept_group_next;
  logic [ NUM_LANES-1:0]                    kept_member_q;
  logic [ NUM_LANES-1:0][  GROUP_IDX_W-1:0] kept_group_q;
  logic [NUM_GROUPS-1:0][    NUM_LANES-1:0] range_new_q;

  function automatic logic [PATTERN_W-1:0] reverse_bits(input logic [PATTERN_W-1:0] value);
    for (int index = 0; index < PATTERN_W; index++) begin
      reverse_bits[index] = value[PATTERN_W-1-index];
    end
  endfunction

  // lanes of the written range of every group, as lane_count ones moved up by first_lane
  // the mask is formed without an add, and its ones past the last lane mark a range out of bounds
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [SPAN_W-1:0] count_ones;
      logic [SPAN_W-1:0] placed;
      for (int index = 0; index < SPAN_W; index++) begin
        count_ones[index] = index < int'(regs_deskew_group_cfg[group].lane_count);
      end
      placed               = count_ones << regs_deskew_group_cfg[group].first_lane;
      range_new[group]     = placed[NUM_LANES-1:0];
      range_outside[group] = |placed[SPAN_W-1:NUM_LANES];
    end
  end

  // refusal checks of an enable, lower groups first
  always_comb begin
    logic [NUM_GROUPS-1:0] granted;
    granted = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      enable_now[group] = regs_deskew_group_cfg[group].enable;
      rising[group]     = regs_deskew_group_cfg[group].enable && !enable_last_q[group];
      overlap[group]    = (regs_deskew_group_cfg[group].lane_count == '0) || range_outside[group];
      for (int other = 0; other < NUM_GROUPS; other++) begin
        if (other != group) begin
          if (active_q[other] && regs_deskew_group_cfg[other].enable &&
              (|(range_new[group] & range_held_q[other]))) begin
            overlap[group] = 1'b1;
          end
          if (other < group && granted[other] && (|(range_new[group] & range_new[other]))) begin
            overlap[group] = 1'b1;
          end
        end
      end
      period_bad[group] = (regs_deskew_group_cfg[group].marker_period != '0) &&
          (regs_deskew_group_cfg[group].marker_period < MARKER_PERIOD_W'(MIN_MARKER_PERIOD));
      granted[group] = rising[group] && !overlap[group] && !period_bad[group];
      active_next[group] = regs_deskew_group_cfg[group].enable && (active_q[group] || granted[group]);
    end
    accept = granted;
  end

  // marker aligned to its last bit, so that compare bit j sits j bits before the end offset
  // the shift takes the low length bits as they are and the clamp only picks the result, which
  // keeps the length clamp and any subtraction off the shifter selects
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic                 short_len;
      logic                 long_len;
      logic [  SHIFT_W-1:0] amount;
      logic [PATTERN_W-1:0] marker_reversed;
      logic [PATTERN_W-1:0] mask_reversed;
      logic [PATTERN_W-1:0] marker_shifted;
      logic [PATTERN_W-1:0] mask_shifted;
      short_len       = regs_deskew_group_cfg[group].marker_len < PATTERN_LEN_W'(PATTERN_MIN_LEN);
      long_len        = regs_deskew_group_cfg[group].marker_len >= PATTERN_LEN_W'(PATTERN_W);
      amount          = regs_deskew_group_cfg[group].marker_len[SHIFT_W-1:0];
      marker_reversed = reverse_bits(regs_deskew_group_cfg[group].marker);
      mask_reversed   = reverse_bits(regs_deskew_group_cfg[group].marker_mask);
      marker_shifted  = PATTERN_W'(({{PATTERN_W{1'b0}}, marker_reversed} << amount) >> PATTERN_W);
      mask_shifted    = PATTERN_W'(({{PATTERN_W{1'b0}}, mask_reversed} << amount) >> PATTERN_W);
      if (short_len) begin
        length_port[group]  = PATTERN_LEN_W'(PATTERN_MIN_LEN);
        pattern_port[group] = marker_reversed >> (PATTERN_W - PATTERN_MIN_LEN);
        mask_port[group]    = mask_reversed >> (PATTERN_W - PATTERN_MIN_LEN);
      end else if (long_len) begin
        length_port[group]  = PATTERN_LEN_W'(PATTERN_W);
        pattern_port[group] = marker_reversed;
        mask_port[group]    = mask_reversed;
      end else begin
        length_port[group]  = regs_deskew_group_cfg[group].marker_len;
        pattern_port[group] = marker_shifted;
        mask_port[group]    = mask_shifted;
      end
      for (int offset = 0; offset < WORD_W; offset++) begin
        reach_one_port[group][offset] = PATTERN_LEN_W'(offset + 1) < length_port[group];
        reach_two_port[group][offset] = PATTERN_LEN_W'(offset + WORD_W + 1) < length_port[group];
      end
    end
  end

  // lane membership of the next reference cycle
  // the lanes of groups that stay enabled are registered, and those of a granted group are
  // added after the register, because the grant waits for the overlap checks of the lower
  // groups. A granted group was not active, and the refusal checks keep the ranges of enabled
  // groups apart, so at most one group holds a lane.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      kept_member_next[lane] = 1'b0;
      kept_group_next[lane]  = '0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic kept;
        kept = enable_now[group] && active_q[group] && range_held_q[group][lane];
        kept_member_next[lane] |= kept;
        kept_group_next[lane] |= {GROUP_IDX_W{kept}} & GROUP_IDX_W'(group);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cfg_lane_member_s1[lane] = kept_member_q[lane];
      cfg_lane_group_s1[lane]  = kept_group_q[lane];
      for (int group = 0; group < NUM_GROUPS; group++) begin
        logic joining;
        joining = cfg_group_accept_s1[group] && range_new_q[group][lane];
        cfg_lane_member_s1[lane] |= joining;
        cfg_lane_group_s1[lane] |= {GROUP_IDX_W{joining}} & GROUP_IDX_W'(group);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_last_q             <= '0;
      active_q                  <= '0;
      cfg_group_accept_s1       <= '0;
      cfg_group_realign_s1      <= '0;
      cfg_group_first_live_s1   <= '0;
      cfg_group_period_refused  <= '0;
      cfg_group_overlap_refused <= '0;
      kept_member_q             <= '0;
      kept_group_q              <= '0;
    end else begin
      enable_last_q             <= enable_now;
      active_q                  <= active_next;
      cfg_group_accept_s1       <= accept;
      cfg_group_realign_s1      <= regs_deskew_realign & active_q & enable_now;
      cfg_group_period_refused  <= rising & ~overlap & period_bad;
      cfg_group_overlap_refused <= rising & overlap;
      kept_member_q             <= kept_member_next;
      kept_group_q              <= kept_group_next;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        cfg_group_first_live_s1[group] <= regs_deskew_group_cfg[group].first_lane;
      end
    end
  end

  // read only with the grant that a rising enable gives
  always_ff @(posedge clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (rising[group]) begin
        range_new_q[group] <= range_new[group];
      end
    end
  end

  // settings held from the accepted enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q                <= '0;
      range_held_q           <= '0;
      cfg_group_auto_realign <= '0;
      cfg_group_period       <= '0;
      cfg_group_marker_len   <= '0;
      cfg_group_pattern      <= '0;
      cfg_group_mask         <= '0;
      cfg_group_reach_one    <= '0;
      cfg_group_reach_two    <= '0;
    end else begin
      // loading every cycle while disabled keeps the refusal checks off this path, and the held
      // range is kept decoded so that the checks need no add
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (!active_q[group]) begin
          first_q[group]                <= regs_deskew_group_cfg[group].first_lane;
          range_held_q[group]           <= range_new[group];
          cfg_group_auto_realign[group] <= regs_deskew_group_cfg[group].auto_realign;
          cfg_group_period[group]       <= regs_deskew_group_cfg[group].marker_period;
          cfg_group_marker_len[group]   <= length_port[group];
          cfg_group_pattern[group]      <= pattern_port[group];
          cfg_group_mask[group]         <= mask_port[group];
          cfg_group_reach_one[group]    <= reach_one_port[group];
          cfg_group_reach_two[group]    <= reach_two_port[group];
        end
      end
    end
  end

  assign cfg_group_active_s1  = active_q;
  assign cfg_group_first_lane = first_q;

endmodule
