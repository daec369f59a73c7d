// Cover points of the window controller's stall rules
`ifndef CBF_COVER_WINDOW_CTRL_SV
`define CBF_COVER_WINDOW_CTRL_SV

module cbf_cover_window_ctrl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_valid,
    input logic i_rd_ready,
    input logic i_band_valid,
    input logic i_band_landed,
    input logic i_queue_full,
    input logic i_release_held
);

  // A read would pass released + 512
  window_read_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && !i_rd_ready);

  // A band's highest position has not landed
  window_band_waits_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_band_valid && !i_band_landed);

  // A band has landed but four bands are in flight
  window_band_waits_queue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_band_valid && i_band_landed && i_queue_full);

  // No band in flight and the next band's low lies beyond landed, so released stops at landed
  window_release_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release_held);

endmodule

bind cbf_window_ctrl cbf_cover_window_ctrl u_cover_window_ctrl (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rd_valid    (i_rd_valid),
    .i_rd_ready    (o_rd_ready),
    .i_band_valid  (i_band_valid),
    .i_band_landed (band_landed),
    .i_queue_full  (queue_full),
    .i_release_held(!head_in_queue && !i_band_issue && i_band_valid && low_off > landed_nxt_off)
);

`endif
