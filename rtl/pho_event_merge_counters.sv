module pho_event_merge_counters
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          regs_merge_clear_hits,
    input  logic                                          regs_merge_clear_suppressed,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past NUM_LANES carry no hits
    input  logic [NUM_LANE_MATCHERS-1:0][     WORD_W-1:0] match_merge_hit_s7,
    input  logic [        MAX_LANES-1:0]                  merge_lane_lost_s7,
    input  logic [        MAX_LANES-1:0][GROUP_IDX_W-1:0] merge_lane_group_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_LANE_MATCHERS-1:0][  COUNTER_W-1:0] merge_regs_hit_count,
    output logic [       NUM_GROUPS-1:0][  COUNTER_W-1:0] merge_regs_suppressed_count
);

  localparam int unsigned POPCOUNT_W = OFFSET_W + 1;
  localparam int unsigned LANE_SUM_W = POPCOUNT_W + 2;
  localparam int unsigned GROUP_SUM_W = LANE_SUM_W + LANE_IDX_W;

  function automatic logic [POPCOUNT_W-1:0] popcount(logic [WORD_W-1:0] bits);
    logic [POPCOUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < WORD_W; i++) begin
      total = total + POPCOUNT_W'(bits[i]);
    end
    return total;
  endfunction

  logic [ NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] popcount_s8;
  logic [ NUM_LANES-1:0]                                        lane_lost_s8;
  logic [ NUM_LANES-1:0][      GROUP_IDX_W-1:0]                 lane_group_s8;
  logic [ NUM_LANES-1:0][      GROUP_IDX_W-1:0]                 lane_group_s9;
  logic [ NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s9;
  logic [ NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s10;
  logic [ NUM_LANES-1:0][       LANE_SUM_W-1:0]                 lane_suppressed_s9;
  logic [NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s9;
  logic [NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s10;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [LANE_SUM_W-1:0] lane_total_s8;

    // popcount of the raw hits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        popcount_s8[lane]   <= '0;
        lane_lost_s8[lane]  <= 1'b0;
        lane_group_s8[lane] <= '0;
      end else begin
        for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
          popcount_s8[lane][k] <= popcount(match_merge_hit_s7[lane*MATCHERS_PER_LANE+k]);
        end
        lane_lost_s8[lane]  <= merge_lane_lost_s7[lane];
        lane_group_s8[lane] <= merge_lane_group_s7[lane];
      end
    end

    // split kept and suppressed hits
    always_comb begin
      lane_total_s8 = '0;
      for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
        lane_total_s8 = lane_total_s8 + LANE_SUM_W'(popcount_s8[lane][k]);
      end
    end

    // hit addends wait for the group sums, so that every counter adds the same reference cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_addend_s9[lane]      <= '0;
        hit_addend_s10[lane]     <= '0;
        lane_suppressed_s9[lane] <= '0;
        lane_group_s9[lane]      <= '0;
      end else begin
        hit_addend_s9[lane]      <= lane_lost_s8[lane] ? '0 : popcount_s8[lane];
        hit_addend_s10[lane]     <= hit_addend_s9[lane];
        lane_suppressed_s9[lane] <= lane_lost_s8[lane] ? lane_total_s8 : '0;
        lane_group_s9[lane]      <= lane_group_s8[lane];
      end
    end

    // hit counters
    for (genvar k = 0; k < MATCHERS_PER_LANE; k++) begin : g_matcher
      pho_event_merge_counter #(
          .COUNT_W (COUNTER_W),
          .ADDEND_W(POPCOUNT_W)
      ) u_hit_counter (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (regs_merge_clear_hits),
          .addend(hit_addend_s10[lane][k]),
          .count (merge_regs_hit_count[lane*MATCHERS_PER_LANE+k])
      );
    end
  end

  if (NUM_LANES < MAX_LANES) begin : g_unused_lanes
    assign merge_regs_hit_count[NUM_LANE_MATCHERS-1:NUM_LANES*MATCHERS_PER_LANE] = '0;
  end

  // suppressed hits per group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_suppressed_s9[g] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_group_s9[lane] == GROUP_IDX_W'(g)) begin
          group_suppressed_s9[g] = group_suppressed_s9[g] + GROUP_SUM_W'(lane_suppressed_s9[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_suppressed_s10 <= '0;
    end else begin
      group_suppressed_s10 <= group_suppressed_s9;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    pho_event_merge_counter #(
        .COUNT_W (COUNTER_W),
        .ADDEND_W(GROUP_SUM_W)
    ) u_suppressed_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (regs_merge_clear_suppressed),
        .addend(group_suppressed_s10[g]),
        .count (merge_regs_suppressed_count[g])
    );
  end

endmodule
