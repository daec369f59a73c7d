// Cover points of the capture writer
`ifndef CBF_COVER_CAPTURE_WRITER_SV
`define CBF_COVER_CAPTURE_WRITER_SV

module cbf_cover_capture_writer (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop_ring
);

  // An acquisition start finds its slot still in use
  ring_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_ring);

endmodule

bind cbf_capture_writer cbf_cover_capture_writer u_cover_capture_writer (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_drop_ring(o_cnt_drop_ring)
);

`endif
