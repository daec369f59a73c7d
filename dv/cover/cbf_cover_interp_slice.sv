// Cover points of an interpolation slice
`ifndef CBF_COVER_INTERP_SLICE_SV
`define CBF_COVER_INTERP_SLICE_SV

module cbf_cover_interp_slice
  import cbf_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_active,
    input delay_t i_delay_first,
    input delay_t i_delay_last,
    input len_t   i_length_lead
);

  localparam int ROW_CMP_W = DELAY_W + 1;

  typedef logic signed [ROW_CMP_W-1:0] row_cmp_t;

  row_cmp_t last_row;

  assign last_row = row_cmp_t'(i_delay_last) >>> DELAY_FRAC;

  // A serving slice's depth-0 delay lies before time zero
  delay_before_time_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && i_delay_first < 0);

  // A serving slice's last-depth delay lies past the acquisition's last row. The
  // slice sees the length plus the taps' lead.
  delay_past_acquisition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_active && last_row + row_cmp_t'(TAP_LEAD) >= row_cmp_t'({1'b0, i_length_lead}));

endmodule

bind cbf_interp_slice cbf_cover_interp_slice u_cover_interp_slice (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_active     (i_valid && sel_r != COL_IDLE),
    .i_delay_first(i_t64[0][sel_r==COL_HIGH]),
    .i_delay_last (i_t64[NUM_DEPTHS-1][sel_r==COL_HIGH]),
    .i_length_lead(i_length_lead)
);

`endif
