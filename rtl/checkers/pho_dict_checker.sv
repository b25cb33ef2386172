module pho_dict_checker
  import pho_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic              [DICT_POSITION_W-1:0]                regs_port_position,
    input logic                                                   top_port_load_s3,
    input logic                                                   top_port_ready,
    // the group number passes beside the ports
    /* verilator lint_off UNUSEDSIGNAL */
    input pho_group_stream_t                                      group_dict_stream_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [DICT_POSITION_W-1:0]                active_position,
    input logic              [NUM_DICT_TABLES-1:0]                table_port_hit_s6,
    input logic              [NUM_DICT_TABLES-1:0][DICT_ID_W-1:0] table_port_id_s6,
    input pho_dict_hit_t                                          port_merge_hit_s7
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic [NUM_DICT_TABLES-1:0] eligible_s4;
  logic [NUM_DICT_TABLES-1:0] eligible_s5;
  logic [NUM_DICT_TABLES-1:0] eligible_s6;
  logic                       shortest_ok_s7;
  logic [       OFFSET_W-1:0] position_s4;
  logic [       OFFSET_W-1:0] position_s5;
  logic [       OFFSET_W-1:0] position_s6;
  logic [       OFFSET_W-1:0] position_s7;
  logic                       longest_hit_s6;
  logic [      DICT_ID_W-1:0] longest_id_s6;
  logic                       longest_hit_s7;
  logic                       ready_s6;
  logic [      DICT_ID_W-1:0] longest_id_s7;

  // windows that the lookup rules allow, from the stream as it enters; aligned byte column c of
  // the position lies in window column c - column_turn
  always_comb begin
    int unsigned position;
    int unsigned lanes;
    int unsigned column;
    int unsigned element;
    position    = int'(active_position);
    lanes       = int'(group_dict_stream_s4.lane_count);
    position_s4 = '0;
    column      = 0;
    element     = 0;
    if (lanes != 0) begin
      column      = (position / lanes + COLUMNS - int'(group_dict_stream_s4.column_turn)) % COLUMNS;
      element     = column * lanes + position % lanes;
      position_s4 = OFFSET_W'(BYTE_W * column + int'(group_dict_stream_s4.first_end));
    end
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      eligible_s4[t] = group_dict_stream_s4.valid && position < COLUMNS * lanes &&
          column >= int'(group_dict_stream_s4.start_column);
      for (int b = 0; b < 2 * (t + 1); b++) begin
        if (element + STREAM_HISTORY_BYTES < b ||
            !group_dict_stream_s4.byte_valid[element+STREAM_HISTORY_BYTES-b]) begin
          eligible_s4[t] = 1'b0;
        end
      end
    end
  end

  // the longest table that hits on an allowed window
  always_comb begin
    longest_hit_s6 = 1'b0;
    longest_id_s6  = '0;
    for (int t = NUM_DICT_TABLES - 1; t >= 0; t--) begin
      if (!longest_hit_s6 && eligible_s6[t] && table_port_hit_s6[t]) begin
        longest_hit_s6 = 1'b1;
        longest_id_s6  = table_port_id_s6[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_s5    <= '0;
      eligible_s6    <= '0;
      shortest_ok_s7 <= 1'b0;
      position_s5    <= '0;
      position_s6    <= '0;
      position_s7    <= '0;
      longest_hit_s7 <= 1'b0;
      ready_s6       <= 1'b0;
      longest_id_s7  <= '0;
    end else begin
      eligible_s5    <= eligible_s4;
      eligible_s6    <= eligible_s5;
      shortest_ok_s7 <= eligible_s6[0];
      position_s5    <= position_s4;
      position_s6    <= position_s5;
      position_s7    <= position_s6;
      longest_hit_s7 <= longest_hit_s6 && ready_s6;
      ready_s6       <= top_port_ready;
      longest_id_s7  <= longest_id_s6;
    end
  end

  a_position_loads_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_port_load_s3 |=> active_position == $past(
      regs_port_position
  ));

  a_position_held_between_commits :
  assert property (@(posedge clk) disable iff (!rst_n) !top_port_load_s3 |=> $stable(
      active_position
  ));

  a_no_hit_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !top_port_ready |=> !port_merge_hit_s7.hit);

  a_no_hit_on_invalid_window :
  assert property (@(posedge clk) disable iff (!rst_n) port_merge_hit_s7.hit |-> shortest_ok_s7);

  a_hit_at_byte_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_merge_hit_s7.hit |-> port_merge_hit_s7.position == position_s7);

  a_longest_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_merge_hit_s7.hit == longest_hit_s7 &&
      (!port_merge_hit_s7.hit || port_merge_hit_s7.id == longest_id_s7));

  a_quiet_without_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_merge_hit_s7.hit |-> port_merge_hit_s7.position == '0 && port_merge_hit_s7.id == '0);

endmodule

bind pho_dict_lookup_port pho_dict_checker u_dict_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_port_position  (regs_port_position),
    .top_port_load_s3    (top_port_load_s3),
    .top_port_ready      (top_port_ready),
    .group_dict_stream_s4(group_dict_stream_s4),
    .active_position     (active_position),
    .table_port_hit_s6   (table_port_hit_s6),
    .table_port_id_s6    (table_port_id_s6),
    .port_merge_hit_s7   (port_merge_hit_s7)
);
