// Cover points of the capture writer
`ifndef CBF_COVER_CAPTURE_WRITER_SV
`define CBF_COVER_CAPTURE_WRITER_SV

module cbf_cover_capture_writer (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop_ring,
    input logic i_commit,
    input logic i_tracker_full,
    input logic i_tracker_response
);

  // An acquisition start finds its slot still in use
  ring_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_ring);

  // A commit while the tracker still counts the port's limit, which the port has
  // already lowered for the response now being taken
  rf_writes_at_limit_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && i_tracker_full && i_tracker_response);

endmodule

bind cbf_capture_writer cbf_cover_capture_writer u_cover_capture_writer (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_drop_ring       (o_cnt_drop_ring),
    .i_commit          (commit),
    .i_tracker_full    (trk_pend_r[acq_track_r] == PEND_W'(MAX_OUTSTANDING)),
    .i_tracker_response(resp_valid && resp_tag == acq_track_r)
);

`endif
