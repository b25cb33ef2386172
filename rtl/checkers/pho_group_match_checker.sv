module pho_group_match_checker
  import pho_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_group_cfg,
    input logic                 [       GROUP_IDX_W-1:0] regs_group_dict_group,
    input logic                                          regs_group_commit_s0,
    // only the word flags are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_group_align_t     [        NUM_GROUPS-1:0] deskew_group_align_s3,
    input pho_group_stream_t    [        NUM_GROUPS-1:0] destripe_match_stream_s4,
    input pho_group_stream_t                             group_dict_stream_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input pho_group_hit_t       [NUM_GROUP_MATCHERS-1:0] group_merge_hit_s6,
    input logic                                          group_match_load_s3,
    input logic                 [       GROUP_IDX_W-1:0] group_dict_group
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LOAD_STAGE = STAGE_GROUP_STREAM - 1;
  localparam int unsigned BIT_IDX_W = $clog2(BYTE_W);

  logic [          LOAD_STAGE:1]                   commit_delay;
  logic [        NUM_GROUPS-1:0]                   word_valid_s5;
  logic [        NUM_GROUPS-1:0]                   word_valid_s6;
  logic [        NUM_GROUPS-1:0][LANE_COUNT_W-1:0] lane_count_s5;
  logic [        NUM_GROUPS-1:0][LANE_COUNT_W-1:0] lane_count_s6;
  logic [NUM_GROUP_MATCHERS-1:0]                   mask_empty_s4;
  logic [NUM_GROUP_MATCHERS-1:0]                   mask_empty_s5;
  logic [NUM_GROUP_MATCHERS-1:0]                   mask_empty_s6;

  function automatic logic no_compared_bit(logic [PATTERN_W-1:0] mask,
                                           logic [PATTERN_LEN_W-1:0] length);
    int unsigned effective;
    effective = int'(length);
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

  // group words as they leave the matchers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s5 <= '0;
      word_valid_s6 <= '0;
      lane_count_s5 <= '0;
      lane_count_s6 <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        word_valid_s5[g] <= destripe_match_stream_s4[g].word_valid;
        lane_count_s5[g] <= destripe_match_stream_s4[g].lane_count;
      end
      word_valid_s6 <= word_valid_s5;
      lane_count_s6 <= lane_count_s5;
    end
  end

  // matchers without a compared bit, as loaded; all of them after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_empty_s4 <= '1;
      mask_empty_s5 <= '1;
      mask_empty_s6 <= '1;
    end else begin
      if (group_match_load_s3) begin
        for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
          mask_empty_s4[m] <=
              no_compared_bit(regs_group_cfg[m].match.mask, regs_group_cfg[m].match.length);
        end
      end
      mask_empty_s5 <= mask_empty_s4;
      mask_empty_s6 <= mask_empty_s5;
    end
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

    a_byte_hits_within_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_merge_hit_s6[m].byte_hits <=
        BYTE_HITS_W'(LANE_BYTES) * BYTE_HITS_W'(lane_count_s6[group_merge_hit_s6[m].group]));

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
        destripe_match_stream_s4[g].word_valid == $past(
        deskew_group_align_s3[g].word_valid
    ));

    a_no_history_after_first :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        deskew_group_align_s3[g].word_valid && deskew_group_align_s3[g].first_word
    ) |-> destripe_match_stream_s4[g].byte_valid[STREAM_HISTORY_BYTES-1:0] == '0);

    // on the first word only the lead bytes of a phase off the word boundary are invalid
    a_first_word_bytes :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        deskew_group_align_s3[g].word_valid && deskew_group_align_s3[g].first_word
    ) && destripe_match_stream_s4[g].byte_phase[BIT_IDX_W-1:0] == '0 |-> destripe_match_stream_s4[
        g].byte_valid[STREAM_HISTORY_BYTES] == (destripe_match_stream_s4[g].lane_count != '0));

    a_bytes_within_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        destripe_match_stream_s4[g].word_valid |->
        (destripe_match_stream_s4[g].byte_valid >>
        (STREAM_HISTORY_BYTES + LANE_BYTES * int'(destripe_match_stream_s4[g].lane_count))) == '0);
  end

  a_dict_stream_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_dict_stream_s4.group == group_dict_group);

endmodule

bind pho_group_match_top pho_group_match_checker u_group_match_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_group_cfg          (regs_group_cfg),
    .regs_group_dict_group   (regs_group_dict_group),
    .regs_group_commit_s0    (regs_group_commit_s0),
    .deskew_group_align_s3   (deskew_group_align_s3),
    .destripe_match_stream_s4(destripe_match_stream_s4),
    .group_dict_stream_s4    (group_dict_stream_s4),
    .group_merge_hit_s6      (group_merge_hit_s6),
    .group_match_load_s3     (commit_s3),
    .group_dict_group        (dict_group)
);
