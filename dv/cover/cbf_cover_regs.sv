// Cover points of the register file
`ifndef CBF_COVER_REGS_SV
`define CBF_COVER_REGS_SV

module cbf_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel
);

  apb_after_core_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_psel);

endmodule

bind cbf_regs cbf_cover_regs u_cover_regs (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_psel (i_psel)
);

`endif
