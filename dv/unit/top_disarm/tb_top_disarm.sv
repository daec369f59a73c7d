// CTRL.DISARM while arming, in mid-acquisition and between acquisitions

module tb_top_disarm;
  tb_top_harness u_harness ();
endmodule
