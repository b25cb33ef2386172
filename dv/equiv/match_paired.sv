// one lane's matchers with the load a cycle after the decode, as pho_lane_match_array drives them,
// since the decoded setup takes no reset and is read only by a load that follows a decode
module pho_lane_match_paired
  import pho_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  pho_match_cfg_t    [MATCHERS_PER_LANE-1:0]             regs_match_cfg,
    input  logic                                                  array_match_decode_s4,
    input  logic                                                  array_match_valid_s5,
    input  pho_lane_window_t                                      array_match_window_s5,
    output logic              [MATCHERS_PER_LANE-1:0][WORD_W-1:0] match_merge_hit_s7
);

  logic load_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_s5 <= 1'b0;
    end else begin
      load_s5 <= array_match_decode_s4;
    end
  end

  pho_lane_match u_lane_match (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_match_cfg       (regs_match_cfg),
      .array_match_decode_s4(array_match_decode_s4),
      .array_match_load_s5  (load_s5),
      .array_match_valid_s5 (array_match_valid_s5),
      .array_match_window_s5(array_match_window_s5),
      .match_merge_hit_s7   (match_merge_hit_s7)
  );

endmodule
