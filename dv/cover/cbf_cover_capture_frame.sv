// Cover points of the frame-domain capture
`ifndef CBF_COVER_CAPTURE_FRAME_SV
`define CBF_COVER_CAPTURE_FRAME_SV

module cbf_cover_capture_frame (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,
    input logic i_masked_row,
    input logic i_row_refused,
    input logic i_first
);

  // A row of an acquisition with at least one channel masked
  masked_element :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_masked_row);

  // A full FIFO refuses a later row, so the rest of the acquisition is dropped
  fifo_overflow_in_acquisition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_refused && !i_first);

  // A full FIFO refuses the first row, so the start is held and sent later
  fifo_overflow_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_refused && i_first);

  frame_reset_in_acquisition :
  cover property (@(posedge i_clk) i_rst_n && i_open ##1 !i_rst_n);

endmodule

bind cbf_capture_frame cbf_cover_capture_frame u_cover_capture_frame (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_open       (open_r),
    .i_masked_row (in_slot_r.member && mask_r != '0),
    .i_row_refused(row_wanted && !i_push_ready),
    .i_first      (e5_ctl_r.first)
);

`endif
