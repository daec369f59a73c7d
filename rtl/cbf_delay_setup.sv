// Derived delay tables of the configuration banks

// A load of bank b queues it; the sequencer then walks index i over the aperture
// thresholds THR[i], squared offsets DSQ[i] and slopes S of angle i, one index per
// cycle through a four-stage pipeline with one multiply or one add per stage. The bank
// is ready once its last index is written, unless it was loaded again meanwhile, in
// which case it runs again.

module cbf_delay_setup
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the scale, F-number and sines are read here
    input  cfg_bank_t [1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [1:0] i_cfg_load,
    output logic      [1:0] o_cfg_ready,

    // Derived tables
    output logic   [1:0][HALF_APERTURE:1][THR_W-1:0] o_thr,
    output logic   [1:0][HALF_APERTURE:0][DSQ_W-1:0] o_dsq,
    output slope_t [1:0][ MAX_ANGLES-1:0]            o_slope
);

  localparam int ITERATIONS = (HALF_APERTURE + 1 > MAX_ANGLES) ? HALF_APERTURE + 1 : MAX_ANGLES;
  localparam int INDEX_W = $clog2(ITERATIONS);

  // m k, its square and m k F: m is at most HALF_APERTURE
  localparam int MK_W = $clog2(HALF_APERTURE * (2 ** SCALE_W - 1) + 1);
  localparam int MKSQ_W = 2 * MK_W;
  localparam int MKF_W = MK_W + FNUM_W;
  localparam int DSQ_CALC_W = MKSQ_W - 8;
  localparam int DSQ_LO_W = 24;
  localparam int DSQ_HI_W = DSQ_CALC_W - DSQ_LO_W;

  // (m k)^2 = (m k)(m k)_high 2^MK_LO_W + (m k)(m k)_low, two narrow products
  localparam int MK_LO_W = (MK_W + 1) / 2;
  localparam int MK_HI_W = MK_W - MK_LO_W;
  localparam int MKSQ_LO_W = MK_W + MK_LO_W;
  localparam int MKSQ_HI_W = MK_W + MK_HI_W;
  localparam int DSQ_HIGH_SHIFT = MK_LO_W - 8;

  // THR = min(ceil(m 4 F k / 2^16), 4096) = min(ceil(m k F / 2^14), 4096)
  localparam int THR_SHIFT = 14;
  localparam int THR_RAW_W = MKF_W - THR_SHIFT + 1;
  localparam int THR_MAX = MAX_SAMPLES;

  // S = (k sin + 2^10) >>> 11
  localparam int SLOPE_SHIFT = 11;
  localparam int SLOPE_LO_W = 24;
  localparam int SLOPE_HI_W = SLOPE_W - SLOPE_LO_W;

  // k sin = k sin_high 2^SIN_LO_W + k sin_low, with the low half of the sine unsigned
  localparam int SIN_LO_W = TRIG_W / 2;
  localparam int SIN_HI_W = TRIG_W - SIN_LO_W;
  localparam int KSIN_LO_W = SCALE_W + SIN_LO_W;
  localparam int KSIN_HI_W = SCALE_W + 1 + SIN_HI_W;
  localparam int SLOPE_HIGH_SHIFT = SIN_LO_W - SLOPE_SHIFT;

  // Sequencer
  logic [1:0] pending_r;
  logic [1:0] ready_r;
  logic busy_r;
  logic bank_r;
  logic [INDEX_W-1:0] index_r;
  logic start;
  logic start_bank;
  logic feed_last;

  // Pipeline tags
  typedef struct packed {
    logic valid;
    logic last;
    logic bank;
    logic [INDEX_W-1:0] index;
  } tag_t;

  tag_t operand_tag_r;
  tag_t product_tag_r;
  tag_t square_tag_r;
  tag_t round_tag_r;

  // Datapath
  scale_t operand_k_r;
  fnum_t operand_fnum_r;
  trig_t operand_sin_r;
  logic [MK_W-1:0] mk_r;
  // Bits below the slope rounding bit do not reach the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KSIN_LO_W-1:0] ksin_lo_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KSIN_HI_W-1:0] ksin_hi_r;
  // Bits below the DSQ rounding bit do not reach the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MKSQ_LO_W-1:0] mksq_lo_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MKSQ_HI_W-1:0] mksq_hi_r;
  logic [MKF_W-1:0] mkf_r;
  logic [SLOPE_LO_W-1:0] slope_lo_r;
  logic slope_carry_r;
  logic [SLOPE_HI_W-1:0] slope_hi_r;
  logic [THR_RAW_W-1:0] thr_raw_r;
  logic [DSQ_LO_W-1:0] dsq_lo_r;
  logic dsq_carry_r;
  logic [DSQ_HI_W-1:0] dsq_hi_r;

  logic [SLOPE_W-1:0] ksin_high_part;
  logic [DSQ_CALC_W-1:0] mksq_high_part;
  logic [THR_RAW_W-1:0] thr_raw;
  logic [DSQ_LO_W:0] dsq_lo_sum;
  logic [SLOPE_LO_W:0] slope_lo_sum;
  logic slope_write;

  // Tables
  logic [1:0][HALF_APERTURE:1][THR_W-1:0] thr_r;
  logic [1:0][HALF_APERTURE:0][DSQ_CALC_W-1:0] dsq_r;
  slope_t [1:0][MAX_ANGLES-1:0] slope_r;

  // Bank selection
  // A new bank waits for the pipeline to drain, so that the ready flag of each bank
  // always comes from its own latest run
  assign start = !busy_r && (pending_r != 2'b00) && !operand_tag_r.valid && !product_tag_r.valid &&
      !square_tag_r.valid && !round_tag_r.valid;
  assign start_bank = !pending_r[0];
  assign feed_last = busy_r && (index_r == INDEX_W'(ITERATIONS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      ready_r <= '0;
      busy_r <= 1'b0;
      bank_r <= 1'b0;
      index_r <= '0;
    end else begin
      if (start) begin
        busy_r  <= 1'b1;
        bank_r  <= start_bank;
        index_r <= '0;
      end else if (feed_last) begin
        busy_r <= 1'b0;
      end else if (busy_r) begin
        index_r <= index_r + 1'b1;
      end

      for (int b = 0; b < 2; b++) begin
        if (i_cfg_load[b]) begin
          pending_r[b] <= 1'b1;
        end else if (start && start_bank == 1'(b)) begin
          pending_r[b] <= 1'b0;
        end

        if (i_cfg_load[b]) begin
          ready_r[b] <= 1'b0;
        end else if (round_tag_r.valid && round_tag_r.last && round_tag_r.bank == 1'(b) &&
                     !pending_r[b]) begin
          ready_r[b] <= 1'b1;
        end
      end
    end
  end

  // Tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_tag_r <= '0;
      product_tag_r <= '0;
      square_tag_r  <= '0;
      round_tag_r   <= '0;
    end else begin
      operand_tag_r <= '{valid: busy_r, last: feed_last, bank: bank_r, index: index_r};
      product_tag_r <= operand_tag_r;
      square_tag_r  <= product_tag_r;
      round_tag_r   <= square_tag_r;
    end
  end

  // Operands of the bank
  always_ff @(posedge i_clk) begin
    operand_k_r <= i_cfg[bank_r].k;
    operand_fnum_r <= i_cfg[bank_r].fnum;
    operand_sin_r <= i_cfg[bank_r].angle[index_r[ANGLE_W-1:0]].sin;
  end

  // m k and the two halves of k sin
  always_ff @(posedge i_clk) begin
    mk_r      <= MK_W'(operand_tag_r.index[HALF_W-1:0] * operand_k_r);
    ksin_lo_r <= operand_k_r * operand_sin_r[SIN_LO_W-1:0];
    ksin_hi_r <= $signed({1'b0, operand_k_r}) * $signed(operand_sin_r[TRIG_W-1:SIN_LO_W]);
  end

  // Halves of (m k)^2, m k F and the low half of the slope rounding
  // S = (k sin + 2^10) >>> 11 = k sin_high 2^1 + ((k sin_low + 2^10) >> 11), so the
  // high product enters the split add at its own weight.
  assign ksin_high_part = SLOPE_W'(ksin_hi_r) << SLOPE_HIGH_SHIFT;
  assign slope_lo_sum = {1'b0, ksin_high_part[SLOPE_LO_W-1:0]} +
      (SLOPE_LO_W + 1)'(ksin_lo_r[KSIN_LO_W-1:SLOPE_SHIFT]) +
      (SLOPE_LO_W + 1)'(ksin_lo_r[SLOPE_SHIFT-1]);

  always_ff @(posedge i_clk) begin
    mksq_lo_r <= mk_r * mk_r[MK_LO_W-1:0];
    mksq_hi_r <= mk_r * mk_r[MK_W-1:MK_LO_W];
    mkf_r <= mk_r * operand_fnum_r;
    slope_lo_r <= slope_lo_sum[SLOPE_LO_W-1:0];
    slope_carry_r <= slope_lo_sum[SLOPE_LO_W];
    slope_hi_r <= ksin_high_part[SLOPE_W-1:SLOPE_LO_W];
  end

  // Ceiling of the threshold and the low half of the DSQ rounding, where likewise
  // DSQ = (m k)(m k)_high 2^(MK_LO_W - 8) + (((m k)(m k)_low + 2^7) >> 8)
  assign thr_raw = THR_RAW_W'(mkf_r[MKF_W-1:THR_SHIFT]) + THR_RAW_W'(|mkf_r[THR_SHIFT-1:0]);
  assign mksq_high_part = DSQ_CALC_W'(mksq_hi_r) << DSQ_HIGH_SHIFT;
  assign dsq_lo_sum = {1'b0, mksq_high_part[DSQ_LO_W-1:0]} +
      (DSQ_LO_W + 1)'(mksq_lo_r[MKSQ_LO_W-1:8]) + (DSQ_LO_W + 1)'(mksq_lo_r[7]);

  always_ff @(posedge i_clk) begin
    thr_raw_r <= thr_raw;
    dsq_lo_r <= dsq_lo_sum[DSQ_LO_W-1:0];
    dsq_carry_r <= dsq_lo_sum[DSQ_LO_W];
    dsq_hi_r <= mksq_high_part[DSQ_CALC_W-1:DSQ_LO_W];
  end

  // Table writes
  if (ITERATIONS > MAX_ANGLES) begin : g_slope_range
    assign slope_write = square_tag_r.valid && (square_tag_r.index < INDEX_W'(MAX_ANGLES));
  end else begin : g_slope_all
    assign slope_write = square_tag_r.valid;
  end

  always_ff @(posedge i_clk) begin
    if (slope_write) begin
      slope_r[square_tag_r.bank][square_tag_r.index[ANGLE_W-1:0]] <= {
        slope_hi_r + SLOPE_HI_W'(slope_carry_r), slope_lo_r
      };
    end
    if (round_tag_r.valid && round_tag_r.index <= INDEX_W'(HALF_APERTURE)) begin
      dsq_r[round_tag_r.bank][round_tag_r.index[HALF_W-1:0]] <= {
        dsq_hi_r + DSQ_HI_W'(dsq_carry_r), dsq_lo_r
      };
      if (round_tag_r.index != '0) begin
        thr_r[round_tag_r.bank][round_tag_r.index[HALF_W-1:0]] <=
            (thr_raw_r > THR_RAW_W'(THR_MAX)) ? THR_W'(THR_MAX) : thr_raw_r[THR_W-1:0];
      end
    end
  end

  assign o_cfg_ready = ready_r;
  assign o_thr = thr_r;
  assign o_slope = slope_r;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m <= HALF_APERTURE; m++) begin : g_dsq
      if (DSQ_CALC_W == DSQ_W) begin : g_same
        assign o_dsq[b][m] = dsq_r[b][m];
      end else begin : g_extend
        assign o_dsq[b][m] = DSQ_W'(dsq_r[b][m]);
      end
    end
  end

  // Parameter checks
  if (SIN_LO_W < SLOPE_SHIFT || KSIN_LO_W - SLOPE_SHIFT > SLOPE_LO_W) begin : g_bad_slope_split
    $error("cbf_delay_setup: the sine split does not fit the slope rounding");
  end
  if (MK_LO_W < 8 || MKSQ_LO_W - 8 > DSQ_LO_W) begin : g_bad_square_split
    $error("cbf_delay_setup: the square split does not fit the DSQ rounding");
  end

  // A ready bank has no load queued
  for (genvar b = 0; b < 2; b++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[b] |-> !pending_r[b]);
  end

  // The sequencer starts only with a bank queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> pending_r[start_bank]);

endmodule
