// Random drive of the acquisition ring proof harness

module tb_acq_ring_check;
  import cbf_pkg::*;

  localparam int SLOTS = 4;
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int CYCLES = 20000;
  localparam int EPOCHS = 3;

  // Owner codes of the harness shadow
  localparam logic [1:0] OWNER_CAPTURE = 2'd1;
  localparam logic [1:0] OWNER_READY = 2'd2;
  localparam logic [1:0] OWNER_SCHED = 2'd3;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  logic clk;
  logic rst_n;
  logic alloc_valid;
  epoch_t alloc_epoch;
  logic [SEQ_W-1:0] alloc_seq;
  logic complete_valid;
  index_t complete_slot;
  len_t complete_length;
  logic [1:0] complete_status;
  logic move_valid;
  logic [SEQ_W-1:0] move_seq;
  logic move_next_epoch;
  epoch_t move_epoch;
  logic look_valid;
  logic [SEQ_W-1:0] look_seq;
  logic claim_valid;
  index_t claim_slot;
  logic free_valid;
  index_t free_slot;
  logic discard_valid;
  epoch_t discard_epoch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cbf_acq_ring_check #(
      .SLOTS(SLOTS)
  ) u_check (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_epoch    (alloc_epoch),
      .i_alloc_seq      (alloc_seq),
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
      .i_claim_valid    (claim_valid),
      .i_claim_slot     (claim_slot),
      .i_free_valid     (free_valid),
      .i_free_slot      (free_slot),
      .i_discard_valid  (discard_valid),
      .i_discard_epoch  (discard_epoch)
  );

  // Owner changes, written across cycles: each new owner follows its own request
  for (genvar i = 0; i < SLOTS; i++) begin : g_owner_steps
    logic granted;
    logic completed;
    logic claimed;
    logic returned;
    logic discarded;
    epoch_t last_discard_epoch;
    always_ff @(posedge clk) last_discard_epoch <= discard_epoch;
    assign granted = u_check.alloc_grant && u_check.alloc_slot == index_t'(i);
    assign completed = complete_valid && complete_slot == index_t'(i);
    assign claimed = claim_valid && claim_slot == index_t'(i);
    assign returned = free_valid && free_slot == index_t'(i);
    // The grant and the discard ready come a cycle after the slot changed owner
    epoch_t epoch_before;
    always_ff @(posedge clk) epoch_before <= u_check.u_dut.epoch_r[i];
    assign discarded = u_check.discard_ready && epoch_before == last_discard_epoch;

    assert property (@(posedge clk) disable iff (!rst_n) granted |-> u_check.u_dut.capture_r[i]);
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_check.u_dut.capture_r[i] ##1 u_check.u_dut.capture_r[i] |-> granted);
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_check.u_dut.ready_r[i] ##1 u_check.u_dut.ready_r[i] |-> $past(
        completed
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_check.u_dut.sched_r[i] ##1 u_check.u_dut.sched_r[i] |-> $past(
        claimed
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      !u_check.u_dut.free_r[i] ##1 u_check.u_dut.free_r[i] |-> $past(
        returned
    ) || discarded);

    // A discard leaves no slot of its epoch in capture
    assert property (@(posedge clk) disable iff (!rst_n)
      u_check.discard_ready
      |-> !(u_check.u_dut.capture_r[i] && u_check.u_dut.epoch_r[i] == last_discard_epoch));

    // Nothing duplicated: a granted slot is not granted again before it is freed
    assert property (@(posedge clk) disable iff (!rst_n)
      granted |=> !granted until u_check.u_dut.free_r[i]);
  end

  // Event counts, so that a run that never reaches a state fails
  int unsigned grants;
  int unsigned drops;
  int unsigned completes;
  int unsigned claims;
  int unsigned frees;
  int unsigned discards;
  int unsigned discarded;
  int unsigned refusals;
  int unsigned resets;

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Mostly a slot the request is meant for, now and then any slot
  function automatic index_t pick_slot(logic [1:0] owner);
    index_t slot = index_t'($urandom_range(SLOTS - 1));
    if (chance(80)) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (u_check.owner_r[index_t'(slot+index_t'(k))] == owner) begin
          return index_t'(slot + index_t'(k));
        end
      end
    end
    return slot;
  endfunction

  epoch_t epoch;
  logic [SEQ_W-1:0] seq;

  initial begin
    rst_n = 1'b0;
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
    epoch = '0;
    seq = '0;
    grants = 0;
    drops = 0;
    completes = 0;
    claims = 0;
    frees = 0;
    discards = 0;
    discarded = 0;
    refusals = 0;
    resets = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = !(chance(1) && $urandom_range(9) == 0);
      if (!rst_n) resets++;

      // Capture side: starts of the current epoch, which moves on now and then
      if (chance(2)) begin
        epoch = epoch + 1'b1;
        seq   = '0;
      end
      alloc_valid = chance(30);
      alloc_epoch = epoch;
      alloc_seq   = seq;
      if (alloc_valid) seq = seq + 1'b1;
      complete_valid = chance(30);
      complete_slot = pick_slot(OWNER_CAPTURE);
      complete_length = len_t'($urandom);
      complete_status = 2'($urandom_range(2));

      // Scheduler side
      move_valid = chance(10);
      move_seq = SEQ_W'($urandom_range(7));
      move_next_epoch = chance(20);
      move_epoch = epoch - epoch_t'($urandom_range(1));
      look_valid = chance(30);
      look_seq = SEQ_W'($urandom_range(7));
      claim_valid = chance(30);
      claim_slot = pick_slot(OWNER_READY);
      free_valid = chance(25);
      free_slot = pick_slot(OWNER_SCHED);
      discard_valid = chance(10);
      discard_epoch = epoch - epoch_t'($urandom_range(EPOCHS - 1));
      #1;

      if (rst_n) begin
        if (u_check.alloc_grant) grants++;
        if (u_check.alloc_drop) drops++;
        if (u_check.u_dut.do_complete != '0) completes++;
        if (u_check.u_dut.do_claim != '0) claims++;
        if (u_check.u_dut.do_release != '0) frees++;
        if (u_check.u_dut.do_discard != '0) discards++;
        if (u_check.u_dut.do_discard != '0) discarded += $countones(u_check.u_dut.do_discard);
        if (u_check.u_dut.refused) refusals++;
      end
    end

    $display("grants %0d, drops %0d, completes %0d, claims %0d, frees %0d", grants, drops,
             completes, claims, frees);
    $display("discards %0d (%0d slots), refusals %0d, resets %0d", discards, discarded, refusals,
             resets);
    if (grants < 100 || drops == 0 || completes < 100 || claims < 100 || frees < 100
        || discards == 0 || discarded <= discards || refusals == 0 || resets == 0) begin
      $error("stimulus missed a state");
    end
    $finish;
  end

endmodule
