// Random legal drive of the window controller proof harness

module tb_window_ctrl_check;

  localparam int DEPTH = 16;
  localparam int FETCH = 4;
  localparam int QUEUE_DEPTH = 2;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int CYCLES = 20000;

  typedef logic [PTR_W-1:0] ptr_t;

  logic clk;
  logic rst_n;
  logic rd_valid;
  logic land_valid;
  logic land_last;
  logic band_valid;
  ptr_t band_low;
  ptr_t band_high;
  logic band_issue;
  logic band_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cbf_window_ctrl_check #(
      .DEPTH(DEPTH),
      .FETCH(FETCH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rd_valid  (rd_valid),
      .i_land_valid(land_valid),
      .i_land_last (land_last),
      .i_band_valid(band_valid),
      .i_band_low  (band_low),
      .i_band_high (band_high),
      .i_band_issue(band_issue),
      .i_band_done (band_done)
  );

  // Order and landing, written across cycles
  ptr_t released;
  ptr_t landed;
  ptr_t last_landed;
  ptr_t last_band_low;
  logic [1:0] count;
  assign released = u_check.u_dut.released_r;
  assign landed = u_check.land_pos;
  assign count = u_check.u_dut.count_r;
  always_ff @(posedge clk) begin
    last_landed   <= landed;
    last_band_low <= band_low;
  end

  assert property (@(posedge clk) disable iff (!rst_n) band_issue |=> count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    band_issue && count == '0 |=> released == last_band_low);
  assert property (@(posedge clk) disable iff (!rst_n)
    band_done && count == 2'd1 && !band_issue |=> count == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |=> ptr_t'(landed - last_landed) inside {[1 : FETCH]});

  // Event counts, so that a run that never reaches a state fails
  int unsigned reads_granted;
  int unsigned reads_held;
  int unsigned bands_issued;
  int unsigned bands_done;
  int unsigned short_reads;
  int unsigned issues_when_full;
  int unsigned resets;

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A new band at or above the last issued low, within the span rules
  task automatic pick_band();
    ptr_t base;
    ptr_t base_offset;
    ptr_t low;
    ptr_t high;
    if (count != '0) begin
      base = u_check.u_dut.queue_low_r[u_check.u_dut.tail_r-1'b1];
    end else begin
      base = u_check.u_dut.released_r;
    end
    base_offset = base - u_check.u_dut.released_r;
    if (base_offset >= ptr_t'(DEPTH + FETCH)) begin
      return;
    end
    low  = base + ptr_t'($urandom_range(DEPTH + FETCH - 1 - int'(base_offset)));
    high = low + ptr_t'($urandom_range(DEPTH - 1));
    while (ptr_t'((high | ptr_t'(FETCH - 1)) - low) >= ptr_t'(DEPTH)) begin
      high = high - 1'b1;
    end
    band_low   = low;
    band_high  = high;
    band_valid = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    rd_valid = 1'b0;
    land_valid = 1'b0;
    land_last = 1'b0;
    band_valid = 1'b0;
    band_low = '0;
    band_high = '0;
    band_issue = 1'b0;
    band_done = 1'b0;
    reads_granted = 0;
    reads_held = 0;
    bands_issued = 0;
    bands_done = 0;
    short_reads = 0;
    issues_when_full = 0;
    resets = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (band_issue) begin
        band_valid = 1'b0;
      end
      band_issue = 1'b0;

      // Reset now and then, in any state
      if (chance(1) && $urandom_range(9) == 0) begin
        rst_n = 1'b0;
        band_valid = 1'b0;
        band_done = 1'b0;
        rd_valid = 1'b0;
        land_valid = 1'b0;
        resets++;
        continue;
      end
      rst_n = 1'b1;

      // Reads and landing
      rd_valid = chance(60);
      land_valid = u_check.u_dut.landed_r != u_check.u_dut.reserved_r && chance(60);
      land_last = chance(10);

      // The band presented next stays until issued, now and then replaced
      band_done = count != '0 && chance(25);
      if ((!band_valid && chance(50)) || (band_valid && chance(3))) begin
        pick_band();
      end
      #1;
      band_issue = band_valid && u_check.band_ready && chance(70);

      if (rd_valid && u_check.rd_ready) reads_granted++;
      if (rd_valid && !u_check.rd_ready) reads_held++;
      if (land_valid && land_last) short_reads++;
      if (band_issue) bands_issued++;
      if (band_issue && count == 2'(QUEUE_DEPTH - 1) && !band_done) begin
        issues_when_full++;
      end
      if (band_done) bands_done++;
    end

    $display("reads granted %0d, held %0d, short %0d", reads_granted, reads_held, short_reads);
    $display("bands issued %0d, done %0d, filled the queue %0d, resets %0d", bands_issued,
             bands_done, issues_when_full, resets);
    if (reads_granted == 0 || reads_held == 0 || short_reads == 0 || bands_issued < 100
        || bands_done == 0 || issues_when_full == 0 || resets == 0) begin
      $error("stimulus missed a state");
    end
    $finish;
  end

endmodule
