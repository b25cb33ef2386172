module tb_deskew_lanes4;

  tb_deskew #(.LANES(4)) u_tb ();

endmodule
