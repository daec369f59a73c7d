// Descriptor parse and checks

// The eight beats of a descriptor are parsed into the staging register as they
// arrive, with the field and angle checks done per beat. After the last beat the
// used angles pass one per cycle through the band-span pipeline (the k * sin
// product, rounded magnitude, the two spans, the rows of their sum and the maximum),
// and the bound on K follows from TX_ROWS in two more stages. The pitch picks the
// slope's rounding and the number of grid columns. Every add wider than STAGE_ADD_W
// is split over two stages. The verdict is one pulse; the staged fields hold until
// the next descriptor's first beat.
module cbf_desc_check
  import cbf_pkg::*;
  import cbf_desc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor beats, in order
    input logic  i_beat_valid,
    input beat_t i_beat_data,
    input logic  i_beat_error,
    input logic  i_beat_last,

    // Verdict
    output logic o_verdict_valid,
    output logic o_read_error,
    output logic o_count_ok,
    output logic o_accept,

    // Staged fields; the coefficient set is named later
    output cfg_bank_t              o_desc,
    output logic                   o_irq,
    output logic      [WORD_W-1:0] o_user
);

  // Band-span bound: TX_ROWS + 16 <= 512 and K <= (496 - TX_ROWS) * FNUM * 32
  localparam int SPAN_MARGIN = 16;
  localparam int SPAN_LIMIT = BUF_DEPTH - SPAN_MARGIN;
  localparam int K_BOUND_SHIFT = 5;
  localparam int ROUND_SHIFT = 11;
  localparam int HALF_ROUND_SHIFT = ROUND_SHIFT + 1;
  localparam int SPAN_PROD_W = SCALE_W + 1 + TRIG_W;
  localparam int SROUND_W = SPAN_PROD_W - ROUND_SHIFT;
  localparam int GRID_W = $clog2(GRID_COLUMNS);
  localparam int SPART_W = SROUND_W + GRID_W;
  localparam int CPART_W = TRIG_W + DEPTH_W + 1;
  localparam int TXS_W = SPART_W + 1;
  localparam int ROWS_W = TXS_W - TX_FRAC;
  localparam int SLOPE_LO_W = SROUND_W / 2;
  localparam int SLOPE_HI_W = SROUND_W - SLOPE_LO_W;
  localparam int CPART_HI_W = CPART_W + 1 - TX_FRAC;
  localparam int SPART_HI_W = SPART_W - TX_FRAC;
  localparam int ROOM_W = $clog2(SPAN_LIMIT + 1);
  localparam int BOUND_W = ROOM_W + FNUM_W;
  localparam int KLIM_W = BOUND_W + K_BOUND_SHIFT;

  // Angle code limits, Q2.22
  localparam trig_t COS_MIN = trig_t'(1 << (ANGLE_FRAC - 1));
  localparam trig_t COS_MAX = trig_t'(1 << ANGLE_FRAC);
  localparam trig_t SIN_MAX = trig_t'(1 << (ANGLE_FRAC - 1));
  localparam trig_t SIN_MIN = -trig_t'(1 << (ANGLE_FRAC - 1));
  localparam logic [TX_FRAC-1:0] TX_ROUND_UP = '1;

  // Header field positions, word and low bit
  localparam int W_COUNT = 0;
  localparam int W_SCALE = 1;
  localparam int W_T0 = 2;
  localparam int W_ROWS = 3;
  localparam int W_BASE_LOW = 4;
  localparam int W_BASE_HIGH = 5;
  localparam int W_FLAGS = 6;
  localparam int W_USER = 7;
  localparam int FNUM_LSB = 16;
  localparam int SHIFT_LSB = 24;
  localparam int ROW_COUNT_LSB = 16;
  localparam int PITCH_LSB = 30;
  localparam int BASE_ALIGN_W = 12;
  localparam int ROW_ALIGN_W = 3;

  // Pipeline of the span check: select, product, magnitude low and high, scale, sum
  // low, rows, maximum
  localparam int SPAN_STAGES = 8;
  localparam int FINISH_STAGES = 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef word_t [BEAT_WORDS-1:0] beat_words_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_ISSUE,
    CHECK_WAIT
  } check_state_e;

  beat_words_t words;
  assign words = beat_words_t'(i_beat_data);

  // Beat parse
  logic      [ DESC_BEAT_W-1:0] beat_r;
  logic                         error_r;
  cfg_bank_t                    desc_r;
  logic                         irq_r;
  word_t                        user_r;
  logic                         rows_ok_r;
  logic                         base_ok_r;
  logic                         scale_ok_r;
  logic                         t0_ok_r;
  logic                         pitch_ok_r;
  logic      [  MAX_ANGLES-1:0] trig_ok_r;

  logic      [       ROW_W+1:0] row_end;
  len_t                         row_count_in;
  logic      [   WORD_W-T0_W:0] t0_top;
  logic      [PITCH_CODE_W-1:0] pitch_code;

  assign row_count_in = words[W_ROWS][ROW_COUNT_LSB+:LEN_W];
  assign pitch_code = words[W_ROWS][PITCH_LSB+:PITCH_CODE_W];
  assign row_end = (ROW_W + 2)'(words[W_ROWS][ROW_W-1:0]) + (ROW_W + 2)'(row_count_in);
  assign t0_top = words[W_T0][WORD_W-1:T0_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      error_r <= 1'b0;
    end else if (i_beat_valid) begin
      beat_r  <= i_beat_last ? '0 : beat_r + 1'b1;
      error_r <= !i_beat_last && (error_r || i_beat_error);
    end
  end

  // Header
  always_ff @(posedge i_clk) begin
    if (i_beat_valid && beat_r == '0) begin
      desc_r.num_angles <= words[W_COUNT][ANGLE_W:0];
      desc_r.k <= words[W_SCALE][SCALE_W-1:0];
      desc_r.fnum <= words[W_SCALE][FNUM_LSB+:FNUM_W];
      desc_r.out_shift <= words[W_SCALE][SHIFT_LSB+:SHIFT_W];
      desc_r.t0 <= words[W_T0][T0_W-1:0];
      desc_r.first_row <= words[W_ROWS][ROW_W-1:0];
      desc_r.row_count <= row_count_in;
      desc_r.pitch <= pitch_e'(pitch_code[0]);
      desc_r.image_base <= {words[W_BASE_HIGH][AXI_ADDR_W-WORD_W-1:0], words[W_BASE_LOW]};
      desc_r.coef_set <= 1'b0;
      irq_r <= words[W_FLAGS][0];
      user_r <= words[W_USER];

      // ROW_COUNT <= 4096 follows from the sum
      rows_ok_r <= row_count_in[ROW_ALIGN_W-1:0] == '0 && row_count_in != '0
          && row_end <= (ROW_W + 2)'(MAX_SAMPLES);
      base_ok_r <= words[W_BASE_LOW][BASE_ALIGN_W-1:0] == '0;
      scale_ok_r <= words[W_SCALE][SCALE_W-1:0] != '0 && words[W_SCALE][FNUM_LSB+:FNUM_W] != '0;
      t0_ok_r <= t0_top == '0 || t0_top == '1;
      pitch_ok_r <= pitch_code inside {PITCH_CODE_W'(PITCH_FULL), PITCH_CODE_W'(PITCH_HALF)};
    end
  end

  // Angles, eight to a beat
  for (genvar a = 0; a < MAX_ANGLES; a++) begin : g_angle
    localparam int BEAT = ANGLE_BEAT_FIRST + a / ANGLES_PER_BEAT;
    localparam int WORD = 2 * (a % ANGLES_PER_BEAT);
    trig_t sin_in;
    trig_t cos_in;

    assign sin_in = words[WORD][TRIG_W-1:0];
    assign cos_in = words[WORD+1][TRIG_W-1:0];

    always_ff @(posedge i_clk) begin
      if (i_beat_valid && int'(beat_r) == BEAT) begin
        desc_r.angle[a].sin <= sin_in;
        desc_r.angle[a].cos <= cos_in;
        trig_ok_r[a] <= cos_in >= COS_MIN && cos_in <= COS_MAX
            && sin_in >= SIN_MIN && sin_in <= SIN_MAX;
      end
    end
  end

  // Window, 32 entries to a beat
  for (genvar j = 0; j < WINDOW_TAPS; j++) begin : g_window
    localparam int BEAT = WINDOW_BEAT_FIRST + j / WINDOW_PER_BEAT;
    localparam int HALF = j % WINDOW_PER_BEAT;

    always_ff @(posedge i_clk) begin
      if (i_beat_valid && int'(beat_r) == BEAT) begin
        desc_r.window[j] <= i_beat_data[16*HALF+:APOD_W];
      end
    end
  end

  // Check sequence
  check_state_e               state_r;
  logic         [ANGLE_W-1:0] index_r;
  logic                       count_ok;
  logic                       last_beat;
  logic                       read_error;

  assign last_beat  = i_beat_valid && i_beat_last;
  assign read_error = error_r || i_beat_error;
  assign count_ok   = desc_r.num_angles != '0 && desc_r.num_angles <= angle_count_t'(MAX_ANGLES);

  logic [SPAN_STAGES-1:0] span_valid_r;
  logic [SPAN_STAGES-1:0] span_last_r;
  logic [FINISH_STAGES-1:0] finish_r;
  logic issue_last;

  assign issue_last = state_r == CHECK_ISSUE && angle_count_t'(index_r) == desc_r.num_angles - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHECK_IDLE;
      index_r <= '0;
    end else begin
      case (state_r)
        CHECK_IDLE: begin
          index_r <= '0;
          if (last_beat && !read_error && count_ok) begin
            state_r <= CHECK_ISSUE;
          end
        end
        CHECK_ISSUE: begin
          index_r <= index_r + 1'b1;
          if (issue_last) begin
            state_r <= CHECK_WAIT;
          end
        end
        CHECK_WAIT: begin
          if (finish_r[FINISH_STAGES-1]) begin
            state_r <= CHECK_IDLE;
          end
        end
        default: state_r <= CHECK_IDLE;
      endcase
    end
  end

  // Span pipeline tokens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= '0;
      span_last_r  <= '0;
      finish_r     <= '0;
    end else begin
      span_valid_r <= {span_valid_r[SPAN_STAGES-2:0], state_r == CHECK_ISSUE};
      span_last_r  <= {span_last_r[SPAN_STAGES-2:0], issue_last};
      finish_r     <= {finish_r[FINISH_STAGES-2:0], span_last_r[SPAN_STAGES-1]};
    end
  end

  // Stage 1: angle select
  trig_t sel_sin_r;
  trig_t sel_cos_r;

  always_ff @(posedge i_clk) begin
    sel_sin_r <= desc_r.angle[index_r].sin;
    sel_cos_r <= desc_r.angle[index_r].cos;
  end

  // Stage 2: k * sin and the depth span of the cosine
  logic signed [SPAN_PROD_W-1:0] prod_r;
  logic signed [CPART_W-1:0] cpart_r;

  always_ff @(posedge i_clk) begin
    prod_r  <= $signed({1'b0, desc_r.k}) * sel_sin_r;
    cpart_r <= CPART_W'(sel_cos_r) * CPART_W'(NUM_DEPTHS - 1);
  end

  // Stage 3: |S| with S = (k sin + 2^10) >>> 11, or (k sin + 2^11) >>> 12 at half
  // pitch, low half. With A = k sin shifted and the round bit R, a negative S gives
  // |S| = ~A + !R, so one increment serves both signs. A is -1 and R is 1 only for
  // S = 0. The pitch selects the shift here rather than widening the product, which
  // would not meet timing.
  logic                              half_pitch;
  logic signed [       SROUND_W-1:0] slope_floor;
  logic                              slope_round;
  logic                              slope_neg;
  logic        [       SROUND_W-1:0] slope_flip;
  logic        [       SLOPE_LO_W:0] abs_lo_r;
  logic        [     SLOPE_HI_W-1:0] abs_hi_r;
  logic signed [CPART_W-TX_FRAC-1:0] cpart_hi_3_r;
  logic        [          TX_FRAC:0] cpart_lo_3_r;

  assign half_pitch = desc_r.pitch == PITCH_HALF;
  assign slope_floor = half_pitch ? SROUND_W'(prod_r >>> HALF_ROUND_SHIFT)
                                  : SROUND_W'(prod_r >>> ROUND_SHIFT);
  assign slope_round = half_pitch ? prod_r[HALF_ROUND_SHIFT-1] : prod_r[ROUND_SHIFT-1];
  assign slope_neg = slope_floor[SROUND_W-1] && !(slope_floor == '1 && slope_round);
  assign slope_flip = slope_floor ^ {SROUND_W{slope_neg}};

  always_ff @(posedge i_clk) begin
    abs_lo_r <= (SLOPE_LO_W + 1)'(slope_flip[SLOPE_LO_W-1:0])
        + (SLOPE_LO_W + 1)'(slope_round ^ slope_neg);
    abs_hi_r <= slope_flip[SROUND_W-1:SLOPE_LO_W];
    cpart_lo_3_r <= (TX_FRAC + 1)'(cpart_r[TX_FRAC-1:0]) + (TX_FRAC + 1)'(TX_ROUND_UP);
    cpart_hi_3_r <= cpart_r[CPART_W-1:TX_FRAC];
  end

  // Stage 4: |S|, high half. The cosine span takes 2^23 - 1 here, so that the rows
  // of stage 7 come out rounded up.
  logic        [SROUND_W-1:0] slope_abs_r;
  logic signed [   CPART_W:0] cpart_4_r;

  always_ff @(posedge i_clk) begin
    slope_abs_r <= {abs_hi_r + SLOPE_HI_W'(abs_lo_r[SLOPE_LO_W]), abs_lo_r[SLOPE_LO_W-1:0]};
    cpart_4_r <= {
      CPART_HI_W'(cpart_hi_3_r) + CPART_HI_W'(cpart_lo_3_r[TX_FRAC]), cpart_lo_3_r[TX_FRAC-1:0]
    };
  end

  // Stage 5: column span of the slope, over G - 1 grid columns
  logic [SPART_W-1:0] spart_r;
  logic signed [CPART_W:0] cpart_5_r;

  always_ff @(posedge i_clk) begin
    if (half_pitch) begin
      spart_r <= SPART_W'(slope_abs_r) * SPART_W'(GRID_COLUMNS - 1);
    end else begin
      spart_r <= SPART_W'(slope_abs_r) * SPART_W'(NUM_CHANNELS - 1);
    end
    cpart_5_r <= cpart_4_r;
  end

  // Stage 6: TXS of the angle, low bits
  logic        [     TX_FRAC:0] txs_lo_r;
  logic        [SPART_HI_W-1:0] spart_hi_r;
  logic signed [CPART_HI_W-1:0] cpart_hi_r;

  always_ff @(posedge i_clk) begin
    txs_lo_r   <= (TX_FRAC + 1)'(spart_r[TX_FRAC-1:0]) + (TX_FRAC + 1)'(cpart_5_r[TX_FRAC-1:0]);
    spart_hi_r <= spart_r[SPART_W-1:TX_FRAC];
    cpart_hi_r <= cpart_5_r[CPART_W:TX_FRAC];
  end

  // Stage 7: the angle's rows, ceil(TXS / 2^23)
  logic signed [ROWS_W-1:0] rows_r;

  always_ff @(posedge i_clk) begin
    rows_r <= $signed(ROWS_W'(spart_hi_r)) + ROWS_W'(cpart_hi_r) + ROWS_W'(txs_lo_r[TX_FRAC]);
  end

  // Stage 8: TX_ROWS, the maximum over the used angles. The rows of the maximum TXS
  // are the maximum of the rows, because rounding up keeps the order.
  logic [ROWS_W-1:0] tx_rows_r;
  logic              rows_above;

  assign rows_above = (ROWS_W + 1)'(rows_r) > $signed({1'b0, tx_rows_r});

  always_ff @(posedge i_clk) begin
    if (state_r == CHECK_IDLE) begin
      tx_rows_r <= '0;
    end else if (span_valid_r[SPAN_STAGES-2] && rows_above) begin
      tx_rows_r <= unsigned'(rows_r);
    end
  end

  // Used angles' code checks
  logic [MAX_ANGLES-1:0] used;
  logic trig_ok_all_r;

  always_comb begin
    for (int a = 0; a < MAX_ANGLES; a++) begin
      used[a] = angle_count_t'(a) < desc_r.num_angles;
    end
  end

  always_ff @(posedge i_clk) begin
    trig_ok_all_r <= (trig_ok_r | ~used) == '1;
  end

  // Finish 1: fit and room
  logic room_fit_r;
  logic [ROOM_W-1:0] room_r;

  always_ff @(posedge i_clk) begin
    room_fit_r <= tx_rows_r <= ROWS_W'(SPAN_LIMIT);
    room_r     <= ROOM_W'(SPAN_LIMIT) - ROOM_W'(tx_rows_r);
  end

  // Finish 2: (496 - TX_ROWS) * FNUM
  logic [BOUND_W-1:0] bound_r;
  logic room_fit_2_r;

  always_ff @(posedge i_clk) begin
    bound_r      <= BOUND_W'(room_r) * BOUND_W'(desc_r.fnum);
    room_fit_2_r <= room_fit_r;
  end

  // Finish 3: verdict
  logic span_ok;
  assign span_ok = room_fit_2_r && KLIM_W'(desc_r.k) <= {bound_r, K_BOUND_SHIFT'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_verdict_valid <= 1'b0;
    end else begin
      o_verdict_valid <= (last_beat && (read_error || !count_ok)) || finish_r[FINISH_STAGES-2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_beat) begin
      o_read_error <= read_error;
      o_count_ok   <= count_ok;
    end
    if (finish_r[FINISH_STAGES-2]) begin
      o_accept <= span_ok && trig_ok_all_r && rows_ok_r && base_ok_r && scale_ok_r && t0_ok_r
          && pitch_ok_r;
    end
  end

  assign o_desc = desc_r;
  assign o_irq  = irq_r;
  assign o_user = user_r;

  // Assertions

  // Beats of a descriptor come while no check runs, and the last is the eighth
  a_beat_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> state_r == CHECK_IDLE)
  else $error("descriptor beat during a check");

  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat_valid |-> i_beat_last == (int'(beat_r) == DESC_BEATS - 1))
  else $error("descriptor burst of the wrong length");

  // One verdict for each last beat
  logic verdict_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_due_r <= 1'b0;
    end else if (last_beat) begin
      verdict_due_r <= 1'b1;
    end else if (o_verdict_valid) begin
      verdict_due_r <= 1'b0;
    end
  end

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_verdict_valid |-> verdict_due_r && !last_beat)
  else $error("descriptor verdict without a descriptor");

endmodule
