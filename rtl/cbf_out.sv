// Output stage: rounds, shifts and saturates the compound sums and writes the image
//
// Each beat's pixels take the bank's output shift in one stage, are shifted in the
// next and rounded and saturated to int16 in the third, then written into the band
// buffer of their band. A half-pitch band fills one buffer from both of its
// half-bands. Full buffers are drained in arrival order as bursts on the write
// request interface, W beats following their AW in the same order. A burst is
// started by raising its AW and is always completed. An abort marks its tag until
// the handshake of the ensemble's done releases the tag. While the mark holds, the
// tag's bursts that have not started are dropped, and so is every band of the tag
// that arrives. Every buffer that becomes free again returns one credit, dropped or
// not.

module cbf_out
  import cbf_pkg::*;
#(
    localparam int BEAT_SAT_W = $clog2(2 * NUM_DEPTHS + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  beat_ctx_t                       i_ctx,
    input  acc_t      [NUM_DEPTHS-1:0][1:0] i_pix,
    input  shift_t    [           1:0]      i_out_shift,
    input  addr_t     [           1:0]      i_image_base,
    input  logic                            i_abort_valid,
    input  tag_t                            i_abort_tag,
    input  logic                            i_done_valid,
    input  logic                            i_done_ready,
    input  tag_t                            i_done_tag,
    output logic                            o_aw_valid,
    input  logic                            i_aw_ready,
    output addr_t                           o_aw_addr,
    output logic      [ AXI_LEN_W-1:0]      o_aw_len,
    output tag_t                            o_aw_tag,
    output logic                            o_aw_final,
    output logic                            o_w_valid,
    input  logic                            i_w_ready,
    output beat_t                           o_w_data,
    output logic                            o_w_last,
    output logic                            o_credit,
    output logic                            o_sat_valid,
    output tag_t                            o_sat_tag,
    output logic      [BEAT_SAT_W-1:0]      o_sat_count
);

  // Band and burst geometry. A half-pitch band has twice the bytes in twice the
  // bursts of the same length.
  localparam int NUM_BUFFERS = OUT_BUFFERS;
  localparam int BUF_W = $clog2(NUM_BUFFERS);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BAND_BYTES = NUM_DEPTHS * IMG_ROW_BYTES;
  localparam int BAND_BEATS = BAND_BYTES / BEAT_BYTES;
  localparam int BURST_LEN = (BAND_BEATS < MAX_BURST) ? BAND_BEATS : MAX_BURST;
  localparam int BAND_BURSTS = BAND_BEATS / BURST_LEN;
  localparam int HALF_BAND_BURSTS = 2 * BAND_BURSTS;
  localparam int BURST_BYTES = BURST_LEN * BEAT_BYTES;
  localparam int BAND_BEAT_W = $clog2(2 * BAND_BEATS);
  localparam int BURST_W = $clog2(HALF_BAND_BURSTS + 1);  // 0 to HALF_BAND_BURSTS
  localparam int BURST_BEAT_W = (BURST_LEN > 1) ? $clog2(BURST_LEN) : 1;
  localparam int PENDING_W = $clog2(NUM_BUFFERS * HALF_BAND_BURSTS + 1);
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int BASE_ALIGN = 4096;

  // Address add, split so no stage holds more than a 24-bit add
  localparam int ROW_SHIFT = $clog2(IMG_ROW_BYTES);
  localparam int ADDR_LO_W = 24;
  localparam int ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;

  // Saturation works on the low SAT_W bits once the value is known to fit them
  localparam int SAT_W = PIXEL_W + 1;

  typedef logic [BUF_W-1:0] buf_idx_t;
  typedef logic [BURST_W-1:0] burst_cnt_t;
  typedef logic [BURST_BEAT_W-1:0] burst_beat_t;

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_READY = 2'd2
  } buf_state_e;

  // Stage 0: the bank's output shift, one copy per depth, and its image base. The
  // beat's bank bit otherwise reached the shifters of every depth in stage 1.
  logic      f0_valid_r;
  beat_ctx_t f0_ctx_r;
  acc_t      f0_pix_r   [NUM_DEPTHS] [2];
  shift_t    f0_shift_r [NUM_DEPTHS];
  addr_t     f0_base_r;
  shift_t    in_shift;
  addr_t     in_base;

  assign in_shift = i_out_shift[i_ctx.band.bank];
  assign in_base  = i_image_base[i_ctx.band.bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f0_valid_r <= 1'b0;
    end else begin
      f0_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    f0_ctx_r  <= i_ctx;
    f0_base_r <= in_base;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      f0_shift_r[d] <= in_shift;
      for (int t = 0; t < 2; t++) begin
        f0_pix_r[d][t] <= i_pix[d][t];
      end
    end
  end

  // Stage 1: shift and address low half
  logic                          f1_valid_r;
  beat_ctx_t                     f1_ctx_r;
  acc_t                          f1_shifted_r  [NUM_DEPTHS] [2];
  logic                          f1_round_r    [NUM_DEPTHS] [2];
  logic      [      ADDR_LO_W:0] f1_addr_lo_r;
  logic      [    ADDR_HI_W-1:0] f1_addr_hi_r;
  logic      [    ADDR_LO_W-1:0] f0_row_offset;
  logic      [$clog2(ACC_W)-1:0] f0_round_bit  [NUM_DEPTHS];

  assign f0_row_offset = ADDR_LO_W'(f0_ctx_r.band.img_row) <<
      (f0_ctx_r.band.pitch == PITCH_HALF ? ROW_SHIFT + 1 : ROW_SHIFT);

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      f0_round_bit[d] = $clog2(ACC_W)'(f0_shift_r[d]) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= f0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f1_ctx_r     <= f0_ctx_r;
    f1_addr_lo_r <= (ADDR_LO_W + 1)'(f0_base_r[ADDR_LO_W-1:0]) + (ADDR_LO_W + 1)'(f0_row_offset);
    f1_addr_hi_r <= f0_base_r[AXI_ADDR_W-1:ADDR_LO_W];
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        f1_shifted_r[d][t] <= f0_pix_r[d][t] >>> f0_shift_r[d];
        f1_round_r[d][t]   <= (f0_shift_r[d] != '0) && f0_pix_r[d][t][f0_round_bit[d]];
      end
    end
  end

  // Stage 2: round and saturate, address high half
  logic                            f2_valid_r;
  beat_ctx_t                       f2_ctx_r;
  pixel_t    [NUM_DEPTHS-1:0][1:0] f2_pix_r;
  logic      [NUM_DEPTHS-1:0][1:0] f2_sat_r;
  addr_t                           f2_addr_r;
  pixel_t    [NUM_DEPTHS-1:0][1:0] f1_pix;
  logic      [NUM_DEPTHS-1:0][1:0] f1_sat;

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        logic signed [SAT_W:0] rounded;
        logic wide;
        logic negative;
        negative = f1_shifted_r[d][t][ACC_W-1];
        wide = f1_shifted_r[d][t][ACC_W-1:SAT_W-1] != {(ACC_W - SAT_W + 1) {negative}};
        rounded = (SAT_W + 1)'(signed'(f1_shifted_r[d][t][SAT_W-1:0])) +
            (SAT_W + 1)'(f1_round_r[d][t]);
        if (wide) begin
          f1_sat[d][t] = 1'b1;
        end else begin
          f1_sat[d][t] = rounded[SAT_W:PIXEL_W-1] != {(SAT_W - PIXEL_W + 2) {rounded[SAT_W]}};
          negative = rounded[SAT_W];
        end
        if (f1_sat[d][t]) begin
          f1_pix[d][t] = negative ? {1'b1, {(PIXEL_W - 1) {1'b0}}} : {1'b0, {(PIXEL_W - 1) {1'b1}}};
        end else begin
          f1_pix[d][t] = rounded[PIXEL_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f2_ctx_r  <= f1_ctx_r;
    f2_pix_r  <= f1_pix;
    f2_sat_r  <= f1_sat;
    f2_addr_r <= {f1_addr_hi_r + ADDR_HI_W'(f1_addr_lo_r[ADDR_LO_W]), f1_addr_lo_r[ADDR_LO_W-1:0]};
  end

  // Saturation report
  logic [BEAT_SAT_W-1:0] f2_sat_count;

  always_comb begin
    f2_sat_count = '0;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        f2_sat_count += BEAT_SAT_W'(f2_sat_r[d][t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_valid <= 1'b0;
    end else begin
      o_sat_valid <= f2_valid_r && f2_sat_count != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_sat_tag   <= f2_ctx_r.band.tag;
    o_sat_count <= f2_sat_count;
  end

  // Aborted tags
  //
  // A prepared band of an aborted ensemble is still issued, possibly long after the
  // abort, so the mark holds until the ensemble's done is taken rather than for a
  // fixed time.
  logic [NUM_TAGS-1:0] aborted_r;
  logic                release_valid;
  logic                band_start;
  logic                band_end;
  tag_t                band_tag;
  logic                start_dropped;

  // A band takes its buffer with its first beat and moves the fill pointer on with
  // its last, which at half pitch are the first of h = 0 and the last of h = 1
  assign release_valid = i_done_valid && i_done_ready;
  assign band_start = f2_valid_r && f2_ctx_r.first && !f2_ctx_r.band.odd;
  assign band_end = f2_valid_r && f2_ctx_r.final_cycle &&
      (f2_ctx_r.band.pitch == PITCH_FULL || f2_ctx_r.band.odd);
  assign band_tag = f2_ctx_r.band.tag;
  assign start_dropped = aborted_r[band_tag] || (i_abort_valid && i_abort_tag == band_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (i_abort_valid && i_abort_tag == tag_t'(t)) begin
          aborted_r[t] <= 1'b1;
        end else if (release_valid && i_done_tag == tag_t'(t)) begin
          aborted_r[t] <= 1'b0;
        end
      end
    end
  end

  // Band buffers
  buf_state_e                  state_r       [NUM_BUFFERS];
  logic                        drop_r        [NUM_BUFFERS];
  burst_cnt_t                  planned_r     [NUM_BUFFERS];
  logic                        aw_done_r     [NUM_BUFFERS];
  tag_t                        tag_r         [NUM_BUFFERS];
  logic                        last_r        [NUM_BUFFERS];
  pitch_e                      pitch_r       [NUM_BUFFERS];
  addr_t                       addr_r        [NUM_BUFFERS];
  buf_idx_t                    fill_ptr_r;
  buf_idx_t                    aw_ptr_r;
  burst_cnt_t                  aw_burst_r;
  buf_idx_t                    w_ptr_r;
  burst_cnt_t                  w_burst_r;
  burst_beat_t                 w_beat_r;
  logic        [PENDING_W-1:0] aw_pending_r;
  logic                        aw_present;
  logic                        aw_skip;
  logic                        aw_last_burst;
  logic                        aw_accept;
  logic                        w_load;
  logic                        w_start;
  logic                        w_burst_end;
  logic                        release_buf;
  beat_t                       w_data_nxt;
  logic                        ready_valid;
  buf_idx_t                    ready_buf;

  cbf_out_buf u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (f2_valid_r),
      .i_wr_buf     (fill_ptr_r),
      .i_wr_pair    (f2_ctx_r.pair),
      .i_wr_pitch   (f2_ctx_r.band.pitch),
      .i_wr_odd     (f2_ctx_r.band.odd),
      .i_wr_pix     (f2_pix_r),
      .o_wr_done    (ready_valid),
      .o_wr_done_buf(ready_buf),
      .i_rd_en      (w_load),
      .i_rd_buf     (w_ptr_r),
      .i_rd_beat    (BAND_BEAT_W'(int'(w_burst_r) * BURST_LEN + int'(w_beat_r))),
      .i_rd_pitch   (pitch_r[w_ptr_r]),
      .o_rd_data    (w_data_nxt)
  );

  // Burst requests
  logic  aw_candidate;
  logic  aw_drop_now;
  addr_t aw_addr_nxt;

  assign aw_candidate = state_r[aw_ptr_r] == BUF_READY && !aw_done_r[aw_ptr_r];
  assign aw_drop_now = drop_r[aw_ptr_r] || (i_abort_valid && i_abort_tag == tag_r[aw_ptr_r]);
  assign aw_skip = aw_candidate && aw_drop_now;
  assign aw_present = aw_candidate && !aw_drop_now && (!o_aw_valid || i_aw_ready);
  assign aw_last_burst = int'(aw_burst_r) ==
      (pitch_r[aw_ptr_r] == PITCH_HALF ? HALF_BAND_BURSTS : BAND_BURSTS) - 1;
  assign aw_accept = o_aw_valid && i_aw_ready;
  assign aw_addr_nxt = addr_r[aw_ptr_r] | (AXI_ADDR_W'(aw_burst_r) * AXI_ADDR_W'(BURST_BYTES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_aw_valid <= 1'b0;
      aw_ptr_r   <= '0;
      aw_burst_r <= '0;
    end else begin
      if (aw_present) begin
        o_aw_valid <= 1'b1;
      end else if (aw_accept) begin
        o_aw_valid <= 1'b0;
      end
      if (aw_skip || (aw_present && aw_last_burst)) begin
        aw_ptr_r   <= aw_ptr_r + 1'b1;
        aw_burst_r <= '0;
      end else if (aw_present) begin
        aw_burst_r <= aw_burst_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_present) begin
      o_aw_addr  <= aw_addr_nxt;
      o_aw_tag   <= tag_r[aw_ptr_r];
      o_aw_final <= last_r[aw_ptr_r] && aw_last_burst;
    end
  end

  assign o_aw_len = AXI_LEN_W'(BURST_LEN - 1);

  // Accepted bursts whose W beats have not started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pending_r <= '0;
    end else begin
      aw_pending_r <= aw_pending_r + PENDING_W'(aw_accept) - PENDING_W'(w_start);
    end
  end

  // Write beats
  logic     w_in_burst;
  logic     rd_valid_r;
  logic     rd_last_r;
  buf_idx_t rd_buf_r;
  logic     skid_valid_r;
  logic     skid_last_r;
  beat_t    skid_data_r;
  logic     w_free;
  logic     w_room;

  assign w_in_burst = w_beat_r != '0;
  assign w_start = !w_in_burst && state_r[w_ptr_r] == BUF_READY && w_burst_r < planned_r[w_ptr_r] &&
      aw_pending_r != '0 && w_room;
  assign w_load = w_start || (w_in_burst && w_room);
  assign w_burst_end = w_load && int'(w_beat_r) == BURST_LEN - 1;
  assign release_buf = !w_in_burst && state_r[w_ptr_r] == BUF_READY && aw_done_r[w_ptr_r] &&
      w_burst_r == planned_r[w_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ptr_r   <= '0;
      w_burst_r <= '0;
      w_beat_r  <= '0;
    end else begin
      if (w_burst_end) begin
        w_beat_r  <= '0;
        w_burst_r <= w_burst_r + 1'b1;
      end else if (w_load) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
      if (release_buf) begin
        w_ptr_r   <= w_ptr_r + 1'b1;
        w_burst_r <= '0;
      end
    end
  end

  // W beats. A beat read from the buffers arrives a cycle later and goes to the W
  // register, or to the skid entry while W waits. A read starts only when one of the
  // two will still be free for it.
  assign w_free = !o_w_valid || i_w_ready;
  assign w_room = 2'(o_w_valid) + 2'(skid_valid_r) + 2'(rd_valid_r) - 2'(o_w_valid && i_w_ready) < 2'd2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
      o_w_valid    <= 1'b0;
    end else begin
      rd_valid_r <= w_load;
      if (w_free) begin
        o_w_valid    <= skid_valid_r || rd_valid_r;
        skid_valid_r <= skid_valid_r && rd_valid_r;
      end else begin
        skid_valid_r <= skid_valid_r || rd_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_last_r <= w_burst_end;
    rd_buf_r  <= w_ptr_r;
    if (w_free) begin
      if (skid_valid_r) begin
        o_w_data <= skid_data_r;
        o_w_last <= skid_last_r;
      end else if (rd_valid_r) begin
        o_w_data <= w_data_nxt;
        o_w_last <= rd_last_r;
      end
    end
    if (rd_valid_r && (skid_valid_r || !w_free)) begin
      skid_data_r <= w_data_nxt;
      skid_last_r <= rd_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= 1'b0;
    end else begin
      o_credit <= release_buf;
    end
  end

  // Buffer states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ptr_r <= '0;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        state_r[b]   <= BUF_FREE;
        drop_r[b]    <= 1'b0;
        planned_r[b] <= '0;
        aw_done_r[b] <= 1'b0;
      end
    end else begin
      if (band_end) begin
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (i_abort_valid && state_r[b] != BUF_FREE && tag_r[b] == i_abort_tag) begin
          drop_r[b] <= 1'b1;
        end
        if (band_start && fill_ptr_r == buf_idx_t'(b)) begin
          state_r[b] <= BUF_FILL;
          drop_r[b]  <= start_dropped;
        end
        if (ready_valid && ready_buf == buf_idx_t'(b)) begin
          state_r[b] <= BUF_READY;
        end
        if (aw_ptr_r == buf_idx_t'(b)) begin
          if (aw_present) begin
            planned_r[b] <= planned_r[b] + 1'b1;
          end
          if (aw_skip || (aw_present && aw_last_burst)) begin
            aw_done_r[b] <= 1'b1;
          end
        end
        if (release_buf && w_ptr_r == buf_idx_t'(b)) begin
          state_r[b]   <= BUF_FREE;
          planned_r[b] <= '0;
          aw_done_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (band_start) begin
      tag_r[fill_ptr_r]   <= band_tag;
      last_r[fill_ptr_r]  <= f2_ctx_r.band.last;
      pitch_r[fill_ptr_r] <= f2_ctx_r.band.pitch;
      addr_r[fill_ptr_r]  <= f2_addr_r;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (BAND_BEATS * BEAT_BYTES != BAND_BYTES || BAND_BURSTS * BURST_LEN != BAND_BEATS) begin
    : g_bad_geometry
    $error("cbf_out: a band must be a whole number of equal bursts");
  end
  if (2 * BAND_BYTES > BASE_ALIGN || NUM_PAIRS < 2) begin : g_bad_band
    $error("cbf_out: unsupported band size");
  end

  int   buffers_used;
  logic release_held;

  always_comb begin
    buffers_used = 0;
    release_held = 1'b0;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      if (state_r[b] != BUF_FREE) buffers_used++;
      if (state_r[b] != BUF_FREE && tag_r[b] == i_done_tag) release_held = 1'b1;
    end
  end

  // Request interface: valid holds and payload is stable until accepted
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ) && $stable(
      o_aw_tag
  ) && $stable(
      o_aw_final
  ) && $stable(
      o_aw_len
  ))
  else $error("cbf_out: AW request changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ))
  else $error("cbf_out: W beat changed before it was accepted");

  // Bursts are aligned to their size, so none crosses 4 KiB
  a_aw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> o_aw_addr % AXI_ADDR_W'(BURST_BYTES) == '0)
  else $error("cbf_out: burst at %h is not aligned to %0d bytes", o_aw_addr, BURST_BYTES);

  // W beats never run ahead of their AW
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_start |-> aw_pending_r != '0)
  else $error("cbf_out: W burst started before its AW was accepted");

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(aw_pending_r) <= NUM_BUFFERS * HALF_BAND_BURSTS)
  else $error("cbf_out: %0d accepted bursts without W beats", aw_pending_r);

  // Bands arrive whole, in pair order, into a free buffer
  a_band_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_ctx.final_cycle |=> i_valid && i_ctx.pair == $past(
      i_ctx.pair
  ) + 1'b1 && i_ctx.band == $past(
      i_ctx.band
  ))
  else $error("cbf_out: band interrupted after pair %0d", $past(i_ctx.pair));

  a_band_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_ctx.first == (i_ctx.pair == '0)) &&
      (i_ctx.final_cycle == (int'(i_ctx.pair) == NUM_PAIRS - 1)))
  else $error("cbf_out: first or final flag out of place at pair %0d", i_ctx.pair);

  a_credit_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      band_start |-> state_r[fill_ptr_r] == BUF_FREE)
  else $error("cbf_out: band arrived without a free band buffer");

  a_fill_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f2_valid_r && !band_start |-> state_r[fill_ptr_r] == BUF_FILL)
  else $error("cbf_out: beat written outside a filling buffer");

  // A half-pitch band comes as h = 0 and then h = 1 of the same band, with no other
  // band between them, and a full-pitch band has no h = 1
  logic  half_open_r;
  band_t half_band_r;
  band_t odd_band;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_open_r <= 1'b0;
    end else if (f2_valid_r && f2_ctx_r.final_cycle && f2_ctx_r.band.pitch == PITCH_HALF) begin
      half_open_r <= !f2_ctx_r.band.odd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_valid_r && f2_ctx_r.first) half_band_r <= f2_ctx_r.band;
  end

  always_comb begin
    odd_band     = half_band_r;
    odd_band.odd = 1'b1;
  end

  a_half_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f2_valid_r && f2_ctx_r.first |-> f2_ctx_r.band.odd == half_open_r &&
      (!f2_ctx_r.band.odd || (f2_ctx_r.band.pitch == PITCH_HALF && f2_ctx_r.band == odd_band)))
  else $error("cbf_out: half-band %0d of tag %0d out of its pair", f2_ctx_r.band.odd, band_tag);

  // Image rows and bases keep every band aligned to its size
  a_band_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.first |-> int'(i_ctx.band.img_row) % NUM_DEPTHS == 0 &&
      in_base[$clog2(
      BASE_ALIGN
  )-1:0] == '0)
  else $error("cbf_out: band at image row %0d or base %h not aligned", i_ctx.band.img_row, in_base);

  a_release_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_buf |-> buffers_used > 0)
  else $error("cbf_out: credit returned with no buffer in use");

  // Abort and release of a tag are never in one cycle, and a tag is released only
  // once none of its bands is left here
  a_abort_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_abort_valid && release_valid && i_abort_tag == i_done_tag))
  else $error("cbf_out: abort and release of tag %0d in one cycle", i_abort_tag);

  a_release_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> !release_held &&
      !(i_valid && i_ctx.band.tag == i_done_tag) &&
      !(f0_valid_r && f0_ctx_r.band.tag == i_done_tag) &&
      !(f1_valid_r && f1_ctx_r.band.tag == i_done_tag) &&
      !(f2_valid_r && band_tag == i_done_tag))
  else $error("cbf_out: tag %0d released with a band of it still in the output stage", i_done_tag);

  // Every depth's copy holds the shift that the beat's bank had as it came in
  for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_shift_checks
    a_shift_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) f0_valid_r |-> f0_shift_r[d] == $past(
        in_shift
    ))
    else $error("cbf_out: shift copy of depth %0d differs from its bank", d);
  end

  // A returning beat always finds room, and its buffer stays full until it is back
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r && !w_free |-> !skid_valid_r)
  else $error("cbf_out: W beat returned with W and the skid entry both full");

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r |-> state_r[rd_buf_r] == BUF_READY)
  else $error("cbf_out: buffer %0d released before its last beat was read", rd_buf_r);

  // No beat is read from a buffer that is still taking beats
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_load |-> !($past(
      f2_valid_r
  ) && $past(
      fill_ptr_r
  ) == w_ptr_r))
  else $error("cbf_out: beat read from buffer %0d while a write to it is in flight", w_ptr_r);

  a_w_in_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_in_burst |-> state_r[w_ptr_r] == BUF_READY)
  else $error("cbf_out: burst in progress from a buffer that is not full");
`endif

endmodule
