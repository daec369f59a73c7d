// Interpolation array: one slice per channel, each forming NUM_DEPTHS apodized,
// interpolated samples per beat. We add the receive delay of every ring position to
// the base of both columns of the pair once, right after the input registers, so each
// slice only picks its column, and slices e and e + APERTURE share the adds and the
// weight delay line.
// The array has a fixed latency of INTERP_LATENCY cycles and never stalls.

module cbf_interp_array
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beat from the delay generator
    input logic                                        i_valid,
    input beat_ctx_t                                   i_ctx,
    input base_t      [NUM_DEPTHS-1:0][           1:0] i_base,
    input dly_entry_t [  APERTURE-1:0][NUM_DEPTHS-1:0] i_ring,

    // Coefficient sets of both epochs and the set of each bank
    input coef_table_t [1:0] i_coef_set,
    input logic        [1:0] i_bank_set,

    // Channel buffer reads
    output logic                                       o_rd_valid,
    output block_t  [NUM_CHANNELS-1:0]                 o_rd_block,
    input  sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] i_rd_data,

    // Contributions
    output logic                                           o_valid,
    output beat_ctx_t                                      o_ctx,
    output contrib_t  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] o_contrib,
    output col_sel_e  [NUM_CHANNELS-1:0]                   o_sel,
    output logic                                           o_read_done
);

  // Stage of each step, counted in cycles after i_valid. From the window the slice
  // takes one stage for the taps and coefficients, one for the partial products,
  // one per level of the tap tree and one to join its halves, and two for the weight.
  localparam int INPUT_STAGE = 1;
  localparam int DELAY_STAGE = 2;
  localparam int RD_STAGE = 3;
  localparam int WINDOW_STAGE = RD_STAGE + CHBUF_RD_LAT;
  localparam int PRODUCT_STAGE = WINDOW_STAGE + 1;
  localparam int WEIGHT_STAGE = PRODUCT_STAGE + 2 + $clog2(NUM_TAPS);
  localparam int OUT_STAGE = WEIGHT_STAGE + 2;

  localparam int TSUM_W = BASE_W + 1;
  localparam int TSUM_SHIFT = RX_FRAC - DELAY_FRAC;

  if (OUT_STAGE != INTERP_LATENCY) begin : g_latency_check
    $error("the slices take %0d cycles, the package says %0d", OUT_STAGE, INTERP_LATENCY);
  end

  typedef logic signed [TSUM_W-1:0] tsum_t;

  function automatic col_sel_e column_of(int channel, pair_t pair);
    int offset;
    offset = channel - int'(pair);
    if ((offset >= -HALF_APERTURE) && (offset < HALF_APERTURE)) begin
      return COL_LOW;
    end
    if ((offset - NUM_PAIRS >= -HALF_APERTURE) && (offset - NUM_PAIRS < HALF_APERTURE)) begin
      return COL_HIGH;
    end
    return COL_IDLE;
  endfunction

  // Beat valid and context
  logic      [OUT_STAGE:1] valid_r;
  beat_ctx_t [OUT_STAGE:1] ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[OUT_STAGE-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= {ctx_r[OUT_STAGE-1:1], i_ctx};
  end

  // Delays of the beat
  //
  // The base and the receive delays are registered before they are added. Each base
  // drives the adds of every ring position, and taken straight from the ports the
  // fan-out and the add did not fit one cycle.
  base_t [NUM_DEPTHS-1:0][1:0] base_r;
  rx_t [APERTURE-1:0][NUM_DEPTHS-1:0] rx_r;

  always_ff @(posedge i_clk) begin
    base_r <= i_base;
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        rx_r[ring][depth] <= i_ring[ring][depth].rx;
      end
    end
  end

  // Total delay of each ring position for both columns, and the band's window
  // limits seen from the first tap
  tsum_t  [APERTURE-1:0][NUM_DEPTHS-1:0][1:0] tsum;
  delay_t [APERTURE-1:0][NUM_DEPTHS-1:0][1:0] t64_r;
  pos_t                                       pos_lead_r;
  len_t                                       length_lead_r;

  always_comb begin
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        for (int column = 0; column < 2; column++) begin
          tsum[ring][depth][column] = tsum_t'(base_r[depth][column])
                                      + tsum_t'({1'b0, rx_r[ring][depth]});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        for (int column = 0; column < 2; column++) begin
          t64_r[ring][depth][column] <= delay_t'(tsum[ring][depth][column] >>> TSUM_SHIFT);
        end
      end
    end
    pos_lead_r    <= ctx_r[INPUT_STAGE].band.pos_off - pos_t'(TAP_LEAD);
    length_lead_r <= ctx_r[INPUT_STAGE].band.length + len_t'(TAP_LEAD);
  end

  // Weights wait for the filtered samples, and the slices take them a cycle ahead
  apod_t [WEIGHT_STAGE-1:INPUT_STAGE][APERTURE-1:0][NUM_DEPTHS-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        weight_r[INPUT_STAGE][ring][depth] <= i_ring[ring][depth].weight;
      end
    end
    for (int stage = INPUT_STAGE + 1; stage < WEIGHT_STAGE; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
    end
  end

  // Coefficients of the beat's bank
  //
  // This is the only register of the table on its way from the register file, so
  // the broadcast to the slices starts from a flop. A bank's set stays put while
  // any of its bands is in flight.
  coef_table_t coef_r;

  always_ff @(posedge i_clk) begin
    coef_r <= i_coef_set[i_bank_set[ctx_r[WINDOW_STAGE-1].band.bank]];
  end

  // Column of each slice, registered for the delay stage and the output, and a
  // cycle ahead of the weight stage
  col_sel_e [NUM_CHANNELS-1:0] delay_sel;
  logic     [NUM_CHANNELS-1:0] weight_active;
  col_sel_e [NUM_CHANNELS-1:0] out_sel;
  col_sel_e [NUM_CHANNELS-1:0] delay_sel_r;
  col_sel_e [NUM_CHANNELS-1:0] sel_r;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      delay_sel[channel]     = column_of(channel, ctx_r[INPUT_STAGE].pair);
      weight_active[channel] = column_of(channel, ctx_r[WEIGHT_STAGE-1].pair) != COL_IDLE;
      out_sel[channel]       = column_of(channel, ctx_r[OUT_STAGE-1].pair);
    end
  end

  always_ff @(posedge i_clk) begin
    delay_sel_r <= delay_sel;
    sel_r       <= out_sel;
  end

  // Slices
  contrib_t [NUM_CHANNELS-1:0][NUM_DEPTHS-1:0] contrib;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_slice
    cbf_interp_slice u_slice (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (valid_r[DELAY_STAGE]),
        .i_sel        (delay_sel_r[channel]),
        .i_t64        (t64_r[channel%APERTURE]),
        .i_pos_lead   (pos_lead_r),
        .i_length_lead(length_lead_r),
        .o_rd_block   (o_rd_block[channel]),
        .i_rd_data    (i_rd_data[channel]),
        .i_coef       (coef_r),
        .i_weight     (weight_r[WEIGHT_STAGE-1][channel%APERTURE]),
        .i_active     (weight_active[channel]),
        .o_contrib    (contrib[channel])
    );
  end

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        o_contrib[depth][channel] = contrib[channel][depth];
      end
    end
  end

  // Read done in the cycle after a band's last read
  logic read_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_r <= 1'b0;
    end else begin
      read_done_r <= valid_r[RD_STAGE] && ctx_r[RD_STAGE].final_cycle;
    end
  end

  assign o_rd_valid  = valid_r[RD_STAGE];
  assign o_read_done = read_done_r;
  assign o_valid     = valid_r[OUT_STAGE];
  assign o_ctx       = ctx_r[OUT_STAGE];
  assign o_sel       = sel_r;

  // Assertions
  logic  t64_fits;
  tsum_t t64_top;

  always_comb begin
    t64_fits = 1'b1;
    t64_top  = '0;
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        for (int column = 0; column < 2; column++) begin
          t64_top = tsum[ring][depth][column] >>> (TSUM_SHIFT + DELAY_W - 1);
          if ((t64_top != '0) && (t64_top != '1)) begin
            t64_fits = 1'b0;
          end
        end
      end
    end
  end

  delay_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[INPUT_STAGE] |-> t64_fits)
  else $error("total delay outside %0d bits", DELAY_W);

  valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown beat valid");

  band_starts_at_pair_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> (i_ctx.first == (i_ctx.pair == '0))
                               && (i_ctx.final_cycle == (i_ctx.pair == pair_t'(NUM_PAIRS - 1))))
  else $error("pair %0d with first %0b and final %0b", i_ctx.pair, i_ctx.first, i_ctx.final_cycle);

  // The table sampled for a beat is the set its bank held when the beat came in
  coef_table_t entry_coef;

  assign entry_coef = i_coef_set[i_bank_set[i_ctx.band.bank]];

  coef_of_beat_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[WINDOW_STAGE] |-> coef_r == $past(
      entry_coef, WINDOW_STAGE
  ))
  else $error("coefficients of bank %0d changed under a beat", ctx_r[WINDOW_STAGE].band.bank);

  band_never_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && !i_ctx.final_cycle) |=> i_valid
                                                       && (i_ctx.pair == ctx_r[INPUT_STAGE].pair + 1'b1))
  else $error("band broken after pair %0d", ctx_r[INPUT_STAGE].pair);

endmodule
