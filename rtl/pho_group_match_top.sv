module pho_group_match_top
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  pho_group_match_cfg_t [NUM_GROUP_MATCHERS-1:0] regs_group_cfg,
    input  logic                 [       GROUP_IDX_W-1:0] regs_group_dict_group,
    input  logic                                          regs_group_commit_s0,
    input  pho_group_cfg_t       [        NUM_GROUPS-1:0] regs_group_lane_cfg,
    input  pho_aligned_word_t    [         NUM_LANES-1:0] deskew_group_word_s3,
    input  pho_group_align_t     [        NUM_GROUPS-1:0] deskew_group_align_s3,
    output pho_group_stream_t                             group_dict_stream_s4,
    output pho_group_hit_t       [NUM_GROUP_MATCHERS-1:0] group_merge_hit_s6
);

  logic                                commit_s1;
  logic                                commit_s2;
  logic                                commit_s3;
  logic              [GROUP_IDX_W-1:0] dict_group;
  pho_group_stream_t [ NUM_GROUPS-1:0] destripe_match_stream_s4;

  // commit token, decodes the setup at stage 2 and loads it at stage 3 for the word of the commit
  // cycle at stage 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s1 <= 1'b0;
      commit_s2 <= 1'b0;
      commit_s3 <= 1'b0;
    end else begin
      commit_s1 <= regs_group_commit_s0;
      commit_s2 <= commit_s1;
      commit_s3 <= commit_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dict_group <= '0;
    end else if (commit_s3) begin
      dict_group <= regs_group_dict_group;
    end
  end

  pho_destripe #(
      .NUM_LANES(NUM_LANES)
  ) u_destripe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_destripe_lane_cfg  (regs_group_lane_cfg),
      .deskew_destripe_word_s3 (deskew_group_word_s3),
      .deskew_destripe_align_s3(deskew_group_align_s3),
      .destripe_match_stream_s4(destripe_match_stream_s4)
  );

  assign group_dict_stream_s4 = destripe_match_stream_s4[dict_group];

  for (genvar m = 0; m < NUM_GROUP_MATCHERS; m++) begin : g_matcher
    pho_group_match u_group_match (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .regs_match_cfg          (regs_group_cfg[m]),
        .group_match_decode_s2   (commit_s2),
        .group_match_load_s3     (commit_s3),
        .destripe_match_stream_s4(destripe_match_stream_s4),
        .match_merge_hit_s6      (group_merge_hit_s6[m])
    );
  end

endmodule
