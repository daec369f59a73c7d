// Cover point of the RF port's write bursts in flight
`ifndef CBF_COVER_AXI_RF_WR_SV
`define CBF_COVER_AXI_RF_WR_SV

module cbf_cover_axi_rf_wr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_outstanding
);

  core_reset_writes_outstanding :
  cover property (@(posedge i_clk) i_rst_n && i_outstanding ##1 !i_rst_n);

endmodule

bind cbf_axi_rf_wr cbf_cover_axi_rf_wr u_cover_axi_rf_wr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_outstanding(o_outstanding != '0)
);

`endif
