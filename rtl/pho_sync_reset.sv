module pho_sync_reset (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic meta_q;
  logic sync_q;

  // assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_sync_n = sync_q;

endmodule
