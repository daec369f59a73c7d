// Interpolation slice of one channel. It keeps the delays of its own column, asks
// the channel buffer for the window that starts at the depth-0 row n - 2, and while
// the read is in flight it carries each depth's rise over that row and its phase.
// The window is registered as it arrives, because the buffers drive it through
// their bank order mux. Every depth then picks its six taps and its coefficients (phases above 32 take
// the stored set 64 - p in reverse order), multiplies each in two halves and sums
// the products in a tree before the weight is applied, also in two halves. Every
// rounding rides as a carry, a tree leaf or a constant of the following add, so no
// stage adds after a multiply.

module cbf_interp_slice
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Column select and delays of both columns, registered here, and the valid of
    // the registered cycle
    input logic                           i_valid,
    input col_sel_e                       i_sel,
    input delay_t   [NUM_DEPTHS-1:0][1:0] i_t64,
    input pos_t                           i_pos_lead,
    input len_t                           i_length_lead,

    // Window read, CHBUF_RD_LAT cycles from block to data, taken into registers
    output block_t                   o_rd_block,
    input  sample_t [BUF_WINDOW-1:0] i_rd_data,

    // Coefficients, with the window data
    input coef_table_t i_coef,

    // Weighting, a cycle ahead of the filtered samples
    input  apod_t    [NUM_DEPTHS-1:0] i_weight,
    input  logic                      i_active,
    output contrib_t [NUM_DEPTHS-1:0] o_contrib
);

  // The taps of every depth lie within SPAN positions of the depth-0 first tap,
  // because the delay rises by at most one sample per row and never falls.
  localparam int SPAN = NUM_DEPTHS + NUM_TAPS;
  localparam int OFF_W = $clog2(BUF_BLOCK);
  localparam int COUNT_W = $clog2(SPAN + 1);
  localparam int RISE_W = $clog2(NUM_DEPTHS + 1);
  localparam int ROW_CMP_W = TAPROW_W + 2;
  localparam int HIGH_W = SAMPLE_W + COEF_W - PROD_SHIFT;
  localparam int LOW_W = SAMPLE_W;
  localparam int LOW_PRODUCT_W = SAMPLE_W + PROD_SHIFT + 1;
  localparam int WEIGHT_SPLIT = 5;
  localparam int WEIGHT_TOP_W = APOD_W - WEIGHT_SPLIT;
  localparam int WEIGHT_HIGH_W = INTERP_W + WEIGHT_TOP_W;
  localparam int ROW_SPLIT = (INTERP_W + 1) / 2;
  localparam int WEIGHT_LOW_W = INTERP_W;
  localparam int WEIGHT_PRODUCT_W = INTERP_W + WEIGHT_SPLIT + 1;
  localparam int WEIGHT_SHIFT = APOD_SHIFT - WEIGHT_SPLIT;
  localparam int WEIGHT_ROUND = 1 << (WEIGHT_SHIFT - 1);
  localparam int WEIGHT_SUM_W = CONTRIB_W + WEIGHT_SHIFT;
  localparam int SUM_ROUND = 1 << (FSUM_SHIFT - 1);
  localparam int HIGH_LEAVES = NUM_TAPS + 1;
  localparam int LEVELS = $clog2(HIGH_LEAVES);
  localparam int WINDOW_LAT = CHBUF_RD_LAT + 1;  // buffer read and window register

  if (BUF_BLOCK - 1 + SPAN > BUF_WINDOW) begin : g_span_check
    $error("a window of %0d positions cannot hold a span of %0d", BUF_WINDOW, SPAN);
  end

  if ((COEF_W <= PROD_SHIFT) || (APOD_W <= WEIGHT_SPLIT) || (APOD_SHIFT <= WEIGHT_SPLIT)) begin : g_split_check
    $error("a coefficient or weight split leaves no high half or no rounding");
  end

  if (WEIGHT_SUM_W > STAGE_ADD_W) begin : g_weight_add_check
    $error("the weight halves meet in a %0d-bit add", WEIGHT_SUM_W);
  end

  if (HIGH_W + LEVELS > FSUM_W) begin : g_tree_check
    $error("a tree of %0d taps outgrows the %0d-bit tap sum", NUM_TAPS, FSUM_W);
  end

  if (CHBUF_RD_LAT < 1) begin : g_read_check
    $error("the window limits are clamped during the buffer read, which takes no cycle");
  end

  typedef logic signed [TAPROW_W-1:0] tap_row_t;
  typedef logic signed [ROW_CMP_W-1:0] row_cmp_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RISE_W-1:0] rise_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [FSUM_W-1:0] filter_sum_t;
  typedef logic [WEIGHT_TOP_W-1:0] weight_top_t;
  typedef logic signed [WEIGHT_HIGH_W-1:0] weight_high_t;
  typedef logic signed [WEIGHT_LOW_W-1:0] weight_low_t;
  typedef logic signed [WEIGHT_PRODUCT_W-1:0] weight_product_t;
  typedef logic signed [WEIGHT_SUM_W-1:0] weight_sum_t;

  // Window layout, carried over the buffer read
  typedef struct packed {
    logic [OFF_W-1:0]        win_off;
    count_t                  lead;     // positions before row 0
    count_t                  room;     // positions before row L
    rise_t [NUM_DEPTHS-1:0]  rise;
    phase_t [NUM_DEPTHS-1:0] phase;
  } window_ctrl_t;

  // The same in the cycle of the request, before the limits are clamped
  typedef struct packed {
    logic [OFF_W-1:0]        win_off;
    row_cmp_t                lead;
    row_cmp_t                room;
    rise_t [NUM_DEPTHS-1:0]  rise;
    phase_t [NUM_DEPTHS-1:0] phase;
  } request_ctrl_t;

  function automatic count_t clamp_count(row_cmp_t value);
    if (value <= 0) return '0;
    if (value >= row_cmp_t'(SPAN)) return count_t'(SPAN);
    return count_t'(value);
  endfunction

  // Column select and delays
  //
  // Both are registered at the port, so the array's delay add and column decode end
  // at flops here. The window arithmetic behind them takes most of the cycle, and
  // with the delays registered in the array the slice, built once, needed them
  // earlier than the array could deliver.
  col_sel_e                       sel_r;
  delay_t   [NUM_DEPTHS-1:0][1:0] t64_r;

  always_ff @(posedge i_clk) begin
    sel_r <= i_sel;
    t64_r <= i_t64;
  end

  // Own column, window start and the rows of the depths
  delay_t        [NUM_DEPTHS-1:0] delay;
  tap_row_t      [NUM_DEPTHS-1:0] row;
  row_cmp_t      [NUM_DEPTHS-1:0] rise_full;
  pos_t                           first_pos;
  request_ctrl_t                  request_nxt;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      delay[depth] = t64_r[depth][sel_r==COL_HIGH];
      row[depth] = tap_row_t'(delay[depth] >>> DELAY_FRAC);
      rise_full[depth] = row_cmp_t'(row[depth]) - row_cmp_t'(row[0]);
    end

    first_pos = pos_t'(row[0]) + i_pos_lead;

    request_nxt.win_off = first_pos[OFF_W-1:0];
    request_nxt.lead    = row_cmp_t'(TAP_LEAD) - row_cmp_t'(row[0]);
    request_nxt.room    = row_cmp_t'({1'b0, i_length_lead}) - row_cmp_t'(row[0]);
    request_nxt.rise[0] = '0;
    for (int depth = 1; depth < NUM_DEPTHS; depth++) begin
      request_nxt.rise[depth] = rise_t'(row[depth] - row[0]);
    end
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      request_nxt.phase[depth] = delay[depth][PHASE_W-1:0];
    end
  end

  // Read request and the window layout in flight
  //
  // The limits are clamped in the cycle after the request, to keep the compares
  // off the path from the array's delay registers into the slice.
  block_t                       rd_block_r;
  request_ctrl_t                request_r;
  window_ctrl_t                 ctrl_clamped;
  window_ctrl_t  [WINDOW_LAT:1] ctrl_r;

  always_comb begin
    ctrl_clamped.win_off = request_r.win_off;
    ctrl_clamped.lead    = clamp_count(request_r.lead);
    ctrl_clamped.room    = clamp_count(request_r.room);
    ctrl_clamped.rise    = request_r.rise;
    ctrl_clamped.phase   = request_r.phase;
  end

  always_ff @(posedge i_clk) begin
    rd_block_r <= first_pos[POS_W-1:OFF_W];
    request_r  <= request_nxt;
    ctrl_r[1]  <= ctrl_clamped;
    for (int stage = 2; stage <= WINDOW_LAT; stage++) begin
      ctrl_r[stage] <= ctrl_r[stage-1];
    end
  end

  assign o_rd_block = rd_block_r;

  // Window register, loaded in every cycle
  sample_t [BUF_WINDOW-1:0] window_r;

  always_ff @(posedge i_clk) begin
    window_r <= i_rd_data;
  end

  // Window positions, zero outside the acquisition
  window_ctrl_t            ctrl;
  sample_t      [SPAN-1:0] span;

  assign ctrl = ctrl_r[WINDOW_LAT];

  always_comb begin
    span = window_r[ctrl.win_off+:SPAN];
    for (int position = 0; position < SPAN; position++) begin
      if ((count_t'(position) < ctrl.lead) || (count_t'(position) >= ctrl.room)) begin
        span[position] = '0;
      end
    end
  end

  // Taps of each depth
  //
  // A rise past NUM_DEPTHS cannot happen, so it is taken as NUM_DEPTHS and the tap
  // mux keeps NUM_DEPTHS + 1 inputs.
  logic    [NUM_DEPTHS:0] rise_hot[NUM_DEPTHS];
  sample_t [NUM_TAPS-1:0] tap     [NUM_DEPTHS];
  sample_t [NUM_TAPS-1:0] tap_r   [NUM_DEPTHS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int rise = 0; rise < NUM_DEPTHS; rise++) begin
        rise_hot[depth][rise] = ctrl.rise[depth] == rise_t'(rise);
      end
      rise_hot[depth][NUM_DEPTHS] = ctrl.rise[depth] >= rise_t'(NUM_DEPTHS);
      for (int index = 0; index < NUM_TAPS; index++) begin
        tap[depth][index] = '0;
        for (int rise = 0; rise <= NUM_DEPTHS; rise++) begin
          tap[depth][index] |= span[rise+index] & {SAMPLE_W{rise_hot[depth][rise]}};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tap_r <= tap;
  end

  // Coefficients of each depth
  //
  // They are picked in the same stage as the window positions and registered, so
  // the broadcast table only drives the AND-OR and the multipliers start from a
  // flop. The set is decoded one-hot, with phase p and its mirror 64 - p on the
  // same line.
  logic  [COEF_SETS-1:0] pick  [NUM_DEPTHS];
  logic                  mirror[NUM_DEPTHS];
  coef_t [ NUM_TAPS-1:0] stored[NUM_DEPTHS];
  coef_t [ NUM_TAPS-1:0] coef  [NUM_DEPTHS];
  coef_t [ NUM_TAPS-1:0] coef_r[NUM_DEPTHS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int set = 0; set < COEF_SETS; set++) begin
        pick[depth][set] = (int'(ctrl.phase[depth]) == set)
                           || (int'(ctrl.phase[depth]) == NUM_PHASES - set);
      end
      mirror[depth] = ctrl.phase[depth] > phase_t'(NUM_PHASES / 2);

      stored[depth] = '0;
      for (int set = 0; set < COEF_SETS; set++) begin
        stored[depth] |= i_coef[set] & {(NUM_TAPS * COEF_W) {pick[depth][set]}};
      end
      for (int index = 0; index < NUM_TAPS; index++) begin
        coef[depth][index] = mirror[depth] ? stored[depth][NUM_TAPS-1-index] : stored[depth][index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r <= coef;
  end

  // Partial products
  //
  // The coefficient is split at bit 6, so the low half's product takes the whole
  // rounding shift and q = s * high + ((s * low + 2^5) >>> 6) exactly. Since
  // (p + 2^5) >>> 6 = (p >>> 6) + p[5], the rounding is not added here. The bit
  // below the shift is kept and enters the first level of the tap sum as a carry.
  high_t                                       high_product  [NUM_DEPTHS][NUM_TAPS];
  low_product_t                                low_product   [NUM_DEPTHS][NUM_TAPS];
  high_t                                       high_product_r[NUM_DEPTHS][NUM_TAPS];
  low_t                                        low_product_r [NUM_DEPTHS][NUM_TAPS];
  logic         [NUM_DEPTHS-1:0][NUM_TAPS-1:0] round_r;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int index = 0; index < NUM_TAPS; index++) begin
        high_product[depth][index] = tap_r[depth][index] *
            $signed(coef_r[depth][index][COEF_W-1:PROD_SHIFT]);
        low_product[depth][index] = tap_r[depth][index] *
            $signed({1'b0, coef_r[depth][index][PROD_SHIFT-1:0]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int index = 0; index < NUM_TAPS; index++) begin
        high_product_r[depth][index] <= high_product[depth][index];
        low_product_r[depth][index]  <= low_t'(low_product[depth][index] >>> PROD_SHIFT);
        round_r[depth][index]        <= low_product[depth][index][PROD_SHIFT-1];
      end
    end
  end

  // Tap sum
  //
  // High and low halves are summed in trees of their own that meet at the end,
  // which holds fewer bits in flight than forming each tap's q first. Level 0 holds
  // the products, and every further level adds neighbouring nodes, one bit wider,
  // and passes an odd last node on. The first level adds the rounding bit of an even
  // tap into the low tree and of an odd tap into the high tree, as the carry of the
  // node that holds the tap. The 2^3 rounding of the tap sum is an extra leaf of the
  // high tree, which keeps the tree at three levels. It is passed up unregistered
  // until it meets a tap.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int HIGH_NODES = (HIGH_LEAVES + (1 << level) - 1) >> level;
    localparam int LOW_NODES = (NUM_TAPS + (1 << level) - 1) >> level;
    localparam int BELOW = (level > 0) ? 1 << (level - 1) : 1;  // leaves per node of the level below
    localparam int HIGH_INPUTS = (HIGH_LEAVES + BELOW - 1) / BELOW;
    localparam int LOW_INPUTS = (NUM_TAPS + BELOW - 1) / BELOW;

    for (genvar node = 0; node < HIGH_NODES; node++) begin : g_high
      logic signed [HIGH_W+level-1:0] node_sum[NUM_DEPTHS];

      if ((level == 0) && (node == NUM_TAPS)) begin : g_bias
        always_comb begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] = high_t'(SUM_ROUND);
          end
        end
      end else if ((node << level) >= NUM_TAPS) begin : g_bias_pass
        always_comb begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] = (HIGH_W + level)'(g_level[level-1].g_high[2*node].node_sum[depth]);
          end
        end
      end else if (level == 0) begin : g_product
        always_comb begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] = high_product_r[depth][node];
          end
        end
      end else begin : g_node
        logic [NUM_DEPTHS-1:0] carry;
        logic signed [HIGH_W+level-1:0] right[NUM_DEPTHS];

        if ((level == 1) && (2 * node + 1 < NUM_TAPS)) begin : g_round
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              carry[depth] = round_r[depth][2*node+1];
            end
          end
        end else begin : g_no_round
          assign carry = '0;
        end

        if (2 * node + 1 < HIGH_INPUTS) begin : g_pair
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              right[depth] = (HIGH_W + level)'(g_level[level-1].g_high[2*node+1].node_sum[depth]);
            end
          end
        end else begin : g_odd
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              right[depth] = '0;
            end
          end
        end

        always_ff @(posedge i_clk) begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] <= (HIGH_W + level)'(g_level[level-1].g_high[2*node].node_sum[depth])
                          + right[depth] + (HIGH_W + level)'(carry[depth]);
          end
        end
      end
    end

    for (genvar node = 0; node < LOW_NODES; node++) begin : g_low
      logic signed [LOW_W+level-1:0] node_sum[NUM_DEPTHS];

      if (level == 0) begin : g_product
        always_comb begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] = low_product_r[depth][node];
          end
        end
      end else begin : g_node
        logic [NUM_DEPTHS-1:0] carry;
        logic signed [LOW_W+level-1:0] right[NUM_DEPTHS];

        if (level == 1) begin : g_round
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              carry[depth] = round_r[depth][2*node];
            end
          end
        end else begin : g_no_round
          assign carry = '0;
        end

        if (2 * node + 1 < LOW_INPUTS) begin : g_pair
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              right[depth] = (LOW_W + level)'(g_level[level-1].g_low[2*node+1].node_sum[depth]);
            end
          end
        end else begin : g_odd
          always_comb begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              right[depth] = '0;
            end
          end
        end

        always_ff @(posedge i_clk) begin
          for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
            node_sum[depth] <= (LOW_W + level)'(g_level[level-1].g_low[2*node].node_sum[depth])
                          + right[depth] + (LOW_W + level)'(carry[depth]);
          end
        end
      end
    end
  end

  filter_sum_t filter_sum[NUM_DEPTHS];
  interp_t     interp_r  [NUM_DEPTHS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      filter_sum[depth] = filter_sum_t'(g_level[LEVELS].g_high[0].node_sum[depth])
                          + filter_sum_t'(g_level[LEVELS].g_low[0].node_sum[depth]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      interp_r[depth] <= interp_t'(filter_sum[depth] >>> FSUM_SHIFT);
    end
  end

  // Apodization in two halves of the weight
  //
  // The weight is split at bit 5, so that both products are 19 by 5 bits. With
  // y * w + 2^8 = 2^5 (y * high + 2^3) + y * low, and since flooring in two steps
  // equals flooring once, a = (y * high + ((y * low) >>> 5) + 2^3) >>> 4 exactly.
  // The low bits of the low product are dropped at its register, and the 2^3 is a
  // constant of the add where the halves meet, which stays below 24 bits because
  // only the contribution's 19 bits above the shift are kept.
  //
  // The high product is summed row by row from two kept copies of the high half,
  // one for the low ROW_SPLIT bits of every row and one for the rest. Each copy
  // carries about half the load of a single register, which had put this product
  // 3 ps late in the flat reduced build.
  apod_t           [NUM_DEPTHS-1:0] weight_r;
  (* keep *)weight_top_t     [           1:0] weight_top_r [NUM_DEPTHS];
  logic            [           1:0] active_r;
  weight_high_t                     weight_high  [NUM_DEPTHS];
  weight_product_t                  weight_low   [NUM_DEPTHS];
  weight_high_t                     weight_high_r[NUM_DEPTHS];
  weight_low_t                      weight_low_r [NUM_DEPTHS];

  always_ff @(posedge i_clk) begin
    weight_r <= i_weight;
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weight_top_r[depth] <= {2{i_weight[depth][APOD_W-1:WEIGHT_SPLIT]}};
    end
    active_r <= {active_r[0], i_active};
  end

  always_comb begin
    weight_high_t row_mask;
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weight_high[depth] = '0;
      for (int weight_bit = 0; weight_bit < WEIGHT_TOP_W; weight_bit++) begin
        row_mask = {{(WEIGHT_HIGH_W - ROW_SPLIT) {weight_top_r[depth][1][weight_bit]}},
                    {ROW_SPLIT{weight_top_r[depth][0][weight_bit]}}};
        weight_high[depth] += (weight_high_t'(interp_r[depth]) & row_mask) << weight_bit;
      end
      weight_low[depth] = interp_r[depth] * $signed({1'b0, weight_r[depth][WEIGHT_SPLIT-1:0]});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weight_high_r[depth] <= weight_high[depth];
      weight_low_r[depth]  <= weight_low_t'(weight_low[depth] >>> WEIGHT_SPLIT);
    end
  end

  // Contribution, zero for an idle slice
  //
  // The column flag clears the result rather than the weight, which keeps it off
  // the multiplier's input.
  weight_sum_t                  weight_sum[NUM_DEPTHS];
  contrib_t    [NUM_DEPTHS-1:0] contrib_r;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weight_sum[depth] = weight_sum_t'(weight_high_r[depth]) + weight_sum_t'(weight_low_r[depth])
                          + weight_sum_t'(WEIGHT_ROUND);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      contrib_r[depth] <= active_r[1] ? contrib_t'(weight_sum[depth] >>> WEIGHT_SHIFT) : '0;
    end
  end

  assign o_contrib = contrib_r;

  // Assertions
  logic rise_ok;

  always_comb begin
    rise_ok = 1'b1;
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      if ((rise_full[depth] < 0) || (rise_full[depth] > row_cmp_t'(NUM_DEPTHS))) begin
        rise_ok = 1'b0;
      end
    end
  end

  taps_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && (sel_r != COL_IDLE)) |-> rise_ok)
  else $error("a depth's row lies outside 0 to %0d rows past depth 0", NUM_DEPTHS);

  sel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(sel_r))
  else $error("unknown column select");

  // The split weight gives the contract's product, rounded at bit 9, in every cycle
`ifndef SYNTHESIS
  typedef logic signed [INTERP_W+APOD_W:0] direct_product_t;

  direct_product_t                  direct_product[NUM_DEPTHS];
  contrib_t        [NUM_DEPTHS-1:0] direct_r;
  logic                             split_exact;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      direct_product[depth] = interp_r[depth] * $signed({1'b0, weight_r[depth]});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      direct_r[depth] <= contrib_t'((direct_product[depth] + direct_product_t'(1 << (APOD_SHIFT - 1)))
                                    >>> APOD_SHIFT);
    end
  end

  always_comb begin
    split_exact = 1'b1;
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      if (contrib_t'(weight_sum[depth] >>> WEIGHT_SHIFT) != direct_r[depth]) split_exact = 1'b0;
    end
  end

  weight_split_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) split_exact)
  else $error("the weight halves do not give (y * w + 2^8) >>> 9");
`endif

endmodule
