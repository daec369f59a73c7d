// Cover points of the datapath's beat stream
`ifndef CBF_COVER_DATAPATH_SV
`define CBF_COVER_DATAPATH_SV

module cbf_cover_datapath
  import cbf_pkg::*;
#(
    localparam int DESC_KEY_W = SCALE_W + FNUM_W + T0_W + ROW_W + LEN_W + SHIFT_W + TRIG_W + 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input logic                  i_first,
    input logic                  i_final,
    input logic                  i_bank,
    input tag_t                  i_tag,
    input logic [   ANGLE_W-1:0] i_angle,
    input role_e                 i_role,
    input pitch_e                i_pitch,
    input logic [     ANGLE_W:0] i_num_angles,
    input logic [DESC_KEY_W-1:0] i_desc_key,
    input logic                  i_w_stall
);

  localparam int COMPOUND_ANGLES = 8;

  // Tag and descriptor fields of the band that ran last
  logic                  seen_r;
  tag_t                  tag_r;
  logic [DESC_KEY_W-1:0] desc_key_r;
  logic                  new_ensemble;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_valid && i_first) begin
      seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      tag_r      <= i_tag;
      desc_key_r <= i_desc_key;
    end
  end

  assign new_ensemble = i_valid && i_first && seen_r && i_tag != tag_r;

  // The eighth angle of an 8-angle ensemble is added in while image writes are held
  compound_8_angles_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_role == ROLE_LAST && i_num_angles == (ANGLE_W + 1)'(COMPOUND_ANGLES)
    && i_angle == ANGLE_W'(COMPOUND_ANGLES - 1) && i_w_stall);

  // The next ensemble's first band comes from a descriptor with other settings
  descriptor_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_ensemble && i_desc_key != desc_key_r);

  // Bands of two ensembles in different banks follow each other with no gap
  ensembles_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_final ##1 new_ensemble && i_bank != $past(i_bank));

  // A band of one pitch follows a band of the other with no gap
  pitch_change_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_final ##1 i_valid && i_first && i_pitch != $past(i_pitch));

endmodule

bind cbf_datapath cbf_cover_datapath u_cover_datapath (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (dly_valid),
    .i_first     (dly_ctx.first),
    .i_final     (dly_ctx.final_cycle),
    .i_bank      (dly_ctx.band.bank),
    .i_tag       (dly_ctx.band.tag),
    .i_angle     (dly_ctx.band.angle),
    .i_role      (dly_ctx.band.role),
    .i_pitch     (dly_ctx.band.pitch),
    .i_num_angles(i_cfg[dly_ctx.band.bank].num_angles),
    .i_desc_key  ({i_cfg[dly_ctx.band.bank].k, i_cfg[dly_ctx.band.bank].fnum,
                   i_cfg[dly_ctx.band.bank].t0, i_cfg[dly_ctx.band.bank].first_row,
                   i_cfg[dly_ctx.band.bank].row_count, i_cfg[dly_ctx.band.bank].out_shift,
                   i_cfg[dly_ctx.band.bank].angle[0].sin, i_cfg[dly_ctx.band.bank].pitch}),
    .i_w_stall   (o_w_valid && !i_w_ready)
);

`endif
