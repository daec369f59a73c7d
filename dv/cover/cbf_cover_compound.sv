// Cover points of the compound accumulator
`ifndef CBF_COVER_COMPOUND_SV
`define CBF_COVER_COMPOUND_SV

module cbf_cover_compound
  import cbf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_valid,
    input role_e i_role
);

  // A single surviving angle goes straight to the output
  single_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_role == ROLE_ONLY);

endmodule

bind cbf_compound cbf_cover_compound u_cover_compound (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_role (i_ctx.band.role)
);

`endif
