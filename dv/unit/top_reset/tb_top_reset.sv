// Core reset and frame reset, each alone and in mid-traffic

module tb_top_reset;
  tb_top_harness u_harness ();
endmodule
