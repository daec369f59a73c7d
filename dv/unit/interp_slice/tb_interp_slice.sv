// Interpolation array test: every slice and depth against the model's delay,
// coefficient, filter and weight steps and its column membership at both pitches,
// with a channel buffer of fixed content per segment

module tb_interp_slice;
  import cbf_pkg::*;

  localparam int LATENCY = INTERP_LATENCY;
  localparam int RD_LATENCY = 2;
  localparam int BEATS = (NUM_CHANNELS > 16) ? 8_000 : 24_000;
  localparam int SEGMENTS = 12;
  localparam int BANDS_PER_SEGMENT = (BEATS / SEGMENTS + NUM_PAIRS - 1) / NUM_PAIRS;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam int COEF_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN = -(1 << (COEF_W - 1));
  localparam int WEIGHT_MAX = (1 << APOD_W) - 1;
  localparam int STEP_MAX = 1 << (RX_FRAC - 1);  // half a sample per row
  localparam int COEF_RANDOM = 0;

  import "DPI-C" function void tb_set_coef(
    input int bank,
    input int set,
    input int tap,
    input int value
  );
  import "DPI-C" function int tb_phase_coef(
    input int bank,
    input int phase,
    input int tap
  );
  import "DPI-C" function int tb_t64(
    input int base,
    input int rx
  );
  import "DPI-C" function int tb_interp(
    input int samples[NUM_TAPS],
    input int coefs  [NUM_TAPS]
  );
  import "DPI-C" function int tb_contrib(
    input int y,
    input int w
  );
  import "DPI-C" function int tb_in_column(
    input int channels,
    input int pitch,
    input int element,
    input int column
  );
  import "DPI-C" function longint tb_weight_split_errors();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  logic                                             in_valid = 1'b0;
  beat_ctx_t                                        in_ctx = '0;
  base_t       [  NUM_DEPTHS-1:0][             1:0] in_base = '0;
  dly_entry_t  [    APERTURE-1:0][  NUM_DEPTHS-1:0] in_ring = '0;
  coef_table_t [             1:0]                   coef = '0;
  logic        [             1:0]                   bank_set = '0;
  logic                                             rd_valid;
  block_t      [NUM_CHANNELS-1:0]                   rd_block;
  sample_t     [NUM_CHANNELS-1:0][  BUF_WINDOW-1:0] rd_data;
  logic                                             out_valid;
  beat_ctx_t                                        out_ctx;
  contrib_t    [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] out_contrib;
  col_sel_e    [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] out_sel;
  logic                                             read_done;

  cbf_interp_array u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_ctx      (in_ctx),
      .i_base     (in_base),
      .i_ring     (in_ring),
      .i_coef_set (coef),
      .i_bank_set (bank_set),
      .o_rd_valid (rd_valid),
      .o_rd_block (rd_block),
      .i_rd_data  (rd_data),
      .o_valid    (out_valid),
      .o_ctx      (out_ctx),
      .o_contrib  (out_contrib),
      .o_sel      (out_sel),
      .o_read_done(read_done)
  );

  // Channel buffer model, content fixed while beats are in flight
  sample_t                                    buffer  [NUM_CHANNELS] [BUF_DEPTH];
  sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] window_r[  RD_LATENCY];

  always @(posedge clk) begin
    automatic sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] window;
    if (rd_valid) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int i = 0; i < BUF_WINDOW; i++) begin
          window[ch][i] = buffer[ch][(BUF_BLOCK*int'(rd_block[ch])+i)%BUF_DEPTH];
        end
      end
      window_r[0] <= window;
    end
    for (int stage = 1; stage < RD_LATENCY; stage++) window_r[stage] <= window_r[stage-1];
  end

  assign rd_data = window_r[RD_LATENCY-1];

  // Expected results, in beat order
  beat_ctx_t                                      exp_ctx_q              [         $];
  col_sel_e  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] exp_sel_q              [         $];
  contrib_t  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] exp_contrib_q          [         $];
  block_t    [NUM_CHANNELS-1:0]                   exp_block_q            [         $];
  logic      [NUM_CHANNELS-1:0]                   exp_active_q           [         $];
  logic                                           exp_final_q            [         $];
  longint                                         exp_cycle_q            [         $];

  longint                                         cycle = 0;
  int                                             errors = 0;
  int                                             beats_checked = 0;
  int                                             bands_sent = 0;
  int                                             read_dones = 0;
  logic                                           last_read_final = 1'b0;
  logic      [  RD_LATENCY-1:0]                   final_read_r = '0;

  // Corners that the stimulus must reach. A filter is live when one of its taps is
  // read; the chain's extremes are six taps of -8192 or 8191 times -2048,
  // weighted by 1023.
  int                                             phase_seen             [NUM_PHASES];
  int                                             phase_random_live      [NUM_PHASES];
  int                                             coef_mode = 0;
  int                                             interp_top;
  int                                             interp_bottom;
  int                                             contrib_top;
  int                                             contrib_bottom;
  int                                             taps_read = 0;
  int                                             taps_before_zero = 0;
  int                                             taps_past_length = 0;
  int                                             window_wraps = 0;
  int                                             widest_span = 0;
  int                                             contrib_max = 0;
  int                                             contrib_min = 0;
  int                                             interp_max = 0;
  int                                             interp_min = 0;
  int                                             half_beats             [         2];
  int                                             edge_serving           [         2];
  int                                             need_empty_bands = 0;
  int                                             need_tight_bands = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Column of a channel from the model's membership of the pair's two grid columns
  function automatic col_sel_e column_of(int ch, int pair, int pitch, int odd);
    int low_column = (pitch == 0) ? pair : 2 * pair + odd;
    int high_column = (pitch == 0) ? pair + NUM_PAIRS : 2 * (pair + NUM_PAIRS) + odd;
    bit low = tb_in_column(NUM_CHANNELS, pitch, ch, low_column) != 0;
    bit high = tb_in_column(NUM_CHANNELS, pitch, ch, high_column) != 0;
    if (low && high) fail($sformatf("channel %0d in both columns of pair %0d", ch, pair));
    return low ? COL_LOW : high ? COL_HIGH : COL_IDLE;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int sample_value(int mode);
    case (mode)
      0: return rand_range(SAMPLE_MIN, SAMPLE_MAX);
      1: return (($urandom % 2) != 0) ? SAMPLE_MIN : SAMPLE_MAX;
      2: return SAMPLE_MIN;
      3: return SAMPLE_MAX;
      default: return rand_range(-64, 64);
    endcase
  endfunction

  function automatic int coef_value(int mode);
    case (mode)
      0: return rand_range(COEF_MIN, COEF_MAX);
      1: return (($urandom % 2) != 0) ? COEF_MIN : COEF_MAX;
      2: return COEF_MIN;
      3: return COEF_MAX;
      default: return rand_range(-300, 1100);
    endcase
  endfunction

  function automatic int weight_value();
    int pick = int'($urandom % 8);
    if (pick < 2) return WEIGHT_MAX;
    if (pick == 2) return 0;
    return rand_range(0, WEIGHT_MAX);
  endfunction

  // Expected result of one beat as driven now
  function automatic void expect_beat();
    beat_ctx_t ctx = in_ctx;
    col_sel_e [NUM_CHANNELS-1:0] sel;
    col_sel_e [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] depth_sel;
    contrib_t [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] contrib;
    block_t [NUM_CHANNELS-1:0] block;
    logic [NUM_CHANNELS-1:0] active;
    int length = int'(ctx.band.length);
    int pos_off = int'(ctx.band.pos_off);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int col;
      int ring = ch % APERTURE;
      int first_row;
      int first_pos;
      int rows[NUM_DEPTHS];
      sel[ch] = column_of(ch, int'(ctx.pair), int'(ctx.band.pitch), int'(ctx.band.odd));
      active[ch] = sel[ch] != COL_IDLE;
      if (active[ch] && (ch - int'(ctx.pair) - ((sel[ch] == COL_HIGH) ? NUM_PAIRS : 0)
                         == (ctx.band.odd ? HALF_APERTURE : -HALF_APERTURE))) begin
        edge_serving[ctx.band.odd]++;
      end
      block[ch] = '0;
      for (int depth = 0; depth < NUM_DEPTHS; depth++) contrib[depth][ch] = '0;
      if (!active[ch]) continue;
      col = (sel[ch] == COL_HIGH) ? 1 : 0;
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        int t = tb_t64(int'(in_base[depth][col]), int'(in_ring[ring][depth].rx));
        int n = t >>> DELAY_FRAC;
        int phase = t & (NUM_PHASES - 1);
        int s[NUM_TAPS];
        int h[NUM_TAPS];
        int y;
        int a;
        bit live = 1'b0;
        rows[depth] = n;
        phase_seen[phase]++;
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          int row = n - TAP_LEAD + tap;
          if (row < 0) begin
            s[tap] = 0;
            taps_before_zero++;
          end else if (row >= length) begin
            s[tap] = 0;
            taps_past_length++;
          end else begin
            s[tap] = int'(buffer[ch][(row+pos_off)%BUF_DEPTH]);
            taps_read++;
            live = 1'b1;
          end
          h[tap] = tb_phase_coef(int'(ctx.band.bank), phase, tap);
        end
        if (live && coef_mode == COEF_RANDOM) phase_random_live[phase]++;
        y = tb_interp(s, h);
        a = tb_contrib(y, int'(in_ring[ring][depth].weight));
        if (y >= (1 << (INTERP_W - 1)) || y < -(1 << (INTERP_W - 1))) begin
          fail($sformatf("model sample %0d outside %0d bits", y, INTERP_W));
        end
        if (a >= (1 << (CONTRIB_W - 1)) || a < -(1 << (CONTRIB_W - 1))) begin
          fail($sformatf("model contribution %0d outside %0d bits", a, CONTRIB_W));
        end
        if (y > interp_max) interp_max = y;
        if (y < interp_min) interp_min = y;
        if (a > contrib_max) contrib_max = a;
        if (a < contrib_min) contrib_min = a;
        contrib[depth][ch] = contrib_t'(a);
      end
      first_row = rows[0] - TAP_LEAD;
      first_pos = ((first_row + pos_off) % BUF_DEPTH + BUF_DEPTH) % BUF_DEPTH;
      block[ch] = block_t'(first_pos / BUF_BLOCK);
      if (first_pos / BUF_BLOCK == BUF_BLOCKS - 1) window_wraps++;
      if (rows[NUM_DEPTHS-1] - rows[0] + NUM_TAPS > widest_span) begin
        widest_span = rows[NUM_DEPTHS-1] - rows[0] + NUM_TAPS;
      end
    end
    for (int depth = 0; depth < NUM_DEPTHS; depth++) depth_sel[depth] = sel;
    half_beats[ctx.band.odd]++;
    exp_ctx_q.push_back(ctx);
    exp_sel_q.push_back(depth_sel);
    exp_contrib_q.push_back(contrib);
    exp_block_q.push_back(block);
    exp_active_q.push_back(active);
    exp_final_q.push_back(ctx.final_cycle);
    exp_cycle_q.push_back(cycle);
  endfunction

  // Delays of one beat: each column's base and each ring position's receive delay
  // rise by at most half a sample per depth, as the geometry guarantees. The steepest
  // slope adds one extra step of 1/256 to each, as rounding can.
  function automatic void make_delays(int length, int slope_mode, bit outside,
                                      output base_t [NUM_DEPTHS-1:0][1:0] base_out,
                                      output dly_entry_t [APERTURE-1:0][NUM_DEPTHS-1:0] ring_out);
    int target;
    int rx_start;
    int pick = int'($urandom % 20);
    if (outside) target = (pick < 10) ? rand_range(-4300, -40) : rand_range(length + 40, 11200);
    else if (pick < 12) target = rand_range(-12, length + 12);
    else if (pick < 17) target = rand_range(-200, length + 200);
    else target = rand_range(-4300, 11200);
    rx_start = rand_range(0, 3000 << RX_FRAC);
    for (int col = 0; col < 2; col++) begin
      int base = (target << RX_FRAC) - rx_start - (20 << RX_FRAC) + rand_range(-512, 512);
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        base_out[depth][col] = base_t'(base);
        case (slope_mode)
          0: base += rand_range(0, STEP_MAX);
          1: base += STEP_MAX + ((depth == 0) ? 1 : 0);
          default: base += 0;
        endcase
      end
    end
    for (int ring = 0; ring < APERTURE; ring++) begin
      int rx = rx_start + rand_range(0, 40 << RX_FRAC);
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        ring_out[ring][depth].rx = rx_t'(rx);
        ring_out[ring][depth].weight = apod_t'(weight_value());
        case (slope_mode)
          0: rx += rand_range(0, STEP_MAX);
          1: rx += STEP_MAX + ((depth == 0) ? 1 : 0);
          default: rx += 0;
        endcase
      end
    end
  endfunction

  // Sample and coefficient modes of the first segments reach the product corners
  localparam int PLANNED = 8;
  localparam int SAMPLE_PLAN[PLANNED] = '{0, 1, 2, 3, 2, 3, 4, 0};
  localparam int COEF_PLAN[PLANNED] = '{0, 1, 2, 2, 3, 3, 4, 4};

  // Both coefficient sets are drawn anew, and the first segments give the banks
  // every pairing of sets, shared ones included
  function automatic void fill_segment(int segment);
    int sample_mode = (segment < PLANNED) ? SAMPLE_PLAN[segment] : int'($urandom % 5);
    coef_mode = (segment < PLANNED) ? COEF_PLAN[segment] : int'($urandom % 5);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int pos = 0; pos < BUF_DEPTH; pos++)
      buffer[ch][pos] = sample_t'(sample_value(sample_mode));
    end
    for (int epoch_set = 0; epoch_set < 2; epoch_set++) begin
      for (int set = 0; set < COEF_SETS; set++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          coef[epoch_set][set][tap] = coef_t'(coef_value(coef_mode));
        end
      end
    end
    bank_set = (segment < 4) ? 2'(segment) : 2'($urandom);
    for (int bank = 0; bank < 2; bank++) begin
      for (int set = 0; set < COEF_SETS; set++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          tb_set_coef(bank, set, tap, int'(coef[bank_set[bank]][set][tap]));
        end
      end
    end
  endfunction

  // The chain's extremes, from the model
  function automatic void find_extremes();
    int samples[NUM_TAPS];
    int coefs  [NUM_TAPS];
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      samples[tap] = SAMPLE_MIN;
      coefs[tap]   = COEF_MIN;
    end
    interp_top  = tb_interp(samples, coefs);
    contrib_top = tb_contrib(interp_top, WEIGHT_MAX);
    for (int tap = 0; tap < NUM_TAPS; tap++) samples[tap] = SAMPLE_MAX;
    interp_bottom  = tb_interp(samples, coefs);
    contrib_bottom = tb_contrib(interp_bottom, WEIGHT_MAX);
  endfunction

  function automatic len_t band_length();
    int pick = int'($urandom % 10);
    if (pick < 4) return len_t'(rand_range(1, MAX_SAMPLES));
    if (pick < 6) return len_t'(rand_range(1, 40));
    if (pick < 7) return len_t'(MAX_SAMPLES);
    return len_t'(rand_range(1, 600));
  endfunction

  // Beats of a band planned ahead, both halves of a half-pitch band
  base_t      [NUM_DEPTHS-1:0][           1:0] plan_base[2][NUM_PAIRS];
  dly_entry_t [  APERTURE-1:0][NUM_DEPTHS-1:0] plan_ring[2][NUM_PAIRS];

  // Rows inside [0, L) that the taps of the beat's weighted, serving slices read
  function automatic void widen_rows(
      int length, int pair, int pitch, int odd, input base_t [NUM_DEPTHS-1:0][1:0] base,
      input dly_entry_t [APERTURE-1:0][NUM_DEPTHS-1:0] ring, inout int low, inout int high);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      col_sel_e sel = column_of(ch, pair, pitch, odd);
      if (sel == COL_IDLE) continue;
      for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
        int t;
        int first;
        int last;
        if (ring[ch%APERTURE][depth].weight == '0) continue;
        t = tb_t64(int'(base[depth][sel==COL_HIGH]), int'(ring[ch%APERTURE][depth].rx));
        first = (t >>> DELAY_FRAC) - TAP_LEAD;
        last = first + NUM_TAPS - 1;
        if (first < 0) first = 0;
        if (last > length - 1) last = length - 1;
        if (first > last) continue;
        if (first < low) low = first;
        if (last > high) high = last;
      end
    end
  endfunction

  // Stimulus: bands of NUM_PAIRS beats, mostly back to back. A half-pitch band is
  // two such half-bands that differ only in odd, and both carry the rows of the
  // whole band, exactly as their taps need them or with some rows to spare. Some
  // bands lie wholly before time zero or past the acquisition and read no row.
  task automatic run_band(int slope_mode, int beats, int pitch);
    band_t band;
    int halves = (pitch == 0) ? 1 : 2;
    bit outside = ($urandom % 16) == 0;
    int low = MAX_SAMPLES;
    int high = -1;
    band.bank      = 1'($urandom);
    band.tag       = tag_t'($urandom);
    band.angle     = ANGLE_W'($urandom);
    band.role      = role_e'($urandom % 4);
    band.pitch     = pitch_e'(pitch);
    band.odd       = 1'b0;
    band.row       = row_t'($urandom);
    band.img_row   = row_t'($urandom);
    band.tile_band = tile_band_t'($urandom);
    band.length    = band_length();
    band.pos_off   = pos_t'($urandom);
    band.last      = 1'($urandom);
    for (int odd = 0; odd < halves; odd++) begin
      for (int pair = 0; pair < beats; pair++) begin
        make_delays(int'(band.length), slope_mode, outside, plan_base[odd][pair],
                    plan_ring[odd][pair]);
        widen_rows(int'(band.length), pair, pitch, odd, plan_base[odd][pair], plan_ring[odd][pair],
                   low, high);
      end
    end
    if (low > high) begin
      band.need_empty = 1'b1;
      band.need_low   = row_t'($urandom);
      band.need_high  = row_t'($urandom);
      need_empty_bands++;
    end else begin
      band.need_empty = 1'b0;
      if (($urandom % 2) == 0) begin
        need_tight_bands++;
      end else begin
        low  = (low > 3) ? low - rand_range(0, 3) : 0;
        high = (high + 3 < int'(band.length)) ? high + rand_range(0, 3) : int'(band.length) - 1;
      end
      band.need_low  = row_t'(low);
      band.need_high = row_t'(high);
    end

    for (int odd = 0; odd < halves; odd++) begin
      band.odd = 1'(odd);
      for (int pair = 0; pair < beats; pair++) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_ctx.band = band;
        in_ctx.pair = pair_t'(pair);
        in_ctx.first = pair == 0;
        in_ctx.final_cycle = pair == NUM_PAIRS - 1;
        in_base = plan_base[odd][pair];
        in_ring = plan_ring[odd][pair];
        expect_beat();
      end
      if (beats < NUM_PAIRS) return;
      bands_sent++;
      if (odd + 1 < halves && ($urandom % 4) != 0) continue;
      @(negedge clk);
      in_valid = 1'b0;
      in_ring  = '0;
      in_base  = '0;
      if (($urandom % 4) == 0) repeat (rand_range(1, 5)) @(negedge clk);
    end
  endtask

  // Checker
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      final_read_r <= '0;
    end else begin
      // Read done comes with the band's last window, not with its request
      last_read_final = 1'b0;
      if (read_done !== final_read_r[RD_LATENCY-1]) begin
        fail($sformatf(
             "o_read_done %0b, last window returned %0b", read_done, final_read_r[RD_LATENCY-1]));
      end
      if (read_done) read_dones++;
      if (rd_valid) begin
        if (exp_block_q.size() == 0) begin
          fail("buffer read with no beat in flight");
        end else begin
          automatic block_t [NUM_CHANNELS-1:0] block = exp_block_q.pop_front();
          automatic logic   [NUM_CHANNELS-1:0] active = exp_active_q.pop_front();
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (active[ch] && rd_block[ch] !== block[ch]) begin
              fail($sformatf("channel %0d read block %0d, expected %0d", ch, rd_block[ch], block[ch]
                   ));
            end
          end
          last_read_final = exp_final_q.pop_front();
        end
      end
      final_read_r <= {final_read_r[RD_LATENCY-2:0], last_read_final};
      if (out_valid) begin
        if (exp_ctx_q.size() == 0) begin
          fail("o_valid with no beat in flight");
        end else begin
          automatic beat_ctx_t ctx = exp_ctx_q.pop_front();
          automatic col_sel_e [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] sel = exp_sel_q.pop_front();
          automatic
          contrib_t [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0]
          contrib = exp_contrib_q.pop_front();
          automatic longint sent = exp_cycle_q.pop_front();
          if (cycle - sent != longint'(LATENCY))
            fail($sformatf("latency %0d, expected %0d", cycle - sent, LATENCY));
          if (out_ctx !== ctx) fail($sformatf("context %h, expected %h", out_ctx, ctx));
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              if (out_sel[depth][ch] !== sel[depth][ch]) begin
                fail($sformatf(
                     "pair %0d half %0d channel %0d depth %0d select %0d, expected %0d",
                     ctx.pair,
                     ctx.band.odd,
                     ch,
                     depth,
                     out_sel[depth][ch],
                     sel[depth][ch]
                     ));
              end
            end
            for (int depth = 0; depth < NUM_DEPTHS; depth++) begin
              if (out_contrib[depth][ch] !== contrib[depth][ch]) begin
                fail($sformatf(
                     "pair %0d channel %0d depth %0d contribution %0d, expected %0d",
                     ctx.pair,
                     ch,
                     depth,
                     $signed(
                         out_contrib[depth][ch]
                     ),
                     $signed(
                         contrib[depth][ch]
                     )
                     ));
              end
            end
          end
        end
        beats_checked++;
      end
    end
  end

  function automatic void flush_expected();
    exp_ctx_q.delete();
    exp_sel_q.delete();
    exp_contrib_q.delete();
    exp_block_q.delete();
    exp_active_q.delete();
    exp_final_q.delete();
    exp_cycle_q.delete();
  endfunction

  initial begin
    automatic int seed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      phase_seen[phase] = 0;
      phase_random_live[phase] = 0;
    end
    find_extremes();
    half_beats   = '{0, 0};
    edge_serving = '{0, 0};

    // The slice's weight split against the contract's product, for every
    // interpolated sample and weight
    begin
      automatic longint split_errors = tb_weight_split_errors();
      if (split_errors != 0)
        fail($sformatf("weight split differs from the contract %0d times", split_errors));
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      @(negedge clk);
      fill_segment(segment);
      for (int band = 0; band < BANDS_PER_SEGMENT; band++) begin
        run_band(int'($urandom % 3), NUM_PAIRS, int'($urandom % 2));
      end
      repeat (LATENCY + 4) @(negedge clk);
      if (exp_ctx_q.size() != 0)
        fail($sformatf("%0d beats missing after segment", exp_ctx_q.size()));
    end

    // Reset in the middle of a band: nothing of it may come out afterwards
    fill_segment(0);
    run_band(0, NUM_PAIRS / 2, 0);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    flush_expected();
    repeat (LATENCY + 4) @(negedge clk);
    run_band(0, NUM_PAIRS, 1);
    repeat (LATENCY + 4) @(negedge clk);

    // Every corner reached
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (phase_seen[phase] == 0) fail($sformatf("phase %0d never used", phase));
      if (phase_random_live[phase] == 0) begin
        fail($sformatf("phase %0d never read a tap under random coefficients", phase));
      end
    end
    if (taps_before_zero == 0) fail("no tap before row 0");
    if (taps_past_length == 0) fail("no tap past the length");
    if (window_wraps == 0) fail("no window wrapping around the buffer");
    if (widest_span != NUM_DEPTHS + NUM_TAPS) fail($sformatf("widest span %0d", widest_span));
    if (interp_max != interp_top || interp_min != interp_bottom) begin
      fail($sformatf(
           "interpolated samples reached %0d to %0d of %0d to %0d",
           interp_min,
           interp_max,
           interp_bottom,
           interp_top
           ));
    end
    if (contrib_max != contrib_top || contrib_min != contrib_bottom) begin
      fail($sformatf(
           "contributions reached %0d to %0d of %0d to %0d",
           contrib_min,
           contrib_max,
           contrib_bottom,
           contrib_top
           ));
    end
    if (read_dones != bands_sent)
      fail($sformatf("%0d read done pulses for %0d bands", read_dones, bands_sent));
    if (half_beats[1] == 0) fail("no beat of a second half-band");
    if (edge_serving[0] == 0 || edge_serving[1] == 0) begin
      fail($sformatf(
           "aperture edges served %0d times at half 0 and %0d at half 1",
           edge_serving[0],
           edge_serving[1]
           ));
    end
    if (need_empty_bands == 0 || need_tight_bands == 0) begin
      fail($sformatf(
           "%0d bands without rows, %0d with exactly their rows", need_empty_bands, need_tight_bands
           ));
    end

    $display(
        "interp_slice: %0d beats of %0d bands checked at %0d channels x %0d depths, latency %0d",
        beats_checked, bands_sent, NUM_CHANNELS, NUM_DEPTHS, LATENCY);
    $display(
        "  taps read %0d, before row 0 %0d, past length %0d, window wraps %0d, widest span %0d",
        taps_read, taps_before_zero, taps_past_length, window_wraps, widest_span);
    $display("  interpolated %0d to %0d, contributions %0d to %0d", interp_min, interp_max,
             contrib_min, contrib_max);
    $display("  beats of half 0 %0d, half 1 %0d; aperture edges served %0d and %0d", half_beats[0],
             half_beats[1], edge_serving[0], edge_serving[1]);
    $display("  bands without rows %0d, with exactly their rows %0d", need_empty_bands,
             need_tight_bands);
    $display("  live filters under random coefficients: phase 0 %0d, 32 %0d, 33 %0d, 63 %0d",
             phase_random_live[0], phase_random_live[NUM_PHASES/2],
             phase_random_live[NUM_PHASES/2+1], phase_random_live[NUM_PHASES-1]);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
