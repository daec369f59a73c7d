// Tile scheduler

// Tickets are taken in order once their acquisitions are resolved in the ring and the
// descriptor engine does not hold them, which it does while it is halted. The
// walker turns each ensemble into passes (tile, then surviving angle) whose rows are
// fetched into the channel buffers through the window, and each pass is cut into
// bands that are prepared ahead and issued as their rows land. While one ensemble is
// walked the next can be looked up, and its first pass is fetched as soon as the walk
// of the current one ends, so bands run on across ensembles. Errors abort only the
// ensemble whose tag they carry.
module cbf_sched
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration banks, their derived tables and the acquisition ring base
    input cfg_bank_t [1:0]                            i_cfg,
    input logic      [1:0]                            i_cfg_ready,
    input logic      [1:0][    APERTURE:1][THR_W-1:0] i_thr,
    input logic      [1:0][    APERTURE:0][DSQ_W-1:0] i_dsq,
    input slope_t    [1:0][MAX_ANGLES-1:0]            i_slope,
    input addr_t                                      i_acq_base,

    // Descriptor engine
    input  logic    i_ticket_valid,
    output logic    o_ticket_ready,
    input  ticket_t i_ticket,
    input  logic    i_ticket_hold,
    output logic    o_done_valid,
    input  logic    i_done_ready,
    output done_t   o_done,
    input  logic    i_abort_valid,
    input  tag_t    i_abort_tag,

    // Acquisition ring, scheduler side
    output logic               o_ring_move_valid,
    output logic [  SEQ_W-1:0] o_ring_move_seq,
    output logic               o_ring_move_next_epoch,
    output logic [EPOCH_W-1:0] o_ring_move_epoch,
    output logic               o_ring_look_valid,
    output logic [  SEQ_W-1:0] o_ring_look_seq,
    input  logic               i_ring_look_valid,
    input  logic [ SLOT_W-1:0] i_ring_look_slot,
    input  logic               i_ring_look_seen,
    input  logic               i_ring_look_hit,
    input  logic               i_ring_look_ready,
    input  len_t               i_ring_look_length,
    input  logic [        1:0] i_ring_look_status,
    output logic               o_ring_claim_valid,
    output logic [ SLOT_W-1:0] o_ring_claim_slot,
    output logic               o_ring_free_valid,
    output logic [ SLOT_W-1:0] o_ring_free_slot,
    output logic               o_ring_discard_valid,
    output logic [EPOCH_W-1:0] o_ring_discard_epoch,
    input  logic               i_ring_discard_ready,

    // Datapath
    output logic                        o_dp_prep_valid,
    input  logic                        i_dp_prep_ready,
    output band_t                       o_dp_prep_band,
    input  logic                        i_dp_issue_ready,
    output logic                        o_dp_issue,
    output logic                        o_dp_wr_valid,
    output pos_t                        o_dp_wr_pos,
    output logic    [   ROW_BEAT_W-1:0] o_dp_wr_beat,
    output sample_t [BEAT_CHANNELS-1:0] o_dp_wr_data,
    input  logic                        i_dp_read_done,
    input  logic                        i_dp_busy,
    input  logic                        i_wait_starts,
    output logic                        o_dp_abort_valid,
    output tag_t                        o_dp_abort_tag,
    input  logic                        i_dp_credit,

    // RF port read channels
    output logic    o_rf_arvalid,
    input  logic    i_rf_arready,
    output axi_ar_t o_rf_ar,
    input  logic    i_rf_rvalid,
    output logic    o_rf_rready,
    input  axi_r_t  i_rf_r,

    // Performance events, one cycle each. Exactly one of busy and the five idle
    // causes is asserted in every cycle.
    output logic o_perf_busy,
    output logic o_perf_starved,
    output logic o_perf_stall_rows,
    output logic o_perf_stall_delay,
    output logic o_perf_stall_out,
    output logic o_perf_idle,
    output logic o_perf_angle
);

  // The datapath's busy is the delay generator's beat valid. The band stage decides
  // an issue a cycle before its issue register passes it to the delay generator.
  localparam int ISSUE_STAGES = 1;
  localparam int ISSUE_TO_ARRAY = ISSUE_STAGES + DELAY_ISSUE_LAT;

  typedef enum logic [2:0] {
    CAUSE_IDLE,
    CAUSE_STARVED,
    CAUSE_ROWS,
    CAUSE_DELAY,
    CAUSE_OUT
  } cause_e;

  // Ensemble state shared by the stages
  ens_ctx_t [ NUM_CTX-1:0] ctx;
  logic     [ NUM_CTX-1:0] ctx_aborted;
  logic     [ NUM_CTX-1:0] ctx_reads_idle;
  logic     [NUM_TAGS-1:0] tag_busy;
  logic     [NUM_TAGS-1:0] tag_aborted;
  logic     [NUM_TAGS-1:0] tag_reads_idle;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_aborted[c]    = tag_aborted[ctx[c].tag];
      ctx_reads_idle[c] = tag_reads_idle[ctx[c].tag];
    end
  end

  // Intake
  logic                     accept_valid;
  ctx_t                     accept_ctx;
  tag_t                     accept_tag;
  status_e                  accept_status;
  logic    [MAX_ANGLES-1:0] accept_dropped;
  logic                     accept_run;
  logic                     fetch_end_valid;
  ctx_t                     fetch_end_ctx;
  logic                     band_end_valid;
  ctx_t                     band_end_ctx;
  tag_t                     band_end_tag;
  logic                     freed_valid;
  tag_t                     freed_tag;
  logic                     front_waiting;

  cbf_sched_front u_front (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ticket_valid   (i_ticket_valid),
      .o_ticket_ready   (o_ticket_ready),
      .i_ticket         (i_ticket),
      .i_hold           (i_ticket_hold),
      .o_move_valid     (o_ring_move_valid),
      .o_move_seq       (o_ring_move_seq),
      .o_move_next_epoch(o_ring_move_next_epoch),
      .o_move_epoch     (o_ring_move_epoch),
      .o_look_valid     (o_ring_look_valid),
      .o_look_seq       (o_ring_look_seq),
      .i_look_valid     (i_ring_look_valid),
      .i_look_slot      (i_ring_look_slot),
      .i_look_seen      (i_ring_look_seen),
      .i_look_hit       (i_ring_look_hit),
      .i_look_ready     (i_ring_look_ready),
      .i_look_length    (i_ring_look_length),
      .i_look_status    (i_ring_look_status),
      .o_claim_valid    (o_ring_claim_valid),
      .o_claim_slot     (o_ring_claim_slot),
      .o_free_valid     (o_ring_free_valid),
      .o_free_slot      (o_ring_free_slot),
      .o_discard_valid  (o_ring_discard_valid),
      .o_discard_epoch  (o_ring_discard_epoch),
      .i_discard_ready  (i_ring_discard_ready),
      .i_tag_busy       (tag_busy),
      .o_accept_valid   (accept_valid),
      .o_accept_ctx     (accept_ctx),
      .o_accept_tag     (accept_tag),
      .o_accept_status  (accept_status),
      .o_accept_dropped (accept_dropped),
      .o_accept_run     (accept_run),
      .o_ctx            (ctx),
      .i_fetch_end_valid(fetch_end_valid),
      .i_fetch_end_ctx  (fetch_end_ctx),
      .i_band_end_valid (band_end_valid),
      .i_band_end_ctx   (band_end_ctx),
      .i_reads_idle     (ctx_reads_idle),
      .o_freed_valid    (freed_valid),
      .o_freed_tag      (freed_tag),
      .o_waiting        (front_waiting)
  );

  // Row ranges, shared by the walker and the band stage, bands first
  logic       fetch_range_valid;
  logic       fetch_range_bank;
  angle_idx_t fetch_range_angle;
  row_t       fetch_range_row_low;
  row_t       fetch_range_row_high;
  len_t       fetch_range_length;
  logic       band_range_valid;
  logic       band_range_bank;
  angle_idx_t band_range_angle;
  row_t       band_range_row_low;
  row_t       band_range_row_high;
  len_t       band_range_length;
  logic       range_valid;
  logic       range_client;
  row_t       range_low;
  row_t       range_high;
  logic       range_empty;
  range_t     range_result;

  localparam logic CLIENT_FETCH = 1'b0;
  localparam logic CLIENT_BAND = 1'b1;

  cbf_sched_range u_range (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_thr         (i_thr),
      .i_dsq         (i_dsq),
      .i_slope       (i_slope),
      .i_req_valid   (band_range_valid || fetch_range_valid),
      .i_req_client  (band_range_valid ? CLIENT_BAND : CLIENT_FETCH),
      .i_req_bank    (band_range_valid ? band_range_bank : fetch_range_bank),
      .i_req_angle   (band_range_valid ? band_range_angle : fetch_range_angle),
      .i_req_row_low (band_range_valid ? band_range_row_low : fetch_range_row_low),
      .i_req_row_high(band_range_valid ? band_range_row_high : fetch_range_row_high),
      .i_req_length  (band_range_valid ? band_range_length : fetch_range_length),
      .o_res_valid   (range_valid),
      .o_res_client  (range_client),
      .o_res_low     (range_low),
      .o_res_high    (range_high),
      .o_res_empty   (range_empty)
  );

  assign range_result = '{low: range_low, high: range_high, empty: range_empty};

  // Window
  logic  win_rd_valid;
  logic  win_rd_ready;
  wptr_t win_rd_pos;
  logic  win_land_valid;
  logic  win_land_last;
  wptr_t win_land_pos;
  logic  win_band_valid;
  wptr_t win_band_low;
  wptr_t win_band_high;
  logic  win_band_ready;
  logic  win_band_issue;
  logic  win_band_done;

  cbf_window_ctrl u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (win_rd_valid),
      .o_rd_ready  (win_rd_ready),
      .o_rd_pos    (win_rd_pos),
      .i_land_valid(win_land_valid),
      .i_land_last (win_land_last),
      .o_land_pos  (win_land_pos),
      .i_band_valid(win_band_valid),
      .i_band_low  (win_band_low),
      .i_band_high (win_band_high),
      .o_band_ready(win_band_ready),
      .i_band_issue(win_band_issue),
      .i_band_done (win_band_done)
  );

  // RF reads
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  addr_t                 rd_req_addr;
  logic  [AXI_LEN_W-1:0] rd_req_len;
  tag_t                  rd_req_tag;
  logic                  beat_valid;
  beat_t                 beat_data;
  tag_t                  beat_tag;
  logic                  beat_error;
  logic                  beat_last;

  cbf_axi_rf_rd u_rf_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (rd_req_valid),
      .o_req_ready (rd_req_ready),
      .i_req_addr  (rd_req_addr),
      .i_req_len   (rd_req_len),
      .i_req_tag   (rd_req_tag),
      .o_beat_valid(beat_valid),
      .o_beat_data (beat_data),
      .o_beat_tag  (beat_tag),
      .o_beat_error(beat_error),
      .o_beat_last (beat_last),
      .o_arvalid   (o_rf_arvalid),
      .i_arready   (i_rf_arready),
      .o_ar        (o_rf_ar),
      .i_rvalid    (i_rf_rvalid),
      .o_rready    (o_rf_rready),
      .i_r         (i_rf_r)
  );

  // Walker, fetch and landing
  logic     seg_valid;
  logic     seg_ready;
  seg_pos_t seg;

  cbf_sched_fetch u_fetch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_cfg_ready         (i_cfg_ready),
      .i_acq_base          (i_acq_base),
      .i_walk_valid        (accept_valid && accept_run),
      .i_walk_ctx          (accept_ctx),
      .i_ctx               (ctx),
      .i_ctx_aborted       (ctx_aborted),
      .o_range_valid       (fetch_range_valid),
      .i_range_ready       (!band_range_valid),
      .o_range_bank        (fetch_range_bank),
      .o_range_angle       (fetch_range_angle),
      .o_range_row_low     (fetch_range_row_low),
      .o_range_row_high    (fetch_range_row_high),
      .o_range_length      (fetch_range_length),
      .i_range_result_valid(range_valid && range_client == CLIENT_FETCH),
      .i_range_result      (range_result),
      .o_seg_valid         (seg_valid),
      .i_seg_ready         (seg_ready),
      .o_seg               (seg),
      .o_win_rd_valid      (win_rd_valid),
      .i_win_rd_ready      (win_rd_ready),
      .i_win_rd_pos        (win_rd_pos),
      .o_win_land_valid    (win_land_valid),
      .o_win_land_last     (win_land_last),
      .i_win_land_pos      (win_land_pos),
      .o_rd_req_valid      (rd_req_valid),
      .i_rd_req_ready      (rd_req_ready),
      .o_rd_req_addr       (rd_req_addr),
      .o_rd_req_len        (rd_req_len),
      .o_rd_req_tag        (rd_req_tag),
      .i_beat_valid        (beat_valid),
      .i_beat_data         (beat_data),
      .i_beat_last         (beat_last),
      .o_wr_valid          (o_dp_wr_valid),
      .o_wr_pos            (o_dp_wr_pos),
      .o_wr_beat           (o_dp_wr_beat),
      .o_wr_data           (o_dp_wr_data),
      .o_fetch_end_valid   (fetch_end_valid),
      .o_fetch_end_ctx     (fetch_end_ctx)
  );

  // Bands
  mark_t issue_count;
  mark_t output_count;
  mark_t read_count;
  mark_t return_count;
  logic  abort_again_valid;
  tag_t  abort_again_tag;
  logic  angle_done;
  logic  wait_rows;
  logic  wait_table;
  logic  wait_credit;
  logic  band_idle;

  cbf_sched_band u_band (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_seg_valid         (seg_valid),
      .o_seg_ready         (seg_ready),
      .i_seg               (seg),
      .i_ctx_aborted       (ctx_aborted),
      .o_range_valid       (band_range_valid),
      .i_range_ready       (1'b1),
      .o_range_bank        (band_range_bank),
      .o_range_angle       (band_range_angle),
      .o_range_row_low     (band_range_row_low),
      .o_range_row_high    (band_range_row_high),
      .o_range_length      (band_range_length),
      .i_range_result_valid(range_valid && range_client == CLIENT_BAND),
      .i_range_result      (range_result),
      .o_prep_valid        (o_dp_prep_valid),
      .i_prep_ready        (i_dp_prep_ready),
      .o_prep_band         (o_dp_prep_band),
      .i_issue_ready       (i_dp_issue_ready),
      .o_issue             (o_dp_issue),
      .i_read_done         (i_dp_read_done),
      .i_credit            (i_dp_credit),
      .o_win_band_valid    (win_band_valid),
      .o_win_band_low      (win_band_low),
      .o_win_band_high     (win_band_high),
      .i_win_band_ready    (win_band_ready),
      .o_win_band_issue    (win_band_issue),
      .o_win_band_done     (win_band_done),
      .o_band_end_valid    (band_end_valid),
      .o_band_end_ctx      (band_end_ctx),
      .o_band_end_tag      (band_end_tag),
      .o_issue_count       (issue_count),
      .o_output_count      (output_count),
      .o_read_count        (read_count),
      .o_return_count      (return_count),
      .o_abort_again_valid (abort_again_valid),
      .o_abort_again_tag   (abort_again_tag),
      .o_angle_done        (angle_done),
      .o_wait_rows         (wait_rows),
      .o_wait_table        (wait_table),
      .o_wait_credit       (wait_credit),
      .o_idle              (band_idle)
  );

  // Tags
  cbf_sched_track u_track (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_accept_valid     (accept_valid),
      .i_accept_tag       (accept_tag),
      .i_accept_status    (accept_status),
      .i_accept_dropped   (accept_dropped),
      .i_accept_run       (accept_run),
      .i_issue_count      (issue_count),
      .i_output_count     (output_count),
      .i_read_count       (read_count),
      .i_return_count     (return_count),
      .i_band_end_valid   (band_end_valid),
      .i_band_end_tag     (band_end_tag),
      .i_freed_valid      (freed_valid),
      .i_freed_tag        (freed_tag),
      .i_read_start_valid (rd_req_valid && rd_req_ready),
      .i_read_start_tag   (rd_req_tag),
      .i_read_end_valid   (beat_valid && beat_last),
      .i_read_end_tag     (beat_tag),
      .i_read_error_valid (beat_valid && beat_error),
      .i_read_error_tag   (beat_tag),
      .i_abort_valid      (i_abort_valid),
      .i_abort_tag        (i_abort_tag),
      .i_abort_again_valid(abort_again_valid),
      .i_abort_again_tag  (abort_again_tag),
      .o_tag_busy         (tag_busy),
      .o_aborted          (tag_aborted),
      .o_reads_idle       (tag_reads_idle),
      .o_dp_abort_valid   (o_dp_abort_valid),
      .o_dp_abort_tag     (o_dp_abort_tag),
      .o_done_valid       (o_done_valid),
      .i_done_ready       (i_done_ready),
      .o_done             (o_done)
  );

  // Ensembles accepted whose last pass has not reached the band stage
  logic [NUM_CTX-1:0] walking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (accept_valid && accept_run && accept_ctx == ctx_t'(c)) begin
          walking_r[c] <= 1'b1;
        end else if (seg_valid && seg_ready && seg.seg.final_seg && seg.seg.ctx == ctx_t'(c)) begin
          walking_r[c] <= 1'b0;
        end
      end
    end
  end

  // Idle cause at the issue point, the wait nearest the array first. A band still
  // being set up counts as waiting for its delay table.
  cause_e cause;

  always_comb begin
    if (wait_credit) begin
      cause = CAUSE_OUT;
    end else if (wait_table || (band_idle && walking_r != '0)) begin
      cause = CAUSE_DELAY;
    end else if (wait_rows) begin
      cause = CAUSE_ROWS;
    end else if (front_waiting || i_wait_starts) begin
      cause = CAUSE_STARVED;
    end else begin
      cause = CAUSE_IDLE;
    end
  end

  // Delay the cause to the cycle in which a band issued now would reach the array,
  // because the cycles from issue to the first beat are not yet counted busy
  cause_e [ISSUE_TO_ARRAY-1:0] cause_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r <= {ISSUE_TO_ARRAY{CAUSE_IDLE}};
    end else begin
      cause_r[0] <= cause;
      for (int stage = 1; stage < ISSUE_TO_ARRAY; stage++) begin
        cause_r[stage] <= cause_r[stage-1];
      end
    end
  end

  // Performance events
  cause_e array_cause;

  assign array_cause = cause_r[ISSUE_TO_ARRAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_perf_busy        <= 1'b0;
      o_perf_starved     <= 1'b0;
      o_perf_stall_rows  <= 1'b0;
      o_perf_stall_delay <= 1'b0;
      o_perf_stall_out   <= 1'b0;
      o_perf_idle        <= 1'b1;
      o_perf_angle       <= 1'b0;
    end else begin
      o_perf_busy        <= i_dp_busy;
      o_perf_starved     <= !i_dp_busy && array_cause == CAUSE_STARVED;
      o_perf_stall_rows  <= !i_dp_busy && array_cause == CAUSE_ROWS;
      o_perf_stall_delay <= !i_dp_busy && array_cause == CAUSE_DELAY;
      o_perf_stall_out   <= !i_dp_busy && array_cause == CAUSE_OUT;
      o_perf_idle        <= !i_dp_busy && array_cause == CAUSE_IDLE;
      o_perf_angle       <= angle_done;
    end
  end

  // Assertions

  // The window and the read port grant a read together
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (win_rd_valid && win_rd_ready) == (rd_req_valid && rd_req_ready));

  // A band stage end names its context's tag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   band_end_valid |-> ctx[band_end_ctx].tag == band_end_tag);

  // Every landed beat carries a tag with a read outstanding
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> tag_busy[beat_tag]);

  // An issued band is in the array when the cause pipeline expects it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dp_issue |-> ##(ISSUE_TO_ARRAY - ISSUE_STAGES) i_dp_busy);

  // Busy or exactly one idle cause
  logic [5:0] cycle_events;

  assign cycle_events = {
    o_perf_busy,
    o_perf_starved,
    o_perf_stall_rows,
    o_perf_stall_delay,
    o_perf_stall_out,
    o_perf_idle
  };

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(cycle_events));

endmodule
