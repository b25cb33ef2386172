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
    input  pho_lane_window_t     [         NUM_LANES-1:0] deskew_group_window_s3,
    input  pho_group_align_t     [        NUM_GROUPS-1:0] deskew_group_align_s3,
    output pho_group_stream_t                             group_dict_stream_s4,
    output pho_group_hit_t       [NUM_GROUP_MATCHERS-1:0] group_merge_hit_s6
);

  localparam int unsigned NUM_PAIRS = NUM_GROUP_MATCHERS / 2;
  localparam int unsigned DICT_SKIP_BYTES = PAIR_HISTORY_BYTES - STREAM_HISTORY_BYTES;

  // the dictionary keeps its released view of seven history bytes
  function automatic pho_group_stream_t dict_view(pho_group_pair_stream_t stream,
                                                  logic [LANE_COUNT_W-1:0] next_lane_count,
                                                  logic [COLUMN_IDX_W-1:0] next_column_turn);
    pho_group_stream_t view;
    view.valid            = stream.valid;
    view.group            = stream.group;
    view.lane_count       = stream.lane_count;
    view.next_lane_count  = next_lane_count;
    view.next_column_turn = next_column_turn;
    view.first_end        = stream.first_end;
    view.column_turn      = stream.column_turn;
    view.start_column     = stream.start_column;
    view.byte_valid       = stream.byte_valid[DICT_SKIP_BYTES+:STREAM_WINDOW_BYTES];
    view.data             = stream.data[DICT_SKIP_BYTES+:STREAM_WINDOW_BYTES];
    return view;
  endfunction

  logic                                                       commit_s1;
  logic                                                       commit_s2;
  logic                                                       commit_s3;
  logic                   [GROUP_IDX_W-1:0]                   dict_group;
  logic                   [GROUP_IDX_W-1:0]                   next_dict_group;
  pho_group_pair_stream_t [ NUM_GROUPS-1:0]                   destripe_match_stream_s4;
  logic                   [ NUM_GROUPS-1:0][COLUMN_IDX_W-1:0] destripe_top_column_turn_s3;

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
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_destripe_lane_cfg     (regs_group_lane_cfg),
      .deskew_destripe_window_s3  (deskew_group_window_s3),
      .deskew_destripe_align_s3   (deskew_group_align_s3),
      .destripe_top_column_turn_s3(destripe_top_column_turn_s3),
      .destripe_match_stream_s4   (destripe_match_stream_s4)
  );

  // the de-striper registers the lane range in every cycle, so the range that the stream will
  // carry next is the one set now, of the group searched after this edge
  assign next_dict_group = commit_s3 ? regs_group_dict_group : dict_group;
  assign group_dict_stream_s4 = dict_view(
      destripe_match_stream_s4[dict_group],
      regs_group_lane_cfg[next_dict_group].lane_count,
      destripe_top_column_turn_s3[next_dict_group]
  );

  // matcher pairs, the even one the head and the odd one the tail
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic [STREAM_BYTES-1:0] head_tail_differ_s5;
    logic [STREAM_BYTES-1:0] head_tail_complete_s5;
    logic                    head_tail_live_s4;

    pho_group_match #(
        .TAIL(1'b0)
    ) u_head (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .regs_match_cfg          (regs_group_cfg[2*p]),
        .regs_match_chain        (regs_group_cfg[2*p+1].match.chain),
        .regs_match_pair_group   (regs_group_cfg[2*p+1].group),
        .group_match_decode_s2   (commit_s2),
        .group_match_load_s3     (commit_s3),
        .destripe_match_stream_s4(destripe_match_stream_s4),
        .head_match_differ_s5    ('0),
        .head_match_complete_s5  ('0),
        .head_match_live_s4      (1'b0),
        .match_tail_differ_s5    (head_tail_differ_s5),
        .match_tail_complete_s5  (head_tail_complete_s5),
        .match_tail_live_s4      (head_tail_live_s4),
        .match_merge_hit_s6      (group_merge_hit_s6[2*p])
    );

    // the tail's own compare goes nowhere else
    /* verilator lint_off PINCONNECTEMPTY */
    pho_group_match #(
        .TAIL(1'b1)
    ) u_tail (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .regs_match_cfg          (regs_group_cfg[2*p+1]),
        .regs_match_chain        (regs_group_cfg[2*p+1].match.chain),
        .regs_match_pair_group   (regs_group_cfg[2*p+1].group),
        .group_match_decode_s2   (commit_s2),
        .group_match_load_s3     (commit_s3),
        .destripe_match_stream_s4(destripe_match_stream_s4),
        .head_match_differ_s5    (head_tail_differ_s5),
        .head_match_complete_s5  (head_tail_complete_s5),
        .head_match_live_s4      (head_tail_live_s4),
        .match_tail_differ_s5    (),
        .match_tail_complete_s5  (),
        .match_tail_live_s4      (),
        .match_merge_hit_s6      (group_merge_hit_s6[2*p+1])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

endmodule
