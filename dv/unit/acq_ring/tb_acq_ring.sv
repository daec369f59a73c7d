// Acquisition ring test: random capture and scheduler against a reference ring

module tb_acq_ring;
  import cbf_pkg::*;

  localparam int SLOTS = NUM_SLOTS;
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int MAX_EPOCHS = 256;
  localparam int STALL_LIMIT = 20000;

  typedef longint unsigned u64_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum int {
    OWNER_FREE,
    OWNER_CAPTURE,
    OWNER_READY,
    OWNER_SCHED
  } owner_e;

  logic clk;
  logic rst_n;
  logic alloc_valid;
  logic [EPOCH_W-1:0] alloc_epoch;
  logic [SEQ_W-1:0] alloc_seq;
  logic alloc_grant;
  logic alloc_drop;
  index_t alloc_slot;
  logic complete_valid;
  index_t complete_slot;
  len_t complete_length;
  logic [1:0] complete_status;
  logic move_valid;
  logic [SEQ_W-1:0] move_seq;
  logic move_next_epoch;
  logic [EPOCH_W-1:0] move_epoch;
  logic look_valid;
  logic [SEQ_W-1:0] look_seq;
  logic look_out_valid;
  index_t look_slot;
  logic look_seen;
  logic look_hit;
  logic look_ready;
  len_t look_length;
  logic [1:0] look_status;
  logic claim_valid;
  index_t claim_slot;
  logic free_valid;
  index_t free_slot;
  logic discard_valid;
  logic [EPOCH_W-1:0] discard_epoch;
  logic discard_ready;
  logic discard_done;
  count_t discard_count;
  count_t free_count;
  logic refused;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cbf_acq_ring #(
      .SLOTS(SLOTS)
  ) u_dut (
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
      .i_look_valid     (look_valid),
      .i_look_seq       (look_seq),
      .o_look_valid     (look_out_valid),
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

  // Reference ring: slots hold absolute start numbers, counted over all epochs
  owner_e ref_owner[SLOTS];
  int ref_start[SLOTS];
  int ref_epoch[SLOTS];
  int ref_length[SLOTS];
  int ref_status[SLOTS];
  int ref_pointer;
  bit exp_refused;
  bit exp_discard_done;
  bit exp_grant;
  bit exp_drop;
  int exp_slot;
  int take_slot = -1;
  int exp_discard_count;

  // Epochs as capture runs them
  int epoch_base[MAX_EPOCHS];  // absolute number of the epoch's first start
  int epoch_total[MAX_EPOCHS];  // starts of the epoch, once it has ended
  bit epoch_ended[MAX_EPOCHS];
  int starts_sent;  // starts given to the ring so far

  // Capture agent
  typedef struct {
    int slot;
    longint due;
  } filling_t;

  filling_t filling[$];
  int cap_epoch;
  int cap_seq;
  int cap_planned;
  longint cap_gap_until;

  // Scheduler agent
  typedef enum int {
    SCHED_START,
    SCHED_LOOK,
    SCHED_RESULT,
    SCHED_WAIT,
    SCHED_RUN,
    SCHED_FREE,
    SCHED_MOVE,
    SCHED_DISCARD,
    SCHED_DISCARD_DONE
  } sched_state_e;

  sched_state_e sched_state;
  int sched_epoch;
  int sched_seq;
  int ens_angles;
  int ens_angle;
  bit ens_epoch_end;
  int ens_claimed[$];
  longint sched_until;
  bit sched_stalled;

  // Knobs of a phase
  int p_start;
  int p_bad;
  int p_skip;
  int epoch_min;
  int epoch_span;
  int fill_time;
  int run_time;

  // Statistics
  longint now;
  longint last_progress;
  int errors;
  int captured;
  int dropped_ring;
  int ensembles;
  int angles_claimed;
  int angles_dropped;
  int epoch_ends;
  int discards;
  int discarded;
  int skipped;
  int discard_waits;
  int refusals;
  int out_of_order_frees;
  int lookups_unseen;
  int lookups_filling;
  int take_and_free;
  int take_and_discard;
  int ring_empty_cycles;

  task automatic fail(input string message);
    errors++;
    $display("ERROR t=%0d: %s", now, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int ref_free_count();
    int count = 0;
    for (int i = 0; i < SLOTS; i++) if (ref_owner[i] == OWNER_FREE) count++;
    return count;
  endfunction

  function automatic bit discard_allowed(input int epoch, input bit alloc, input int alloc_ep);
    for (int i = 0; i < SLOTS; i++) begin
      if (ref_owner[i] == OWNER_CAPTURE && ref_epoch[i] % MAX_EPOCHS == epoch % MAX_EPOCHS) begin
        return 1'b0;
      end
    end
    return !(alloc && alloc_ep % MAX_EPOCHS == epoch % MAX_EPOCHS);
  endfunction

  // Owner state of the ring against the reference, every cycle
  task automatic check_owners();
    for (int i = 0; i < SLOTS; i++) begin
      owner_e seen = u_dut.free_r[i] ? OWNER_FREE : u_dut.capture_r[i] ? OWNER_CAPTURE :
          u_dut.ready_r[i] ? OWNER_READY : OWNER_SCHED;
      if (seen != ref_owner[i]) begin
        fail($sformatf("slot %0d owned by %s, expected %s", i, seen.name(), ref_owner[i].name()));
      end
    end
    if (int'(free_count) != ref_free_count()) fail("free count differs");
  endtask

  // Lookup result against the reference
  task automatic check_lookup(input int seq);
    int start = epoch_base[sched_epoch] + seq;
    int slot = start % SLOTS;
    bit hit = ref_owner[slot] != OWNER_FREE && ref_start[slot] == start;
    bit seen = start < starts_sent;
    if (look_out_valid !== 1'b1) fail("lookup answer missing");
    if (int'(look_slot) != slot) fail($sformatf("sequence %0d looked up in slot %0d", seq, slot));
    if (look_hit !== hit) fail($sformatf("sequence %0d hit %0b, expected %0b", seq, look_hit, hit));
    if (look_ready !== (hit && ref_owner[slot] == OWNER_READY)) fail("lookup ready differs");
    if (look_seen !== seen) begin
      fail($sformatf("sequence %0d seen %0b, expected %0b", seq, look_seen, seen));
    end
    if (hit && ref_owner[slot] == OWNER_READY
        && (int'(look_length) != ref_length[slot] || int'(look_status) != ref_status[slot])) begin
      fail("lookup length or status differs");
    end
  endtask

  // Capture: starts of the current epoch, then completions in order
  task automatic drive_capture();
    if (cap_seq < cap_planned && now >= cap_gap_until && chance(p_start)) begin
      alloc_valid = 1'b1;
      alloc_epoch = EPOCH_W'(cap_epoch);
      alloc_seq   = SEQ_W'(cap_seq);
    end else if (cap_seq == cap_planned && !epoch_ended[cap_epoch] && now >= cap_gap_until) begin
      epoch_total[cap_epoch]  = cap_planned;
      epoch_ended[cap_epoch]  = 1'b1;
      epoch_base[cap_epoch+1] = epoch_base[cap_epoch] + cap_planned;
      if (p_start > 0) begin
        cap_epoch++;
        cap_seq = 0;
        cap_planned = epoch_min + rand_below(epoch_span);
        cap_gap_until = now + longint'(rand_below(200));
      end
    end

    if (filling.size() > 0 && filling[0].due <= now) begin
      int roll = rand_below(10);
      complete_valid  = 1'b1;
      complete_slot   = index_t'(filling[0].slot);
      complete_length = len_t'(1 + rand_below(MAX_SAMPLES));
      complete_status = roll < 8 ? 2'd0 : roll == 8 ? 2'd1 : 2'd2;
    end
  endtask

  // Scheduler: ensembles in sequence order, epoch ends and discards
  task automatic drive_scheduler();
    case (sched_state)
      SCHED_START: begin
        if (!sched_stalled) begin
          if (epoch_ended[sched_epoch] && sched_seq >= epoch_total[sched_epoch]) begin
            sched_state = SCHED_MOVE;
          end else if (epoch_ended[sched_epoch] && chance(p_skip)) begin
            // No descriptor is left for the rest of the epoch: skip it and discard
            skipped += epoch_total[sched_epoch] - sched_seq;
            sched_seq   = epoch_total[sched_epoch];
            sched_state = SCHED_MOVE;
          end else begin
            ens_angles = 1 + rand_below(8);
            ens_angle = 0;
            ens_epoch_end = 1'b0;
            ens_claimed.delete();
            sched_state = SCHED_LOOK;
          end
        end
      end
      SCHED_LOOK: begin
        if (epoch_ended[sched_epoch] && sched_seq + ens_angle >= epoch_total[sched_epoch]) begin
          ens_epoch_end = 1'b1;
          epoch_ends++;
          sched_until = now + longint'(rand_below(run_time));
          sched_state = SCHED_RUN;
        end else if (ens_angle == ens_angles) begin
          sched_until = now + longint'(rand_below(run_time));
          sched_state = SCHED_RUN;
        end else begin
          look_valid = 1'b1;
          look_seq = SEQ_W'(sched_seq + ens_angle);
          sched_state = SCHED_RESULT;
        end
      end
      SCHED_RESULT: begin
        check_lookup(sched_seq + ens_angle);
        if (look_hit && look_ready) begin
          claim_valid = 1'b1;
          claim_slot  = look_slot;
          ens_claimed.push_back(int'(look_slot));
          angles_claimed++;
          ens_angle++;
          sched_state = SCHED_LOOK;
        end else if (look_hit) begin
          lookups_filling++;
          sched_until = now + longint'(rand_below(20));
          sched_state = SCHED_WAIT;
        end else if (look_seen) begin
          angles_dropped++;
          ens_angle++;
          sched_state = SCHED_LOOK;
        end else begin
          lookups_unseen++;
          sched_until = now + longint'(rand_below(20));
          sched_state = SCHED_WAIT;
        end
      end
      SCHED_WAIT: begin
        if (now >= sched_until) sched_state = SCHED_LOOK;
      end
      SCHED_RUN: begin
        if (now >= sched_until && !sched_stalled) begin
          ens_claimed.shuffle();
          sched_state = SCHED_FREE;
        end
      end
      SCHED_FREE: begin
        if (ens_claimed.size() == 0) begin
          ensembles++;
          sched_state = SCHED_MOVE;
        end else begin
          int slot = ens_claimed.pop_front();
          free_valid = 1'b1;
          free_slot  = index_t'(slot);
          foreach (ens_claimed[i]) begin
            if (ens_claimed[i] < slot) begin
              out_of_order_frees++;
              break;
            end
          end
        end
      end
      SCHED_MOVE: begin
        move_valid = 1'b1;
        if (ens_epoch_end
            || (epoch_ended[sched_epoch] && sched_seq >= epoch_total[sched_epoch])) begin
          move_seq = SEQ_W'(epoch_total[sched_epoch]);
          move_next_epoch = 1'b1;
          move_epoch = EPOCH_W'(sched_epoch + 1);
          discard_epoch = EPOCH_W'(sched_epoch);
          sched_epoch++;
          sched_seq   = 0;
          sched_state = SCHED_DISCARD;
        end else begin
          move_seq = SEQ_W'(sched_seq + ens_angles);
          move_next_epoch = 1'b0;
          sched_seq += ens_angles;
          sched_state = SCHED_START;
        end
        ens_epoch_end = 1'b0;
      end
      SCHED_DISCARD: begin
        discard_valid = 1'b1;
      end
      // The request is held in the cycle of its ready, as the scheduler does
      SCHED_DISCARD_DONE: begin
        discard_valid = 1'b1;
        sched_state = SCHED_START;
      end
      default: sched_state = SCHED_START;
    endcase
  endtask

  // Requests on idle ports to slots that the requester does not own
  task automatic drive_refused();
    int slot = rand_below(SLOTS);
    int kind = rand_below(3);
    case (kind)
      0: begin
        if (!complete_valid && ref_owner[slot] != OWNER_CAPTURE) begin
          complete_valid  = 1'b1;
          complete_slot   = index_t'(slot);
          complete_length = '0;
          complete_status = 2'd0;
        end
      end
      1: begin
        if (!claim_valid && ref_owner[slot] != OWNER_READY) begin
          claim_valid = 1'b1;
          claim_slot  = index_t'(slot);
        end
      end
      default: begin
        if (!free_valid && ref_owner[slot] != OWNER_SCHED) begin
          free_valid = 1'b1;
          free_slot  = index_t'(slot);
        end
      end
    endcase
  endtask

  // One cycle: drive after the falling edge, commit at the rising edge
  task automatic cycle();
    bit grant;
    bit discard_take;
    bit progress;
    bit refuse;
    int victims;
    owner_e next_owner[SLOTS];

    @(negedge clk);
    now++;
    check_owners();
    if (refused !== exp_refused) fail("refusal flag differs");
    if (discard_done !== exp_discard_done) fail("discard done differs");
    if (exp_discard_done && int'(discard_count) != exp_discard_count) begin
      fail($sformatf("discarded %0d slots, expected %0d", discard_count, exp_discard_count));
    end
    if (sched_state == SCHED_DISCARD_DONE && !discard_done) fail("discard not reported");
    if (discard_ready !== exp_discard_done) fail("discard ready differs");
    if (alloc_grant !== exp_grant || alloc_drop !== exp_drop) fail("allocation answer differs");
    if ((exp_grant || exp_drop) && int'(alloc_slot) != exp_slot) fail("allocation slot differs");

    quiet_inputs();

    drive_capture();
    drive_scheduler();
    if (chance(p_bad)) drive_refused();
    #1;

    // Allocation and discard against the reference, answered next cycle
    grant = alloc_valid && ref_owner[ref_pointer] == OWNER_FREE;
    exp_grant = grant;
    exp_drop = alloc_valid && !grant;
    exp_slot = ref_pointer;
    discard_take = 1'b0;
    if (discard_valid && !exp_discard_done) begin
      bit allowed = discard_allowed(sched_epoch - 1, alloc_valid, cap_epoch);
      if (!allowed) discard_waits++;
      discard_take = allowed;
      if (discard_take) sched_state = SCHED_DISCARD_DONE;
    end

    // Reference update from the state at the start of the cycle
    for (int i = 0; i < SLOTS; i++) next_owner[i] = ref_owner[i];
    refuse   = 1'b0;
    progress = 1'b0;
    if (alloc_valid) begin
      if (grant) begin
        filling_t fill;
        next_owner[ref_pointer] = OWNER_CAPTURE;
        ref_start[ref_pointer] = starts_sent;
        ref_epoch[ref_pointer] = cap_epoch;
        fill.slot = ref_pointer;
        fill.due = now + 1 + longint'(rand_below(fill_time));
        if (filling.size() > 0 && filling[$].due > fill.due) fill.due = filling[$].due;
        filling.push_back(fill);
        captured++;
      end else begin
        dropped_ring++;
      end
      ref_pointer = (ref_pointer + 1) % SLOTS;
      starts_sent++;
      cap_seq++;
      progress = 1'b1;
    end
    if (complete_valid) begin
      int slot = int'(complete_slot);
      if (ref_owner[slot] == OWNER_CAPTURE) begin
        next_owner[slot] = OWNER_READY;
        ref_length[slot] = int'(complete_length);
        ref_status[slot] = int'(complete_status);
        if (filling.size() == 0 || filling[0].slot != slot) fail("completion out of order");
        else void'(filling.pop_front());
        progress = 1'b1;
      end else begin
        refuse = 1'b1;
      end
    end
    if (free_valid) begin
      int slot = int'(free_slot);
      if (ref_owner[slot] == OWNER_SCHED) begin
        next_owner[slot] = OWNER_FREE;
        if (grant) take_and_free++;
      end else begin
        refuse = 1'b1;
      end
    end
    victims = 0;
    if (discard_take) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (ref_owner[i] == OWNER_READY && ref_epoch[i] % MAX_EPOCHS == (sched_epoch - 1) % MAX_EPOCHS
            && !(claim_valid && int'(claim_slot) == i)) begin
          next_owner[i] = OWNER_FREE;
          victims++;
        end
      end
      discards++;
      discarded += victims;
      if (grant && victims > 0) take_and_discard++;
      progress = 1'b1;
    end
    if (claim_valid) begin
      int slot = int'(claim_slot);
      if (ref_owner[slot] == OWNER_READY) next_owner[slot] = OWNER_SCHED;
      else refuse = 1'b1;
    end
    if (refuse) refusals++;
    if (ref_free_count() == 0) ring_empty_cycles++;
    if (free_valid || move_valid || claim_valid) progress = 1'b1;
    for (int i = 0; i < SLOTS; i++) ref_owner[i] = next_owner[i];
    exp_refused = refuse;
    exp_discard_done = discard_take;
    if (discard_take) exp_discard_count = victims;

    if (progress || sched_stalled || now < cap_gap_until) last_progress = now;
    if (now - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "no progress for %0d cycles (scheduler state %s)", STALL_LIMIT, sched_state.name());
    end
  endtask

  task automatic run_cycles(input int count);
    repeat (count) cycle();
  endtask

  // Capture stops, and the scheduler takes or discards everything left
  task automatic drain();
    int saved = p_start;
    p_start = 0;
    cap_planned = cap_seq;
    cap_gap_until = now;
    while (!(epoch_ended[cap_epoch] && sched_epoch == cap_epoch + 1 && sched_state == SCHED_START
             && filling.size() == 0)) begin
      cycle();
    end
    run_cycles(4);
    if (ref_free_count() != SLOTS || int'(free_count) != SLOTS) begin
      fail($sformatf("%0d slots free after the drain, expected every slot", free_count));
    end
    // The next epoch starts where the last one ended
    p_start = saved;
    cap_epoch++;
    cap_seq = 0;
    cap_planned = epoch_min + rand_below(epoch_span);
  endtask

  // Every input idle; directed steps then set what they drive
  task automatic quiet_inputs();
    alloc_valid = 1'b0;
    complete_valid = 1'b0;
    move_valid = 1'b0;
    look_valid = 1'b0;
    claim_valid = 1'b0;
    free_valid = 1'b0;
    discard_valid = 1'b0;
  endtask

  task automatic step_expect(input int want, input string what);
    @(negedge clk);
    now++;
    if (int'(free_count) != want) begin
      fail($sformatf("%s: %0d slots free, expected %0d", what, free_count, want));
    end
    if ($countones(u_dut.free_r) != want) fail($sformatf("%s: free flags differ", what));
    expect_grant();
    quiet_inputs();
  endtask

  // The grant is checked by the next step
  task automatic take(input int epoch, input int seq, input int slot);
    alloc_valid = 1'b1;
    alloc_epoch = EPOCH_W'(epoch);
    alloc_seq   = SEQ_W'(seq);
    take_slot   = slot;
  endtask

  task automatic expect_grant();
    if (take_slot >= 0 && (alloc_grant !== 1'b1 || int'(alloc_slot) != take_slot)) begin
      fail($sformatf("start not granted slot %0d", take_slot));
    end
    take_slot = -1;
  endtask

  task automatic complete(input int slot);
    complete_valid  = 1'b1;
    complete_slot   = index_t'(slot);
    complete_length = len_t'(16);
    complete_status = 2'd0;
  endtask

  // A core reset with slots in use frees them all at once, and the count then
  // follows takes, frees and a discard, alone and together, cycle by cycle
  task automatic reset_with_slots_in_use();
    int in_use;
    run_cycles(3000);
    sched_stalled = 1'b1;
    run_cycles(300);
    in_use = SLOTS - int'(free_count);
    if (in_use == 0) fail("no slot in use before the core reset");
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (int'(free_count) != SLOTS) fail("free count not full in reset");
    rst_n = 1'b1;
    step_expect(SLOTS, "first cycle after the reset");
    step_expect(SLOTS, "idle after the reset");

    take(0, 0, 0);
    step_expect(SLOTS - 1, "one take");
    take(0, 1, 1);
    complete(0);
    step_expect(SLOTS - 2, "a take and a completion");
    claim_valid = 1'b1;
    claim_slot  = index_t'(0);
    complete(1);
    step_expect(SLOTS - 2, "a claim and a completion");
    take(0, 2, 2);
    free_valid = 1'b1;
    free_slot  = index_t'(0);
    step_expect(SLOTS - 2, "a take and a free in one cycle");
    complete(2);
    step_expect(SLOTS - 2, "a completion");
    take(1, 0, 3);
    discard_valid = 1'b1;
    discard_epoch = EPOCH_W'(0);
    #1;
    if (discard_ready !== 1'b0) fail("discard of epoch 0 ready before it was served");
    step_expect(SLOTS - 1, "a take and a discard of two slots in one cycle");
    if (discard_ready !== 1'b1 || discard_done !== 1'b1 || int'(discard_count) != 2)
      fail("discard of two slots not reported");
    discard_valid = 1'b1;
    discard_epoch = EPOCH_W'(0);
    complete(3);
    step_expect(SLOTS - 1, "a completion");
    if (discard_ready !== 1'b0 || discard_done !== 1'b0) fail("held discard served twice");
    claim_valid = 1'b1;
    claim_slot  = index_t'(3);
    step_expect(SLOTS - 1, "a claim");
    free_valid = 1'b1;
    free_slot  = index_t'(3);
    step_expect(SLOTS, "the last free");
    $display("core reset with %0d slots in use, then directed takes, frees and a discard", in_use);
  endtask

  int seed;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'hc2b2_ae3d_27d4_eb4f ^ u64_t'(seed);
    for (int i = 0; i < 8; i++) void'(next_rand());

    for (int i = 0; i < SLOTS; i++) begin
      ref_owner[i] = OWNER_FREE;
      ref_start[i] = -1;
      ref_epoch[i] = -1;
    end
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      epoch_base[e]  = 0;
      epoch_total[e] = 0;
      epoch_ended[e] = 1'b0;
    end
    ref_pointer = 0;
    exp_refused = 1'b0;
    exp_discard_done = 1'b0;
    exp_grant = 1'b0;
    exp_drop = 1'b0;
    exp_discard_count = 0;
    starts_sent = 0;
    now = 0;
    last_progress = 0;
    errors = 0;
    sched_state = SCHED_START;
    sched_epoch = 0;
    sched_seq = 0;
    sched_stalled = 1'b0;
    skipped = 0;
    discard_waits = 0;
    captured = 0;
    dropped_ring = 0;
    ensembles = 0;
    angles_claimed = 0;
    angles_dropped = 0;
    epoch_ends = 0;
    discards = 0;
    discarded = 0;
    refusals = 0;
    out_of_order_frees = 0;
    lookups_unseen = 0;
    lookups_filling = 0;
    take_and_free = 0;
    take_and_discard = 0;
    ring_empty_cycles = 0;
    ens_angles = 0;
    ens_angle = 0;
    ens_epoch_end = 1'b0;
    sched_until = 0;

    alloc_valid = 1'b0;
    alloc_epoch = '0;
    alloc_seq = '0;
    complete_valid = 1'b0;
    complete_slot = '0;
    complete_length = '0;
    complete_status = '0;
    move_valid = 1'b0;
    move_seq = '0;
    move_next_epoch = 1'b0;
    move_epoch = '0;
    look_valid = 1'b0;
    look_seq = '0;
    claim_valid = 1'b0;
    claim_slot = '0;
    free_valid = 1'b0;
    free_slot = '0;
    discard_valid = 1'b0;
    discard_epoch = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Steady capture with a prompt scheduler
    p_start = 2;
    p_bad = 0;
    p_skip = 0;
    epoch_min = 100;
    epoch_span = 400;
    fill_time = 60;
    run_time = 200;
    cap_epoch = 0;
    cap_seq = 0;
    cap_planned = 300;
    cap_gap_until = 0;
    run_cycles(20000);
    drain();
    $display("steady: %0d captured, %0d dropped, %0d ensembles", captured, dropped_ring, ensembles);

    // The scheduler stalls, so the ring fills and whole acquisitions are dropped
    p_start = 20;
    sched_stalled = 1'b1;
    run_cycles(1500);
    if (dropped_ring == 0) fail("a full ring dropped nothing");
    sched_stalled = 1'b0;
    run_cycles(8000);
    drain();
    $display("full ring: %0d captured, %0d dropped", captured, dropped_ring);

    // Short epochs: ensembles cut by an epoch end, empty epochs, discards
    p_start = 10;
    p_skip = 20;
    epoch_min = 0;
    epoch_span = 24;
    run_time = 40;
    run_cycles(30000);
    drain();
    $display("short epochs: %0d epoch ends, %0d starts left to the discard, %0d discards",
             epoch_ends, skipped, discards);
    $display("%0d slots discarded, %0d discard waits for a capture", discarded, discard_waits);

    // Refused requests mixed into normal traffic
    p_bad = 30;
    epoch_min = 20;
    epoch_span = 200;
    run_cycles(15000);
    drain();

    $display(
        "%0d captured, %0d dropped at a full ring, %0d ensembles, %0d angles claimed, %0d dropped",
        captured, dropped_ring, ensembles, angles_claimed, angles_dropped);
    $display(
        "%0d lookups before the start, %0d while filling, %0d refusals, %0d frees out of order",
        lookups_unseen, lookups_filling, refusals, out_of_order_frees);
    $display(
        "%0d cycles with a take and a free, %0d with a take and a discard, %0d with no slot free",
        take_and_free, take_and_discard, ring_empty_cycles);
    if (angles_dropped == 0 || epoch_ends == 0 || discarded == 0 || discard_waits == 0 || refusals == 0
        || out_of_order_frees == 0 || lookups_unseen == 0 || lookups_filling == 0
        || take_and_free == 0 || ring_empty_cycles == 0) begin
      fail("a case was not exercised");
    end

    // Traffic again, then a core reset in the middle of it
    p_bad = 0;
    reset_with_slots_in_use();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
