// Acquisition ring: owner, tags, length and status of every slot

// Every acquisition start moves the allocation pointer one slot on, whether or not
// the slot there was free, so within an epoch sequence number s always maps to slot
// (base + s) mod SLOTS and the scheduler finds it by arithmetic from its cursor. Each
// slot is owned by exactly one of free, capture, ready and scheduler, and a complete,
// claim or free of a slot in any other state is refused and flagged on o_refused. An
// epoch-end discard frees in one cycle every ready slot of its epoch, once no slot of
// that epoch is still being captured. The number of free slots is kept by a counter
// that moves with the grants, releases and discards, never by counting the flags. The
// allocation answer and the discard ready leave from registers, a cycle after the
// request was served.
module cbf_acq_ring
  import cbf_pkg::*;
#(
    parameter  int SLOTS   = NUM_SLOTS,
    localparam int INDEX_W = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Acquisition start, answered next cycle
    input  logic               i_alloc_valid,
    input  logic [EPOCH_W-1:0] i_alloc_epoch,
    input  logic [  SEQ_W-1:0] i_alloc_seq,
    output logic               o_alloc_grant,
    output logic               o_alloc_drop,
    output logic [INDEX_W-1:0] o_alloc_slot,
    // Capture complete, status 0 ok, 1 dropped, 2 write error
    input  logic               i_complete_valid,
    input  logic [INDEX_W-1:0] i_complete_slot,
    input  len_t               i_complete_length,
    input  logic [        1:0] i_complete_status,
    // Scheduler cursor
    input  logic               i_move_valid,
    input  logic [  SEQ_W-1:0] i_move_seq,
    input  logic               i_move_next_epoch,
    input  logic [EPOCH_W-1:0] i_move_epoch,
    // Lookup of a sequence number of the cursor's epoch, answered next cycle
    input  logic               i_look_valid,
    input  logic [  SEQ_W-1:0] i_look_seq,
    output logic               o_look_valid,
    output logic [INDEX_W-1:0] o_look_slot,
    output logic               o_look_seen,
    output logic               o_look_hit,
    output logic               o_look_ready,
    output len_t               o_look_length,
    output logic [        1:0] o_look_status,
    // Claim and free by the scheduler
    input  logic               i_claim_valid,
    input  logic [INDEX_W-1:0] i_claim_slot,
    input  logic               i_free_valid,
    input  logic [INDEX_W-1:0] i_free_slot,
    // Epoch-end discard, ready in the cycle after it was served
    input  logic               i_discard_valid,
    input  logic [EPOCH_W-1:0] i_discard_epoch,
    output logic               o_discard_ready,
    output logic               o_discard_done,
    output logic [COUNT_W-1:0] o_discard_count,
    // Status
    output logic [COUNT_W-1:0] o_free_count,
    output logic               o_refused
);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SLOTS-1:0] slot_mask_t;

  initial begin
    if (SLOTS < 2 || SLOTS != 2 ** INDEX_W || SEQ_W <= INDEX_W) begin
      $error("SLOTS must be a power of two, at least 2, and below 2 ** SEQ_W");
    end
  end

  // Owners, one bit per slot
  slot_mask_t free_r;
  slot_mask_t capture_r;
  slot_mask_t ready_r;
  slot_mask_t sched_r;
  slot_mask_t free_nxt;
  slot_mask_t capture_nxt;
  slot_mask_t ready_nxt;
  slot_mask_t sched_nxt;

  // Slot contents
  epoch_t [SLOTS-1:0] epoch_r;
  seq_t [SLOTS-1:0] seq_r;
  len_t [SLOTS-1:0] length_r;
  logic [SLOTS-1:0][1:0] status_r;

  index_t alloc_ptr_r;
  logic alloc_grant_r;
  logic alloc_drop_r;
  index_t alloc_slot_r;
  epoch_t cap_epoch_r;
  seq_t cap_next_r;
  index_t cursor_slot_r;
  epoch_t cursor_epoch_r;
  seq_t cursor_seq_r;
  logic look_valid_r;
  seq_t look_seq_r;
  count_t free_count_r;
  count_t free_count_nxt;
  logic discard_done_r;
  count_t discard_count_r;
  logic refused_r;

  // Requests decoded per slot
  slot_mask_t alloc_hit;
  slot_mask_t complete_hit;
  slot_mask_t claim_hit;
  slot_mask_t free_hit;
  slot_mask_t discard_epoch_hit;
  slot_mask_t do_complete;
  slot_mask_t do_claim;
  slot_mask_t do_release;
  slot_mask_t do_discard;
  logic alloc_take;
  logic discard_allowed;
  logic discard_take;
  count_t discard_count;
  logic refused;

  // Allocation in ring order
  assign alloc_take = i_alloc_valid && free_r[alloc_ptr_r];
  assign o_alloc_grant = alloc_grant_r;
  assign o_alloc_drop = alloc_drop_r;
  assign o_alloc_slot = alloc_slot_r;

  // A discard waits for the last capture of its epoch. The ready is the served flag, so
  // a request still held in that cycle is not served twice.
  assign discard_allowed = !(|(capture_r & discard_epoch_hit))
      && !(i_alloc_valid && i_alloc_epoch == i_discard_epoch);
  assign discard_take = i_discard_valid && !discard_done_r && discard_allowed;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      alloc_hit[i] = alloc_take && alloc_ptr_r == index_t'(i);
      complete_hit[i] = i_complete_valid && i_complete_slot == index_t'(i);
      claim_hit[i] = i_claim_valid && i_claim_slot == index_t'(i);
      free_hit[i] = i_free_valid && i_free_slot == index_t'(i);
      discard_epoch_hit[i] = epoch_r[i] == i_discard_epoch;
    end
  end

  // Owner transitions; a claim wins over a discard of the same slot
  assign do_complete = complete_hit & capture_r;
  assign do_claim = claim_hit & ready_r;
  assign do_release = free_hit & sched_r;
  assign do_discard = {SLOTS{discard_take}} & ready_r & discard_epoch_hit & ~do_claim;

  assign free_nxt = (free_r & ~alloc_hit) | do_release | do_discard;
  assign capture_nxt = (capture_r & ~do_complete) | alloc_hit;
  assign ready_nxt = (ready_r & ~do_claim & ~do_discard) | do_complete;
  assign sched_nxt = (sched_r & ~do_release) | do_claim;

  assign refused = (i_complete_valid && !capture_r[i_complete_slot])
      || (i_claim_valid && !ready_r[i_claim_slot])
      || (i_free_valid && !sched_r[i_free_slot]);

  always_comb begin
    discard_count = '0;
    for (int i = 0; i < SLOTS; i++) begin
      discard_count = discard_count + count_t'(do_discard[i]);
    end
  end

  // Free count; a grant, a release and a discard can meet in one cycle
  assign free_count_nxt = free_count_r - count_t'(alloc_take) + count_t'(|do_release)
      + discard_count;

  // Lookup from the cursor
  seq_t   look_offset;
  seq_t   cap_offset;
  epoch_t epoch_gap;
  index_t look_slot;
  assign look_offset = look_seq_r - cursor_seq_r;
  assign cap_offset = cap_next_r - cursor_seq_r;
  assign epoch_gap = cap_epoch_r - cursor_epoch_r;
  assign look_slot = cursor_slot_r + index_t'(look_offset);

  assign o_look_valid = look_valid_r;
  assign o_look_slot = look_slot;
  assign o_look_hit = !free_r[look_slot] && epoch_r[look_slot] == cursor_epoch_r
      && seq_r[look_slot] == look_seq_r;
  assign o_look_ready = o_look_hit && ready_r[look_slot];
  assign o_look_length = length_r[look_slot];
  assign o_look_status = status_r[look_slot];

  // Capture has seen the start when it has moved past it or on to a later epoch
  assign o_look_seen = epoch_gap == '0 ? look_offset < cap_offset : !epoch_gap[EPOCH_W-1];

  // Cursor
  index_t cursor_step;
  assign cursor_step = index_t'(i_move_seq - cursor_seq_r);

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      capture_r <= '0;
      ready_r <= '0;
      sched_r <= '0;
      alloc_ptr_r <= '0;
      alloc_grant_r <= 1'b0;
      alloc_drop_r <= 1'b0;
      alloc_slot_r <= '0;
      cap_epoch_r <= '0;
      cap_next_r <= '0;
      cursor_slot_r <= '0;
      cursor_epoch_r <= '0;
      cursor_seq_r <= '0;
      look_valid_r <= 1'b0;
      look_seq_r <= '0;
      free_count_r <= count_t'(SLOTS);
      discard_done_r <= 1'b0;
      discard_count_r <= '0;
      refused_r <= 1'b0;
    end else begin
      free_r <= free_nxt;
      capture_r <= capture_nxt;
      ready_r <= ready_nxt;
      sched_r <= sched_nxt;

      alloc_grant_r <= alloc_take;
      alloc_drop_r <= i_alloc_valid && !free_r[alloc_ptr_r];
      if (i_alloc_valid) begin
        alloc_slot_r <= alloc_ptr_r;
        alloc_ptr_r  <= alloc_ptr_r + 1'b1;
        cap_epoch_r  <= i_alloc_epoch;
        cap_next_r   <= i_alloc_seq + 1'b1;
      end

      if (i_move_valid) begin
        cursor_slot_r <= cursor_slot_r + cursor_step;
        if (i_move_next_epoch) begin
          cursor_epoch_r <= i_move_epoch;
          cursor_seq_r   <= '0;
        end else begin
          cursor_seq_r <= i_move_seq;
        end
      end

      look_valid_r <= i_look_valid;
      if (i_look_valid) begin
        look_seq_r <= i_look_seq;
      end

      free_count_r   <= free_count_nxt;
      discard_done_r <= discard_take;
      if (discard_take) begin
        discard_count_r <= discard_count;
      end
      refused_r <= refused;
    end
  end

  // Slot contents
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (alloc_hit[i]) begin
        epoch_r[i] <= i_alloc_epoch;
        seq_r[i]   <= i_alloc_seq;
      end
      if (do_complete[i]) begin
        length_r[i] <= i_complete_length;
        status_r[i] <= i_complete_status;
      end
    end
  end

  assign o_discard_ready = discard_done_r;
  assign o_discard_done = discard_done_r;
  assign o_discard_count = discard_count_r;
  assign o_free_count = free_count_r;
  assign o_refused = refused_r;

  // Assertions

  // Free slots counted
  a_free_count_flags :
  assert property (@(posedge i_clk) !i_rst_n || free_count_r == count_t'($countones(free_r)))
  else $error("free count differs from the free flags");

  a_free_count_range :
  assert property (@(posedge i_clk) !i_rst_n || free_count_r <= count_t'(SLOTS))
  else $error("free count above the slot count");

  // Only a release or a discard raises the count, only a grant lowers it
  a_free_count_up :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) || free_count_r <= $past(
      free_count_r
  ) || $past(
      i_free_valid || discard_take
  ))
  else $error("free count rose without a release or a discard");

  a_free_count_down :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) || free_count_r >= $past(
      free_count_r
  ) || $past(
      alloc_take
  ))
  else $error("free count fell without a grant");

  a_free_count_after_reset :
  assert property (@(posedge i_clk) !i_rst_n || $past(i_rst_n) || free_count_r == count_t'(SLOTS))
  else $error("free count not full after reset");

  // A granted slot is in capture when the grant is reported
  assert property (@(posedge i_clk) !i_rst_n || !o_alloc_grant || capture_r[o_alloc_slot]);

  // One answer per request, in the next cycle
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) || (o_alloc_grant || o_alloc_drop) == $past(
      i_alloc_valid
  ));
  assert property (@(posedge i_clk) !i_rst_n || !(o_alloc_grant && o_alloc_drop));

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot_checks
    // Exactly one owner; never both ready and free
    assert property (@(posedge i_clk) !i_rst_n || $countones(
        {free_r[i], capture_r[i], ready_r[i], sched_r[i]}
    ) == 1);
    assert property (@(posedge i_clk) !i_rst_n || !(ready_r[i] && free_r[i]));

    // A discard never leaves a slot of its epoch behind in capture
    assert property (@(posedge i_clk) !i_rst_n || !$past(
        i_rst_n
    ) || !$past(
        discard_take
    ) || !(capture_r[i] && epoch_r[i] == $past(
        i_discard_epoch
    )));

    // Each owner change comes from the owner's own request, so every allocated slot
    // is freed exactly once
    assert property (@(posedge i_clk) !i_rst_n || !$past(
        i_rst_n
    ) || !(capture_r[i] && !$past(
        capture_r[i]
    )) || $past(
        free_r[i] && alloc_take && alloc_ptr_r == index_t'(i)
    ));
    assert property (@(posedge i_clk) !i_rst_n || !$past(
        i_rst_n
    ) || !(ready_r[i] && !$past(
        ready_r[i]
    )) || $past(
        capture_r[i] && i_complete_valid && i_complete_slot == index_t'(i)
    ));
    assert property (@(posedge i_clk) !i_rst_n || !$past(
        i_rst_n
    ) || !(sched_r[i] && !$past(
        sched_r[i]
    )) || $past(
        ready_r[i] && i_claim_valid && i_claim_slot == index_t'(i)
    ));
    assert property (@(posedge i_clk) !i_rst_n || !$past(
        i_rst_n
    ) || !(free_r[i] && !$past(
        free_r[i]
    )) || $past(
        sched_r[i] && i_free_valid && i_free_slot == index_t'(i)
    ) || $past(
        ready_r[i] && discard_take && epoch_r[i] == i_discard_epoch
    ));
  end

endmodule
