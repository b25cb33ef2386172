module pho_group_match_checker
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input pho_group_match_cfg_t   [NUM_GROUP_MATCHERS-1:0] regs_group_cfg,
    input logic                   [       GROUP_IDX_W-1:0] regs_group_dict_group,
    input logic                                            regs_group_commit_s0,
    input pho_group_cfg_t         [        NUM_GROUPS-1:0] regs_group_lane_cfg,
    input pho_lane_window_t       [         NUM_LANES-1:0] deskew_group_window_s3,
    // only the frontier of the alignment is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_group_align_t       [        NUM_GROUPS-1:0] deskew_group_align_s3,
    input pho_group_pair_stream_t [        NUM_GROUPS-1:0] destripe_match_stream_s4,
    input pho_group_stream_t                               group_dict_stream_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input pho_group_hit_t         [NUM_GROUP_MATCHERS-1:0] group_merge_hit_s6,
    input logic                                            group_match_load_s3,
    input logic                   [       GROUP_IDX_W-1:0] group_dict_group
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LOAD_STAGE = STAGE_GROUP_STREAM - 1;
  localparam int unsigned NUM_PAIRS = NUM_GROUP_MATCHERS / 2;
  localparam int unsigned DICT_SKIP_BYTES = PAIR_HISTORY_BYTES - STREAM_HISTORY_BYTES;

  logic [          LOAD_STAGE:1]                     commit_delay;
  logic [        NUM_GROUPS-1:0]                     word_valid_s5;
  logic [        NUM_GROUPS-1:0]                     word_valid_s6;
  logic [        NUM_GROUPS-1:0][  LANE_COUNT_W-1:0] lane_count_s5;
  logic [        NUM_GROUPS-1:0][  LANE_COUNT_W-1:0] lane_count_s6;
  logic [NUM_GROUP_MATCHERS-1:0]                     mask_empty_s4;
  logic [NUM_GROUP_MATCHERS-1:0]                     mask_empty_s5;
  logic [NUM_GROUP_MATCHERS-1:0]                     mask_empty_s6;
  logic [         NUM_PAIRS-1:0]                     chain_s4;
  logic [         NUM_PAIRS-1:0]                     chain_s5;
  logic [         NUM_PAIRS-1:0]                     chain_s6;
  logic [         NUM_PAIRS-1:0][   GROUP_IDX_W-1:0] tail_group_s4;
  logic [         NUM_PAIRS-1:0]                     fresh_s5;
  logic [         NUM_PAIRS-1:0]                     fresh_s6;
  logic [         NUM_PAIRS-1:0][   BYTE_HITS_W-1:0] fresh_limit_s5;
  logic [         NUM_PAIRS-1:0][   BYTE_HITS_W-1:0] fresh_limit_s6;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0] start_s4;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0] start_s5;
  logic [        NUM_GROUPS-1:0][WINDOW_START_W-1:0] start_s6;
  logic [        NUM_GROUPS-1:0][    BYTE_END_W-1:0] first_end_s3;
  logic [        NUM_GROUPS-1:0][    BYTE_END_W-1:0] first_end_s4;
  logic [        NUM_GROUPS-1:0][START_COLUMN_W-1:0] start_column_s3;
  logic [        NUM_GROUPS-1:0][START_COLUMN_W-1:0] start_column_s4;
  logic [        NUM_GROUPS-1:0][START_COLUMN_W-1:0] start_column_s5;
  logic [        NUM_GROUPS-1:0][START_COLUMN_W-1:0] start_column_s6;
  logic [        NUM_GROUPS-1:0][  COLUMN_IDX_W-1:0] column_turn_s3;
  logic [        NUM_GROUPS-1:0][  COLUMN_IDX_W-1:0] column_turn_s4;
  logic [        NUM_GROUPS-1:0]                     stream_first_s4;

  function automatic logic no_compared_bit(logic [PATTERN_W-1:0] mask,
                                           logic [PATTERN_LEN_W-1:0] length, logic whole);
    int unsigned effective;
    effective = whole ? PATTERN_W : int'(length);
    if (effective < PATTERN_MIN_LEN) effective = PATTERN_MIN_LEN;
    if (effective > PATTERN_W) effective = PATTERN_W;
    effective = effective - effective % BYTE_W;
    for (int k = 0; k < int'(effective); k++) begin
      if (mask[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // commit pulses as they must reach the matchers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_delay <= '0;
    end else begin
      commit_delay <= {commit_delay[LOAD_STAGE-1:1], regs_group_commit_s0};
    end
  end

  a_one_load_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_match_load_s3 == commit_delay[LOAD_STAGE]);

  // the matchers decode the setup one cycle before they load it
  a_setup_stable_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) group_match_load_s3 |-> $stable(
      regs_group_cfg
  ) && $stable(
      regs_group_dict_group
  ));

  // window columns from the frontier: column w ends at position 8 w + first_end, and the first
  // new column is the first that ends at or after the start
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int fe;
      int column;
      fe = (int'(deskew_group_align_s3[g].byte_phase) + BYTE_W - 1 -
            int'(deskew_group_align_s3[g].phase) % BYTE_W + BYTE_W) % BYTE_W;
      column = 0;
      while (column < COLUMNS && BYTE_W * column + fe < int'(deskew_group_align_s3[g].start)) begin
        column++;
      end
      first_end_s3[g] = BYTE_END_W'(fe);
      start_column_s3[g] = START_COLUMN_W'(column);
      column_turn_s3[g]  = COLUMN_IDX_W'((int'(deskew_group_align_s3[g].phase) + fe) % WORD_W /
                                         BYTE_W);
    end
  end

  // group windows as they leave the matchers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s5   <= '0;
      word_valid_s6   <= '0;
      lane_count_s5   <= '0;
      lane_count_s6   <= '0;
      start_s4        <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      start_s5        <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      start_s6        <= {NUM_GROUPS{WINDOW_START_W'(WORD_W)}};
      first_end_s4    <= '0;
      start_column_s4 <= {NUM_GROUPS{START_COLUMN_W'(COLUMNS)}};
      start_column_s5 <= {NUM_GROUPS{START_COLUMN_W'(COLUMNS)}};
      start_column_s6 <= {NUM_GROUPS{START_COLUMN_W'(COLUMNS)}};
      column_turn_s4  <= '0;
      stream_first_s4 <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        word_valid_s5[g]   <= destripe_match_stream_s4[g].valid;
        lane_count_s5[g]   <= destripe_match_stream_s4[g].lane_count;
        start_s4[g]        <= deskew_group_align_s3[g].start;
        stream_first_s4[g] <= deskew_group_align_s3[g].stream_first;
      end
      word_valid_s6   <= word_valid_s5;
      lane_count_s6   <= lane_count_s5;
      start_s5        <= start_s4;
      start_s6        <= start_s5;
      first_end_s4    <= first_end_s3;
      start_column_s4 <= start_column_s3;
      start_column_s5 <= start_column_s4;
      start_column_s6 <= start_column_s5;
      column_turn_s4  <= column_turn_s3;
    end
  end

  // matchers without a compared bit, as loaded, a chained tail with its head and a chained head
  // always; all of them after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_empty_s4 <= '1;
      mask_empty_s5 <= '1;
      mask_empty_s6 <= '1;
      chain_s4      <= '0;
      chain_s5      <= '0;
      chain_s6      <= '0;
    end else begin
      if (group_match_load_s3) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          chain_s4[p]      <= regs_group_cfg[2*p+1].match.chain;
          tail_group_s4[p] <= regs_group_cfg[2*p+1].group;
          if (regs_group_cfg[2*p+1].match.chain) begin
            mask_empty_s4[2*p] <= 1'b1;
            mask_empty_s4[2*p+1] <= no_compared_bit(
                regs_group_cfg[2*p+1].match.mask, regs_group_cfg[2*p+1].match.length, 1'b1
            ) && no_compared_bit(
                regs_group_cfg[2*p].match.mask, regs_group_cfg[2*p].match.length, 1'b0
            );
          end else begin
            mask_empty_s4[2*p] <= no_compared_bit(
                regs_group_cfg[2*p].match.mask, regs_group_cfg[2*p].match.length, 1'b0
            );
            mask_empty_s4[2*p+1] <= no_compared_bit(
                regs_group_cfg[2*p+1].match.mask, regs_group_cfg[2*p+1].match.length, 1'b0
            );
          end
        end
      end
      mask_empty_s5 <= mask_empty_s4;
      mask_empty_s6 <= mask_empty_s5;
      chain_s5      <= chain_s4;
      chain_s6      <= chain_s5;
    end
  end

  // a pair window is nine bytes or more, so a chained tail gives no hit at the first eight
  // bytes of a word without history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s5       <= '0;
      fresh_s6       <= '0;
      fresh_limit_s5 <= '0;
      fresh_limit_s6 <= '0;
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        int bytes;
        bytes = LANE_BYTES * int'(destripe_match_stream_s4[tail_group_s4[p]].lane_count);
        fresh_s5[p] <= chain_s4[p] && destripe_match_stream_s4[tail_group_s4[p]].valid &&
            destripe_match_stream_s4[tail_group_s4[p]].byte_valid[PAIR_HISTORY_BYTES-1:0] == '0;
        fresh_limit_s5[p] <= BYTE_HITS_W'(bytes > BYTE_W ? bytes - BYTE_W : 0);
      end
      fresh_s6       <= fresh_s5;
      fresh_limit_s6 <= fresh_limit_s5;
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    a_chained_head_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_s6[p] |-> group_merge_hit_s6[2*p].hit == '0 && group_merge_hit_s6[2*p].byte_hits == '0);

    a_fresh_pair_reach :
    assert property (@(posedge clk) disable iff (!rst_n)
        fresh_s6[p] |-> group_merge_hit_s6[2*p+1].byte_hits <= fresh_limit_s6[p]);
  end

  for (genvar m = 0; m < NUM_GROUP_MATCHERS; m++) begin : g_matcher
    logic [BYTE_W-1:0] folded;
    assign folded = group_merge_hit_s6[m].hit[0+:BYTE_W] | group_merge_hit_s6[m].hit[BYTE_W+:BYTE_W]
        | group_merge_hit_s6[m].hit[2*BYTE_W+:BYTE_W] | group_merge_hit_s6[m].hit[3*BYTE_W+:BYTE_W];

    a_hit_with_byte_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (group_merge_hit_s6[m].hit != '0) == (group_merge_hit_s6[m].byte_hits != '0));

    a_offsets_within_byte_hits :
    assert property (@(posedge clk) disable iff (!rst_n) BYTE_HITS_W'($countones(
        group_merge_hit_s6[m].hit
    )) <= group_merge_hit_s6[m].byte_hits);

    // every byte of a word ends on one bit position of the byte grid
    a_offsets_on_byte_grid :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(folded));

    a_byte_hits_need_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_merge_hit_s6[m].byte_hits != '0 |-> word_valid_s6[group_merge_hit_s6[m].group]);

    // old columns were searched in the cycles that completed them
    a_byte_hits_within_new_columns :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_merge_hit_s6[m].byte_hits <=
        BYTE_HITS_W'(COLUMNS - start_column_s6[group_merge_hit_s6[m].group]) *
        BYTE_HITS_W'(lane_count_s6[group_merge_hit_s6[m].group]));

    a_no_hit_in_old_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        (group_merge_hit_s6[m].hit & ((WORD_W'(1) << start_s6[group_merge_hit_s6[m].group]) -
        WORD_W'(1))) == '0);

    a_no_hit_without_any_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid_s6 == '0 |->
        group_merge_hit_s6[m].hit == '0 && group_merge_hit_s6[m].byte_hits == '0);

    a_empty_mask_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_empty_s6[m] |-> group_merge_hit_s6[m].byte_hits == '0);
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_stream_follows_align :
    assert property (@(posedge clk) disable iff (!rst_n)
        destripe_match_stream_s4[g].valid == (start_column_s4[g] != START_COLUMN_W'(COLUMNS)) &&
        destripe_match_stream_s4[g].start_column == start_column_s4[g]);

    a_stream_columns :
    assert property (@(posedge clk) disable iff (!rst_n)
        destripe_match_stream_s4[g].valid |->
        destripe_match_stream_s4[g].first_end == first_end_s4[g] &&
        destripe_match_stream_s4[g].column_turn == column_turn_s4[g]);

    a_no_history_after_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_first_s4[g] && destripe_match_stream_s4[g].valid |->
        destripe_match_stream_s4[g].byte_valid[PAIR_HISTORY_BYTES-1:0] == '0);

    // on the first window a byte is valid exactly when it begins at or after the start
    for (genvar j = 0; j < STREAM_BYTES; j++) begin : g_first_byte
      a_first_window_byte :
      assert property (@(posedge clk) disable iff (!rst_n)
          stream_first_s4[g] && destripe_match_stream_s4[g].valid &&
          j < LANE_BYTES * int'(destripe_match_stream_s4[g].lane_count) |->
          destripe_match_stream_s4[g].byte_valid[PAIR_HISTORY_BYTES+j] ==
          (BYTE_W * (j / int'(destripe_match_stream_s4[g].lane_count)) +
           int'(destripe_match_stream_s4[g].first_end) >= int'(start_s4[g]) + BYTE_W - 1));
    end

    a_bytes_within_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        destripe_match_stream_s4[g].valid |->
        (destripe_match_stream_s4[g].byte_valid >>
        (PAIR_HISTORY_BYTES + LANE_BYTES * int'(destripe_match_stream_s4[g].lane_count))) == '0);
  end

  // the tails step by each lane's own start and first, and validity by the group's
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_lanes
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      a_lane_window_follows_group :
      assert property (@(posedge clk) disable iff (!rst_n)
          deskew_group_align_s3[g].state == ALIGN_LOCKED &&
          lane >= int'(regs_group_lane_cfg[g].first_lane) &&
          lane < int'(regs_group_lane_cfg[g].first_lane) + int'(regs_group_lane_cfg[g].lane_count) |->
          deskew_group_window_s3[lane].start == deskew_group_align_s3[g].start &&
          deskew_group_window_s3[lane].first == deskew_group_align_s3[g].stream_first);
    end
  end

  a_dict_stream_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_dict_stream_s4.group == group_dict_group);

  // the dictionary sees the newest seven history bytes of the matchers' stream, unknown data
  // bytes before the first word included
  a_dict_stream_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_dict_stream_s4.byte_valid ===
      destripe_match_stream_s4[group_dict_group].byte_valid[DICT_SKIP_BYTES+:STREAM_WINDOW_BYTES] &&
      group_dict_stream_s4.data ===
      destripe_match_stream_s4[group_dict_group].data[DICT_SKIP_BYTES+:STREAM_WINDOW_BYTES]);

endmodule

bind pho_group_match_top pho_group_match_checker #(
    .NUM_LANES(NUM_LANES)
) u_group_match_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_group_cfg          (regs_group_cfg),
    .regs_group_dict_group   (regs_group_dict_group),
    .regs_group_commit_s0    (regs_group_commit_s0),
    .regs_group_lane_cfg     (regs_group_lane_cfg),
    .deskew_group_window_s3  (deskew_group_window_s3),
    .deskew_group_align_s3   (deskew_group_align_s3),
    .destripe_match_stream_s4(destripe_match_stream_s4),
    .group_dict_stream_s4    (group_dict_stream_s4),
    .group_merge_hit_s6      (group_merge_hit_s6),
    .group_match_load_s3     (commit_s3),
    .group_dict_group        (dict_group)
);
