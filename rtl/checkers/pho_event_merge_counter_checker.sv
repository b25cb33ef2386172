module pho_event_merge_counter_checker #(
    parameter int unsigned COUNT_W  = 32,
    parameter int unsigned ADDEND_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic [ADDEND_W-1:0] addend,
    input logic [ COUNT_W-1:0] count
);

  // assertions sample the reset that the design uses asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic [  COUNT_W:0] sum;
  logic [COUNT_W-1:0] expected;

  // the next count, held at all ones once the sum carries out
  assign sum      = {1'b0, count} + (COUNT_W + 1)'(addend);
  assign expected = clear ? COUNT_W'(addend) : (sum[COUNT_W] ? '1 : sum[COUNT_W-1:0]);

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(expected))
  else $error("count %0h does not follow the saturating sum", count);

  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count >= $past(count))
  else $error("count wrapped from %0h to %0h", $past(count), count);

  assert property (@(posedge clk) disable iff (!rst_n) !clear && count == '1 |=> count == '1)
  else $error("saturated count left all ones");

endmodule

bind pho_event_merge_counter pho_event_merge_counter_checker #(
    .COUNT_W (COUNT_W),
    .ADDEND_W(ADDEND_W)
) u_counter_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .clear (clear),
    .addend(addend),
    .count (count)
);
