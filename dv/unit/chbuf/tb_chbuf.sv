// Channel buffer test: random landed beats and window reads against an array model

module tb_chbuf;
  import cbf_pkg::*;

  localparam int CYCLES = 20_000;
  localparam int HOT_BLOCKS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  logic                                        wr_valid = 1'b0;
  pos_t                                        wr_pos = '0;
  logic    [   ROW_BEAT_W-1:0]                 wr_beat = '0;
  sample_t [BEAT_CHANNELS-1:0]                 wr_data = '0;
  logic                                        rd_valid = 1'b0;
  block_t  [ NUM_CHANNELS-1:0]                 rd_block = '0;
  sample_t [ NUM_CHANNELS-1:0][BUF_WINDOW-1:0] rd_data;

  cbf_chbuf u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_pos  (wr_pos),
      .i_wr_beat (wr_beat),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_block(rd_block),
      .o_rd_data (rd_data)
  );

  // Model: the samples of every channel, and the cycle each position was last written
  sample_t                                    model               [NUM_CHANNELS] [BUF_DEPTH];
  longint                                     written_at          [NUM_CHANNELS] [BUF_DEPTH];

  // Expected windows: old is the content before this cycle's write, new after it
  sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] exp_old_q           [           $];
  sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] exp_new_q           [           $];
  logic    [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] exp_known_q         [           $];
  block_t  [NUM_CHANNELS-1:0]                 exp_block_q         [           $];
  longint                                     exp_due_q           [           $];

  longint                                     cycle = 0;
  int                                         errors = 0;
  int                                         reads_checked = 0;
  int                                         samples_checked = 0;
  int                                         same_cycle_hits = 0;
  int                                         next_cycle_hits = 0;
  int                                         wraps = 0;
  block_t                                     hot                 [  HOT_BLOCKS];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic pos_t pick_pos();
    if (($urandom % 2) != 0)
      return pos_t'(BUF_BLOCK * int'(hot[$urandom%HOT_BLOCKS]) + int'($urandom % (2 * BUF_BLOCK)));
    return pos_t'($urandom);
  endfunction

  function automatic block_t pick_block();
    if (($urandom % 2) != 0) return hot[$urandom%HOT_BLOCKS];
    return block_t'($urandom);
  endfunction

  // One cycle of traffic, driven between clock edges
  function automatic void drive(logic do_write, logic do_read, pos_t pos, int beat);
    sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] old_window;
    sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] new_window;
    logic [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] known;
    wr_valid = do_write;
    rd_valid = do_read;
    if (do_write) begin
      wr_pos  = pos;
      wr_beat = ROW_BEAT_W'(beat);
      for (int i = 0; i < BEAT_CHANNELS; i++) wr_data[i] = sample_t'($urandom);
    end else begin
      wr_pos  = pos_t'($urandom);
      wr_beat = ROW_BEAT_W'($urandom);
    end
    if (do_read) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        rd_block[ch] = pick_block();
        if (rd_block[ch] == block_t'(BUF_BLOCKS - 1)) wraps++;
        for (int i = 0; i < BUF_WINDOW; i++) begin
          int p = (BUF_BLOCK * int'(rd_block[ch]) + i) % BUF_DEPTH;
          old_window[ch][i] = model[ch][p];
          known[ch][i] = written_at[ch][p] >= 0;
          if (written_at[ch][p] == cycle - 1) next_cycle_hits++;
        end
      end
    end else begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) rd_block[ch] = block_t'($urandom);
    end
    if (do_write) begin
      for (int i = 0; i < BEAT_CHANNELS; i++) begin
        int ch = BEAT_CHANNELS * beat + i;
        model[ch][pos] = wr_data[i];
        written_at[ch][pos] = cycle;
      end
    end
    if (do_read) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int i = 0; i < BUF_WINDOW; i++) begin
          int p = (BUF_BLOCK * int'(rd_block[ch]) + i) % BUF_DEPTH;
          new_window[ch][i] = model[ch][p];
          if (written_at[ch][p] == cycle) same_cycle_hits++;
        end
      end
      exp_old_q.push_back(old_window);
      exp_new_q.push_back(new_window);
      exp_known_q.push_back(known);
      exp_block_q.push_back(rd_block);
      exp_due_q.push_back(cycle + longint'(CHBUF_RD_LAT));
    end
  endfunction

  // Checker: a position written in the cycle of the read may return either value, and
  // one never written before that cycle is not checked
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (exp_due_q.size() != 0 && exp_due_q[0] == cycle) begin
      automatic sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] old_window = exp_old_q.pop_front();
      automatic sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] new_window = exp_new_q.pop_front();
      automatic logic [NUM_CHANNELS-1:0][BUF_WINDOW-1:0] known = exp_known_q.pop_front();
      automatic block_t [NUM_CHANNELS-1:0] block = exp_block_q.pop_front();
      void'(exp_due_q.pop_front());
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int i = 0; i < BUF_WINDOW; i++) begin
          if (!known[ch][i]) continue;
          if (rd_data[ch][i] !== old_window[ch][i] && rd_data[ch][i] !== new_window[ch][i]) begin
            fail($sformatf(
                 "channel %0d block %0d sample %0d is %0d, expected %0d",
                 ch,
                 block[ch],
                 i,
                 rd_data[ch][i],
                 old_window[ch][i]
                 ));
          end
          samples_checked++;
        end
      end
      reads_checked++;
    end
  end

  initial begin
    automatic int seed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < HOT_BLOCKS; i++) hot[i] = block_t'($urandom);
    hot[0] = block_t'(BUF_BLOCKS - 1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int pos = 0; pos < BUF_DEPTH; pos++) written_at[ch][pos] = -2;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Fill every position, reading all the while
    for (int pos = 0; pos < BUF_DEPTH; pos++) begin
      for (int beat = 0; beat < ROW_BEATS; beat++) begin
        @(negedge clk);
        drive(1'b1, ($urandom % 2) != 0, pos_t'(pos), beat);
      end
    end

    // Random traffic
    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      if (($urandom % 256) == 0) begin
        for (int h = 0; h < HOT_BLOCKS; h++) hot[h] = block_t'($urandom);
      end
      drive(($urandom % 10) < 7, ($urandom % 10) < 8, pick_pos(), int'($urandom % ROW_BEATS));
    end
    @(negedge clk);
    drive(1'b0, 1'b0, '0, 0);
    repeat (CHBUF_RD_LAT + 2) @(negedge clk);

    if (exp_due_q.size() != 0) fail($sformatf("%0d reads never checked", exp_due_q.size()));
    if (same_cycle_hits == 0) fail("no read of a position written in the same cycle");
    if (next_cycle_hits == 0) fail("no read of a position written in the cycle before");
    if (wraps == 0) fail("no window wrapping around the buffer");

    $display("chbuf: %0d reads, %0d samples checked at %0d channels", reads_checked,
             samples_checked, NUM_CHANNELS);
    $display("  same-cycle hits %0d, next-cycle hits %0d, wrapping windows %0d", same_cycle_hits,
             next_cycle_hits, wraps);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
