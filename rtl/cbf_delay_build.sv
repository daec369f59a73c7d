// Band table builder

// A band accepted on i_start first walks its rows, one per cycle, to get r^2, the
// half-width V and the window index ramps of each row, while one shared multiply-add
// forms the transmit seeds. The feed phase then steps s from 0 to HALF_APERTURE with
// every row in lockstep, for the offsets D = +-(2 s + h) in half pitches, h being the
// band's half. The weights of +D and -D are written in the next cycle, and the receive
// delay of |D| SQRT_LATENCY + 1 cycles after its weights.

module cbf_delay_build
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and derived tables
    /* verilator lint_off UNUSEDSIGNAL */
    // Cosines, sines, time zero and window are read here, the rest by other units
    input cfg_bank_t [1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][APERTURE:1][THR_W-1:0] i_thr,
    input logic [1:0][APERTURE:0][DSQ_W-1:0] i_dsq,
    input slope_t [1:0][MAX_ANGLES-1:0] i_slope,

    // Band to build
    input  logic  i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank, angle, row, pitch and half of the band shape its table
    input  band_t i_band,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  i_buf,
    output logic  o_idle,

    // Window weights of +D and -D
    output logic o_weight_valid,
    output logic o_weight_buf,
    output logic o_weight_odd,
    output half_t o_weight_m,
    output apod_t [NUM_DEPTHS-1:0] o_weight_pos,
    output apod_t [NUM_DEPTHS-1:0] o_weight_neg,

    // Receive delays of |D|
    output logic o_rx_valid,
    output logic o_rx_buf,
    output logic o_rx_odd,
    output half_t o_rx_m,
    output logic o_rx_last,
    output rx_t [NUM_DEPTHS-1:0] o_rx,

    // Last receive delay one cycle ahead, for the issue ready
    output logic o_rx_last_soon,
    output logic o_rx_soon_buf,

    // Transmit step per beat and seeds
    output logic o_step_valid,
    output logic o_step_buf,
    output slope_t o_step,
    output logic o_seed_valid,
    output logic o_seed_buf,
    output logic [DEPTH_W-1:0] o_seed_depth,
    output logic o_seed_col,
    output logic [BASE_W+TX_FRAC-RX_FRAC-1:0] o_seed
);

  // Transmit accumulator: tx + 2^14 + ((2 - T0) << 15), so that bits [37:15] are the
  // base. The 2 rounds the Q.8 sum to the Q.6 total delay.
  localparam int TXA_SHIFT = TX_FRAC - RX_FRAC;
  localparam int TXA_W = BASE_W + TXA_SHIFT;
  localparam int TXA_LO_W = 24;
  localparam int TXA_HI_W = TXA_W - TXA_LO_W;
  localparam int BASE_ROUND = 2 ** (RX_FRAC - DELAY_FRAC - 1);
  localparam int MAC_A_W = ROW_W + 1;

  // Schedule
  localparam int FEED_STEP = NUM_DEPTHS + 5;
  localparam int LAST_STEP = FEED_STEP + HALF_APERTURE;
  localparam int STEP_W = $clog2(LAST_STEP + 1);
  localparam int SEED_STEP = 5;
  localparam int SEED_END = SEED_STEP + 2 * NUM_DEPTHS;
  localparam int SQRT_LATENCY = RXSQ_W / 2 + 2;

  // X = (r^2 << 14) + DSQ[|D|]
  localparam int RSQ_W = 2 * ROW_W;
  localparam int RSQ_SHIFT = RXSQ_FRAC - 2;

  // Window index (D + V + 1) RECIP[V], with RECIP[V] = 2^21 / (V + 1)
  localparam int STEP_RECIP_W = RECIP_W - 1;
  localparam int FACTOR_W = HWIDTH_W + 1;
  localparam int RECIP_SCALE = (WINDOW_TAPS / 2) * (2 ** RECIP_FRAC);
  localparam int FEED_W = (HALF_W + 1 > HWIDTH_W) ? HALF_W + 1 : HWIDTH_W;

  typedef logic [HWIDTH_W-1:0] width_t;

  typedef enum logic [1:0] {
    MAC_COL_LOW,
    MAC_COL_HIGH,
    MAC_SEED
  } mac_kind_e;

  typedef struct packed {
    logic valid;
    mac_kind_e kind;
    logic buffer;
    logic [DEPTH_W-1:0] depth;
    logic col;
  } mac_tag_t;

  typedef struct packed {
    logic valid;
    logic [DEPTH_W-1:0] depth;
  } row_tag_t;

  typedef struct packed {
    logic  valid;
    logic  buffer;
    logic  last;
    logic  odd;
    half_t m;
  } feed_tag_t;

  // RECIP[V]: the quotient is rounded down for even V and up for odd V
  function automatic logic [RECIP_W-1:0] recip_entry(input int v);
    return RECIP_W'((v % 2 == 0) ? RECIP_SCALE / (v + 1) : (RECIP_SCALE + v) / (v + 1));
  endfunction

  // Grid column of the low or high column in beat 0, less the reference column
  function automatic logic signed [MAC_A_W-1:0] column_lead(
      input logic half, input logic odd, input logic negative_sine, input logic high);
    int column;
    int reference;
    column = high ? NUM_PAIRS : 0;
    reference = negative_sine ? NUM_CHANNELS - 1 : 0;
    if (half) begin
      column = 2 * column + int'(odd);
      reference = 2 * reference;
    end
    return MAC_A_W'(column - reference);
  endfunction

  // Sequencer
  logic busy_r;
  logic [STEP_W-1:0] step_r;
  half_t feed_m_r;
  logic feed;
  logic feed_last;
  logic bank_r;
  logic [ANGLE_W-1:0] angle_r;
  row_t first_row_r;
  logic half_r;
  logic odd_r;
  logic buffer_r;

  // Band operands
  trig_t cos_r;
  slope_t slope_r;
  logic signed [MAC_A_W-1:0] lead_low_r;
  logic signed [MAC_A_W-1:0] lead_high_r;
  logic signed [TXA_W-1:0] zero_r;
  logic cref_high;

  // Shared multiply-add
  mac_tag_t mac_operand_tag;
  mac_tag_t mac_operand_tag_r;
  mac_tag_t mac_product_tag_r;
  mac_tag_t mac_low_tag_r;
  logic signed [MAC_A_W-1:0] mac_a_r;
  logic signed [SLOPE_W-1:0] mac_b_r;
  logic signed [TXA_W-1:0] mac_add_r;
  logic signed [TXA_W-1:0] mac_add_product_r;
  logic [TXA_W-1:0] mac_product_r;
  logic [TXA_LO_W:0] mac_low_sum;
  logic [TXA_LO_W-1:0] mac_low_r;
  logic mac_carry_r;
  logic [TXA_HI_W-1:0] mac_product_high_r;
  logic [TXA_HI_W-1:0] mac_add_high_r;
  logic [TXA_W-1:0] mac_result;
  logic signed [TXA_W-1:0] offset_low_r;
  logic signed [TXA_W-1:0] offset_high_r;
  logic [DEPTH_W-1:0] seed_depth;
  row_t seed_row_r;

  // Row set-up
  row_tag_t row_tag_r;
  row_tag_t compare_tag_r;
  row_tag_t width_tag_r;
  row_tag_t recip_tag_r;
  logic [DEPTH_W-1:0] row_offset;
  row_t row_r;
  logic [APERTURE:1] compare_r;
  logic [RSQ_W-1:0] row_square_r;
  logic [APERTURE:1] compare_edge;
  width_t count;
  width_t half_width;
  width_t half_width_r;
  logic [APERTURE:0][RECIP_W-1:0] recip_table;
  logic [RECIP_W-1:0] recip_value;
  logic single_pair;
  width_t recip_width_r;
  logic [RECIP_W-1:0] recip_r;
  logic [STEP_RECIP_W-1:0] recip_step_r;
  logic [FACTOR_W-1:0] pos_factor_r;
  logic [FACTOR_W-1:0] neg_factor_r;

  // Per-row state
  logic [NUM_DEPTHS-1:0][RSQ_W-1:0] rsq_r;
  width_t [NUM_DEPTHS-1:0] width_r;
  logic [NUM_DEPTHS-1:0][STEP_RECIP_W-1:0] index_step_r;
  logic [NUM_DEPTHS-1:0][RECIP_W-1:0] index_pos_r;
  logic [NUM_DEPTHS-1:0][RECIP_W-1:0] index_neg_r;

  // Feed
  feed_tag_t feed_tag;
  feed_tag_t weight_tag_r;
  feed_tag_t x_tag_r;
  feed_tag_t [SQRT_LATENCY-1:0] rx_tag_r;
  logic [FEED_W-1:0] feed_offset;
  apod_t [NUM_DEPTHS-1:0] weight_pos_r;
  apod_t [NUM_DEPTHS-1:0] weight_neg_r;
  logic [DSQ_W-1:0] dsq_next;
  logic [DSQ_W-1:0] dsq_r;
  logic [NUM_DEPTHS-1:0][RXSQ_W-1:0] x_r;
  logic [NUM_DEPTHS-1:0] sqrt_valid;

  // Sequencer
  assign feed = busy_r && (step_r >= STEP_W'(FEED_STEP));
  assign feed_last = feed && (feed_m_r == half_t'(HALF_APERTURE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      step_r   <= '0;
      feed_m_r <= '0;
    end else if (i_start) begin
      busy_r   <= 1'b1;
      step_r   <= '0;
      feed_m_r <= '0;
    end else if (feed_last) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
      if (feed) begin
        feed_m_r <= feed_m_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      bank_r <= i_band.bank;
      angle_r <= i_band.angle;
      first_row_r <= i_band.row;
      half_r <= i_band.pitch == PITCH_HALF;
      odd_r <= i_band.odd;
      buffer_r <= i_buf;
    end
  end

  // Band operands
  assign cref_high = i_cfg[bank_r].angle[angle_r].sin[TRIG_W-1];

  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == '0) begin
      cos_r <= i_cfg[bank_r].angle[angle_r].cos;
      slope_r <= i_slope[bank_r][angle_r];
      lead_low_r <= column_lead(half_r, odd_r, cref_high, 1'b0);
      lead_high_r <= column_lead(half_r, odd_r, cref_high, 1'b1);
      zero_r <= {BASE_W'(BASE_ROUND) - BASE_W'(i_cfg[bank_r].t0), TXA_SHIFT'(2 ** (TXA_SHIFT - 1))};
    end
  end

  // Beat step: S per grid column, two columns per beat at half pitch
  assign o_step_valid = busy_r && step_r == STEP_W'(1);
  assign o_step_buf = buffer_r;
  assign o_step = half_r ? slope_r <<< 1 : slope_r;

  // Multiply-add schedule: the seed offsets of the low and high columns, then r C plus
  // each offset for every row
  assign seed_depth = DEPTH_W'((step_r - STEP_W'(SEED_STEP)) >> 1);

  always_comb begin
    mac_operand_tag = '{
        valid: 1'b0,
        kind: MAC_SEED,
        buffer: buffer_r,
        depth: seed_depth,
        col: step_r[0] ^ SEED_STEP[0]
    };
    if (busy_r && step_r == STEP_W'(1)) begin
      mac_operand_tag.valid = 1'b1;
      mac_operand_tag.kind  = MAC_COL_LOW;
    end else if (busy_r && step_r == STEP_W'(2)) begin
      mac_operand_tag.valid = 1'b1;
      mac_operand_tag.kind  = MAC_COL_HIGH;
    end else if (busy_r && step_r >= STEP_W'(SEED_STEP) && step_r < STEP_W'(SEED_END)) begin
      mac_operand_tag.valid = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_operand_tag_r <= '0;
      mac_product_tag_r <= '0;
      mac_low_tag_r <= '0;
    end else begin
      mac_operand_tag_r <= mac_operand_tag;
      mac_product_tag_r <= mac_operand_tag_r;
      mac_low_tag_r <= mac_product_tag_r;
    end
  end

  // Row of each seed, stepped after its high column
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_W'(SEED_STEP - 1)) begin
      seed_row_r <= first_row_r;
    end else if (mac_operand_tag.col) begin
      seed_row_r <= seed_row_r + 1'b1;
    end
  end

  // Operands
  always_ff @(posedge i_clk) begin
    case (mac_operand_tag.kind)
      MAC_COL_LOW: begin
        mac_a_r   <= lead_low_r;
        mac_b_r   <= slope_r;
        mac_add_r <= zero_r;
      end
      MAC_COL_HIGH: begin
        mac_a_r   <= lead_high_r;
        mac_b_r   <= slope_r;
        mac_add_r <= zero_r;
      end
      default: begin
        mac_a_r   <= MAC_A_W'(seed_row_r);
        mac_b_r   <= SLOPE_W'(cos_r);
        mac_add_r <= mac_operand_tag.col ? offset_high_r : offset_low_r;
      end
    endcase
  end

  // Product, then the split add
  assign mac_low_sum = {1'b0, mac_product_r[TXA_LO_W-1:0]} + {1'b0, mac_add_product_r[TXA_LO_W-1:0]};
  assign mac_result = {mac_product_high_r + mac_add_high_r + TXA_HI_W'(mac_carry_r), mac_low_r};

  always_ff @(posedge i_clk) begin
    mac_product_r <= TXA_W'(mac_a_r * mac_b_r);
    mac_add_product_r <= mac_add_r;
    mac_low_r <= mac_low_sum[TXA_LO_W-1:0];
    mac_carry_r <= mac_low_sum[TXA_LO_W];
    mac_product_high_r <= mac_product_r[TXA_W-1:TXA_LO_W];
    mac_add_high_r <= mac_add_product_r[TXA_W-1:TXA_LO_W];
  end

  always_ff @(posedge i_clk) begin
    if (mac_low_tag_r.valid && mac_low_tag_r.kind == MAC_COL_LOW) begin
      offset_low_r <= mac_result;
    end
    if (mac_low_tag_r.valid && mac_low_tag_r.kind == MAC_COL_HIGH) begin
      offset_high_r <= mac_result;
    end
  end

  assign o_seed_valid = mac_low_tag_r.valid && mac_low_tag_r.kind == MAC_SEED;
  assign o_seed_buf = mac_low_tag_r.buffer;
  assign o_seed_depth = mac_low_tag_r.depth;
  assign o_seed_col = mac_low_tag_r.col;
  assign o_seed = mac_result;

  // Row set-up: rows enter at steps 1 .. NUM_DEPTHS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_tag_r <= '0;
      compare_tag_r <= '0;
      width_tag_r <= '0;
      recip_tag_r <= '0;
    end else begin
      row_tag_r <= '{
          valid: busy_r && step_r >= STEP_W'(1) && step_r <= STEP_W'(NUM_DEPTHS),
          depth: row_offset
      };
      compare_tag_r <= row_tag_r;
      width_tag_r <= compare_tag_r;
      recip_tag_r <= width_tag_r;
    end
  end

  assign row_offset = DEPTH_W'(step_r - STEP_W'(1));

  always_ff @(posedge i_clk) begin
    row_r <= (step_r == STEP_W'(1)) ? first_row_r : row_r + 1'b1;
  end

  // Aperture compares and r^2
  always_ff @(posedge i_clk) begin
    for (int d = 1; d <= APERTURE; d++) begin
      compare_r[d] <= THR_W'(row_r) >= i_thr[bank_r][d];
    end
    row_square_r <= row_r * row_r;
  end

  // Aperture count W and half-width V
  // THR never falls as D grows, so the compares met are 1 .. W and W is the position
  // of the last 1. We encode that edge with one OR per bit instead of counting. A row
  // that meets no threshold keeps V = 1 at half pitch, where W = 0 is !compare_r[1].
  assign compare_edge = compare_r & ~(compare_r >> 1);

  always_comb begin
    count = '0;
    for (int d = 1; d <= APERTURE; d++) begin
      count |= compare_edge[d] ? width_t'(d) : '0;
    end
    if (half_r) begin
      half_width = {count[HWIDTH_W-1:1], count[0] | !compare_r[1]};
    end else begin
      half_width = {count[HWIDTH_W-1:1], 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    half_width_r <= half_width;
  end

  // Reciprocal and the index factors of the first +D and -D
  // At half pitch V = 1 gives every element the window's centre, index 32, which the
  // factor 1 and the reciprocal 2^21 produce with a zero step.
  for (genvar v = 0; v <= APERTURE; v++) begin : g_recip
    assign recip_table[v] = recip_entry(v);
  end

  always_comb begin
    recip_value = '0;
    for (int v = 0; v <= APERTURE; v++) begin
      if (half_width_r == width_t'(v)) begin
        recip_value = recip_table[v];
      end
    end
  end

  assign single_pair = half_r && half_width_r == width_t'(1);

  always_ff @(posedge i_clk) begin
    recip_width_r <= half_width_r;
    if (single_pair) begin
      recip_r <= RECIP_W'(RECIP_SCALE);
      recip_step_r <= '0;
      pos_factor_r <= FACTOR_W'(1);
      neg_factor_r <= FACTOR_W'(1);
    end else begin
      recip_r <= recip_value;
      recip_step_r <= recip_value[STEP_RECIP_W-1:0];
      pos_factor_r <= FACTOR_W'(half_width_r) + FACTOR_W'(1) + FACTOR_W'(odd_r);
      neg_factor_r <= FACTOR_W'(half_width_r) + FACTOR_W'(!odd_r);
    end
  end

  // Per-row state, then the window index steps during the feed
  always_ff @(posedge i_clk) begin
    if (compare_tag_r.valid) begin
      rsq_r[compare_tag_r.depth] <= row_square_r;
    end
    if (recip_tag_r.valid) begin
      width_r[recip_tag_r.depth] <= recip_width_r;
    end
  end

  for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_index
    always_ff @(posedge i_clk) begin
      if (recip_tag_r.valid && recip_tag_r.depth == DEPTH_W'(j)) begin
        index_pos_r[j]  <= pos_factor_r * recip_r;
        index_neg_r[j]  <= neg_factor_r * recip_r;
        index_step_r[j] <= recip_step_r;
      end else if (feed) begin
        index_pos_r[j] <= index_pos_r[j] + {index_step_r[j], 1'b0};
        index_neg_r[j] <= index_neg_r[j] - {index_step_r[j], 1'b0};
      end
    end
  end

  // Feed tags
  assign feed_tag = '{valid: feed, buffer: buffer_r, last: feed_last, odd: odd_r, m: feed_m_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_tag_r <= '0;
      x_tag_r <= '0;
      rx_tag_r <= '0;
    end else begin
      weight_tag_r <= feed_tag;
      x_tag_r <= weight_tag_r;
      rx_tag_r <= {rx_tag_r[SQRT_LATENCY-2:0], x_tag_r};
    end
  end

  // Window weights inside the aperture, |D| = 2 s + h <= V
  assign feed_offset = {feed_m_r, odd_r};

  for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_weight
    always_ff @(posedge i_clk) begin
      if (feed_offset <= FEED_W'(width_r[j])) begin
        weight_pos_r[j] <= i_cfg[bank_r].window[index_pos_r[j][RECIP_W-1-:WINDOW_IDX_W]];
        weight_neg_r[j] <= i_cfg[bank_r].window[index_neg_r[j][RECIP_W-1-:WINDOW_IDX_W]];
      end else begin
        weight_pos_r[j] <= '0;
        weight_neg_r[j] <= '0;
      end
    end
  end

  assign o_weight_valid = weight_tag_r.valid;
  assign o_weight_buf = weight_tag_r.buffer;
  assign o_weight_odd = weight_tag_r.odd;
  assign o_weight_m = weight_tag_r.m;
  assign o_weight_pos = weight_pos_r;
  assign o_weight_neg = weight_neg_r;

  // Square root operands
  // The last step of an odd half reads past the table and writes nothing
  always_comb begin
    dsq_next = '0;
    for (int d = 0; d <= APERTURE; d++) begin
      if (feed_offset == FEED_W'(d)) begin
        dsq_next = i_dsq[bank_r][d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dsq_r <= dsq_next;
  end

  // r^2 takes 24 bits and DSQ above its 14 low bits takes 20, so X needs one 24-bit add
  // whose carry is its top bit
  for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_root
    logic [RSQ_W:0] x_high;

    assign x_high = {1'b0, rsq_r[j]} + (RSQ_W + 1)'(dsq_r[DSQ_W-1:RSQ_SHIFT]);

    always_ff @(posedge i_clk) begin
      x_r[j] <= {(RXSQ_W - RSQ_SHIFT)'(x_high), dsq_r[RSQ_SHIFT-1:0]};
    end

    cbf_delay_sqrt u_sqrt (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(x_tag_r.valid),
        .i_x    (x_r[j]),
        .o_valid(sqrt_valid[j]),
        .o_rx   (o_rx[j])
    );
  end

  assign o_rx_valid = rx_tag_r[SQRT_LATENCY-1].valid;
  assign o_rx_buf = rx_tag_r[SQRT_LATENCY-1].buffer;
  assign o_rx_odd = rx_tag_r[SQRT_LATENCY-1].odd;
  assign o_rx_m = rx_tag_r[SQRT_LATENCY-1].m;
  assign o_rx_last = rx_tag_r[SQRT_LATENCY-1].last;
  assign o_rx_last_soon = rx_tag_r[SQRT_LATENCY-2].last;
  assign o_rx_soon_buf = rx_tag_r[SQRT_LATENCY-2].buffer;

  assign o_idle = !busy_r;

  // Operand widths of the square root add and the window index
  if (RSQ_W > STAGE_ADD_W || DSQ_W - RSQ_SHIFT > RSQ_W ||
      RSQ_W + 1 > RXSQ_W - RSQ_SHIFT) begin : g_bad_operand
    $error("cbf_delay_build: the square root operand takes more than one STAGE_ADD_W add");
  end
  if (RECIP_SCALE >= 2 ** RECIP_W || 2 ** FACTOR_W <= APERTURE + 2) begin : g_bad_index
    $error("cbf_delay_build: the window index factors do not fit");
  end

  // A band starts only when the builder is idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  // Rows of the band stay inside the acquisition range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> (int'(i_band.row) + NUM_DEPTHS <= MAX_SAMPLES));

  // Only a half-pitch band has an odd half
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start && i_band.odd |-> i_band.pitch == PITCH_HALF);

  // Seeds are formed while the band is set up
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mac_operand_tag.valid |-> step_r < STEP_W'(LAST_STEP));

  // The square roots agree with the tag pipeline
  for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sqrt_valid[j] == o_rx_valid);
  end

  // The feed ends with the last offset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_last |-> o_rx_valid);

  // The compares of a row form a thermometer code, so its edge gives the count
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   compare_tag_r.valid |-> ((compare_r >> 1) & ~compare_r) == '0);

  // The half-width never exceeds the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   width_tag_r.valid |-> half_width_r <= width_t'(APERTURE));

endmodule
