// Capture writer: turns the capture entry stream into acquisition-ring slots and
// four-row write bursts on the RF port. Each entry is worked off in its documented
// order (drop mark, lost starts, row, epoch end), one step per cycle, and a start
// waits for the ring's answer before its rows are handled. Every granted start gets
// a tracker that counts its unanswered bursts, and trackers complete their slots in
// start order once their acquisition has ended and the count is zero.
module cbf_capture_writer
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
#(
    parameter  int MAX_OUTSTANDING = 16,
    parameter  int TRACKERS        = 16,
    parameter  int BUF_BEATS       = 2 * FETCH_ROWS * ROW_BEATS,
    localparam int COUNT_W         = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry stream from capture
    input  logic                       i_entry_valid,
    output logic                       o_entry_ready,
    input  logic                       i_entry_drop,
    input  logic    [       SEQ_W-1:0] i_entry_lost,
    input  logic                       i_entry_row,
    input  logic                       i_entry_first,
    input  logic                       i_entry_last,
    input  row_t                       i_entry_index,
    input  sample_t [NUM_CHANNELS-1:0] i_entry_data,
    input  logic                       i_entry_epoch_end,
    input  logic    [       SEQ_W-1:0] i_entry_seq,

    // ARM taken by the registers
    input logic i_epoch_start,

    /* verilator lint_off UNUSEDSIGNAL */
    // ACQ_BASE is 1 MiB aligned, so only the bits above a slot are used
    input addr_t i_acq_base,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot allocation
    output logic               o_alloc_valid,
    output logic [EPOCH_W-1:0] o_alloc_epoch,
    output logic [  SEQ_W-1:0] o_alloc_seq,
    input  logic               i_alloc_grant,
    input  logic               i_alloc_drop,
    input  logic [ SLOT_W-1:0] i_alloc_slot,

    // Slot completion, status 0 ok, 1 dropped, 2 write error
    output logic              o_complete_valid,
    output logic [SLOT_W-1:0] o_complete_slot,
    output len_t              o_complete_length,
    output logic [       1:0] o_complete_status,

    // Starts and epoch ends for the descriptor engine
    output logic               o_start,
    output logic               o_epoch_end_valid,
    output logic [EPOCH_W-1:0] o_epoch_end_epoch,
    output logic [  SEQ_W-1:0] o_epoch_end_count,

    // Counter increments and interrupt event
    output logic o_cnt_captured,
    output logic o_cnt_drop_ring,
    output logic o_cnt_drop_fifo,
    output logic o_cnt_write_err,
    output logic o_irq_drop,

    // Bursts committed and not yet answered
    output logic [COUNT_W-1:0] o_outstanding,

    // AXI4 write channels of the RF port
    output logic    o_awvalid,
    input  logic    i_awready,
    output axi_aw_t o_aw,
    output logic    o_wvalid,
    input  logic    i_wready,
    output axi_w_t  o_w,
    input  logic    i_bvalid,
    output logic    o_bready,
    input  axi_b_t  i_b
);

  localparam int TRACK_W = $clog2(TRACKERS);
  localparam int PEND_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int GROUP_W = $clog2(FETCH_ROWS);
  localparam int SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int SLOT_ADDR_W = AXI_ADDR_W - SLOT_SHIFT;

  initial begin
    if (TRACKERS != 2 ** TRACK_W || FETCH_ROWS != 2 ** GROUP_W) begin
      $error("TRACKERS and FETCH_ROWS must be powers of two");
    end
    if (NUM_CHANNELS != ROW_BEATS * BEAT_CHANNELS) begin
      $error("a row must fill whole beats");
    end
  end

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_SYNTH_END,  // the first ARM after reset closes epoch 0
    OP_DROP,
    OP_LOST,
    OP_START,
    OP_BEAT,
    OP_END,
    OP_FINISH      // nothing left in the entry but to take it
  } op_e;

  typedef logic [TRACK_W-1:0] track_t;
  typedef logic [SLOT_ADDR_W-1:0] slot_addr_t;
  typedef sample_t [BEAT_CHANNELS-1:0] beat_samples_t;

  // Held entry and the entry in use
  logic                                         entry_held_r;
  logic                                         entry_held_nxt;
  logic                                         entry_ready_r;
  logic                                         held_drop_r;
  logic          [       SEQ_W-1:0]             held_lost_r;
  logic                                         held_row_r;
  logic                                         held_first_r;
  logic                                         held_last_r;
  row_t                                         held_index_r;
  sample_t       [NUM_CHANNELS-1:0]             held_data_r;
  logic                                         held_epoch_end_r;
  logic          [       SEQ_W-1:0]             held_seq_r;
  logic                                         entry_valid;
  logic                                         entry_drop;
  logic          [       SEQ_W-1:0]             entry_lost;
  logic                                         entry_row;
  logic                                         entry_first;
  logic                                         entry_last;
  row_t                                         entry_index;
  sample_t       [NUM_CHANNELS-1:0]             entry_data;
  logic                                         entry_epoch_end;
  logic          [       SEQ_W-1:0]             entry_seq;

  // Entry progress
  logic                                         drop_done_r;
  logic          [       SEQ_W-1:0]             lost_done_r;
  logic                                         start_done_r;
  logic                                         row_done_r;
  logic          [  ROW_BEAT_W-1:0]             beat_r;
  logic                                         need_drop;
  logic                                         need_lost;
  logic                                         need_start;
  logic                                         need_row;
  op_e                                          op;
  logic                                         pop;

  // Epochs and arming
  logic          [     EPOCH_W-1:0]             epoch_r;
  logic          [       SEQ_W-1:0]             seq_r;
  logic                                         arm_seen_r;
  logic                                         arm_pend_r;
  logic                                         synth_due;

  // Allocation in flight
  logic                                         alloc_valid_r;
  logic                                         alloc_lost_r;
  logic                                         answer_valid_r;
  logic                                         answer_lost_r;
  logic          [     EPOCH_W-1:0]             alloc_epoch_r;
  logic          [       SEQ_W-1:0]             alloc_seq_r;
  logic                                         answer_grant;
  logic                                         answer_drop;

  // Open acquisition
  logic                                         acq_open_r;
  logic                                         acq_grant_r;
  track_t                                       acq_track_r;
  slot_addr_t                                   acq_slot_addr_r;
  len_t                                         acq_rows_r;
  len_t                                         acq_rows_inc;
  logic                                         row_final;
  logic                                         row_commits;
  logic                                         beat_ok;
  logic                                         beat_write;
  logic                                         commit;
  logic                                         end_by_row;
  logic                                         end_by_drop;
  beat_samples_t [   ROW_BEATS-1:0]             row_beats;
  beat_samples_t                                beat_data;
  addr_t                                        commit_addr;
  logic          [   AXI_LEN_W-1:0]             commit_len;
  logic                                         beat_room;
  logic                                         commit_ready;

  // Trackers
  logic          [    TRACKERS-1:0]             trk_ended_r;
  logic          [    TRACKERS-1:0]             trk_dropped_r;
  logic          [    TRACKERS-1:0]             trk_error_r;
  logic          [    TRACKERS-1:0][SLOT_W-1:0] trk_slot_r;
  len_t          [    TRACKERS-1:0]             trk_length_r;
  logic          [    TRACKERS-1:0][PEND_W-1:0] trk_pend_r;
  track_t                                       trk_wr_r;
  track_t                                       trk_rd_r;
  logic          [       TRACK_W:0]             trk_count_r;
  logic                                         trk_room;
  logic                                         head_done;
  logic                                         resp_valid;
  track_t                                       resp_tag;
  logic                                         resp_error;
  logic                                         drop_fifo;

  // Entry skid register
  // The ready toward capture comes straight from a register, because capture fans it
  // out to every bit of its entry register and its FIFO read. An entry offered while
  // the register is empty and not taken in that cycle is held here, and the held copy
  // is served first, so entries reach the steps below in the same cycles as without it.
  assign o_entry_ready   = entry_ready_r;

  assign entry_valid     = entry_held_r || i_entry_valid;
  assign entry_drop      = entry_held_r ? held_drop_r : i_entry_drop;
  assign entry_lost      = entry_held_r ? held_lost_r : i_entry_lost;
  assign entry_row       = entry_held_r ? held_row_r : i_entry_row;
  assign entry_first     = entry_held_r ? held_first_r : i_entry_first;
  assign entry_last      = entry_held_r ? held_last_r : i_entry_last;
  assign entry_index     = entry_held_r ? held_index_r : i_entry_index;
  assign entry_data      = entry_held_r ? held_data_r : i_entry_data;
  assign entry_epoch_end = entry_held_r ? held_epoch_end_r : i_entry_epoch_end;
  assign entry_seq       = entry_held_r ? held_seq_r : i_entry_seq;

  // The ready is a flop of its own rather than the held flag inverted
  assign entry_held_nxt  = entry_held_r ? !pop : i_entry_valid && !pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_held_r  <= 1'b0;
      entry_ready_r <= 1'b1;
    end else begin
      entry_held_r  <= entry_held_nxt;
      entry_ready_r <= !entry_held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!entry_held_r) begin
      held_drop_r      <= i_entry_drop;
      held_lost_r      <= i_entry_lost;
      held_row_r       <= i_entry_row;
      held_first_r     <= i_entry_first;
      held_last_r      <= i_entry_last;
      held_index_r     <= i_entry_index;
      held_data_r      <= i_entry_data;
      held_epoch_end_r <= i_entry_epoch_end;
      held_seq_r       <= i_entry_seq;
    end
  end

  // Entry progress and step choice
  assign need_drop   = entry_drop && !drop_done_r;
  assign need_lost   = lost_done_r != entry_lost;
  assign need_start  = entry_row && entry_first && !start_done_r;
  assign need_row    = entry_row && !row_done_r;
  assign synth_due   = !arm_seen_r && (i_epoch_start || arm_pend_r);
  assign trk_room    = trk_count_r != (TRACK_W + 1)'(TRACKERS);

  assign row_final   = !acq_grant_r || beat_r == ROW_BEAT_W'(ROW_BEATS - 1);
  assign row_commits = entry_last || acq_rows_r[GROUP_W-1:0] == GROUP_W'(FETCH_ROWS - 1);
  assign beat_ok     = !acq_grant_r || (beat_room && (!(row_final && row_commits) || commit_ready));

  always_comb begin
    op = OP_IDLE;
    // A start waits two cycles for the ring's answer
    if (alloc_valid_r || answer_valid_r) begin
      op = OP_IDLE;
    end else if (synth_due) begin
      op = OP_SYNTH_END;
    end else if (entry_valid) begin
      if (need_drop) op = OP_DROP;
      else if (need_lost) op = trk_room ? OP_LOST : OP_IDLE;
      else if (need_start) op = trk_room ? OP_START : OP_IDLE;
      else if (need_row) op = beat_ok ? OP_BEAT : OP_IDLE;
      else if (entry_epoch_end) op = OP_END;
      else op = OP_FINISH;
    end
  end

  assign pop = op == OP_FINISH || op == OP_END
            || (op == OP_DROP && entry_lost == '0 && !entry_row && !entry_epoch_end)
            || (op == OP_BEAT && row_final && !entry_epoch_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pop) begin
      drop_done_r  <= 1'b0;
      lost_done_r  <= '0;
      start_done_r <= 1'b0;
      row_done_r   <= 1'b0;
      beat_r       <= '0;
    end else begin
      if (op == OP_DROP) drop_done_r <= 1'b1;
      if (op == OP_LOST) lost_done_r <= lost_done_r + 1'b1;
      if (op == OP_START) start_done_r <= 1'b1;
      if (op == OP_BEAT) begin
        if (row_final) begin
          row_done_r <= 1'b1;
          beat_r     <= '0;
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  // Epoch number and sequence numbers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      seq_r      <= '0;
      arm_seen_r <= 1'b0;
      arm_pend_r <= 1'b0;
    end else begin
      if (i_epoch_start && !arm_seen_r) arm_pend_r <= 1'b1;
      if (op == OP_SYNTH_END) begin
        arm_seen_r <= 1'b1;
        arm_pend_r <= 1'b0;
      end
      if (op == OP_LOST || op == OP_START) begin
        seq_r <= seq_r + 1'b1;
      end
      if (op == OP_END || op == OP_SYNTH_END) begin
        seq_r   <= '0;
        epoch_r <= epoch_r + 1'b1;
      end
    end
  end

  // Epoch-end report and start pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_epoch_end_valid <= 1'b0;
      o_epoch_end_epoch <= '0;
      o_epoch_end_count <= '0;
    end else begin
      o_epoch_end_valid <= op == OP_END || op == OP_SYNTH_END;
      if (op == OP_END || op == OP_SYNTH_END) begin
        o_epoch_end_epoch <= epoch_r;
        o_epoch_end_count <= seq_r;
      end
    end
  end

  assign o_start = alloc_valid_r;

  // Allocation request, answered by the ring in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r  <= 1'b0;
      alloc_lost_r   <= 1'b0;
      answer_valid_r <= 1'b0;
      answer_lost_r  <= 1'b0;
      alloc_epoch_r  <= '0;
      alloc_seq_r    <= '0;
    end else begin
      answer_valid_r <= alloc_valid_r;
      answer_lost_r  <= alloc_lost_r;
      alloc_valid_r  <= op == OP_LOST || op == OP_START;
      if (op == OP_LOST || op == OP_START) begin
        alloc_lost_r  <= op == OP_LOST;
        alloc_epoch_r <= epoch_r;
        alloc_seq_r   <= seq_r;
      end
    end
  end

  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_epoch = alloc_epoch_r;
  assign o_alloc_seq   = alloc_seq_r;
  assign answer_grant  = answer_valid_r && i_alloc_grant;
  assign answer_drop   = answer_valid_r && i_alloc_drop;

  // Open acquisition
  assign acq_rows_inc  = acq_rows_r + 1'b1;
  assign beat_write    = op == OP_BEAT && acq_grant_r;
  assign commit        = beat_write && row_final && row_commits;
  assign end_by_row    = op == OP_BEAT && row_final && entry_last;
  assign end_by_drop   = op == OP_DROP && acq_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_open_r      <= 1'b0;
      acq_grant_r     <= 1'b0;
      acq_track_r     <= '0;
      acq_slot_addr_r <= '0;
      acq_rows_r      <= '0;
    end else begin
      if (answer_valid_r && !answer_lost_r) begin
        acq_open_r      <= 1'b1;
        acq_grant_r     <= i_alloc_grant;
        acq_track_r     <= trk_wr_r;
        acq_slot_addr_r <= i_acq_base[AXI_ADDR_W-1:SLOT_SHIFT] + slot_addr_t'(i_alloc_slot);
        acq_rows_r      <= '0;
      end
      if (op == OP_BEAT && row_final) begin
        acq_rows_r <= acq_rows_inc;
      end
      if (end_by_row || end_by_drop) begin
        acq_open_r  <= 1'b0;
        acq_grant_r <= 1'b0;
      end
    end
  end

  // Beats and bursts
  assign row_beats = entry_data;

  if (ROW_BEATS == 1) begin : g_one_beat
    assign beat_data = row_beats[0];
  end else begin : g_beats
    assign beat_data = row_beats[beat_r];
  end

  assign commit_addr = {
    acq_slot_addr_r,
    SLOT_SHIFT'({acq_rows_r[ROW_W-1:GROUP_W], GROUP_W'(0)}) * SLOT_SHIFT'(RF_ROW_BYTES)
  };
  assign commit_len = AXI_LEN_W'(acq_rows_r[GROUP_W-1:0]) * AXI_LEN_W'(ROW_BEATS)
                    + AXI_LEN_W'(ROW_BEATS - 1);

  cbf_axi_rf_wr #(
      .BUF_BEATS      (BUF_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .TAG_BITS       (TRACK_W)
  ) u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (beat_write),
      .i_beat_data   (beat_data),
      .i_beat_last   (row_final && row_commits),
      .o_beat_room   (beat_room),
      .i_discard     (end_by_drop && acq_grant_r),
      .i_commit_valid(commit),
      .i_commit_addr (commit_addr),
      .i_commit_len  (commit_len),
      .i_commit_tag  (acq_track_r),
      .o_commit_ready(commit_ready),
      .o_resp_valid  (resp_valid),
      .o_resp_tag    (resp_tag),
      .o_resp_error  (resp_error),
      .o_outstanding (o_outstanding),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_aw          (o_aw),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .o_w           (o_w),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready),
      .i_b           (i_b)
  );

  // Trackers
  // A lost start is born ended and dropped. Responses come back in commit order, so
  // the oldest tracker is always the first whose count can reach zero.
  assign head_done = trk_count_r != '0 && trk_ended_r[trk_rd_r] && trk_pend_r[trk_rd_r] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_ended_r   <= '0;
      trk_dropped_r <= '0;
      trk_error_r   <= '0;
      trk_slot_r    <= '0;
      trk_length_r  <= '0;
      trk_pend_r    <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (answer_grant && trk_wr_r == track_t'(t)) begin
          trk_ended_r[t]   <= answer_lost_r;
          trk_dropped_r[t] <= answer_lost_r;
          trk_error_r[t]   <= 1'b0;
          trk_slot_r[t]    <= i_alloc_slot;
          trk_length_r[t]  <= '0;
        end
        if ((end_by_row || end_by_drop) && acq_grant_r && acq_track_r == track_t'(t)) begin
          trk_ended_r[t]   <= 1'b1;
          trk_dropped_r[t] <= end_by_drop;
          trk_length_r[t]  <= end_by_row ? acq_rows_inc : acq_rows_r;
        end
        if (resp_valid && resp_error && resp_tag == track_t'(t)) begin
          trk_error_r[t] <= 1'b1;
        end
        trk_pend_r[t] <= trk_pend_r[t]
            + PEND_W'(commit && acq_track_r == track_t'(t))
            - PEND_W'(resp_valid && resp_tag == track_t'(t));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_wr_r    <= '0;
      trk_rd_r    <= '0;
      trk_count_r <= '0;
    end else begin
      if (answer_grant) trk_wr_r <= trk_wr_r + 1'b1;
      if (head_done) trk_rd_r <= trk_rd_r + 1'b1;
      trk_count_r <= trk_count_r + (TRACK_W + 1)'(answer_grant) - (TRACK_W + 1)'(head_done);
    end
  end

  // Completions; a write error outranks a drop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_complete_valid  <= 1'b0;
      o_complete_slot   <= '0;
      o_complete_length <= '0;
      o_complete_status <= '0;
      o_cnt_captured    <= 1'b0;
      o_cnt_write_err   <= 1'b0;
    end else begin
      o_complete_valid <= head_done;
      o_cnt_captured   <= head_done && !trk_error_r[trk_rd_r] && !trk_dropped_r[trk_rd_r];
      o_cnt_write_err  <= head_done && trk_error_r[trk_rd_r];
      if (head_done) begin
        o_complete_slot   <= trk_slot_r[trk_rd_r];
        o_complete_length <= trk_length_r[trk_rd_r];
        if (trk_error_r[trk_rd_r]) o_complete_status <= SLOT_WRITE_ERR;
        else if (trk_dropped_r[trk_rd_r]) o_complete_status <= SLOT_DROPPED;
        else o_complete_status <= SLOT_OK;
      end
    end
  end

  // Drop counts and interrupt
  // A lost start that gets a slot is a FIFO drop, one that finds the ring full a ring
  // drop. A drop mark after a ring drop is not counted again.
  assign drop_fifo = (end_by_drop && acq_grant_r) || (answer_grant && answer_lost_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_drop_ring <= 1'b0;
      o_cnt_drop_fifo <= 1'b0;
      o_irq_drop      <= 1'b0;
    end else begin
      o_cnt_drop_ring <= answer_drop;
      o_cnt_drop_fifo <= drop_fifo;
      o_irq_drop      <= answer_drop || drop_fifo;
    end
  end

  // Assertions

  // A signal rather than a function of the trackers, so that the property reads
  // its sampled value
  int pend_total;

  always_comb begin
    pend_total = 0;
    for (int t = 0; t < TRACKERS; t++) pend_total += int'(trk_pend_r[t]);
  end

  // The entry stream follows the capture order
  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op == OP_DROP |-> acq_open_r)
    and (op == OP_START |-> !acq_open_r)
    and (op == OP_END |-> !acq_open_r)
    and (op == OP_BEAT |-> acq_open_r && entry_index == row_t'(acq_rows_r)))
  else $error("cbf_capture_writer: entry out of acquisition order");

  a_entry_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op == OP_LOST |-> seq_r == entry_seq + lost_done_r)
    and (op == OP_START |-> seq_r == entry_seq + entry_lost))
  else $error("cbf_capture_writer: start numbered apart from capture");

  a_ring_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (answer_valid_r |-> i_alloc_grant != i_alloc_drop)
    and (!answer_valid_r |-> !i_alloc_grant && !i_alloc_drop))
  else $error("cbf_capture_writer: ring answer neither grant nor drop");

  // Trackers and their outstanding bursts
  a_tracker_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trk_count_r <= (TRACK_W + 1)'(TRACKERS)
    && pend_total == int'(o_outstanding) + int'(resp_valid))
  else $error("cbf_capture_writer: tracker counts disagree with the bursts outstanding");

  a_response_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resp_valid |-> trk_pend_r[resp_tag] != '0)
  else $error("cbf_capture_writer: response for a tracker with nothing outstanding");

  // The tracker's count takes a response a cycle after the port's, so a response
  // in the commit's cycle frees a place the count still holds
  a_commit_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> !trk_ended_r[acq_track_r]
    && (trk_pend_r[acq_track_r] != PEND_W'(MAX_OUTSTANDING) || (resp_valid && resp_tag == acq_track_r)))
  else $error("cbf_capture_writer: burst committed to an ended or full acquisition");

  // A slot completes only once its acquisition has ended and every response is back
  a_complete_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_done |-> trk_ended_r[trk_rd_r] && trk_pend_r[trk_rd_r] == '0
    && !(resp_valid && resp_tag == trk_rd_r))
  else $error("cbf_capture_writer: slot completed with responses outstanding");

  a_one_drop_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(answer_drop && drop_fifo) && !(end_by_drop && (alloc_valid_r || answer_valid_r)))
  else $error("cbf_capture_writer: two drop events in one cycle");

  a_entry_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_ready == !entry_held_r)
  else $error("cbf_capture_writer: entry ready differs from the skid register");

  a_entry_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_held_r && !pop |=> entry_held_r && $stable(
      held_data_r
  ) && $stable(
      held_seq_r
  ))
  else $error("cbf_capture_writer: held entry changed before it was taken");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_alloc_valid && !o_complete_valid
    && !o_epoch_end_valid)
  else $error("cbf_capture_writer: request in reset");

endmodule
