module tb_prbs_narrow;

  tb_prbs #(
      .BIT_COUNT_W  (16),
      .ERROR_COUNT_W(12),
      .LOSS_COUNT_W (3),
      .COUNT_LOW_W  (8)
  ) u_tb ();

endmodule
