// Compound accumulator test: random role sequences at both pitches against a
// behavioural accumulator of grid pixels

module tb_compound;
  import cbf_pkg::*;

  localparam int LATENCY = 5;

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            in_valid;
  beat_ctx_t                       in_ctx;
  tree_t     [NUM_DEPTHS-1:0][1:0] in_sum;
  logic                            out_valid;
  beat_ctx_t                       out_ctx;
  acc_t      [NUM_DEPTHS-1:0][1:0] out_pix;

  always #1 clk = ~clk;

  cbf_compound u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_ctx  (in_ctx),
      .i_sum  (in_sum),
      .o_valid(out_valid),
      .o_ctx  (out_ctx),
      .o_pix  (out_pix)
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

  // Grid column of tree t in cycle p: p and p + NUM_PAIRS at full pitch, 2p + h and
  // 2p + 2 NUM_PAIRS + h at half pitch
  function automatic int grid_column(input band_t band, input int pair, input int t);
    if (band.pitch == PITCH_HALF) return 2 * pair + int'(band.odd) + t * 2 * NUM_PAIRS;
    return pair + t * NUM_PAIRS;
  endfunction

  // Behavioural tile, one sum per band, grid column and depth, and expected outputs
  typedef struct {
    beat_ctx_t ctx;
    acc_t [NUM_DEPTHS-1:0][1:0] pix;
    longint cycle;
  } expect_t;

  longint tile_acc[TILE_BANDS][GRID_COLUMNS][NUM_DEPTHS];
  expect_t expected[$];
  longint cycle = 0;
  int beats_in = 0;
  int beats_out = 0;
  int half_beats_out = 0;
  int errors = 0;
  int passes = 0;
  int back_to_back_one_band = 0;
  int pitch_changes = 0;
  int cut_ensembles = 0;
  pitch_e last_pitch = PITCH_FULL;
  logic any_band = 1'b0;

  // The checker samples a beat one edge after the cycle it is presented in
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void model_beat(input beat_ctx_t ctx, input tree_t [NUM_DEPTHS-1:0][1:0] sum);
    expect_t e;
    e.ctx   = ctx;
    e.cycle = cycle;
    for (int t = 0; t < 2; t++) begin
      int column = grid_column(ctx.band, int'(ctx.pair), t);
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        longint value = longint'(sum[d][t]);
        case (ctx.band.role)
          ROLE_FIRST: tile_acc[ctx.band.tile_band][column][d] = value;
          ROLE_MIDDLE: tile_acc[ctx.band.tile_band][column][d] += value;
          ROLE_LAST: e.pix[d][t] = acc_t'(tile_acc[ctx.band.tile_band][column][d] + value);
          default: e.pix[d][t] = acc_t'(value);
        endcase
      end
    end
    if (ctx.band.role == ROLE_LAST || ctx.band.role == ROLE_ONLY) expected.push_back(e);
  endfunction

  // Checker
  always @(posedge clk) begin
    expect_t e;
    if (rst_n && out_valid) begin
      beats_out++;
      if (out_ctx.band.pitch == PITCH_HALF) half_beats_out++;
      if (expected.size() == 0) begin
        $error("output beat with none expected (pair %0d)", out_ctx.pair);
        errors++;
      end else begin
        e = expected.pop_front();
        if (out_ctx != e.ctx) begin
          $error(
              "context mismatch: got tile band %0d half %0d pair %0d, expected %0d half %0d pair %0d",
              out_ctx.band.tile_band, out_ctx.band.odd, out_ctx.pair, e.ctx.band.tile_band,
              e.ctx.band.odd, e.ctx.pair);
          errors++;
        end
        if (cycle != e.cycle + longint'(LATENCY) + 1) begin
          $error("latency %0d, expected %0d", cycle - e.cycle - 1, LATENCY);
          errors++;
        end
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < 2; t++) begin
            if (out_pix[d][t] !== e.pix[d][t]) begin
              if (errors < 20) begin
                $error("pitch %0d tile band %0d column %0d depth %0d: got %0d expected %0d",
                       e.ctx.band.pitch, e.ctx.band.tile_band, grid_column(
                       e.ctx.band, int'(e.ctx.pair), t), d, out_pix[d][t], e.pix[d][t]);
              end
              errors++;
            end
          end
        end
      end
    end
  end

  // Stimulus
  task automatic idle(input int cycles);
    repeat (cycles) begin
      in_valid <= 1'b0;
      in_ctx   <= beat_ctx_t'(next_rand());
      @(posedge clk);
    end
  endtask

  task automatic send_half(input band_t band);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      beat_ctx_t ctx;
      tree_t [NUM_DEPTHS-1:0][1:0] sum;
      ctx.band        = band;
      ctx.pair        = pair_t'(p);
      ctx.first       = (p == 0);
      ctx.final_cycle = (p == NUM_PAIRS - 1);
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        for (int t = 0; t < 2; t++) begin
          // Mostly full-range sums, some at the extremes of the tree format
          case (rand_below(
              8
          ))
            0: sum[d][t] = {1'b1, {(TREE_W - 1) {1'b0}}};
            1: sum[d][t] = {1'b0, {(TREE_W - 1) {1'b1}}};
            2: sum[d][t] = tree_t'(rand_below(5) - 2);
            default: sum[d][t] = tree_t'(next_rand());
          endcase
        end
      end
      in_valid <= 1'b1;
      in_ctx   <= ctx;
      in_sum   <= sum;
      model_beat(ctx, sum);
      beats_in++;
      @(posedge clk);
    end
  endtask

  // A band: one half-band at full pitch, h = 0 and then h = 1 at half pitch
  task automatic send_band(input band_t band, input int max_gap);
    if (any_band && band.pitch != last_pitch) pitch_changes++;
    any_band   = 1'b1;
    last_pitch = band.pitch;
    band.odd   = 1'b0;
    send_half(band);
    if (band.pitch == PITCH_HALF) begin
      if (max_gap > 0) idle(rand_below(max_gap + 1));
      band.odd = 1'b1;
      send_half(band);
    end
  endtask

  // One ensemble: tiles of the given band counts, every angle over each tile. An
  // aborted ensemble stops after cut_after bands, between two bands, so at half pitch
  // always after an h = 1.
  task automatic send_ensemble(input int num_angles, input int tile_bands[], input int max_gap,
                               input tag_t tag, input pitch_e pitch, input int cut_after = -1);
    int sent = 0;
    foreach (tile_bands[k]) begin
      for (int a = 0; a < num_angles; a++) begin
        for (int b = 0; b < tile_bands[k]; b++) begin
          band_t band;
          if (sent == cut_after) begin
            cut_ensembles++;
            return;
          end
          band           = band_t'({next_rand(), next_rand()});
          band.tag       = tag;
          band.angle     = ANGLE_W'(a);
          band.pitch     = pitch;
          band.tile_band = tile_band_t'(b);
          if (num_angles == 1) band.role = ROLE_ONLY;
          else if (a == 0) band.role = ROLE_FIRST;
          else if (a == num_angles - 1) band.role = ROLE_LAST;
          else band.role = ROLE_MIDDLE;
          send_band(band, max_gap);
          sent++;
          if (max_gap > 0) idle(rand_below(max_gap + 1));
        end
        passes++;
      end
      if (tile_bands[k] == 1 && num_angles > 1 && max_gap == 0) back_to_back_one_band++;
    end
  endtask

  function automatic int tile_limit(input pitch_e pitch);
    return (pitch == PITCH_HALF) ? HALF_TILE_BANDS : TILE_BANDS;
  endfunction

  initial begin
    automatic int seed;
    automatic int tiles[];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ u64_t'(seed);
    void'(next_rand());

    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_ctx   = '0;
    in_sum   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // One-band tiles, passes back to back, then with gaps of every length
    tiles = '{1};
    send_ensemble(6, tiles, 0, 3'd0, PITCH_FULL);
    send_ensemble(2, tiles, 0, 3'd1, PITCH_FULL);
    send_ensemble(4, tiles, 5, 3'd2, PITCH_FULL);
    send_ensemble(5, tiles, 0, 3'd3, PITCH_HALF);
    send_ensemble(3, tiles, 4, 3'd4, PITCH_HALF);

    // A full tile (every RAM line) and the tile whose partner bands meet across passes
    tiles = '{TILE_BANDS, 1, TILE_BANDS / 2 + 1};
    send_ensemble(3, tiles, 0, 3'd5, PITCH_FULL);

    // The same at half pitch, straight after the full-pitch passes
    tiles = '{HALF_TILE_BANDS, 1, HALF_TILE_BANDS / 2 + 1};
    send_ensemble(3, tiles, 0, 3'd6, PITCH_HALF);

    // Back to full pitch on the whole tile, then half pitch on it again
    tiles = '{TILE_BANDS};
    send_ensemble(2, tiles, 0, 3'd7, PITCH_FULL);
    tiles = '{HALF_TILE_BANDS};
    send_ensemble(2, tiles, 0, 3'd0, PITCH_HALF);

    // Aborted ensembles: a pass's write-back is still in flight when an ensemble of the
    // other pitch starts on the same tile
    tiles = '{HALF_TILE_BANDS};
    send_ensemble(4, tiles, 0, 3'd1, PITCH_HALF, HALF_TILE_BANDS + 3);
    tiles = '{TILE_BANDS / 2 + 2};
    send_ensemble(3, tiles, 0, 3'd2, PITCH_FULL, TILE_BANDS / 2 + 5);
    tiles = '{HALF_TILE_BANDS / 2 + 2};
    send_ensemble(3, tiles, 0, 3'd3, PITCH_HALF);

    // Single-angle ensembles between multi-angle ones, back to back, in both pitches
    tiles = '{2, 1};
    send_ensemble(1, tiles, 0, 3'd4, PITCH_FULL);
    send_ensemble(2, tiles, 0, 3'd5, PITCH_HALF);
    send_ensemble(1, tiles, 2, 3'd6, PITCH_HALF);
    send_ensemble(2, tiles, 0, 3'd7, PITCH_FULL);

    // Random ensembles of either pitch, some of them aborted
    for (int n = 0; n < 16; n++) begin
      automatic pitch_e pitch = pitch_e'(rand_below(2));
      automatic int num_tiles = 1 + rand_below(3);
      automatic int num_angles = 1 + rand_below(6);
      automatic int cut = -1;
      automatic int total = 0;
      tiles = new[num_tiles];
      foreach (tiles[k]) begin
        tiles[k] = (rand_below(4) == 0) ? 1 : 1 + rand_below(tile_limit(pitch) / 8);
        total += tiles[k] * num_angles;
      end
      if (rand_below(4) == 0) cut = rand_below(total);
      send_ensemble(num_angles, tiles, rand_below(3) * rand_below(4), tag_t'(n), pitch, cut);
    end

    idle(LATENCY + 5);

    if (expected.size() != 0) begin
      $error("%0d output beats missing", expected.size());
      errors++;
    end
    $display("compound: %0d beats in, %0d out (%0d at half pitch), %0d passes", beats_in,
             beats_out, half_beats_out, passes);
    $display("compound: %0d back-to-back one-band tiles, %0d pitch changes, %0d aborted ensembles",
             back_to_back_one_band, pitch_changes, cut_ensembles);
    if (back_to_back_one_band == 0 || pitch_changes == 0 || cut_ensembles == 0 ||
        half_beats_out == 0) begin
      $error("a planned case never ran");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL compound: %0d errors", errors);
    $display("PASS compound");
    $finish;
  end

endmodule
