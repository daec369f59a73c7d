// Derived delay tables of the configuration banks

// A load of bank b queues it. The sequencer then walks index i, one per cycle, and two
// lanes derive the threshold THR[D] and the square DSQ[D] of the even and the odd
// half-pitch offset D = 2 i and 2 i + 1, while the slope S of angle i is rounded for the
// bank's pitch. The pipeline holds one multiply or one add per stage. The bank is ready
// once its last index is written, unless it was loaded again meanwhile, in which case it
// runs again.

module cbf_delay_setup
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the scale, F-number, sines and pitch are read here
    input  cfg_bank_t [1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [1:0] i_cfg_load,
    output logic      [1:0] o_cfg_ready,

    // Derived tables
    output logic   [1:0][    APERTURE:1][THR_W-1:0] o_thr,
    output logic   [1:0][    APERTURE:0][DSQ_W-1:0] o_dsq,
    output slope_t [1:0][MAX_ANGLES-1:0]            o_slope
);

  localparam int LANES = 2;
  localparam int ITERATIONS = (HALF_APERTURE + 1 > MAX_ANGLES) ? HALF_APERTURE + 1 : MAX_ANGLES;
  localparam int INDEX_W = $clog2(ITERATIONS);
  localparam int D_W = INDEX_W + 1;
  localparam int D_MAX_W = $clog2(APERTURE + 1);
  localparam int ADD_W = STAGE_ADD_W;

  // D k with D at most APERTURE, split into bytes for the square
  localparam int DK_W = $clog2(APERTURE * (2 ** SCALE_W - 1) + 1);
  localparam int BYTE_W = 8;
  localparam int TOP_BYTE_W = DK_W - 2 * BYTE_W;
  localparam int PART_W = DK_W + BYTE_W;
  localparam int TOP_PART_W = DK_W + TOP_BYTE_W;
  localparam int COPIES = 4;

  // T = ((D k)^2 >> 8) + 2 = (P0 >> 8) + P1 + (P2 << 8) + 2 and DSQ = T >> 2, with
  // the square's byte products Pn = D k (D k)[8n +: 8]
  localparam int T_W = 2 * DK_W - BYTE_W;
  localparam int T_HIGH_W = T_W - ADD_W;
  localparam int PART_HIGH_W = PART_W - ADD_W;
  localparam int TOP_LOW_W = ADD_W - BYTE_W;
  localparam int DSQ_CALC_W = T_W - 2;

  // THR = min(ceil(D 4 F k / 2^17), 4096) = min(ceil(D k F / 2^15), 4096)
  localparam int DKF_W = DK_W + FNUM_W;
  localparam int THR_SHIFT = 15;
  localparam int THR_RAW_W = DKF_W - THR_SHIFT + 1;
  localparam int THR_MAX = MAX_SAMPLES;

  // S = (k sin + 2^10) >>> 11 at full pitch, (k sin + 2^11) >>> 12 at half pitch
  localparam int SLOPE_SHIFT = 11;
  localparam int SLOPE_LO_W = ADD_W;
  localparam int SLOPE_HI_W = SLOPE_W - SLOPE_LO_W;

  // k sin = k sin_high 2^SIN_LO_W + k sin_low, with the low half of the sine unsigned
  localparam int SIN_LO_W = TRIG_W / 2;
  localparam int SIN_HI_W = TRIG_W - SIN_LO_W;
  localparam int KSIN_LO_W = SCALE_W + SIN_LO_W;
  localparam int KSIN_HI_W = SCALE_W + 1 + SIN_HI_W;
  localparam int FULL_HIGH_SHIFT = SIN_LO_W - SLOPE_SHIFT;

  // Pipeline tags
  typedef struct packed {
    logic valid;
    logic last;
    logic bank;
    logic [INDEX_W-1:0] index;
  } tag_t;

  // Sequencer
  logic [1:0] pending_r;
  logic [1:0] ready_r;
  logic busy_r;
  logic bank_r;
  logic [INDEX_W-1:0] index_r;
  logic start;
  logic start_bank;
  logic feed_last;

  tag_t operand_tag_r;
  tag_t scale_tag_r;
  tag_t product_tag_r;
  tag_t sum_tag_r;
  tag_t carry_tag_r;

  // Shared operands and the slope
  scale_t operand_k_r;
  fnum_t operand_fnum_r;
  trig_t operand_sin_r;
  pitch_e operand_pitch_r;
  fnum_t scale_fnum_r;
  pitch_e scale_pitch_r;
  // Bits below the slope rounding bit do not reach the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KSIN_LO_W-1:0] ksin_lo_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [KSIN_HI_W-1:0] ksin_hi_r;
  logic [SLOPE_W-1:0] ksin_high_part;
  logic [SLOPE_LO_W-1:0] ksin_low_part;
  logic slope_round;
  logic [SLOPE_LO_W:0] slope_lo_sum;
  logic [SLOPE_LO_W-1:0] slope_lo_r;
  logic slope_carry_r;
  logic [SLOPE_HI_W-1:0] slope_hi_r;
  logic slope_write;

  // Tables
  logic [1:0][APERTURE:1][THR_W-1:0] thr_r;
  logic [1:0][APERTURE:0][DSQ_CALC_W-1:0] dsq_r;
  slope_t [1:0][MAX_ANGLES-1:0] slope_r;

  // Lane results at the write stage
  logic [LANES-1:0] write_dsq;
  logic [LANES-1:0] write_thr;
  logic [LANES-1:0][D_W-1:0] write_d;
  logic [LANES-1:0][DSQ_CALC_W-1:0] write_dsq_value;
  logic [LANES-1:0][THR_W-1:0] write_thr_value;

  // Bank selection
  // A new bank waits for the pipeline to drain, so that the ready flag of each bank
  // always comes from its own latest run
  assign start = !busy_r && (pending_r != 2'b00) && !operand_tag_r.valid && !scale_tag_r.valid &&
      !product_tag_r.valid && !sum_tag_r.valid && !carry_tag_r.valid;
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
        end else if (carry_tag_r.valid && carry_tag_r.last && carry_tag_r.bank == 1'(b) &&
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
      scale_tag_r   <= '0;
      product_tag_r <= '0;
      sum_tag_r     <= '0;
      carry_tag_r   <= '0;
    end else begin
      operand_tag_r <= '{valid: busy_r, last: feed_last, bank: bank_r, index: index_r};
      scale_tag_r   <= operand_tag_r;
      product_tag_r <= scale_tag_r;
      sum_tag_r     <= product_tag_r;
      carry_tag_r   <= sum_tag_r;
    end
  end

  // Operands of the bank
  always_ff @(posedge i_clk) begin
    operand_k_r <= i_cfg[bank_r].k;
    operand_fnum_r <= i_cfg[bank_r].fnum;
    operand_sin_r <= i_cfg[bank_r].angle[index_r[ANGLE_W-1:0]].sin;
    operand_pitch_r <= i_cfg[bank_r].pitch;
  end

  // Two halves of k sin
  always_ff @(posedge i_clk) begin
    ksin_lo_r <= operand_k_r * operand_sin_r[SIN_LO_W-1:0];
    ksin_hi_r <= $signed({1'b0, operand_k_r}) * $signed(operand_sin_r[TRIG_W-1:SIN_LO_W]);
    scale_fnum_r <= operand_fnum_r;
    scale_pitch_r <= operand_pitch_r;
  end

  // Slope rounding
  // S = k sin_high 2^(12 - shift) + ((k sin_low + 2^(shift - 1)) >> shift), so the
  // high product enters the split add at the weight of the pitch's shift.
  always_comb begin
    if (scale_pitch_r == PITCH_HALF) begin
      ksin_high_part = SLOPE_W'(ksin_hi_r);
      ksin_low_part = SLOPE_LO_W'(ksin_lo_r[KSIN_LO_W-1:SIN_LO_W]);
      slope_round = ksin_lo_r[SIN_LO_W-1];
    end else begin
      ksin_high_part = SLOPE_W'(ksin_hi_r) << FULL_HIGH_SHIFT;
      ksin_low_part = SLOPE_LO_W'(ksin_lo_r[KSIN_LO_W-1:SLOPE_SHIFT]);
      slope_round = ksin_lo_r[SLOPE_SHIFT-1];
    end
  end

  assign slope_lo_sum = {1'b0, ksin_high_part[SLOPE_LO_W-1:0]} + {1'b0, ksin_low_part} +
      (SLOPE_LO_W + 1)'(slope_round);

  always_ff @(posedge i_clk) begin
    slope_lo_r <= slope_lo_sum[SLOPE_LO_W-1:0];
    slope_carry_r <= slope_lo_sum[SLOPE_LO_W];
    slope_hi_r <= ksin_high_part[SLOPE_W-1:SLOPE_LO_W];
  end

  // Offset lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [D_W-1:0] operand_d;
    logic [D_W-1:0] carry_d;

    // Each byte product and the threshold product take their own copy of D k, so
    // that no register drives more than one multiplier. The copies and the partial
    // products are kept so that synthesis does not merge them back into one wide
    // square.
    (* keep *) logic [COPIES-1:0][DK_W-1:0] dk_r;
    // The low byte of P0 lies below the table's rounding
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *) logic [PART_W-1:0] part0_r;
    /* verilator lint_on UNUSEDSIGNAL */
    (* keep *) logic [PART_W-1:0] part1_r;
    (* keep *) logic [TOP_PART_W-1:0] part2_r;
    logic [DKF_W-1:0] dkf_r;

    logic [ADD_W:0] low_sum;
    logic [ADD_W-1:0] low_r;
    logic low_carry_r;
    logic [PART_HIGH_W-1:0] part1_high_r;
    logic [TOP_PART_W-1:0] top_r;
    logic [THR_RAW_W-1:0] thr_raw;
    logic [THR_RAW_W-1:0] thr_raw_r;

    logic [ADD_W:0] mid_sum;
    logic [T_HIGH_W-1:0] high_sum;
    logic [ADD_W-1:0] mid_r;
    logic mid_carry_r;
    logic [T_HIGH_W-1:0] high_r;
    logic [THR_RAW_W-1:0] thr_carry_r;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [T_W-1:0] t_value;
    /* verilator lint_on UNUSEDSIGNAL */

    assign operand_d = {operand_tag_r.index, 1'(l)};
    assign carry_d   = {carry_tag_r.index, 1'(l)};

    // D k
    always_ff @(posedge i_clk) begin
      for (int c = 0; c < COPIES; c++) begin
        dk_r[c] <= DK_W'(operand_d * operand_k_r);
      end
    end

    // Byte products and D k F
    always_ff @(posedge i_clk) begin
      part0_r <= dk_r[0] * dk_r[0][BYTE_W-1:0];
      part1_r <= dk_r[1] * dk_r[1][2*BYTE_W-1:BYTE_W];
      part2_r <= dk_r[2] * dk_r[2][DK_W-1:2*BYTE_W];
      dkf_r   <= dk_r[3] * scale_fnum_r;
    end

    // (P0 >> 8) + P1 below bit ADD_W, and the ceiling of the threshold
    assign low_sum = (ADD_W + 1)'(part0_r[PART_W-1:BYTE_W]) + (ADD_W + 1)'(part1_r[ADD_W-1:0]);
    assign thr_raw = THR_RAW_W'(dkf_r[DKF_W-1:THR_SHIFT]) + THR_RAW_W'(|dkf_r[THR_SHIFT-1:0]);

    always_ff @(posedge i_clk) begin
      low_r <= low_sum[ADD_W-1:0];
      low_carry_r <= low_sum[ADD_W];
      part1_high_r <= part1_r[PART_W-1:ADD_W];
      top_r <= part2_r;
      thr_raw_r <= thr_raw;
    end

    // P2 << 8 and the rounding 2 below bit ADD_W, and the bits above
    assign mid_sum = {1'b0, low_r} + {1'b0, top_r[TOP_LOW_W-1:0], BYTE_W'(2)};
    assign high_sum = T_HIGH_W'(part1_high_r) + top_r[TOP_PART_W-1:TOP_LOW_W] +
        T_HIGH_W'(low_carry_r);

    always_ff @(posedge i_clk) begin
      mid_r <= mid_sum[ADD_W-1:0];
      mid_carry_r <= mid_sum[ADD_W];
      high_r <= high_sum;
      thr_carry_r <= thr_raw_r;
    end

    // Table values
    assign t_value = {high_r + T_HIGH_W'(mid_carry_r), mid_r};
    assign write_d[l] = carry_d;
    assign write_dsq[l] = carry_tag_r.valid && (carry_d <= D_W'(APERTURE));
    assign write_thr[l] = write_dsq[l] && (carry_d != '0);
    assign write_dsq_value[l] = t_value[T_W-1:2];
    assign write_thr_value[l] = (thr_carry_r > THR_RAW_W'(THR_MAX)) ? THR_W'(THR_MAX)
        : thr_carry_r[THR_W-1:0];
  end

  // Table writes
  if (ITERATIONS > MAX_ANGLES) begin : g_slope_range
    assign slope_write = product_tag_r.valid && (product_tag_r.index < INDEX_W'(MAX_ANGLES));
  end else begin : g_slope_all
    assign slope_write = product_tag_r.valid;
  end

  always_ff @(posedge i_clk) begin
    if (slope_write) begin
      slope_r[product_tag_r.bank][product_tag_r.index[ANGLE_W-1:0]] <= {
        slope_hi_r + SLOPE_HI_W'(slope_carry_r), slope_lo_r
      };
    end
    for (int l = 0; l < LANES; l++) begin
      if (write_dsq[l]) begin
        dsq_r[carry_tag_r.bank][write_d[l]] <= write_dsq_value[l];
      end
      if (write_thr[l]) begin
        thr_r[carry_tag_r.bank][write_d[l]] <= write_thr_value[l];
      end
    end
  end

  assign o_cfg_ready = ready_r;
  assign o_thr = thr_r;
  assign o_slope = slope_r;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar d = 0; d <= APERTURE; d++) begin : g_dsq
      if (DSQ_CALC_W == DSQ_W) begin : g_same
        assign o_dsq[b][d] = dsq_r[b][d];
      end else begin : g_extend
        assign o_dsq[b][d] = DSQ_W'(dsq_r[b][d]);
      end
    end
  end

  // Parameter checks
  if (SIN_LO_W <= SLOPE_SHIFT || KSIN_LO_W - SLOPE_SHIFT > SLOPE_LO_W) begin : g_bad_slope_split
    $error("cbf_delay_setup: the sine split does not fit the slope rounding");
  end
  if (TOP_BYTE_W < 1 || TOP_BYTE_W > BYTE_W || PART_W <= ADD_W || DK_W > ADD_W ||
      T_HIGH_W > ADD_W || DSQ_CALC_W > DSQ_W || D_W < D_MAX_W) begin : g_bad_square_split
    $error("cbf_delay_setup: the byte split does not fit the DSQ adds");
  end

  // A ready bank has no load queued
  for (genvar b = 0; b < 2; b++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[b] |-> !pending_r[b]);
  end

  // The sequencer starts only with a bank queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> pending_r[start_bank]);

  // The rounded square never carries out of its table entry
  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     write_dsq[l] |-> !(&g_lane[l].high_r && g_lane[l].mid_carry_r));
  end

endmodule
