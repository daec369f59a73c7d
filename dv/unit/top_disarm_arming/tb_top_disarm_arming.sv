// CTRL.DISARM while arming, with starts as soon as the arming is over

module tb_top_disarm_arming;
  tb_top_harness u_harness ();
endmodule
