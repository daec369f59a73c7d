// Cover points of the RF port's read channels
`ifndef CBF_COVER_AXI_RF_RD_SV
`define CBF_COVER_AXI_RF_RD_SV

module cbf_cover_axi_rf_rd (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_arvalid,
    input logic       i_arready,
    input logic       i_rvalid,
    input logic       i_rready,
    input logic       i_rerror,
    input logic       i_at_limit,
    input logic       i_issued
);

  rf_ar_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !i_arready);

  rf_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && i_rready && i_rerror);

  // Every one of the 32 read bursts is held
  rf_reads_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_at_limit);

  core_reset_reads_outstanding :
  cover property (@(posedge i_clk) i_rst_n && i_issued ##1 !i_rst_n);

endmodule

bind cbf_axi_rf_rd cbf_cover_axi_rf_rd u_cover_axi_rf_rd (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arvalid (o_arvalid),
    .i_arready (i_arready),
    .i_rvalid  (i_rvalid),
    .i_rready  (o_rready),
    .i_rerror  (i_rresp[1]),
    .i_at_limit(held_r == COUNT_W'(MAX_OUTSTANDING)),
    .i_issued  (issued_r != '0)
);

`endif
