// Error responses, invalid descriptors and dropped acquisitions at the top level

module tb_top_errors;
  tb_top_harness u_harness ();
endmodule
