// Single-angle ensembles back to back, each with a different descriptor

module tb_top_single;
  tb_top_harness u_harness ();
endmodule
