module pho_dict_lookup_table
  import pho_pkg::*;
#(
    parameter int unsigned LENGTH = PATTERN_W
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic            [ DICT_HALVES-1:0]                   insert_table_write_enable,
    input  logic            [DICT_INDEX_W-1:0]                   insert_table_write_index,
    // pattern bits at and above LENGTH are zero and not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  pho_dict_entry_t                                      insert_table_write_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [ DICT_HALVES-1:0][DICT_INDEX_W-1:0] port_table_index_s5,
    input  logic            [      LENGTH-1:0]                   port_table_window_s6,
    output logic                                                 table_port_hit_s6,
    output logic            [   DICT_ID_W-1:0]                   table_port_id_s6
);

  typedef struct packed {
    logic                 valid;
    logic [DICT_ID_W-1:0] id;
    logic [LENGTH-1:0]    pattern;
  } stored_entry_t;

  localparam int unsigned ENTRY_W = $bits(stored_entry_t);

  stored_entry_t                    write_entry;
  logic          [ DICT_HALVES-1:0] write_enable_q;
  logic          [DICT_INDEX_W-1:0] write_index_q;
  stored_entry_t                    write_entry_q;
  stored_entry_t [ DICT_HALVES-1:0] read_entry_s6;
  logic          [ DICT_HALVES-1:0] half_hit_s6;

  assign write_entry.valid   = insert_table_write_entry.valid;
  assign write_entry.id      = insert_table_write_entry.id;
  assign write_entry.pattern = insert_table_write_entry.pattern[LENGTH-1:0];

  // the write is registered here because synthesis joins the equal copies of the four ports,
  // so each register drives the RAM pins of one length only, and the ready delay in the top
  // covers the extra cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_enable_q <= '0;
    end else begin
      write_enable_q <= insert_table_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (|insert_table_write_enable) begin
      write_index_q <= insert_table_write_index;
      write_entry_q <= write_entry;
    end
  end

  // one search copy of each half, read in every cycle
  for (genvar half = 0; half < DICT_HALVES; half++) begin : g_half
    pho_ram_1r1w #(
        .DEPTH(DICT_HALF_ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_enable_q[half]),
        .wr_addr(write_index_q),
        .wr_data(write_entry_q),
        .rd_en  (1'b1),
        .rd_addr(port_table_index_s5[half]),
        .rd_data(read_entry_s6[half])
    );

    assign half_hit_s6[half] = read_entry_s6[half].valid &&
        read_entry_s6[half].pattern == port_table_window_s6;
  end

  // a moved entry sits in both halves for a while, with the same ID in both
  assign table_port_hit_s6 = |half_hit_s6;
  assign table_port_id_s6  = half_hit_s6[0] ? read_entry_s6[0].id : read_entry_s6[1].id;

endmodule
