module tb_regs_trig_only;

  // trigger-only build at the layout size
  tb_regs #(
    .NUM_LANES (4),
    .DICT_EN   (1'b0),
    .CAPTURE_EN(1'b0)
  ) u_tb ();

endmodule
