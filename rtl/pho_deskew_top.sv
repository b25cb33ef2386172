module pho_deskew_top
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  pho_group_cfg_t    [NUM_GROUPS-1:0]             regs_deskew_group_cfg,
    input  logic              [NUM_GROUPS-1:0]             regs_deskew_realign,
    input  pho_word_t         [ NUM_LANES-1:0]             ingress_deskew_word_s0,
    input  logic              [ NUM_LANES-1:0]             ingress_deskew_down_s0,
    input  logic              [ NUM_LANES-1:0][WORD_W-1:0] prbs_deskew_error_s1,
    output pho_aligned_word_t [ NUM_LANES-1:0]             deskew_match_word_s3,
    output pho_lane_window_t  [ NUM_LANES-1:0]             deskew_match_window_s3,
    output logic              [ NUM_LANES-1:0][WORD_W-1:0] deskew_merge_error_s4,
    output pho_group_align_t  [NUM_GROUPS-1:0]             deskew_merge_align_s3,
    output pho_group_status_t [NUM_GROUPS-1:0]             deskew_regs_status,
    output logic              [ NUM_LANES-1:0][SKEW_W-1:0] deskew_regs_skew
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned CONSUME_W = 3;
  localparam int unsigned CONSUME_MAX = (1 << CONSUME_W) - 1;
  localparam int unsigned LEAD_W = SKEW_W + 1;
  localparam int unsigned COUNT_W = TIMESTAMP_W - OFFSET_W;
  localparam int unsigned TERM_W = OFFSET_W + 2;

  // configuration
  logic      [NUM_GROUPS-1:0]                      cfg_group_active_s1;
  logic      [NUM_GROUPS-1:0]                      cfg_group_accept_s1;
  logic      [NUM_GROUPS-1:0]                      cfg_group_realign_s1;
  logic      [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] cfg_group_first_live_s1;
  logic      [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] cfg_group_first_lane;
  logic      [NUM_GROUPS-1:0]                      cfg_group_auto_realign;
  logic      [NUM_GROUPS-1:0][MARKER_PERIOD_W-1:0] cfg_group_period;
  logic      [NUM_GROUPS-1:0][  PATTERN_LEN_W-1:0] cfg_group_marker_len;
  logic      [NUM_GROUPS-1:0][      PATTERN_W-1:0] cfg_group_pattern;
  logic      [NUM_GROUPS-1:0][      PATTERN_W-1:0] cfg_group_mask;
  logic      [NUM_GROUPS-1:0][         WORD_W-1:0] cfg_group_reach_one;
  logic      [NUM_GROUPS-1:0][         WORD_W-1:0] cfg_group_reach_two;
  logic      [ NUM_LANES-1:0]                      cfg_lane_member_s1;
  logic      [ NUM_LANES-1:0][    GROUP_IDX_W-1:0] cfg_lane_group_s1;
  logic      [NUM_GROUPS-1:0]                      cfg_group_period_refused;
  logic      [NUM_GROUPS-1:0]                      cfg_group_overlap_refused;
  logic      [NUM_GROUPS-1:0]                      cfg_group_active_s2;
  logic      [NUM_GROUPS-1:0]                      cfg_group_accept_s2;
  logic      [NUM_GROUPS-1:0]                      cfg_group_realign_s2;
  logic      [ NUM_LANES-1:0]                      cfg_lane_member_s2;
  logic      [ NUM_LANES-1:0][    GROUP_IDX_W-1:0] cfg_lane_group_s2;
  logic      [ NUM_LANES-1:0][     NUM_GROUPS-1:0] cfg_lane_select_s2;
  logic      [NUM_GROUPS-1:0][      NUM_LANES-1:0] cfg_group_member_s2;

  // lanes
  pho_word_t [ NUM_LANES-1:0]                      ingress_word_s1;
  logic      [ NUM_LANES-1:0]                      ingress_valid_s0;
  logic      [ NUM_LANES-1:0]                      ingress_valid_s1;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] ingress_data_s1;
  logic      [ NUM_LANES-1:0]                      ingress_down_s1;
  logic      [ NUM_LANES-1:0]                      ingress_valid_s2;
  logic      [ NUM_LANES-1:0]                      ingress_down_s2;
  logic      [ NUM_LANES-1:0][        COUNT_W-1:0] ingress_count_q;
  logic      [ NUM_LANES-1:0][        COUNT_W-1:0] ingress_count_step;
  logic      [ NUM_LANES-1:0][        COUNT_W-1:0] ingress_count_next;
  logic      [ NUM_LANES-1:0]                      search_lane_any_s2;
  logic      [ NUM_LANES-1:0]                      lane_group_hit_s2;
  logic      [ NUM_LANES-1:0]                      lane_group_mismatch_s2;
  logic      [ NUM_LANES-1:0]                      lane_fifo_start_s2;
  logic      [ NUM_LANES-1:0][                1:0] lane_fifo_back_s2;
  logic      [ NUM_LANES-1:0]                      lane_fifo_keep_s2;
  logic      [ NUM_LANES-1:0][       OFFSET_W-1:0] lane_rank_phase;
  logic      [ NUM_LANES-1:0][                1:0] lane_rank_back;
  logic      [ NUM_LANES-1:0][        LEVEL_W-1:0] fifo_group_level_s2;
  logic      [ NUM_LANES-1:0]                      fifo_group_overflow_s2;
  logic      [ NUM_LANES-1:0]                      fifo_lane_drop_s2;
  logic      [ NUM_LANES-1:0][    CONSUME_MAX-1:0] fifo_group_ready_s2;
  logic      [ NUM_LANES-1:0][    CONSUME_MAX-1:0] fifo_group_adjusted_s2;
  logic      [ NUM_LANES-1:0][    CONSUME_MAX-1:0] fifo_group_rewound_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_shift_head_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_shift_previous_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_shift_head_error_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_shift_previous_error_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_window_next_s2;
  logic      [ NUM_LANES-1:0][         WORD_W-1:0] fifo_window_next_error_s2;
  logic      [ NUM_LANES-1:0][      CONSUME_W-1:0] lane_consume_s2;
  logic      [ NUM_LANES-1:0]                      lane_rewind_s2;
  logic      [ NUM_LANES-1:0]                      lane_hold_s2;
  logic      [ NUM_LANES-1:0]                      lane_adjust_s2;
  logic      [ NUM_LANES-1:0]                      lane_split_s2;
  logic      [ NUM_LANES-1:0][         SKEW_W-1:0] skew_q;

  // reference lane choice
  logic      [ NUM_LANES-1:0]                      rank_lane_adjust;
  logic      [ NUM_LANES-1:0]                      rank_lane_split;
  logic      [ NUM_LANES-1:0][       OFFSET_W-1:0] rank_lane_take;
  logic      [ NUM_LANES-1:0][         SKEW_W-1:0] rank_lane_skew;
  logic      [ NUM_LANES-1:0]                      rank_lane_skew_update;
  logic      [NUM_GROUPS-1:0]                      rank_group_limit_fail;
  logic      [NUM_GROUPS-1:0]                      rank_group_rewind;
  logic      [NUM_GROUPS-1:0][         OFFSET_W:0] rank_group_delta;
  logic      [NUM_GROUPS-1:0][         LEAD_W-1:0] rank_group_lead;
  logic      [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] rank_group_ref_lane;
  logic      [NUM_GROUPS-1:0][       OFFSET_W-1:0] rank_group_phase;
  logic      [NUM_GROUPS-1:0][                1:0] rank_group_back;
  logic      [NUM_GROUPS-1:0][         TERM_W-1:0] rank_group_term;

  // group control
  logic      [NUM_GROUPS-1:0]                      group_lane_search_s2;
  logic      [NUM_GROUPS-1:0]                      group_lane_fresh_s2;
  logic      [NUM_GROUPS-1:0]                      group_lane_keep_s2;
  logic      [NUM_GROUPS-1:0]                      group_lane_clear_s2;
  logic      [NUM_GROUPS-1:0]                      group_lane_locked_s1;
  logic      [ NUM_LANES-1:0]                      lane_locked_s2;
  logic      [NUM_GROUPS-1:0]                      group_fifo_hold_s2;
  logic      [NUM_GROUPS-1:0][      CONSUME_W-1:0] group_fifo_consume_s2;
  logic      [NUM_GROUPS-1:0]                      group_fifo_rewind_s2;
  logic      [NUM_GROUPS-1:0]                      group_rank_settle_s2;
  logic      [NUM_GROUPS-1:0]                      group_rank_first_s2;
  logic      [NUM_GROUPS-1:0]                      group_rank_last_s2;
  logic      [NUM_GROUPS-1:0]                      group_shift_valid_s2;
  logic      [NUM_GROUPS-1:0]                      group_shift_first_s2;
  logic      [NUM_GROUPS-1:0][         TERM_W-1:0] group_window_term_s1;
  logic      [NUM_GROUPS-1:0][                1:0] group_window_step_s1;
  logic      [NUM_GROUPS-1:0][ WINDOW_START_W-1:0] group_window_start_s2;
  logic      [NUM_GROUPS-1:0]                      group_window_first_s2;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_GROUPS-1:0]                      group_check_locked;
  logic      [NUM_GROUPS-1:0]                      group_check_lost;
  logic      [NUM_GROUPS-1:0][         OFFSET_W:0] group_check_frontier;
  logic      [NUM_GROUPS-1:0][       OFFSET_W-1:0] group_check_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_GROUPS-1:0][      NUM_LANES-1:0] group_member_s2;
  logic      [NUM_GROUPS-1:0][     LANE_IDX_W-1:0] group_first_index_s2;
  logic      [NUM_GROUPS-1:0]                      group_first_start_s2;
  logic      [NUM_GROUPS-1:0][                1:0] group_first_back_s2;
  logic      [NUM_GROUPS-1:0][        COUNT_W-1:0] group_first_count_s2;

  pho_deskew_cfg #(
      .NUM_LANES(NUM_LANES)
  ) u_cfg (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_deskew_group_cfg    (regs_deskew_group_cfg),
      .regs_deskew_realign      (regs_deskew_realign),
      .cfg_group_active_s1      (cfg_group_active_s1),
      .cfg_group_accept_s1      (cfg_group_accept_s1),
      .cfg_group_realign_s1     (cfg_group_realign_s1),
      .cfg_group_first_live_s1  (cfg_group_first_live_s1),
      .cfg_group_first_lane     (cfg_group_first_lane),
      .cfg_group_auto_realign   (cfg_group_auto_realign),
      .cfg_group_period         (cfg_group_period),
      .cfg_group_marker_len     (cfg_group_marker_len),
      .cfg_group_pattern        (cfg_group_pattern),
      .cfg_group_mask           (cfg_group_mask),
      .cfg_group_reach_one      (cfg_group_reach_one),
      .cfg_group_reach_two      (cfg_group_reach_two),
      .cfg_lane_member_s1       (cfg_lane_member_s1),
      .cfg_lane_group_s1        (cfg_lane_group_s1),
      .cfg_group_period_refused (cfg_group_period_refused),
      .cfg_group_overlap_refused(cfg_group_overlap_refused)
  );

  // stage 1 and 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_group_active_s2  <= '0;
      cfg_group_accept_s2  <= '0;
      cfg_group_realign_s2 <= '0;
      cfg_lane_member_s2   <= '0;
      cfg_lane_group_s2    <= '0;
      cfg_lane_select_s2   <= '0;
      cfg_group_member_s2  <= '0;
      ingress_down_s1      <= '0;
      ingress_valid_s2     <= '0;
      ingress_down_s2      <= '0;
      ingress_count_q      <= '0;
      ingress_valid_s1     <= '0;
      lane_locked_s2       <= '0;
    end else begin
      cfg_group_active_s2  <= cfg_group_active_s1;
      cfg_group_accept_s2  <= cfg_group_accept_s1;
      cfg_group_realign_s2 <= cfg_group_realign_s1;
      cfg_lane_member_s2   <= cfg_lane_member_s1;
      cfg_lane_group_s2    <= cfg_lane_group_s1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          cfg_lane_select_s2[lane][group] <= cfg_lane_group_s1[lane] == GROUP_IDX_W'(group);
          cfg_group_member_s2[group][lane] <= cfg_lane_member_s1[lane] &&
              (cfg_lane_group_s1[lane] == GROUP_IDX_W'(group));
        end
      end
      // member of a group that is locked in the next reference cycle, registered ahead because
      // the lane's adjust selects its head word
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_locked_s2[lane] <= cfg_lane_member_s1[lane] &&
            group_lane_locked_s1[cfg_lane_group_s1[lane]];
      end
      ingress_down_s1 <= ingress_deskew_down_s0;
      ingress_down_s2 <= ingress_down_s1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ingress_valid_s1[lane] <= ingress_deskew_word_s0[lane].valid;
        ingress_valid_s2[lane] <= ingress_valid_s1[lane];
        if (ingress_valid_s1[lane]) begin
          ingress_count_q[lane] <= ingress_count_step[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ingress_deskew_word_s0[lane].valid) begin
        ingress_data_s1[lane] <= ingress_deskew_word_s0[lane].data;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ingress_valid_s0[lane]      = ingress_deskew_word_s0[lane].valid;
      ingress_word_s1[lane].valid = ingress_valid_s1[lane];
      ingress_word_s1[lane].data  = ingress_data_s1[lane];
    end
  end

  // the valid flag only picks the stepped count, so that it stays out of the carry chain
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ingress_count_step[lane] = ingress_count_q[lane] + COUNT_W'(1);
      ingress_count_next[lane] = ingress_valid_s1[lane] ? ingress_count_step[lane] :
          ingress_count_q[lane];
    end
  end

  // lane slices
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [    GROUP_IDX_W-1:0] group_s1;
    logic [     NUM_GROUPS-1:0] select_s2;
    logic                       member_s2;
    logic [         WORD_W-1:0] hit_s2;
    logic [       OFFSET_W-1:0] end_s2;
    logic [       OFFSET_W-1:0] phase_s2;
    logic [                1:0] back_s2;
    logic [    CONSUME_MAX+1:0] level_at_least;
    logic [  PATTERN_LEN_W-1:0] marker_len_s2;
    logic [MARKER_PERIOD_W-1:0] period_s2;
    logic                       search_s2;
    logic                       fresh_s2;
    logic                       keep_s2;
    logic                       clear_s2;
    logic                       hold_s2;
    logic [      CONSUME_W-1:0] consume_s2;
    logic                       rewind_s2;
    logic                       shift_valid_s2;
    logic                       shift_first_s2;
    logic [         TERM_W-1:0] window_term_s1;
    logic [                1:0] window_step_s1;
    logic [ WINDOW_START_W-1:0] window_start_s2;
    logic                       window_first_s2;

    assign group_s1  = cfg_lane_group_s1[lane];
    assign select_s2 = cfg_lane_select_s2[lane];
    assign member_s2 = cfg_lane_member_s2[lane];

    // group signals of this lane
    always_comb begin
      marker_len_s2   = '0;
      period_s2       = '0;
      search_s2       = '0;
      fresh_s2        = '0;
      keep_s2         = '0;
      clear_s2        = '0;
      hold_s2         = '0;
      consume_s2      = '0;
      rewind_s2       = '0;
      shift_valid_s2  = '0;
      shift_first_s2  = '0;
      window_start_s2 = '0;
      window_first_s2 = '0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        marker_len_s2 |= {PATTERN_LEN_W{select_s2[group]}} & cfg_group_marker_len[group];
        period_s2 |= {MARKER_PERIOD_W{select_s2[group]}} & cfg_group_period[group];
        search_s2 |= select_s2[group] && group_lane_search_s2[group];
        fresh_s2 |= select_s2[group] && group_lane_fresh_s2[group];
        keep_s2 |= select_s2[group] && group_lane_keep_s2[group];
        clear_s2 |= select_s2[group] && group_lane_clear_s2[group];
        hold_s2 |= select_s2[group] && group_fifo_hold_s2[group];
        consume_s2 |= {CONSUME_W{select_s2[group]}} & group_fifo_consume_s2[group];
        rewind_s2 |= select_s2[group] && group_fifo_rewind_s2[group];
        shift_valid_s2 |= select_s2[group] && group_shift_valid_s2[group];
        shift_first_s2 |= select_s2[group] && group_shift_first_s2[group];
        window_start_s2 |= {WINDOW_START_W{select_s2[group]}} & group_window_start_s2[group];
        window_first_s2 |= select_s2[group] && group_window_first_s2[group];
      end
      // a lane outside every group has no window
      if (!member_s2) begin
        window_start_s2 = WINDOW_START_W'(WORD_W);
        window_first_s2 = 1'b0;
      end
    end

    // window term of the lane's group for the next reference cycle, from the stage 1 settings
    always_comb begin
      window_term_s1 = '0;
      window_step_s1 = '0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (group_s1 == GROUP_IDX_W'(group)) begin
          window_term_s1 = group_window_term_s1[group];
          window_step_s1 = group_window_step_s1[group];
        end
      end
    end

    pho_deskew_marker_search u_marker_search (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .ingress_search_word_s1(ingress_word_s1[lane]),
        .cfg_search_pattern    (cfg_group_pattern[group_s1]),
        .cfg_search_mask       (cfg_group_mask[group_s1]),
        .cfg_search_reach_one  (cfg_group_reach_one[group_s1]),
        .cfg_search_reach_two  (cfg_group_reach_two[group_s1]),
        .cfg_search_len        (marker_len_s2),
        .search_lane_hit_s2    (hit_s2),
        .search_lane_any_s2    (search_lane_any_s2[lane]),
        .search_lane_end_s2    (end_s2),
        .search_lane_phase_s2  (phase_s2),
        .search_lane_back_s2   (back_s2)
    );

    pho_deskew_lane_ctrl u_lane_ctrl (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_lane_member_s2    (member_s2),
        .cfg_lane_period       (period_s2),
        .ingress_lane_valid_s2 (ingress_valid_s2[lane]),
        .group_lane_search_s2  (search_s2),
        .group_lane_fresh_s2   (fresh_s2),
        .group_lane_keep_s2    (keep_s2),
        .group_lane_clear_s2   (clear_s2),
        .fifo_lane_drop_s2     (fifo_lane_drop_s2[lane]),
        .search_lane_hit_s2    (hit_s2),
        .search_lane_any_s2    (search_lane_any_s2[lane]),
        .search_lane_end_s2    (end_s2),
        .search_lane_phase_s2  (phase_s2),
        .search_lane_back_s2   (back_s2),
        .lane_group_hit_s2     (lane_group_hit_s2[lane]),
        .lane_group_mismatch_s2(lane_group_mismatch_s2[lane]),
        .lane_fifo_start_s2    (lane_fifo_start_s2[lane]),
        .lane_fifo_back_s2     (lane_fifo_back_s2[lane]),
        .lane_fifo_keep_s2     (lane_fifo_keep_s2[lane]),
        .lane_rank_phase       (lane_rank_phase[lane]),
        .lane_rank_back        (lane_rank_back[lane])
    );

    assign lane_consume_s2[lane] = member_s2 ? consume_s2 : '0;
    assign lane_rewind_s2[lane]  = member_s2 && rewind_s2;
    assign lane_hold_s2[lane]    = member_s2 && hold_s2;
    assign lane_adjust_s2[lane]  = lane_locked_s2[lane] && rank_lane_adjust[lane];
    // before lock the word before the read pointer is kept for the first shift
    assign lane_split_s2[lane]   = !lane_locked_s2[lane] || rank_lane_split[lane];

    pho_deskew_fifo #(
        .LEVEL_W  (LEVEL_W),
        .CONSUME_W(CONSUME_W)
    ) u_fifo (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .ingress_fifo_word_s1        (ingress_word_s1[lane]),
        .prbs_fifo_error_s1          (prbs_deskew_error_s1[lane]),
        .lane_fifo_start_s2          (lane_fifo_start_s2[lane]),
        .lane_fifo_back_s2           (lane_fifo_back_s2[lane]),
        .lane_fifo_keep_s2           (lane_fifo_keep_s2[lane]),
        .group_fifo_hold_s2          (lane_hold_s2[lane]),
        .group_fifo_consume_s2       (lane_consume_s2[lane]),
        .group_fifo_rewind_s2        (lane_rewind_s2[lane]),
        .rank_fifo_adjust            (lane_adjust_s2[lane]),
        .rank_fifo_split             (lane_split_s2[lane]),
        .fifo_group_level_s2         (fifo_group_level_s2[lane]),
        .fifo_group_overflow_s2      (fifo_group_overflow_s2[lane]),
        .fifo_lane_drop_s2           (fifo_lane_drop_s2[lane]),
        .fifo_shift_head_s2          (fifo_shift_head_s2[lane]),
        .fifo_shift_previous_s2      (fifo_shift_previous_s2[lane]),
        .fifo_shift_head_error_s2    (fifo_shift_head_error_s2[lane]),
        .fifo_shift_previous_error_s2(fifo_shift_previous_error_s2[lane]),
        .fifo_window_next_s2         (fifo_window_next_s2[lane]),
        .fifo_window_next_error_s2   (fifo_window_next_error_s2[lane])
    );

    // words held beyond the one each pop needs before lock, once locked with the lane's adjust,
    // and with the word that a rewind gives back. The group combines its lanes for each case,
    // and its late state and rewind pick one.
    always_comb begin
      for (int count = 0; count <= CONSUME_MAX + 1; count++) begin
        level_at_least[count] = fifo_group_level_s2[lane] >= LEVEL_W'(count);
      end
      for (int count = 0; count < CONSUME_MAX; count++) begin
        fifo_group_ready_s2[lane][count] = level_at_least[count+1];
        fifo_group_adjusted_s2[lane][count] = rank_lane_adjust[lane] ?
            level_at_least[count+2] : level_at_least[count+1];
        fifo_group_rewound_s2[lane][count] = rank_lane_adjust[lane] ?
            level_at_least[count+1] : level_at_least[count];
      end
    end

    pho_deskew_shift u_shift (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .fifo_shift_head_s2    (fifo_shift_head_s2[lane]),
        .fifo_shift_previous_s2(fifo_shift_previous_s2[lane]),
        .rank_shift_take       (rank_lane_take[lane]),
        .group_shift_valid_s2  (member_s2 && shift_valid_s2),
        .group_shift_first_s2  (shift_first_s2),
        .deskew_match_word_s3  (deskew_match_word_s3[lane])
    );

    pho_deskew_window #(
        .TERM_W(TERM_W)
    ) u_window (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .group_window_term_s1         (window_term_s1),
        .group_window_step_s1         (window_step_s1),
        .lane_window_phase            (lane_rank_phase[lane]),
        .lane_window_rewind_s2        (lane_rewind_s2[lane]),
        .lane_window_adjust_s2        (lane_adjust_s2[lane]),
        .fifo_window_previous_s2      (fifo_shift_previous_s2[lane]),
        .fifo_window_head_s2          (fifo_shift_head_s2[lane]),
        .fifo_window_next_s2          (fifo_window_next_s2[lane]),
        .fifo_window_previous_error_s2(fifo_shift_previous_error_s2[lane]),
        .fifo_window_head_error_s2    (fifo_shift_head_error_s2[lane]),
        .fifo_window_next_error_s2    (fifo_window_next_error_s2[lane]),
        .group_window_start_s2        (window_start_s2),
        .group_window_first_s2        (window_first_s2),
        .deskew_match_window_s3       (deskew_match_window_s3[lane]),
        .deskew_merge_error_s4        (deskew_merge_error_s4[lane])
    );

    // skew report, updated after every settle interval
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skew_q[lane] <= '0;
      end else if (rank_lane_skew_update[lane]) begin
        skew_q[lane] <= rank_lane_skew[lane];
      end
    end
  end

  pho_deskew_rank #(
      .NUM_LANES(NUM_LANES),
      .LEVEL_W  (LEVEL_W),
      .LEAD_W   (LEAD_W),
      .TERM_W   (TERM_W)
  ) u_rank (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_rank_member_s2   (cfg_lane_member_s2),
      .cfg_rank_group_s2    (cfg_lane_group_s2),
      .cfg_rank_first_lane  (cfg_group_first_lane),
      .fifo_rank_level_s2   (fifo_group_level_s2),
      .ingress_rank_valid_s1(ingress_valid_s1),
      .ingress_rank_valid_s0(ingress_valid_s0),
      .lane_rank_phase      (lane_rank_phase),
      .lane_rank_back       (lane_rank_back),
      .group_rank_settle_s2 (group_rank_settle_s2),
      .group_rank_first_s2  (group_rank_first_s2),
      .group_rank_last_s2   (group_rank_last_s2),
      .rank_lane_adjust     (rank_lane_adjust),
      .rank_lane_split      (rank_lane_split),
      .rank_lane_take       (rank_lane_take),
      .rank_lane_skew       (rank_lane_skew),
      .rank_lane_skew_update(rank_lane_skew_update),
      .rank_group_limit_fail(rank_group_limit_fail),
      .rank_group_rewind    (rank_group_rewind),
      .rank_group_delta     (rank_group_delta),
      .rank_group_lead      (rank_group_lead),
      .rank_group_ref_lane  (rank_group_ref_lane),
      .rank_group_phase     (rank_group_phase),
      .rank_group_back      (rank_group_back),
      .rank_group_term      (rank_group_term)
  );

  // group slices
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    logic [LANE_IDX_W-1:0] first_index_s1;
    logic [   COUNT_W-1:0] first_count_s1;

    // first lane word count of this reference cycle, one stage ahead
    always_comb begin
      first_index_s1 = cfg_group_active_s1[group] ? cfg_group_first_lane[group]
                                                  : cfg_group_first_live_s1[group];
      first_count_s1 = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (first_index_s1 == LANE_IDX_W'(lane)) begin
          first_count_s1 = ingress_count_next[lane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_first_index_s2[group] <= '0;
        group_first_count_s2[group] <= '0;
      end else begin
        group_first_index_s2[group] <= first_index_s1;
        group_first_count_s2[group] <= first_count_s1;
      end
    end

    always_comb begin
      group_member_s2[group]      = cfg_group_member_s2[group];
      group_first_start_s2[group] = 1'b0;
      group_first_back_s2[group]  = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (group_first_index_s2[group] == LANE_IDX_W'(lane)) begin
          group_first_start_s2[group] = lane_fifo_start_s2[lane] && group_member_s2[group][lane];
          group_first_back_s2[group]  = lane_fifo_back_s2[lane];
        end
      end
    end

    pho_deskew_group_ctrl #(
        .NUM_LANES(NUM_LANES),
        .CONSUME_W(CONSUME_W),
        .LEAD_W   (LEAD_W),
        .COUNT_W  (COUNT_W),
        .TERM_W   (TERM_W)
    ) u_group_ctrl (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .cfg_group_active_s1      (cfg_group_active_s1[group]),
        .cfg_group_accept_s1      (cfg_group_accept_s1[group]),
        .cfg_group_realign_s1     (cfg_group_realign_s1[group]),
        .cfg_group_active_s2      (cfg_group_active_s2[group]),
        .cfg_group_accept_s2      (cfg_group_accept_s2[group]),
        .cfg_group_realign_s2     (cfg_group_realign_s2[group]),
        .cfg_group_auto_realign   (cfg_group_auto_realign[group]),
        .cfg_group_period         (cfg_group_period[group]),
        .cfg_group_period_refused (cfg_group_period_refused[group]),
        .cfg_group_overlap_refused(cfg_group_overlap_refused[group]),
        .cfg_group_member_s2      (group_member_s2[group]),
        .lane_group_hit_s2        (lane_group_hit_s2),
        .lane_group_mismatch_s2   (lane_group_mismatch_s2),
        .ingress_group_down_s2    (ingress_down_s2),
        .fifo_group_overflow_s2   (fifo_group_overflow_s2),
        .fifo_group_ready_s2      (fifo_group_ready_s2),
        .fifo_group_adjusted_s2   (fifo_group_adjusted_s2),
        .fifo_group_rewound_s2    (fifo_group_rewound_s2),
        .lane_group_first_start_s2(group_first_start_s2[group]),
        .lane_group_first_back_s2 (group_first_back_s2[group]),
        .lane_group_first_count_s2(group_first_count_s2[group]),
        .rank_group_limit_fail    (rank_group_limit_fail[group]),
        .rank_group_rewind        (rank_group_rewind[group]),
        .rank_group_delta         (rank_group_delta[group]),
        .rank_group_lead          (rank_group_lead[group]),
        .rank_group_ref_lane      (rank_group_ref_lane[group]),
        .rank_group_phase         (rank_group_phase[group]),
        .rank_group_back          (rank_group_back[group]),
        .rank_group_term          (rank_group_term[group]),
        .group_lane_search_s2     (group_lane_search_s2[group]),
        .group_lane_fresh_s2      (group_lane_fresh_s2[group]),
        .group_lane_keep_s2       (group_lane_keep_s2[group]),
        .group_lane_clear_s2      (group_lane_clear_s2[group]),
        .group_lane_locked_s1     (group_lane_locked_s1[group]),
        .group_fifo_hold_s2       (group_fifo_hold_s2[group]),
        .group_fifo_consume_s2    (group_fifo_consume_s2[group]),
        .group_fifo_rewind_s2     (group_fifo_rewind_s2[group]),
        .group_rank_settle_s2     (group_rank_settle_s2[group]),
        .group_rank_first_s2      (group_rank_first_s2[group]),
        .group_rank_last_s2       (group_rank_last_s2[group]),
        .group_shift_valid_s2     (group_shift_valid_s2[group]),
        .group_shift_first_s2     (group_shift_first_s2[group]),
        .group_check_locked       (group_check_locked[group]),
        .group_check_lost         (group_check_lost[group]),
        .group_check_frontier     (group_check_frontier[group]),
        .group_check_offset       (group_check_offset[group]),
        .group_window_term_s1     (group_window_term_s1[group]),
        .group_window_step_s1     (group_window_step_s1[group]),
        .group_window_start_s2    (group_window_start_s2[group]),
        .group_window_first_s2    (group_window_first_s2[group]),
        .group_merge_align_s3     (deskew_merge_align_s3[group]),
        .group_regs_status        (deskew_regs_status[group])
    );
  end

  assign deskew_regs_skew = skew_q;

endmodule
