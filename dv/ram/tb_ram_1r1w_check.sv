module tb_ram_1r1w_check #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned CYCLES = 3000,
  parameter int unsigned STREAM = 0
) (
  input  logic clk,
  output logic done,
  output int   checks,
  output int   same_address_checks,
  output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  pho_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit               written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // pool of addresses spread over every macro row, so reads mostly find written words
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return ADDR_W'(($urandom_range(15) * (DEPTH / 16) + $urandom_range(1)) % DEPTH);
  endfunction

  initial begin
    int unsigned      seed;
    bit               expect_known;
    logic [WIDTH-1:0] expected;
    bit               same_address;

    done = 1'b0;
    checks = 0;
    same_address_checks = 0;
    errors = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expect_known = 1'b0;
    expected = '0;
    same_address = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 17 + STREAM));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // check the read issued one cycle ago, or the held word
      if (expect_known) begin
        checks++;
        if (same_address) same_address_checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("1r1w %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rd_data,
                 expected);
        end
      end

      // next operations
      wr_en = $urandom_range(2) != 0;
      wr_addr = random_address();
      wr_data = random_word();
      rd_en = $urandom_range(3) != 0;
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : random_address();

      if (rd_en) begin
        expect_known = written[rd_addr];
        expected = model[rd_addr];
        same_address = wr_en && (rd_addr == wr_addr);
      end else begin
        same_address = 1'b0;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done = 1'b1;
  end

endmodule
