// 8-angle ensembles streamed at 20 kHz PRF, with the sustained figures measured

module tb_top_stream;
  tb_top_harness u_harness ();
endmodule
