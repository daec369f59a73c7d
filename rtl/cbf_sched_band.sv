// Band generation, preparation and issue

// Each pass from the fetcher is cut into bands, and every band asks for its own row
// range a few bands ahead of issue. The range becomes a pair of window pointers through
// the pass's offset, the band is handed to the datapath to prepare, and the prepared
// bands wait in issue order. The oldest one issues once the datapath can start it, its
// rows have landed (rule 2) and, if it produces output, a band buffer credit is held.
// A half-pitch band is prepared and issued as two half-bands, h = 0 then h = 1, which
// stay one unit: h = 0 issues only once h = 1 is prepared, and only h = 0 takes a
// credit. A band whose rows all lie outside the acquisition, and a band of an aborted
// ensemble that was already prepared, issue without the window. Every other band of an
// aborted ensemble is dropped before preparation, and a marker in place of its last
// band still ends the ensemble here.
module cbf_sched_band
  import cbf_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Passes from the fetcher
    input  logic     i_seg_valid,
    output logic     o_seg_ready,
    input  seg_pos_t i_seg,

    input logic [NUM_CTX-1:0] i_ctx_aborted,

    // Row ranges of bands
    output logic       o_range_valid,
    input  logic       i_range_ready,
    output logic       o_range_bank,
    output angle_idx_t o_range_angle,
    output row_t       o_range_row_low,
    output row_t       o_range_row_high,
    output len_t       o_range_length,
    input  logic       i_range_result_valid,
    input  range_t     i_range_result,

    // Datapath
    output logic  o_prep_valid,
    input  logic  i_prep_ready,
    output band_t o_prep_band,
    input  logic  i_issue_ready,
    output logic  o_issue,
    input  logic  i_read_done,
    input  logic  i_credit,

    // Window
    output logic  o_win_band_valid,
    output wptr_t o_win_band_low,
    output wptr_t o_win_band_high,
    input  logic  i_win_band_ready,
    output logic  o_win_band_issue,
    output logic  o_win_band_done,

    // Ensemble ends and band order counts
    output logic  o_band_end_valid,
    output ctx_t  o_band_end_ctx,
    output tag_t  o_band_end_tag,
    output mark_t o_issue_count,
    output mark_t o_output_count,
    output mark_t o_read_count,
    output mark_t o_return_count,

    // Abort reminder for a prepared band issued after its ensemble's abort
    output logic o_abort_again_valid,
    output tag_t o_abort_again_tag,

    // Progress
    output logic o_angle_done,
    output logic o_wait_rows,
    output logic o_wait_table,
    output logic o_wait_credit,
    output logic o_idle
);

  localparam int PASS_QUEUE = 4;
  localparam int INFO_QUEUE = RANGE_BANDS;
  localparam int ISSUE_QUEUE = 4;
  localparam int DONE_QUEUE = 4;
  localparam int CREDITS = 4;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int PENDING_W = $clog2(INFO_QUEUE + ISSUE_QUEUE + 2);

  typedef struct packed {
    logic       marker;
    logic       final_band;
    logic       angle_end;
    ctx_t       ctx;
    logic       bank;
    tag_t       tag;
    angle_idx_t angle;
    role_e      role;
    pitch_e     pitch;
    row_t       row;
    row_t       img_row;
    tile_band_t tile_band;
    len_t       length;
    wptr_t      offset;
    range_t     pass_range;
  } band_info_t;

  // Passes fetched ahead of their bands. The queue lets the fetcher move on to the next
  // pass's rows as soon as this one's reads have gone out.
  logic                                queued_valid;
  seg_pos_t                            queued;
  logic                                queued_pop;
  logic     [$clog2(PASS_QUEUE+1)-1:0] queued_count;

  assign o_seg_ready = queued_count != ($clog2(PASS_QUEUE + 1))'(PASS_QUEUE);

  cbf_sched_fifo #(
      .DATA_T(seg_pos_t),
      .DEPTH (PASS_QUEUE)
  ) u_pass_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_seg_valid && o_seg_ready),
      .i_data (i_seg),
      .i_pop  (queued_pop),
      .o_valid(queued_valid),
      .o_data (queued),
      .o_count(queued_count)
  );

  // Pass being cut into bands
  logic                                  pass_valid_r;
  seg_pos_t                              pass_r;
  bands_t                                band_r;
  row_t                                  row_r;
  row_t                                  img_row_r;
  logic                                  pass_aborted;
  logic                                  last_band;
  logic                                  info_room;
  logic                                  emit;
  logic                                  drop_pass;
  band_info_t                            info;
  logic       [$clog2(INFO_QUEUE+1)-1:0] info_count;

  assign queued_pop = queued_valid && !pass_valid_r;
  assign pass_aborted = i_ctx_aborted[pass_r.seg.ctx];
  assign last_band = band_r == pass_r.seg.bands - 1'b1;
  assign info_room = info_count != ($clog2(INFO_QUEUE + 1))'(INFO_QUEUE);
  assign drop_pass = pass_valid_r && pass_aborted && !pass_r.seg.final_seg;
  assign emit = pass_valid_r && !drop_pass && info_room && i_range_ready;

  always_comb begin
    info.marker = pass_aborted;
    info.final_band = pass_r.seg.final_seg && (last_band || pass_aborted);
    info.angle_end = pass_r.seg.last_tile && last_band;
    info.ctx = pass_r.seg.ctx;
    info.bank = pass_r.seg.bank;
    info.tag = pass_r.seg.tag;
    info.angle = pass_r.seg.angle;
    info.role = pass_r.seg.role;
    info.pitch = pass_r.seg.pitch;
    info.row = row_r;
    info.img_row = img_row_r;
    info.tile_band = tile_band_t'(band_r);
    info.length = pass_r.seg.length;
    info.offset = pass_r.offset;
    info.pass_range = pass_r.range;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
    end else if (queued_pop) begin
      pass_valid_r <= 1'b1;
    end else if (drop_pass || (emit && (last_band || pass_aborted))) begin
      pass_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queued_pop) begin
      pass_r    <= queued;
      band_r    <= '0;
      row_r     <= queued.seg.row;
      img_row_r <= queued.seg.img_row;
    end else if (emit) begin
      band_r    <= band_r + 1'b1;
      row_r     <= row_r + row_t'(BAND_ROWS);
      img_row_r <= img_row_r + row_t'(BAND_ROWS);
    end
  end

  assign o_range_valid = emit;
  assign o_range_bank = pass_r.seg.bank;
  assign o_range_angle = pass_r.seg.angle;
  assign o_range_row_low = row_r;
  assign o_range_row_high = row_r + row_t'(BAND_ROWS - 1);
  assign o_range_length = pass_r.seg.length;

  // Bands waiting for their ranges
  band_info_t info_head;
  logic       info_valid;
  range_t     range_head;
  logic       range_valid;
  logic       compose;
  logic       commit;
  logic       drop;
  logic       head_half;
  logic       second_r;

  cbf_sched_fifo #(
      .DATA_T(band_info_t),
      .DEPTH (INFO_QUEUE)
  ) u_info_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (emit),
      .i_data (info),
      .i_pop  (compose),
      .o_valid(info_valid),
      .o_data (info_head),
      .o_count(info_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Ranges pair with the bands queued above, which bound its fill level
  cbf_sched_fifo #(
      .DATA_T(range_t),
      .DEPTH (INFO_QUEUE)
  ) u_range_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_range_result_valid),
      .i_data (i_range_result),
      .i_pop  (compose),
      .o_valid(range_valid),
      .o_data (range_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Prepared bands, in issue order
  issue_t composed;
  issue_t iq_head;
  logic iq_valid;
  logic [$clog2(ISSUE_QUEUE+1)-1:0] iq_count;
  logic iq_full;
  logic issue;
  logic prep_valid_r;
  band_t prep_band_r;
  issue_t prep_issue_r;
  logic prep_take;

  // A half-pitch band is committed twice from the head, h = 0 and then h = 1. Once h = 0
  // is committed an abort no longer drops the band, because h = 0 will issue and its
  // band buffer is freed only by a complete band.
  assign head_half = info_head.pitch == PITCH_HALF;
  assign drop = !second_r && (info_head.marker || i_ctx_aborted[info_head.ctx]);
  assign iq_full = iq_count == ($clog2(ISSUE_QUEUE + 1))'(ISSUE_QUEUE);
  assign commit = info_valid && range_valid && !drop && !prep_valid_r && !iq_full;
  assign compose = (commit && (!head_half || second_r)) || (info_valid && range_valid && drop);
  assign prep_take = prep_valid_r && i_prep_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else if (commit && head_half) begin
      second_r <= !second_r;
    end
  end

  always_comb begin
    composed.ctx = info_head.ctx;
    composed.tag = info_head.tag;
    composed.low = wptr_t'(range_head.low) + info_head.offset;
    composed.high = wptr_t'(range_head.high) + info_head.offset;
    composed.rows = !range_head.empty;
    composed.out_band = info_head.role inside {ROLE_LAST, ROLE_ONLY} && !second_r;
    composed.angle_end = info_head.angle_end && (!head_half || second_r);
    composed.pitch = info_head.pitch;
    composed.odd = second_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
    end else if (commit) begin
      prep_valid_r <= 1'b1;
    end else if (prep_take) begin
      prep_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      prep_band_r <= '{
          bank: info_head.bank,
          tag: info_head.tag,
          angle: info_head.angle,
          role: info_head.role,
          pitch: info_head.pitch,
          odd: second_r,
          row: info_head.row,
          img_row: info_head.img_row,
          tile_band: info_head.tile_band,
          need_low: range_head.low,
          need_high: range_head.high,
          need_empty: range_head.empty,
          length: info_head.length,
          pos_off: info_head.offset[POS_W-1:0],
          last: info_head.final_band
      };
      prep_issue_r <= composed;
    end
  end

  assign o_prep_valid = prep_valid_r;
  assign o_prep_band  = prep_band_r;

  cbf_sched_fifo #(
      .DATA_T(issue_t),
      .DEPTH (ISSUE_QUEUE)
  ) u_issue_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (prep_take),
      .i_data (prep_issue_r),
      .i_pop  (issue),
      .o_valid(iq_valid),
      .o_data (iq_head),
      .o_count(iq_count)
  );

  // Issue. The next band to issue is shown to the window as soon as its positions are
  // known, so that released can follow it while no band is in flight.
  logic                 bypass;
  logic                 band_ok_r;
  logic                 rows_ok;
  logic                 credit_ok;
  logic  [CREDIT_W-1:0] credits_r;
  logic                 head_aborted;
  logic                 head_paired;
  logic                 iq_pair;
  logic                 next_valid;
  ctx_t                 next_ctx;
  wptr_t                next_low;
  wptr_t                next_high;
  logic                 next_rows;
  logic                 issue_r;

  always_comb begin
    if (iq_valid) begin
      next_valid = 1'b1;
      next_ctx   = iq_head.ctx;
      next_low   = iq_head.low;
      next_high  = iq_head.high;
      next_rows  = iq_head.rows;
    end else if (prep_valid_r) begin
      next_valid = 1'b1;
      next_ctx   = prep_issue_r.ctx;
      next_low   = prep_issue_r.low;
      next_high  = prep_issue_r.high;
      next_rows  = prep_issue_r.rows;
    end else begin
      next_valid = info_valid && range_valid && !drop;
      next_ctx   = composed.ctx;
      next_low   = composed.low;
      next_high  = composed.high;
      next_rows  = composed.rows;
    end
  end

  assign head_aborted = i_ctx_aborted[iq_head.ctx];
  assign bypass = !iq_head.rows || head_aborted;
  assign rows_ok = bypass || band_ok_r;
  assign credit_ok = !iq_head.out_band || credits_r != '0;
  assign iq_pair = iq_count[$bits(iq_count)-1:1] != '0;
  assign head_paired = iq_head.pitch == PITCH_FULL || iq_head.odd || iq_pair;
  assign issue = iq_valid && i_issue_ready && !issue_r && rows_ok && credit_ok && head_paired;

  assign o_win_band_valid = next_valid && next_rows && !i_ctx_aborted[next_ctx];
  assign o_win_band_low = next_low;
  assign o_win_band_high = next_high;
  assign o_win_band_issue = issue && !bypass;

  // The issue leaves from a register. The delay generator's ready runs a cycle ahead
  // to match, and holds no account of an issue still in this register, so none
  // follows it in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else begin
      issue_r <= issue;
    end
  end

  assign o_issue = issue_r;

  // A landed head stays landed until it issues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_ok_r <= 1'b0;
    end else begin
      band_ok_r <= iq_valid && o_win_band_valid && i_win_band_ready && !issue;
    end
  end

  // Buffer reads still to come, and whether each band went through the window
  logic done_bypass;
  logic done_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  // Bands between issue and their last buffer read never fill it
  cbf_sched_fifo #(
      .DATA_T(logic),
      .DEPTH (DONE_QUEUE)
  ) u_done_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue),
      .i_data (bypass),
      .i_pop  (i_read_done),
      .o_valid(done_valid),
      .o_data (done_bypass),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_win_band_done = i_read_done && !done_bypass;

  // Credits and band order counts
  mark_t issue_count_r;
  mark_t output_count_r;
  mark_t read_count_r;
  mark_t return_count_r;
  logic  output_issue;

  assign output_issue = issue && iq_head.out_band;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r      <= CREDIT_W'(CREDITS);
      issue_count_r  <= '0;
      output_count_r <= '0;
      read_count_r   <= '0;
      return_count_r <= '0;
    end else begin
      credits_r      <= credits_r + CREDIT_W'(i_credit) - CREDIT_W'(output_issue);
      issue_count_r  <= issue_count_r + mark_t'(issue);
      output_count_r <= output_count_r + mark_t'(output_issue);
      read_count_r   <= read_count_r + mark_t'(i_read_done);
      return_count_r <= return_count_r + mark_t'(i_credit);
    end
  end

  assign o_issue_count  = issue_count_r;
  assign o_output_count = output_count_r;
  assign o_read_count   = read_count_r;
  assign o_return_count = return_count_r;

  // Ensemble ends: its final band composed or dropped, and every band of it issued
  logic [NUM_CTX-1:0][PENDING_W-1:0] pending_r;
  logic [NUM_CTX-1:0]                ended_r;
  tag_t [NUM_CTX-1:0]                end_tag_r;
  logic                              end_fire;
  ctx_t                              end_ctx;

  always_comb begin
    end_fire = 1'b0;
    end_ctx  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (ended_r[c] && pending_r[c] == '0) begin
        end_fire = 1'b1;
        end_ctx  = ctx_t'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      ended_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= pending_r[c] + PENDING_W'(commit && info_head.ctx == ctx_t'(c))
                        - PENDING_W'(issue && iq_head.ctx == ctx_t'(c));
        if (compose && info_head.final_band && info_head.ctx == ctx_t'(c)) begin
          ended_r[c] <= 1'b1;
        end else if (end_fire && end_ctx == ctx_t'(c)) begin
          ended_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (compose && info_head.final_band) begin
      end_tag_r[info_head.ctx] <= info_head.tag;
    end
  end

  assign o_band_end_valid = end_fire;
  assign o_band_end_ctx = end_ctx;
  assign o_band_end_tag = end_tag_r[end_ctx];

  // Abort reminders and progress
  assign o_abort_again_valid = issue && head_aborted;
  assign o_abort_again_tag = iq_head.tag;
  assign o_angle_done = issue && !head_aborted && iq_head.angle_end;
  assign o_wait_rows = iq_valid && !rows_ok;
  assign o_wait_table = iq_valid ? !i_issue_ready || !head_paired : !o_idle;
  assign o_wait_credit = iq_valid && !credit_ok;
  assign o_idle = !queued_valid && !pass_valid_r && !info_valid && !prep_valid_r && !iq_valid;

  // Assertions

  // Preparation requests hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_prep_valid && !i_prep_ready |=> o_prep_valid && $stable(
      o_prep_band
  ));

  // Issue only with a ready table, landed rows and a held credit, never twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> $past(i_issue_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |=> !o_issue);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_win_band_issue |-> o_win_band_valid && i_win_band_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && iq_head.out_band |-> credits_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(CREDITS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_credit |-> credits_r != CREDIT_W'(CREDITS) || output_issue);

  // Results pair with requests, read-done follows issue
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_range_result_valid |-> info_count != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_done |-> done_valid);

  // A band's rows lie inside its pass's fetch range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit && !range_head.empty |-> !info_head.pass_range.empty
                   && range_head.low >= (info_head.pass_range.low & ~row_t'(FETCH_ROWS - 1))
                   && range_head.high <= info_head.pass_range.high);

  // Band lows through the window never fall below the low of a band still reading
  wptr_t last_low_r;
  wptr_t low_step;
  logic [$clog2(DONE_QUEUE+1)-1:0] window_bands_r;

  assign low_step = iq_head.low - last_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_bands_r <= '0;
    end else begin
      window_bands_r <= window_bands_r + ($clog2(DONE_QUEUE + 1))'(o_win_band_issue) -
          ($clog2(DONE_QUEUE + 1))'(o_win_band_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_win_band_issue) begin
      last_low_r <= iq_head.low;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_win_band_issue && window_bands_r != '0 |-> !low_step[WPTR_W-1]);

  // Half-bands: h = 1 is prepared right behind its h = 0 with every other field equal,
  // h = 0 issues only with its h = 1 prepared, and h = 1 is the next band to issue
  logic  prep_first;
  logic  prep_second;
  logic  issue_first;
  logic  issue_second;
  logic  prep_open_r;
  band_t prep_first_r;
  band_t prep_match;
  logic  issue_open_r;
  ctx_t  issue_ctx_r;
  wptr_t issue_low_r;
  wptr_t issue_high_r;

  assign prep_first   = o_prep_band.pitch == PITCH_HALF && !o_prep_band.odd;
  assign prep_second  = o_prep_band.pitch == PITCH_HALF && o_prep_band.odd;
  assign issue_first  = iq_head.pitch == PITCH_HALF && !iq_head.odd;
  assign issue_second = iq_head.pitch == PITCH_HALF && iq_head.odd;

  always_comb begin
    prep_match = prep_first_r;
    prep_match.odd = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_open_r  <= 1'b0;
      issue_open_r <= 1'b0;
    end else begin
      if (prep_take) begin
        prep_open_r <= prep_first;
      end
      if (issue) begin
        issue_open_r <= issue_first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_take) begin
      prep_first_r <= o_prep_band;
    end
    if (issue) begin
      issue_ctx_r  <= iq_head.ctx;
      issue_low_r  <= iq_head.low;
      issue_high_r <= iq_head.high;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prep_take |-> prep_open_r == prep_second);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prep_take && prep_open_r |-> o_prep_band == prep_match);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_prep_valid && o_prep_band.pitch == PITCH_FULL |-> !o_prep_band.odd);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && issue_first |-> iq_pair);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> issue_open_r == issue_second);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && issue_open_r |-> iq_head.ctx == issue_ctx_r
                   && iq_head.low == issue_low_r && iq_head.high == issue_high_r
                   && !iq_head.out_band);

  // Pending counts stay within the queues
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pending_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     pending_r[c] <= PENDING_W'(ISSUE_QUEUE + 1));
  end

endmodule
