module pho_event_merge_counters
  import pho_pkg::*;
#(
    parameter int unsigned NUM_LANES = MAX_LANES
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           regs_merge_clear_hits,
    input  logic                                           regs_merge_clear_suppressed,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past NUM_LANES carry no hits
    input  logic [ NUM_LANE_MATCHERS-1:0][     WORD_W-1:0] match_merge_hit_s7,
    input  logic [         MAX_LANES-1:0]                  merge_lane_lost_s7,
    input  logic [         MAX_LANES-1:0][GROUP_IDX_W-1:0] merge_lane_group_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_GROUP_MATCHERS-1:0][     WORD_W-1:0] merge_group_hit_s7,
    input  logic [NUM_GROUP_MATCHERS-1:0][BYTE_HITS_W-1:0] merge_group_byte_hits_s7,
    input  logic [NUM_GROUP_MATCHERS-1:0][GROUP_IDX_W-1:0] merge_group_bound_s7,
    input  logic [NUM_GROUP_MATCHERS-1:0]                  merge_group_lost_s7,
    input  logic [    NUM_DICT_PORTS-1:0]                  merge_dict_hit_s7,
    input  logic [       GROUP_IDX_W-1:0]                  merge_dict_group_s7,
    input  logic                                           merge_dict_lost_s7,
    output logic [ NUM_LANE_MATCHERS-1:0][  COUNTER_W-1:0] merge_regs_hit_count,
    output logic [NUM_GROUP_MATCHERS-1:0][  COUNTER_W-1:0] merge_regs_group_hit_count,
    output logic [    NUM_DICT_PORTS-1:0][  COUNTER_W-1:0] merge_regs_dict_hit_count,
    output logic [        NUM_GROUPS-1:0][  COUNTER_W-1:0] merge_regs_suppressed_count
);

  localparam int unsigned POPCOUNT_W = OFFSET_W + 1;
  localparam int unsigned PAIR_LANES = 2;
  localparam int unsigned NUM_PAIRS = (NUM_LANES + PAIR_LANES - 1) / PAIR_LANES;
  localparam int unsigned PAIR_SUM_W = POPCOUNT_W + $clog2(PAIR_LANES * MATCHERS_PER_LANE);
  localparam int unsigned SOURCE_MAX = NUM_GROUP_MATCHERS * WORD_W + NUM_DICT_PORTS;
  localparam int unsigned SOURCE_SUM_W = $clog2(SOURCE_MAX + 1);
  localparam int unsigned GROUP_SUM_MAX = NUM_LANE_MATCHERS * WORD_W + SOURCE_MAX;
  localparam int unsigned GROUP_SUM_W = $clog2(GROUP_SUM_MAX + 1);

  function automatic logic [POPCOUNT_W-1:0] popcount(logic [WORD_W-1:0] bits);
    logic [POPCOUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < WORD_W; i++) begin
      total = total + POPCOUNT_W'(bits[i]);
    end
    return total;
  endfunction

  logic [         NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] popcount_s8;
  logic [         NUM_LANES-1:0]                                        lane_lost_s8;
  logic [         NUM_LANES-1:0][       NUM_GROUPS-1:0]                 lane_suppress_s8;
  logic [         NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s9;
  logic [         NUM_LANES-1:0][MATCHERS_PER_LANE-1:0][POPCOUNT_W-1:0] hit_addend_s10;
  logic [        NUM_GROUPS-1:0][        NUM_PAIRS-1:0][PAIR_SUM_W-1:0] pair_suppressed_s8;
  logic [        NUM_GROUPS-1:0][        NUM_PAIRS-1:0][PAIR_SUM_W-1:0] pair_suppressed_s9;
  logic [        NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s9;
  logic [        NUM_GROUPS-1:0][      GROUP_SUM_W-1:0]                 group_suppressed_s10;

  logic [NUM_GROUP_MATCHERS-1:0][       POPCOUNT_W-1:0]                 matcher_popcount_s8;
  logic [NUM_GROUP_MATCHERS-1:0][      BYTE_HITS_W-1:0]                 matcher_byte_hits_s8;
  logic [NUM_GROUP_MATCHERS-1:0]                                        matcher_lost_s8;
  logic [NUM_GROUP_MATCHERS-1:0][       NUM_GROUPS-1:0]                 matcher_suppress_s8;
  logic [NUM_GROUP_MATCHERS-1:0][      BYTE_HITS_W-1:0]                 matcher_addend_s9;
  logic [NUM_GROUP_MATCHERS-1:0][      BYTE_HITS_W-1:0]                 matcher_addend_s10;
  logic [    NUM_DICT_PORTS-1:0]                                        port_hit_s8;
  logic                                                                 port_lost_s8;
  logic [    NUM_DICT_PORTS-1:0][       NUM_GROUPS-1:0]                 port_suppress_s8;
  logic [    NUM_DICT_PORTS-1:0]                                        port_addend_s9;
  logic [    NUM_DICT_PORTS-1:0]                                        port_addend_s10;
  logic [        NUM_GROUPS-1:0][     SOURCE_SUM_W-1:0]                 source_suppressed_s8;
  logic [        NUM_GROUPS-1:0][     SOURCE_SUM_W-1:0]                 source_suppressed_s9;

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

  // group matchers: popcount of the raw vector, byte hits and the group that takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matcher_popcount_s8  <= '0;
      matcher_byte_hits_s8 <= '0;
      matcher_lost_s8      <= '0;
      matcher_suppress_s8  <= '0;
    end else begin
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        matcher_popcount_s8[m]  <= popcount(merge_group_hit_s7[m]);
        matcher_byte_hits_s8[m] <= merge_group_byte_hits_s7[m];
        matcher_lost_s8[m]      <= merge_group_lost_s7[m];
        for (int g = 0; g < NUM_GROUPS; g++) begin
          matcher_suppress_s8[m][g] <= merge_group_lost_s7[m] &&
              merge_group_bound_s7[m] == GROUP_IDX_W'(g);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matcher_addend_s9  <= '0;
      matcher_addend_s10 <= '0;
    end else begin
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        matcher_addend_s9[m] <= matcher_lost_s8[m] ? '0 : matcher_byte_hits_s8[m];
      end
      matcher_addend_s10 <= matcher_addend_s9;
    end
  end

  for (genvar m = 0; m < NUM_GROUP_MATCHERS; m++) begin : g_group_matcher
    pho_event_merge_counter #(
        .COUNT_W (COUNTER_W),
        .ADDEND_W(BYTE_HITS_W)
    ) u_hit_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (regs_merge_clear_hits),
        .addend(matcher_addend_s10[m]),
        .count (merge_regs_group_hit_count[m])
    );
  end

  // dictionary ports: one per hit, taken by the searched group when it is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_hit_s8      <= '0;
      port_lost_s8     <= 1'b0;
      port_suppress_s8 <= '0;
    end else begin
      port_hit_s8  <= merge_dict_hit_s7;
      port_lost_s8 <= merge_dict_lost_s7;
      for (int p = 0; p < NUM_DICT_PORTS; p++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          port_suppress_s8[p][g] <= merge_dict_hit_s7[p] && merge_dict_lost_s7 &&
              merge_dict_group_s7 == GROUP_IDX_W'(g);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_addend_s9  <= '0;
      port_addend_s10 <= '0;
    end else begin
      port_addend_s9  <= port_lost_s8 ? '0 : port_hit_s8;
      port_addend_s10 <= port_addend_s9;
    end
  end

  for (genvar p = 0; p < NUM_DICT_PORTS; p++) begin : g_dict_port
    pho_event_merge_counter #(
        .COUNT_W (COUNTER_W),
        .ADDEND_W(1)
    ) u_hit_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (regs_merge_clear_hits),
        .addend(port_addend_s10[p]),
        .count (merge_regs_dict_hit_count[p])
    );
  end

  // suppressed group matcher bits and dictionary hits per group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      source_suppressed_s8[g] = '0;
      for (int m = 0; m < NUM_GROUP_MATCHERS; m++) begin
        source_suppressed_s8[g] = source_suppressed_s8[g] +
            SOURCE_SUM_W'(matcher_popcount_s8[m] & {POPCOUNT_W{matcher_suppress_s8[m][g]}});
      end
      for (int p = 0; p < NUM_DICT_PORTS; p++) begin
        source_suppressed_s8[g] = source_suppressed_s8[g] + SOURCE_SUM_W'(port_suppress_s8[p][g]);
      end
    end
  end

  // suppressed hits per group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_suppressed_s9[g] = GROUP_SUM_W'(source_suppressed_s9[g]);
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        group_suppressed_s9[g] = group_suppressed_s9[g] + GROUP_SUM_W'(pair_suppressed_s9[g][pair]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_suppressed_s9   <= '0;
      source_suppressed_s9 <= '0;
      group_suppressed_s10 <= '0;
    end else begin
      pair_suppressed_s9   <= pair_suppressed_s8;
      source_suppressed_s9 <= source_suppressed_s8;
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
