// 8-angle compounding at 20 kHz PRF under random backpressure, with throughput figures

module tb_top_compound;
  tb_top_harness u_harness ();
endmodule
