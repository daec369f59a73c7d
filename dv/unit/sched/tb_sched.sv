// Scheduler test bench top: the C++ side plays descriptor engine, capture, datapath and
// RF memory around the scheduler and the acquisition ring

module tb_sched;
  import cbf_pkg::*;
  import cbf_axi_pkg::*;

  localparam int NUM_OBS = 49;
  localparam int NUM_DRV = 32;
  localparam addr_t ACQ_BASE = 40'h12_3400_0000;

  import "DPI-C" function int sc_init(
    input int seed,
    input int channels,
    input int depths,
    input int row_beats,
    input int beat_channels,
    input int tile_rows,
    input int half_tile_rows,
    input int buf_depth,
    input string test,
    input int verbose
  );
  import "DPI-C" function int sc_cfg(
    input int bank,
    input int field,
    input int index
  );
  import "DPI-C" function int sc_step(
    input  bit [32*NUM_OBS-1:0] obs_bits,
    input  bit [AXI_DATA_W-1:0] wr_bits,
    output bit [32*NUM_DRV-1:0] drv_bits,
    output bit [AXI_DATA_W-1:0] rdata_bits
  );
  import "DPI-C" function int sc_finish();

  logic clk;
  logic rst_n;

  // Configuration
  cfg_bank_t [1:0] cfg;
  logic [1:0] cfg_ready;
  logic [1:0][APERTURE:1][THR_W-1:0] thr;
  logic [1:0][APERTURE:0][DSQ_W-1:0] dsq;
  slope_t [1:0][MAX_ANGLES-1:0] slope;

  // Descriptor engine
  logic ticket_valid;
  logic ticket_ready;
  ticket_t ticket;
  logic ticket_hold;
  logic done_valid;
  logic done_ready;
  done_t done;
  logic abort_valid;
  tag_t abort_tag;

  // Ring
  logic alloc_valid;
  logic [EPOCH_W-1:0] alloc_epoch;
  logic [SEQ_W-1:0] alloc_seq;
  logic alloc_grant;
  logic alloc_drop;
  logic [SLOT_W-1:0] alloc_slot;
  logic complete_valid;
  logic [SLOT_W-1:0] complete_slot;
  len_t complete_length;
  logic [1:0] complete_status;
  logic move_valid;
  logic [SEQ_W-1:0] move_seq;
  logic move_next_epoch;
  logic [EPOCH_W-1:0] move_epoch;
  logic look_req;
  logic [SEQ_W-1:0] look_seq;
  logic look_valid;
  logic [SLOT_W-1:0] look_slot;
  logic look_seen;
  logic look_hit;
  logic look_ready;
  len_t look_length;
  logic [1:0] look_status;
  logic claim_valid;
  logic [SLOT_W-1:0] claim_slot;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic discard_valid;
  logic [EPOCH_W-1:0] discard_epoch;
  logic discard_ready;
  logic discard_done;
  logic [$clog2(NUM_SLOTS+1)-1:0] discard_count;
  logic [$clog2(NUM_SLOTS+1)-1:0] free_count;
  logic refused;

  // Datapath stand-in
  logic prep_valid;
  logic prep_ready;
  band_t prep_band;
  logic issue_ready;
  logic issue;
  logic wr_valid;
  pos_t wr_pos;
  logic [ROW_BEAT_W-1:0] wr_beat;
  sample_t [BEAT_CHANNELS-1:0] wr_data;
  logic read_done;
  logic busy;
  logic dp_abort_valid;
  tag_t dp_abort_tag;
  logic credit;

  // RF memory
  logic arvalid;
  logic arready;
  axi_ar_t axi_ar;
  logic rvalid;
  logic rready;
  axi_r_t axi_r;

  // Performance
  logic perf_busy;
  logic perf_starved;
  logic perf_stall_rows;
  logic perf_stall_delay;
  logic perf_stall_out;
  logic perf_idle;
  logic perf_angle;

  cbf_sched dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_cfg                 (cfg),
      .i_cfg_ready           (cfg_ready),
      .i_thr                 (thr),
      .i_dsq                 (dsq),
      .i_slope               (slope),
      .i_acq_base            (ACQ_BASE),
      .i_ticket_valid        (ticket_valid),
      .o_ticket_ready        (ticket_ready),
      .i_ticket              (ticket),
      .i_ticket_hold         (ticket_hold),
      .o_done_valid          (done_valid),
      .i_done_ready          (done_ready),
      .o_done                (done),
      .i_abort_valid         (abort_valid),
      .i_abort_tag           (abort_tag),
      .o_ring_move_valid     (move_valid),
      .o_ring_move_seq       (move_seq),
      .o_ring_move_next_epoch(move_next_epoch),
      .o_ring_move_epoch     (move_epoch),
      .o_ring_look_valid     (look_req),
      .o_ring_look_seq       (look_seq),
      .i_ring_look_valid     (look_valid),
      .i_ring_look_slot      (look_slot),
      .i_ring_look_seen      (look_seen),
      .i_ring_look_hit       (look_hit),
      .i_ring_look_ready     (look_ready),
      .i_ring_look_length    (look_length),
      .i_ring_look_status    (look_status),
      .o_ring_claim_valid    (claim_valid),
      .o_ring_claim_slot     (claim_slot),
      .o_ring_free_valid     (free_valid),
      .o_ring_free_slot      (free_slot),
      .o_ring_discard_valid  (discard_valid),
      .o_ring_discard_epoch  (discard_epoch),
      .i_ring_discard_ready  (discard_ready),
      .o_dp_prep_valid       (prep_valid),
      .i_dp_prep_ready       (prep_ready),
      .o_dp_prep_band        (prep_band),
      .i_dp_issue_ready      (issue_ready),
      .o_dp_issue            (issue),
      .o_dp_wr_valid         (wr_valid),
      .o_dp_wr_pos           (wr_pos),
      .o_dp_wr_beat          (wr_beat),
      .o_dp_wr_data          (wr_data),
      .i_dp_read_done        (read_done),
      .i_dp_busy             (busy),
      .i_wait_starts         (1'b0),
      .o_dp_abort_valid      (dp_abort_valid),
      .o_dp_abort_tag        (dp_abort_tag),
      .i_dp_credit           (credit),
      .o_rf_arvalid          (arvalid),
      .i_rf_arready          (arready),
      .o_rf_ar               (axi_ar),
      .i_rf_rvalid           (rvalid),
      .o_rf_rready           (rready),
      .i_rf_r                (axi_r),
      .o_perf_busy           (perf_busy),
      .o_perf_starved        (perf_starved),
      .o_perf_stall_rows     (perf_stall_rows),
      .o_perf_stall_delay    (perf_stall_delay),
      .o_perf_stall_out      (perf_stall_out),
      .o_perf_idle           (perf_idle),
      .o_perf_angle          (perf_angle)
  );

  cbf_acq_ring ring (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_epoch    (alloc_epoch),
      .i_alloc_seq      (alloc_seq),
      .o_alloc_grant    (alloc_grant),
      .o_alloc_drop     (alloc_drop),
      .o_alloc_slot     (alloc_slot),
      .i_complete_valid (complete_valid),
      .i_complete_slot  (complete_slot),
      .i_complete_length(complete_length),
      .i_complete_status(complete_status),
      .i_move_valid     (move_valid),
      .i_move_seq       (move_seq),
      .i_move_next_epoch(move_next_epoch),
      .i_move_epoch     (move_epoch),
      .i_look_valid     (look_req),
      .i_look_seq       (look_seq),
      .o_look_valid     (look_valid),
      .o_look_slot      (look_slot),
      .o_look_seen      (look_seen),
      .o_look_hit       (look_hit),
      .o_look_ready     (look_ready),
      .o_look_length    (look_length),
      .o_look_status    (look_status),
      .i_claim_valid    (claim_valid),
      .i_claim_slot     (claim_slot),
      .i_free_valid     (free_valid),
      .i_free_slot      (free_slot),
      .i_discard_valid  (discard_valid),
      .i_discard_epoch  (discard_epoch),
      .o_discard_ready  (discard_ready),
      .o_discard_done   (discard_done),
      .o_discard_count  (discard_count),
      .o_free_count     (free_count),
      .o_refused        (refused)
  );

  // Bank contents and derived tables from the C++ side
  function automatic cfg_bank_t bank_of(input int b);
    cfg_bank_t bank;
    bank = '0;
    bank.num_angles = (ANGLE_W + 1)'(sc_cfg(b, 0, 0));
    for (int a = 0; a < MAX_ANGLES; a++) begin
      bank.angle[a].sin = trig_t'(sc_cfg(b, 1, a));
      bank.angle[a].cos = trig_t'(sc_cfg(b, 2, a));
    end
    bank.k = scale_t'(sc_cfg(b, 3, 0));
    bank.fnum = fnum_t'(sc_cfg(b, 4, 0));
    bank.t0 = t0_t'(sc_cfg(b, 5, 0));
    bank.first_row = row_t'(sc_cfg(b, 6, 0));
    bank.row_count = len_t'(sc_cfg(b, 7, 0));
    bank.pitch = pitch_e'(sc_cfg(b, 12, 0));
    return bank;
  endfunction

  task automatic load_tables(input int b);
    for (int d = 1; d <= APERTURE; d++) thr[b][d] = THR_W'(sc_cfg(b, 8, d));
    for (int d = 0; d <= APERTURE; d++) begin
      dsq[b][d] = {(DSQ_W - 32)'(sc_cfg(b, 10, d)), 32'(sc_cfg(b, 9, d))};
    end
    for (int a = 0; a < MAX_ANGLES; a++) slope[b][a] = slope_t'(sc_cfg(b, 11, a));
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int seed;
    int verbose;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'(sc_init(
        seed,
        NUM_CHANNELS,
        NUM_DEPTHS,
        ROW_BEATS,
        BEAT_CHANNELS,
        TILE_ROWS,
        HALF_TILE_ROWS,
        BUF_DEPTH,
        test,
        verbose
    ));
  end

  // Observed signals
  bit [32*NUM_OBS-1:0] obs_bits;
  bit [AXI_DATA_W-1:0] wr_bits;
  bit [32*NUM_DRV-1:0] drv_bits;
  bit [AXI_DATA_W-1:0] rdata_bits;

  always_comb begin
    obs_bits = '0;
    obs_bits[0*32+:32] = 32'(ticket_ready);
    obs_bits[1*32+:32] = 32'(done_valid);
    obs_bits[2*32+:32] = 32'(done.tag);
    obs_bits[3*32+:32] = 32'(done.status);
    obs_bits[4*32+:32] = 32'(done.dropped);
    obs_bits[5*32+:32] = 32'(prep_valid);
    obs_bits[6*32+:32] = 32'(prep_band.bank);
    obs_bits[7*32+:32] = 32'(prep_band.tag);
    obs_bits[8*32+:32] = 32'(prep_band.angle);
    obs_bits[9*32+:32] = 32'(prep_band.role);
    obs_bits[10*32+:32] = 32'(prep_band.row);
    obs_bits[11*32+:32] = 32'(prep_band.img_row);
    obs_bits[12*32+:32] = 32'(prep_band.tile_band);
    obs_bits[13*32+:32] = 32'(prep_band.length);
    obs_bits[14*32+:32] = 32'(prep_band.pos_off);
    obs_bits[15*32+:32] = 32'(prep_band.last);
    obs_bits[16*32+:32] = 32'(issue);
    obs_bits[17*32+:32] = 32'(wr_valid);
    obs_bits[18*32+:32] = 32'(wr_pos);
    obs_bits[19*32+:32] = 32'(wr_beat);
    obs_bits[20*32+:32] = 32'(dp_abort_valid);
    obs_bits[21*32+:32] = 32'(dp_abort_tag);
    obs_bits[22*32+:32] = 32'(arvalid);
    obs_bits[23*32+:32] = axi_ar.addr[31:0];
    obs_bits[24*32+:32] = 32'(axi_ar.addr[AXI_ADDR_W-1:32]);
    obs_bits[25*32+:32] = 32'(axi_ar.len);
    obs_bits[26*32+:32] = {
      11'd0,
      axi_ar.qos,
      axi_ar.prot,
      axi_ar.cache,
      axi_ar.lock,
      axi_ar.id,
      axi_ar.burst,
      axi_ar.size
    };
    obs_bits[27*32+:32] = 32'(rready);
    obs_bits[28*32+:32] = {
      25'd0,
      perf_idle,
      perf_stall_delay,
      perf_angle,
      perf_stall_out,
      perf_stall_rows,
      perf_starved,
      perf_busy
    };
    obs_bits[29*32+:32] = 32'(alloc_grant);
    obs_bits[30*32+:32] = 32'(alloc_drop);
    obs_bits[31*32+:32] = 32'(alloc_slot);
    obs_bits[32*32+:32] = 32'(refused);
    obs_bits[33*32+:32] = 32'(discard_done);
    obs_bits[34*32+:32] = 32'(discard_count);
    obs_bits[35*32+:32] = 32'(free_count);
    obs_bits[36*32+:32] = 32'(claim_valid);
    obs_bits[37*32+:32] = 32'(claim_slot);
    obs_bits[38*32+:32] = 32'(free_valid);
    obs_bits[39*32+:32] = 32'(free_slot);
    obs_bits[40*32+:32] = 32'(arready);
    obs_bits[41*32+:32] = 32'(rvalid);
    obs_bits[42*32+:32] = 32'(rst_n);
    obs_bits[43*32+:32] = 32'(ticket_valid);
    obs_bits[44*32+:32] = 32'(prep_band.pitch);
    obs_bits[45*32+:32] = 32'(prep_band.odd);
    obs_bits[46*32+:32] = 32'(prep_band.need_low);
    obs_bits[47*32+:32] = 32'(prep_band.need_high);
    obs_bits[48*32+:32] = 32'(prep_band.need_empty);
    wr_bits = '0;
    for (int c = 0; c < BEAT_CHANNELS; c++) wr_bits[16*c+:16] = 16'(signed'(wr_data[c]));
  end

  // One call per cycle: the C++ side sees this cycle's values and returns the next cycle's drive
  initial begin
    rst_n = 1'b0;
    cfg = '0;
    cfg_ready = '0;
    thr = '0;
    dsq = '0;
    slope = '0;
    ticket_valid = 1'b0;
    ticket = '0;
    ticket_hold = 1'b0;
    done_ready = 1'b0;
    abort_valid = 1'b0;
    abort_tag = '0;
    alloc_valid = 1'b0;
    alloc_epoch = '0;
    alloc_seq = '0;
    complete_valid = 1'b0;
    complete_slot = '0;
    complete_length = '0;
    complete_status = '0;
    prep_ready = 1'b0;
    issue_ready = 1'b0;
    read_done = 1'b0;
    busy = 1'b0;
    credit = 1'b0;
    arready = 1'b0;
    rvalid = 1'b0;
    axi_r = '0;
  end

  always @(posedge clk) begin
    int finished;
    finished = sc_step(obs_bits, wr_bits, drv_bits, rdata_bits);

    rst_n <= !drv_bits[30*32];
    for (int b = 0; b < 2; b++) begin
      if (drv_bits[11*32+b]) begin
        cfg[b] <= bank_of(b);
        load_tables(b);
      end
    end
    cfg_ready <= drv_bits[12*32+:2];

    ticket_valid <= drv_bits[0*32];
    ticket_hold <= drv_bits[31*32];
    ticket.bank <= drv_bits[1*32];
    ticket.tag <= tag_t'(drv_bits[2*32+:32]);
    ticket.epoch <= EPOCH_W'(drv_bits[3*32+:32]);
    ticket.seq0 <= SEQ_W'(drv_bits[4*32+:32]);
    ticket.num_angles <= (ANGLE_W + 1)'(drv_bits[5*32+:32]);
    ticket.kind <= ens_kind_e'(drv_bits[6*32+:2]);
    ticket.seq_limit <= SEQ_W'(drv_bits[7*32+:32]);
    done_ready <= drv_bits[8*32];
    abort_valid <= drv_bits[9*32];
    abort_tag <= tag_t'(drv_bits[10*32+:32]);

    alloc_valid <= drv_bits[13*32];
    alloc_epoch <= EPOCH_W'(drv_bits[14*32+:32]);
    alloc_seq <= SEQ_W'(drv_bits[15*32+:32]);
    complete_valid <= drv_bits[16*32];
    complete_slot <= SLOT_W'(drv_bits[17*32+:32]);
    complete_length <= len_t'(drv_bits[18*32+:32]);
    complete_status <= drv_bits[19*32+:2];

    prep_ready <= drv_bits[20*32];
    issue_ready <= drv_bits[21*32];
    read_done <= drv_bits[22*32];
    busy <= drv_bits[23*32];
    credit <= drv_bits[24*32];

    arready <= drv_bits[25*32];
    rvalid <= drv_bits[26*32];
    axi_r.resp <= drv_bits[27*32+:2];
    axi_r.last <= drv_bits[28*32];
    axi_r.id <= AXI_ID_W'(drv_bits[29*32+:32]);
    axi_r.data <= rdata_bits;

    if (finished != 0) begin
      if (sc_finish() != 0) $fatal(1, "scheduler test failed");
      $finish;
    end
  end

endmodule
