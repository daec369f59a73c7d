// Output stage test: pixels of both pitches, image writes, credits, aborts, core
// resets and throughput

module tb_out;
  import cbf_pkg::*;

  // Issue to output-stage latency of the array pipeline, as the scheduler sees it
  localparam int ISSUE_LAT = 40;
  // Prepared bands of an aborted ensemble still issue, this long after the abort at least
  localparam int LATE_ISSUE = 150;
  localparam int NUM_BUFFERS = 4;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BAND_BYTES = NUM_DEPTHS * IMG_ROW_BYTES;
  localparam int BAND_BEATS = BAND_BYTES / BEAT_BYTES;
  localparam int BURST_LEN = (BAND_BEATS < MAX_BURST) ? BAND_BEATS : MAX_BURST;
  localparam int BAND_BURSTS = BAND_BEATS / BURST_LEN;
  localparam int BURST_BYTES = BURST_LEN * BEAT_BYTES;
  localparam int BEAT_SAT_W = $clog2(2 * NUM_DEPTHS + 1);
  localparam int PIX_PER_BEAT = AXI_DATA_W / PIXEL_W;
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int RANDOM_ENSEMBLES = 40;
  localparam int THROUGHPUT_BANDS = 300;
  localparam int STALL_LIMIT = 20000;

  import "DPI-C" function shortint cbf_out_pixel(
    input longint sum,
    input int shift,
    output bit saturated
  );

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            in_valid;
  beat_ctx_t                       in_ctx;
  acc_t      [NUM_DEPTHS-1:0][1:0] in_pix;
  shift_t    [           1:0]      out_shift;
  addr_t     [           1:0]      image_base;
  logic                            abort_valid;
  tag_t                            abort_tag;
  logic                            done_valid;
  logic                            done_ready;
  tag_t                            done_tag;
  logic                            aw_valid;
  logic                            aw_ready;
  addr_t                           aw_addr;
  logic      [ AXI_LEN_W-1:0]      aw_len;
  tag_t                            aw_tag;
  logic                            aw_final;
  logic                            w_valid;
  logic                            w_ready;
  beat_t                           w_data;
  logic                            w_last;
  logic                            credit;
  logic                            sat_valid;
  tag_t                            sat_tag;
  logic      [BEAT_SAT_W-1:0]      sat_count;

  always #1 clk = ~clk;

  cbf_out u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_ctx        (in_ctx),
      .i_pix        (in_pix),
      .i_out_shift  (out_shift),
      .i_image_base (image_base),
      .i_abort_valid(abort_valid),
      .i_abort_tag  (abort_tag),
      .i_done_valid (done_valid),
      .i_done_ready (done_ready),
      .i_done_tag   (done_tag),
      .o_aw_valid   (aw_valid),
      .i_aw_ready   (aw_ready),
      .o_aw_addr    (aw_addr),
      .o_aw_len     (aw_len),
      .o_aw_tag     (aw_tag),
      .o_aw_final   (aw_final),
      .o_w_valid    (w_valid),
      .i_w_ready    (w_ready),
      .o_w_data     (w_data),
      .o_w_last     (w_last),
      .o_credit     (credit),
      .o_sat_valid  (sat_valid),
      .o_sat_tag    (sat_tag),
      .o_sat_count  (sat_count)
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

  // Ensembles
  typedef enum int {
    ABORT_NONE,
    ABORT_ISSUING,   // while its bands are being issued; later bands never issue
    ABORT_DRAINING,  // some cycles after its last band was issued
    ABORT_AT_BURST,  // while the AW of a band's first burst waits
    ABORT_PREPARED,  // while issuing; up to two prepared bands still issue much later
    ABORT_HALVES     // between the arrivals of a half-pitch band's h = 0 and h = 1
  } abort_mode_e;

  typedef struct {
    tag_t        tag;
    logic        bank;
    pitch_e      pitch;
    int          shift;
    addr_t       base;
    int          bands;
    abort_mode_e abort_mode;
    int          abort_at;     // pair count into the ensemble, or cycles after the last band
    int          abort_band;   // ABORT_HALVES: the band whose halves the abort falls between
    longint      abort_edge;
    int          bursts_seen;
    int          late_bands;   // prepared bands still to issue after the abort
    int          late_delay;
    int          issued;
    int          credited;
    logic        issue_over;
    logic        released;
    logic        cut;          // still running when the core reset came
  } ensemble_t;

  ensemble_t ens[$];

  function automatic void add_ensemble(input int bands, input abort_mode_e mode,
                                       input pitch_e pitch);
    ensemble_t e;
    int n = ens.size();
    e.tag = tag_t'(n);
    e.bank = n[0];
    e.pitch = pitch;
    e.shift = rand_below(4) == 0 ? 0 : rand_below(16);
    // Some bases sit just below a carry into the upper address half
    e.base = addr_t'({
      1'(rand_below(2)),
      14'(n + 1),
      rand_below(4) == 0 ? 13'(12'hFFE + rand_below(2)) : 13'(rand_below(1 << 13)),
      12'h000
    });
    e.bands = bands;
    e.abort_mode = mode;
    e.abort_at = (mode == ABORT_ISSUING) ? rand_below(bands * band_pairs(pitch)) : rand_below(300);
    if (mode == ABORT_PREPARED) e.abort_at = rand_below((bands - 1) * band_pairs(pitch));
    e.abort_band = rand_below(bands);
    e.abort_edge = -1;
    e.bursts_seen = 0;
    e.late_bands = 0;
    e.late_delay = LATE_ISSUE + rand_below(250);
    e.issued = 0;
    e.credited = 0;
    e.issue_over = 1'b0;
    e.released = 1'b0;
    e.cut = 1'b0;
    ens.push_back(e);
  endfunction

  // Sizes of a band at either pitch: a half-pitch band has rows of twice the pixels
  // and takes two half-bands of NUM_PAIRS beats
  function automatic int band_pairs(input pitch_e pitch);
    return (pitch == PITCH_HALF) ? 2 * NUM_PAIRS : NUM_PAIRS;
  endfunction

  function automatic int row_bytes(input pitch_e pitch);
    return (pitch == PITCH_HALF) ? 2 * IMG_ROW_BYTES : IMG_ROW_BYTES;
  endfunction

  function automatic int band_bytes(input pitch_e pitch);
    return NUM_DEPTHS * row_bytes(pitch);
  endfunction

  function automatic int image_bytes(input int e);
    return ens[e].bands * band_bytes(ens[e].pitch);
  endfunction

  function automatic int ensemble_of(input addr_t addr);
    foreach (ens[i]) begin
      if (addr >= ens[i].base && addr < ens[i].base + addr_t'(image_bytes(i))) return i;
    end
    return -1;
  endfunction

  // Grid column of tree t in cycle p of a half-band
  function automatic int grid_column(input band_t band, input int pair, input int t);
    if (band.pitch == PITCH_HALF) return 2 * pair + int'(band.odd) + t * 2 * NUM_PAIRS;
    return pair + t * NUM_PAIRS;
  endfunction

  // Expected and written image, one entry per pixel address
  shortint expected_pix[   u64_t];
  shortint written_pix [   u64_t];
  int      expected_sat[NUM_TAGS];
  int      reported_sat[NUM_TAGS];
  int      errors = 0;
  longint  cycle = 0;

  function automatic void fail(input string msg);
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Sums near the saturation and rounding edges of the shift, or anywhere
  function automatic acc_t make_sum(input int shift);
    longint edge_value;
    case (rand_below(
        6
    ))
      0: edge_value = (longint'(32767) << shift);
      1: edge_value = -(longint'(32768) << shift);
      2: edge_value = longint'(acc_t'(next_rand()));
      3: edge_value = (longint'(rand_below(2 * 32768 + 1)) - 32768) << shift;
      default: edge_value = longint'(rand_below(1 << 20)) - (1 << 19);
    endcase
    edge_value += longint'(rand_below(4 << shift)) - (longint'(2) << shift);
    if (edge_value > 64'sh7FFF_FFFF) edge_value = 64'sh7FFF_FFFF;
    if (edge_value < -64'sh8000_0000) edge_value = -64'sh8000_0000;
    return acc_t'(edge_value);
  endfunction

  // Scheduler model: bands are issued against credits and reach the output stage
  // ISSUE_LAT cycles later
  typedef struct {
    longint arrive;
    int ensemble;
    beat_ctx_t ctx;
    acc_t [NUM_DEPTHS-1:0][1:0] pix;
  } beat_rec_t;

  beat_rec_t in_flight[$];
  int credits = NUM_BUFFERS;
  int issue_ens = 0;
  int issue_band = 0;
  int issue_pair = 0;
  int issue_gap = 0;
  int ens_pairs = 0;
  logic issuing = 1'b0;
  band_t issue_bandinfo;
  longint halves_abort_edge[$];
  int halves_abort_ens[$];
  int stall_edges = 0;
  int active_edges = 0;
  int full_stall_edges = 0;
  int full_active_edges = 0;
  int measured_cycles = 0;
  int measured_beats = 0;
  int full_measured_cycles = 0;
  int full_measured_beats = 0;
  logic measure = 1'b0;
  int bands_issued = 0;
  int bands_fed = 0;
  int credits_returned = 0;
  int credit_owner[$];
  int releases = 0;
  int aborted_reuses = 0;
  longint drain_abort_edge[$];
  int drain_abort_ens[$];
  int aw_prob = 50;
  int w_prob = 70;
  int pause_prob = 8;
  int done_prob = 60;
  int done_pending = -1;

  // A tag is reused only after its release
  function automatic logic tag_free(input int e);
    for (int i = 0; i < e; i++) begin
      if (ens[i].tag == ens[e].tag && !ens[i].released) return 1'b0;
    end
    return 1'b1;
  endfunction

  // An ensemble has ended once nothing more of it will issue, every band it issued
  // has returned its credit and no abort of it is still to come
  function automatic logic ended(input int e);
    if (ens[e].released || !ens[e].issue_over || ens[e].credited != ens[e].issued) return 1'b0;
    if (ens[e].abort_mode == ABORT_DRAINING && ens[e].abort_edge < 0) return 1'b0;
    return ens[e].abort_edge != cycle;
  endfunction

  // After an abort only prepared bands issue, and the first of them only after a while
  function automatic logic issue_allowed(input int e);
    if (ens[e].abort_edge < 0) return 1'b1;
    return ens[e].late_bands > 0 && cycle >= ens[e].abort_edge + longint'(ens[e].late_delay);
  endfunction

  function automatic beat_rec_t make_beat(input int e, input band_t band, input int pair);
    beat_rec_t r;
    r.arrive          = cycle + ISSUE_LAT;
    r.ensemble        = e;
    r.ctx.band        = band;
    r.ctx.pair        = pair_t'(pair);
    r.ctx.first       = (pair == 0);
    r.ctx.final_cycle = (pair == NUM_PAIRS - 1);
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) r.pix[d][t] = make_sum(ens[e].shift);
    end
    return r;
  endfunction

  always @(posedge clk) begin
    abort_valid <= 1'b0;
    abort_tag   <= tag_t'(next_rand());
    done_valid  <= 1'b0;
    done_ready  <= rand_below(100) < done_prob;
    done_tag    <= tag_t'(next_rand());
    if (rst_n) begin
      // Credits come back in issue order
      if (credit) begin
        credits++;
        credits_returned++;
        if (credit_owner.size() == 0) begin
          fail("credit returned with no band issued");
        end else begin
          int e;
          e = credit_owner.pop_front();
          ens[e].credited++;
        end
      end
      if (credits > NUM_BUFFERS) fail("more credits returned than band buffers");

      // Aborts of ensembles that have finished issuing, or between two halves
      if (halves_abort_edge.size() != 0 && halves_abort_edge[0] <= cycle) begin
        int e;
        e = halves_abort_ens.pop_front();
        void'(halves_abort_edge.pop_front());
        abort_valid <= 1'b1;
        abort_tag   <= ens[e].tag;
        ens[e].abort_edge = cycle;
      end else if (drain_abort_edge.size() != 0 && drain_abort_edge[0] <= cycle) begin
        int e;
        e = drain_abort_ens.pop_front();
        void'(drain_abort_edge.pop_front());
        abort_valid <= 1'b1;
        abort_tag   <= ens[e].tag;
        ens[e].abort_edge = cycle;
      end else if (aw_valid && !aw_ready && ensemble_of(
              aw_addr
          ) >= 0 && aw_addr % addr_t'(band_bytes(
              ens[ensemble_of(aw_addr)].pitch
          )) == 0 && ens[ensemble_of(
              aw_addr
          )].abort_mode == ABORT_AT_BURST && ens[ensemble_of(
              aw_addr
          )].abort_edge < 0) begin
        int e;
        e = ensemble_of(aw_addr);
        abort_valid <= 1'b1;
        abort_tag   <= ens[e].tag;
        ens[e].abort_edge = cycle;
      end else if (issuing && ens[issue_ens].abort_mode inside {ABORT_ISSUING, ABORT_PREPARED} &&
                   ens[issue_ens].abort_edge < 0 && ens_pairs >= ens[issue_ens].abort_at) begin
        abort_valid <= 1'b1;
        abort_tag   <= ens[issue_ens].tag;
        ens[issue_ens].abort_edge = cycle;
        if (ens[issue_ens].abort_mode == ABORT_PREPARED) begin
          ens[issue_ens].late_bands = ens[issue_ens].bands - issue_band - 1;
          if (ens[issue_ens].late_bands > 2) ens[issue_ens].late_bands = 2;
        end
      end

      // Next band: one per NUM_PAIRS cycles at most, each needs a credit
      if (!issuing && issue_ens < ens.size()) begin
        if ((ens[issue_ens].abort_edge >= 0 && ens[issue_ens].late_bands == 0) ||
            issue_band == ens[issue_ens].bands) begin
          ens[issue_ens].issue_over = 1'b1;
          issue_ens++;
          issue_band = 0;
          ens_pairs  = 0;
        end
      end
      if (!issuing && issue_ens < ens.size() && rand_below(
              100
          ) >= pause_prob && tag_free(
              issue_ens
          ) && issue_allowed(
              issue_ens
          )) begin
        if (measure) active_edges++;
        if (credits == 0) begin
          if (measure) stall_edges++;
        end else begin
          credits--;
          credit_owner.push_back(issue_ens);
          ens[issue_ens].issued++;
          if (ens[issue_ens].abort_edge >= 0) ens[issue_ens].late_bands--;
          if (issue_band == 0 && issue_ens >= NUM_TAGS && ens[issue_ens-NUM_TAGS].abort_edge >= 0) begin
            aborted_reuses++;
          end
          issuing = 1'b1;
          issue_pair = 0;
          issue_gap = 0;
          issue_bandinfo = band_t'({next_rand(), next_rand()});
          issue_bandinfo.bank = ens[issue_ens].bank;
          issue_bandinfo.tag = ens[issue_ens].tag;
          issue_bandinfo.pitch = ens[issue_ens].pitch;
          issue_bandinfo.odd = 1'b0;
          issue_bandinfo.role = (rand_below(2) == 0) ? ROLE_LAST : ROLE_ONLY;
          issue_bandinfo.img_row = row_t'(issue_band * NUM_DEPTHS);
          issue_bandinfo.last = (issue_band == ens[issue_ens].bands - 1);
          bands_issued++;
        end
      end
      // A half-pitch band issues h = 1 right behind h = 0, or a little later, and
      // always, even once its ensemble is aborted
      if (issuing && issue_gap > 0) begin
        if (measure) active_edges++;
        issue_gap--;
      end else if (issuing) begin
        if (measure) active_edges++;
        in_flight.push_back(make_beat(issue_ens, issue_bandinfo, issue_pair));
        issue_pair++;
        ens_pairs++;
        if (issue_pair == NUM_PAIRS && issue_bandinfo.pitch == PITCH_HALF && !issue_bandinfo.odd) begin
          issue_pair = 0;
          issue_bandinfo.odd = 1'b1;
          issue_gap = (rand_below(4) == 0) ? rand_below(4) : 0;
          if (ens[issue_ens].abort_mode == ABORT_HALVES && issue_band == ens[issue_ens].abort_band) begin
            issue_gap = 8 + rand_below(16);
            halves_abort_edge.push_back(cycle + longint'(ISSUE_LAT + 4 + rand_below(issue_gap - 4
                                        )));
            halves_abort_ens.push_back(issue_ens);
          end
        end else if (issue_pair == NUM_PAIRS) begin
          issuing = 1'b0;
          issue_band++;
          if (issue_band == ens[issue_ens].bands &&
              ens[issue_ens].abort_mode == ABORT_DRAINING) begin
            drain_abort_edge.push_back(cycle + longint'(ens[issue_ens].abort_at));
            drain_abort_ens.push_back(issue_ens);
          end
        end
      end

      // The done of one ended ensemble at a time, held until it is taken. The tag is
      // released by the handshake only, and never in the cycle of an abort of it.
      if (done_pending < 0) begin
        foreach (ens[e]) begin
          if (ended(e)) begin
            done_pending = e;
            break;
          end
        end
      end
      if (done_pending >= 0) begin
        logic ready;
        ready = rand_below(100) < done_prob && ens[done_pending].abort_edge != cycle;
        done_valid <= 1'b1;
        done_ready <= ready;
        done_tag   <= ens[done_pending].tag;
        if (ready) begin
          ens[done_pending].released = 1'b1;
          releases++;
          done_pending = -1;
        end
      end
    end
  end

  // Beats arrive at the output stage; each ensemble's bank is set as its first beat
  // arrives, once the previous user of the bank has passed. A band is in once the last
  // beat of its last half-band has arrived.
  logic band_in[u64_t];
  pitch_e fed_pitch = PITCH_FULL;
  int pitch_changes = 0;
  int aborts_between_halves = 0;
  longint half_in_edge = 0;

  function automatic u64_t band_key(input int e, input int img_row);
    return (u64_t'(e) << 32) | u64_t'(img_row);
  endfunction

  always @(posedge clk) begin
    beat_rec_t r;
    in_valid <= 1'b0;
    in_ctx   <= beat_ctx_t'({next_rand(), next_rand()});
    in_pix   <= '{default: acc_t'(next_rand())};
    if (rst_n && in_flight.size() != 0 && in_flight[0].arrive <= cycle) begin
      int e;
      r = in_flight.pop_front();
      e = r.ensemble;
      in_valid <= 1'b1;
      in_ctx   <= r.ctx;
      in_pix   <= r.pix;
      if (r.ctx.first && r.ctx.band.img_row == 0) begin
        out_shift[ens[e].bank]  <= shift_t'(ens[e].shift);
        image_base[ens[e].bank] <= ens[e].base;
      end
      if (r.ctx.first && !r.ctx.band.odd) bands_fed++;
      if (r.ctx.first && r.ctx.band.pitch != fed_pitch) pitch_changes++;
      if (r.ctx.first) fed_pitch = r.ctx.band.pitch;
      if (r.ctx.final_cycle && (r.ctx.band.pitch == PITCH_FULL || r.ctx.band.odd)) begin
        band_in[band_key(e, int'(r.ctx.band.img_row))] = 1'b1;
      end
      if (r.ctx.first && r.ctx.band.odd && ens[e].abort_edge >= 0 &&
          ens[e].abort_edge > half_in_edge) begin
        aborts_between_halves++;
      end
      if (r.ctx.final_cycle && r.ctx.band.pitch == PITCH_HALF && !r.ctx.band.odd) begin
        half_in_edge = cycle;
      end
      if (r.ctx.first && ens[e].abort_edge >= 0 && cycle > ens[e].abort_edge + longint'(LATE_ISSUE)) begin
        late_arrivals++;
      end
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        for (int t = 0; t < 2; t++) begin
          bit sat;
          int column;
          u64_t addr;
          shortint pixel;
          column = grid_column(r.ctx.band, int'(r.ctx.pair), t);
          addr = u64_t'(ens[e].base) +
              u64_t'((int'(r.ctx.band.img_row) + d) * row_bytes(ens[e].pitch) + 2 * column);
          pixel = cbf_out_pixel(longint'(r.pix[d][t]), ens[e].shift, sat);
          expected_pix[addr] = pixel;
          if (sat) expected_sat[ens[e].tag]++;
        end
      end
    end
  end

  // Image port: random ready, request and beat checks
  typedef struct {
    addr_t addr;
    int ensemble;
    int beat;
  } burst_t;

  burst_t bursts[$];
  logic aw_held = 1'b0;
  logic w_held = 1'b0;
  addr_t aw_addr_held;
  beat_t w_data_held;
  int aw_count = 0;
  int w_count = 0;

  always @(posedge clk) begin
    aw_ready <= rand_below(100) < aw_prob;
    w_ready  <= rand_below(100) < w_prob;
    if (rst_n) begin
      // AXI-like handshake: held requests stay valid and stable
      if (aw_held && (!aw_valid || aw_addr != aw_addr_held))
        fail("AW request withdrawn or changed");
      if (w_held && (!w_valid || w_data != w_data_held)) fail("W beat withdrawn or changed");
      aw_held <= aw_valid && !aw_ready;
      w_held <= w_valid && !w_ready;
      aw_addr_held <= aw_addr;
      w_data_held <= w_data;

      if (aw_valid && !aw_held) begin
        int e;
        e = ensemble_of(aw_addr);
        if (e < 0) begin
          fail($sformatf("AW to %h outside every image", aw_addr));
        end else begin
          if (ens[e].abort_edge >= 0 && cycle > ens[e].abort_edge + 1) begin
            fail($sformatf("AW to %h of ensemble %0d after its abort", aw_addr, e));
          end
          if (ens[e].cut) fail($sformatf("AW to %h of ensemble %0d after the reset", aw_addr, e));
          if (aw_tag != ens[e].tag) fail($sformatf("AW tag %0d, expected %0d", aw_tag, ens[e].tag));
          if (aw_final != (aw_addr + addr_t'(BURST_BYTES) == ens[e].base + addr_t'(image_bytes(
                  e
              )))) begin
            fail($sformatf("AW final flag %0d wrong at %h", aw_final, aw_addr));
          end
          if (!band_in.exists(
                  band_key(
                      e,
                      int'((aw_addr - ens[e].base) / addr_t'(band_bytes(
                          ens[e].pitch))) * NUM_DEPTHS)
              )) begin
            fail($sformatf("AW to %h before its band was in", aw_addr));
          end
        end
        if (int'(aw_len) != BURST_LEN - 1) fail($sformatf("AW length %0d", aw_len));
        if (aw_addr % addr_t'(BURST_BYTES) != 0) fail($sformatf("AW at %h not aligned", aw_addr));
      end

      // A W beat is offered only once its AW has been taken
      if (w_valid && bursts.size() == 0) fail("W beat offered before its AW was accepted");

      if (aw_valid && aw_ready) begin
        burst_t b;
        b.addr = aw_addr;
        b.ensemble = ensemble_of(aw_addr);
        b.beat = 0;
        bursts.push_back(b);
        aw_count++;
        if (b.ensemble >= 0) ens[b.ensemble].bursts_seen++;
      end

      if (w_valid && w_ready) begin
        w_count++;
        if (measure) measured_beats++;
        if (bursts.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          addr_t beat_addr;
          beat_addr = bursts[0].addr + addr_t'(bursts[0].beat * BEAT_BYTES);
          for (int i = 0; i < PIX_PER_BEAT; i++) begin
            u64_t key;
            key = u64_t'(beat_addr) + u64_t'(2 * i);
            if (written_pix.exists(key)) fail($sformatf("pixel at %h written twice", key));
            written_pix[key] = shortint'(w_data[PIXEL_W*i+:PIXEL_W]);
          end
          if (w_last != (bursts[0].beat == BURST_LEN - 1)) fail("W last on the wrong beat");
          bursts[0].beat++;
          if (bursts[0].beat == BURST_LEN) void'(bursts.pop_front());
        end
      end

      if (sat_valid) begin
        if (sat_count == 0) fail("saturation report of zero pixels");
        reported_sat[sat_tag] += int'(sat_count);
      end
    end else begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end
  end

  // Every request, beat, credit and report is low from the first edge of a reset
  // through the first cycle after it
  logic reset_seen_r = 1'b0;

  always @(posedge clk) begin
    if (reset_seen_r && (aw_valid || w_valid || credit || sat_valid)) begin
      fail($sformatf(
           "output active after a reset edge: AW %0d W %0d credit %0d saturation %0d",
           aw_valid,
           w_valid,
           credit,
           sat_valid
           ));
    end
    reset_seen_r <= !rst_n;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (measure) measured_cycles++;
  end

  // Watchdog: an output stage that stops moving ends the test rather than hanging it
  longint last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n || in_valid || (aw_valid && aw_ready) || (w_valid && w_ready) || credit ||
        (done_valid && done_ready)) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "tb_out: no progress for %0d cycles (watchdog)", STALL_LIMIT);
    end
  end

  // Coverage of the abort paths, read from the design
  int drop_by_mark = 0;
  int late_arrivals = 0;
  int drop_by_buffer = 0;
  int skip_after_burst = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.band_start && u_dut.start_dropped) drop_by_mark++;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (abort_valid && u_dut.state_r[b] != u_dut.BUF_FREE && u_dut.tag_r[b] == abort_tag &&
            !u_dut.drop_r[b]) begin
          drop_by_buffer++;
        end
      end
      if (u_dut.aw_skip && u_dut.aw_burst_r != 0) skip_after_burst++;
    end
  end

  // Abort marks as the design must hold them: set by an abort and cleared by the done
  // handshake of the tag alone, not by a done still waiting or a ready without a done
  logic [NUM_TAGS-1:0] mark_model;
  int done_waits_marked = 0;
  int ready_alone_marked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_model <= '0;
    end else begin
      if (u_dut.aborted_r != mark_model) begin
        fail($sformatf("abort marks %b, expected %b", u_dut.aborted_r, mark_model));
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (abort_valid && abort_tag == tag_t'(t)) begin
          mark_model[t] <= 1'b1;
        end else if (done_valid && done_ready && done_tag == tag_t'(t)) begin
          mark_model[t] <= 1'b0;
        end
      end
      if (done_valid && !done_ready && mark_model[done_tag]) done_waits_marked++;
      if (!done_valid && done_ready && mark_model[done_tag]) ready_alone_marked++;
    end
  end

  task automatic wait_idle();
    while (issue_ens < ens.size() || issuing || in_flight.size() != 0 || credits != NUM_BUFFERS ||
           bursts.size() != 0 || aw_valid || w_valid || drain_abort_edge.size() != 0 ||
           halves_abort_edge.size() != 0 || releases != ens.size()) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  // Image check from ensemble first on: every pixel of a completed ensemble exactly
  // once, every pixel written by an aborted one correct, and the counts since the last
  // reset
  task automatic check_images(input int first);
    for (int e = first; e < ens.size(); e++) begin
      int full_bursts;
      if (ens[e].cut) continue;
      full_bursts = image_bytes(e) / BURST_BYTES;
      for (int i = 0; i < image_bytes(e) / 2; i++) begin
        u64_t key = u64_t'(ens[e].base) + u64_t'(2 * i);
        if (written_pix.exists(key)) begin
          if (!expected_pix.exists(key)) begin
            fail($sformatf("ensemble %0d: pixel at %h written but never sent", e, key));
          end else if (written_pix[key] != expected_pix[key]) begin
            fail($sformatf(
                 "ensemble %0d: pixel at %h is %0d, expected %0d",
                 e,
                 key,
                 written_pix[key],
                 expected_pix[key]
                 ));
          end
        end else if (ens[e].abort_edge < 0) begin
          fail($sformatf("ensemble %0d: pixel at %h never written", e, key));
        end
      end
      if (ens[e].abort_edge < 0 && ens[e].bursts_seen != full_bursts) begin
        fail($sformatf("ensemble %0d: %0d bursts, expected %0d", e, ens[e].bursts_seen, full_bursts
             ));
      end
      if (ens[e].abort_mode != ABORT_NONE && ens[e].abort_mode != ABORT_AT_BURST &&
          ens[e].abort_edge < 0) begin
        fail($sformatf("ensemble %0d: abort never sent", e));
      end
      if (!ens[e].released) fail($sformatf("ensemble %0d: tag never released", e));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (reported_sat[t] != expected_sat[t]) begin
        fail($sformatf(
             "tag %0d: %0d saturated pixels reported, expected %0d",
             t,
             reported_sat[t],
             expected_sat[t]
             ));
      end
    end
    if (credits_returned != bands_issued) begin
      fail($sformatf("%0d credits returned for %0d bands", credits_returned, bands_issued));
    end
    if (bands_fed != bands_issued) fail("bands lost before the output stage");
  endtask

  // One core reset in mid-operation. An ensemble drains slowly behind an aborted one
  // whose done is never taken, so the abort mark is set when the reset comes in the
  // given state. Everything around the output stage is reset with it. Afterwards the
  // tags of both run again and every band must be written once, with no stale burst,
  // beat, credit or report.
  typedef enum int {
    TRIGGER_ANY,      // a random cycle
    TRIGGER_AW_HELD,  // an AW request waits for ready
    TRIGGER_W_HELD,   // a W beat waits for ready
    TRIGGER_BAND_IN   // the first beat of a band arrives
  } reset_trigger_e;

  localparam int RESET_ROUNDS = 4;
  localparam int TRIGGER_LIMIT = 20000;

  function automatic logic triggered(input reset_trigger_e trigger);
    case (trigger)
      TRIGGER_AW_HELD: return aw_valid && !aw_ready;
      TRIGGER_W_HELD: return w_valid && !w_ready;
      TRIGGER_BAND_IN: return in_valid && in_ctx.first;
      default: return rand_below(300) == 0;
    endcase
  endfunction

  task automatic core_reset_round(input reset_trigger_e trigger);
    int first_cut;
    int first_after;
    int waited = 0;
    int marked = 0;
    int cut = 0;

    // Slow drain behind an aborted ensemble
    aw_prob   = 5 + rand_below(30);
    w_prob    = 5 + rand_below(30);
    done_prob = 0;
    first_cut = ens.size();
    add_ensemble(2, ABORT_ISSUING, pitch_e'(rand_below(2)));
    ens[first_cut].abort_at = rand_below(NUM_PAIRS);
    add_ensemble(8, ABORT_NONE, pitch_e'(rand_below(2)));
    repeat (NUM_PAIRS + 2) @(posedge clk);

    // Reset in the chosen state
    forever begin
      if (triggered(trigger)) break;
      if (++waited > TRIGGER_LIMIT) begin
        fail($sformatf("reset state %s never reached", trigger.name()));
        break;
      end
      @(posedge clk);
    end
    rst_n <= 1'b0;
    @(posedge clk);

    // The scheduler, the image port and the descriptor engine reset too
    in_flight.delete();
    bursts.delete();
    credit_owner.delete();
    drain_abort_edge.delete();
    drain_abort_ens.delete();
    credits = NUM_BUFFERS;
    halves_abort_edge.delete();
    halves_abort_ens.delete();
    issuing = 1'b0;
    issue_band = 0;
    issue_gap = 0;
    ens_pairs = 0;
    done_pending = -1;
    for (int e = first_cut; e < ens.size(); e++) begin
      if (!ens[e].released) begin
        ens[e].cut = 1'b1;
        ens[e].released = 1'b1;
        ens[e].issue_over = 1'b1;
        releases++;
        cut++;
        if (mark_model[ens[e].tag]) marked++;
      end
    end
    issue_ens = ens.size();
    credits_returned = 0;
    bands_issued = 0;
    bands_fed = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      expected_sat[t] = 0;
      reported_sat[t] = 0;
    end
    repeat (3 + rand_below(5)) @(posedge clk);
    rst_n <= 1'b1;

    // Both tags again
    aw_prob     = 10 + rand_below(91);
    w_prob      = 30 + rand_below(71);
    done_prob   = 60;
    first_after = ens.size();
    add_ensemble(1 + rand_below(4), ABORT_NONE, pitch_e'(rand_below(2)));
    ens[first_after].tag = ens[first_cut].tag;
    add_ensemble(1 + rand_below(4), ABORT_NONE, pitch_e'(rand_below(2)));
    ens[first_after+1].tag = ens[first_cut+1].tag;
    add_ensemble(1 + rand_below(4), ABORT_NONE, pitch_e'(rand_below(2)));
    wait_idle();
    check_images(first_after);
    $display("out: core reset with %s cut %0d ensembles, %0d of them with the abort mark set",
             trigger.name(), cut, marked);
    if (marked == 0) fail($sformatf("no abort mark was set at the reset with %s", trigger.name()));
  endtask

  initial begin
    automatic int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ u64_t'(seed);
    void'(next_rand());

    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_ctx      = '0;
    in_pix      = '0;
    out_shift   = '0;
    image_base  = '0;
    abort_valid = 1'b0;
    abort_tag   = '0;
    done_valid  = 1'b0;
    done_ready  = 1'b0;
    done_tag    = '0;
    aw_ready    = 1'b0;
    w_ready     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random phase: ensembles of every size, some aborted, random backpressure
    for (int n = 0; n < RANDOM_ENSEMBLES; n++) begin
      automatic abort_mode_e mode = ABORT_NONE;
      automatic pitch_e pitch = pitch_e'(rand_below(2));
      if (n % 4 == 1) mode = ABORT_ISSUING;
      if (n % 8 == 2) mode = ABORT_AT_BURST;
      if (n % 4 == 3) mode = ABORT_DRAINING;
      if (n % 8 == 6) mode = ABORT_PREPARED;
      if (n % 16 == 4 || n % 16 == 12) begin
        mode  = ABORT_HALVES;
        pitch = PITCH_HALF;
      end
      add_ensemble(mode == ABORT_PREPARED ? 2 + rand_below(7) : 1 + rand_below(8), mode, pitch);
    end
    while (issue_ens < ens.size()) begin
      aw_prob = 20 + rand_below(81);
      w_prob = 10 + rand_below(91);
      pause_prob = rand_below(4) == 0 ? 60 : rand_below(10);
      done_prob = 20 + rand_below(81);
      repeat (50 + rand_below(400)) @(posedge clk);
    end
    aw_prob   = 100;
    w_prob    = 100;
    done_prob = 60;
    wait_idle();

    // Throughput: bands back to back, AW and W ready 70% of the time, at full pitch and
    // then at half pitch
    aw_prob    = 70;
    w_prob     = 70;
    pause_prob = 0;
    measure    = 1'b1;
    add_ensemble(THROUGHPUT_BANDS / 2, ABORT_NONE, PITCH_FULL);
    add_ensemble(THROUGHPUT_BANDS / 2, ABORT_NONE, PITCH_FULL);
    while (issue_ens < ens.size()) @(posedge clk);
    full_stall_edges     = stall_edges;
    full_active_edges    = active_edges;
    full_measured_cycles = measured_cycles;
    full_measured_beats  = measured_beats;
    stall_edges          = 0;
    active_edges         = 0;
    measured_cycles      = 0;
    measured_beats       = 0;
    add_ensemble(THROUGHPUT_BANDS / 4, ABORT_NONE, PITCH_HALF);
    add_ensemble(THROUGHPUT_BANDS / 4, ABORT_NONE, PITCH_HALF);
    while (issue_ens < ens.size()) @(posedge clk);
    measure = 1'b0;
    aw_prob = 100;
    w_prob  = 100;
    wait_idle();

    check_images(0);
    $display("out: %0d bands, %0d bursts, %0d beats, %0d pixels written", bands_issued, aw_count,
             w_count, written_pix.num());

    // Core resets in mid-operation: each round resets the output stage in one state
    // and then runs both tags of the cut ensembles again
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      core_reset_round(reset_trigger_e'(round));
    end

    $display("out: abort drops by mark %0d, by buffer %0d, skips after a burst %0d", drop_by_mark,
             drop_by_buffer, skip_after_burst);
    $display("out: %0d bands arrived over %0d cycles after their abort, %0d aborted tags reused",
             late_arrivals, LATE_ISSUE, aborted_reuses);
    $display("out: throughput run stalled for credit in %0d of %0d cycles at full pitch",
             full_stall_edges, full_active_edges);
    $display("out: throughput run stalled for credit in %0d of %0d cycles at half pitch",
             stall_edges, active_edges);
    $display("out: image writes of %.3f beats per cycle at full pitch, %.3f at half pitch",
             real'(full_measured_beats) / real'(full_measured_cycles),
             real'(measured_beats) / real'(measured_cycles));
    $display("out: %0d pitch changes between bands, %0d aborts between the halves of a band",
             pitch_changes, aborts_between_halves);
    $display("out: on marked tags, %0d cycles of done without ready, %0d of ready without done",
             done_waits_marked, ready_alone_marked);
    if (drop_by_mark == 0 || drop_by_buffer == 0) fail("an abort path was never exercised");
    if (late_arrivals == 0) fail("no band of an aborted ensemble arrived late");
    if (aborted_reuses == 0) fail("no aborted tag was reused");
    if (done_waits_marked == 0 || ready_alone_marked == 0) begin
      fail("the done handshake was never split on an aborted tag");
    end
    if (BAND_BURSTS > 1 && skip_after_burst == 0)
      fail("no abort fell between two bursts of a band");
    // The reduced build's band is shorter than the issue latency, so four buffers
    // cannot hide it there; the rate is required of the full build
    if (NUM_PAIRS >= ISSUE_LAT && full_stall_edges * 100 > full_active_edges) begin
      fail("output stage does not keep up at 70% WREADY at full pitch");
    end
    if (NUM_PAIRS >= ISSUE_LAT && stall_edges * 100 > active_edges) begin
      fail("output stage does not keep up at 70% WREADY at half pitch");
    end
    if (pitch_changes == 0) fail("no band followed one of the other pitch");
    if (aborts_between_halves == 0) fail("no abort fell between the halves of a band");
    if (errors != 0) $fatal(1, "FAIL out: %0d errors", errors);
    $display("PASS out");
    $finish;
  end

endmodule
