// Cover points of the completion records
`ifndef CBF_COVER_DESC_RECORD_SV
`define CBF_COVER_DESC_RECORD_SV

module cbf_cover_desc_record (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ring_full,
    input logic i_sat_beyond_full
);

  // Counting the reserved records, no completion entry is free
  cpl_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full);

  // A record counts more saturated pixels than a full-pitch image has
  cpl_sat_beyond_full_pitch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sat_beyond_full);

endmodule

bind cbf_desc_record cbf_cover_desc_record u_cover_desc_record (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ring_full      (ring_ok && alloc_next == i_cpl_tail),
    .i_sat_beyond_full(state_r == REC_IDLE && oldest_ready
                       && sat_r[oldest_slot] > SAT_COUNT_W'(MAX_SAMPLES * NUM_CHANNELS))
);

`endif
