// Ensemble intake: tickets, acquisition lookups, slot claims and frees

// A ticket is held unaccepted while we move the ring's cursor to its first sequence
// number and look up its acquisitions one at a time, retrying one that is still
// arriving, and claim every slot that is ready. The ticket is accepted once all are
// resolved. Each accepted ensemble holds a context with its surviving angles, slots and
// lengths until its reads and bands are finished, and then frees its claimed slots one
// per cycle. An epoch ticket discards the ended epoch's leftover slots and moves the
// cursor T slots on to sequence 0 of the next epoch. It holds no context and gets no
// done. While the descriptor engine is halted a looked-up ticket waits before it is
// accepted, so an ensemble that has not started stays unstarted until RESUME. Every
// request to the ring and the ticket ready leave from registers, a cycle after the
// decision, because the ring and the descriptor engine act on them in the same cycle.
module cbf_sched_front
  import cbf_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tickets
    input  logic    i_ticket_valid,
    output logic    o_ticket_ready,
    input  ticket_t i_ticket,
    input  logic    i_hold,

    // Acquisition ring
    output logic                o_move_valid,
    output logic  [  SEQ_W-1:0] o_move_seq,
    output logic                o_move_next_epoch,
    output logic  [EPOCH_W-1:0] o_move_epoch,
    output logic                o_look_valid,
    output logic  [  SEQ_W-1:0] o_look_seq,
    input  logic                i_look_valid,
    input  slot_t               i_look_slot,
    input  logic                i_look_seen,
    input  logic                i_look_hit,
    input  logic                i_look_ready,
    input  len_t                i_look_length,
    input  logic  [        1:0] i_look_status,
    output logic                o_claim_valid,
    output slot_t               o_claim_slot,
    output logic                o_free_valid,
    output slot_t               o_free_slot,
    output logic                o_discard_valid,
    output logic  [EPOCH_W-1:0] o_discard_epoch,
    input  logic                i_discard_ready,

    // Tags still reported to the descriptor engine
    input logic [NUM_TAGS-1:0] i_tag_busy,

    // Accepted ensembles
    output logic                     o_accept_valid,
    output ctx_t                     o_accept_ctx,
    output tag_t                     o_accept_tag,
    output status_e                  o_accept_status,
    output logic    [MAX_ANGLES-1:0] o_accept_dropped,
    output logic                     o_accept_run,

    // Contexts and their end
    output ens_ctx_t [NUM_CTX-1:0] o_ctx,
    input  logic                   i_fetch_end_valid,
    input  ctx_t                   i_fetch_end_ctx,
    input  logic                   i_band_end_valid,
    input  ctx_t                   i_band_end_ctx,
    input  logic     [NUM_CTX-1:0] i_reads_idle,
    output logic                   o_freed_valid,
    output tag_t                   o_freed_tag,

    // An acquisition of the next ensemble is still arriving
    output logic o_waiting
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_EPOCH,
    F_MOVE,
    F_LOOK,
    F_WAIT,
    F_DECIDE,
    F_ACCEPT
  } front_state_e;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_FILL,
    CTX_ACTIVE,
    CTX_FREEING
  } ctx_state_e;

  // Intake state
  front_state_e                                  state_r;
  ticket_t                                       ticket_r;
  ctx_t                                          fill_r;
  angle_count_t                                  angle_r;
  angle_count_t                                  count_r;
  logic         [   EPOCH_W-1:0]                 cursor_epoch_r;
  logic         [MAX_ANGLES-1:0]                 dropped_r;
  logic                                          write_error_r;
  logic                                          waiting_r;

  // Registered lookup answer
  slot_t                                         ans_slot_r;
  logic                                          ans_seen_r;
  logic                                          ans_hit_r;
  logic                                          ans_ready_r;
  len_t                                          ans_length_r;
  logic         [           1:0]                 ans_status_r;

  // Contexts
  ctx_state_e   [   NUM_CTX-1:0]                 ctx_state_r;
  ens_ctx_t     [   NUM_CTX-1:0]                 ctx_r;
  slot_t        [   NUM_CTX-1:0][MAX_ANGLES-1:0] claimed_r;
  angle_count_t [   NUM_CTX-1:0]                 claimed_count_r;
  logic         [   NUM_CTX-1:0]                 fetch_end_r;
  logic         [   NUM_CTX-1:0]                 band_end_r;

  // Registered ring requests and ticket ready
  logic                                          move_valid_r;
  logic         [     SEQ_W-1:0]                 move_seq_r;
  logic                                          move_next_epoch_r;
  logic         [   EPOCH_W-1:0]                 move_epoch_r;
  logic                                          claim_valid_r;
  slot_t                                         claim_slot_r;
  logic                                          free_valid_r;
  slot_t                                         free_slot_r;
  logic                                          discard_valid_r;
  logic                                          discard_valid_nxt;
  logic                                          ticket_ready_r;

  // Free engine
  logic                                          freeing_r;
  ctx_t                                          free_ctx_r;
  angle_count_t                                  free_index_r;
  logic                                          free_start;
  logic                                          free_last;
  ctx_t                                          free_pick;
  logic                                          free_ready;

  // Context choice
  logic                                          ctx_available;
  ctx_t                                          ctx_pick;

  always_comb begin
    ctx_available = 1'b0;
    ctx_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (ctx_state_r[c] == CTX_FREE) begin
        ctx_available = 1'b1;
        ctx_pick = ctx_t'(c);
      end
    end
  end

  // Decisions
  logic                start;
  logic                start_ensemble;
  logic                accept;
  logic                epoch_take;
  logic                resolved;
  logic                claim;
  logic                survive;
  logic    [SEQ_W-1:0] cut_gap;
  logic                run;
  status_e             status;

  // An epoch ticket needs no context or tag. The ticket still offered in the cycle of
  // the registered ready is the one just taken.
  assign start = state_r == F_IDLE && i_ticket_valid && !ticket_ready_r
      && (i_ticket.kind == ENS_EPOCH || (ctx_available && !i_tag_busy[i_ticket.tag]));
  assign start_ensemble = start && i_ticket.kind != ENS_EPOCH;
  assign epoch_take = state_r == F_EPOCH && i_discard_ready;
  assign accept = state_r == F_ACCEPT && !i_hold;

  assign resolved = ans_hit_r ? ans_ready_r : ans_seen_r;
  assign claim = state_r == F_DECIDE && ans_hit_r && ans_ready_r;
  assign survive = claim && ans_status_r == SLOT_OK;
  assign cut_gap = ticket_r.seq_limit - ticket_r.seq0;

  assign run = ticket_r.kind == ENS_RUN && !write_error_r && ctx_r[fill_r].survivors != '0;

  always_comb begin
    if (ticket_r.kind == ENS_SKIP) begin
      status = STATUS_INVALID;
    end else if (ticket_r.kind == ENS_CUT) begin
      status = STATUS_EPOCH_END;
    end else if (write_error_r) begin
      status = STATUS_CAP_WRITE_ERR;
    end else if (ctx_r[fill_r].survivors == '0) begin
      status = STATUS_ALL_DROPPED;
    end else if (dropped_r != '0) begin
      status = STATUS_DROPPED;
    end else begin
      status = STATUS_OK;
    end
  end

  // Intake sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= F_IDLE;
      fill_r         <= '0;
      angle_r        <= '0;
      count_r        <= '0;
      cursor_epoch_r <= '0;
      dropped_r      <= '0;
      write_error_r  <= 1'b0;
      waiting_r      <= 1'b0;
    end else begin
      case (state_r)
        F_IDLE: begin
          if (start) begin
            fill_r  <= ctx_pick;
            state_r <= (i_ticket.kind == ENS_EPOCH) ? F_EPOCH : F_MOVE;
          end
        end
        F_EPOCH: begin
          if (epoch_take) begin
            cursor_epoch_r <= ticket_r.epoch + 1'b1;
            state_r <= F_IDLE;
          end
        end
        F_MOVE: begin
          angle_r       <= '0;
          dropped_r     <= '0;
          write_error_r <= 1'b0;
          if (ticket_r.kind == ENS_CUT && cut_gap < SEQ_W'(ticket_r.num_angles)) begin
            count_r <= angle_count_t'(cut_gap);
          end else begin
            count_r <= ticket_r.num_angles;
          end
          state_r <= F_LOOK;
        end
        F_LOOK: begin
          state_r <= (angle_r == count_r) ? F_ACCEPT : F_WAIT;
        end
        F_WAIT: begin
          state_r <= F_DECIDE;
        end
        F_DECIDE: begin
          waiting_r <= !resolved;
          if (resolved) begin
            angle_r <= angle_r + 1'b1;
            if ((ans_hit_r && ans_status_r == SLOT_DROPPED) || !ans_hit_r) begin
              dropped_r[angle_r[ANGLE_W-1:0]] <= 1'b1;
            end
            if (ans_hit_r && ans_status_r != SLOT_OK && ans_status_r != SLOT_DROPPED) begin
              write_error_r <= 1'b1;
            end
          end
          state_r <= F_LOOK;
        end
        F_ACCEPT: begin
          if (accept) begin
            waiting_r <= 1'b0;
            state_r   <= F_IDLE;
          end
        end
        default: state_r <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      ticket_r <= i_ticket;
    end
    if (state_r == F_WAIT) begin
      ans_slot_r   <= i_look_slot;
      ans_seen_r   <= i_look_seen;
      ans_hit_r    <= i_look_hit;
      ans_ready_r  <= i_look_ready;
      ans_length_r <= i_look_length;
      ans_status_r <= i_look_status;
    end
  end

  // Ring requests. An ended epoch's leftovers are discarded before the cursor leaves
  // it. The discard is offered from the cycle we enter F_EPOCH until its ready, which
  // the ring raises a cycle after the discard was made.
  assign discard_valid_nxt = (start && i_ticket.kind == ENS_EPOCH)
      || (state_r == F_EPOCH && !epoch_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r      <= 1'b0;
      move_next_epoch_r <= 1'b0;
      claim_valid_r     <= 1'b0;
      free_valid_r      <= 1'b0;
      discard_valid_r   <= 1'b0;
      ticket_ready_r    <= 1'b0;
    end else begin
      move_valid_r      <= epoch_take || state_r == F_MOVE;
      move_next_epoch_r <= epoch_take;
      claim_valid_r     <= claim;
      free_valid_r      <= freeing_r && !free_last;
      discard_valid_r   <= discard_valid_nxt;
      ticket_ready_r    <= accept || epoch_take;
    end
  end

  always_ff @(posedge i_clk) begin
    move_seq_r   <= (state_r == F_EPOCH) ? ticket_r.seq_limit : ticket_r.seq0;
    move_epoch_r <= ticket_r.epoch + 1'b1;
    claim_slot_r <= ans_slot_r;
    free_slot_r  <= claimed_r[free_ctx_r][free_index_r[ANGLE_W-1:0]];
  end

  assign o_discard_valid = discard_valid_r;
  assign o_discard_epoch = ticket_r.epoch;
  assign o_move_valid = move_valid_r;
  assign o_move_next_epoch = move_next_epoch_r;
  assign o_move_epoch = move_epoch_r;
  assign o_move_seq = move_seq_r;

  // The ring registers the lookup on its side
  assign o_look_valid = state_r == F_LOOK && angle_r != count_r;
  assign o_look_seq = ticket_r.seq0 + SEQ_W'(angle_r);
  assign o_claim_valid = claim_valid_r;
  assign o_claim_slot = claim_slot_r;

  assign o_ticket_ready = ticket_ready_r;
  assign o_accept_valid = accept;
  assign o_accept_ctx = fill_r;
  assign o_accept_tag = ticket_r.tag;
  assign o_accept_status = status;
  assign o_accept_dropped = dropped_r;
  assign o_accept_run = run;
  assign o_waiting = waiting_r;

  // Context contents
  always_ff @(posedge i_clk) begin
    if (state_r == F_MOVE) begin
      ctx_r[fill_r].bank <= ticket_r.bank;
    end
    if (start_ensemble) begin
      ctx_r[ctx_pick].tag <= i_ticket.tag;
      ctx_r[ctx_pick].survivors <= '0;
      claimed_count_r[ctx_pick] <= '0;
    end
    if (claim) begin
      claimed_r[fill_r][claimed_count_r[fill_r][ANGLE_W-1:0]] <= ans_slot_r;
      claimed_count_r[fill_r] <= claimed_count_r[fill_r] + 1'b1;
    end
    if (survive) begin
      ctx_r[fill_r].angle[ctx_r[fill_r].survivors[ANGLE_W-1:0]] <= angle_r[ANGLE_W-1:0];
      ctx_r[fill_r].slot[ctx_r[fill_r].survivors[ANGLE_W-1:0]] <= ans_slot_r;
      ctx_r[fill_r].length[ctx_r[fill_r].survivors[ANGLE_W-1:0]] <= ans_length_r;
      ctx_r[fill_r].survivors <= ctx_r[fill_r].survivors + 1'b1;
    end
  end

  assign o_ctx = ctx_r;

  // Context life
  always_comb begin
    free_ready = 1'b0;
    free_pick  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (ctx_state_r[c] == CTX_FREEING) begin
        free_ready = 1'b1;
        free_pick  = ctx_t'(c);
      end
    end
  end

  assign free_start = !freeing_r && free_ready;
  assign free_last  = freeing_r && free_index_r == claimed_count_r[free_ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_state_r  <= {NUM_CTX{CTX_FREE}};
      fetch_end_r  <= '0;
      band_end_r   <= '0;
      freeing_r    <= 1'b0;
      free_ctx_r   <= '0;
      free_index_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        case (ctx_state_r[c])
          CTX_FREE: begin
            if (start_ensemble && ctx_pick == ctx_t'(c)) begin
              ctx_state_r[c] <= CTX_FILL;
            end
          end
          CTX_FILL: begin
            if (accept) begin
              ctx_state_r[c] <= run ? CTX_ACTIVE : CTX_FREEING;
            end
          end
          CTX_ACTIVE: begin
            if (fetch_end_r[c] && band_end_r[c] && i_reads_idle[c]) begin
              ctx_state_r[c] <= CTX_FREEING;
            end
          end
          CTX_FREEING: begin
            if (free_last && free_ctx_r == ctx_t'(c)) begin
              ctx_state_r[c] <= CTX_FREE;
            end
          end
          default: ctx_state_r[c] <= CTX_FREE;
        endcase

        if (start_ensemble && ctx_pick == ctx_t'(c)) begin
          fetch_end_r[c] <= 1'b0;
          band_end_r[c]  <= 1'b0;
        end else begin
          if (i_fetch_end_valid && i_fetch_end_ctx == ctx_t'(c)) begin
            fetch_end_r[c] <= 1'b1;
          end
          if (i_band_end_valid && i_band_end_ctx == ctx_t'(c)) begin
            band_end_r[c] <= 1'b1;
          end
        end
      end

      if (free_start) begin
        freeing_r    <= 1'b1;
        free_ctx_r   <= free_pick;
        free_index_r <= '0;
      end else if (free_last) begin
        freeing_r <= 1'b0;
      end else if (freeing_r) begin
        free_index_r <= free_index_r + 1'b1;
      end
    end
  end

  assign o_free_valid  = free_valid_r;
  assign o_free_slot   = free_slot_r;
  assign o_freed_valid = free_last;
  assign o_freed_tag   = ctx_r[free_ctx_r].tag;

  // Assertions

  // A ticket is held unchanged until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ticket_valid && !o_ticket_ready |=> i_ticket_valid && $stable(
      i_ticket
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ticket_ready |-> i_ticket_valid);

  // No ensemble is accepted while held, and a held ticket keeps its lookup. The ready
  // follows the accept by a cycle.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_accept_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_hold && i_ticket.kind != ENS_EPOCH |=> !o_ticket_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ticket_ready |-> $past(
      o_accept_valid || epoch_take
  ) && !start);

  // A discard is held, unchanged, until its ready and dropped after it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_discard_valid && !i_discard_ready |=> o_discard_valid && $stable(
      o_discard_epoch
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_ready |-> o_discard_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_discard_valid && i_discard_ready |=> !o_discard_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == F_ACCEPT && i_hold |=> state_r == F_ACCEPT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_ensemble |-> i_ticket.num_angles != '0
                   && i_ticket.num_angles <= angle_count_t'(MAX_ANGLES));

  // Tickets come in epoch order: an ensemble's epoch is the cursor's, and an epoch
  // ticket ends the cursor's epoch
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start |-> i_ticket.epoch == cursor_epoch_r);

  // Every lookup is answered in the next cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_look_valid |=> i_look_valid);

  // Every claimed slot is freed exactly once
  logic [NUM_SLOTS-1:0] held_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (o_claim_valid && o_claim_slot == slot_t'(s)) begin
          held_r[s] <= 1'b1;
        end else if (o_free_valid && o_free_slot == slot_t'(s)) begin
          held_r[s] <= 1'b0;
        end
      end
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_valid |-> !held_r[o_claim_slot]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> held_r[o_free_slot]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_claim_valid && o_free_valid |-> o_claim_slot != o_free_slot);

  // A context's reads are drained while it frees its slots, and it ends only once filled
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ctx_state_r[c] == CTX_FREEING |-> i_reads_idle[c]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ctx_state_r[c] == CTX_FILL |-> !fetch_end_r[c] && !band_end_r[c]);
  end

endmodule
