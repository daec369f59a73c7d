// A completion-record write answered with an error response

module tb_top_cpl_error;
  tb_top_harness u_harness ();
endmodule
