// Cover points of the delay generator
`ifndef CBF_COVER_DELAY_GEN_SV
`define CBF_COVER_DELAY_GEN_SV

module cbf_cover_delay_gen
  import cbf_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_prep,
    input row_t  i_row,
    input len_t  i_length,
    input trig_t i_sin
);

  // sin(20 degrees) in Q2.22 is 1,434,547; the margin allows for the rounding of the code
  localparam trig_t SIN_20_DEGREES = trig_t'(1_434_500);
  localparam row_t LAST_BAND_ROW = row_t'(MAX_SAMPLES - BAND_ROWS);

  logic steep;

  assign steep = i_sin >= SIN_20_DEGREES || i_sin <= -SIN_20_DEGREES;

  // The last band of a 4,096-row image of a 4,096-sample acquisition at +-20 degrees
  full_length_steep_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && i_row == LAST_BAND_ROW && i_length == len_t'(MAX_SAMPLES) && steep);

endmodule

bind cbf_delay_gen cbf_cover_delay_gen u_cover_delay_gen (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_prep  (i_prep_valid && o_prep_ready),
    .i_row   (i_prep_band.row),
    .i_length(i_prep_band.length),
    .i_sin   (i_cfg[i_prep_band.bank].angle[i_prep_band.angle].sin)
);

`endif
