// Capture writer testbench: entry stream, real acquisition ring, AXI write memory

module tb_capture_writer;
  import cbf_pkg::*;
  import cbf_axi_pkg::*;

  localparam int NC = NUM_CHANNELS;
  localparam int RB = ROW_BEATS;
  localparam int BC = BEAT_CHANNELS;
  localparam int SLOTS = NUM_SLOTS;
  localparam int GROUP = FETCH_ROWS;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int FIFO_ROWS = 32;  // capture FIFO in front of the writer
  localparam int FRAME_STEP = 100;  // 480 MHz / 62.5 MHz = 768 / 100
  localparam int FRAME_PERIOD = 768;
  localparam int WRITE_LIMIT = 16;  // the RF port's bursts outstanding
  localparam int OUT_W = $clog2(WRITE_LIMIT + 1);
  localparam longint TIMEOUT_CYCLES = 3_000_000;
  localparam int QUIET_LIMIT = 200_000;

  typedef enum int {
    KIND_NORMAL,
    KIND_DROPPED,
    KIND_LOST
  } kind_e;

  // One acquisition start as the stimulus made it
  typedef struct {
    int    key;
    int    epoch;
    int    seq;
    kind_e kind;
    int    rows;       // rows delivered before its end or drop mark
    bit    seen;       // allocation observed
    bit    granted;
    int    slot;
    bit    ended;      // its end was shown to the writer
    bit    completed;
    bit    error;      // an error response was given on one of its bursts
    int    pending;    // bursts written and not yet answered
    int    beats;      // beats written
  } acq_s;

  typedef struct {
    bit drop;
    int drop_acq;
    int lost;
    int lost_acq;   // first of the lost starts
    bit row;
    bit first;
    bit last;
    int index;
    int acq;
    bit epoch_end;
    int seq;
  } entry_s;

  typedef struct {
    int epoch;
    int count;
  } end_s;

  typedef struct {
    longint addr;
    int     len;
  } aw_s;

  typedef struct {
    beat_t                 data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    last;
  } w_s;

  typedef struct {
    longint     due;
    int         acq;
    logic [1:0] resp;
  } b_s;

  typedef struct {
    int     slot;
    longint due;
  } release_s;

  // Design signals
  logic                          clk;
  logic                          rst_n;
  logic                          entry_valid;
  logic                          entry_ready;
  logic                          entry_drop;
  logic    [          SEQ_W-1:0] entry_lost;
  logic                          entry_row;
  logic                          entry_first;
  logic                          entry_last;
  row_t                          entry_index;
  sample_t [             NC-1:0] entry_data;
  logic                          entry_epoch_end;
  logic    [          SEQ_W-1:0] entry_seq;
  logic                          epoch_start;
  addr_t                         acq_base;
  logic                          alloc_valid;
  logic    [        EPOCH_W-1:0] alloc_epoch;
  logic    [          SEQ_W-1:0] alloc_seq;
  logic                          alloc_grant;
  logic                          alloc_drop;
  logic    [         SLOT_W-1:0] alloc_slot;
  logic                          complete_valid;
  logic    [         SLOT_W-1:0] complete_slot;
  len_t                          complete_length;
  logic    [                1:0] complete_status;
  logic                          start;
  logic                          epoch_end_valid;
  logic    [        EPOCH_W-1:0] epoch_end_epoch;
  logic    [          SEQ_W-1:0] epoch_end_count;
  logic                          cnt_captured;
  logic                          cnt_drop_ring;
  logic                          cnt_drop_fifo;
  logic                          cnt_write_err;
  logic                          irq_drop;
  logic    [          OUT_W-1:0] outstanding;
  logic                          awvalid;
  logic                          awready;
  axi_aw_t                       axi_aw;
  logic                          wvalid;
  logic                          wready;
  axi_w_t                        axi_w;
  logic                          bvalid;
  logic                          bready;
  axi_b_t                        axi_b;
  logic                          claim_valid;
  logic    [         SLOT_W-1:0] claim_slot;
  logic                          free_valid;
  logic    [         SLOT_W-1:0] free_slot;
  // Ring outputs the writer does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(SLOTS+1)-1:0] free_count;
  logic    [$clog2(SLOTS+1)-1:0] discard_count;
  logic                          discard_ready;
  logic                          discard_done;
  logic                          refused;
  logic                          look_valid;
  logic    [         SLOT_W-1:0] look_slot;
  logic                          look_seen;
  logic                          look_hit;
  logic                          look_ready;
  len_t                          look_length;
  logic    [                1:0] look_status;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  cbf_capture_writer dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_entry_valid    (entry_valid),
      .o_entry_ready    (entry_ready),
      .i_entry_drop     (entry_drop),
      .i_entry_lost     (entry_lost),
      .i_entry_row      (entry_row),
      .i_entry_first    (entry_first),
      .i_entry_last     (entry_last),
      .i_entry_index    (entry_index),
      .i_entry_data     (entry_data),
      .i_entry_epoch_end(entry_epoch_end),
      .i_entry_seq      (entry_seq),
      .i_epoch_start    (epoch_start),
      .i_acq_base       (acq_base),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_epoch    (alloc_epoch),
      .o_alloc_seq      (alloc_seq),
      .i_alloc_grant    (alloc_grant),
      .i_alloc_drop     (alloc_drop),
      .i_alloc_slot     (alloc_slot),
      .o_complete_valid (complete_valid),
      .o_complete_slot  (complete_slot),
      .o_complete_length(complete_length),
      .o_complete_status(complete_status),
      .o_start          (start),
      .o_epoch_end_valid(epoch_end_valid),
      .o_epoch_end_epoch(epoch_end_epoch),
      .o_epoch_end_count(epoch_end_count),
      .o_cnt_captured   (cnt_captured),
      .o_cnt_drop_ring  (cnt_drop_ring),
      .o_cnt_drop_fifo  (cnt_drop_fifo),
      .o_cnt_write_err  (cnt_write_err),
      .o_irq_drop       (irq_drop),
      .o_outstanding    (outstanding),
      .o_awvalid        (awvalid),
      .i_awready        (awready),
      .o_aw             (axi_aw),
      .o_wvalid         (wvalid),
      .i_wready         (wready),
      .o_w              (axi_w),
      .i_bvalid         (bvalid),
      .o_bready         (bready),
      .i_b              (axi_b)
  );

  cbf_acq_ring u_ring (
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
      .i_move_valid     (1'b0),
      .i_move_seq       ('0),
      .i_move_next_epoch(1'b0),
      .i_move_epoch     ('0),
      .i_look_valid     (1'b0),
      .i_look_seq       ('0),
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
      .i_discard_valid  (1'b0),
      .i_discard_epoch  ('0),
      .o_discard_ready  (discard_ready),
      .o_discard_done   (discard_done),
      .o_discard_count  (discard_count),
      .o_free_count     (free_count),
      .o_refused        (refused)
  );

  // Test state
  longint   cycle;
  int       reset_left;
  bit       arm_req;
  bit       force_present;
  int       errors;

  // Knobs
  int       aw_percent;
  int       w_percent;
  int       b_min;
  int       b_max;
  int       error_percent;
  bit       wait_aw;
  bit       paced;
  int       gap_percent;
  int       release_min;
  int       release_max;
  bit       hold;
  int       aw_stall_left;
  int       w_stall_left;

  // Stimulus
  entry_s   gen_q              [    $];
  entry_s   fifo_q             [    $];
  acq_s     acqs               [    $];
  end_s     exp_ends           [    $];
  int       gen_epoch;
  int       gen_seq;
  int       stream_seq;
  int       pending_drop;
  int       pending_lost;
  int       pending_lost_first;
  int       next_key;
  bit       first_arm_done;
  int       frame_phase;
  int       fifo_max;
  int       overflows;
  bit       presented;

  // Ring and memory models
  bit       model_free         [SLOTS];
  int       slot_owner         [SLOTS];
  int       model_ptr;
  int       next_alloc;
  int       starts_in_epoch;
  aw_s      aw_q               [    $];
  w_s       w_q                [    $];
  int       w_bursts_in_q;
  b_s       b_q                [    $];
  longint   last_due;
  int       beat_seen          [longint];
  release_s release_q          [    $];
  int       claim_pending;
  int       w_held;
  int       w_held_max;
  int       w_limit_cycles;
  int       w_limit_commits;
  int       limit_acq          [    2];

  // Counters since reset, expected and seen
  int       exp_captured;
  int       exp_drop_ring;
  int       exp_drop_fifo;
  int       exp_write_err;
  int       got_captured;
  int       got_drop_ring;
  int       got_drop_fifo;
  int       got_write_err;
  int       got_irq_drop;

  // Totals over the run
  int       total_acqs;
  int       total_ok;
  int       total_dropped;
  int       total_lost;
  int       total_write_err;
  int       total_ring_drops;
  int       total_bursts;
  int       total_short_bursts;
  longint   total_beats;
  int       total_epoch_ends;
  int       total_resets;
  int       total_quiet;

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("tb_capture_writer ERROR at cycle %0d: %s", cycle, what);
  endfunction

  // Expected data, independent of the design
  function automatic logic [SAMPLE_W-1:0] sample_of(int key, int row, int channel);
    int unsigned x;
    x = key * 32'h9E37_79B1 + row * 32'h85EB_CA77 + channel * 32'hC2B2_AE3D;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x[SAMPLE_W-1:0];
  endfunction

  function automatic beat_t expect_beat(int key, int row, int beat);
    beat_t v;
    v = '0;
    for (int k = 0; k < BC; k++) begin
      logic [SAMPLE_W-1:0] s;
      s = sample_of(key, row, beat * BC + k);
      v[16*k+:16] = {{(16 - SAMPLE_W) {s[SAMPLE_W-1]}}, s};
    end
    return v;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Stimulus generation
  function automatic entry_s blank_entry();
    entry_s e;
    e.drop = 1'b0;
    e.drop_acq = -1;
    e.lost = 0;
    e.lost_acq = -1;
    e.row = 1'b0;
    e.first = 1'b0;
    e.last = 1'b0;
    e.index = 0;
    e.acq = -1;
    e.epoch_end = 1'b0;
    e.seq = 0;
    return e;
  endfunction

  // Attaches the held drop mark and lost starts to an entry
  function automatic void take_marks(ref entry_s e);
    e.seq = stream_seq;
    if (pending_drop >= 0) begin
      e.drop = 1'b1;
      e.drop_acq = pending_drop;
    end
    e.lost = pending_lost;
    e.lost_acq = pending_lost_first;
    stream_seq += pending_lost;
    pending_drop = -1;
    pending_lost = 0;
    pending_lost_first = -1;
  endfunction

  function automatic void flush_marks(bit with_end);
    entry_s e;
    e = blank_entry();
    take_marks(e);
    e.epoch_end = with_end;
    if (e.drop || e.lost != 0 || e.epoch_end) gen_q.push_back(e);
  endfunction

  function automatic int new_acq(kind_e kind, int rows);
    acq_s a;
    a.key = next_key;
    a.epoch = gen_epoch;
    a.seq = gen_seq;
    a.kind = kind;
    a.rows = rows;
    a.seen = 1'b0;
    a.granted = 1'b0;
    a.slot = -1;
    a.ended = 1'b0;
    a.completed = 1'b0;
    a.error = 1'b0;
    a.pending = 0;
    a.beats = 0;
    next_key++;
    gen_seq++;
    acqs.push_back(a);
    total_acqs++;
    return acqs.size() - 1;
  endfunction

  // A normal acquisition delivers all its rows, a dropped one stops after
  // drop_after rows and is closed by a drop mark, a lost one delivers nothing
  function automatic void acquisition(kind_e kind, int rows, int drop_after);
    int id;
    int delivered;
    delivered = (kind == KIND_NORMAL) ? rows : (kind == KIND_DROPPED) ? drop_after : 0;
    id = new_acq(kind, delivered);
    if (kind == KIND_LOST) begin
      if (pending_lost == 0) pending_lost_first = id;
      pending_lost++;
      if (chance(30)) flush_marks(1'b0);
      return;
    end
    for (int r = 0; r < delivered; r++) begin
      entry_s e;
      e = blank_entry();
      if (r == 0) take_marks(e);
      else e.seq = stream_seq;
      e.row   = 1'b1;
      e.first = (r == 0);
      e.last  = (kind == KIND_NORMAL) && (r == delivered - 1);
      e.index = r;
      e.acq   = id;
      if (r == 0) stream_seq++;
      gen_q.push_back(e);
    end
    if (kind == KIND_DROPPED) begin
      pending_drop = id;
      if (chance(40)) flush_marks(1'b0);
    end
  endfunction

  function automatic void random_acquisition(int max_rows, int drop_percent, int lost_percent);
    int rows;
    rows = chance(20) ? rand_range(1, GROUP + 1) : rand_range(1, max_rows);
    if (chance(lost_percent)) acquisition(KIND_LOST, rows, 0);
    else if (rows > 1 && chance(drop_percent))
      acquisition(KIND_DROPPED, rows, rand_range(1, rows - 1));
    else acquisition(KIND_NORMAL, rows, 0);
  endfunction

  // ARM: the first after reset closes epoch 0 with no starts
  function automatic void arm();
    arm_req = 1'b1;
    if (!first_arm_done) begin
      exp_ends.push_back('{epoch: 0, count: 0});
      gen_epoch = 1;
      first_arm_done = 1'b1;
    end
  endfunction

  function automatic void end_epoch();
    if (chance(50)) flush_marks(1'b0);
    flush_marks(1'b1);
    exp_ends.push_back('{epoch: gen_epoch, count: gen_seq});
    gen_epoch++;
    gen_seq = 0;
    stream_seq = 0;
  endfunction

  function automatic void random_epoch(int count, int max_rows, int drop_percent, int lost_percent);
    arm();
    for (int i = 0; i < count; i++) random_acquisition(max_rows, drop_percent, lost_percent);
    end_epoch();
  endfunction

  // Everything of the previous reset is abandoned
  function automatic void abandon_all();
    longint unsigned base_slot;
    gen_q.delete();
    fifo_q.delete();
    acqs.delete();
    exp_ends.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    release_q.delete();
    beat_seen.delete();
    w_bursts_in_q = 0;
    w_held = 0;
    limit_acq = '{-1, -1};
    last_due = 0;
    claim_pending = -1;
    gen_epoch = 0;
    gen_seq = 0;
    stream_seq = 0;
    pending_drop = -1;
    pending_lost = 0;
    pending_lost_first = -1;
    first_arm_done = 1'b0;
    presented = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      model_free[s] = 1'b1;
      slot_owner[s] = -1;
    end
    model_ptr = 0;
    next_alloc = 0;
    starts_in_epoch = 0;
    exp_captured = 0;
    exp_drop_ring = 0;
    exp_drop_fifo = 0;
    exp_write_err = 0;
    got_captured = 0;
    got_drop_ring = 0;
    got_drop_fifo = 0;
    got_write_err = 0;
    got_irq_drop = 0;
    // Sometimes close to the top of the address space, so the slot add carries
    if (chance(50)) base_slot = longint'($urandom_range((1 << (AXI_ADDR_W - SLOT_SHIFT)) - SLOTS));
    else
      base_slot = (longint'(1) << (AXI_ADDR_W - SLOT_SHIFT)) - longint'(SLOTS) - longint'($urandom_range(
          40
      ));
    acq_base = addr_t'(base_slot << SLOT_SHIFT);
  endfunction

  // Monitors
  function automatic void mark_presented(entry_s e);
    if (e.drop && e.drop_acq >= 0) acqs[e.drop_acq].ended = 1'b1;
    for (int i = 0; i < e.lost; i++) acqs[e.lost_acq+i].ended = 1'b1;
    if (e.row && e.last) acqs[e.acq].ended = 1'b1;
  endfunction

  // The ring answers a request in the next cycle
  bit answer_due = 1'b0;
  bit answer_grant;
  int answer_slot;

  function automatic void monitor_alloc();
    if (start !== alloc_valid) fail("start pulse differs from the allocation request");
    if (answer_due) begin
      if (int'(alloc_slot) != answer_slot)
        fail($sformatf("slot %0d, expected %0d", alloc_slot, answer_slot));
      if (alloc_grant !== answer_grant || alloc_drop !== !answer_grant) begin
        fail($sformatf(
             "ring answer grant %0d for slot %0d, model %0d", alloc_grant, answer_slot, answer_grant
             ));
      end
    end else if (alloc_grant !== 1'b0 || alloc_drop !== 1'b0) begin
      fail("ring answer without a request");
    end
    answer_due = alloc_valid;
    if (!alloc_valid) return;
    if (next_alloc >= acqs.size()) begin
      fail("allocation with no start left in the stimulus");
      return;
    end
    begin
      int id;
      bit expect_grant;
      id = next_alloc;
      expect_grant = model_free[model_ptr];
      if (int'(alloc_epoch) != (acqs[id].epoch & 'hFF) || int'(alloc_seq) != acqs[id].seq) begin
        fail($sformatf(
             "allocation epoch %0d seq %0d, expected %0d/%0d",
             alloc_epoch,
             alloc_seq,
             acqs[id].epoch,
             acqs[id].seq
             ));
      end
      answer_grant = expect_grant;
      answer_slot = model_ptr;
      acqs[id].seen = 1'b1;
      acqs[id].granted = expect_grant;
      acqs[id].slot = model_ptr;
      if (expect_grant) begin
        model_free[model_ptr] = 1'b0;
        slot_owner[model_ptr] = id;
        if (acqs[id].kind != KIND_NORMAL) exp_drop_fifo++;
      end else begin
        exp_drop_ring++;
        total_ring_drops++;
      end
      model_ptr = (model_ptr + 1) % SLOTS;
      next_alloc++;
      starts_in_epoch++;
    end
  endfunction

  function automatic void monitor_epoch_end();
    end_s e;
    if (!epoch_end_valid) return;
    total_epoch_ends++;
    if (exp_ends.size() == 0) begin
      fail("epoch-end report with none expected");
      return;
    end
    e = exp_ends.pop_front();
    if (int'(epoch_end_epoch) != (e.epoch & 'hFF) || int'(epoch_end_count) != e.count) begin
      fail($sformatf(
           "epoch end %0d T %0d, expected %0d T %0d",
           epoch_end_epoch,
           epoch_end_count,
           e.epoch,
           e.count
           ));
    end
    if (starts_in_epoch != e.count) begin
      fail($sformatf(
           "epoch %0d ended after %0d start pulses, T %0d", e.epoch, starts_in_epoch, e.count));
    end
    starts_in_epoch = 0;
  endfunction

  function automatic void monitor_complete();
    int id;
    int exp_length;
    int exp_status;
    int exp_beats;
    if (!complete_valid) return;
    id = slot_owner[complete_slot];
    if (id < 0) begin
      fail($sformatf("completion of slot %0d, which holds no acquisition", complete_slot));
      return;
    end
    if (acqs[id].completed) fail($sformatf("slot %0d completed twice", complete_slot));
    if (!acqs[id].ended)
      fail($sformatf("slot %0d completed before its acquisition ended", complete_slot));
    if (acqs[id].pending != 0) begin
      fail($sformatf(
           "slot %0d completed with %0d responses outstanding", complete_slot, acqs[id].pending));
    end
    case (acqs[id].kind)
      KIND_NORMAL: exp_beats = acqs[id].rows * RB;
      KIND_DROPPED: exp_beats = (acqs[id].rows / GROUP) * GROUP * RB;
      default: exp_beats = 0;
    endcase
    exp_length = acqs[id].rows;
    if (acqs[id].error) exp_status = int'(SLOT_WRITE_ERR);
    else if (acqs[id].kind != KIND_NORMAL) exp_status = int'(SLOT_DROPPED);
    else exp_status = int'(SLOT_OK);
    if (int'(complete_length) != exp_length || int'(complete_status) != exp_status) begin
      fail($sformatf(
           "slot %0d completed length %0d status %0d, expected %0d status %0d",
           complete_slot,
           complete_length,
           complete_status,
           exp_length,
           exp_status
           ));
    end
    if (acqs[id].beats != exp_beats) begin
      fail($sformatf(
           "slot %0d completed after %0d beats, expected %0d",
           complete_slot,
           acqs[id].beats,
           exp_beats
           ));
    end
    acqs[id].completed = 1'b1;
    case (exp_status)
      int'(SLOT_OK): begin
        exp_captured++;
        total_ok++;
      end
      int'(SLOT_WRITE_ERR): begin
        exp_write_err++;
        total_write_err++;
      end
      default: begin
        if (acqs[id].kind == KIND_LOST) total_lost++;
        else total_dropped++;
      end
    endcase
    release_q.push_back('{slot: int'(complete_slot),
                        due: cycle + longint'(rand_range(release_min, release_max))});
  endfunction

  function automatic void monitor_counters();
    got_captured += int'(cnt_captured);
    got_drop_ring += int'(cnt_drop_ring);
    got_drop_fifo += int'(cnt_drop_fifo);
    got_write_err += int'(cnt_write_err);
    got_irq_drop += int'(irq_drop);
    if (refused) fail("acquisition ring refused a request");
  endfunction

  function automatic int owner_of(longint addr);
    longint offset;
    offset = addr - longint'(acq_base);
    if (offset < 0 || offset >= (longint'(SLOTS) << SLOT_SHIFT)) return -1;
    return slot_owner[int'(offset>>SLOT_SHIFT)];
  endfunction

  // Whether every burst still waiting for its response belongs to one acquisition
  function automatic bit held_by(int id);
    if (b_q.size() != WRITE_LIMIT - 1) return 1'b0;
    foreach (b_q[i]) if (b_q[i].acq != id) return 1'b0;
    return 1'b1;
  endfunction

  // Memory: address checks at AW, beats checked against the stimulus once a
  // burst's address and all its beats are in
  function automatic void memory_burst(aw_s aw);
    longint offset;
    int slot;
    int in_slot;
    int row0;
    int rows;
    int id;
    int exp_rows;
    b_s b;
    offset = aw.addr - longint'(acq_base);
    total_bursts++;
    if (offset < 0 || offset >= (longint'(SLOTS) << SLOT_SHIFT)) begin
      fail($sformatf("burst at %h outside the acquisition ring", aw.addr));
      id = -1;
    end else begin
      slot = int'(offset >> SLOT_SHIFT);
      in_slot = int'(offset & ((longint'(1) << SLOT_SHIFT) - 1));
      row0 = in_slot / RF_ROW_BYTES;
      rows = (aw.len + 1) / RB;
      id = slot_owner[slot];
      if (in_slot % RF_ROW_BYTES != 0 || row0 % GROUP != 0 || (aw.len + 1) % RB != 0) begin
        fail($sformatf("burst at %h len %0d is not a whole group of rows", aw.addr, aw.len));
      end
      if (id < 0) begin
        fail($sformatf("burst to slot %0d, which holds no acquisition", slot));
      end else if (acqs[id].completed || !acqs[id].granted) begin
        fail($sformatf("burst to slot %0d after its completion", slot));
        id = -1;
      end else begin
        if (acqs[id].kind == KIND_NORMAL) exp_rows = acqs[id].rows - row0;
        else if (acqs[id].kind == KIND_DROPPED)
          exp_rows = ((acqs[id].rows - row0) >= GROUP) ? GROUP : 0;
        else exp_rows = 0;
        if (exp_rows > GROUP) exp_rows = GROUP;
        if (rows != exp_rows) begin
          fail($sformatf(
               "slot %0d burst from row %0d has %0d rows, expected %0d", slot, row0, rows, exp_rows
               ));
        end
        if (rows < GROUP) total_short_bursts++;
      end
    end
    for (int i = 0; i <= aw.len; i++) begin
      w_s w;
      w = w_q.pop_front();
      total_beats++;
      if (w.strb != '1) fail("write strobes not full");
      if (w.last != (i == aw.len))
        fail($sformatf("WLAST on beat %0d of a %0d-beat burst", i, aw.len + 1));
      if (id >= 0) begin
        int row;
        int beat;
        longint key;
        row  = row0 + i / RB;
        beat = i % RB;
        key  = (longint'(id) << 16) | longint'(row * RB) | longint'(beat);
        if (beat_seen.exists(key))
          fail($sformatf("slot %0d row %0d beat %0d written twice", slot, row, beat));
        beat_seen[key] = 1;
        if (w.data !== expect_beat(acqs[id].key, row, beat)) begin
          fail($sformatf("slot %0d row %0d beat %0d data differs", slot, row, beat));
        end
        acqs[id].beats++;
      end
    end
    w_bursts_in_q--;
    b.acq  = id;
    b.resp = 2'b00;
    if (chance(error_percent)) begin
      b.resp = chance(50) ? 2'b10 : 2'b11;
      if (id >= 0) acqs[id].error = 1'b1;
    end
    b.due = cycle + longint'(rand_range(b_min, b_max));
    if (b.due < last_due) b.due = last_due;
    last_due = b.due;
    if (id >= 0) acqs[id].pending++;
    b_q.push_back(b);
  endfunction

  function automatic void memory_sample();
    bit b_taken;
    int b_acq;
    int held_before;
    b_taken = bvalid && bready;
    b_acq   = -1;
    if (awvalid && awready) begin
      if (limit_acq[1] >= 0 && owner_of(longint'(axi_aw.addr)) == limit_acq[1]) w_limit_commits++;
      if (axi_aw.size != 3'd6 || axi_aw.burst != 2'b01 || axi_aw.id != '0
          || axi_aw.cache != 4'b0011 || axi_aw.lock != 1'b0 || axi_aw.prot != 3'b000
          || axi_aw.qos != 4'd0) begin
        fail("AW attributes differ from the fixed ones");
      end
      if (int'(axi_aw.len) >= MAX_BURST || axi_aw.addr[5:0] != '0
          || int'(axi_aw.addr[11:0]) + (int'(axi_aw.len) + 1) * BEAT_BYTES > 4096) begin
        fail($sformatf(
             "burst at %h len %0d misaligned, too long or across 4 KiB", axi_aw.addr, axi_aw.len));
      end
      aw_q.push_back('{addr: longint'(axi_aw.addr), len: int'(axi_aw.len)});
    end
    if (wvalid && wready) begin
      w_q.push_back('{data: axi_w.data, strb: axi_w.strb, last: axi_w.last});
      if (axi_w.last) w_bursts_in_q++;
    end
    if (bvalid && bready) begin
      b_s b;
      b = b_q.pop_front();
      b_acq = b.acq;
      if (b.acq >= 0) acqs[b.acq].pending--;
    end

    // Bursts held by the port as the bus shows them: last beat taken, response not
    held_before = w_held + int'(wvalid && wready && axi_w.last);
    w_held = held_before - int'(b_taken);
    if (held_before > WRITE_LIMIT) fail($sformatf("%0d write bursts outstanding", held_before));
    if (held_before > w_held_max) w_held_max = held_before;
    if (held_before == WRITE_LIMIT) w_limit_cycles++;

    while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
      memory_burst(aw_q.pop_front());
    end

    // A response taken while one acquisition holds the whole limit lets its next
    // commit through in the following cycle, and that burst's AW comes a cycle later
    limit_acq[1] = limit_acq[0];
    limit_acq[0] = -1;
    if (b_taken && held_before == WRITE_LIMIT && b_acq >= 0 && held_by(b_acq)) begin
      limit_acq[0] = b_acq;
    end
  endfunction

  // Drivers
  task automatic memory_drive();
    bit aw_go;
    bit w_go;
    if (aw_stall_left > 0) aw_stall_left--;
    if (w_stall_left > 0) w_stall_left--;
    aw_go = aw_stall_left == 0 && chance(aw_percent);
    w_go  = w_stall_left == 0 && chance(w_percent);
    if (wait_aw && aw_q.size() <= w_bursts_in_q) w_go = 1'b0;
    awready  <= aw_go;
    wready   <= w_go;
    axi_b.id <= '0;
    if (bvalid && !bready) begin
      // held
    end else if (b_q.size() > 0 && b_q[0].due <= cycle) begin
      bvalid <= 1'b1;
      axi_b.resp <= b_q[0].resp;
    end else begin
      bvalid <= 1'b0;
      axi_b.resp <= 2'b00;
    end
  endtask

  task automatic entry_drive();
    entry_s e;
    // Capture FIFO model: one entry per frame when paced
    if (paced) begin
      frame_phase += FRAME_STEP;
      if (frame_phase >= FRAME_PERIOD) begin
        frame_phase -= FRAME_PERIOD;
        if (gen_q.size() > 0) begin
          if (fifo_q.size() >= FIFO_ROWS) overflows++;
          else fifo_q.push_back(gen_q.pop_front());
        end
      end
    end else begin
      while (fifo_q.size() < 2 && gen_q.size() > 0) fifo_q.push_back(gen_q.pop_front());
    end
    if (fifo_q.size() > fifo_max) fifo_max = fifo_q.size();

    if (presented) begin
      // held until taken
    end else if (fifo_q.size() > 0 && (paced || force_present || !chance(gap_percent))) begin
      e = fifo_q[0];
      mark_presented(e);
      presented = 1'b1;
      force_present = 1'b0;
      entry_drop <= e.drop;
      entry_lost <= SEQ_W'(e.lost);
      entry_row <= e.row;
      entry_first <= e.first;
      entry_last <= e.last;
      entry_index <= row_t'(e.index);
      entry_epoch_end <= e.epoch_end;
      entry_seq <= SEQ_W'(e.seq);
      for (int c = 0; c < NC; c++) begin
        entry_data[c] <= e.row ? sample_t'(sample_of(acqs[e.acq].key, e.index, c)) :
            sample_t'($urandom);
      end
    end
    entry_valid <= presented;
  endtask

  task automatic scheduler_drive();
    free_valid  <= 1'b0;
    claim_valid <= 1'b0;
    if (claim_pending >= 0) begin
      free_valid <= 1'b1;
      free_slot  <= SLOT_W'(claim_pending);
      claim_pending = -1;
    end
    if (!hold && release_q.size() > 0 && release_q[0].due <= cycle) begin
      release_s r;
      r = release_q.pop_front();
      claim_valid <= 1'b1;
      claim_slot  <= SLOT_W'(r.slot);
      claim_pending = r.slot;
    end
  endtask

  function automatic void scheduler_sample();
    if (free_valid) begin
      model_free[free_slot] = 1'b1;
      slot_owner[free_slot] = -1;
    end
  endfunction

  task automatic quiet_outputs();
    entry_valid <= 1'b0;
    epoch_start <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    bvalid <= 1'b0;
    axi_b.resp <= 2'b00;
    axi_b.id <= '0;
    claim_valid <= 1'b0;
    free_valid <= 1'b0;
  endtask

  // Everything runs on the rising edge: first what the ended cycle showed, then
  // what the next cycle drives. A reset drops the models with the design. The models
  // are updated at once, the design's inputs by nonblocking assignment.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit sample;
    sample = rst_n && reset_left == 0;
    cycle++;
    if (cycle > TIMEOUT_CYCLES) $fatal(1, "tb_capture_writer: timeout");
    if (!sample) answer_due = 1'b0;
    if (reset_left > 0) begin
      if (rst_n) begin
        abandon_all();
        total_resets++;
      end
      reset_left--;
      rst_n <= 1'b0;
      quiet_outputs();
    end else begin
      rst_n <= 1'b1;
      if (sample) begin
        if (entry_valid && entry_ready) begin
          void'(fifo_q.pop_front());
          presented = 1'b0;
        end
        monitor_alloc();
        monitor_epoch_end();
        memory_sample();
        monitor_complete();
        monitor_counters();
        scheduler_sample();
      end
      epoch_start <= arm_req;
      arm_req = 1'b0;
      entry_drive();
      memory_drive();
      scheduler_drive();
    end
    /* verilator lint_on BLKSEQ */
  end

  // Test sequence
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_now(int length);
    @(negedge clk);
    reset_left = length;
    @(negedge clk);
  endtask

  task automatic set_axi(int aw, int w, int bmin, int bmax, int err, bit wait_for_aw);
    aw_percent = aw;
    w_percent = w;
    b_min = bmin;
    b_max = bmax;
    error_percent = err;
    wait_aw = wait_for_aw;
  endtask

  function automatic bit all_done();
    if (gen_q.size() != 0 || fifo_q.size() != 0 || presented) return 1'b0;
    if (next_alloc != acqs.size() || exp_ends.size() != 0) return 1'b0;
    if (aw_q.size() != 0 || w_q.size() != 0 || b_q.size() != 0 || outstanding != '0) return 1'b0;
    foreach (acqs[i]) if (acqs[i].granted && !acqs[i].completed) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(string label);
    int n;
    n = 0;
    while (!all_done()) begin
      @(negedge clk);
      n++;
      if (n > QUIET_LIMIT) begin
        fail($sformatf(
             "%s: no quiet point after %0d cycles (stimulus %0d, allocated %0d of %0d)",
             label,
             n,
             gen_q.size() + fifo_q.size(),
             next_alloc,
             acqs.size()
             ));
        return;
      end
    end
    cycles(8);
    total_quiet++;
    if (got_captured != exp_captured || got_drop_ring != exp_drop_ring
        || got_drop_fifo != exp_drop_fifo || got_write_err != exp_write_err
        || got_irq_drop != exp_drop_ring + exp_drop_fifo) begin
      fail($sformatf(
           "%s: counters captured %0d/%0d ring %0d/%0d fifo %0d/%0d write %0d/%0d irq %0d",
           label,
           got_captured,
           exp_captured,
           got_drop_ring,
           exp_drop_ring,
           got_drop_fifo,
           exp_drop_fifo,
           got_write_err,
           exp_write_err,
           got_irq_drop
           ));
    end
    $display("tb_capture_writer: %s quiet at cycle %0d", label, cycle);
  endtask

  task automatic paced_run(string label);
    fifo_max  = 0;
    overflows = 0;
    wait_quiet(label);
    $display("tb_capture_writer: %s at one row per frame, deepest FIFO %0d of %0d, %0d overflows",
             label, fifo_max, FIFO_ROWS, overflows);
    if (overflows != 0) fail($sformatf("%s: the capture FIFO overflowed", label));
  endtask

  // A run at one row per frame that must hold the port's whole limit of bursts
  task automatic limit_run(string label);
    w_held_max = 0;
    w_limit_cycles = 0;
    w_limit_commits = 0;
    paced_run(label);
    $display(
        "tb_capture_writer: %s held up to %0d write bursts, %0d cycles at %0d, %0d commits at it",
        label, w_held_max, w_limit_cycles, WRITE_LIMIT, w_limit_commits);
    if (w_held_max < WRITE_LIMIT) begin
      fail($sformatf(
           "%s: at most %0d write bursts outstanding, the limit is %0d",
           label,
           w_held_max,
           WRITE_LIMIT
           ));
    end else if (w_limit_commits == 0) begin
      fail($sformatf(
           "%s: no burst of one acquisition committed as a response freed its limit", label));
    end
  endtask

  initial begin
    int seed;
    int ring_drops_before;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    reset_left = 6;
    arm_req = 1'b0;
    force_present = 1'b0;
    entry_valid = 1'b0;
    epoch_start = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    axi_b.resp = 2'b00;
    axi_b.id = '0;
    claim_valid = 1'b0;
    free_valid = 1'b0;
    claim_slot = '0;
    free_slot = '0;
    entry_drop = 1'b0;
    entry_lost = '0;
    entry_row = 1'b0;
    entry_first = 1'b0;
    entry_last = 1'b0;
    entry_index = '0;
    entry_data = '0;
    entry_epoch_end = 1'b0;
    entry_seq = '0;
    paced = 1'b0;
    gap_percent = 30;
    release_min = 1;
    release_max = 60;
    hold = 1'b0;
    aw_stall_left = 0;
    w_stall_left = 0;
    w_held_max = 0;
    w_limit_cycles = 0;
    w_limit_commits = 0;
    frame_phase = 0;
    fifo_max = 0;
    overflows = 0;
    next_key = 1;
    abandon_all();
    set_axi(80, 70, 4, 40, 0, 1'b0);
    $display("tb_capture_writer: %0d channels, %0d beats per row, seed %0d", NC, RB, seed);

    // ARM and a first row in the first cycle after reset
    arm();
    force_present = 1'b1;
    acquisition(KIND_NORMAL, rand_range(1, 9), 0);
    for (int i = 0; i < 12; i++) random_acquisition(40, 0, 0);
    end_epoch();
    wait_quiet("first epoch");

    // Plain traffic over several epochs, ARM pulses again while armed
    for (int i = 0; i < 4; i++) random_epoch(rand_range(0, 10), 70, 0, 0);
    wait_quiet("plain epochs");

    // Drop marks, lost starts and error responses
    set_axi(70, 70, 2, 80, 10, 1'b0);
    for (int i = 0; i < 8; i++) random_epoch(rand_range(1, 14), 30, 25, 15);
    wait_quiet("drops, lost starts and errors");

    // Long runs of lost starts, marks alone and epoch ends right behind marks
    set_axi(90, 90, 1, 20, 5, 1'b0);
    arm();
    repeat (3) begin
      repeat (rand_range(2, 9)) acquisition(KIND_LOST, 1, 0);
      acquisition(KIND_DROPPED, 9, rand_range(1, 8));
    end
    end_epoch();
    random_epoch(0, 1, 0, 0);
    arm();
    acquisition(KIND_DROPPED, 6, 5);
    end_epoch();
    wait_quiet("marks");

    // Ring full: no slot is freed, so whole acquisitions are dropped
    hold = 1'b1;
    ring_drops_before = total_ring_drops;
    set_axi(80, 80, 2, 30, 3, 1'b0);
    arm();
    repeat (SLOTS + 40) random_acquisition(3, 10, 10);
    end_epoch();
    wait_quiet("ring full");
    if (total_ring_drops == ring_drops_before) fail("ring full dropped nothing");
    hold = 1'b0;
    random_epoch(20, 12, 10, 5);
    wait_quiet("ring drained");

    // Slave that waits for AW before W, with stalls on both channels
    set_axi(50, 60, 1, 60, 5, 1'b1);
    arm();
    for (int i = 0; i < 10; i++) begin
      random_acquisition(40, 15, 5);
      if (chance(40)) aw_stall_left = rand_range(20, 200);
      if (chance(40)) w_stall_left = rand_range(20, 200);
    end
    end_epoch();
    wait_quiet("W waits for AW");

    // Throughput at one row per frame: full-length acquisitions with WREADY at 70% and
    // about 300 ns to the write response, then a 240-cycle W stall, which the capture
    // FIFO must absorb, then short acquisitions back to back
    set_axi(70, 70, 130, 160, 0, 1'b0);
    paced = 1'b1;
    arm();
    repeat (2) acquisition(KIND_NORMAL, 2560, 0);
    end_epoch();
    paced_run("steady");
    set_axi(70, 70, 100, 200, 0, 1'b0);
    arm();
    for (int i = 0; i < 4; i++) acquisition(KIND_NORMAL, rand_range(150, 400), 0);
    fork
      paced_run("240-cycle W stall");
      begin
        while (gen_q.size() > 500) @(negedge clk);
        w_stall_left = 240;
      end
    join
    end_epoch();
    wait_quiet("after the stall");
    set_axi(70, 70, 20, 60, 0, 1'b0);
    arm();
    repeat (150) random_acquisition(4, 0, 10);
    end_epoch();
    paced_run("short acquisitions");

    // Responses about 1 us after the last beat, with AW and W taken at once. One
    // acquisition then holds all 16 bursts the port allows, and every later commit
    // waits for a response and goes in the cycle after it.
    set_axi(100, 100, 495, 510, 0, 1'b0);
    arm();
    repeat (2) acquisition(KIND_NORMAL, rand_range(120, 200), 0);
    end_epoch();
    limit_run("slow responses");

    // The same limit from a 240-cycle W stall and responses after about 0.75 us, which
    // without the stall stay a few bursts below it. The rows the capture FIFO took in
    // during the stall are written back to back once W resumes.
    set_axi(100, 100, 350, 380, 0, 1'b0);
    arm();
    acquisition(KIND_NORMAL, rand_range(300, 400), 0);
    end_epoch();
    fork
      limit_run("W stall and shorter responses");
      begin
        while (gen_q.size() > 200) @(negedge clk);
        w_stall_left = 240;
      end
    join
    paced = 1'b0;

    // Core reset in mid-traffic with the memory reset alongside, then ARM and a row
    // in the first cycle after it
    for (int k = 0; k < 3; k++) begin
      set_axi(70, 70, 2, 100, 8, k == 1);
      arm();
      for (int i = 0; i < 30; i++) random_acquisition(30, 15, 10);
      end_epoch();
      cycles(rand_range(50, 1500));
      reset_now(rand_range(4, 10));
      arm();
      force_present = 1'b1;
      acquisition(KIND_NORMAL, rand_range(1, 12), 0);
      for (int i = 0; i < 6; i++) random_acquisition(20, 15, 10);
      end_epoch();
      random_epoch(rand_range(0, 6), 20, 10, 10);
      wait_quiet($sformatf("after reset %0d", k));
    end

    $display(
        "tb_capture_writer: %0d acquisitions: %0d ok, %0d dropped, %0d lost, %0d write errors, %0d ring drops",
        total_acqs, total_ok, total_dropped, total_lost, total_write_err, total_ring_drops);
    $display(
        "tb_capture_writer: %0d bursts (%0d short), %0d beats checked, %0d epoch ends, %0d resets, %0d quiet points",
        total_bursts, total_short_bursts, total_beats, total_epoch_ends, total_resets, total_quiet);
    if (total_ok == 0 || total_dropped == 0 || total_lost == 0 || total_write_err == 0
        || total_short_bursts == 0) begin
      fail("a completion kind was never exercised");
    end
    if (errors != 0) begin
      $display("tb_capture_writer: %0d errors", errors);
      $fatal(1, "tb_capture_writer: FAIL");
    end
    $display("tb_capture_writer: PASS");
    $finish;
  end

  // Stop at the first errors
  always @(negedge clk) begin
    if (errors >= 10) $fatal(1, "tb_capture_writer: FAIL");
  end

endmodule
