// Epoch bookkeeping, sequence numbers, coefficient sets, configuration banks and
// tickets

// The staged descriptor takes the next sequence numbers of the consumption epoch,
// and epoch ends wait in a queue with their start count T and the descriptor ordinal
// of the ring tail at the end. A valid descriptor loads a free bank once its epoch is
// certain (a start beyond its first number, or the epoch ended), and its RUN ticket
// goes out once all its starts are in. Decisions use a snapshot of the epoch state
// registered the cycle before, and every ticket or load is followed by a settle
// cycle, so a decision never sees its own previous action half applied; newer starts
// and epoch ends can only turn a wait into a decision. Each arming takes whichever of
// the two coefficient sets is free and holds it until the engine has left its epoch
// and the last ensemble opened in it has retired.
module cbf_desc_seq
  import cbf_pkg::*;
  import cbf_desc_pkg::*;
#(
    // Epoch ends waiting for the engine
    parameter  int EPOCH_QUEUE = 4,
    localparam int EQ_W        = $clog2(EPOCH_QUEUE),
    localparam int EQ_COUNT_W  = $clog2(EPOCH_QUEUE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Staged descriptor
    input  logic                   i_stage_valid,
    input  logic                   i_stage_accept,
    input  cfg_bank_t              i_stage_desc,
    input  ring_t                  i_stage_index,
    input  logic                   i_stage_irq,
    input  logic      [WORD_W-1:0] i_stage_user,
    input  ord_t                   i_next_ord,
    input  ord_t                   i_tail_ord,
    output logic                   o_stage_take,

    // Capture
    input logic               i_start,
    input logic               i_epoch_end_valid,
    input logic [EPOCH_W-1:0] i_epoch_end_epoch,
    input logic [  SEQ_W-1:0] i_epoch_end_total,

    // Coefficient sets
    input  logic                      i_epoch_start,
    input  logic        [EPOCH_W-1:0] i_epoch,
    input  coef_table_t               i_interp_coef,
    output coef_table_t [        1:0] o_coef_set,
    output logic                      o_arm_hold,

    // A staged descriptor waits for acquisitions still to start
    output logic o_wait_starts,
    input  logic                      i_retire_valid,
    input  logic                      i_retire_set,

    // Configuration banks
    output cfg_bank_t [1:0] o_cfg,
    output logic      [1:0] o_cfg_load,
    input  logic      [1:0] i_cfg_ready,
    input  logic            i_bank_free_valid,
    input  logic            i_bank_free,

    // Ensembles
    input  logic      i_admit,
    input  tag_t      i_next_tag,
    output logic      o_open_valid,
    output ens_info_t o_open_info,

    // Tickets
    output logic    o_ticket_valid,
    input  logic    i_ticket_ready,
    output ticket_t o_ticket
);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [ACTIVE_COUNT_W-1:0] active_count_t;

  typedef enum logic [1:0] {
    SEQ_DECIDE,
    SEQ_TICKET,
    SEQ_SETTLE
  } seq_state_e;

  initial begin
    if (EPOCH_QUEUE < 2 || EPOCH_QUEUE != 2 ** EQ_W) $error("EPOCH_QUEUE must be a power of two");
  end

  // Epoch ends, oldest first; the head is the consumption epoch once it has ended
  epoch_t [EPOCH_QUEUE-1:0] eq_epoch_r;
  seq_t   [EPOCH_QUEUE-1:0] eq_total_r;
  ord_t   [EPOCH_QUEUE-1:0] eq_tail_r;
  logic   [       EQ_W-1:0] eq_head_r;
  logic   [       EQ_W-1:0] eq_tail_ptr_r;
  logic   [ EQ_COUNT_W-1:0] eq_count_r;
  logic                     eq_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_head_r     <= '0;
      eq_tail_ptr_r <= '0;
      eq_count_r    <= '0;
    end else begin
      if (i_epoch_end_valid) begin
        eq_tail_ptr_r <= eq_tail_ptr_r + 1'b1;
      end
      if (eq_pop) begin
        eq_head_r <= eq_head_r + 1'b1;
      end
      eq_count_r <= eq_count_r + EQ_COUNT_W'(i_epoch_end_valid) - EQ_COUNT_W'(eq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_epoch_end_valid) begin
      eq_epoch_r[eq_tail_ptr_r] <= i_epoch_end_epoch;
      eq_total_r[eq_tail_ptr_r] <= i_epoch_end_total;
      eq_tail_r[eq_tail_ptr_r]  <= i_tail_ord;
    end
  end

  // Starts of the oldest epoch not yet ended; a start in the cycle of an end is the
  // first of the next epoch
  seq_t start_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_count_r <= '0;
    end else if (i_epoch_end_valid) begin
      start_count_r <= seq_t'(i_start);
    end else if (i_start) begin
      start_count_r <= start_count_r + 1'b1;
    end
  end

  // Consumption cursor
  epoch_t              cons_epoch_r;
  seq_t                cons_seq_r;

  // Coefficient sets
  coef_table_t   [1:0] coef_set_r;
  logic          [1:0] set_used_r;
  logic          [1:0] set_used_nxt;
  logic                arm_hold_r;
  epoch_t        [1:0] set_epoch_r;
  active_count_t [1:0] set_open_r;
  logic          [1:0] set_free;
  logic          [1:0] set_current;
  epoch_t        [1:0] set_age;
  logic                take_set;
  logic                cons_set;
  logic                cons_has_set;
  logic                opens_set;

  // Snapshot of the epoch state
  logic                ended_q;
  seq_t                total_q;
  seq_t                avail_q;
  logic                before_tail_q;
  ord_t                tail_gap;
  seq_t                seen;

  assign seen = (eq_count_r != '0) ? eq_total_r[eq_head_r] : start_count_r;
  assign tail_gap = eq_tail_r[eq_head_r] - i_next_ord;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_q       <= 1'b0;
      total_q       <= '0;
      avail_q       <= '0;
      before_tail_q <= 1'b0;
    end else begin
      ended_q       <= eq_count_r != '0;
      total_q       <= eq_total_r[eq_head_r];
      avail_q       <= seen - cons_seq_r;
      before_tail_q <= tail_gap != '0 && !tail_gap[ORD_W-1];
    end
  end

  // Banks
  logic [1:0] bank_busy_r;
  logic       stage_loaded_r;
  logic       stage_bank_r;
  logic       load_seen_r;
  logic       prefer_r;
  logic       bank_pick;
  logic       bank_any;
  logic       bank_ready;

  assign bank_any   = bank_busy_r != 2'b11;
  assign bank_pick  = bank_busy_r[0] || (prefer_r && !bank_busy_r[1]);
  assign bank_ready = stage_loaded_r && load_seen_r && i_cfg_ready[stage_bank_r];

  // Decision
  seq_state_e   state_r;
  angle_count_t count;
  logic         have_all;
  logic         close;
  logic         cut;
  logic         known;
  logic         go_epoch;
  logic         go_cut;
  logic         go_skip;
  logic         go_load;
  logic         go_run;
  logic         go_ticket;
  ens_kind_e    go_kind;

  assign count = i_stage_desc.num_angles;
  assign have_all = avail_q >= seq_t'(count);
  assign close = ended_q && (avail_q == '0 || !before_tail_q);
  assign cut = ended_q && !have_all;
  assign known = ended_q || avail_q != '0;

  always_comb begin
    go_epoch = 1'b0;
    go_cut   = 1'b0;
    go_skip  = 1'b0;
    go_load  = 1'b0;
    go_run   = 1'b0;
    if (state_r == SEQ_DECIDE) begin
      if (close) begin
        go_epoch = 1'b1;
      end else if (i_stage_valid) begin
        if (cut) begin
          go_cut = i_admit;
        end else if (!i_stage_accept) begin
          go_skip = have_all && i_admit;
        end else if (!stage_loaded_r) begin
          go_load = known && bank_any;
        end else begin
          go_run = bank_ready && have_all && i_admit;
        end
      end
    end
  end

  assign go_ticket = go_epoch || go_cut || go_skip || go_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wait_starts <= 1'b0;
    end else begin
      o_wait_starts <= i_stage_valid && !ended_q && !have_all;
    end
  end

  always_comb begin
    if (go_epoch) go_kind = ENS_EPOCH;
    else if (go_cut) go_kind = ENS_CUT;
    else if (go_skip) go_kind = ENS_SKIP;
    else go_kind = ENS_RUN;
  end

  // Ticket and the ensemble it opens
  logic      ticket_valid_r;
  ticket_t   ticket_r;
  ens_info_t info_r;
  logic      handshake;
  logic      opens;

  assign handshake = ticket_valid_r && i_ticket_ready;
  assign opens = handshake && ticket_r.kind != ENS_EPOCH;
  assign eq_pop = handshake && ticket_r.kind == ENS_EPOCH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_DECIDE;
      ticket_valid_r <= 1'b0;
      cons_epoch_r   <= '0;
      cons_seq_r     <= '0;
    end else begin
      case (state_r)
        SEQ_DECIDE: begin
          if (go_ticket) begin
            ticket_valid_r <= 1'b1;
            state_r        <= SEQ_TICKET;
          end else if (go_load) begin
            state_r <= SEQ_SETTLE;
          end
        end
        SEQ_TICKET: begin
          if (handshake) begin
            ticket_valid_r <= 1'b0;
            state_r        <= SEQ_SETTLE;
            case (ticket_r.kind)
              ENS_EPOCH: begin
                cons_epoch_r <= cons_epoch_r + 1'b1;
                cons_seq_r   <= '0;
              end
              ENS_CUT: cons_seq_r <= ticket_r.seq_limit;
              default: cons_seq_r <= cons_seq_r + seq_t'(ticket_r.num_angles);
            endcase
          end
        end
        default: state_r <= SEQ_DECIDE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_ticket) begin
      ticket_r.bank           <= go_kind == ENS_RUN && stage_bank_r;
      ticket_r.tag            <= i_next_tag;
      ticket_r.epoch          <= cons_epoch_r;
      ticket_r.seq0           <= cons_seq_r;
      ticket_r.num_angles     <= go_epoch ? '0 : count;
      ticket_r.kind           <= go_kind;
      ticket_r.seq_limit      <= (go_epoch || go_cut) ? total_q : '0;

      info_r.kind             <= go_kind;
      info_r.bank             <= stage_bank_r;
      info_r.coef_set         <= cons_set;
      info_r.own_status_valid <= go_cut || go_skip;
      info_r.own_status       <= i_stage_accept ? STATUS_EPOCH_END : STATUS_INVALID;
      info_r.epoch            <= cons_epoch_r;
      info_r.seq0             <= cons_seq_r;
      info_r.num_angles       <= count;
      info_r.desc_index       <= i_stage_index;
      info_r.irq              <= i_stage_irq;
      info_r.user             <= i_stage_user;
    end
  end

  assign o_ticket_valid = ticket_valid_r;
  assign o_ticket       = ticket_r;
  assign o_open_valid   = opens;
  assign o_open_info    = info_r;
  assign o_stage_take   = opens;
  assign opens_set      = info_r.coef_set;

  // Coefficient set bookkeeping
  // A set is taken by the epoch start of an arming and freed once the cursor has moved
  // past its epoch and every ensemble opened with it has retired. Only the arming
  // waits for a free set, so the copy never lands on a set that a bank still reads.
  assign take_set       = set_used_r[0];

  for (genvar s = 0; s < 2; s++) begin : g_set
    assign set_age[s] = cons_epoch_r - set_epoch_r[s];
    assign set_current[s] = set_used_r[s] && set_age[s] == '0;
    assign set_free[s]    = set_used_r[s] && set_age[s] != '0 && !set_age[s][EPOCH_W-1]
                         && set_open_r[s] == '0;

    always_comb begin
      set_used_nxt[s] = set_used_r[s];
      if (set_free[s]) begin
        set_used_nxt[s] = 1'b0;
      end
      if (i_epoch_start && take_set == 1'(s)) begin
        set_used_nxt[s] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        set_used_r[s]  <= 1'b0;
        set_epoch_r[s] <= '0;
        set_open_r[s]  <= '0;
      end else begin
        set_used_r[s] <= set_used_nxt[s];
        if (i_epoch_start && take_set == 1'(s)) begin
          set_epoch_r[s] <= i_epoch;
        end
        set_open_r[s] <= set_open_r[s] + active_count_t'(opens && opens_set == 1'(s))
                       - active_count_t'(i_retire_valid && i_retire_set == 1'(s));
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_epoch_start && take_set == 1'(s)) begin
        coef_set_r[s] <= i_interp_coef;
      end
    end
  end

  assign cons_set     = set_current[1];
  assign cons_has_set = set_current != '0;
  assign o_coef_set   = coef_set_r;

  // Both sets in use hold the next arming, from a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_hold_r <= 1'b0;
    end else begin
      arm_hold_r <= set_used_nxt == 2'b11;
    end
  end

  assign o_arm_hold = arm_hold_r;

  // Bank state
  logic [1:0] cfg_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r    <= '0;
      stage_loaded_r <= 1'b0;
      stage_bank_r   <= 1'b0;
      load_seen_r    <= 1'b0;
      prefer_r       <= 1'b0;
      cfg_load_r     <= '0;
    end else begin
      cfg_load_r <= '0;
      if (cfg_load_r != '0) begin
        load_seen_r <= 1'b1;
      end
      if (go_load) begin
        bank_busy_r[bank_pick] <= 1'b1;
        cfg_load_r[bank_pick]  <= 1'b1;
        stage_loaded_r         <= 1'b1;
        stage_bank_r           <= bank_pick;
        load_seen_r            <= 1'b0;
        prefer_r               <= !bank_pick;
      end
      if (opens) begin
        stage_loaded_r <= 1'b0;
        if (ticket_r.kind == ENS_CUT && stage_loaded_r) begin
          bank_busy_r[stage_bank_r] <= 1'b0;
        end
      end
      if (i_bank_free_valid) begin
        bank_busy_r[i_bank_free] <= 1'b0;
      end
    end
  end

  // Bank contents: the staged descriptor and the coefficient set of its epoch
  cfg_bank_t [1:0] cfg_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (go_load && bank_pick == 1'(b)) begin
        cfg_r[b]          <= i_stage_desc;
        cfg_r[b].coef_set <= cons_set;
      end
    end
  end

  assign o_cfg      = cfg_r;
  assign o_cfg_load = cfg_load_r;

  // Assertions

  // Ticket handshake
  a_ticket_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ticket_valid && !i_ticket_ready |=> o_ticket_valid && $stable(
      o_ticket
  ))
  else $error("ticket changed before it was taken");

  // Epoch ends arrive in order and fit the queue, and the start count agrees with T
  a_epoch_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_epoch_end_valid |-> eq_count_r != EQ_COUNT_W'(EPOCH_QUEUE) || eq_pop)
  else $error("epoch end queue overflow");

  a_epoch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_epoch_end_valid |-> i_epoch_end_epoch == cons_epoch_r + epoch_t'(eq_count_r))
  else $error("epoch end out of order");

  a_epoch_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   eq_count_r != '0 |-> eq_epoch_r[eq_head_r] == cons_epoch_r)
  else $error("oldest epoch end is not the consumption epoch");

  a_epoch_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_epoch_end_valid |-> i_epoch_end_total == start_count_r)
  else $error("epoch end count differs from the starts seen");

  // Coefficient sets: an arming finds one free, and every bank and ensemble of an epoch
  // names the set its arming took
  a_set_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_start |-> !o_arm_hold)
  else $error("arming took a coefficient set while both were in use");

  a_set_of_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_load |-> cons_has_set)
  else $error("bank loaded in an epoch that holds no coefficient set");

  a_set_of_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   opens |-> set_used_r[opens_set] && set_epoch_r[opens_set] == ticket_r.epoch)
  else $error("ensemble opened without the coefficient set of its epoch");

  a_set_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_retire_valid |-> set_open_r[i_retire_set] != '0)
  else $error("ensemble retired from a coefficient set with none open");

  a_set_single_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   set_used_r == 2'b11 |-> set_epoch_r[0] != set_epoch_r[1])
  else $error("two coefficient sets held by one epoch");

  // A RUN ticket follows its bank's load and derivation, and the bank is not reloaded
  // until the done of the ensemble using it
  logic [1:0] bank_running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_running_r <= '0;
    end else begin
      if (opens && ticket_r.kind == ENS_RUN) begin
        bank_running_r[ticket_r.bank] <= 1'b1;
      end
      if (i_bank_free_valid) begin
        bank_running_r[i_bank_free] <= 1'b0;
      end
    end
  end

  a_bank_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cfg_load & bank_running_r) == '0)
  else $error("configuration bank rewritten while in use");

  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bank_free_valid |-> bank_running_r[i_bank_free])
  else $error("bank freed by an ensemble that does not hold it");

  a_run_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ticket_valid && o_ticket.kind == ENS_RUN |-> i_cfg_ready[o_ticket.bank])
  else $error("RUN ticket before its bank is ready");

  a_seq_in_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   opens && ticket_r.kind inside {ENS_RUN, ENS_SKIP}
                   |-> avail_q >= seq_t'(ticket_r.num_angles))
  else $error("ticket issued before its starts were seen");

  a_arm_hold_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_hold == (set_used_r == 2'b11))
  else $error("arm hold differs from the coefficient sets in use");

endmodule
