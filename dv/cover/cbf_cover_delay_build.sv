// Cover points of the delay table build
`ifndef CBF_COVER_DELAY_BUILD_SV
`define CBF_COVER_DELAY_BUILD_SV

module cbf_cover_delay_build (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_row_zero,
    input logic i_half,
    input logic i_odd,
    input logic i_width_zero,
    input logic i_width_one
);

  // Row 0 is built with a half-width of 0, so only offset 0 is weighted
  one_element_row_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_zero && i_width_zero);

  // Row 0 of a half-pitch band keeps V = 1: the element under an even column, and the
  // two either side of an odd column, all at the window's centre
  half_pitch_row_zero_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_zero && i_half && !i_odd && i_width_one);
  half_pitch_row_zero_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_zero && i_half && i_odd && i_width_one);

endmodule

bind cbf_delay_build cbf_cover_delay_build u_cover_delay_build (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_row_zero  (recip_tag_r.valid && recip_tag_r.depth == '0 && first_row_r == '0),
    .i_half      (half_r),
    .i_odd       (odd_r),
    .i_width_zero(recip_width_r == '0),
    .i_width_one (recip_width_r == width_t'(1))
);

`endif
