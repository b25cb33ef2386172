module pho_dict_lookup_port
  import pho_pkg::*;
#(
    parameter logic [DICT_POSITION_W-1:0] RESET_POSITION = '0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic              [DICT_POSITION_W-1:0] regs_port_position,
    input  logic                                    top_port_load_s3,
    input  logic                                    top_port_ready,
    // the group number travels beside the ports in the top
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_group_stream_t                       group_dict_stream_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pho_dict_write_t                         insert_lookup_write,
    output pho_dict_hit_t                           port_merge_hit_s7
);

  localparam int unsigned LOOKUP_BYTES = PATTERN_W / BYTE_W;
  localparam int unsigned TABLE_BYTES_STEP = 2;
  localparam int unsigned RANGE_W = DICT_POSITION_W + 1;

  typedef logic [NUM_DICT_TABLES-1:0][DICT_HALVES-1:0][DICT_INDEX_W-1:0] table_index_t;

  logic          [           DICT_POSITION_W-1:0]                active_position;
  logic          [           DICT_POSITION_W-1:0]                next_position;

  // placement of the position's byte in the next window
  logic          [                   RANGE_W-1:0]                next_stride_1;
  logic          [                   RANGE_W-1:0]                next_stride_2;
  logic          [                   RANGE_W-1:0]                next_stride_3;
  logic          [              COLUMN_IDX_W-1:0]                next_column;
  logic          [                   RANGE_W-1:0]                next_turn_back;
  logic          [                   RANGE_W-1:0]                next_turn_ahead;
  logic          [                     RANGE_W:0]                next_back;
  logic          [                   RANGE_W-1:0]                next_ahead;
  logic                                                          in_range_s4;

  logic          [              COLUMN_IDX_W-1:0]                column_s4;
  logic          [           DICT_POSITION_W-1:0]                window_start_s4;
  // only the low bytes of the shifted stream are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [STREAM_WINDOW_BYTES*BYTE_W-1:0]                stream_shifted_s4;
  logic          [       STREAM_WINDOW_BYTES-1:0]                valid_shifted_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [              LOOKUP_BYTES-1:0][   BYTE_W-1:0] window_s4;
  logic          [              LOOKUP_BYTES-1:0]                byte_valid_s4;
  logic                                                          lookup_s4;
  logic          [           NUM_DICT_TABLES-1:0]                window_ok_s4;
  table_index_t                                                  table_index_s4;

  logic          [                 PATTERN_W-1:0]                window_s5;
  logic          [           NUM_DICT_TABLES-1:0]                window_ok_s5;
  logic          [                  OFFSET_W-1:0]                position_s5;
  table_index_t                                                  table_index_s5;

  logic          [                 PATTERN_W-1:0]                window_s6;
  logic          [           NUM_DICT_TABLES-1:0]                window_ok_s6;
  logic          [                  OFFSET_W-1:0]                position_s6;
  logic          [           NUM_DICT_TABLES-1:0]                table_port_hit_s6;
  logic          [           NUM_DICT_TABLES-1:0][DICT_ID_W-1:0] table_port_id_s6;
  pho_dict_hit_t                                                 hit_s6;

  // active position, loaded a stage ahead of its first window
  assign next_position = top_port_load_s3 ? regs_port_position : active_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_position <= RESET_POSITION;
    end else if (top_port_load_s3) begin
      active_position <= regs_port_position;
    end
  end

  // aligned byte column c sits in window column c - turn, so the byte moves back by turn columns,
  // or ahead by 4 - turn when it lies in a column below the turn
  // the placement is registered a cycle ahead to keep it off the shift, so it follows the lane
  // count and turn that the stream announces for the next window. A group enabled with a new range
  // or a commit to another group therefore takes effect with its first window.
  always_comb begin
    next_stride_1 = RANGE_W'(group_dict_stream_s4.next_lane_count);
    next_stride_2 = next_stride_1 << 1;
    next_stride_3 = next_stride_1 + next_stride_2;
    next_column = COLUMN_IDX_W'(RANGE_W'(next_position) >= next_stride_1) +
        COLUMN_IDX_W'(RANGE_W'(next_position) >= next_stride_2) +
        COLUMN_IDX_W'(RANGE_W'(next_position) >= next_stride_3);
    case (group_dict_stream_s4.next_column_turn)
      2'd0: begin
        next_turn_back  = '0;
        next_turn_ahead = next_stride_1 << 2;
      end
      2'd1: begin
        next_turn_back  = next_stride_1;
        next_turn_ahead = next_stride_3;
      end
      2'd2: begin
        next_turn_back  = next_stride_2;
        next_turn_ahead = next_stride_2;
      end
      default: begin
        next_turn_back  = next_stride_3;
        next_turn_ahead = next_stride_1;
      end
    endcase
    next_back  = (RANGE_W + 1)'(next_position) - (RANGE_W + 1)'(next_turn_back);
    next_ahead = RANGE_W'(next_position) + next_turn_ahead;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_range_s4 <= 1'b0;
    end else begin
      in_range_s4 <= RANGE_W'(next_position) < (next_stride_1 << 2);
    end
  end

  always_ff @(posedge clk) begin
    column_s4       <= next_column - group_dict_stream_s4.next_column_turn;
    window_start_s4 <= DICT_POSITION_W'(next_back[RANGE_W] ? next_ahead : next_back[RANGE_W-1:0]);
  end

  // window of eight bytes ending with the position's byte
  // a shift rather than a part-select, so that no index can pass the end of the stream
  assign stream_shifted_s4 = group_dict_stream_s4.data >> {window_start_s4, 3'd0};
  assign valid_shifted_s4 = group_dict_stream_s4.byte_valid >> window_start_s4;
  assign window_s4 = stream_shifted_s4[PATTERN_W-1:0];
  assign byte_valid_s4 = valid_shifted_s4[LOOKUP_BYTES-1:0];

  // the byte's column was looked up in an earlier cycle unless it is new
  assign lookup_s4 = group_dict_stream_s4.valid && in_range_s4 &&
      START_COLUMN_W'(column_s4) >= group_dict_stream_s4.start_column;

  // per table, hash and whole-window validity
  for (genvar table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin : g_hash
    localparam int unsigned BYTES = TABLE_BYTES_STEP * (table_index + 1);
    localparam int unsigned LENGTH = BYTES * BYTE_W;

    assign window_ok_s4[table_index] = lookup_s4 && &byte_valid_s4[LOOKUP_BYTES-1-:BYTES];

    pho_dict_hash #(
        .LENGTH(LENGTH)
    ) u_hash (
        .window     (window_s4[LOOKUP_BYTES-1-:BYTES]),
        .half0_index(table_index_s4[table_index][0]),
        .half1_index(table_index_s4[table_index][1])
    );
  end

  // RAM address at stage 5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ok_s5 <= '0;
    end else begin
      window_ok_s5 <= window_ok_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s4) begin
      window_s5   <= window_s4;
      position_s5 <= {column_s4, group_dict_stream_s4.first_end};
    end
  end

  // the address loads in every cycle, because a hold mux would sit at the end of the hash
  // the tables read it in every cycle too, and window_ok_s6 drops a read without a window
  always_ff @(posedge clk) begin
    table_index_s5 <= table_index_s4;
  end

  // RAM read at stage 6
  // ready is taken here, a cycle earlier than the read needs it, to keep it off the compare path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ok_s6 <= '0;
    end else begin
      window_ok_s6 <= window_ok_s5 & {NUM_DICT_TABLES{top_port_ready}};
    end
  end

  always_ff @(posedge clk) begin
    if (|window_ok_s5) begin
      window_s6   <= window_s5;
      position_s6 <= position_s5;
    end
  end

  for (genvar table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin : g_table
    localparam int unsigned LENGTH = TABLE_BYTES_STEP * (table_index + 1) * BYTE_W;

    pho_dict_lookup_table #(
        .LENGTH(LENGTH)
    ) u_table (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .insert_table_write_enable(insert_lookup_write.enable[table_index]),
        .insert_table_write_index (insert_lookup_write.index),
        .insert_table_write_entry (insert_lookup_write.entry),
        .port_table_index_s5      (table_index_s5[table_index]),
        .port_table_window_s6     (window_s6[PATTERN_W-1-:LENGTH]),
        .table_port_hit_s6        (table_port_hit_s6[table_index]),
        .table_port_id_s6         (table_port_id_s6[table_index])
    );
  end

  // longest length that hits
  always_comb begin
    hit_s6 = '0;
    for (int table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin
      if (window_ok_s6[table_index] && table_port_hit_s6[table_index]) begin
        hit_s6.hit = 1'b1;
        hit_s6.id  = table_port_id_s6[table_index];
      end
    end
    if (hit_s6.hit) begin
      hit_s6.position = position_s6;
    end
  end

  // hit at stage 7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_merge_hit_s7 <= '0;
    end else if (|window_ok_s6 || port_merge_hit_s7.hit) begin
      port_merge_hit_s7 <= hit_s6;
    end
  end

endmodule
