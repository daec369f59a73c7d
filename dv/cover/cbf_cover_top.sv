// Cover points of the block's reset and clock ports
// The datapath test reads the model list twice, so every cover file is guarded.
`ifndef CBF_COVER_TOP_SV
`define CBF_COVER_TOP_SV

module cbf_cover_top (
    input logic i_clk,
    input logic i_frame_clk,
    input logic i_frame_rst_n,
    input logic i_frame_valid,
    input logic i_frame_start,
    input logic i_psel
);

  // An APB access in the first core cycle after a frame reset
  apb_after_frame_reset :
  cover property (@(posedge i_clk) !i_frame_rst_n ##1 i_frame_rst_n && i_psel);

  // A frame with a start in the first frame cycle after a frame reset, which the
  // frame domain refuses, and in the first one it takes
  start_after_frame_reset :
  cover property (@(posedge i_frame_clk)
    !i_frame_rst_n ##1 i_frame_rst_n && i_frame_valid && i_frame_start);

  start_after_frame_domain_reset :
  cover property (@(posedge i_frame_clk)
    !i_frame_rst_n ##1 i_frame_rst_n ##1 i_frame_rst_n && i_frame_valid && i_frame_start);

endmodule

bind cbf_top cbf_cover_top u_cover_top (
    .i_clk        (i_clk),
    .i_frame_clk  (i_frame_clk),
    .i_frame_rst_n(i_frame_rst_n),
    .i_frame_valid(i_frame_valid),
    .i_frame_start(i_frame_start),
    .i_psel       (i_psel)
);

`endif
