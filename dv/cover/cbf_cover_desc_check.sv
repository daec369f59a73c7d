// Cover points of the descriptor check
`ifndef CBF_COVER_DESC_CHECK_SV
`define CBF_COVER_DESC_CHECK_SV

module cbf_cover_desc_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_verdict,
    input logic i_read_error,
    input logic i_count_ok,
    input logic i_accept,
    input logic i_half_pitch,
    input logic i_span_alone,
    input logic i_pitch_alone
);

  // NUM_ANGLES outside 1 to 32 halts the engine
  desc_bad_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict && !i_read_error && !i_count_ok);

  // A rejected descriptor gets an INVALID record
  desc_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict && !i_read_error && i_count_ok && !i_accept);

  // The band span bound is the only check that fails
  desc_span_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_span_alone);

  // Half-pitch grids: accepted, and refused by the band span alone
  desc_half_pitch_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict && !i_read_error && i_count_ok && i_accept && i_half_pitch);

  desc_half_span_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_span_alone && i_half_pitch);

  // PITCH code 2 or 3 is the only check that fails
  desc_pitch_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pitch_alone);

endmodule

bind cbf_desc_check cbf_cover_desc_check u_cover_desc_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_verdict    (o_verdict_valid),
    .i_read_error (o_read_error),
    .i_count_ok   (o_count_ok),
    .i_accept     (o_accept),
    .i_half_pitch (half_pitch),
    .i_span_alone (finish_r[FINISH_STAGES-2] && !span_ok && trig_ok_all_r && rows_ok_r
                   && base_ok_r && scale_ok_r && t0_ok_r && pitch_ok_r),
    .i_pitch_alone(finish_r[FINISH_STAGES-2] && span_ok && trig_ok_all_r && rows_ok_r
                   && base_ok_r && scale_ok_r && t0_ok_r && !pitch_ok_r)
);

`endif
