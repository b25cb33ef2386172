module pho_deskew_lane_ctrl
  import pho_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       cfg_lane_member_s2,
    input  logic [MARKER_PERIOD_W-1:0] cfg_lane_period,
    input  logic                       ingress_lane_valid_s2,
    input  logic                       group_lane_search_s2,
    input  logic                       group_lane_fresh_s2,
    input  logic                       group_lane_keep_s2,
    input  logic                       group_lane_clear_s2,
    input  logic                       fifo_lane_drop_s2,
    input  logic [         WORD_W-1:0] search_lane_hit_s2,
    input  logic                       search_lane_any_s2,
    input  logic [       OFFSET_W-1:0] search_lane_end_s2,
    input  logic [       OFFSET_W-1:0] search_lane_phase_s2,
    input  logic [                1:0] search_lane_back_s2,
    output logic                       lane_group_hit_s2,
    output logic                       lane_group_mismatch_s2,
    output logic                       lane_fifo_start_s2,
    output logic [                1:0] lane_fifo_back_s2,
    output logic                       lane_fifo_keep_s2,
    output logic [       OFFSET_W-1:0] lane_rank_phase,
    output logic [                1:0] lane_rank_back
);

  localparam int unsigned DROP_HISTORY = 3;

  logic                       hit_q;
  logic [   DROP_HISTORY-1:0] drop_history_q;
  logic                       drop_recent;
  logic                       hit_seen;
  logic                       hit_new;
  logic                       hit_next;
  logic [       OFFSET_W-1:0] end_q;
  logic [       OFFSET_W-1:0] phase_q;
  logic [                1:0] back_q;
  logic [MARKER_PERIOD_W-1:0] monitor_q;
  logic                       monitor_due;

  // a hit counts only when none of the three valid words before it was dropped, so that the
  // stored words back from the hit word are the lane's own words in order. The hit word itself is
  // never dropped, because only a locked group drops.
  assign drop_recent = |drop_history_q;

  // first hit of the current search
  assign hit_seen = hit_q && !group_lane_fresh_s2;
  assign hit_new = cfg_lane_member_s2 && group_lane_search_s2 && search_lane_any_s2 &&
      !drop_recent && !hit_seen;
  assign lane_group_hit_s2 = hit_seen || hit_new;

  always_comb begin
    if (!cfg_lane_member_s2 || group_lane_clear_s2) begin
      hit_next = 1'b0;
    end else if (group_lane_search_s2) begin
      hit_next = lane_group_hit_s2;
    end else begin
      hit_next = group_lane_keep_s2;
    end
  end

  // marker expected every period words after the hit word
  assign monitor_due = hit_q && ingress_lane_valid_s2 && (cfg_lane_period != '0) &&
      (monitor_q == MARKER_PERIOD_W'(1));
  assign lane_group_mismatch_s2 = monitor_due && !search_lane_hit_s2[end_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q          <= 1'b0;
      drop_history_q <= '0;
      end_q          <= '0;
      phase_q        <= '0;
      back_q         <= '0;
      monitor_q      <= '0;
    end else begin
      hit_q <= hit_next;
      if (ingress_lane_valid_s2) begin
        drop_history_q <= {drop_history_q[DROP_HISTORY-2:0], fifo_lane_drop_s2};
      end
      if (hit_new) begin
        end_q     <= search_lane_end_s2;
        phase_q   <= search_lane_phase_s2;
        back_q    <= search_lane_back_s2;
        monitor_q <= cfg_lane_period;
      end else if (hit_q && ingress_lane_valid_s2) begin
        monitor_q <= monitor_due ? cfg_lane_period : monitor_q - 1'b1;
      end
    end
  end

  assign lane_fifo_start_s2 = hit_new;
  assign lane_fifo_back_s2  = search_lane_back_s2;
  assign lane_fifo_keep_s2  = hit_next;
  assign lane_rank_phase    = phase_q;
  assign lane_rank_back     = back_q;

endmodule
