// Beamforming datapath: delay generator, channel buffers, interpolation array,
// summing network, compound accumulator and output stage. Bands enter through the
// delay generator's prepare and issue handshake and leave as image write bursts.
// Everything after issue runs at a fixed latency, so the only flow control is the
// output credit that the scheduler holds per free band buffer.

module cbf_datapath
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration banks and the coefficient sets of two epochs
    input  cfg_bank_t   [1:0]                            i_cfg,
    input  coef_table_t [1:0]                            i_coef_set,
    input  logic        [1:0]                            i_cfg_load,
    output logic        [1:0]                            o_cfg_ready,
    output logic        [1:0][    APERTURE:1][THR_W-1:0] o_thr,
    output logic        [1:0][    APERTURE:0][DSQ_W-1:0] o_dsq,
    output slope_t      [1:0][MAX_ANGLES-1:0]            o_slope,

    // Band preparation and issue
    input  logic  i_prep_valid,
    output logic  o_prep_ready,
    input  band_t i_prep_band,
    output logic  o_issue_ready,
    input  logic  i_issue,

    // Landed RF beats
    input logic                        i_wr_valid,
    input pos_t                        i_wr_pos,
    input logic    [   ROW_BEAT_W-1:0] i_wr_beat,
    input sample_t [BEAT_CHANNELS-1:0] i_wr_data,

    // Band progress
    output logic                              o_read_done,
    output logic                              o_busy,
    input  logic                              i_abort_valid,
    input  tag_t                              i_abort_tag,
    input  logic                              i_done_valid,
    input  logic                              i_done_ready,
    input  tag_t                              i_done_tag,
    output logic                              o_credit,
    output logic                              o_sat_valid,
    output tag_t                              o_sat_tag,
    output logic [$clog2(2*NUM_DEPTHS+1)-1:0] o_sat_count,

    // Image write requests
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output addr_t                 o_aw_addr,
    output logic  [AXI_LEN_W-1:0] o_aw_len,
    output tag_t                  o_aw_tag,
    output logic                  o_aw_final,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output beat_t                 o_w_data,
    output logic                  o_w_last
);

  // Bank fields used after the delay generator
  shift_t [1:0] out_shift;
  addr_t  [1:0] image_base;
  logic   [1:0] bank_set;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      out_shift[bank]  = i_cfg[bank].out_shift;
      image_base[bank] = i_cfg[bank].image_base;
      bank_set[bank]   = i_cfg[bank].coef_set;
    end
  end

  // Delay generator
  logic                                        dly_valid;
  beat_ctx_t                                   dly_ctx;
  base_t      [NUM_DEPTHS-1:0][           1:0] dly_base;
  dly_entry_t [  APERTURE-1:0][NUM_DEPTHS-1:0] dly_ring;

  cbf_delay_gen u_delay_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_cfg_load   (i_cfg_load),
      .o_cfg_ready  (o_cfg_ready),
      .i_prep_valid (i_prep_valid),
      .o_prep_ready (o_prep_ready),
      .i_prep_band  (i_prep_band),
      .o_issue_ready(o_issue_ready),
      .i_issue      (i_issue),
      .o_valid      (dly_valid),
      .o_ctx        (dly_ctx),
      .o_base       (dly_base),
      .o_ring       (dly_ring),
      .o_thr        (o_thr),
      .o_dsq        (o_dsq),
      .o_slope      (o_slope)
  );

  assign o_busy = dly_valid;

  // Channel buffers and interpolation array
  logic                                           rd_valid;
  block_t    [NUM_CHANNELS-1:0]                   rd_block;
  sample_t   [NUM_CHANNELS-1:0][  BUF_WINDOW-1:0] rd_data;
  logic                                           interp_valid;
  beat_ctx_t                                      interp_ctx;
  contrib_t  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] interp_contrib;
  col_sel_e  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] interp_sel;

  cbf_chbuf u_chbuf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_wr_pos  (i_wr_pos),
      .i_wr_beat (i_wr_beat),
      .i_wr_data (i_wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_block(rd_block),
      .o_rd_data (rd_data)
  );

  cbf_interp_array u_interp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_coef_set (i_coef_set),
      .i_bank_set (bank_set),
      .i_valid    (dly_valid),
      .i_ctx      (dly_ctx),
      .i_base     (dly_base),
      .i_ring     (dly_ring),
      .o_rd_valid (rd_valid),
      .o_rd_block (rd_block),
      .i_rd_data  (rd_data),
      .o_read_done(o_read_done),
      .o_valid    (interp_valid),
      .o_ctx      (interp_ctx),
      .o_contrib  (interp_contrib),
      .o_sel      (interp_sel)
  );

  // Summing network
  logic                            sum_valid;
  beat_ctx_t                       sum_ctx;
  tree_t     [NUM_DEPTHS-1:0][1:0] sum;

  cbf_sum_net u_sum (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (interp_valid),
      .i_ctx    (interp_ctx),
      .i_contrib(interp_contrib),
      .i_sel    (interp_sel),
      .o_valid  (sum_valid),
      .o_ctx    (sum_ctx),
      .o_sum    (sum)
  );

  // Compound accumulator
  logic                            pix_valid;
  beat_ctx_t                       pix_ctx;
  acc_t      [NUM_DEPTHS-1:0][1:0] pix;

  cbf_compound u_compound (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid),
      .i_ctx  (sum_ctx),
      .i_sum  (sum),
      .o_valid(pix_valid),
      .o_ctx  (pix_ctx),
      .o_pix  (pix)
  );

  // Output stage
  cbf_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (pix_valid),
      .i_ctx        (pix_ctx),
      .i_pix        (pix),
      .i_out_shift  (out_shift),
      .i_image_base (image_base),
      .i_abort_valid(i_abort_valid),
      .i_abort_tag  (i_abort_tag),
      .i_done_valid (i_done_valid),
      .i_done_ready (i_done_ready),
      .i_done_tag   (i_done_tag),
      .o_credit     (o_credit),
      .o_sat_valid  (o_sat_valid),
      .o_sat_tag    (o_sat_tag),
      .o_sat_count  (o_sat_count),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw_addr    (o_aw_addr),
      .o_aw_len     (o_aw_len),
      .o_aw_tag     (o_aw_tag),
      .o_aw_final   (o_aw_final),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w_data     (o_w_data),
      .o_w_last     (o_w_last)
  );

  // Assertions
  a_interp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dly_valid |-> ##INTERP_LATENCY interp_valid)
  else $error("array output not %0d cycles after its input", INTERP_LATENCY);

  a_sum_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) interp_valid |-> ##SUM_LATENCY sum_valid)
  else $error("column sums not %0d cycles after the contributions", SUM_LATENCY);

  a_issue_to_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> ##DELAY_ISSUE_LAT dly_valid)
  else $error("first beat not %0d cycles after issue", DELAY_ISSUE_LAT);

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> $past(o_issue_ready))
  else $error("band issued without a ready table in the cycle before");

  a_pix_after_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pix_valid |-> pix_ctx.band.role inside {ROLE_LAST, ROLE_ONLY})
  else $error("output beat from a pass that does not produce output");

  // A row counts as landed as its last beat reaches the buffers' write port, and a band
  // that needs it issues a cycle later at the earliest. Its first read must therefore
  // come at least CHBUF_WR_LAT - 1 cycles after its issue.
`ifndef SYNTHESIS
  longint      cycle_count;
  longint      issue_cycle_q[$];
  int unsigned read_pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_count <= 0;
      read_pair   <= 0;
      issue_cycle_q.delete();
    end else begin
      cycle_count <= cycle_count + 1;
      if (i_issue) begin
        issue_cycle_q.push_back(cycle_count);
      end
      if (rd_valid) begin
        read_pair <= (read_pair == NUM_PAIRS - 1) ? 0 : read_pair + 1;
        if (read_pair == 0) begin
          a_read_after_landing :
          assert (issue_cycle_q.size() != 0
                  && cycle_count - issue_cycle_q[0] >= longint'(CHBUF_WR_LAT) - 1)
          else $error("band read with no issue or under %0d cycles after it", CHBUF_WR_LAT - 1);
          if (issue_cycle_q.size() != 0) begin
            void'(issue_cycle_q.pop_front());
          end
        end
      end
    end
  end
`endif

endmodule
