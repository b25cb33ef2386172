module pho_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned SMALL_MACRO_DEPTH = 256;
  localparam int unsigned SMALL_MACRO_WIDTH = 32;
  localparam int unsigned SMALL_MACRO_ADDR_W = 8;
  localparam int unsigned LARGE_MACRO_DEPTH = 2048;
  localparam int unsigned LARGE_MACRO_WIDTH = 39;
  localparam int unsigned LARGE_MACRO_ADDR_W = 11;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // every enabled cycle reads, and a write cycle returns the old word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    localparam bit SMALL = DEPTH <= SMALL_MACRO_DEPTH;
    localparam int unsigned MACRO_DEPTH = SMALL ? SMALL_MACRO_DEPTH : LARGE_MACRO_DEPTH;
    localparam int unsigned MACRO_WIDTH = SMALL ? SMALL_MACRO_WIDTH : LARGE_MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = SMALL ? SMALL_MACRO_ADDR_W : LARGE_MACRO_ADDR_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned FULL_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDR_W-1:0]                 addr_full;
    logic [      ROW_W-1:0]                 row;
    logic [ FULL_WIDTH-1:0]                 wdata_full;
    /* verilator lint_off UNUSEDSIGNAL */
    // padding bits of the last column are written as zero and never read
    logic [       ROWS-1:0][FULL_WIDTH-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr_full  = FULL_ADDR_W'(addr);
    assign row        = addr_full[FULL_ADDR_W-1-:ROW_W];
    assign wdata_full = FULL_WIDTH'(wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_en;

      assign row_en = en && (row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SMALL) begin : g_small
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(addr_full[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_large
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(addr_full[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // read mux, only where there is more than one row
    if (ROWS == 1) begin : g_one_row
      assign rdata = rdata_row[0][WIDTH-1:0];
    end else begin : g_row_select
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk) begin
        if (en) begin
          row_q <= row;
        end
      end

      assign rdata = rdata_row[row_q][WIDTH-1:0];
    end

  end

endmodule
