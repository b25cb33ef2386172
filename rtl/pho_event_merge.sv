module pho_event_merge
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the lane range is used here
    input  pho_group_cfg_t   [        NUM_GROUPS-1:0]                regs_merge_group_cfg,
    // disarm and commit do not touch the merge
    input  pho_ctrl_t                                                regs_merge_ctrl_s0,
    input  logic                                                     regs_merge_clear_hits,
    input  logic                                                     regs_merge_clear_suppressed,
    // first word, byte phase, reference lane and word offset are for other units
    input  pho_group_align_t [        NUM_GROUPS-1:0]                deskew_merge_align_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [         NUM_LANES-1:0][   WORD_W-1:0] deskew_merge_error_s4,
    input  logic             [ NUM_LANE_MATCHERS-1:0][   WORD_W-1:0] match_merge_hit_s7,
    input  pho_group_hit_t   [NUM_GROUP_MATCHERS-1:0]                group_merge_hit_s6,
    input  pho_dict_hit_t    [    NUM_DICT_PORTS-1:0]                dict_merge_hit_s7,
    input  logic             [       GROUP_IDX_W-1:0]                dict_merge_group_s7,
    input  logic             [         NUM_XTRIG-1:0]                io_merge_xtrig_s0,
    output pho_events_t                                              merge_seq_events_s8,
    output logic             [ NUM_LANE_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_hit_count,
    output logic             [NUM_GROUP_MATCHERS-1:0][COUNTER_W-1:0] merge_regs_group_hit_count,
    output logic             [    NUM_DICT_PORTS-1:0][COUNTER_W-1:0] merge_regs_dict_hit_count,
    output logic             [        NUM_GROUPS-1:0][COUNTER_W-1:0] merge_regs_suppressed_count
);

  localparam int unsigned UI_PARTS = 3;
  localparam int unsigned UI_PART_W = TIMESTAMP_W / UI_PARTS;
  localparam int unsigned XTRIG_DEPTH = STAGE_EVENTS - STAGE_INGRESS;
  localparam int unsigned ANCHOR_DEPTH = STAGE_ALIGNED - STAGE_INGRESS;

  logic [        NUM_GROUPS-1:0][    LANE_COUNT_W:0]              group_first;
  logic [        NUM_GROUPS-1:0][    LANE_COUNT_W:0]              group_end;
  logic [        NUM_GROUPS-1:0][     MAX_LANES-1:0]              lane_member_s4;
  logic [         MAX_LANES-1:0][   GROUP_IDX_W-1:0]              lane_group_s4;
  logic [         MAX_LANES-1:0][   GROUP_IDX_W-1:0]              lane_group_s5;
  logic [         MAX_LANES-1:0][   GROUP_IDX_W-1:0]              lane_group_s6;
  logic [         MAX_LANES-1:0][   GROUP_IDX_W-1:0]              lane_group_s7;
  logic [        ANCHOR_DEPTH:1]                                  anchor_load;
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              anchor_ui;
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              ui_s4;
  logic [        NUM_GROUPS-1:0]                                  word_delivered_s4;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0]              start_s4;
  logic [        NUM_GROUPS-1:0][      OFFSET_W-1:0]              phase_s4;
  logic [        NUM_GROUPS-1:0]                                  lost_s4;
  logic [        NUM_GROUPS-1:0]                                  lost_s5;
  logic [        NUM_GROUPS-1:0]                                  lost_s6;
  logic [        NUM_GROUPS-1:0]                                  lost_s7;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low part takes no borrow and the top part passes none on
  logic [        NUM_GROUPS-1:0][      UI_PARTS-1:0][UI_PART_W:0] base_part_s5;
  logic [        NUM_GROUPS-1:0][      UI_PARTS-1:0][UI_PART_W:0] base_part_borrowed_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              base_ui_s5;
  logic [        NUM_GROUPS-1:0]                                  word_delivered_s5;
  logic [        NUM_GROUPS-1:0]                                  word_delivered_s6;
  logic [        NUM_GROUPS-1:0]                                  word_delivered_s7;
  logic [        NUM_GROUPS-1:0]                                  word_delivered_s8;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0]              start_s5;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0]              start_s6;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0]              start_s7;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0]              start_s8;
  logic [        NUM_GROUPS-1:0][      OFFSET_W-1:0]              phase_s5;
  logic [        NUM_GROUPS-1:0][      OFFSET_W-1:0]              phase_s6;
  logic [        NUM_GROUPS-1:0][      OFFSET_W-1:0]              phase_s7;
  logic [        NUM_GROUPS-1:0][      OFFSET_W-1:0]              phase_s8;
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              base_ui_s6;
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              base_ui_s7;
  logic [        NUM_GROUPS-1:0][   TIMESTAMP_W-1:0]              base_ui_s8;
  logic [         MAX_LANES-1:0]                                  lane_lost_s4;
  logic [         MAX_LANES-1:0]                                  lane_lost_s5;
  logic [         MAX_LANES-1:0]                                  lane_lost_s6;
  logic [         MAX_LANES-1:0]                                  lane_lost_s7;
  logic [         NUM_LANES-1:0]                                  error_any_s5;
  logic [         NUM_LANES-1:0]                                  error_any_s6;
  logic [         NUM_LANES-1:0]                                  error_any_s7;
  logic [         NUM_LANES-1:0][        WORD_W-1:0]              error_s5;
  logic [         NUM_LANES-1:0][        WORD_W-1:0]              error_s6;
  logic [         NUM_LANES-1:0][        WORD_W-1:0]              error_s7;
  logic [NUM_GROUP_MATCHERS-1:0][        WORD_W-1:0]              group_hit_s7;
  logic [NUM_GROUP_MATCHERS-1:0][   BYTE_HITS_W-1:0]              group_byte_hits_s7;
  logic [NUM_GROUP_MATCHERS-1:0][   GROUP_IDX_W-1:0]              group_bound_s7;
  logic [NUM_GROUP_MATCHERS-1:0]                                  group_lost_s7;
  logic                                                           dict_lost_s7;
  logic [    NUM_DICT_PORTS-1:0]                                  dict_port_hit_s7;
  logic [       XTRIG_DEPTH-1:1][     NUM_XTRIG-1:0]              xtrig_delay;

  // lanes of each group, taken from the group state rather than the enable bit because a refused
  // enable leaves the group disabled with a range that may overlap another group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_first[g] = (LANE_COUNT_W + 1)'(regs_merge_group_cfg[g].first_lane);
      group_end[g]   = group_first[g] + (LANE_COUNT_W + 1)'(regs_merge_group_cfg[g].lane_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_member_s4 <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int lane = 0; lane < MAX_LANES; lane++) begin
          lane_member_s4[g][lane] <= deskew_merge_align_s3[g].state != ALIGN_DISABLED &&
              lane < NUM_LANES && (LANE_COUNT_W + 1)'(lane) >= group_first[g] &&
              (LANE_COUNT_W + 1)'(lane) < group_end[g];
        end
      end
    end
  end

  // arm anchor, taken from the first-lane count of the arm reference cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_load <= '0;
    end else begin
      anchor_load <= {
        anchor_load[ANCHOR_DEPTH-1:1],
        regs_merge_ctrl_s0.arm ||
            (regs_merge_ctrl_s0.rearm && regs_merge_ctrl_s0.armed && !regs_merge_ctrl_s0.segmented)
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_ui <= '0;
    end else if (anchor_load[ANCHOR_DEPTH]) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        anchor_ui[g] <= deskew_merge_align_s3[g].first_lane_ui;
      end
    end
  end

  // group state at stage 4, with no new bit outside LOCKED
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_delivered_s4 <= '0;
      lost_s4           <= '0;
      start_s4          <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        word_delivered_s4[g] <= deskew_merge_align_s3[g].word_valid;
        lost_s4[g]           <= deskew_merge_align_s3[g].lost;
        if (deskew_merge_align_s3[g].state == ALIGN_LOCKED) begin
          start_s4[g] <= deskew_merge_align_s3[g].start;
        end else begin
          start_s4[g] <= WINDOW_START_W'(WORD_W);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ui_s4[g]    <= deskew_merge_align_s3[g].frontier_ui;
      phase_s4[g] <= deskew_merge_align_s3[g].phase;
    end
  end

  // position base, the frontier UI less the anchor, as a carry-select subtraction in parts with
  // both borrow-in results registered before the select, because synthesis merges the parts into
  // one long chain otherwise; the anchor register already holds the anchor of the arm cycle when
  // its window is at stage 4
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int part = 0; part < UI_PARTS; part++) begin
        base_part_s5[g][part] <= {1'b0, ui_s4[g][part*UI_PART_W+:UI_PART_W]} -
            {1'b0, anchor_ui[g][part*UI_PART_W+:UI_PART_W]};
        base_part_borrowed_s5[g][part] <= {1'b0, ui_s4[g][part*UI_PART_W+:UI_PART_W]} +
            {1'b1, ~anchor_ui[g][part*UI_PART_W+:UI_PART_W]};
      end
    end
  end


  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic borrow;
      borrow = 1'b0;
      for (int part = 0; part < UI_PARTS; part++) begin
        if (borrow) begin
          base_ui_s5[g][part*UI_PART_W+:UI_PART_W] = base_part_borrowed_s5[g][part][UI_PART_W-1:0];
          borrow                                   = base_part_borrowed_s5[g][part][UI_PART_W];
        end else begin
          base_ui_s5[g][part*UI_PART_W+:UI_PART_W] = base_part_s5[g][part][UI_PART_W-1:0];
          borrow                                   = base_part_s5[g][part][UI_PART_W];
        end
      end
    end
  end

  // window start, phase and word flag travel with the base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_delivered_s5 <= '0;
      word_delivered_s6 <= '0;
      word_delivered_s7 <= '0;
      word_delivered_s8 <= '0;
      start_s5          <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      start_s6          <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      start_s7          <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      start_s8          <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
    end else begin
      word_delivered_s5 <= word_delivered_s4;
      word_delivered_s6 <= word_delivered_s5;
      word_delivered_s7 <= word_delivered_s6;
      word_delivered_s8 <= word_delivered_s7;
      start_s5          <= start_s4;
      start_s6          <= start_s5;
      start_s7          <= start_s6;
      start_s8          <= start_s7;
    end
  end

  always_ff @(posedge clk) begin
    phase_s5   <= phase_s4;
    phase_s6   <= phase_s5;
    phase_s7   <= phase_s6;
    phase_s8   <= phase_s7;
    base_ui_s6 <= base_ui_s5;
    base_ui_s7 <= base_ui_s6;
    base_ui_s8 <= base_ui_s7;
  end

  // lanes of a group that has lost alignment
  always_comb begin
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      lane_lost_s4[lane]  = 1'b0;
      lane_group_s4[lane] = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (lane_member_s4[g][lane]) begin
          lane_lost_s4[lane]  = lost_s4[g];
          lane_group_s4[lane] = GROUP_IDX_W'(g);
        end
      end
    end
  end

  // groups that have lost alignment, for the group matchers and the dictionary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_s5 <= '0;
      lost_s6 <= '0;
      lost_s7 <= '0;
    end else begin
      lost_s5 <= lost_s4;
      lost_s6 <= lost_s5;
      lost_s7 <= lost_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_lost_s5  <= '0;
      lane_lost_s6  <= '0;
      lane_lost_s7  <= '0;
      lane_group_s5 <= '0;
      lane_group_s6 <= '0;
      lane_group_s7 <= '0;
    end else begin
      lane_lost_s5  <= lane_lost_s4;
      lane_lost_s6  <= lane_lost_s5;
      lane_lost_s7  <= lane_lost_s6;
      lane_group_s5 <= lane_group_s4;
      lane_group_s6 <= lane_group_s5;
      lane_group_s7 <= lane_group_s6;
    end
  end

  // suppress lane hits
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int unsigned FIRST = lane * MATCHERS_PER_LANE;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_seq_events_s8.lane_hit[FIRST+:MATCHERS_PER_LANE] <= '0;
      end else begin
        merge_seq_events_s8.lane_hit[FIRST+:MATCHERS_PER_LANE] <=
            lane_lost_s7[lane] ? '0 : match_merge_hit_s7[FIRST+:MATCHERS_PER_LANE];
      end
    end
  end

  // checker error windows, carried to the lane hits' stage with a flag for any bit set
  // the vectors themselves take no reset, and a clear flag masks them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_any_s5 <= '0;
      error_any_s6 <= '0;
      error_any_s7 <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        error_any_s5[lane] <= |deskew_merge_error_s4[lane];
      end
      error_any_s6 <= error_any_s5;
      error_any_s7 <= error_any_s6;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (|deskew_merge_error_s4[lane]) begin
        error_s5[lane] <= deskew_merge_error_s4[lane];
      end
      if (error_any_s5[lane]) begin
        error_s6[lane] <= error_s5[lane];
      end
      if (error_any_s6[lane]) begin
        error_s7[lane] <= error_s6[lane];
      end
    end
  end

  // suppress error vectors like the lane hits
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_seq_events_s8.prbs_error[lane] <= '0;
      end else begin
        merge_seq_events_s8.prbs_error[lane] <=
            (error_any_s7[lane] && !lane_lost_s7[lane]) ? error_s7[lane] : '0;
      end
    end
  end

  if (NUM_LANES < MAX_LANES) begin : g_unused_lanes
    assign merge_seq_events_s8.lane_hit[NUM_LANE_MATCHERS-1:NUM_LANES*MATCHERS_PER_LANE] = '0;
    assign merge_seq_events_s8.prbs_error[MAX_LANES-1:NUM_LANES]                         = '0;
  end

  // cross-trigger delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xtrig_delay <= '0;
    end else begin
      xtrig_delay[1] <= io_merge_xtrig_s0;
      for (int stage = 2; stage < XTRIG_DEPTH; stage++) begin
        xtrig_delay[stage] <= xtrig_delay[stage-1];
      end
    end
  end

  // group matcher hits with the state of their bound group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_s7       <= '0;
      group_byte_hits_s7 <= '0;
      group_bound_s7     <= '0;
      group_lost_s7      <= '0;
    end else begin
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        group_hit_s7[m]       <= group_merge_hit_s6[m].hit;
        group_byte_hits_s7[m] <= group_merge_hit_s6[m].byte_hits;
        group_bound_s7[m]     <= group_merge_hit_s6[m].group;
        group_lost_s7[m]      <= lost_s6[group_merge_hit_s6[m].group];
      end
    end
  end

  // dictionary hits with the state of the searched group
  assign dict_lost_s7 = lost_s7[dict_merge_group_s7];

  always_comb begin
    for (int p = 0; p < NUM_DICT_PORTS; p++) begin
      dict_port_hit_s7[p] = dict_merge_hit_s7[p].hit;
    end
  end

  // event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_seq_events_s8.group_hit <= '0;
      merge_seq_events_s8.dict_hit  <= '0;
      merge_seq_events_s8.xtrig     <= '0;
    end else begin
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        merge_seq_events_s8.group_hit[m] <= group_lost_s7[m] ? '0 : group_hit_s7[m];
      end
      merge_seq_events_s8.dict_hit <= dict_lost_s7 ? '0 : dict_merge_hit_s7;
      merge_seq_events_s8.xtrig    <= xtrig_delay[XTRIG_DEPTH-1];
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_position
    assign merge_seq_events_s8.position[g].start          = start_s8[g];
    assign merge_seq_events_s8.position[g].phase          = phase_s8[g];
    assign merge_seq_events_s8.position[g].word_delivered = word_delivered_s8[g];
    assign merge_seq_events_s8.position[g].base_ui        = base_ui_s8[g];
  end

  // hit and suppressed counters
  pho_event_merge_counters #(
      .NUM_LANES(NUM_LANES)
  ) u_counters (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_merge_clear_hits      (regs_merge_clear_hits),
      .regs_merge_clear_suppressed(regs_merge_clear_suppressed),
      .match_merge_hit_s7         (match_merge_hit_s7),
      .merge_lane_lost_s7         (lane_lost_s7),
      .merge_lane_group_s7        (lane_group_s7),
      .merge_group_hit_s7         (group_hit_s7),
      .merge_group_byte_hits_s7   (group_byte_hits_s7),
      .merge_group_bound_s7       (group_bound_s7),
      .merge_group_lost_s7        (group_lost_s7),
      .merge_dict_hit_s7          (dict_port_hit_s7),
      .merge_dict_group_s7        (dict_merge_group_s7),
      .merge_dict_lost_s7         (dict_lost_s7),
      .merge_regs_hit_count       (merge_regs_hit_count),
      .merge_regs_group_hit_count (merge_regs_group_hit_count),
      .merge_regs_dict_hit_count  (merge_regs_dict_hit_count),
      .merge_regs_suppressed_count(merge_regs_suppressed_count)
  );

endmodule
