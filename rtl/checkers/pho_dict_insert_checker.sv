module pho_dict_insert_checker
  import pho_pkg::*;
#(
    parameter int unsigned HALF_ENTRIES = DICT_HALF_ENTRIES,
    parameter int unsigned MAX_MOVES    = DICT_MAX_MOVES,
    parameter int unsigned INDEX_W      = $clog2(HALF_ENTRIES)
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     cmd_valid,
    input pho_dict_op_e                                             cmd_op,
    input logic             [DICT_TABLE_IDX_W-1:0]                  cmd_table,
    input pho_dict_status_t                                         status,
    input pho_dict_write_t                                          write,
    input logic             [ NUM_DICT_TABLES-1:0][DICT_HALVES-1:0] read_enable,
    input logic             [     DICT_HALVES-1:0][    INDEX_W-1:0] read_index,
    input logic             [DICT_TABLE_IDX_W-1:0]                  read_table,
    input pho_dict_entry_t  [     DICT_HALVES-1:0]                  read_entry,
    input logic                                                     searching,
    input pho_dict_op_e                                             held_op,
    input logic             [DICT_TABLE_IDX_W-1:0]                  held_table,
    input logic             [       PATTERN_W-1:0]                  held_pattern,
    input logic             [       DICT_ID_W-1:0]                  held_id
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned TRACK_DEPTH = MAX_MOVES + 1;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  // the tables as written, kept through reset like the RAMs
  pho_dict_entry_t shadow[NUM_DICT_TABLES][DICT_HALVES][HALF_ENTRIES];
  logic known[NUM_DICT_TABLES][DICT_HALVES][HALF_ENTRIES];
  logic [DICT_HALVES-1:0] read_pending_q;
  logic [DICT_HALVES-1:0][INDEX_W-1:0] read_index_q;
  logic [DICT_HALVES-1:0] read_known;
  pho_dict_entry_t [DICT_HALVES-1:0] read_expected;

  // command in progress, as seen at the port
  logic accepted;
  logic running_q;
  pho_dict_op_e op_q;
  logic [DICT_TABLE_IDX_W-1:0] table_q;
  logic [COUNT_W-1:0] writes_q;
  logic after_reset_q;
  logic [INDEX_W-1:0] write_index;

  // entries displaced by the running insert
  pho_dict_entry_t tracked_q[TRACK_DEPTH];
  logic [COUNT_W-1:0] tracked_count_q;
  logic single_write;
  logic [DICT_HALVES-1:0] write_half;
  pho_dict_entry_t displaced;
  logic displace;
  logic [TRACK_DEPTH-1:0] held;
  logic tracked_missing;

  initial begin
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      for (int h = 0; h < DICT_HALVES; h++) begin
        for (int i = 0; i < HALF_ENTRIES; i++) known[t][h][i] = 1'b0;
      end
    end
  end

  assign write_index = write.index[INDEX_W-1:0];

  always @(posedge clk) begin
    for (int t = 0; t < NUM_DICT_TABLES; t++) begin
      for (int h = 0; h < DICT_HALVES; h++) begin
        if (rst_n && write.enable[t][h]) begin
          shadow[t][h][write_index] <= write.entry;
          known[t][h][write_index]  <= 1'b1;
        end
      end
    end
  end

  // every read returns what was written last
  always_ff @(posedge clk) begin
    read_pending_q <= rst_n ? read_enable[read_table] : '0;
    read_index_q   <= read_index;
  end

  for (genvar half = 0; half < DICT_HALVES; half++) begin : g_read
    assign read_known[half]    = known[read_table][half][read_index_q[half]];
    assign read_expected[half] = shadow[read_table][half][read_index_q[half]];

    assert property (@(posedge clk) disable iff (!rst_n)
        read_pending_q[half] && read_known[half] |-> read_entry[half] == read_expected[half])
    else $error("half %0d: read returned an entry that was not written there", half);
  end

  for (genvar table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin : g_port
    for (genvar half = 0; half < DICT_HALVES; half++) begin : g_half
      assert property (@(posedge clk) disable iff (!rst_n)
          !(read_enable[table_index][half] && write.enable[table_index][half]))
      else $error("table %0d half %0d: read and write in one cycle", table_index, half);
    end
  end

  // command tracking
  assign accepted = cmd_valid && !status.busy && cmd_op != DICT_OP_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      op_q          <= DICT_OP_NONE;
      table_q       <= '0;
      writes_q      <= '0;
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
      if (accepted) begin
        running_q <= 1'b1;
        op_q      <= cmd_op;
        table_q   <= cmd_table;
        writes_q  <= '0;
      end else begin
        if (status.done) begin
          running_q <= 1'b0;
        end
        if (write.enable != '0) begin
          writes_q <= writes_q + COUNT_W'(1);
        end
      end
    end
  end

  // busy and done
  assert property (@(posedge clk) disable iff (!rst_n) after_reset_q |-> status.busy)
  else $error("not busy in the first cycle after reset");

  assert property (@(posedge clk) disable iff (!rst_n) accepted |=> status.busy)
  else $error("command taken without busy");

  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> status.busy || status.done)
  else $error("busy fell without a done pulse");

  assert property (@(posedge clk) disable iff (!rst_n) status.done |-> running_q && !status.busy)
  else $error("done pulse without a command or while busy");

  assert property (@(posedge clk) disable iff (!rst_n) status.done |=> !status.done)
  else $error("done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      status.done |-> status.moves <= DICT_MOVES_W'(2 * MAX_MOVES))
  else $error("moves beyond two paths");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      status
  ) && !$isunknown(
      write.enable
  ))
  else $error("unknown status or write enable");

  // a command while busy is ignored
  assert property (@(posedge clk) disable iff (!rst_n) running_q && cmd_valid && status.busy |=> $stable(
      {held_op, held_table, held_pattern, held_id}
  ))
  else $error("command taken while busy");

  // writes
  assert property (@(posedge clk) disable iff (!rst_n) write.enable != '0 |-> status.busy)
  else $error("write while idle");

  assert property (@(posedge clk) disable iff (!rst_n) searching |-> write.enable == '0)
  else $error("write while a path is searched");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      write.enable
  ) || (&write.enable && write.entry == '0))
  else $error("write to several halves that is not a clear");

  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && op_q != DICT_OP_CLEAR && write.enable != '0 |->
      $onehot(
      write.enable[table_q]
  ))
  else $error("write outside the command's table");

  assert property (@(posedge clk) disable iff (!rst_n)
      status.done && status.result != DICT_RESULT_DONE |-> writes_q == '0)
  else $error("tables written by a command that changed nothing");

  assert property (@(posedge clk) disable iff (!rst_n)
      status.done && op_q == DICT_OP_DELETE && status.result == DICT_RESULT_DONE |->
      writes_q == COUNT_W'(1))
  else $error("delete did not write exactly once");

  assert property (@(posedge clk) disable iff (!rst_n)
      status.done && op_q == DICT_OP_CLEAR |-> writes_q == COUNT_W'(HALF_ENTRIES))
  else $error("clear did not write every index");

  // an entry that an insert overwrites is already in another slot, because every move writes its
  // destination before its source
  always_comb begin
    write_half = '0;
    for (int h = 0; h < DICT_HALVES; h++) write_half[h] = write.enable[table_q][h];
  end

  assign single_write = $onehot(write_half);
  assign displaced = shadow[table_q][write_half[1]][write_index];
  assign displace = running_q && op_q == DICT_OP_INSERT && single_write &&
      known[table_q][write_half[1]][write_index] && displaced.valid && displaced != write.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_count_q <= '0;
    end else if (accepted || status.done) begin
      tracked_count_q <= '0;
    end else if (displace && tracked_count_q < COUNT_W'(TRACK_DEPTH)) begin
      tracked_q[TRACK_W'(tracked_count_q)] <= displaced;
      tracked_count_q                      <= tracked_count_q + COUNT_W'(1);
    end
  end

  always_comb begin
    tracked_missing = 1'b0;
    for (int k = 0; k < TRACK_DEPTH; k++) begin
      held[k] = 1'b1;
      if (COUNT_W'(k) < tracked_count_q) begin
        held[k] = 1'b0;
        for (int h = 0; h < DICT_HALVES; h++) begin
          for (int i = 0; i < HALF_ENTRIES; i++) begin
            if (known[table_q][h][i] && shadow[table_q][h][i] == tracked_q[k]) held[k] = 1'b1;
          end
        end
        if (!held[k]) tracked_missing = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !tracked_missing)
  else $error("an entry being relocated is held in no slot");

  assert property (@(posedge clk) disable iff (!rst_n) tracked_count_q <= COUNT_W'(TRACK_DEPTH))
  else $error("more entries displaced than a path holds");

endmodule

bind pho_dict_insert pho_dict_insert_checker #(
    .HALF_ENTRIES(HALF_ENTRIES),
    .MAX_MOVES   (MAX_MOVES)
) u_dict_insert_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (regs_dict_cmd.valid),
    .cmd_op      (regs_dict_cmd.op),
    .cmd_table   (regs_dict_cmd.table_index),
    .status      (dict_regs_status),
    .write       (insert_lookup_write),
    .read_enable (read_enable),
    .read_index  (read_index),
    .read_table  (table_q),
    .read_entry  (table_insert_entry),
    .searching   (path_start || path_push || path_found || path_reject),
    .held_op     (op_q),
    .held_table  (table_q),
    .held_pattern(pattern_q),
    .held_id     (id_q)
);
