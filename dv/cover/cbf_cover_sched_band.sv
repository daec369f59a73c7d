// Cover points of the band stage
`ifndef CBF_COVER_SCHED_BAND_SV
`define CBF_COVER_SCHED_BAND_SV

module cbf_cover_sched_band (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wait_credit
);

  // A band is ready but every output band buffer is held
  out_credits_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_credit);

endmodule

bind cbf_sched_band cbf_cover_sched_band u_cover_sched_band (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wait_credit(o_wait_credit && i_issue_ready)
);

`endif
