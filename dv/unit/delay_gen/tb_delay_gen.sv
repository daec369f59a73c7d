// Delay generator test: the derived tables and every beat of every band against the
// model, full- and half-pitch ensembles in both banks, back-to-back bands and bands
// with gaps

// Drivers and monitors use blocking assignments on their own clock edge
/* verilator lint_off BLKSEQ */
module tb_delay_gen;
  import cbf_pkg::*;

  localparam int LATENCY = 2;
  localparam int MAX_ENSEMBLES = 64;
  localparam int CFG_READY_LIMIT = 200;
  localparam longint CYCLE_LIMIT = 1_000_000;

  logic clk;
  logic rst_n;

  cfg_bank_t [1:0] cfg;
  logic [1:0] cfg_load;
  logic [1:0] cfg_ready;
  logic prep_valid;
  logic prep_ready;
  band_t prep_band;
  logic issue_ready;
  logic issue;
  logic out_valid;
  beat_ctx_t out_ctx;
  base_t [NUM_DEPTHS-1:0][1:0] out_base;
  dly_entry_t [APERTURE-1:0][NUM_DEPTHS-1:0] out_ring;
  logic [1:0][APERTURE:1][THR_W-1:0] thr;
  logic [1:0][APERTURE:0][DSQ_W-1:0] dsq;
  slope_t [1:0][MAX_ANGLES-1:0] slope;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cbf_delay_gen u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_cfg_load   (cfg_load),
      .o_cfg_ready  (cfg_ready),
      .i_prep_valid (prep_valid),
      .o_prep_ready (prep_ready),
      .i_prep_band  (prep_band),
      .o_issue_ready(issue_ready),
      .i_issue      (issue),
      .o_valid      (out_valid),
      .o_ctx        (out_ctx),
      .o_base       (out_base),
      .o_ring       (out_ring),
      .o_thr        (thr),
      .o_dsq        (dsq),
      .o_slope      (slope)
  );

  // Scenario and checks in the C++ glue
  import "DPI-C" function int dg_init(
    input int seed,
    input int num_channels,
    input int num_depths,
    input int half
  );
  import "DPI-C" function int dg_num_bands(input int e);
  import "DPI-C" function int dg_back_to_back(input int e);
  import "DPI-C" function int dg_pitch(input int e);
  import "DPI-C" function int dg_k(input int e);
  import "DPI-C" function int dg_fnum(input int e);
  import "DPI-C" function int dg_t0(input int e);
  import "DPI-C" function int dg_sin(
    input int e,
    input int a
  );
  import "DPI-C" function int dg_cos(
    input int e,
    input int a
  );
  import "DPI-C" function int dg_window(
    input int e,
    input int j
  );
  import "DPI-C" function int dg_band_angle(
    input int e,
    input int i
  );
  import "DPI-C" function int dg_band_row(
    input int e,
    input int i
  );
  import "DPI-C" function int dg_band_odd(
    input int e,
    input int i
  );
  import "DPI-C" function int dg_band_gap(
    input int e,
    input int i
  );
  import "DPI-C" function int dg_prep_gap(
    input int e,
    input int i
  );
  import "DPI-C" function void dg_check_thr(
    input int e,
    input int d,
    input int value
  );
  import "DPI-C" function void dg_check_dsq(
    input int e,
    input int d,
    input longint value
  );
  import "DPI-C" function void dg_check_slope(
    input int e,
    input int a,
    input int value
  );
  import "DPI-C" function void dg_check_base(
    input int e,
    input int angle,
    input int row,
    input int odd,
    input int pair,
    input int depth,
    input int col,
    input int base
  );
  import "DPI-C" function void dg_check_ring(
    input int e,
    input int row,
    input int odd,
    input int pair,
    input int position,
    input int depth,
    input int rx,
    input int w
  );
  import "DPI-C" function int dg_errors();
  import "DPI-C" function int dg_missing_half_widths();
  import "DPI-C" function void dg_summary();

  typedef struct {
    int ens;
    int index;
    longint cycle;
  } band_ref_t;

  int seed;
  int num_ensembles;
  int num_bands[MAX_ENSEMBLES];
  int bands_done[MAX_ENSEMBLES];
  int loaded;
  int total_bands;
  int finished_bands;
  longint cycle;
  int errors;
  int started;

  // Prepare and issue drivers
  int prep_ens;
  int prep_index;
  int prep_wait;
  int issue_wait;
  logic issue_allowed;
  band_ref_t prepared[$];
  band_ref_t issued[$];

  // Beat monitor
  int beat_pair;
  longint last_issue;
  int last_issue_b2b;
  int b2b_issues;
  int b2b_bubbles;
  longint b2b_bubble_cycles;
  band_ref_t last_issued;
  int half_pairs;
  int half_bubbles;
  longint half_bubble_cycles;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Configuration of ensemble e, or random values when e is negative
  function automatic cfg_bank_t ensemble_cfg(input int e);
    cfg_bank_t value;
    value = '0;
    value.num_angles = (ANGLE_W + 1)'(MAX_ANGLES);
    value.first_row = row_t'($urandom);
    value.image_base = addr_t'({$urandom, $urandom});
    if (e < 0) begin
      value.k = scale_t'($urandom);
      value.fnum = fnum_t'($urandom);
      value.pitch = pitch_e'($urandom % 2);
      value.t0 = t0_t'($urandom);
      for (int a = 0; a < MAX_ANGLES; a++) value.angle[a] = angle_t'($urandom);
      for (int j = 0; j < WINDOW_TAPS; j++) value.window[j] = apod_t'($urandom);
    end else begin
      value.k = scale_t'(dg_k(e));
      value.fnum = fnum_t'(dg_fnum(e));
      value.pitch = pitch_e'(dg_pitch(e));
      value.t0 = t0_t'(dg_t0(e));
      for (int a = 0; a < MAX_ANGLES; a++) begin
        value.angle[a].sin = trig_t'(dg_sin(e, a));
        value.angle[a].cos = trig_t'(dg_cos(e, a));
      end
      for (int j = 0; j < WINDOW_TAPS; j++) value.window[j] = apod_t'(dg_window(e, j));
    end
    return value;
  endfunction

  // A prepared h = 0 of a half-pitch band
  function automatic logic first_half(input band_ref_t ref_band);
    return dg_pitch(ref_band.ens) != 0 && dg_band_odd(ref_band.ens, ref_band.index) == 0;
  endfunction

  // Load pulse on the banks in mask; each must drop its ready flag in the next cycle
  task automatic pulse_load(input logic [1:0] mask);
    cfg_load <= mask;
    @(posedge clk);
    cfg_load <= '0;
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      if (mask[b] && cfg_ready[b]) fail($sformatf("bank %0d still ready after its load", b));
    end
  endtask

  task automatic wait_ready(input int bank);
    for (int t = 0; t < CFG_READY_LIMIT && !cfg_ready[bank]; t++) @(posedge clk);
    if (!cfg_ready[bank])
      fail($sformatf("bank %0d not ready %0d cycles after its load", bank, CFG_READY_LIMIT));
  endtask

  // Tables that the scheduler reads too, as soon as the bank is ready
  task automatic check_tables(input int e);
    int bank;
    bank = e % 2;
    for (int d = 0; d <= APERTURE; d++) begin
      if (d > 0) dg_check_thr(e, d, int'(thr[bank][d]));
      dg_check_dsq(e, d, longint'(dsq[bank][d]));
    end
    for (int a = 0; a < MAX_ANGLES; a++) dg_check_slope(e, a, int'(slope[bank][a]));
  endtask

  // Loader: random values into both banks, with bank 0 reloaded while it is being
  // derived, then the ensembles. A bank is reloaded once the ensemble before in it has
  // left the generator, and its bands are offered as soon as the load pulse is given,
  // so a bank flagged ready too early meets the stale values of the random load.
  initial begin
    seed = 1;
    num_ensembles = 0;
    loaded = 0;
    total_bands = 0;
    finished_bands = 0;
    errors = 0;
    started = 0;
    beat_pair = 0;
    last_issue = -1;
    last_issue_b2b = 0;
    b2b_issues = 0;
    b2b_bubbles = 0;
    b2b_bubble_cycles = 0;
    last_issued = '{ens: -1, index: -1, cycle: -1};
    half_pairs = 0;
    half_bubbles = 0;
    half_bubble_cycles = 0;
    rst_n = 1'b0;
    prep_valid = 1'b0;
    prep_band = '0;
    issue = 1'b0;
    cycle = 0;
    prep_ens = 0;
    prep_index = 0;
    prep_wait = 0;
    issue_wait = 0;
    issue_allowed = 1'b0;
    cfg = '0;
    cfg_load = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    num_ensembles = dg_init(seed, NUM_CHANNELS, NUM_DEPTHS, HALF_APERTURE);
    if (num_ensembles > MAX_ENSEMBLES || num_ensembles < 2) $fatal(1, "bad ensemble count");
    for (int e = 0; e < num_ensembles; e++) begin
      num_bands[e]  = dg_num_bands(e);
      bands_done[e] = 0;
      total_bands += num_bands[e];
    end
    started = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    cfg[0] <= ensemble_cfg(-1);
    cfg[1] <= ensemble_cfg(-1);
    pulse_load(2'b11);
    repeat (8) @(posedge clk);
    cfg[0] <= ensemble_cfg(-1);
    pulse_load(2'b01);
    wait_ready(0);
    wait_ready(1);

    for (int e = 0; e < 2; e++) begin
      cfg[e] <= ensemble_cfg(e);
      pulse_load(2'(1 << e));
      loaded = e + 1;
      wait_ready(e);
      check_tables(e);
    end

    for (int e = 2; e < num_ensembles; e++) begin
      wait (bands_done[e-2] == num_bands[e-2]);
      @(posedge clk);
      cfg[e%2] <= ensemble_cfg(e);
      pulse_load(2'(1 << (e % 2)));
      loaded = e + 1;
      wait_ready(e % 2);
      check_tables(e);
    end
  end

  // Drivers change inputs on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      // Prepare the next band once its ensemble is loaded and its gap has passed; a
      // band stays on the port unchanged until it is accepted
      if (!prep_valid) begin
        if (prep_ens < num_ensembles && prep_ens < loaded) begin
          if (prep_wait > 0) begin
            prep_wait--;
          end else begin
            prep_valid = 1'b1;
            prep_band = '0;
            prep_band.bank = 1'(prep_ens % 2);
            prep_band.tag = tag_t'(prep_ens);
            prep_band.angle = ANGLE_W'(dg_band_angle(prep_ens, prep_index));
            prep_band.row = row_t'(dg_band_row(prep_ens, prep_index));
            prep_band.pitch = pitch_e'(dg_pitch(prep_ens));
            prep_band.odd = 1'(dg_band_odd(prep_ens, prep_index));
            prep_band.role = role_e'($urandom % 4);
            prep_band.img_row = row_t'($urandom);
            prep_band.length = len_t'($urandom);
            prep_band.last = prep_index == num_bands[prep_ens] - 1;
          end
        end
      end

      // Issue the oldest prepared band when allowed and its gap has passed. The ready
      // allows an issue in the cycle after it, and never two in a row. Like the
      // scheduler, an h = 0 waits until its h = 1 is prepared too.
      issue = 1'b0;
      if (issue_allowed && prepared.size() > 0 && (!first_half(prepared[0]) || prepared.size() > 1)) begin
        if (issue_wait >= dg_band_gap(prepared[0].ens, prepared[0].index)) issue = 1'b1;
        else issue_wait++;
      end
    end
  end

  // Handshakes and beat checks on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (prep_valid && prep_ready) begin
        prep_valid = 1'b0;
        prepared.push_back('{ens: prep_ens, index: prep_index, cycle: cycle});
        prep_wait = dg_prep_gap(prep_ens, prep_index);
        if (prep_index + 1 == num_bands[prep_ens]) begin
          prep_ens++;
          prep_index = 0;
        end else begin
          prep_index++;
        end
      end

      if (issue) begin
        band_ref_t head;
        int b2b;
        if (!issue_allowed) fail("issue without o_issue_ready in the cycle before");
        if (prepared.size() == 0) begin
          fail("issue with no prepared band");
        end else begin
          head = prepared.pop_front();
          b2b  = dg_back_to_back(head.ens);
          // With the next band prepared in time, bands follow without a bubble
          if (b2b != 0 && last_issue_b2b != 0 && last_issue >= 0) begin
            b2b_issues++;
            if (cycle - last_issue != longint'(NUM_PAIRS)) begin
              b2b_bubbles++;
              b2b_bubble_cycles += cycle - last_issue - longint'(NUM_PAIRS);
            end
          end
          // An h = 1 issued as soon as allowed starts right after its h = 0
          if (dg_band_odd(head.ens, head.index) != 0) begin
            half_pairs++;
            if (last_issued.ens != head.ens || last_issued.index != head.index - 1 ||
                dg_band_odd(last_issued.ens, last_issued.index) != 0)
              fail("h = 1 issued without its h = 0 just before");
            if (cycle - last_issue != longint'(NUM_PAIRS)) begin
              half_bubbles++;
              half_bubble_cycles += cycle - last_issue - longint'(NUM_PAIRS);
            end
          end
          last_issue = cycle;
          last_issue_b2b = b2b;
          last_issued = head;
          issued.push_back('{ens: head.ens, index: head.index, cycle: cycle});
        end
        issue_wait = 0;
      end

      issue_allowed = issue_ready && !issue;

      if (out_valid) begin
        check_beat();
      end else if (issued.size() > 0 && cycle - issued[0].cycle >= longint'(LATENCY)) begin
        fail($sformatf("band of ensemble %0d missing its beat %0d", issued[0].ens, beat_pair));
        void'(issued.pop_front());
      end
    end
  end

  task automatic check_beat();
    band_ref_t head;
    int e;
    int row;
    int angle;
    int odd;
    if (issued.size() == 0) begin
      fail("beat with no band issued");
      return;
    end
    head = issued[0];
    e = head.ens;
    row = dg_band_row(e, head.index);
    angle = dg_band_angle(e, head.index);
    odd = dg_band_odd(e, head.index);

    // Context and timing
    if (beat_pair == 0 && cycle - head.cycle != longint'(LATENCY))
      fail($sformatf("first beat %0d cycles after issue", cycle - head.cycle));
    if (out_ctx.band.bank != 1'(e % 2) || out_ctx.band.tag != tag_t'(e) ||
        out_ctx.band.angle != ANGLE_W'(angle) || out_ctx.band.row != row_t'(row) ||
        out_ctx.band.pitch != pitch_e'(dg_pitch(e)) || out_ctx.band.odd != 1'(odd))
      fail($sformatf("beat context of ensemble %0d band %0d does not match", e, head.index));
    if (out_ctx.pair != pair_t'(beat_pair) || out_ctx.first != (beat_pair == 0) ||
        out_ctx.final_cycle != (beat_pair == NUM_PAIRS - 1))
      fail($sformatf(
           "beat %0d: pair %0d first %0b final %0b",
           beat_pair,
           out_ctx.pair,
           out_ctx.first,
           out_ctx.final_cycle
           ));

    // Transmit bases and the ring
    for (int j = 0; j < NUM_DEPTHS; j++) begin
      for (int k = 0; k < 2; k++) begin
        dg_check_base(e, angle, row, odd, beat_pair, j, k, int'(out_base[j][k]));
      end
      for (int i = 0; i < APERTURE; i++) begin
        dg_check_ring(e, row, odd, beat_pair, i, j, int'(out_ring[i][j].rx),
                      int'(out_ring[i][j].weight));
      end
    end

    if (beat_pair == NUM_PAIRS - 1) begin
      beat_pair = 0;
      void'(issued.pop_front());
      bands_done[e]++;
      finished_bands++;
    end else begin
      beat_pair++;
    end
  endtask

  // End of test
  initial begin
    wait (started != 0);
    wait (finished_bands == total_bands || cycle > CYCLE_LIMIT);
    repeat (200) @(posedge clk);
    if (cycle > CYCLE_LIMIT)
      fail($sformatf("cycle limit, %0d of %0d bands done", finished_bands, total_bands));
    if (out_valid || issued.size() != 0 || prepared.size() != 0) fail("bands left over at the end");
    dg_summary();
    $display(
        "delay_gen: %0d bands in %0d cycles; back-to-back issues %0d, with a bubble %0d (%0d cycles)",
        finished_bands, cycle, b2b_issues, b2b_bubbles, b2b_bubble_cycles);
    $display("delay_gen: %0d half-pitch pairs, h = 1 late in %0d (%0d cycles)", half_pairs,
             half_bubbles, half_bubble_cycles);

    // Back-to-back bands are only sustained where a band outlasts its table build
    if (NUM_PAIRS >= 64 && b2b_bubbles != 0) fail("bubbles between back-to-back bands");
    if (NUM_PAIRS >= 64 && b2b_issues < 50) fail("too few back-to-back issues exercised");
    // An h = 1 never waits for its table once its h = 0 runs, whatever came before
    if (NUM_PAIRS >= 64 && half_bubbles != 0) fail("h = 1 not ready right after its h = 0");
    if (half_pairs < 100) fail("too few half-pitch pairs exercised");
    if (dg_missing_half_widths() != 0) fail("half-width coverage incomplete");
    if (errors != 0 || dg_errors() != 0) $fatal(1, "delay_gen: FAIL");
    $display("delay_gen: PASS");
    $finish;
  end

endmodule
