module pho_deskew_marker_search
  import pho_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  pho_word_t                     ingress_search_word_s1,
    input  logic      [    PATTERN_W-1:0] cfg_search_pattern,
    input  logic      [    PATTERN_W-1:0] cfg_search_mask,
    input  logic      [       WORD_W-1:0] cfg_search_reach_one,
    input  logic      [       WORD_W-1:0] cfg_search_reach_two,
    input  logic      [PATTERN_LEN_W-1:0] cfg_search_len,
    output logic      [       WORD_W-1:0] search_lane_hit_s2,
    output logic                          search_lane_any_s2,
    output logic      [     OFFSET_W-1:0] search_lane_end_s2,
    output logic      [     OFFSET_W-1:0] search_lane_phase_s2,
    output logic      [              1:0] search_lane_back_s2
);

  localparam int unsigned FRAME_W = 3 * WORD_W;
  localparam int unsigned FIRST_W = PATTERN_LEN_W;

  logic [  WORD_W-1:0] previous_q;
  logic [  WORD_W-1:0] older_q;
  logic [         1:0] history_q;
  logic [ FRAME_W-1:0] frame;
  logic [  WORD_W-1:0] match;
  logic [  WORD_W-1:0] hit_q;
  logic [OFFSET_W-1:0] end_offset;
  logic [ FIRST_W-1:0] first_bit;

  assign frame = {ingress_search_word_s1.data, previous_q, older_q};

  // masked compare at every end offset
  for (genvar offset = 0; offset < WORD_W; offset++) begin : g_offset
    logic [PATTERN_W-1:0] window;
    for (genvar back = 0; back < PATTERN_W; back++) begin : g_back
      assign window[back] = frame[2*WORD_W+offset-back];
    end
    assign match[offset] = ~|((window ^ cfg_search_pattern) & cfg_search_mask) &&
        (!cfg_search_reach_one[offset] || (history_q != 2'd0)) &&
        (!cfg_search_reach_two[offset] || (history_q == 2'd2));
  end

  // two previous valid words and how many exist since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      hit_q     <= '0;
    end else begin
      hit_q <= ingress_search_word_s1.valid ? match : '0;
      if (ingress_search_word_s1.valid && (history_q != 2'd2)) begin
        history_q <= history_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_search_word_s1.valid) begin
      previous_q <= ingress_search_word_s1.data;
      older_q    <= previous_q;
    end
  end

  // lowest hit offset and where its first bit lies
  always_comb begin
    end_offset = '0;
    for (int offset = WORD_W - 1; offset >= 0; offset--) begin
      if (hit_q[offset]) begin
        end_offset = OFFSET_W'(offset);
      end
    end
    first_bit = FIRST_W'(2 * WORD_W + 1) + FIRST_W'(end_offset) - cfg_search_len;
  end

  assign search_lane_hit_s2   = hit_q;
  assign search_lane_any_s2   = |hit_q;
  assign search_lane_end_s2   = end_offset;
  assign search_lane_phase_s2 = first_bit[OFFSET_W-1:0];
  assign search_lane_back_s2  = 2'd2 - first_bit[FIRST_W-1:OFFSET_W];

endmodule
