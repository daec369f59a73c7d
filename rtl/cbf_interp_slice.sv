// Interpolation slice of one channel. It takes the total delay of every depth for
// both columns of the pair, keeps the one of its own column and asks the channel
// buffer for the window holding its depth-0 tap. When the window arrives it picks
// the four taps of every depth, filters them with the coefficients of their phase
// and weights the result. The slice is pure datapath and takes every stage each cycle.

module cbf_interp_slice
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Delays of both columns
    input logic                           i_valid,
    input col_sel_e                       i_sel,
    input delay_t   [NUM_DEPTHS-1:0][1:0] i_t16,
    input pos_t                           i_pos_off,
    input len_t                           i_length,

    // Window read, CHBUF_RD_LAT cycles from block to data
    output block_t                                 o_rd_block,
    input  sample_t [BUF_WINDOW-1:0]               i_rd_data,
    input  coef_t   [NUM_PHASES-1:0][NUM_TAPS-1:0] i_coef,

    // Weighting
    input  apod_t    [NUM_DEPTHS-1:0] i_weight,
    input  logic                      i_active,
    output contrib_t [NUM_DEPTHS-1:0] o_contrib
);

  // The taps of all depths lie within SPAN positions of the depth-0 tap, because the
  // delay rises by at most one sample per row.
  localparam int SPAN = NUM_DEPTHS + NUM_TAPS;
  localparam int LEAD = NUM_TAPS - 1;  // taps before row 0
  localparam int EXT = LEAD + SPAN;
  localparam int START_W = $clog2(EXT);
  localparam int NEAR = 2 ** START_W + NUM_TAPS - 1;
  localparam int OFF_W = $clog2(BUF_BLOCK);
  localparam int ROW_CMP_W = TAPROW_W + 2;
  localparam int HALF_SUM_W = TAPQ_W + 1;

  if (BUF_BLOCK - 1 + SPAN > BUF_WINDOW) begin : g_span_check
    $error("a window of %0d positions cannot hold a span of %0d", BUF_WINDOW, SPAN);
  end

  typedef logic signed [TAPROW_W-1:0] tap_row_t;
  typedef logic signed [ROW_CMP_W-1:0] row_cmp_t;
  typedef logic [START_W-1:0] start_t;
  typedef logic signed [TAPQ_W-1:0] tap_q_t;
  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;
  typedef logic signed [FSUM_W-1:0] filter_sum_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [APROD_W-1:0] weighted_t;

  // Window position and tap layout, carried over the buffer read
  typedef struct packed {
    logic [OFF_W-1:0]                    win_off;
    start_t [NUM_DEPTHS-1:0]             start;
    logic [NUM_DEPTHS-1:0][NUM_TAPS-1:0] tap_ok;
    phase_t [NUM_DEPTHS-1:0]             phase;
  } window_ctrl_t;

  // Own column, address and phase
  delay_t       [NUM_DEPTHS-1:0]               delay;
  tap_row_t     [NUM_DEPTHS-1:0]               row;
  row_cmp_t     [NUM_DEPTHS-1:0]               rel_full;
  row_cmp_t     [NUM_DEPTHS-1:0][NUM_TAPS-1:0] tap_row;
  tap_row_t                                    first_row;
  pos_t                                        first_pos;
  window_ctrl_t                                ctrl_nxt;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      delay[depth] = i_t16[depth][i_sel==COL_HIGH];
      row[depth]   = tap_row_t'(delay[depth] >>> DELAY_FRAC);
    end

    first_row = (row[0] > 0) ? row[0] - tap_row_t'(1) : '0;
    first_pos = pos_t'(first_row) + i_pos_off;

    ctrl_nxt.win_off = first_pos[OFF_W-1:0];
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      rel_full[depth] = row_cmp_t'(row[depth]) - row_cmp_t'(first_row) - row_cmp_t'(1);
      ctrl_nxt.start[depth] = start_t'(rel_full[depth] + row_cmp_t'(LEAD));
      ctrl_nxt.phase[depth] = delay[depth][PHASE_W-1:0];
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        tap_row[depth][tap] = row_cmp_t'(row[depth]) + row_cmp_t'(tap - 1);
        ctrl_nxt.tap_ok[depth][tap] = (tap_row[depth][tap] >= 0)
                                      && (tap_row[depth][tap] < row_cmp_t'(i_length));
      end
    end
  end

  // Read request and the window layout in flight
  block_t                        rd_block_r;
  window_ctrl_t [CHBUF_RD_LAT:0] ctrl_r;

  always_ff @(posedge i_clk) begin
    rd_block_r <= first_pos[POS_W-1:OFF_W];
    ctrl_r[0]  <= ctrl_nxt;
    for (int stage = 1; stage <= CHBUF_RD_LAT; stage++) begin
      ctrl_r[stage] <= ctrl_r[stage-1];
    end
  end

  assign o_rd_block = rd_block_r;

  // Tap and coefficient selection
  window_ctrl_t                ctrl;
  sample_t      [    NEAR-1:0] near;
  sample_t      [NUM_TAPS-1:0] taps  [NUM_DEPTHS];
  sample_t                     tap_r [NUM_DEPTHS] [NUM_TAPS];
  coef_t                       coef_r[NUM_DEPTHS] [NUM_TAPS];

  assign ctrl = ctrl_r[CHBUF_RD_LAT];

  always_comb begin
    near = '0;
    near[LEAD+:SPAN] = i_rd_data[ctrl.win_off+:SPAN];
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      taps[depth] = near[ctrl.start[depth]+:NUM_TAPS];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        tap_r[depth][tap]  <= ctrl.tap_ok[depth][tap] ? taps[depth][tap] : '0;
        coef_r[depth][tap] <= i_coef[ctrl.phase[depth]][tap];
      end
    end
  end

  // Tap products
  product_t product[NUM_DEPTHS][NUM_TAPS];
  tap_q_t   tap_q_r[NUM_DEPTHS][NUM_TAPS];

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        product[depth][tap] = tap_r[depth][tap] * coef_r[depth][tap]
                              + product_t'(1 << (PROD_SHIFT - 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        tap_q_r[depth][tap] <= tap_q_t'(product[depth][tap] >>> PROD_SHIFT);
      end
    end
  end

  // Filter sum in two adds
  half_sum_t   half_sum_r[NUM_DEPTHS] [2];
  filter_sum_t filter_sum[NUM_DEPTHS];
  interp_t     interp_r  [NUM_DEPTHS];

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      half_sum_r[depth][0] <= half_sum_t'(tap_q_r[depth][0]) + half_sum_t'(tap_q_r[depth][1])
                              + half_sum_t'(1 << (FSUM_SHIFT - 1));
      half_sum_r[depth][1] <= half_sum_t'(tap_q_r[depth][2]) + half_sum_t'(tap_q_r[depth][3]);
    end
  end

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      filter_sum[depth] = filter_sum_t'(half_sum_r[depth][0]) + filter_sum_t'(half_sum_r[depth][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      interp_r[depth] <= interp_t'(filter_sum[depth] >>> FSUM_SHIFT);
    end
  end

  // Apodization; an idle slice weighs zero
  weighted_t                  weighted  [NUM_DEPTHS];
  contrib_t  [NUM_DEPTHS-1:0] contrib_r;

  always_comb begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      weighted[depth] = interp_r[depth] * $signed({1'b0, i_active ? i_weight[depth] : apod_t'(0)}) +
          weighted_t'(1 << (APOD_SHIFT - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      contrib_r[depth] <= contrib_t'(weighted[depth] >>> APOD_SHIFT);
    end
  end

  assign o_contrib = contrib_r;

  // Assertions
  logic     span_ok;
  row_cmp_t span_pos;

  always_comb begin
    span_ok  = 1'b1;
    span_pos = '0;
    for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        span_pos = rel_full[depth] + row_cmp_t'(tap);
        if (ctrl_nxt.tap_ok[depth][tap] && ((span_pos < 0) || (span_pos >= row_cmp_t'(SPAN)))) begin
          span_ok = 1'b0;
        end
      end
    end
  end

  taps_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && (i_sel != COL_IDLE)) |-> span_ok)
  else $error("taps span more than %0d positions from the depth-0 tap", SPAN);

  sel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_sel))
  else $error("unknown column select");

endmodule
