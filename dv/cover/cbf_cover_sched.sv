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
    input logic       i_rd_valid,
    input logic       i_rd_ready
);

  // The first band of a pass, so of a new angle, is prepared while the next pass's
  // reads wait on a full buffer
  angle_change_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep && i_tile_band == '0 && i_rd_valid && !i_rd_ready);

endmodule

bind cbf_sched cbf_cover_sched u_cover_sched (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_prep     (o_dp_prep_valid && i_dp_prep_ready),
    .i_tile_band(o_dp_prep_band.tile_band),
    .i_rd_valid (win_rd_valid),
    .i_rd_ready (win_rd_ready)
);

`endif
