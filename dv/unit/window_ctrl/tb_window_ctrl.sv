// Window controller test: a random scheduler against unwrapped stream positions

module tb_window_ctrl;
  import cbf_pkg::*;

  localparam int DEPTH = BUF_DEPTH;
  localparam int FETCH = FETCH_ROWS;
  localparam longint DEPTH_L = longint'(DEPTH);
  localparam longint FETCH_L = longint'(FETCH);
  localparam int QUEUE_DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int READS_OUTSTANDING = MAX_OUTSTANDING_READS;
  localparam int STALL_LIMIT = 4000;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef longint unsigned u64_t;

  logic clk;
  logic rst_n;
  logic rd_valid;
  logic rd_ready;
  ptr_t rd_pos;
  logic land_valid;
  logic land_last;
  ptr_t land_pos;
  logic band_valid;
  ptr_t band_low;
  ptr_t band_high;
  logic band_ready;
  logic band_issue;
  logic band_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cbf_window_ctrl #(
      .DEPTH      (DEPTH),
      .FETCH      (FETCH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .o_rd_pos    (rd_pos),
      .i_land_valid(land_valid),
      .i_land_last (land_last),
      .o_land_pos  (land_pos),
      .i_band_valid(band_valid),
      .i_band_low  (band_low),
      .i_band_high (band_high),
      .o_band_ready(band_ready),
      .i_band_issue(band_issue),
      .i_band_done (band_done)
  );

  // Random numbers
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

  function automatic bit chance(input int percent);
    return rand_below(100) < percent;
  endfunction

  // Test plan: segments of rows and the bands that read them, in row offsets
  typedef struct {
    int rows;  // rows actually fetched; the last group may be short
    int groups;
    longint base;  // stream position of the first row, once its first read is granted
    bit started;
    bit aborted;
  } segment_t;

  typedef struct {
    int segment;
    int low;
    int high;
  } band_plan_t;

  segment_t segments[$];
  band_plan_t bands[$];

  // Knobs of a phase
  int p_read;
  int p_land;
  int p_present;
  int p_issue;
  int p_abort;
  int latency_max;
  int band_time;

  // Scheduler state, in unwrapped stream positions
  typedef struct {
    longint pos;
    int rows;
    longint due;
  } read_t;

  typedef struct {
    longint low;
    longint high;
    longint due;
  } flight_t;

  read_t reads[$];
  flight_t flights[$];
  longint token[DEPTH];
  longint now;
  int read_segment;
  int read_group;
  int landed_rows;
  int next_band;
  bit presented;
  longint pending_low;
  longint pending_high;
  longint abort_at;
  longint last_progress;
  int errors;
  int bands_issued;
  int bands_aborted;
  int reads_granted;
  int rows_landed;
  int max_span_bands;
  int stalled_cycles;

  // Reference pointers from the rules
  longint ref_released;
  longint ref_landed;
  longint ref_reserved;

  function automatic ptr_t wrap(input longint position);
    return ptr_t'(position % (2 * DEPTH_L));
  endfunction

  function automatic longint group_end(input longint position);
    return (position / FETCH_L + 1) * FETCH_L;
  endfunction

  function automatic int slot_of(input longint position);
    return int'(position % DEPTH_L);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR t=%0d: %s", now, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic check_tokens(input longint low, input longint high, input string when);
    for (longint p = low; p <= high; p++) begin
      longint holder = token[slot_of(p)];
      if (holder != p) begin
        fail($sformatf("%s: band [%0d, %0d] finds %0d at %0d", when, low, high, holder, p));
        return;
      end
    end
  endtask

  // Plan of one phase
  task automatic plan_segments(input int count, input int span_mode);
    for (int s = 0; s < count; s++) begin
      segment_t segment;
      int groups = 16 + rand_below(400);
      int rows = groups * FETCH;
      int low;
      int first = segments.size();
      if (chance(30)) rows -= 1 + rand_below(FETCH - 1);
      segment.rows = rows;
      segment.groups = groups;
      segment.base = 0;
      segment.started = 1'b0;
      segment.aborted = 1'b0;
      segments.push_back(segment);

      low = span_mode == 1 ? 0 : rand_below(FETCH);
      while (low < rows) begin
        band_plan_t band;
        int span;
        int high;
        if (span_mode == 1 || chance(10)) begin
          // Largest accepted span: from low to the end of the high row's group
          span = DEPTH - low % FETCH;
          high = low + span - 1;
        end else begin
          span = 1 + rand_below(DEPTH);
          high = low + span - 1;
          while ((high | (FETCH - 1)) - low >= DEPTH) high--;
        end
        if (high >= rows) high = rows - 1;
        band.segment = first;
        band.low = low;
        band.high = high;
        bands.push_back(band);
        if (span_mode == 1) low += FETCH * (1 + rand_below(4));
        else low += rand_below(3) == 0 ? 0 : rand_below(24);
      end
    end
  endtask

  // One cycle of the scheduler: drive after the falling edge, commit at the rising edge
  task automatic cycle();
    bit rd_take;
    bit land_take;
    bit issue_take;
    bit done_take;
    bit exp_rd_ready;
    bit exp_band_ready;
    bit present;
    longint landed_next;
    read_t read;

    @(negedge clk);
    now++;

    // A segment takes its base from reserved as soon as the read engine reaches it,
    // so that its bands can be presented before its first read is granted
    if (read_segment < segments.size() && !segments[read_segment].started) begin
      segments[read_segment].base = ref_reserved;
      segments[read_segment].started = 1'b1;
    end

    // Read request
    rd_valid = 1'b0;
    if (read_segment < segments.size() && reads.size() < READS_OUTSTANDING && chance(p_read)) begin
      rd_valid = 1'b1;
    end

    // Landing of the oldest outstanding row
    land_valid = 1'b0;
    land_last  = 1'b0;
    if (reads.size() > 0 && reads[0].due <= now && chance(p_land)) begin
      land_valid = 1'b1;
      land_last  = landed_rows == reads[0].rows - 1;
    end

    // Band presented next
    while (next_band < bands.size() && segments[bands[next_band].segment].aborted) begin
      next_band++;
      bands_aborted++;
    end
    present = chance(p_present);
    if (!presented && next_band < bands.size() && segments[bands[next_band].segment].started
        && present) begin
      band_plan_t band = bands[next_band];
      presented = 1'b1;
      pending_low = segments[band.segment].base + longint'(band.low);
      pending_high = segments[band.segment].base + longint'(band.high);
      abort_at = chance(p_abort) ? now + longint'(rand_below(60)) : -1;
    end
    band_valid = presented;
    band_low   = wrap(pending_low);
    band_high  = wrap(pending_high);

    // Last buffer read of the oldest band
    band_done  = flights.size() > 0 && flights[0].due <= now;
    band_issue = 1'b0;
    #1;

    // Outputs against the reference
    exp_rd_ready = ref_reserved + FETCH_L <= ref_released + DEPTH_L;
    if (rd_ready !== exp_rd_ready) begin
      fail($sformatf(
           "read ready %0b, expected %0b (released %0d reserved %0d)",
           rd_ready,
           exp_rd_ready,
           ref_released,
           ref_reserved
           ));
    end
    if (rd_pos !== wrap(ref_reserved)) fail("read position differs from reserved");
    if (land_pos !== wrap(ref_landed)) fail("landing position differs from landed");
    if (presented) begin
      exp_band_ready = pending_high < ref_landed && flights.size() < QUEUE_DEPTH;
      if (band_ready !== exp_band_ready) begin
        fail($sformatf(
             "band [%0d, %0d] ready %0b, expected %0b (landed %0d)",
             pending_low,
             pending_high,
             band_ready,
             exp_band_ready,
             ref_landed
             ));
      end
      if (!band_ready) stalled_cycles++;
    end

    // Band issue
    issue_take = presented && band_ready && chance(p_issue);
    band_issue = issue_take;

    // An abort withdraws the band and drops the rest of its segment
    if (presented && !issue_take && abort_at >= 0 && now >= abort_at) begin
      int segment = bands[next_band].segment;
      segments[segment].aborted = 1'b1;
      presented = 1'b0;
      band_valid = 1'b0;
      if (read_segment == segment) begin
        read_segment++;
        read_group = 0;
        rd_valid   = 1'b0;
      end
    end
    #1;

    rd_take = rd_valid && rd_ready;
    land_take = land_valid;
    done_take = band_done;

    // Reference update
    landed_next = ref_landed;
    if (land_take) begin
      longint position = ref_landed;
      token[slot_of(position)] = position;
      if (land_last) begin
        landed_next = group_end(position);
        for (longint p = position + 1; p < landed_next; p++) token[slot_of(p)] = -1;
      end else begin
        landed_next = position + 1;
      end
      landed_rows++;
      rows_landed++;
      if (landed_next == reads[0].pos + FETCH_L) begin
        void'(reads.pop_front());
        landed_rows = 0;
      end
    end

    if (rd_take) begin
      segment_t segment = segments[read_segment];
      if (ref_reserved != segment.base + longint'(read_group) * FETCH_L) begin
        fail("read out of place in its segment");
      end
      read.pos  = ref_reserved;
      read.rows = read_group == segment.groups - 1 ? segment.rows - read_group * FETCH : FETCH;
      read.due  = now + 2 + longint'(rand_below(latency_max));
      if (reads.size() > 0 && reads[$].due > read.due) read.due = reads[$].due;
      reads.push_back(read);
      reads_granted++;
      ref_reserved += FETCH_L;
      read_group++;
      if (read_group == segment.groups) begin
        read_segment++;
        read_group = 0;
      end
    end

    if (done_take) begin
      check_tokens(flights[0].low, flights[0].high, "last buffer read");
      void'(flights.pop_front());
    end

    if (issue_take) begin
      flight_t flight;
      check_tokens(pending_low, pending_high, "issue");
      if (group_end(pending_high) - pending_low == DEPTH_L) max_span_bands++;
      flight.low  = pending_low;
      flight.high = pending_high;
      flight.due  = now + longint'(band_time) + longint'(rand_below(band_time));
      if (flights.size() > 0 && flights[$].due >= flight.due) flight.due = flights[$].due + 1;
      flights.push_back(flight);
      bands_issued++;
      presented = 1'b0;
      next_band++;
    end

    // Released: oldest band in flight, else the band presented next, held below landed
    if (flights.size() > 0) begin
      ref_released = flights[0].low;
    end else if (band_valid && !issue_take) begin
      ref_released = pending_low < landed_next ? pending_low : landed_next;
    end
    ref_landed = landed_next;

    if (rd_take || land_take || issue_take || done_take) last_progress = now;
    if (now - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "no progress for %0d cycles: band %0d of %0d, released %0d landed %0d reserved %0d",
             STALL_LIMIT, next_band, bands.size(), ref_released, ref_landed, ref_reserved);
    end
  endtask

  task automatic run_phase(input string name, input int count, input int span_mode);
    int first_band = bands.size();
    int issued_before = bands_issued;
    int aborted_before = bands_aborted;
    int largest_before = max_span_bands;
    plan_segments(count, span_mode);
    while (next_band < bands.size() || flights.size() > 0 || reads.size() > 0
           || read_segment < segments.size()) begin
      cycle();
    end
    $display("phase %s: %0d bands planned, %0d issued (%0d at the largest span), %0d dropped",
             name, bands.size() - first_band, bands_issued - issued_before,
             max_span_bands - largest_before, bands_aborted - aborted_before);
    if (span_mode == 1 && max_span_bands == largest_before) begin
      fail("no band of the largest span was issued");
    end
  endtask

  int seed;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ u64_t'(seed);
    for (int i = 0; i < 8; i++) void'(next_rand());

    for (int i = 0; i < DEPTH; i++) token[i] = -1;
    now = 0;
    errors = 0;
    bands_issued = 0;
    bands_aborted = 0;
    reads_granted = 0;
    rows_landed = 0;
    max_span_bands = 0;
    stalled_cycles = 0;
    abort_at = -1;
    pending_low = 0;
    pending_high = 0;
    read_segment = 0;
    read_group = 0;
    landed_rows = 0;
    next_band = 0;
    presented = 1'b0;
    ref_released = 0;
    ref_landed = 0;
    ref_reserved = 0;
    last_progress = 0;

    rd_valid = 1'b0;
    land_valid = 1'b0;
    land_last = 1'b0;
    band_valid = 1'b0;
    band_low = '0;
    band_high = '0;
    band_issue = 1'b0;
    band_done = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Free running: reads and landings as fast as allowed
    p_read = 100;
    p_land = 100;
    p_present = 100;
    p_issue = 100;
    p_abort = 0;
    latency_max = 40;
    band_time = 8;
    run_phase("fast", 6, 0);

    // Every band at the largest accepted span
    run_phase("largest span", 4, 1);

    // Slow scheduler and memory
    p_read = 40;
    p_land = 50;
    p_present = 20;
    p_issue = 30;
    latency_max = 150;
    band_time = 64;
    run_phase("throttled", 4, 0);

    // Aborts withdraw bands and skip the rest of their segment
    p_read = 90;
    p_land = 90;
    p_present = 60;
    p_issue = 60;
    p_abort = 5;
    latency_max = 60;
    band_time = 16;
    run_phase("aborts", 8, 0);

    $display(
        "%0d reads, %0d rows landed, %0d bands issued, %0d dropped, %0d cycles waiting for rows",
        reads_granted, rows_landed, bands_issued, bands_aborted, stalled_cycles);
    if (bands_aborted == 0) fail("no abort was exercised");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
