module pho_lane_match_array
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // matchers of lanes past NUM_LANES are not built
    input  pho_match_cfg_t    [NUM_LANE_MATCHERS-1:0]             regs_match_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  regs_match_commit_s0,
    input  pho_aligned_word_t [        NUM_LANES-1:0]             deskew_match_word_s3,
    output logic              [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] match_merge_hit_s5
);

  logic commit_s1;
  logic commit_s2;
  logic commit_s3;

  // commit token, loads the setup for the word of the commit cycle at stage 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s1 <= 1'b0;
      commit_s2 <= 1'b0;
      commit_s3 <= 1'b0;
    end else begin
      commit_s1 <= regs_match_commit_s0;
      commit_s2 <= commit_s1;
      commit_s3 <= commit_s2;
    end
  end

  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_lane
    localparam int unsigned FIRST = lane * MATCHERS_PER_LANE;
    if (lane < NUM_LANES) begin : g_used
      pho_lane_match u_lane_match (
          .clk                 (clk),
          .rst_n               (rst_n),
          .regs_match_cfg      (regs_match_cfg[FIRST+:MATCHERS_PER_LANE]),
          .array_match_load_s3 (commit_s3),
          .deskew_match_word_s3(deskew_match_word_s3[lane]),
          .match_merge_hit_s5  (match_merge_hit_s5[FIRST+:MATCHERS_PER_LANE])
      );
    end else begin : g_unused
      assign match_merge_hit_s5[FIRST+:MATCHERS_PER_LANE] = '0;
    end
  end

endmodule
