// Cover points of the RF port's read bursts in flight
`ifndef CBF_COVER_AXI_RF_RD_SV
`define CBF_COVER_AXI_RF_RD_SV

module cbf_cover_axi_rf_rd (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_at_limit,
    input logic i_issued
);

  // Every one of the 32 read bursts is held
  rf_reads_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_at_limit);

  core_reset_reads_outstanding :
  cover property (@(posedge i_clk) i_rst_n && i_issued ##1 !i_rst_n);

endmodule

bind cbf_axi_rf_rd cbf_cover_axi_rf_rd u_cover_axi_rf_rd (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_at_limit(held_r == COUNT_W'(MAX_OUTSTANDING)),
    .i_issued  (issued_r != '0)
);

`endif
