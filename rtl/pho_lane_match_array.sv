module pho_lane_match_array
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // matchers of lanes past NUM_LANES are not built
    input  pho_match_cfg_t   [NUM_LANE_MATCHERS-1:0]             regs_match_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 regs_match_commit_s0,
    input  pho_lane_window_t [        NUM_LANES-1:0]             deskew_match_window_s3,
    output logic             [NUM_LANE_MATCHERS-1:0][WORD_W-1:0] match_merge_hit_s7
);

  logic                             commit_s1;
  logic                             commit_s2;
  logic                             commit_s3;
  logic                             commit_s4;
  logic                             commit_s5;
  logic             [NUM_LANES-1:0] window_valid_s3;
  logic             [NUM_LANES-1:0] window_valid_s4;
  logic             [NUM_LANES-1:0] window_valid_s5;
  pho_lane_window_t [NUM_LANES-1:0] window_s4;
  pho_lane_window_t [NUM_LANES-1:0] window_s5;

  // commit token, decodes the setup at stage 4 and loads it at stage 5 for the window of the
  // commit cycle at stage 6
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_s1 <= 1'b0;
      commit_s2 <= 1'b0;
      commit_s3 <= 1'b0;
      commit_s4 <= 1'b0;
      commit_s5 <= 1'b0;
    end else begin
      commit_s1 <= regs_match_commit_s0;
      commit_s2 <= commit_s1;
      commit_s3 <= commit_s2;
      commit_s4 <= commit_s3;
      commit_s5 <= commit_s4;
    end
  end

  // windows wait here, so that the merge has no wide hit vectors to delay
  // a first window without a new bit is kept, because it restarts the history
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      window_valid_s3[lane] = deskew_match_window_s3[lane].first ||
          deskew_match_window_s3[lane].start != WINDOW_START_W'(WORD_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_s4 <= '0;
      window_valid_s5 <= '0;
    end else begin
      window_valid_s4 <= window_valid_s3;
      window_valid_s5 <= window_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (window_valid_s3[lane]) begin
        window_s4[lane] <= deskew_match_window_s3[lane];
      end
      if (window_valid_s4[lane]) begin
        window_s5[lane] <= window_s4[lane];
      end
    end
  end

  for (genvar lane = 0; lane < MAX_LANES; lane++) begin : g_lane
    localparam int unsigned FIRST = lane * MATCHERS_PER_LANE;
    if (lane < NUM_LANES) begin : g_used
      pho_lane_match u_lane_match (
          .clk                  (clk),
          .rst_n                (rst_n),
          .regs_match_cfg       (regs_match_cfg[FIRST+:MATCHERS_PER_LANE]),
          .array_match_decode_s4(commit_s4),
          .array_match_load_s5  (commit_s5),
          .array_match_valid_s5 (window_valid_s5[lane]),
          .array_match_window_s5(window_s5[lane]),
          .match_merge_hit_s7   (match_merge_hit_s7[FIRST+:MATCHERS_PER_LANE])
      );
    end else begin : g_unused
      assign match_merge_hit_s7[FIRST+:MATCHERS_PER_LANE] = '0;
    end
  end

endmodule
