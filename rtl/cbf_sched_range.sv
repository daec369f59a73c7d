// Row ranges of bands and passes

// A request names an angle and a run of image rows. The transmit term is linear in the
// grid column, so its smallest and largest values lie at the two grid ends, and we
// take both ends for either sign of the sine. The lowest row read is n - 2 at the first
// row, the lower end and offset 0, where the receive delay is r / 2 exactly. The
// highest is n + 3 at the last row, the upper end and the widest aperture offset, which
// takes one square root. Both use the datapath's roundings, then are clipped to the
// acquisition. Results leave in request order at a fixed latency and are steered to the
// requester's queue, so a requester keeps room for what it asked.
module cbf_sched_range
  import cbf_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Banks and their derived tables
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the angles, time zero and pitch are read here, and of the sines only the sign
    input cfg_bank_t [1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][APERTURE:1][THR_W-1:0] i_thr,
    input logic [1:0][APERTURE:0][DSQ_W-1:0] i_dsq,
    input slope_t [1:0][MAX_ANGLES-1:0] i_slope,

    // Rows i_req_row_low to i_req_row_high of one angle
    input logic               i_req_valid,
    input logic               i_req_client,
    input logic               i_req_bank,
    input logic [ANGLE_W-1:0] i_req_angle,
    input row_t               i_req_row_low,
    input row_t               i_req_row_high,
    input len_t               i_req_length,

    // Rows needed, clipped to [0, length)
    output logic o_res_valid,
    output logic o_res_client,
    output row_t o_res_low,
    output row_t o_res_high,
    output logic o_res_empty
);

  // Transmit delay r C + (j - j_ref) S in Q.23, its low half added first
  localparam int TXP_W = TX_W + 1;
  localparam int TX_LO_W = 24;
  localparam int TX_HI_W = TX_W - TX_LO_W;
  localparam int TXQ_W = TX_W - 14 + 1;  // (tx >>> 14) + 1

  // Column distance j - j_ref of a grid end, -(G - 2) to G - 1
  localparam int COLUMN_W = CHANNEL_W + 2;

  // Total delay in Q.8 and the row it addresses
  localparam int SUM_W = 24;
  localparam int SROW_W = SUM_W - RX_FRAC;

  // Square-root operand (r^2 << 14) + DSQ, upper part added above the DSQ low bits
  localparam int RSQ_W = 2 * ROW_W;
  localparam int RSQ_SHIFT = RXSQ_FRAC - 2;
  localparam int XHI_W = RXSQ_W - RSQ_SHIFT;

  // Aperture count of groups of eight thresholds, summed in pairs and then whole
  localparam int GROUP = 8;
  localparam int GROUPS = (APERTURE + GROUP - 1) / GROUP;
  localparam int PAIRS = (GROUPS + 1) / 2;
  localparam int PART_W = $clog2(GROUP + 1);
  localparam int PAIR_SUM_W = $clog2(2 * GROUP + 1);

  // Outstanding results between the table write and the square root, at most one per
  // request the requesters have room for
  localparam int ENTRIES = 2 ** $clog2(RANGE_PASSES + RANGE_BANDS);
  localparam int ENTRY_W = $clog2(ENTRIES);

  // Rounding of the Q.8 sum to the total delay, then the first and last tap rows
  // n - TAP_LEAD and n + TAP_TRAIL, all in Q.8
  localparam int DELAY_ROUND = 2 ** (RX_FRAC - DELAY_FRAC - 1);
  localparam int TAP_TRAIL = NUM_TAPS - 1 - TAP_LEAD;
  localparam int LOW_ADJUST = DELAY_ROUND - (TAP_LEAD << RX_FRAC);
  localparam int HIGH_ADJUST = DELAY_ROUND + (TAP_TRAIL << RX_FRAC);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SROW_W-1:0] srow_t;
  typedef logic signed [COLUMN_W-1:0] column_t;
  typedef logic [HWIDTH_W-1:0] width_t;

  // Request
  logic               s1_valid_r;
  logic               s1_client_r;
  logic               s1_bank_r;
  logic [ANGLE_W-1:0] s1_angle_r;
  row_t               s1_row_low_r;
  row_t               s1_row_high_r;
  len_t               s1_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_client_r   <= i_req_client;
    s1_bank_r     <= i_req_bank;
    s1_angle_r    <= i_req_angle;
    s1_row_low_r  <= i_req_row_low;
    s1_row_high_r <= i_req_row_high;
    s1_length_r   <= i_req_length;
  end

  // Distances j - j_ref of the grid ends, column 0 and column G - 1. The lower end is
  // column 0 for a rising slope and column G - 1 for a falling one. At half pitch with a
  // negative sine, column G - 1 lies one column past j_ref, so the lowest delay is
  // there, with a transmit term of -|S|.
  logic s1_half;
  logic s1_sine_negative;
  slope_t s1_slope;
  column_t first_scale;
  column_t last_scale;

  assign s1_half = i_cfg[s1_bank_r].pitch == PITCH_HALF;
  assign s1_sine_negative = i_cfg[s1_bank_r].angle[s1_angle_r].sin[TRIG_W-1];
  assign s1_slope = i_slope[s1_bank_r][s1_angle_r];

  always_comb begin
    if (!s1_sine_negative) begin
      first_scale = '0;
      last_scale  = s1_half ? column_t'(GRID_COLUMNS - 1) : column_t'(NUM_CHANNELS - 1);
    end else if (!s1_half) begin
      first_scale = -column_t'(NUM_CHANNELS - 1);
      last_scale  = '0;
    end else begin
      first_scale = -column_t'(2 * (NUM_CHANNELS - 1));
      last_scale  = column_t'(1);
    end
  end

  // Operands, grid ends and aperture thresholds
  logic                 s2_valid_r;
  logic                 s2_client_r;
  logic                 s2_bank_r;
  logic                 s2_half_r;
  row_t                 s2_row_low_r;
  row_t                 s2_row_high_r;
  row_t                 s2_last_r;
  trig_t                s2_cos_r;
  slope_t               s2_slope_r;
  column_t              s2_lead_scale_r;
  column_t              s2_trail_scale_r;
  t0_t                  s2_t0_r;
  logic    [APERTURE:1] s2_inside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_client_r   <= s1_client_r;
    s2_bank_r     <= s1_bank_r;
    s2_half_r     <= s1_half;
    s2_row_low_r  <= s1_row_low_r;
    s2_row_high_r <= s1_row_high_r;
    s2_last_r     <= row_t'(s1_length_r - 1'b1);
    s2_cos_r      <= i_cfg[s1_bank_r].angle[s1_angle_r].cos;
    s2_slope_r    <= s1_slope;
    s2_t0_r       <= i_cfg[s1_bank_r].t0;
    if (s1_slope[SLOPE_W-1]) begin
      s2_lead_scale_r  <= last_scale;
      s2_trail_scale_r <= first_scale;
    end else begin
      s2_lead_scale_r  <= first_scale;
      s2_trail_scale_r <= last_scale;
    end
    for (int d = 1; d <= APERTURE; d++) begin
      s2_inside_r[d] <= i_thr[s1_bank_r][d] <= THR_W'(s1_row_high_r);
    end
  end

  // Products, partial counts and the time-zero terms
  logic                                     s3_valid_r;
  logic                                     s3_client_r;
  logic                                     s3_bank_r;
  logic                                     s3_half_r;
  row_t                                     s3_row_low_r;
  row_t                                     s3_last_r;
  logic signed [     TXP_W-1:0]             s3_tx_low_r;
  logic signed [     TXP_W-1:0]             s3_tx_high_r;
  logic signed [     TXP_W-1:0]             s3_lead_r;
  logic signed [     TXP_W-1:0]             s3_trail_r;
  logic        [     RSQ_W-1:0]             s3_rsq_r;
  logic        [    GROUPS-1:0][PART_W-1:0] s3_part_r;
  sum_t                                     s3_adjust_low_r;
  sum_t                                     s3_adjust_high_r;
  logic        [GROUPS*GROUP:1]             inside_padded;

  always_comb begin
    inside_padded = '0;
    inside_padded[APERTURE:1] = s2_inside_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_client_r      <= s2_client_r;
    s3_bank_r        <= s2_bank_r;
    s3_half_r        <= s2_half_r;
    s3_row_low_r     <= s2_row_low_r;
    s3_last_r        <= s2_last_r;
    s3_tx_low_r      <= TXP_W'($signed({1'b0, s2_row_low_r}) * s2_cos_r);
    s3_tx_high_r     <= TXP_W'($signed({1'b0, s2_row_high_r}) * s2_cos_r);
    s3_lead_r        <= TXP_W'(s2_slope_r * s2_lead_scale_r);
    s3_trail_r       <= TXP_W'(s2_slope_r * s2_trail_scale_r);
    s3_rsq_r         <= s2_row_high_r * s2_row_high_r;
    s3_adjust_low_r  <= sum_t'(LOW_ADJUST) - sum_t'(s2_t0_r);
    s3_adjust_high_r <= sum_t'(HIGH_ADJUST) - sum_t'(s2_t0_r);
    for (int g = 0; g < GROUPS; g++) begin
      s3_part_r[g] <= PART_W'($countones(inside_padded[g*GROUP+1+:GROUP]));
    end
  end

  // Low halves of both transmit sums, pairs of counts, leading base with r / 2
  logic                                      s4_valid_r;
  logic                                      s4_client_r;
  logic                                      s4_bank_r;
  logic                                      s4_half_r;
  row_t                                      s4_last_r;
  logic        [  TX_LO_W:0]                 s4_tx_low_lo_r;
  logic signed [  TX_HI_W:0]                 s4_tx_low_hi_r;
  logic signed [  TX_HI_W:0]                 s4_lead_hi_r;
  logic        [  TX_LO_W:0]                 s4_tx_high_lo_r;
  logic signed [  TX_HI_W:0]                 s4_tx_high_hi_r;
  logic signed [  TX_HI_W:0]                 s4_trail_hi_r;
  logic        [  PAIRS-1:0][PAIR_SUM_W-1:0] s4_pair_r;
  logic        [  RSQ_W-1:0]                 s4_rsq_r;
  sum_t                                      s4_adjust_low_r;
  sum_t                                      s4_adjust_high_r;
  logic        [2*PAIRS-1:0][    PART_W-1:0] part_padded;

  always_comb begin
    part_padded = '0;
    part_padded[GROUPS-1:0] = s3_part_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_client_r      <= s3_client_r;
    s4_bank_r        <= s3_bank_r;
    s4_half_r        <= s3_half_r;
    s4_last_r        <= s3_last_r;
    s4_tx_low_lo_r   <= {1'b0, s3_tx_low_r[TX_LO_W-1:0]} + {1'b0, s3_lead_r[TX_LO_W-1:0]};
    s4_tx_low_hi_r   <= s3_tx_low_r[TXP_W-1:TX_LO_W];
    s4_lead_hi_r     <= s3_lead_r[TXP_W-1:TX_LO_W];
    s4_tx_high_lo_r  <= {1'b0, s3_tx_high_r[TX_LO_W-1:0]} + {1'b0, s3_trail_r[TX_LO_W-1:0]};
    s4_tx_high_hi_r  <= s3_tx_high_r[TXP_W-1:TX_LO_W];
    s4_trail_hi_r    <= s3_trail_r[TXP_W-1:TX_LO_W];
    s4_rsq_r         <= s3_rsq_r;
    s4_adjust_low_r  <= s3_adjust_low_r + (sum_t'(s3_row_low_r) <<< (RX_FRAC - 1));
    s4_adjust_high_r <= s3_adjust_high_r;
    for (int q = 0; q < PAIRS; q++) begin
      s4_pair_r[q] <= PAIR_SUM_W'(part_padded[2*q]) + PAIR_SUM_W'(part_padded[2*q+1]);
    end
  end

  // Transmit sums complete, half-width of the pitch
  logic                      s5_valid_r;
  logic                      s5_client_r;
  logic                      s5_bank_r;
  row_t                      s5_last_r;
  logic signed [   TX_W-1:0] s5_tx_low_r;
  logic signed [   TX_W-1:0] s5_tx_high_r;
  width_t                    s5_width_r;
  logic        [  RSQ_W-1:0] s5_rsq_r;
  sum_t                      s5_adjust_low_r;
  sum_t                      s5_adjust_high_r;
  logic        [TX_HI_W-1:0] tx_low_upper;
  logic        [TX_HI_W-1:0] tx_high_upper;
  width_t                    count;
  width_t                    width;

  assign tx_low_upper = TX_HI_W'(s4_tx_low_hi_r + s4_lead_hi_r
                                 + (TX_HI_W + 1)'(s4_tx_low_lo_r[TX_LO_W]));
  assign tx_high_upper = TX_HI_W'(s4_tx_high_hi_r + s4_trail_hi_r
                                  + (TX_HI_W + 1)'(s4_tx_high_lo_r[TX_LO_W]));

  // V = 2 floor(W / 2) at full pitch, max(W, 1) at half pitch
  always_comb begin
    count = '0;
    for (int q = 0; q < PAIRS; q++) begin
      count = count + width_t'(s4_pair_r[q]);
    end
    if (!s4_half_r) begin
      width = {count[HWIDTH_W-1:1], 1'b0};
    end else if (count == '0) begin
      width = width_t'(1);
    end else begin
      width = count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_client_r      <= s4_client_r;
    s5_bank_r        <= s4_bank_r;
    s5_last_r        <= s4_last_r;
    s5_tx_low_r      <= {tx_low_upper, s4_tx_low_lo_r[TX_LO_W-1:0]};
    s5_tx_high_r     <= {tx_high_upper, s4_tx_high_lo_r[TX_LO_W-1:0]};
    s5_width_r       <= width;
    s5_rsq_r         <= s4_rsq_r;
    s5_adjust_low_r  <= s4_adjust_low_r;
    s5_adjust_high_r <= s4_adjust_high_r;
  end

  // Square table padded to a power of two, so that no half-width can pass its end
  localparam int DSQ_ENTRIES = 1 << HWIDTH_W;

  logic [DSQ_W-1:0] dsq_table[2][DSQ_ENTRIES];

  always_comb begin
    dsq_table = '{default: '0};
    for (int b = 0; b < 2; b++) begin
      for (int d = 0; d <= APERTURE; d++) dsq_table[b][d] = i_dsq[b][d];
    end
  end

  // Both transmit delays rounded, widest offset's table entry
  logic                    s6_valid_r;
  logic                    s6_client_r;
  row_t                    s6_last_r;
  logic signed [TXQ_W-1:0] s6_txq_low_r;
  logic signed [TXQ_W-1:0] s6_txq_high_r;
  logic        [DSQ_W-1:0] s6_dsq_r;
  logic        [RSQ_W-1:0] s6_rsq_r;
  sum_t                    s6_adjust_low_r;
  sum_t                    s6_adjust_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_client_r      <= s5_client_r;
    s6_last_r        <= s5_last_r;
    s6_txq_low_r     <= TXQ_W'(s5_tx_low_r >>> 14) + TXQ_W'(1);
    s6_txq_high_r    <= TXQ_W'(s5_tx_high_r >>> 14) + TXQ_W'(1);
    s6_dsq_r         <= dsq_table[s5_bank_r][s5_width_r];
    s6_rsq_r         <= s5_rsq_r;
    s6_adjust_low_r  <= s5_adjust_low_r;
    s6_adjust_high_r <= s5_adjust_high_r;
  end

  // Square-root operand, leading total, trailing base
  logic                 s7_valid_r;
  logic                 s7_client_r;
  row_t                 s7_last_r;
  logic [    XHI_W-1:0] s7_x_hi_r;
  logic [RSQ_SHIFT-1:0] s7_x_lo_r;
  sum_t                 s7_total_low_r;
  sum_t                 s7_base_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= s6_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s7_client_r    <= s6_client_r;
    s7_last_r      <= s6_last_r;
    s7_x_hi_r      <= XHI_W'({1'b0, s6_rsq_r} + (RSQ_W + 1)'(s6_dsq_r[DSQ_W-1:RSQ_SHIFT]));
    s7_x_lo_r      <= s6_dsq_r[RSQ_SHIFT-1:0];
    s7_total_low_r <= (sum_t'(s6_txq_low_r) >>> 1) + s6_adjust_low_r;
    s7_base_high_r <= (sum_t'(s6_txq_high_r) >>> 1) + s6_adjust_high_r;
  end

  // Receive delay of the widest offset at the last row
  logic rx_valid;
  rx_t  rx;

  cbf_delay_sqrt u_sqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s7_valid_r),
      .i_x    ({s7_x_hi_r, s7_x_lo_r}),
      .o_valid(rx_valid),
      .o_rx   (rx)
  );

  // Trailing base and leading row wait in order for the root
  typedef struct packed {
    logic  client;
    row_t  last;
    srow_t low_row;
    sum_t  base_high;
  } entry_t;

  entry_t [ENTRIES-1:0] entry_r;
  logic   [ENTRY_W-1:0] write_ptr_r;
  logic   [ENTRY_W-1:0] read_ptr_r;
  logic   [  ENTRY_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      held_r      <= '0;
    end else begin
      if (s7_valid_r) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (rx_valid) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      held_r <= held_r + (ENTRY_W + 1)'(s7_valid_r) - (ENTRY_W + 1)'(rx_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s7_valid_r) begin
      entry_r[write_ptr_r] <= '{
          client: s7_client_r,
          last: s7_last_r,
          low_row: srow_t'(s7_total_low_r >>> RX_FRAC),
          base_high: s7_base_high_r
      };
    end
  end

  // Trailing total
  logic  q1_valid_r;
  logic  q1_client_r;
  row_t  q1_last_r;
  srow_t q1_low_row_r;
  sum_t  q1_total_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    q1_client_r     <= entry_r[read_ptr_r].client;
    q1_last_r       <= entry_r[read_ptr_r].last;
    q1_low_row_r    <= entry_r[read_ptr_r].low_row;
    q1_total_high_r <= entry_r[read_ptr_r].base_high + sum_t'({1'b0, rx});
  end

  // Clip to the acquisition
  srow_t low_row;
  srow_t high_row;
  srow_t last_row;
  logic  low_before;
  logic  low_after;
  logic  high_before;
  logic  high_after;

  assign low_row = q1_low_row_r;
  assign high_row = srow_t'(q1_total_high_r >>> RX_FRAC);
  assign last_row = srow_t'({1'b0, q1_last_r});
  assign low_before = low_row < 0;
  assign low_after = low_row > last_row;
  assign high_before = high_row < 0;
  assign high_after = high_row > last_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid <= 1'b0;
    end else begin
      o_res_valid <= q1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_res_client <= q1_client_r;
    o_res_empty  <= low_after || high_before;
    if (low_before) begin
      o_res_low <= '0;
    end else if (low_after) begin
      o_res_low <= q1_last_r;
    end else begin
      o_res_low <= row_t'(low_row);
    end
    if (high_before) begin
      o_res_high <= '0;
    end else if (high_after) begin
      o_res_high <= q1_last_r;
    end else begin
      o_res_high <= row_t'(high_row);
    end
  end

  // r^2 and the high part of DSQ meet in one add of at most STAGE_ADD_W bits
  if (RSQ_W > STAGE_ADD_W || DSQ_W - RSQ_SHIFT > RSQ_W || RSQ_W + 1 > XHI_W) begin : g_bad_operand
    $error("cbf_sched_range: the square root operand takes more than one STAGE_ADD_W add");
  end

  // Assertions

  // Requests name a nonempty acquisition and rows in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_req_valid |-> (i_req_length != '0 && i_req_row_low <= i_req_row_high));

  // Results wait in the table for at most ENTRIES roots
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= (ENTRY_W + 1)'(ENTRIES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_valid |-> held_r != '0);

  // The trailing delay never falls below the leading one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   q1_valid_r |-> high_row >= low_row + srow_t'(NUM_TAPS - 1));

endmodule
