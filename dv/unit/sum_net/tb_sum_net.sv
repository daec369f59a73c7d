// Summing network test: random contributions and column tags against a direct sum.
// The array's tag patterns of both pitches come from the model's column membership.

module tb_sum_net;
  import cbf_pkg::*;

  localparam int LATENCY = SUM_LATENCY;
  localparam int BEATS = 6000;

  import "DPI-C" function int tb_in_column(
    input int channels,
    input int pitch,
    input int element,
    input int column
  );

  logic                                         clk = 1'b0;
  logic                                         rst_n;
  logic                                         in_valid;
  beat_ctx_t                                    in_ctx;
  contrib_t  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] in_contrib;
  col_sel_e  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] in_sel;
  logic                                         out_valid;
  beat_ctx_t                                    out_ctx;
  tree_t     [NUM_DEPTHS-1:0][             1:0] out_sum;

  always #1 clk = ~clk;

  cbf_sum_net u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_ctx    (in_ctx),
      .i_contrib(in_contrib),
      .i_sel    (in_sel),
      .o_valid  (out_valid),
      .o_ctx    (out_ctx),
      .o_sum    (out_sum)
  );

  // Random numbers
  typedef longint unsigned u64_t;

  u64_t rng_state;

  function automatic u64_t next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rand_below(input int n);
    return int'(next_rand() % u64_t'(n));
  endfunction

  // Expected sums
  typedef struct {
    beat_ctx_t ctx;
    longint total[NUM_DEPTHS][2];
    longint cycle;
  } expect_t;

  expect_t expected[$];
  longint cycle = 0;
  int beats_out = 0;
  int errors = 0;
  longint max_sum = 0;
  longint min_sum = 0;

  // The checker samples a beat one edge after the cycle it is presented in
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    expect_t e;
    if (rst_n && out_valid) begin
      beats_out++;
      if (expected.size() == 0) begin
        $error("output beat with none expected");
        errors++;
      end else begin
        e = expected.pop_front();
        if (out_ctx != e.ctx) begin
          $error("context mismatch at pair %0d", out_ctx.pair);
          errors++;
        end
        if (cycle != e.cycle + longint'(LATENCY) + 1) begin
          $error("latency %0d, expected %0d", cycle - e.cycle - 1, LATENCY);
          errors++;
        end
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < 2; t++) begin
            if (longint'(out_sum[d][t]) != e.total[d][t]) begin
              if (errors < 20) begin
                $error("depth %0d column %0d: got %0d expected %0d", d, t, out_sum[d][t],
                       e.total[d][t]);
              end
              errors++;
            end
          end
        end
      end
    end
  end

  // Column tags of one depth: the array's pattern for a pair and half, with the
  // grid columns of the pair taken from the model, or a random one with at most
  // APERTURE slices per column
  int pattern_low [2] = '{0, 0};
  int pattern_high[2] = '{0, 0};

  function automatic void array_sel(input int pair, input int pitch, input int odd,
                                    output col_sel_e sel[NUM_CHANNELS]);
    int low_column = (pitch == 0) ? pair : 2 * pair + odd;
    int high_column = (pitch == 0) ? pair + NUM_PAIRS : 2 * (pair + NUM_PAIRS) + odd;
    for (int e = 0; e < NUM_CHANNELS; e++) begin
      bit low = tb_in_column(NUM_CHANNELS, pitch, e, low_column) != 0;
      bit high = tb_in_column(NUM_CHANNELS, pitch, e, high_column) != 0;
      if (low && high) begin
        $error("element %0d lies in both columns of pair %0d, pitch %0d, half %0d", e, pair, pitch,
               odd);
        errors++;
      end
      sel[e] = low ? COL_LOW : high ? COL_HIGH : COL_IDLE;
      if (low) pattern_low[odd]++;
      if (high) pattern_high[odd]++;
    end
  endfunction

  function automatic void make_sel(input int pair, input int mode, input int pitch, input int odd,
                                   output col_sel_e sel[NUM_CHANNELS]);
    int low = 0;
    int high = 0;
    if (mode == 0) begin
      array_sel(pair, pitch, odd, sel);
      return;
    end
    for (int e = 0; e < NUM_CHANNELS; e++) begin
      sel[e] = col_sel_e'(rand_below(3));
      if (sel[e] == COL_LOW && ++low > APERTURE) sel[e] = COL_IDLE;
      if (sel[e] == COL_HIGH && ++high > APERTURE) sel[e] = COL_IDLE;
    end
  endfunction

  function automatic contrib_t make_contrib(input int mode);
    case (mode)
      0: return contrib_t'(next_rand());
      1: return {1'b1, {(CONTRIB_W - 1) {1'b0}}};
      2: return {1'b0, {(CONTRIB_W - 1) {1'b1}}};
      default: return contrib_t'(rand_below(7) - 3);
    endcase
  endfunction

  // Tag modes: 0 the array's pattern at every depth, 1 random and the same at every
  // depth, 2 random per depth, 3 the array's pattern of another pair per depth.
  // The array drives the same tags at every depth, but each depth's trees must
  // take only their own copy.
  task automatic send_beat(input int pair, input int sel_mode, input int value_mode,
                           input int pitch, input int odd);
    col_sel_e sel[NUM_DEPTHS][NUM_CHANNELS];
    col_sel_e [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] sel_packed;
    contrib_t [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] contrib;
    beat_ctx_t ctx;
    expect_t e;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      case (sel_mode)
        0: make_sel(pair, 0, pitch, odd, sel[d]);
        1: begin
          if (d == 0) make_sel(pair, 1, pitch, odd, sel[d]);
          else sel[d] = sel[0];
        end
        2: make_sel(pair, 1, pitch, odd, sel[d]);
        default: make_sel(rand_below(NUM_PAIRS), 0, 1, rand_below(2), sel[d]);
      endcase
    end
    ctx = beat_ctx_t'({next_rand(), next_rand()});
    ctx.pair = pair_t'(pair);
    ctx.band.pitch = pitch_e'(pitch);
    ctx.band.odd = 1'(odd);
    e.ctx = ctx;
    e.cycle = cycle;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      e.total[d][0] = 0;
      e.total[d][1] = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        contrib[d][ch] = make_contrib(value_mode);
        if (sel[d][ch] == COL_LOW) e.total[d][0] += longint'(contrib[d][ch]);
        if (sel[d][ch] == COL_HIGH) e.total[d][1] += longint'(contrib[d][ch]);
      end
      for (int t = 0; t < 2; t++) begin
        if (e.total[d][t] > max_sum) max_sum = e.total[d][t];
        if (e.total[d][t] < min_sum) min_sum = e.total[d][t];
      end
    end
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_packed[d][ch] = sel[d][ch];
    end
    in_sel     <= sel_packed;
    in_valid   <= 1'b1;
    in_ctx     <= ctx;
    in_contrib <= contrib;
    expected.push_back(e);
    @(posedge clk);
  endtask

  initial begin
    automatic int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ u64_t'(seed);
    void'(next_rand());

    rst_n      = 1'b0;
    in_valid   = 1'b0;
    in_ctx     = '0;
    in_contrib = '0;
    in_sel     = '{default: '{default: COL_IDLE}};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Extremes: every selected slice at the most negative, then the most positive
    // value, over a full-pitch band and both halves of a half-pitch band
    for (int value_mode = 1; value_mode <= 2; value_mode++) begin
      for (int p = 0; p < NUM_PAIRS; p++) send_beat(p, 0, value_mode, 0, 0);
      for (int odd = 0; odd < 2; odd++) begin
        for (int p = 0; p < NUM_PAIRS; p++) send_beat(p, 0, value_mode, 1, odd);
      end
    end

    // Random beats, mostly back to back
    for (int n = 0; n < BEATS; n++) begin
      automatic int pitch = rand_below(2);
      send_beat(rand_below(NUM_PAIRS), rand_below(4), rand_below(4) == 0 ? rand_below(4) : 0, pitch,
                pitch * rand_below(2));
      // Idle cycles carry junk that must not reach the sums
      if (rand_below(8) == 0) begin
        repeat (1 + rand_below(
            3
        )) begin
          in_valid   <= 1'b0;
          in_sel     <= '{default: '{default: COL_HIGH}};
          in_contrib <= '{default: contrib_t'(next_rand())};
          @(posedge clk);
        end
      end
    end
    in_valid <= 1'b0;
    repeat (LATENCY + 3) @(posedge clk);

    if (expected.size() != 0) begin
      $error("%0d output beats missing", expected.size());
      errors++;
    end
    $display("sum_net: %0d beats checked, sums from %0d to %0d", beats_out, min_sum, max_sum);
    $display("  array pattern slices per column: half 0 low %0d high %0d, half 1 low %0d high %0d",
             pattern_low[0], pattern_high[0], pattern_low[1], pattern_high[1]);
    // The columns of the second half take the element at +HALF_APERTURE and not the
    // one at -HALF_APERTURE, which only the model's membership tells apart here
    if (pattern_low[1] == 0 || pattern_high[1] == 0) begin
      $error("no half-pitch beat of the second half with the array's pattern");
      errors++;
    end
    // A full aperture of the most negative contribution is the extreme of the format
    if (min_sum != -(longint'(APERTURE) << (CONTRIB_W - 1))) begin
      $error("the most negative column sum was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL sum_net: %0d errors", errors);
    $display("PASS sum_net");
    $finish;
  end

endmodule
