module tb_group_lanes4;

  tb_group #(.NUM_LANES(4)) u_tb ();

endmodule
