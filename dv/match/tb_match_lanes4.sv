module tb_match_lanes4;

  tb_match #(.NUM_LANES(4)) u_tb ();

endmodule
