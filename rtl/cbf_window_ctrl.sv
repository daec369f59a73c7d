// Channel buffer window controller

// We keep the released, landed and reserved pointers one bit wider than a buffer
// position, so that every comparison is taken as an offset from released and never
// confuses a full window with an empty one. A read of FETCH rows is granted when it
// fits below released + DEPTH, a band may issue once its highest position has landed,
// and the low positions of issued bands wait in a queue until their last buffer read.
// While no band is in flight, released follows the low of the band presented next
// (held no higher than landed), so that the rows of a band of the largest span can
// still be fetched.
module cbf_window_ctrl
  import cbf_pkg::*;
#(
    parameter int DEPTH = BUF_DEPTH,
    parameter int FETCH = FETCH_ROWS,
    parameter int QUEUE_DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // RF reads: the next read takes positions o_rd_pos to o_rd_pos + FETCH - 1
    input  logic             i_rd_valid,
    output logic             o_rd_ready,
    output logic [PTR_W-1:0] o_rd_pos,
    // Landed rows, in read order
    input  logic             i_land_valid,
    input  logic             i_land_last,
    output logic [PTR_W-1:0] o_land_pos,
    // Next band to issue
    input  logic             i_band_valid,
    input  logic [PTR_W-1:0] i_band_low,
    input  logic [PTR_W-1:0] i_band_high,
    output logic             o_band_ready,
    input  logic             i_band_issue,
    // Last buffer read of the oldest issued band
    input  logic             i_band_done
);

  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [PTR_W:0] ptr_sum_t;
  typedef logic [QUEUE_W-1:0] queue_index_t;
  typedef logic [COUNT_W-1:0] count_t;

  initial begin
    if (DEPTH != 2 ** (PTR_W - 1) || FETCH != 2 ** $clog2(FETCH) || FETCH > DEPTH) begin
      $error("DEPTH and FETCH must be powers of two with FETCH <= DEPTH");
    end
    if (QUEUE_DEPTH < 2 || QUEUE_DEPTH != 2 ** QUEUE_W) begin
      $error("QUEUE_DEPTH must be a power of two, at least 2");
    end
  end

  ptr_t released_r;
  ptr_t released_nxt;
  ptr_t landed_r;
  ptr_t landed_nxt;
  ptr_t reserved_r;
  ptr_t reserved_nxt;
  ptr_t [QUEUE_DEPTH-1:0] queue_low_r;
  queue_index_t head_r;
  queue_index_t head_nxt;
  queue_index_t tail_r;
  queue_index_t tail_nxt;
  count_t count_r;
  count_t count_nxt;

  ptr_t landed_off;
  ptr_t landed_nxt_off;
  ptr_t reserved_off;
  ptr_t low_off;
  ptr_t high_off;
  ptr_t tail_low_off;
  ptr_sum_t fetch_end;
  logic rd_take;
  logic queue_full;
  logic band_landed;
  logic head_in_queue;
  ptr_t head_low;

  // Offsets from released
  assign landed_off = landed_r - released_r;
  assign landed_nxt_off = landed_nxt - released_r;
  assign reserved_off = reserved_r - released_r;
  assign low_off = i_band_low - released_r;
  assign high_off = i_band_high - released_r;
  assign tail_low_off = queue_low_r[tail_r-1'b1] - released_r;

  // Reads, below released + DEPTH
  assign fetch_end = ptr_sum_t'(reserved_off) + ptr_sum_t'(FETCH);
  assign o_rd_ready = fetch_end <= ptr_sum_t'(DEPTH);
  assign o_rd_pos = reserved_r;
  assign rd_take = i_rd_valid && o_rd_ready;
  assign reserved_nxt = rd_take ? reserved_r + ptr_t'(FETCH) : reserved_r;

  // Landing; the last row of a short read skips to the end of its group
  assign o_land_pos = landed_r;
  always_comb begin
    landed_nxt = landed_r;
    if (i_land_valid) begin
      if (i_land_last) begin
        landed_nxt = (landed_r | ptr_t'(FETCH - 1)) + 1'b1;
      end else begin
        landed_nxt = landed_r + 1'b1;
      end
    end
  end

  // Band issue once its high position has landed
  assign queue_full = count_r == count_t'(QUEUE_DEPTH);
  assign band_landed = low_off <= high_off && high_off < landed_off;
  assign o_band_ready = band_landed && !queue_full;

  // Queue of issued bands
  assign head_nxt = i_band_done ? head_r + 1'b1 : head_r;
  assign tail_nxt = i_band_issue ? tail_r + 1'b1 : tail_r;
  assign count_nxt = count_r + count_t'(i_band_issue) - count_t'(i_band_done);

  // Released: oldest issued low, else the next band's low held below landed
  always_comb begin
    if (i_band_done) begin
      head_in_queue = count_r > count_t'(1);
      head_low = queue_low_r[head_r+1'b1];
    end else begin
      head_in_queue = count_r != '0;
      head_low = queue_low_r[head_r];
    end

    if (head_in_queue) begin
      released_nxt = head_low;
    end else if (i_band_issue) begin
      released_nxt = i_band_low;
    end else if (i_band_valid) begin
      released_nxt = low_off <= landed_nxt_off ? i_band_low : landed_nxt;
    end else begin
      released_nxt = released_r;
    end
  end

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
      landed_r <= '0;
      reserved_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      released_r <= released_nxt;
      landed_r <= landed_nxt;
      reserved_r <= reserved_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_band_issue) begin
      queue_low_r[tail_r] <= i_band_low;
    end
  end

  // Assertions

  ptr_t band_span;
  ptr_t band_aligned_span;
  logic issue_legal;
  logic done_legal;
  logic land_legal;
  logic low_legal;
  logic span_legal;
  assign band_span = i_band_high - i_band_low;
  assign band_aligned_span = (i_band_high | ptr_t'(FETCH - 1)) - i_band_low;

  // Scheduler protocol: a band's low lies at or above released and at or above the
  // last issued low, and its span to the end of its high row's group fits the buffer
  assign issue_legal = !i_band_issue || (i_band_valid && o_band_ready);
  assign done_legal = !i_band_done || count_r != '0;
  assign land_legal = !i_land_valid || landed_r != reserved_r;
  assign low_legal = !i_band_valid
      || (low_off < ptr_t'(DEPTH + FETCH) && (count_r == '0 || low_off >= tail_low_off));
  assign span_legal = !i_band_valid
      || (band_span < ptr_t'(DEPTH) && band_aligned_span < ptr_t'(DEPTH));

  // The requests are free inputs of a proof, so there they are assumed
`ifdef FORMAL
  assume property (@(posedge i_clk) !i_rst_n || issue_legal);
  assume property (@(posedge i_clk) !i_rst_n || done_legal);
  assume property (@(posedge i_clk) !i_rst_n || land_legal);
  assume property (@(posedge i_clk) !i_rst_n || low_legal);
  assume property (@(posedge i_clk) !i_rst_n || span_legal);
`else
  assert property (@(posedge i_clk) !i_rst_n || issue_legal);
  assert property (@(posedge i_clk) !i_rst_n || done_legal);
  assert property (@(posedge i_clk) !i_rst_n || land_legal);
  assert property (@(posedge i_clk) !i_rst_n || low_legal);
  assert property (@(posedge i_clk) !i_rst_n || span_legal);
`endif

  // Pointer order: released <= landed <= reserved <= released + DEPTH
  assert property (@(posedge i_clk)
    !i_rst_n || (landed_off <= reserved_off && reserved_off <= ptr_t'(DEPTH)));
  assert property (@(posedge i_clk) !i_rst_n || (reserved_r & ptr_t'(FETCH - 1)) == '0);

  // Queue bookkeeping
  assert property (@(posedge i_clk) !i_rst_n || count_r <= count_t'(QUEUE_DEPTH));
  assert property (@(posedge i_clk) !i_rst_n || tail_r == head_r + queue_index_t'(count_r));
  assert property (@(posedge i_clk) !i_rst_n || count_r == '0 || queue_low_r[head_r] == released_r);

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry_checks
    queue_index_t rank;
    logic entry_valid;
    logic next_valid;
    ptr_t entry_off;
    ptr_t next_off;
    ptr_t entry_gap;
    ptr_sum_t entry_fetch_end;
    assign rank = queue_index_t'(k) - head_r;
    assign entry_valid = count_t'(rank) < count_r;
    assign next_valid = count_t'(rank) + 1'b1 < count_r;
    assign entry_off = queue_low_r[k] - released_r;
    assign next_off = queue_low_r[(k+1)%QUEUE_DEPTH] - released_r;
    assign entry_gap = reserved_r - queue_low_r[k];
    assign entry_fetch_end = ptr_sum_t'(entry_gap) + ptr_sum_t'(FETCH);

    // Issued lows are ordered and landed
    assert property (@(posedge i_clk) !i_rst_n || !entry_valid || entry_off < landed_off);
    assert property (@(posedge i_clk) !i_rst_n || !next_valid || entry_off <= next_off);

    // No overwrite: a granted read stays below every issued band's low + DEPTH
    assert property (@(posedge i_clk)
      !i_rst_n || !(rd_take && entry_valid) || entry_fetch_end <= ptr_sum_t'(DEPTH));
  end

  // No overwrite of the landed rows of the band presented next
  ptr_t pending_gap;
  ptr_sum_t pending_fetch_end;
  assign pending_gap = reserved_r - i_band_low;
  assign pending_fetch_end = ptr_sum_t'(pending_gap) + ptr_sum_t'(FETCH);
  assert property (@(posedge i_clk)
    !i_rst_n || !(rd_take && i_band_valid && low_off <= reserved_off)
    || pending_fetch_end <= ptr_sum_t'(DEPTH));

  // No underrun: a band may issue only when low and high lie below landed
  ptr_t high_gap;
  ptr_t low_gap;
  assign high_gap = landed_r - i_band_high - 1'b1;
  assign low_gap  = landed_r - i_band_low - 1'b1;
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_band_valid && o_band_ready)
    || (high_gap < ptr_t'(DEPTH) && low_gap < ptr_t'(DEPTH)));

  // Progress: a read that fits and a band that has landed are granted at once
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_rd_valid && reserved_r + ptr_t'(FETCH) - released_r <= ptr_t'(DEPTH))
    || o_rd_ready);
  ptr_sum_t band_end_off;
  assign band_end_off = ptr_sum_t'(low_off) + ptr_sum_t'(band_span);
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_band_valid && !queue_full && band_span < ptr_t'(DEPTH)
                  && band_end_off < ptr_sum_t'(landed_off)) || o_band_ready);

  // Progress: a presented band of legal span never waits on a read that waits on it
  ptr_t released_target;
  assign released_target = low_off <= landed_off ? i_band_low : landed_r;
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_band_valid && count_r == '0 && released_r == released_target
                  && landed_r == reserved_r && !o_band_ready) || o_rd_ready);

endmodule
