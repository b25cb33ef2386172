module tb_capture_lanes4;

  tb_capture #(.NUM_LANES(4)) u_tb ();

endmodule
