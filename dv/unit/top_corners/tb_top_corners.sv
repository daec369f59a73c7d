// Corner cases of the numeric contract and of framing at the top level

module tb_top_corners;
  tb_top_harness u_harness ();
endmodule
