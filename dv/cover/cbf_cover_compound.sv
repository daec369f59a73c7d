// Cover points of the compound accumulator
`ifndef CBF_COVER_COMPOUND_SV
`define CBF_COVER_COMPOUND_SV

module cbf_cover_compound
  import cbf_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_valid,
    input logic   i_first,
    input role_e  i_role,
    input pitch_e i_pitch,
    input logic   i_odd
);

  // A single surviving angle goes straight to the output
  single_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_role == ROLE_ONLY);

  // Half-pitch passes add to both halves of a band and send them
  half_pitch_middle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_pitch == PITCH_HALF && i_odd && i_role == ROLE_MIDDLE);

  half_pitch_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_pitch == PITCH_HALF && i_role == ROLE_LAST);

  // A band of the other pitch straight behind the last one
  pitch_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first && $past(
      i_valid
  ) && $past(
      i_pitch
  ) != i_pitch);

endmodule

bind cbf_compound cbf_cover_compound u_cover_compound (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_first(i_ctx.first),
    .i_role (i_ctx.band.role),
    .i_pitch(i_ctx.band.pitch),
    .i_odd  (i_ctx.band.odd)
);

`endif
