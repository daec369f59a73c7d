// Cover points of the tile scheduler
`ifndef CBF_COVER_SCHED_SV
`define CBF_COVER_SCHED_SV

module cbf_cover_sched
  import cbf_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_prep,
    input tile_band_t i_tile_band,
    input pitch_e     i_pitch,
    input logic       i_rd_valid,
    input logic       i_rd_ready
);

  pitch_e last_pitch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pitch_r <= PITCH_FULL;
    end else if (i_prep) begin
      last_pitch_r <= i_pitch;
    end
  end

  // The first band of a pass, so of a new angle, is prepared while the next pass's
  // reads wait on a full buffer
  angle_change_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && i_tile_band == '0 && i_rd_valid && !i_rd_ready);

  // Bands of the other pitch follow, in both directions
  pitch_full_to_half :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && last_pitch_r == PITCH_FULL && i_pitch == PITCH_HALF);
  pitch_half_to_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && last_pitch_r == PITCH_HALF && i_pitch == PITCH_FULL);

endmodule

bind cbf_sched cbf_cover_sched u_cover_sched (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_prep     (o_dp_prep_valid && i_dp_prep_ready),
    .i_tile_band(o_dp_prep_band.tile_band),
    .i_pitch    (o_dp_prep_band.pitch),
    .i_rd_valid (win_rd_valid),
    .i_rd_ready (win_rd_ready)
);

`endif
