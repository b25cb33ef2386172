module pho_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // nonblocking update keeps the old word on a read of the address being written
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned FULL_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDR_W-1:0]                 wr_addr_full;
    logic [FULL_ADDR_W-1:0]                 rd_addr_full;
    logic [      ROW_W-1:0]                 wr_row;
    logic [      ROW_W-1:0]                 rd_row;
    logic [      ROW_W-1:0]                 rd_row_q;
    logic [ FULL_WIDTH-1:0]                 wr_data_full;
    /* verilator lint_off UNUSEDSIGNAL */
    // padding bits of the last column are written as zero and never read
    logic [       ROWS-1:0][FULL_WIDTH-1:0] rd_data_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_addr_full = FULL_ADDR_W'(wr_addr);
    assign rd_addr_full = FULL_ADDR_W'(rd_addr);
    assign wr_row       = wr_addr_full[FULL_ADDR_W-1-:ROW_W];
    assign rd_row       = rd_addr_full[FULL_ADDR_W-1-:ROW_W];
    assign wr_data_full = FULL_WIDTH'(wr_data);

    // row select for the read mux
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
            .wdata_in (wr_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
            .rdata_out(rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];

  end

endmodule
