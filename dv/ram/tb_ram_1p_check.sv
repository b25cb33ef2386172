module tb_ram_1p_check #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  pho_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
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
    bit               write_cycle;

    done = 1'b0;
    checks = 0;
    same_address_checks = 0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_known = 1'b0;
    expected = '0;
    write_cycle = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 17 + STREAM));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (expect_known) begin
        checks++;
        if (write_cycle) same_address_checks++;
        if (rdata !== expected) begin
          errors++;
          $error("1p %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                 expected);
        end
      end

      en = $urandom_range(4) != 0;
      we = $urandom_range(1) != 0;
      addr = random_address();
      wdata = random_word();

      // a write cycle returns the old word at its address
      if (en) begin
        expect_known = written[addr];
        expected = model[addr];
        write_cycle = we;
        if (we) begin
          model[addr] = wdata;
          written[addr] = 1'b1;
        end
      end else begin
        write_cycle = 1'b0;
      end
    end

    @(negedge clk);
    en = 1'b0;
    done = 1'b1;
  end

endmodule
