module tb_merge_lanes4;

  tb_merge #(.NUM_LANES(4)) u_tb ();

endmodule
