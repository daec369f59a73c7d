// Cover points of the delay table build
`ifndef CBF_COVER_DELAY_BUILD_SV
`define CBF_COVER_DELAY_BUILD_SV

module cbf_cover_delay_build (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_zero,
    input logic i_half_zero
);

  // Row 0 is built with a half-width of 0, so only offset 0 is weighted
  one_element_row_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_zero && i_half_zero);

endmodule

bind cbf_delay_build cbf_cover_delay_build u_cover_delay_build (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_row_zero (recip_tag_r.valid && recip_tag_r.depth == '0 && first_row_r == '0),
    .i_half_zero(recip_half_r == '0)
);

`endif
