module pho_event_merge_counter
  import pho_pkg::*;
#(
    parameter int unsigned COUNT_W  = COUNTER_W,
    parameter int unsigned ADDEND_W = OFFSET_W + 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [ADDEND_W-1:0] addend,
    output logic [ COUNT_W-1:0] count
);

  localparam int unsigned HIGH_W = COUNT_W - ADDEND_W;

  logic [ADDEND_W:0] low_sum;
  logic [HIGH_W-1:0] high;
  logic [HIGH_W-1:0] high_next;
  logic              saturate;

  // the high part is incremented alongside the low add, so the carry only selects it
  assign low_sum   = {1'b0, count[ADDEND_W-1:0]} + {1'b0, addend};
  assign high      = count[COUNT_W-1:ADDEND_W];
  assign high_next = low_sum[ADDEND_W] ? high + HIGH_W'(1) : high;
  assign saturate  = low_sum[ADDEND_W] && &high;

  // a clear keeps the addend of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear || addend != '0) begin
      if (clear) begin
        count <= COUNT_W'(addend);
      end else if (saturate) begin
        count <= '1;
      end else begin
        count <= {high_next, low_sum[ADDEND_W-1:0]};
      end
    end
  end

endmodule
