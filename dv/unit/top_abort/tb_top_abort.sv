// The time from an AXI error response to the aborted record and the next ensemble

module tb_top_abort;
  tb_top_harness u_harness ();
endmodule
