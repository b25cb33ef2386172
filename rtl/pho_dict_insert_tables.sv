module pho_dict_insert_tables
  import pho_pkg::*;
#(
    parameter int unsigned HALF_ENTRIES = DICT_HALF_ENTRIES,
    parameter int unsigned INDEX_W      = $clog2(HALF_ENTRIES)
) (
    input  logic                                                    clk,
    input  pho_dict_write_t                                         insert_table_write,
    input  logic            [ NUM_DICT_TABLES-1:0][DICT_HALVES-1:0] insert_table_read_enable,
    input  logic            [     DICT_HALVES-1:0][    INDEX_W-1:0] insert_table_read_index,
    input  logic            [DICT_TABLE_IDX_W-1:0]                  insert_table_read_table,
    output pho_dict_entry_t [     DICT_HALVES-1:0]                  table_insert_entry
);

  pho_dict_entry_t [NUM_DICT_TABLES-1:0][DICT_HALVES-1:0] read_entry;

  for (genvar table_index = 0; table_index < NUM_DICT_TABLES; table_index++) begin : g_table
    localparam int unsigned LENGTH = (table_index + 1) * PATTERN_W / NUM_DICT_TABLES;
    localparam int unsigned WIDTH = 1 + DICT_ID_W + LENGTH;

    for (genvar half = 0; half < DICT_HALVES; half++) begin : g_half
      logic               write_enable;
      logic               enable;
      logic [INDEX_W-1:0] index;
      logic [  WIDTH-1:0] write_data;
      logic [  WIDTH-1:0] read_data;

      // reads and writes never share a cycle, so the write takes the port when it has one
      assign write_enable = insert_table_write.enable[table_index][half];
      assign enable = write_enable || insert_table_read_enable[table_index][half];
      assign index = write_enable ? insert_table_write.index[INDEX_W-1:0] :
          insert_table_read_index[half];
      assign write_data = {
        insert_table_write.entry.valid,
        insert_table_write.entry.id,
        insert_table_write.entry.pattern[LENGTH-1:0]
      };

      pho_ram_1p #(
          .DEPTH(HALF_ENTRIES),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (enable),
          .we   (write_enable),
          .addr (index),
          .wdata(write_data),
          .rdata(read_data)
      );

      assign read_entry[table_index][half].valid   = read_data[WIDTH-1];
      assign read_entry[table_index][half].id      = read_data[LENGTH+:DICT_ID_W];
      assign read_entry[table_index][half].pattern = PATTERN_W'(read_data[LENGTH-1:0]);
    end
  end

  // the table is held for the whole command
  for (genvar half = 0; half < DICT_HALVES; half++) begin : g_select
    assign table_insert_entry[half] = read_entry[insert_table_read_table][half];
  end

endmodule
