// Cover points of the RF port's write channels
`ifndef CBF_COVER_AXI_RF_WR_SV
`define CBF_COVER_AXI_RF_WR_SV

module cbf_cover_axi_rf_wr (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic       i_berror,
    input logic       i_outstanding
);

  rf_aw_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready);

  rf_w_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready);

  // SLVERR or DECERR
  rf_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_berror);

  core_reset_writes_outstanding :
  cover property (@(posedge i_clk) i_rst_n && i_outstanding ##1 !i_rst_n);

endmodule

bind cbf_axi_rf_wr cbf_cover_axi_rf_wr u_cover_axi_rf_wr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_awvalid    (o_awvalid),
    .i_awready    (i_awready),
    .i_wvalid     (o_wvalid),
    .i_wready     (i_wready),
    .i_bvalid     (i_bvalid),
    .i_berror     (i_bresp[1]),
    .i_outstanding(o_outstanding != '0)
);

`endif
