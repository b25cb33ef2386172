module pho_event_merge_counter_formal
  import pho_pkg::*;
#(
    parameter int unsigned COUNT_W       = COUNTER_W,
    parameter int unsigned WIDEST_ADDEND = 16
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [WIDEST_ADDEND-1:0]                    clear,
    input logic [WIDEST_ADDEND-1:0][WIDEST_ADDEND-1:0] addend
);

  // the count starts from any value, which is sound because increments of one reach every value
  // from reset, and it brings saturation within a few cycles instead of four billion

  // one counter for every addend width up to the widest sum that the event merge counts
  for (genvar width = 1; width <= WIDEST_ADDEND; width++) begin : g_width
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] count_q;
    logic [  width-1:0] addend_q;
    logic               clear_q;
    logic               checked_q = 1'b0;
    logic [  COUNT_W:0] sum;
    logic [COUNT_W-1:0] expected;

    pho_event_merge_counter #(
        .COUNT_W (COUNT_W),
        .ADDEND_W(width)
    ) u_counter (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear[width-1]),
        .addend(addend[width-1][width-1:0]),
        .count (count)
    );

    // previous cycle, valid once a cycle out of reset has been seen
    always_ff @(posedge clk) begin
      count_q   <= count;
      addend_q  <= addend[width-1][width-1:0];
      clear_q   <= clear[width-1];
      checked_q <= rst_n;
    end

    assign sum      = {1'b0, count_q} + (COUNT_W + 1)'(addend_q);
    assign expected = clear_q ? COUNT_W'(addend_q) : (sum[COUNT_W] ? '1 : sum[COUNT_W-1:0]);

    always_comb begin
      if (rst_n && checked_q) begin
        a_count_step : assert (count == expected);
        a_never_wraps : assert (clear_q || count >= count_q);
        a_saturated_holds : assert (clear_q || count_q != '1 || count == '1);
      end
    end
  end

endmodule
