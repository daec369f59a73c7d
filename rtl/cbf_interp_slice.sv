// Interpolation slice of one channel. It keeps the delays of its own column, asks
// the channel buffer for the window that starts at the depth-0 row n - 2, and while
// the read is in flight it carries each depth's rise over that row and its phase.
// Every depth then picks its six taps and its coefficients (phases above 32 take
// the stored set 64 - p in reverse order), multiplies each in two halves and sums
// the products in a tree before the weight is applied, also in two halves.

module cbf_interp_slice
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Delays of both columns, and the column select a cycle ahead of them
    input logic                           i_valid,
    input col_sel_e                       i_sel,
    input delay_t   [NUM_DEPTHS-1:0][1:0] i_t64,
    input pos_t                           i_pos_lead,
    input len_t                           i_length_lead,

    // Window read, CHBUF_RD_LAT cycles from block to data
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
  localparam int WEIGHT_SPLIT = APOD_W / 2;
  localparam int WEIGHT_HIGH_W = INTERP_W + APOD_W - WEIGHT_SPLIT;
  localparam int WEIGHT_LOW_W = INTERP_W;
  localparam int CONTRIB_SHIFT = APOD_SHIFT - WEIGHT_SPLIT;
  localparam int PROD_ROUND = 1 << (PROD_SHIFT - 1);
  localparam int SUM_ROUND = 1 << (PROD_SHIFT + FSUM_SHIFT - 1);
  localparam int WEIGHT_ROUND = 1 << (APOD_SHIFT - 1);
  localparam int LEVELS = $clog2(NUM_TAPS);

  if (BUF_BLOCK - 1 + SPAN > BUF_WINDOW) begin : g_span_check
    $error("a window of %0d positions cannot hold a span of %0d", BUF_WINDOW, SPAN);
  end

  if ((COEF_W <= PROD_SHIFT) || (APOD_SHIFT <= WEIGHT_SPLIT)) begin : g_split_check
    $error("a product half is wider than its rounding shift");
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
  typedef logic signed [PROD_W-1:0] low_product_t;
  typedef logic signed [FSUM_W-1:0] filter_sum_t;
  typedef logic signed [WEIGHT_HIGH_W-1:0] weight_high_t;
  typedef logic signed [WEIGHT_LOW_W-1:0] weight_low_t;
  typedef logic signed [APROD_W-1:0] weight_full_t;
  typedef logic signed [WEIGHT_HIGH_W:0] weight_sum_t;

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

  // Column select
  //
  // The select is registered at the port, so the array's path into the slice ends
  // at a flop. It fans out to every delay bit ahead of the window arithmetic, and
  // behind the array's own register that path did not fit the cycle.
  col_sel_e sel_r;

  always_ff @(posedge i_clk) begin
    sel_r <= i_sel;
  end

  // Own column, window start and the rows of the depths
  delay_t        [NUM_DEPTHS-1:0] delay;
  tap_row_t      [NUM_DEPTHS-1:0] row;
  row_cmp_t      [NUM_DEPTHS-1:0] rise_full;
  pos_t                           first_pos;
  request_ctrl_t                  request_nxt;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      delay[depth] = i_t64[depth][sel_r==COL_HIGH];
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
  block_t                         rd_block_r;
  request_ctrl_t                  request_r;
  window_ctrl_t                   ctrl_clamped;
  window_ctrl_t  [CHBUF_RD_LAT:1] ctrl_r;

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
    for (int stage = 2; stage <= CHBUF_RD_LAT; stage++) begin
      ctrl_r[stage] <= ctrl_r[stage-1];
    end
  end

  assign o_rd_block = rd_block_r;

  // Window positions, zero outside the acquisition
  window_ctrl_t            ctrl;
  sample_t      [SPAN-1:0] span;

  assign ctrl = ctrl_r[CHBUF_RD_LAT];

  always_comb begin
    span = i_rd_data[ctrl.win_off+:SPAN];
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
  // rounding shift and q = s * high + ((s * low + 2^5) >>> 6) exactly. Tap 0's low
  // half also carries the 2^3 rounding of the tap sum, as 2^9 before its shift.
  high_t        high_product[NUM_DEPTHS][NUM_TAPS];
  low_product_t low_product [NUM_DEPTHS][NUM_TAPS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int index = 0; index < NUM_TAPS; index++) begin
        high_product[depth][index] = tap_r[depth][index] *
            $signed(coef_r[depth][index][COEF_W-1:PROD_SHIFT]);
        low_product[depth][index] =
            tap_r[depth][index] * $signed({1'b0, coef_r[depth][index][PROD_SHIFT-1:0]}) +
            low_product_t'((index == 0) ? PROD_ROUND + SUM_ROUND : PROD_ROUND);
      end
    end
  end

  // Tap sum
  //
  // High and low halves are summed in trees of their own that meet at the end,
  // which holds fewer bits in flight than forming each tap's q first. Level 0 holds
  // the products. Every further level adds neighbouring nodes, one bit wider, and
  // passes an odd last node on.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = (NUM_TAPS + (1 << level) - 1) >> level;

    logic signed [HIGH_W+level-1:0] high_r[NUM_DEPTHS][NODES];
    logic signed [ LOW_W+level-1:0] low_r [NUM_DEPTHS][NODES];

    if (level == 0) begin : g_products
      always_ff @(posedge i_clk) begin
        for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
          for (int index = 0; index < NUM_TAPS; index++) begin
            high_r[depth][index] <= high_product[depth][index];
            low_r[depth][index]  <= low_t'(low_product[depth][index] >>> PROD_SHIFT);
          end
        end
      end
    end else begin : g_sums
      localparam int INPUTS = (NUM_TAPS + (1 << (level - 1)) - 1) >> (level - 1);

      for (genvar node = 0; node < NODES; node++) begin : g_node
        if (2 * node + 1 < INPUTS) begin : g_add
          always_ff @(posedge i_clk) begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              high_r[depth][node] <= (HIGH_W + level)'(g_level[level-1].high_r[depth][2*node])
                                     + (HIGH_W + level)'(g_level[level-1].high_r[depth][2*node+1]);
              low_r[depth][node] <= (LOW_W + level)'(g_level[level-1].low_r[depth][2*node])
                                    + (LOW_W + level)'(g_level[level-1].low_r[depth][2*node+1]);
            end
          end
        end else begin : g_pass
          always_ff @(posedge i_clk) begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              high_r[depth][node] <= (HIGH_W + level)'(g_level[level-1].high_r[depth][2*node]);
              low_r[depth][node]  <= (LOW_W + level)'(g_level[level-1].low_r[depth][2*node]);
            end
          end
        end
      end
    end
  end

  filter_sum_t filter_sum[NUM_DEPTHS];
  interp_t     interp_r  [NUM_DEPTHS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      filter_sum[depth] = filter_sum_t'(g_level[LEVELS].high_r[depth][0])
                          + filter_sum_t'(g_level[LEVELS].low_r[depth][0]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      interp_r[depth] <= interp_t'(filter_sum[depth] >>> FSUM_SHIFT);
    end
  end

  // Apodization in two halves of the weight
  apod_t        [NUM_DEPTHS-1:0] weight_r;
  logic         [           1:0] active_r;
  weight_high_t                  weight_high  [NUM_DEPTHS];
  weight_full_t                  weight_low   [NUM_DEPTHS];
  weight_high_t                  weight_high_r[NUM_DEPTHS];
  weight_low_t                   weight_low_r [NUM_DEPTHS];

  always_ff @(posedge i_clk) begin
    weight_r <= i_weight;
    active_r <= {active_r[0], i_active};
  end

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weight_high[depth] = interp_r[depth] *
          $signed({1'b0, weight_r[depth][APOD_W-1:WEIGHT_SPLIT]});
      weight_low[depth] = interp_r[depth] * $signed({1'b0, weight_r[depth][WEIGHT_SPLIT-1:0]}) +
          weight_full_t'(WEIGHT_ROUND);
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
      weight_sum[depth] = weight_sum_t'(weight_high_r[depth]) + weight_sum_t'(weight_low_r[depth]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      contrib_r[depth] <= active_r[1] ? contrib_t'(weight_sum[depth] >>> CONTRIB_SHIFT) : '0;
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

endmodule
