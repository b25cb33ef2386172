// one lane's matchers driven as pho_lane_match_array drives them: the load a cycle after the
// decode, since the decoded setup takes no reset and is read only by a load that follows a decode,
// and a window that is valid when it is first or has a new bit, with a start of at most 32 as the
// deskew delivers it
module pho_lane_match_paired
  import pho_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  pho_match_cfg_t    [MATCHERS_PER_LANE-1:0]             regs_match_cfg,
    input  logic                                                  array_match_decode_s4,
    input  pho_lane_window_t                                      array_match_window_s5,
    output logic              [MATCHERS_PER_LANE-1:0][WORD_W-1:0] match_merge_hit_s7
);

  logic             load_s5;
  logic             valid_s5;
  pho_lane_window_t window_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_s5 <= 1'b0;
    end else begin
      load_s5 <= array_match_decode_s4;
    end
  end

  always_comb begin
    window_s5 = array_match_window_s5;
    if (window_s5.start > WINDOW_START_W'(WORD_W)) window_s5.start = WINDOW_START_W'(WORD_W);
    valid_s5 = window_s5.first || window_s5.start != WINDOW_START_W'(WORD_W);
  end

  pho_lane_match u_lane_match (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_match_cfg       (regs_match_cfg),
      .array_match_decode_s4(array_match_decode_s4),
      .array_match_load_s5  (load_s5),
      .array_match_valid_s5 (valid_s5),
      .array_match_window_s5(window_s5),
      .match_merge_hit_s7   (match_merge_hit_s7)
  );

endmodule
