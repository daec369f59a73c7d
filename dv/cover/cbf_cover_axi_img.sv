// Cover points of the image port
`ifndef CBF_COVER_AXI_IMG_SV
`define CBF_COVER_AXI_IMG_SV

module cbf_cover_axi_img (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic       i_berror,
    input logic       i_arvalid,
    input logic       i_arready,
    input logic       i_rvalid,
    input logic       i_rready,
    input logic       i_rerror
);

  img_aw_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready);

  img_w_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready);

  img_ar_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !i_arready);

  // Image or record write
  img_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_berror);

  // Descriptor read
  img_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && i_rready && i_rerror);

endmodule

bind cbf_axi_img cbf_cover_axi_img u_cover_axi_img (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_awvalid),
    .i_awready(i_awready),
    .i_wvalid (o_wvalid),
    .i_wready (i_wready),
    .i_bvalid (i_bvalid),
    .i_berror (i_bresp[1]),
    .i_arvalid(o_arvalid),
    .i_arready(i_arready),
    .i_rvalid (i_rvalid),
    .i_rready (o_rready),
    .i_rerror (i_rresp[1])
);

`endif
