module pho_dict_insert_formal
  import pho_pkg::*;
#(
    parameter int unsigned HALF_ENTRIES = 4,
    parameter int unsigned MAX_MOVES    = 4
) (
    input logic            clk,
    input logic            rst_n,
    input pho_dict_cmd_t   regs_dict_cmd,
    input pho_dict_entry_t track_entry
);

  localparam int unsigned INDEX_W = $clog2(HALF_ENTRIES);

  pho_dict_write_t  insert_lookup_write;
  pho_dict_status_t dict_regs_status;

  pho_dict_insert #(
      .HALF_ENTRIES(HALF_ENTRIES),
      .MAX_MOVES   (MAX_MOVES)
  ) u_insert (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dict_cmd      (regs_dict_cmd),
      .insert_lookup_write(insert_lookup_write),
      .dict_regs_status   (dict_regs_status)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // commands go to the shortest table, because the solver is fastest on its 16-bit patterns, and
  // the tables differ only in pattern width
  always_comb begin
    if (rst_n) assume (regs_dict_cmd.table_index == '0);
  end

  // that table as the write port leaves it
  pho_dict_entry_t [DICT_HALVES-1:0][HALF_ENTRIES-1:0] shadow_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < DICT_HALVES; h++) begin
      if (insert_lookup_write.enable[0][h]) begin
        shadow_q[h][insert_lookup_write.index[INDEX_W-1:0]] <= insert_lookup_write.entry;
      end
    end
  end

  // any entry, chosen freely when an insert is taken
  logic            accepted;
  logic            inserting_q;
  pho_dict_entry_t tracked_q;
  logic            present;
  logic            present_q;

  assign accepted = regs_dict_cmd.valid && !dict_regs_status.busy &&
      regs_dict_cmd.op != DICT_OP_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserting_q <= 1'b0;
    end else if (accepted) begin
      inserting_q <= regs_dict_cmd.op == DICT_OP_INSERT;
    end else if (dict_regs_status.done) begin
      inserting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) tracked_q <= track_entry;
  end

  always_comb begin
    present = 1'b0;
    for (int h = 0; h < DICT_HALVES; h++) begin
      for (int i = 0; i < HALF_ENTRIES; i++) begin
        if (tracked_q.valid && shadow_q[h][i] == tracked_q) present = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) present_q <= present;

  // an entry in the table when the insert is taken stays in a slot in every cycle of the insert,
  // so a move writes its destination before it overwrites its source
  logic watching_q = 1'b0;

  always_ff @(posedge clk) watching_q <= rst_n && inserting_q && !dict_regs_status.done;

  always_comb begin
    if (rst_n && watching_q) begin
      a_entry_kept : assert (!present_q || present);
    end
  end

endmodule
