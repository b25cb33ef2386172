module pho_seq_top
  import pho_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  pho_level_cfg_t       [        NUM_LEVELS-1:0] regs_seq_level_cfg,
    input  pho_seq_cfg_t                                  regs_seq_cfg,
    input  pho_match_cfg_t       [ NUM_LANE_MATCHERS-1:0] regs_seq_match_cfg,
    input  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_seq_group_cfg,
    input  pho_ctrl_t                                     regs_seq_ctrl_s0,
    input  pho_events_t                                   merge_seq_events_s8,
    output pho_level_report_t    [        NUM_LEVELS-1:0] seq_io_report_s16,
    output pho_level_report_t                             seq_capture_trigger_s16,
    output logic                 [       LEVEL_IDX_W-1:0] seq_regs_level,
    output logic                                          seq_regs_stopped
);

  localparam int unsigned CTRL_STAGES = STAGE_LEVEL_REPORT - 3;
  localparam int unsigned POSITION_FIRST = STAGE_EVENTS + 1;
  localparam int unsigned POSITION_LAST = STAGE_LEVEL_REPORT - 1;

  // commands, delayed to the stage that uses them
  pho_ctrl_t [CTRL_STAGES:1] ctrl_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_delay <= '0;
    end else begin
      ctrl_delay[1] <= regs_seq_ctrl_s0;
      for (int stage = 2; stage <= CTRL_STAGES; stage++) ctrl_delay[stage] <= ctrl_delay[stage-1];
    end
  end

  // group positions of the words in flight, where only the starts and word flags take a reset
  localparam logic [WINDOW_START_W-1:0] NO_START = WINDOW_START_W'(WORD_W);

  logic [POSITION_LAST:POSITION_FIRST][NUM_GROUPS-1:0][WINDOW_START_W-1:0] start;
  logic [POSITION_LAST:POSITION_FIRST][NUM_GROUPS-1:0][      OFFSET_W-1:0] phase;
  logic [POSITION_LAST:POSITION_FIRST][NUM_GROUPS-1:0]                     word_delivered;
  logic [POSITION_LAST:POSITION_FIRST][NUM_GROUPS-1:0][   TIMESTAMP_W-1:0] base_ui;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start          <= {(POSITION_LAST - POSITION_FIRST + 1) * NUM_GROUPS{NO_START}};
      word_delivered <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        start[POSITION_FIRST][g]          <= merge_seq_events_s8.position[g].start;
        word_delivered[POSITION_FIRST][g] <= merge_seq_events_s8.position[g].word_delivered;
      end
      for (int stage = POSITION_FIRST + 1; stage <= POSITION_LAST; stage++) begin
        start[stage]          <= start[stage-1];
        word_delivered[stage] <= word_delivered[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      base_ui[POSITION_FIRST][g] <= merge_seq_events_s8.position[g].base_ui;
      phase[POSITION_FIRST][g]   <= merge_seq_events_s8.position[g].phase;
    end
    for (int stage = POSITION_FIRST + 1; stage <= POSITION_LAST; stage++) begin
      base_ui[stage] <= base_ui[stage-1];
      phase[stage]   <= phase[stage-1];
    end
  end

  // Step from the previous word, saturated where it passes every distance setting. It is taken
  // from base_ui - start, the UI that window position 0 would have if the positions below the
  // start were not held, so that the tables of pho_seq_next see the start of their own word only
  // as a clamp.
  localparam int unsigned DELTA_W = DISTANCE_W + 2;

  localparam int unsigned PART_W = 17;

  logic [NUM_GROUPS-1:0][              PART_W+1:0] delta_low_s10;
  logic [NUM_GROUPS-1:0][                PART_W:0] delta_mid_s10;
  logic [NUM_GROUPS-1:0][TIMESTAMP_W-2*PART_W-1:0] delta_high_s10;
  logic [NUM_GROUPS-1:0][             DELTA_W-1:0] delta_s11;
  logic [NUM_GROUPS-1:0][              OFFSET_W:0] back_s11;

  // The 48-bit difference is taken in three parts, and the borrows are joined a stage later. The
  // start is taken off the low part, so a part can borrow two.
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [         TIMESTAMP_W-1:0] here;
      logic [         TIMESTAMP_W-1:0] back;
      logic [              PART_W+1:0] mid;
      logic [TIMESTAMP_W-2*PART_W-1:0] high;
      here = base_ui[POSITION_FIRST][g];
      back = base_ui[STAGE_EVENTS+2][g];
      delta_low_s10[g] <= {2'b0, here[PART_W-1:0]} - {2'b0, back[PART_W-1:0]} -
                          (PART_W + 2)'(start[POSITION_FIRST][g]);
      delta_mid_s10[g] <= {1'b0, here[2*PART_W-1:PART_W]} - {1'b0, back[2*PART_W-1:PART_W]};
      delta_high_s10[g] <= here[TIMESTAMP_W-1:2*PART_W] - back[TIMESTAMP_W-1:2*PART_W];
      mid = {delta_mid_s10[g][PART_W], delta_mid_s10[g]} -
            (PART_W + 2)'(2'(-delta_low_s10[g][PART_W+1:PART_W]));
      high = delta_high_s10[g] - (TIMESTAMP_W - 2 * PART_W)'(2'(-mid[PART_W+1:PART_W]));
      delta_s11[g] <= (high != '0 || mid[PART_W-1]) ? {1'b1, {(DELTA_W - 1) {1'b0}}} :
                                                    {mid[PART_W-1:0], delta_low_s10[g][PART_W-1:0]};
      // A step back of 1 to 32 UI saturates above, but pho_seq_next needs its size, because the
      // distance from an entry can wrap to zero within the word. With a gap in both words the
      // step is exactly -32 and the distance stays at zero.
      back_s11[g] <= (&high && &mid[PART_W-1:0] && &delta_low_s10[g][PART_W-1:OFFSET_W]) ?
                     (OFFSET_W + 1)'(WORD_W) - {1'b0, delta_low_s10[g][OFFSET_W-1:0]} : '0;
    end
  end

  // active setup
  pho_selector_cfg_t [NUM_LEVELS-1:0][     NUM_SELECTORS-1:0] cfg_cond_selector;
  logic              [NUM_LEVELS-1:0][(1<<NUM_SELECTORS)-1:0] cfg_cond_truth_table;
  logic              [NUM_LEVELS-1:0][            OFFSET_W:0] cfg_cond_span;
  logic              [NUM_LEVELS-1:0]                         cfg_cond_max_enable;
  logic              [NUM_LEVELS-1:0][            OFFSET_W:0] cfg_cond_max;
  logic              [NUM_LEVELS-1:0][            OFFSET_W:0] cfg_cond_count;
  logic              [NUM_LEVELS-1:0]                         cfg_cond_timeout_one;
  logic              [NUM_LEVELS-1:0]                         cfg_cond_final;
  logic              [NUM_LEVELS-1:0][       GROUP_IDX_W-1:0] cfg_cond_group;
  logic              [NUM_LEVELS-1:0][          DISTANCE_W:0] cfg_next_span_over;
  logic              [NUM_LEVELS-1:0][        DISTANCE_W-1:0] cfg_next_span_under;
  logic              [NUM_LEVELS-1:0][          DISTANCE_W:0] cfg_next_max_over;
  logic              [NUM_LEVELS-1:0][        DISTANCE_W-1:0] cfg_next_max_under;
  logic              [NUM_LEVELS-1:0][        DISTANCE_W-1:0] cfg_next_max;
  logic              [NUM_LEVELS-1:0][         COUNTER_W-1:0] cfg_next_count;
  logic              [NUM_LEVELS-1:0][         TIMEOUT_W-1:0] cfg_next_timeout;
  logic              [NUM_LEVELS-1:0][        NUM_GROUPS-1:0] cfg_next_group_hot;
  logic              [NUM_LEVELS-1:0][          DISTANCE_W:0] cfg_reduce_span_over;
  logic              [NUM_LEVELS-1:0][        DISTANCE_W-1:0] cfg_reduce_span_under;
  logic              [NUM_LEVELS-1:0][        SEQ_LEFT_W-1:0] cfg_reduce_span_low;
  logic              [NUM_LEVELS-1:0]                         cfg_reduce_span_wide;
  logic              [NUM_LEVELS-1:0][          DISTANCE_W:0] cfg_reduce_max_over;
  logic              [NUM_LEVELS-1:0][        DISTANCE_W-1:0] cfg_reduce_max_under;
  logic              [NUM_LEVELS-1:0][        SEQ_LEFT_W-1:0] cfg_reduce_max_low;
  logic              [NUM_LEVELS-1:0][            OFFSET_W:0] cfg_loop_span_low;
  logic              [NUM_LEVELS-1:0]                         cfg_loop_span_wide;
  logic              [NUM_LEVELS-1:0]                         cfg_loop_max_zero;
  logic              [NUM_LEVELS-1:0][         COUNTER_W-1:0] cfg_loop_count;
  logic              [NUM_LEVELS-1:0][         TIMEOUT_W-1:0] cfg_loop_timeout;
  logic              [NUM_LEVELS-1:0][       LEVEL_IDX_W-1:0] cfg_loop_restart;
  logic              [NUM_LEVELS-1:0]                         cfg_loop_final;
  logic                                                       cfg_loop_continuous;

  // each copy is loaded by the commit one stage before the logic it feeds
  pho_seq_cfg u_cfg (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_seq_level_cfg   (regs_seq_level_cfg),
      .regs_seq_cfg         (regs_seq_cfg),
      .regs_seq_match_cfg   (regs_seq_match_cfg),
      .regs_seq_group_cfg   (regs_seq_group_cfg),
      .top_cfg_load_cond    (ctrl_delay[STAGE_EVENTS-1].commit),
      .top_cfg_load_next    (ctrl_delay[CTRL_STAGES-3].commit),
      .top_cfg_load_reduce  (ctrl_delay[CTRL_STAGES-1].commit),
      .top_cfg_load_loop    (ctrl_delay[CTRL_STAGES].commit),
      .cfg_cond_selector    (cfg_cond_selector),
      .cfg_cond_truth_table (cfg_cond_truth_table),
      .cfg_cond_span        (cfg_cond_span),
      .cfg_cond_max_enable  (cfg_cond_max_enable),
      .cfg_cond_max         (cfg_cond_max),
      .cfg_cond_count       (cfg_cond_count),
      .cfg_cond_timeout_one (cfg_cond_timeout_one),
      .cfg_cond_final       (cfg_cond_final),
      .cfg_cond_group       (cfg_cond_group),
      .cfg_next_span_over   (cfg_next_span_over),
      .cfg_next_span_under  (cfg_next_span_under),
      .cfg_next_max_over    (cfg_next_max_over),
      .cfg_next_max_under   (cfg_next_max_under),
      .cfg_next_max         (cfg_next_max),
      .cfg_next_count       (cfg_next_count),
      .cfg_next_timeout     (cfg_next_timeout),
      .cfg_next_group_hot   (cfg_next_group_hot),
      .cfg_reduce_span_over (cfg_reduce_span_over),
      .cfg_reduce_span_under(cfg_reduce_span_under),
      .cfg_reduce_span_low  (cfg_reduce_span_low),
      .cfg_reduce_span_wide (cfg_reduce_span_wide),
      .cfg_reduce_max_over  (cfg_reduce_max_over),
      .cfg_reduce_max_under (cfg_reduce_max_under),
      .cfg_reduce_max_low   (cfg_reduce_max_low),
      .cfg_loop_span_low    (cfg_loop_span_low),
      .cfg_loop_span_wide   (cfg_loop_span_wide),
      .cfg_loop_max_zero    (cfg_loop_max_zero),
      .cfg_loop_count       (cfg_loop_count),
      .cfg_loop_timeout     (cfg_loop_timeout),
      .cfg_loop_restart     (cfg_loop_restart),
      .cfg_loop_final       (cfg_loop_final),
      .cfg_loop_continuous  (cfg_loop_continuous)
  );

  // stage 9: condition vectors, with the narrow level setup of the same word
  logic [NUM_LEVELS-1:0][        WORD_W-1:0] cond_entry_cond_s9;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0] top_entry_span_s9;
  logic [NUM_LEVELS-1:0]                     top_entry_max_enable_s9;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0] top_entry_max_s9;
  logic [NUM_LEVELS-1:0][        OFFSET_W:0] top_entry_count_s9;
  logic [NUM_LEVELS-1:0]                     top_entry_timeout_one_s9;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] top_entry_start_s9;
  logic [NUM_LEVELS-1:0]                     final_s9;
  logic [NUM_LEVELS-1:0]                     final_s10;
  logic [NUM_LEVELS-1:0]                     final_s11;
  logic [NUM_LEVELS-1:0]                     top_compose_final_s12;
  logic [NUM_LEVELS-1:0][   GROUP_IDX_W-1:0] group_s9;
  logic [NUM_LEVELS-1:0][   GROUP_IDX_W-1:0] group_s10;
  logic [NUM_LEVELS-1:0][   GROUP_IDX_W-1:0] group_s11;
  logic [NUM_LEVELS-1:0][   GROUP_IDX_W-1:0] group_s12;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] level_start_s10;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] level_start_s11;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0] level_start_s12;

  pho_seq_cond u_cond (
      .clk                 (clk),
      .cfg_cond_selector   (cfg_cond_selector),
      .cfg_cond_truth_table(cfg_cond_truth_table),
      .merge_seq_events_s8 (merge_seq_events_s8),
      .cond_entry_cond_s9  (cond_entry_cond_s9)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_entry_span_s9        <= '0;
      top_entry_max_enable_s9  <= '0;
      top_entry_max_s9         <= '0;
      top_entry_count_s9       <= '0;
      top_entry_timeout_one_s9 <= '0;
      top_entry_start_s9       <= {NUM_LEVELS{NO_START}};
      final_s9                 <= '0;
      final_s10                <= '0;
      final_s11                <= '0;
      top_compose_final_s12    <= '0;
      group_s9                 <= '0;
      group_s10                <= '0;
      group_s11                <= '0;
      group_s12                <= '0;
      level_start_s10          <= {NUM_LEVELS{NO_START}};
      level_start_s11          <= {NUM_LEVELS{NO_START}};
      level_start_s12          <= {NUM_LEVELS{NO_START}};
    end else begin
      top_entry_span_s9        <= cfg_cond_span;
      top_entry_max_enable_s9  <= cfg_cond_max_enable;
      top_entry_max_s9         <= cfg_cond_max;
      top_entry_count_s9       <= cfg_cond_count;
      top_entry_timeout_one_s9 <= cfg_cond_timeout_one;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        top_entry_start_s9[level] <= merge_seq_events_s8.position[cfg_cond_group[level]].start;
      end
      final_s9              <= cfg_cond_final;
      final_s10             <= final_s9;
      final_s11             <= final_s10;
      top_compose_final_s12 <= final_s11;
      group_s9              <= cfg_cond_group;
      group_s10             <= group_s9;
      group_s11             <= group_s10;
      group_s12             <= group_s11;
      level_start_s10       <= top_entry_start_s9;
      level_start_s11       <= level_start_s10;
      level_start_s12       <= level_start_s11;
    end
  end

  // stages 10 to 12: prefix counts and fresh entries
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               entry_top_cond_s12;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][  OFFSET_W:0] entry_top_prefix_s12;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][  OFFSET_W:0] entry_top_fresh_count_s12;
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               entry_compose_done_s12;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] entry_compose_offset_s12;
  logic [NUM_LEVELS-1:0][WORD_W-1:0]               entry_compose_restart_s12;

  pho_seq_entry u_entry (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cond_entry_cond_s9       (cond_entry_cond_s9),
      .top_entry_span_s9        (top_entry_span_s9),
      .top_entry_max_enable_s9  (top_entry_max_enable_s9),
      .top_entry_max_s9         (top_entry_max_s9),
      .top_entry_count_s9       (top_entry_count_s9),
      .top_entry_timeout_one_s9 (top_entry_timeout_one_s9),
      .top_entry_start_s9       (top_entry_start_s9),
      .entry_top_cond_s12       (entry_top_cond_s12),
      .entry_top_prefix_s12     (entry_top_prefix_s12),
      .entry_top_fresh_count_s12(entry_top_fresh_count_s12),
      .entry_compose_done_s12   (entry_compose_done_s12),
      .entry_compose_offset_s12 (entry_compose_offset_s12),
      .entry_compose_restart_s12(entry_compose_restart_s12)
  );

  // stages 13 and 14: composition of up to three further advances
  logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_W-1:0] compose_loop_count_s14;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][SEQ_CHAIN_ADVANCES-1:0][OFFSET_W-1:0] compose_loop_offset_s14;
  pho_seq_end_e [NUM_LEVELS-1:0][WORD_W-1:0] compose_loop_end_s14;
  logic [NUM_LEVELS-1:0][WORD_W-1:0][OFFSET_W-1:0] compose_loop_position_s14;

  pho_seq_compose u_compose (
      .clk                      (clk),
      .entry_compose_done_s12   (entry_compose_done_s12),
      .entry_compose_offset_s12 (entry_compose_offset_s12),
      .entry_compose_restart_s12(entry_compose_restart_s12),
      .top_compose_final_s12    (top_compose_final_s12),
      .compose_loop_count_s14   (compose_loop_count_s14),
      .compose_loop_offset_s14  (compose_loop_offset_s14),
      .compose_loop_end_s14     (compose_loop_end_s14),
      .compose_loop_position_s14(compose_loop_position_s14)
  );

  // condition vectors and counts follow the tables
  logic [NUM_LEVELS-1:0][        WORD_W-1:0]             cond_s13;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0]             cond_s14;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] prefix_s13;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] prefix_s14;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] prefix_start_s13;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] prefix_start;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] fresh_count_s13;
  logic [NUM_LEVELS-1:0][        WORD_W-1:0][OFFSET_W:0] fresh_count_s14;
  logic [NUM_LEVELS-1:0][WINDOW_START_W-1:0]             level_start_s13;

  // the reduction reads the prefix counts of the next word from its start on
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_start_shift
    pho_seq_shift u_shift_prefix (
        .shift_table ({entry_top_prefix_s12[level][WORD_W-1], entry_top_prefix_s12[level]}),
        .shift_amount(level_start_s12[level]),
        .shift_result(prefix_start[level])
    );
  end

  always_ff @(posedge clk) begin
    cond_s13         <= entry_top_cond_s12;
    cond_s14         <= cond_s13;
    prefix_s13       <= entry_top_prefix_s12;
    prefix_s14       <= prefix_s13;
    prefix_start_s13 <= prefix_start;
    fresh_count_s13  <= entry_top_fresh_count_s12;
    fresh_count_s14  <= fresh_count_s13;
  end

  // stages 12 to 14: descriptors of fresh entries of the previous word and of boundary entries
  logic [NUM_LEVELS-1:0][      WORD_W-1:0]                   next_loop_fresh_ok_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_target_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0]                   next_loop_fresh_exact_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_limit_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_step_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][SEQ_TARGET_W-1:0] next_loop_fresh_carried_s14;
  logic [NUM_LEVELS-1:0][SEQ_TARGET_W-1:0]                   next_loop_bound_carried_s14;
  logic [NUM_LEVELS-1:0][      WORD_W-1:0][      OFFSET_W:0] next_loop_fresh_count_s14;
  logic [NUM_LEVELS-1:0]                                     next_loop_fresh_last_s14;
  logic [NUM_LEVELS-1:0]                                     next_loop_bound_ok_s14;
  logic [NUM_LEVELS-1:0][SEQ_TARGET_W-1:0]                   next_loop_bound_target_s14;
  logic [NUM_LEVELS-1:0]                                     next_loop_bound_exact_s14;
  logic [NUM_LEVELS-1:0][      OFFSET_W:0]                   next_loop_bound_limit_s14;
  logic [NUM_LEVELS-1:0][      OFFSET_W:0]                   next_loop_bound_step_s14;
  logic [NUM_LEVELS-1:0]                                     next_loop_bound_last_s14;

  pho_seq_next u_next (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_next_span_over         (cfg_next_span_over),
      .cfg_next_span_under        (cfg_next_span_under),
      .cfg_next_max_over          (cfg_next_max_over),
      .cfg_next_max_under         (cfg_next_max_under),
      .cfg_next_max               (cfg_next_max),
      .cfg_next_count             (cfg_next_count),
      .cfg_next_timeout           (cfg_next_timeout),
      .cfg_next_group_hot         (cfg_next_group_hot),
      .top_next_start_s11         (start[STAGE_LEVEL_REPORT-5]),
      .top_next_delta_s11         (delta_s11),
      .top_next_back_s11          (back_s11),
      .top_next_prefix_s12        (entry_top_prefix_s12),
      .top_next_fresh_count_s14   (fresh_count_s14),
      .next_loop_fresh_ok_s14     (next_loop_fresh_ok_s14),
      .next_loop_fresh_target_s14 (next_loop_fresh_target_s14),
      .next_loop_fresh_exact_s14  (next_loop_fresh_exact_s14),
      .next_loop_fresh_limit_s14  (next_loop_fresh_limit_s14),
      .next_loop_fresh_step_s14   (next_loop_fresh_step_s14),
      .next_loop_fresh_carried_s14(next_loop_fresh_carried_s14),
      .next_loop_fresh_count_s14  (next_loop_fresh_count_s14),
      .next_loop_fresh_last_s14   (next_loop_fresh_last_s14),
      .next_loop_bound_ok_s14     (next_loop_bound_ok_s14),
      .next_loop_bound_target_s14 (next_loop_bound_target_s14),
      .next_loop_bound_exact_s14  (next_loop_bound_exact_s14),
      .next_loop_bound_limit_s14  (next_loop_bound_limit_s14),
      .next_loop_bound_step_s14   (next_loop_bound_step_s14),
      .next_loop_bound_carried_s14(next_loop_bound_carried_s14),
      .next_loop_bound_last_s14   (next_loop_bound_last_s14)
  );

  // position of each level's distance group, for the loop and the reports
  localparam int unsigned UPPER_SPLIT = 28;

  logic [NUM_LEVELS-1:0][       WINDOW_START_W-1:0] level_start_s14;
  logic [NUM_LEVELS-1:0][       WINDOW_START_W-1:0] level_start_s15;
  logic [NUM_LEVELS-1:0][             OFFSET_W-1:0] level_phase_s13;
  logic [NUM_LEVELS-1:0][             OFFSET_W-1:0] level_phase_s14;
  logic [NUM_LEVELS-1:0][             OFFSET_W-1:0] level_phase_s15;
  logic [NUM_LEVELS-1:0]                            level_delivered_s13;
  logic [NUM_LEVELS-1:0]                            level_delivered_s14;
  logic [NUM_LEVELS-1:0]                            level_delivered_s15;
  logic [NUM_LEVELS-1:0][          TIMESTAMP_W-1:0] level_base_s13;
  logic [NUM_LEVELS-1:0][          TIMESTAMP_W-1:0] level_base_s14;
  logic [NUM_LEVELS-1:0][          TIMESTAMP_W-1:0] level_base_s15;
  logic [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s13;
  logic [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s14;
  logic [NUM_LEVELS-1:0][          GROUP_IDX_W-1:0] group_s15;
  logic [NUM_LEVELS-1:0][     UPPER_SPLIT:OFFSET_W] upper_low_next_s14;
  logic [NUM_LEVELS-1:0][TIMESTAMP_W-1:UPPER_SPLIT] upper_high_next_s14;
  logic [NUM_LEVELS-1:0][   TIMESTAMP_W-1:OFFSET_W] upper_next_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_start_s13     <= {NUM_LEVELS{NO_START}};
      level_start_s14     <= {NUM_LEVELS{NO_START}};
      level_start_s15     <= {NUM_LEVELS{NO_START}};
      level_delivered_s13 <= '0;
      level_delivered_s14 <= '0;
      level_delivered_s15 <= '0;
      group_s13           <= '0;
      group_s14           <= '0;
      group_s15           <= '0;
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        level_delivered_s13[level] <= word_delivered[STAGE_LEVEL_REPORT-4][group_s12[level]];
      end
      level_start_s13     <= level_start_s12;
      level_start_s14     <= level_start_s13;
      level_start_s15     <= level_start_s14;
      level_delivered_s14 <= level_delivered_s13;
      level_delivered_s15 <= level_delivered_s14;
      group_s13           <= group_s12;
      group_s14           <= group_s13;
      group_s15           <= group_s14;
    end
  end

  // the upper bits are incremented in two halves, and the carry of the lower one is applied a stage later
  always_ff @(posedge clk) begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      level_base_s13[level]  <= base_ui[STAGE_LEVEL_REPORT-4][group_s12[level]];
      level_phase_s13[level] <= phase[STAGE_LEVEL_REPORT-4][group_s12[level]];
    end
    level_phase_s14 <= level_phase_s13;
    level_phase_s15 <= level_phase_s14;
    level_base_s14  <= level_base_s13;
    level_base_s15  <= level_base_s14;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      upper_low_next_s14[level] <= {1'b0, level_base_s13[level][UPPER_SPLIT-1:OFFSET_W]} + 1'b1;
      upper_high_next_s14[level] <= level_base_s13[level][TIMESTAMP_W-1:UPPER_SPLIT] + 1'b1;
      upper_next_s15[level] <= {
        upper_low_next_s14[level][UPPER_SPLIT] ? upper_high_next_s14[level] :
                                    level_base_s14[level][TIMESTAMP_W-1:UPPER_SPLIT],
        upper_low_next_s14[level][UPPER_SPLIT-1:OFFSET_W]
      };
    end
  end

  // stage 15: state loop, with the wide state reduced beside it
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot;
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot_prior;
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot_wide;
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot_setup;
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot_count;
  logic [            NUM_LEVELS-1:0]                                  loop_reduce_level_hot_start;
  logic [             SEQ_MODES-1:0]                                  loop_reduce_mode_hot;
  logic [              OFFSET_W-1:0]                                  loop_reduce_entry_offset;
  logic                                                               loop_reduce_boundary;
  logic                                                               loop_reduce_exact;
  logic [                OFFSET_W:0]                                  loop_reduce_step;
  logic [          SEQ_TARGET_W-1:0]                                  loop_reduce_carried;
  logic [                OFFSET_W:0]                                  loop_reduce_fresh_count;
  logic                                                               reduce_loop_ok;
  logic [          SEQ_TARGET_W-1:0]                                  reduce_loop_target;
  logic                                                               reduce_loop_exact;
  logic [                OFFSET_W:0]                                  reduce_loop_limit;
  logic [                OFFSET_W:0]                                  reduce_loop_step;
  logic [          SEQ_TARGET_W-1:0]                                  reduce_loop_carried;
  logic                                                               reduce_loop_last;
  logic                                                               loop_top_valid_s15;
  logic [           LEVEL_IDX_W-1:0]                                  loop_top_level_s15;
  logic                                                               loop_top_first_s15;
  logic [              OFFSET_W-1:0]                                  loop_top_first_offset_s15;
  logic [           SEQ_CHAIN_W-1:0]                                  loop_top_chain_count_s15;
  logic [    SEQ_CHAIN_ADVANCES-1:0][  OFFSET_W-1:0]                  loop_top_chain_offset_s15;
  logic                                                               loop_top_trigger_s15;
  logic [           LEVEL_IDX_W-1:0]                                  loop_top_level;
  logic                                                               loop_top_armed;

  logic [POSITION_LAST:STAGE_EVENTS][NUM_GROUPS-1:0][TIMESTAMP_W-1:0] position_base;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      position_base[STAGE_EVENTS][g] = merge_seq_events_s8.position[g].base_ui;
    end
    position_base[POSITION_LAST:POSITION_FIRST] = base_ui;
  end

  // narrow distances of every level, and of a level that stays
  pho_seq_near_t [NUM_LEVELS-1:0]                      distance_reduce_ahead_s14;
  pho_seq_near_t [NUM_LEVELS-1:0]                      distance_reduce_later_s14;
  pho_seq_near_t [NUM_LEVELS-1:0]                      distance_reduce_latest_s14;
  logic          [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_span_left_s14;
  logic          [NUM_LEVELS-1:0][2:0][SEQ_LEFT_W-1:0] distance_reduce_held_max_left_s14;
  logic          [NUM_LEVELS-1:0][2:0][  OFFSET_W+1:0] distance_reduce_held_low_s14;
  logic          [SEQ_LEFT_W-1:0]                      distance_reduce_stay_span_left;
  logic          [SEQ_LEFT_W-1:0]                      distance_reduce_stay_max_left;
  logic                                                distance_reduce_stay_wrap;
  logic          [    OFFSET_W:0]                      distance_reduce_stay_wrap_at;

  pho_seq_distance u_distance (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .cfg_reduce_span_over              (cfg_reduce_span_over),
      .cfg_reduce_span_under             (cfg_reduce_span_under),
      .cfg_reduce_span_low               (cfg_reduce_span_low),
      .cfg_reduce_max_over               (cfg_reduce_max_over),
      .cfg_reduce_max_under              (cfg_reduce_max_under),
      .cfg_reduce_max_low                (cfg_reduce_max_low),
      .top_distance_base_s8              (position_base[STAGE_EVENTS]),
      .top_distance_base_s9              (position_base[STAGE_LEVEL_REPORT-7]),
      .top_distance_base_s10             (position_base[STAGE_LEVEL_REPORT-6]),
      .top_distance_base_s11             (position_base[STAGE_LEVEL_REPORT-5]),
      .top_distance_base_s12             (position_base[STAGE_LEVEL_REPORT-4]),
      .top_distance_base_s13             (position_base[STAGE_LEVEL_REPORT-3]),
      .top_distance_base_s14             (position_base[STAGE_LEVEL_REPORT-2]),
      .top_distance_base_s15             (position_base[STAGE_LEVEL_REPORT-1]),
      .top_distance_start_s15            (start[STAGE_LEVEL_REPORT-1]),
      .top_distance_entry_start_s13      (level_start_s13),
      .top_distance_entry_start_s14      (level_start_s14),
      .top_distance_group_s12            (group_s12),
      .loop_distance_mode_hot            (loop_reduce_mode_hot),
      .loop_distance_entry_offset        (loop_reduce_entry_offset),
      .loop_distance_boundary            (loop_reduce_boundary),
      .loop_distance_level_hot_wide      (loop_reduce_level_hot_wide),
      .loop_distance_level_hot_setup     (loop_reduce_level_hot_setup),
      .distance_reduce_ahead_s14         (distance_reduce_ahead_s14),
      .distance_reduce_later_s14         (distance_reduce_later_s14),
      .distance_reduce_latest_s14        (distance_reduce_latest_s14),
      .distance_reduce_held_span_left_s14(distance_reduce_held_span_left_s14),
      .distance_reduce_held_max_left_s14 (distance_reduce_held_max_left_s14),
      .distance_reduce_held_low_s14      (distance_reduce_held_low_s14),
      .distance_reduce_stay_span_left    (distance_reduce_stay_span_left),
      .distance_reduce_stay_max_left     (distance_reduce_stay_max_left),
      .distance_reduce_stay_wrap         (distance_reduce_stay_wrap),
      .distance_reduce_stay_wrap_at      (distance_reduce_stay_wrap_at)
  );

  pho_seq_reduce u_reduce (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .cfg_loop_span_low                 (cfg_loop_span_low),
      .cfg_loop_span_wide                (cfg_loop_span_wide),
      .cfg_loop_max_zero                 (cfg_loop_max_zero),
      .cfg_loop_count                    (cfg_loop_count),
      .cfg_loop_timeout                  (cfg_loop_timeout),
      .distance_reduce_ahead_s14         (distance_reduce_ahead_s14),
      .distance_reduce_later_s14         (distance_reduce_later_s14),
      .distance_reduce_latest_s14        (distance_reduce_latest_s14),
      .distance_reduce_stay_span_left    (distance_reduce_stay_span_left),
      .distance_reduce_stay_max_left     (distance_reduce_stay_max_left),
      .distance_reduce_stay_wrap         (distance_reduce_stay_wrap),
      .distance_reduce_stay_wrap_at      (distance_reduce_stay_wrap_at),
      .top_reduce_ahead_start_s13        (level_start_s13),
      .top_reduce_start_s12              (level_start_s12),
      .top_reduce_back_start_s15         (level_start_s15),
      .distance_reduce_held_span_left_s14(distance_reduce_held_span_left_s14),
      .distance_reduce_held_max_left_s14 (distance_reduce_held_max_left_s14),
      .distance_reduce_held_low_s14      (distance_reduce_held_low_s14),
      .cfg_reduce_span_low               (cfg_reduce_span_low),
      .cfg_reduce_span_wide              (cfg_reduce_span_wide),
      .top_reduce_prefix_s12             (entry_top_prefix_s12),
      .top_reduce_prefix_s13             (prefix_start_s13),
      .loop_reduce_level_hot             (loop_reduce_level_hot),
      .loop_reduce_level_hot_prior       (loop_reduce_level_hot_prior),
      .loop_reduce_level_hot_wide        (loop_reduce_level_hot_wide),
      .loop_reduce_level_hot_count       (loop_reduce_level_hot_count),
      .loop_reduce_level_hot_start       (loop_reduce_level_hot_start),
      .loop_reduce_mode_hot              (loop_reduce_mode_hot),
      .loop_reduce_entry_offset          (loop_reduce_entry_offset),
      .loop_reduce_boundary              (loop_reduce_boundary),
      .loop_reduce_exact                 (loop_reduce_exact),
      .loop_reduce_step                  (loop_reduce_step),
      .loop_reduce_carried               (loop_reduce_carried),
      .loop_reduce_fresh_count           (loop_reduce_fresh_count),
      .reduce_loop_ok                    (reduce_loop_ok),
      .reduce_loop_target                (reduce_loop_target),
      .reduce_loop_exact                 (reduce_loop_exact),
      .reduce_loop_limit                 (reduce_loop_limit),
      .reduce_loop_step                  (reduce_loop_step),
      .reduce_loop_carried               (reduce_loop_carried),
      .reduce_loop_last                  (reduce_loop_last)
  );

  pho_seq_loop u_loop (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_loop_restart           (cfg_loop_restart),
      .cfg_loop_final             (cfg_loop_final),
      .cfg_loop_continuous        (cfg_loop_continuous),
      .top_loop_ctrl_s13          (ctrl_delay[CTRL_STAGES]),
      .top_loop_cond_s14          (cond_s14),
      .top_loop_prefix_s14        (prefix_s14),
      .compose_loop_count_s14     (compose_loop_count_s14),
      .compose_loop_offset_s14    (compose_loop_offset_s14),
      .compose_loop_end_s14       (compose_loop_end_s14),
      .compose_loop_position_s14  (compose_loop_position_s14),
      .next_loop_fresh_ok_s14     (next_loop_fresh_ok_s14),
      .next_loop_fresh_target_s14 (next_loop_fresh_target_s14),
      .next_loop_fresh_exact_s14  (next_loop_fresh_exact_s14),
      .next_loop_fresh_limit_s14  (next_loop_fresh_limit_s14),
      .next_loop_fresh_step_s14   (next_loop_fresh_step_s14),
      .next_loop_fresh_carried_s14(next_loop_fresh_carried_s14),
      .next_loop_fresh_count_s14  (next_loop_fresh_count_s14),
      .next_loop_fresh_last_s14   (next_loop_fresh_last_s14),
      .next_loop_bound_ok_s14     (next_loop_bound_ok_s14),
      .next_loop_bound_target_s14 (next_loop_bound_target_s14),
      .next_loop_bound_exact_s14  (next_loop_bound_exact_s14),
      .next_loop_bound_limit_s14  (next_loop_bound_limit_s14),
      .next_loop_bound_step_s14   (next_loop_bound_step_s14),
      .next_loop_bound_carried_s14(next_loop_bound_carried_s14),
      .next_loop_bound_last_s14   (next_loop_bound_last_s14),
      .reduce_loop_ok             (reduce_loop_ok),
      .reduce_loop_target         (reduce_loop_target),
      .reduce_loop_exact          (reduce_loop_exact),
      .reduce_loop_limit          (reduce_loop_limit),
      .reduce_loop_step           (reduce_loop_step),
      .reduce_loop_carried        (reduce_loop_carried),
      .reduce_loop_last           (reduce_loop_last),
      .loop_reduce_level_hot      (loop_reduce_level_hot),
      .loop_reduce_level_hot_prior(loop_reduce_level_hot_prior),
      .loop_reduce_level_hot_wide (loop_reduce_level_hot_wide),
      .loop_reduce_level_hot_setup(loop_reduce_level_hot_setup),
      .loop_reduce_level_hot_count(loop_reduce_level_hot_count),
      .loop_reduce_level_hot_start(loop_reduce_level_hot_start),
      .loop_reduce_mode_hot       (loop_reduce_mode_hot),
      .loop_reduce_entry_offset   (loop_reduce_entry_offset),
      .loop_reduce_boundary       (loop_reduce_boundary),
      .loop_reduce_exact          (loop_reduce_exact),
      .loop_reduce_step           (loop_reduce_step),
      .loop_reduce_carried        (loop_reduce_carried),
      .loop_reduce_fresh_count    (loop_reduce_fresh_count),
      .loop_top_valid_s15         (loop_top_valid_s15),
      .loop_top_level_s15         (loop_top_level_s15),
      .loop_top_first_s15         (loop_top_first_s15),
      .loop_top_first_offset_s15  (loop_top_first_offset_s15),
      .loop_top_chain_count_s15   (loop_top_chain_count_s15),
      .loop_top_chain_offset_s15  (loop_top_chain_offset_s15),
      .loop_top_trigger_s15       (loop_top_trigger_s15),
      .loop_top_level             (loop_top_level),
      .loop_top_armed             (loop_top_armed),
      .loop_top_stopped           (seq_regs_stopped)
  );

  // Keep the level that ends a single-shot run in a register of its own. When further advances of
  // the word reach the trigger, the loop stops on the level that began the word, and a commit while
  // stopped moves the loop to level 0, so neither is the level to read.
  logic [LEVEL_IDX_W-1:0] trigger_level_s15;
  logic [LEVEL_IDX_W-1:0] stop_level;

  assign trigger_level_s15 = loop_top_level_s15 + LEVEL_IDX_W'(loop_top_chain_count_s15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_level <= '0;
    end else if (loop_top_trigger_s15) begin
      stop_level <= trigger_level_s15;
    end
  end

  assign seq_regs_level = !loop_top_armed ? '0 :
                          !seq_regs_stopped ? loop_top_level :
                          loop_top_trigger_s15 ? trigger_level_s15 : stop_level;

  // stage 16: one report per completed level, with its timestamp, and the trigger for capture
  // with the report of the level that triggered, which stop_level holds in that cycle
  logic capture_trigger_s16;

  always_comb begin
    seq_capture_trigger_s16          = capture_trigger_s16 ? seq_io_report_s16[stop_level] : '0;
    seq_capture_trigger_s16.complete = capture_trigger_s16;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_io_report_s16   <= '0;
      capture_trigger_s16 <= 1'b0;
    end else begin
      capture_trigger_s16 <= loop_top_trigger_s15;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        logic [   LEVEL_IDX_W-1:0] rank;
        logic                      complete;
        logic [      OFFSET_W-1:0] position;
        logic [WINDOW_START_W-1:0] held;
        logic [        OFFSET_W:0] lower;
        logic [        OFFSET_W:0] turn;

        rank = LEVEL_IDX_W'(level) - loop_top_level_s15;
        complete = loop_top_valid_s15 && loop_top_first_s15 &&
                   (rank == '0 || (LEVEL_IDX_W'(level) > loop_top_level_s15 &&
                                   rank <= LEVEL_IDX_W'(loop_top_chain_count_s15)));
        unique case (rank)
          3'd1:    position = loop_top_chain_offset_s15[0];
          3'd2:    position = loop_top_chain_offset_s15[1];
          3'd3:    position = loop_top_chain_offset_s15[2];
          default: position = loop_top_first_offset_s15;
        endcase

        // positions below the start are held at the start, which is 32 in a gap
        held = ({1'b0, position} < level_start_s15[level]) ? level_start_s15[level] : {1'b0, position};
        turn = {1'b0, position} + {1'b0, level_phase_s15[level]};
        seq_io_report_s16[level].complete <= complete;
        seq_io_report_s16[level].offset      <= complete ? held[OFFSET_W-1:0] + level_phase_s15[level] : '0;
        seq_io_report_s16[level].beyond_word <= complete && level_delivered_s15[level] && turn[OFFSET_W];
        seq_io_report_s16[level].group <= complete ? group_s15[level] : '0;
        // the timestamp adds the position above the start to the low bits and takes the upper
        // bits ready incremented
        lower = {1'b0, level_base_s15[level][OFFSET_W-1:0]} + (held - level_start_s15[level]);
        seq_io_report_s16[level].timestamp <= !complete ? '0 :
            {lower[OFFSET_W] ? upper_next_s15[level] : level_base_s15[level][TIMESTAMP_W-1:OFFSET_W], lower[OFFSET_W-1:0]};
      end
    end
  end

endmodule
