// Interpolation array: one slice per channel, each forming NUM_DEPTHS apodized,
// interpolated samples per beat. The beat is registered once at the root and every
// field the slices use is then copied once per group of GROUP_CHANNELS slices, so
// past the copies no flop drives loads in two groups. Each group adds the receive
// delays of its own ring positions to the base of both columns, and each slice only
// picks its column, which the pair and the band's half (odd) decode.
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
    output logic                                         o_valid,
    output beat_ctx_t                                    o_ctx,
    output contrib_t  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] o_contrib,
    output col_sel_e  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] o_sel,
    output logic                                         o_read_done
);

  // Stage of each step, counted in cycles after i_valid. From the window register
  // the slice takes one stage for the taps and coefficients, one for the partial
  // products, one per level of the tap tree and one to join its halves, and two for
  // the weight.
  localparam int INPUT_STAGE = 1;
  localparam int COPY_STAGE = 2;
  localparam int DELAY_STAGE = 3;  // registered in the slices
  localparam int RD_STAGE = 4;
  localparam int DATA_STAGE = RD_STAGE + CHBUF_RD_LAT;  // window at the buffers' port
  localparam int WINDOW_STAGE = DATA_STAGE + 1;  // registered in the slices
  localparam int PRODUCT_STAGE = WINDOW_STAGE + 1;
  localparam int WEIGHT_STAGE = PRODUCT_STAGE + 2 + $clog2(NUM_TAPS + 1);  // taps and rounding leaf
  localparam int OUT_STAGE = WEIGHT_STAGE + 2;

  // Later copies, each taken in the last stage before its slices need it
  localparam int COEF_COPY_STAGE = WINDOW_STAGE;
  localparam int WEIGHT_COPY_STAGE = WEIGHT_STAGE - 1;

  localparam int TSUM_W = BASE_W + 1;
  localparam int TSUM_SHIFT = RX_FRAC - DELAY_FRAC;

  if (OUT_STAGE != INTERP_LATENCY) begin : g_latency_check
    $error("the slices take %0d cycles, the package says %0d", OUT_STAGE, INTERP_LATENCY);
  end

  // A group must not straddle the two halves, so that its channels read ring
  // positions in order
  if ((APERTURE % GROUP_CHANNELS) != 0) begin : g_tiling_check
    $error("groups of %0d channels do not tile a half of %0d", GROUP_CHANNELS, APERTURE);
  end

  typedef logic signed [TSUM_W-1:0] tsum_t;

  // Column decode
  //
  // The second half of a half-pitch band forms the columns half a pitch to the
  // right, so its aperture is -HALF_APERTURE + 1 to HALF_APERTURE elements, one
  // place up. The two columns of a pair stay NUM_PAIRS apart, so the windows never
  // overlap.
  function automatic col_sel_e column_of(int channel, pair_t pair, logic odd);
    int offset;
    int first;
    offset = channel - int'(pair);
    first  = int'(odd) - HALF_APERTURE;
    if ((offset >= first) && (offset < first + APERTURE)) begin
      return COL_LOW;
    end
    if ((offset - NUM_PAIRS >= first) && (offset - NUM_PAIRS < first + APERTURE)) begin
      return COL_HIGH;
    end
    return COL_IDLE;
  endfunction

  // Fan-out
  //
  // A root flop drives one copy per group and its own next stage, at most
  // NUM_GROUPS + 1 loads. The receive delay and the weight of ring position e go to
  // two groups only, those of channels e and e + APERTURE. Inside a group a base bit
  // drives GROUP_CHANNELS adders, a coefficient bit NUM_DEPTHS pick gates in each of
  // the GROUP_CHANNELS slices, and a pair or odd bit the column decode of those
  // slices. The column tags leave in one register per depth, so that a tag bit
  // masks the leaves of one depth's trees in the summing network.
  // The widest net is the bank bit that selects the coefficient set at the root,
  // one mux per table bit (COEF_SETS * NUM_TAPS * COEF_W). None of these counts
  // depends on NUM_CHANNELS.

  // Beat valid and context at the root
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

  // Delays and weights at the root
  rx_t   [APERTURE-1:0][NUM_DEPTHS-1:0] in_rx;
  apod_t [APERTURE-1:0][NUM_DEPTHS-1:0] in_weight;

  always_comb begin
    for (int ring = 0; ring < APERTURE; ring++) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        in_rx[ring][depth]     = i_ring[ring][depth].rx;
        in_weight[ring][depth] = i_ring[ring][depth].weight;
      end
    end
  end

  base_t [                 NUM_DEPTHS-1:0][           1:0]                 base_r;
  rx_t   [                   APERTURE-1:0][NUM_DEPTHS-1:0]                 rx_r;
  apod_t [WEIGHT_COPY_STAGE-1:INPUT_STAGE][  APERTURE-1:0][NUM_DEPTHS-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    base_r                <= i_base;
    rx_r                  <= in_rx;
    weight_r[INPUT_STAGE] <= in_weight;
    for (int stage = INPUT_STAGE + 1; stage < WEIGHT_COPY_STAGE; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
    end
  end

  // Coefficients of the beat's bank
  //
  // The set is picked at the root, so each group copy carries one table. A bank's
  // set stays put while any of its bands is in flight.
  coef_table_t coef_r;

  always_ff @(posedge i_clk) begin
    coef_r <= i_coef_set[i_bank_set[ctx_r[COEF_COPY_STAGE-2].band.bank]];
  end

  // Groups of slices
  contrib_t [NUM_CHANNELS-1:0][  NUM_DEPTHS-1:0] contrib;
  col_sel_e [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] sel;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int FIRST = group * GROUP_CHANNELS;
    localparam int RING = FIRST % APERTURE;

    // Copies of the beat. Every copy is kept, because synthesis would otherwise
    // merge the equal registers of all groups back into one.
    (* keep *)logic                                       valid_copy_r;
    logic                                       valid_delay_r;
    (* keep *)pair_t                                      pair_copy_r;
    (* keep *)logic                                       odd_copy_r;
    (* keep *)pos_t                                       pos_off_copy_r;
    (* keep *)len_t                                       length_copy_r;
    (* keep *)base_t [    NUM_DEPTHS-1:0][           1:0] base_copy_r;
    (* keep *)rx_t   [GROUP_CHANNELS-1:0][NUM_DEPTHS-1:0] rx_copy_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_copy_r  <= 1'b0;
        valid_delay_r <= 1'b0;
      end else begin
        valid_copy_r  <= valid_r[INPUT_STAGE];
        valid_delay_r <= valid_copy_r;
      end
    end

    always_ff @(posedge i_clk) begin
      pair_copy_r    <= ctx_r[INPUT_STAGE].pair;
      odd_copy_r     <= ctx_r[INPUT_STAGE].band.odd;
      pos_off_copy_r <= ctx_r[INPUT_STAGE].band.pos_off;
      length_copy_r  <= ctx_r[INPUT_STAGE].band.length;
      base_copy_r    <= base_r;
      rx_copy_r      <= rx_r[RING+:GROUP_CHANNELS];
    end

    // Total delay of each ring position for both columns, the column of each
    // slice and the band's window limits seen from the first tap. The slices
    // register the delays and the column themselves, a cycle ahead of the limits.
    tsum_t    [GROUP_CHANNELS-1:0][NUM_DEPTHS-1:0][1:0] tsum;
    delay_t   [GROUP_CHANNELS-1:0][NUM_DEPTHS-1:0][1:0] t64;
    col_sel_e [GROUP_CHANNELS-1:0]                      copy_sel;
    pos_t                                               pos_lead_r;
    len_t                                               length_lead_r;

    always_comb begin
      for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
        copy_sel[slice] = column_of(FIRST + slice, pair_copy_r, odd_copy_r);
        for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
          for (int column = 0; column < 2; column++) begin
            tsum[slice][depth][column] = tsum_t'(base_copy_r[depth][column])
                                         + tsum_t'({1'b0, rx_copy_r[slice][depth]});
            t64[slice][depth][column] = delay_t'(tsum[slice][depth][column] >>> TSUM_SHIFT);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      pos_lead_r    <= pos_off_copy_r - pos_t'(TAP_LEAD);
      length_lead_r <= length_copy_r + len_t'(TAP_LEAD);
    end

    // Coefficients
    (* keep *) coef_table_t coef_copy_r;

    always_ff @(posedge i_clk) begin
      coef_copy_r <= coef_r;
    end

    // Weights, and the pair and half for the weight stage and the output select.
    // The slices take the weight and the column flag a cycle ahead of the filtered
    // samples.
    (* keep *)apod_t [           GROUP_CHANNELS-1:0][NUM_DEPTHS-1:0] weight_copy_r;
    (* keep *)pair_t [OUT_STAGE-1:WEIGHT_COPY_STAGE]                 late_pair_r;
    (* keep *)logic  [OUT_STAGE-1:WEIGHT_COPY_STAGE]                 late_odd_r;
    logic  [           GROUP_CHANNELS-1:0]                 weight_active;

    always_ff @(posedge i_clk) begin
      weight_copy_r                  <= weight_r[WEIGHT_COPY_STAGE-1][RING+:GROUP_CHANNELS];
      late_pair_r[WEIGHT_COPY_STAGE] <= ctx_r[WEIGHT_COPY_STAGE-1].pair;
      late_odd_r[WEIGHT_COPY_STAGE]  <= ctx_r[WEIGHT_COPY_STAGE-1].band.odd;
      for (int stage = WEIGHT_COPY_STAGE + 1; stage < OUT_STAGE; stage++) begin
        late_pair_r[stage] <= late_pair_r[stage-1];
        late_odd_r[stage]  <= late_odd_r[stage-1];
      end
    end

    always_comb begin
      for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
        weight_active[slice] = column_of(FIRST + slice, late_pair_r[WEIGHT_COPY_STAGE],
                                         late_odd_r[WEIGHT_COPY_STAGE]) != COL_IDLE;
      end
    end

    // Column tags, one copy per depth, so that a tag flop masks the leaves of one
    // depth's trees in the summing network rather than those of every depth
    (* keep *) col_sel_e [NUM_DEPTHS-1:0][GROUP_CHANNELS-1:0] sel_copy_r;

    always_ff @(posedge i_clk) begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
          sel_copy_r[depth][slice] <=
              column_of(FIRST + slice, late_pair_r[OUT_STAGE-1], late_odd_r[OUT_STAGE-1]);
        end
      end
    end

    always_comb begin
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        sel[depth][FIRST+:GROUP_CHANNELS] = sel_copy_r[depth];
      end
    end

    // Slices
    for (genvar slice = 0; slice < GROUP_CHANNELS; slice++) begin : g_slice
      cbf_interp_slice u_slice (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_valid      (valid_delay_r),
          .i_sel        (copy_sel[slice]),
          .i_t64        (t64[slice]),
          .i_pos_lead   (pos_lead_r),
          .i_length_lead(length_lead_r),
          .o_rd_block   (o_rd_block[FIRST+slice]),
          .i_rd_data    (i_rd_data[FIRST+slice]),
          .i_coef       (coef_copy_r),
          .i_weight     (weight_copy_r[slice]),
          .i_active     (weight_active[slice]),
          .o_contrib    (contrib[FIRST+slice])
      );
    end
  end

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        o_contrib[depth][channel] = contrib[channel][depth];
      end
    end
  end

  // Read done when a band's last window comes back from the buffers
  //
  // It is taken from the returning data rather than from the request, so that the
  // scheduler never frees a row that a read in flight still has to fetch, whatever
  // CHBUF_RD_LAT is. The window register in the slices only holds data already read.
  logic read_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_r <= 1'b0;
    end else begin
      read_done_r <= valid_r[DATA_STAGE-1] && ctx_r[DATA_STAGE-1].final_cycle;
    end
  end

  assign o_rd_valid  = valid_r[RD_STAGE];
  assign o_read_done = read_done_r;
  assign o_valid     = valid_r[OUT_STAGE];
  assign o_ctx       = ctx_r[OUT_STAGE];
  assign o_sel       = sel;

  // Assertions
  valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("unknown beat valid");

  band_starts_at_pair_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> (i_ctx.first == (i_ctx.pair == '0))
                               && (i_ctx.final_cycle == (i_ctx.pair == pair_t'(NUM_PAIRS - 1))))
  else $error("pair %0d with first %0b and final %0b", i_ctx.pair, i_ctx.first, i_ctx.final_cycle);

  odd_only_at_half_pitch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> !i_ctx.band.odd || (i_ctx.band.pitch == PITCH_HALF))
  else $error("second half-band of a full-pitch band");

  band_never_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && !i_ctx.final_cycle) |=> i_valid
                                                       && (i_ctx.pair == ctx_r[INPUT_STAGE].pair + 1'b1))
  else $error("band broken after pair %0d", ctx_r[INPUT_STAGE].pair);

  // The table sampled for a beat is the set its bank held when the beat came in
  coef_table_t entry_coef;

  assign entry_coef = i_coef_set[i_bank_set[i_ctx.band.bank]];

  // Every group copy is its source delayed by the copy's stage
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_copy_check
    localparam int FIRST = group * GROUP_CHANNELS;
    localparam int RING = FIRST % APERTURE;

    logic  t64_fits;
    tsum_t t64_top;

    always_comb begin
      t64_fits = 1'b1;
      t64_top  = '0;
      for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
        for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
          for (int column = 0; column < 2; column++) begin
            t64_top = g_group[group].tsum[slice][depth][column] >>> (TSUM_SHIFT + DELAY_W - 1);
            if ((t64_top != '0) && (t64_top != '1)) begin
              t64_fits = 1'b0;
            end
          end
        end
      end
    end

    delay_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_group[group].valid_copy_r |-> t64_fits)
    else $error("group %0d total delay outside %0d bits", group, DELAY_W);

    valid_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (g_group[group].valid_copy_r == valid_r[COPY_STAGE])
                     && (g_group[group].valid_delay_r == valid_r[DELAY_STAGE]))
    else $error("group %0d beat valid apart from the root's", group);

    beat_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_group[group].valid_copy_r |->
                         (g_group[group].base_copy_r == $past(
        i_base, COPY_STAGE
    )) && (g_group[group].rx_copy_r == $past(
        in_rx[RING+:GROUP_CHANNELS], COPY_STAGE
    )) && (g_group[group].pair_copy_r == $past(
        i_ctx.pair, COPY_STAGE
    )) && (g_group[group].odd_copy_r == $past(
        i_ctx.band.odd, COPY_STAGE
    )) && (g_group[group].pos_off_copy_r == $past(
        i_ctx.band.pos_off, COPY_STAGE
    )) && (g_group[group].length_copy_r == $past(
        i_ctx.band.length, COPY_STAGE
    )))
    else $error("group %0d copy of the beat is not the beat of %0d cycles ago", group, COPY_STAGE);

    coef_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[COEF_COPY_STAGE] |->
                         g_group[group].coef_copy_r == $past(
        entry_coef, COEF_COPY_STAGE
    ))
    else
      $error(
          "group %0d coefficients of bank %0d changed under a beat",
          group,
          ctx_r[COEF_COPY_STAGE].band.bank
      );

    weight_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[WEIGHT_COPY_STAGE] |->
                         g_group[group].weight_copy_r
                         == $past(
        weight_r[WEIGHT_COPY_STAGE-1][RING+:GROUP_CHANNELS]
    ))
    else $error("group %0d weights are not the root's of a cycle ago", group);

    weight_pair_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[WEIGHT_COPY_STAGE] |->
                         (g_group[group].late_pair_r[WEIGHT_COPY_STAGE] == ctx_r[WEIGHT_COPY_STAGE].pair)
                         && (g_group[group].late_odd_r[WEIGHT_COPY_STAGE]
                             == ctx_r[WEIGHT_COPY_STAGE].band.odd))
    else $error("group %0d weight stage pair apart from the root's", group);

    // The column that each slice registers is that of the root's pair
    for (genvar slice = 0; slice < GROUP_CHANNELS; slice++) begin : g_sel_check
      column_at_delays :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       valid_r[DELAY_STAGE] |->
                           g_group[group].g_slice[slice].u_slice.sel_r
                           == column_of(
          FIRST + slice, ctx_r[DELAY_STAGE].pair, ctx_r[DELAY_STAGE].band.odd
      ))
      else $error("group %0d slice %0d column apart from the root's pair", group, slice);
    end

    out_pair_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[OUT_STAGE-1] |->
                         (g_group[group].late_pair_r[OUT_STAGE-1] == ctx_r[OUT_STAGE-1].pair)
                         && (g_group[group].late_odd_r[OUT_STAGE-1] == ctx_r[OUT_STAGE-1].band.odd))
    else $error("group %0d output pair apart from the root's", group);

    // Every depth's tags are those of the root's beat
    logic tags_copied;

    always_comb begin
      tags_copied = 1'b1;
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
          if (g_group[group].sel_copy_r[depth][slice] != column_of(
                  FIRST + slice, ctx_r[OUT_STAGE].pair, ctx_r[OUT_STAGE].band.odd
              )) begin
            tags_copied = 1'b0;
          end
        end
      end
    end

    out_tags_copied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[OUT_STAGE] |-> tags_copied)
    else $error("group %0d column tags apart from the root's pair", group);
  end

  // Taps inside the band's rows
  //
  // Every tap of a serving slice with a nonzero weight that lies inside the
  // acquisition must lie in the rows the band's pass fetched, as the scheduler gave
  // them with the band. The check is made on the total delays as the groups form
  // them, for both halves of a half-pitch band.
`ifndef SYNTHESIS
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_tap_check
    localparam int FIRST = group * GROUP_CHANNELS;
    localparam int RING = FIRST % APERTURE;

    row_t need_low;
    row_t need_high;
    logic need_empty;
    len_t length;
    logic taps_fetched;
    int   stray_channel;
    int   stray_depth;
    int   stray_low;
    int   stray_high;

    assign need_low   = ctx_r[COPY_STAGE].band.need_low;
    assign need_high  = ctx_r[COPY_STAGE].band.need_high;
    assign need_empty = ctx_r[COPY_STAGE].band.need_empty;
    assign length     = ctx_r[COPY_STAGE].band.length;

    always_comb begin
      taps_fetched  = 1'b1;
      stray_channel = -1;
      stray_depth   = -1;
      stray_low     = 0;
      stray_high    = 0;
      for (int slice = 0; slice < GROUP_CHANNELS; slice++) begin
        for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
          col_sel_e column;
          int row;
          int low;
          int high;
          column = g_group[group].copy_sel[slice];
          if ((column == COL_IDLE) || (weight_r[COPY_STAGE][RING+slice][depth] == '0)) continue;
          row  = int'(g_group[group].t64[slice][depth][column==COL_HIGH]) >>> DELAY_FRAC;
          low  = row - TAP_LEAD;
          high = low + NUM_TAPS - 1;
          if (low < 0) low = 0;
          if (high > int'(length) - 1) high = int'(length) - 1;
          if (low > high) continue;
          if (need_empty || (low < int'(need_low)) || (high > int'(need_high))) begin
            taps_fetched  = 1'b0;
            stray_channel = FIRST + slice;
            stray_depth   = depth;
            stray_low     = low;
            stray_high    = high;
          end
        end
      end
    end

    taps_in_band_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_group[group].valid_copy_r |-> taps_fetched)
    else
      $error(
          "channel %0d depth %0d at pair %0d, half %0d reads rows %0d to %0d, the band fetched %0d to %0d%s",
          stray_channel,
          stray_depth,
          ctx_r[COPY_STAGE].pair,
          ctx_r[COPY_STAGE].band.odd,
          stray_low,
          stray_high,
          need_low,
          need_high,
          need_empty ? " (none)" : ""
      );
  end
`endif

endmodule
