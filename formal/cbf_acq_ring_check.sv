// Proof harness for the acquisition ring: a shadow owner per slot

module cbf_acq_ring_check
  import cbf_pkg::*;
#(
    parameter  int SLOTS   = 4,
    localparam int INDEX_W = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_alloc_valid,
    input logic [EPOCH_W-1:0] i_alloc_epoch,
    input logic [  SEQ_W-1:0] i_alloc_seq,
    input logic               i_complete_valid,
    input logic [INDEX_W-1:0] i_complete_slot,
    input len_t               i_complete_length,
    input logic [        1:0] i_complete_status,
    input logic               i_move_valid,
    input logic [  SEQ_W-1:0] i_move_seq,
    input logic               i_move_next_epoch,
    input logic [EPOCH_W-1:0] i_move_epoch,
    input logic               i_look_valid,
    input logic [  SEQ_W-1:0] i_look_seq,
    input logic               i_claim_valid,
    input logic [INDEX_W-1:0] i_claim_slot,
    input logic               i_free_valid,
    input logic [INDEX_W-1:0] i_free_slot,
    input logic               i_discard_valid,
    input logic [EPOCH_W-1:0] i_discard_epoch
);

  typedef enum logic [1:0] {
    OWNER_FREE,
    OWNER_CAPTURE,
    OWNER_READY,
    OWNER_SCHED
  } owner_e;

  logic alloc_grant;
  logic alloc_drop;
  logic [INDEX_W-1:0] alloc_slot;
  logic look_valid;
  logic [INDEX_W-1:0] look_slot;
  logic look_seen;
  logic look_hit;
  logic look_ready;
  len_t look_length;
  logic [1:0] look_status;
  logic discard_ready;
  logic discard_done;
  logic [COUNT_W-1:0] discard_count;
  logic [COUNT_W-1:0] free_count;
  logic refused;

  cbf_acq_ring #(
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_epoch    (i_alloc_epoch),
      .i_alloc_seq      (i_alloc_seq),
      .o_alloc_grant    (alloc_grant),
      .o_alloc_drop     (alloc_drop),
      .o_alloc_slot     (alloc_slot),
      .i_complete_valid (i_complete_valid),
      .i_complete_slot  (i_complete_slot),
      .i_complete_length(i_complete_length),
      .i_complete_status(i_complete_status),
      .i_move_valid     (i_move_valid),
      .i_move_seq       (i_move_seq),
      .i_move_next_epoch(i_move_next_epoch),
      .i_move_epoch     (i_move_epoch),
      .i_look_valid     (i_look_valid),
      .i_look_seq       (i_look_seq),
      .o_look_valid     (look_valid),
      .o_look_slot      (look_slot),
      .o_look_seen      (look_seen),
      .o_look_hit       (look_hit),
      .o_look_ready     (look_ready),
      .o_look_length    (look_length),
      .o_look_status    (look_status),
      .i_claim_valid    (i_claim_valid),
      .i_claim_slot     (i_claim_slot),
      .i_free_valid     (i_free_valid),
      .i_free_slot      (i_free_slot),
      .i_discard_valid  (i_discard_valid),
      .i_discard_epoch  (i_discard_epoch),
      .o_discard_ready  (discard_ready),
      .o_discard_done   (discard_done),
      .o_discard_count  (discard_count),
      .o_free_count     (free_count),
      .o_refused        (refused)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Shadow ring, one request at a time against the state at the start of the cycle
  owner_e [SLOTS-1:0] owner_r;
  logic [SLOTS-1:0][EPOCH_W-1:0] epoch_r;
  logic [INDEX_W-1:0] pointer_r;
  logic refused_r;
  logic [COUNT_W-1:0] discarded_r;
  logic discard_seen_r;
  logic grant_r;
  logic drop_r;
  logic [INDEX_W-1:0] answer_slot_r;

  logic capture_in_epoch;
  logic discard_allowed;
  always_comb begin
    capture_in_epoch = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (owner_r[i] == OWNER_CAPTURE && epoch_r[i] == i_discard_epoch) begin
        capture_in_epoch = 1'b1;
      end
    end
    // A request still held in the cycle it is answered is not served again
    discard_allowed = !capture_in_epoch && !(i_alloc_valid && i_alloc_epoch == i_discard_epoch)
        && !discard_seen_r;
  end

  logic [COUNT_W-1:0] discard_victims;
  always_comb begin
    discard_victims = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (owner_r[i] == OWNER_READY && epoch_r[i] == i_discard_epoch
          && !(i_claim_valid && i_claim_slot == INDEX_W'(i))) begin
        discard_victims = discard_victims + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SLOTS; i++) owner_r[i] <= OWNER_FREE;
      pointer_r <= '0;
      refused_r <= 1'b0;
      discard_seen_r <= 1'b0;
      discarded_r <= '0;
      grant_r <= 1'b0;
      drop_r <= 1'b0;
      answer_slot_r <= '0;
    end else begin
      refused_r <= 1'b0;
      discard_seen_r <= i_discard_valid && discard_allowed;
      grant_r <= i_alloc_valid && owner_r[pointer_r] == OWNER_FREE;
      drop_r <= i_alloc_valid && owner_r[pointer_r] != OWNER_FREE;
      if (i_alloc_valid) begin
        answer_slot_r <= pointer_r;
        pointer_r <= pointer_r + 1'b1;
        if (owner_r[pointer_r] == OWNER_FREE) begin
          owner_r[pointer_r] <= OWNER_CAPTURE;
          epoch_r[pointer_r] <= i_alloc_epoch;
        end
      end
      if (i_complete_valid) begin
        if (owner_r[i_complete_slot] == OWNER_CAPTURE) owner_r[i_complete_slot] <= OWNER_READY;
        else refused_r <= 1'b1;
      end
      if (i_free_valid) begin
        if (owner_r[i_free_slot] == OWNER_SCHED) owner_r[i_free_slot] <= OWNER_FREE;
        else refused_r <= 1'b1;
      end
      if (i_discard_valid && discard_allowed) begin
        discarded_r <= discard_victims;
        for (int i = 0; i < SLOTS; i++) begin
          if (owner_r[i] == OWNER_READY && epoch_r[i] == i_discard_epoch
              && !(i_claim_valid && i_claim_slot == INDEX_W'(i))) begin
            owner_r[i] <= OWNER_FREE;
          end
        end
      end
      // Claims come last, so a claim wins over a discard of the same slot
      if (i_claim_valid) begin
        if (owner_r[i_claim_slot] == OWNER_READY) owner_r[i_claim_slot] <= OWNER_SCHED;
        else refused_r <= 1'b1;
      end
    end
  end

  logic [COUNT_W-1:0] shadow_free;
  always_comb begin
    shadow_free = '0;
    for (int i = 0; i < SLOTS; i++) begin
      shadow_free = shadow_free + COUNT_W'(owner_r[i] == OWNER_FREE);
    end
  end

  // The ring matches the shadow
  for (genvar i = 0; i < SLOTS; i++) begin : g_owner
    assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.free_r[i] == (owner_r[i] == OWNER_FREE)
                   && u_dut.capture_r[i] == (owner_r[i] == OWNER_CAPTURE)
                   && u_dut.ready_r[i] == (owner_r[i] == OWNER_READY)
                   && u_dut.sched_r[i] == (owner_r[i] == OWNER_SCHED)));
    assert property (@(posedge i_clk)
      !i_rst_n || owner_r[i] == OWNER_FREE || u_dut.epoch_r[i] == epoch_r[i]);
  end
  // Answers a cycle after their requests
  assert property (@(posedge i_clk) !i_rst_n || u_dut.alloc_ptr_r == pointer_r);
  assert property (@(posedge i_clk) !i_rst_n || alloc_slot == answer_slot_r);
  assert property (@(posedge i_clk) !i_rst_n || alloc_grant == grant_r);
  assert property (@(posedge i_clk) !i_rst_n || alloc_drop == drop_r);
  assert property (@(posedge i_clk) !i_rst_n || discard_ready == discard_seen_r);
  assert property (@(posedge i_clk) !i_rst_n || free_count == shadow_free);
  assert property (@(posedge i_clk) !i_rst_n || refused == refused_r);
  assert property (@(posedge i_clk) !i_rst_n || discard_done == discard_seen_r);
  assert property (@(posedge i_clk) !i_rst_n || discard_count == discarded_r);

endmodule
