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
  localparam int unsigned PAIR_LANES = 2;
  localparam int unsigned NUM_PAIRS = (NUM_LANES + PAIR_LANES - 1) / PAIR_LANES;
  localparam int unsigned PAIR_SUM_W = POPCOUNT_W + $clog2(PAIR_LANES * MATCHERS_PER_LANE);
  localparam int unsigned GROUP_SUM_W = POPCOUNT_W + $clog2(MAX_LANES * MATCHERS_PER_LANE);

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
  logic [ NUM_LANES-1:0][       NUM_GROUPS-1:0]                 lane_suppress_s8;
  logic [ NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s9;
  logic [ NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s10;
  logic [NUM_GROUPS-1:0][        NUM_PAIRS-1:0][PAIR_SUM_W-1:0] pair_suppressed_s8;
  logic [NUM_GROUPS-1:0][        NUM_PAIRS-1:0][PAIR_SUM_W-1:0] pair_suppressed_s9;
  logic [NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s9;
  logic [NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s10;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    // popcount of the raw hits, and the group that takes the suppressed ones
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        popcount_s8[lane]      <= '0;
        lane_lost_s8[lane]     <= 1'b0;
        lane_suppress_s8[lane] <= '0;
      end else begin
        for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
          popcount_s8[lane][k] <= popcount(match_merge_hit_s7[lane*MATCHERS_PER_LANE+k]);
        end
        lane_lost_s8[lane] <= merge_lane_lost_s7[lane];
        for (int g = 0; g < NUM_GROUPS; g++) begin
          lane_suppress_s8[lane][g] <= merge_lane_lost_s7[lane] &&
              merge_lane_group_s7[lane] == GROUP_IDX_W'(g);
        end
      end
    end

    // hit addends wait for the group sums, so that every counter adds the same reference cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_addend_s9[lane]  <= '0;
        hit_addend_s10[lane] <= '0;
      end else begin
        hit_addend_s9[lane]  <= lane_lost_s8[lane] ? '0 : popcount_s8[lane];
        hit_addend_s10[lane] <= hit_addend_s9[lane];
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

  // suppressed hits per group and lane pair
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        pair_suppressed_s8[g][pair] = '0;
        for (int lane = pair * PAIR_LANES; lane < (pair + 1) * PAIR_LANES; lane++) begin
          if (lane < NUM_LANES) begin
            for (int k = 0; k < MATCHERS_PER_LANE; k++) begin
              pair_suppressed_s8[g][pair] = pair_suppressed_s8[g][pair] +
                  PAIR_SUM_W'(popcount_s8[lane][k] & {POPCOUNT_W{lane_suppress_s8[lane][g]}});
            end
          end
        end
      end
    end
  end

  // suppressed hits per group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_suppressed_s9[g] = '0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        group_suppressed_s9[g] = group_suppressed_s9[g] + GROUP_SUM_W'(pair_suppressed_s9[g][pair]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_suppressed_s9   <= '0;
      group_suppressed_s10 <= '0;
    end else begin
      pair_suppressed_s9   <= pair_suppressed_s8;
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
