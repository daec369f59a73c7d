// Cover points of the band stage
`ifndef CBF_COVER_SCHED_BAND_SV
`define CBF_COVER_SCHED_BAND_SV

module cbf_cover_sched_band (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wait_credit,
    input logic i_wait_second,
    input logic i_second_aborted,
    input logic i_issue_second_aborted
);

  // A band is ready but every output band buffer is held
  out_credits_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_credit);

  // The table of an h = 0 is complete, but its h = 1 is not yet prepared
  half_waits_for_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_second);

  // An abort has arrived with h = 0 prepared and its h = 1 still offered
  half_second_after_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_second_aborted);

  // The h = 1 of an aborted ensemble issues behind its h = 0
  half_second_issued_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_second_aborted);

endmodule

bind cbf_sched_band cbf_cover_sched_band u_cover_sched_band (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_wait_credit         (o_wait_credit && i_issue_ready),
    .i_wait_second         (iq_valid && i_issue_ready && !head_paired),
    .i_second_aborted      (prep_valid_r && prep_band_r.odd && i_ctx_aborted[prep_issue_r.ctx]),
    .i_issue_second_aborted(issue && iq_head.odd && head_aborted)
);

`endif
