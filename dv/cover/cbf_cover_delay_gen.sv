// Cover points of the delay generator
`ifndef CBF_COVER_DELAY_GEN_SV
`define CBF_COVER_DELAY_GEN_SV

module cbf_cover_delay_gen
  import cbf_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_prep,
    input logic   i_second_half_issue,
    input logic   i_final_beat,
    input row_t   i_row,
    input len_t   i_length,
    input pitch_e i_pitch,
    input logic   i_odd,
    input trig_t  i_sin
);

  // sin(20 degrees) in Q2.22 is 1,434,547; the margin allows for the rounding of the code
  localparam trig_t SIN_20_DEGREES = trig_t'(1_434_500);
  localparam row_t LAST_BAND_ROW = row_t'(MAX_SAMPLES - BAND_ROWS);

  logic steep;
  logic negative;
  logic full_band;
  logic even_half;
  logic odd_half;

  assign steep     = i_sin >= SIN_20_DEGREES || i_sin <= -SIN_20_DEGREES;
  assign negative  = i_sin < 0;
  assign full_band = i_prep && i_pitch == PITCH_FULL;
  assign even_half = i_prep && i_pitch == PITCH_HALF && !i_odd;
  assign odd_half  = i_prep && i_pitch == PITCH_HALF && i_odd;

  // Each pitch and half-band at either sign of the sine
  full_pitch_positive_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full_band && !negative);

  full_pitch_negative_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full_band && negative);

  half_pitch_even_positive_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) even_half && !negative);

  half_pitch_even_negative_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) even_half && negative);

  half_pitch_odd_positive_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) odd_half && !negative);

  half_pitch_odd_negative_sine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) odd_half && negative);

  // The last band of a 4,096-row image of a 4,096-sample acquisition at +-20 degrees
  full_length_steep_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && i_row == LAST_BAND_ROW && i_length == len_t'(MAX_SAMPLES) && steep);

  // The h = 1 of a half-pitch band starts right behind the last beat of its h = 0
  half_pitch_halves_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_second_half_issue && i_final_beat);

endmodule

bind cbf_delay_gen cbf_cover_delay_gen u_cover_delay_gen (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_prep             (i_prep_valid && o_prep_ready),
    .i_second_half_issue(i_issue && band_r[issue_buf_r].odd),
    .i_final_beat       (beat_valid_r && beat_ctx_r.final_cycle),
    .i_row              (i_prep_band.row),
    .i_length           (i_prep_band.length),
    .i_pitch            (i_prep_band.pitch),
    .i_odd              (i_prep_band.odd),
    .i_sin              (i_cfg[i_prep_band.bank].angle[i_prep_band.angle].sin)
);

`endif
