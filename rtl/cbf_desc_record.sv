// Ensembles between ticket and record, and the completion records

// A ticket opens an ensemble in the slot of its tag's low bits, which differ for
// the four ensembles that may be open at once. Each slot gathers the scheduler's
// done, the saturated pixels of its tag and any image write error, which also asks
// the scheduler to abort the tag. Records are written one at a time in ticket
// order, once the oldest ensemble is done and its tag has no image burst
// outstanding at the image port. A ticket is admitted only while the completion
// ring has an entry for it beyond the records already reserved.
module cbf_desc_record
  import cbf_pkg::*;
  import cbf_desc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Completion ring
    input  addr_t i_cpl_base,
    input  ring_t i_cpl_size,
    input  ring_t i_cpl_tail,
    output ring_t o_cpl_head,

    // Ensembles opened by tickets
    output logic      o_admit,
    output tag_t      o_next_tag,
    input  logic      i_open_valid,
    input  ens_info_t i_open_info,
    output logic      o_busy,

    // Scheduler
    input  logic  i_done_valid,
    output logic  o_done_ready,
    input  done_t i_done,
    output logic  o_abort_valid,
    output tag_t  o_abort_tag,
    output logic  o_bank_free_valid,
    output logic  o_bank_free,

    // Ensemble retired, with its coefficient set
    output logic o_retire_valid,
    output logic o_retire_set,

    // Saturated pixels of each output beat
    input logic             i_sat_valid,
    input tag_t             i_sat_tag,
    input logic [SAT_W-1:0] i_sat_count,

    // Image port
    input  logic  [NUM_TAGS-1:0] i_tag_idle,
    input  logic                 i_img_error_valid,
    input  tag_t                 i_img_error_tag,
    output logic                 o_rec_valid,
    input  logic                 i_rec_ready,
    output addr_t                o_rec_addr,
    output beat_t                o_rec_data,
    input  logic                 i_rec_resp_valid,
    input  logic                 i_rec_resp_error,

    // Events
    output logic o_record_error,
    output logic o_irq_record,
    output logic o_irq_error,
    output logic o_cnt_ensembles,
    output logic o_cnt_aborted
);

  localparam int RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int ADDR_LO_W = STAGE_ADD_W;
  localparam int ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;
  localparam int WORD_CYCLES = 5;
  localparam int WORD_USER = 6;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [SAT_COUNT_W-1:0] sat_sum_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ACTIVE_COUNT_W-1:0] active_count_t;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_ADDR,
    REC_SEND,
    REC_WAIT
  } rec_state_e;

  // Open ensembles
  active_count_t                                  active_r;
  active_count_t                                  active_nxt;
  logic                                           busy_r;
  tag_t                                           next_tag_r;
  tag_t                                           oldest_tag_r;
  ens_info_t     [MAX_ACTIVE-1:0]                 info_r;
  logic          [MAX_ACTIVE-1:0]                 done_r;
  status_e       [MAX_ACTIVE-1:0]                 done_status_r;
  logic          [MAX_ACTIVE-1:0][MAX_ANGLES-1:0] done_dropped_r;
  logic          [MAX_ACTIVE-1:0]                 img_error_r;
  sat_sum_t      [MAX_ACTIVE-1:0]                 sat_r;
  cycle_t        [MAX_ACTIVE-1:0]                 elapsed;

  active_t                                        open_slot;
  active_t                                        oldest_slot;
  active_t                                        done_slot;
  active_t                                        error_slot;
  active_t                                        sat_slot;
  logic                                           retire;
  logic                                           error_active;
  logic                                           done_active;
  logic                                           sat_active;

  assign open_slot   = next_tag_r[ACTIVE_W-1:0];
  assign oldest_slot = oldest_tag_r[ACTIVE_W-1:0];
  assign done_slot   = i_done.tag[ACTIVE_W-1:0];
  assign error_slot  = i_img_error_tag[ACTIVE_W-1:0];
  assign sat_slot    = i_sat_tag[ACTIVE_W-1:0];

  function automatic logic tag_active(tag_t tag, tag_t first, active_count_t active);
    tag_t age;
    age = tag - first;
    return TAG_W'(age) < TAG_W'(active);
  endfunction

  assign error_active = tag_active(i_img_error_tag, oldest_tag_r, active_r);
  assign done_active  = tag_active(i_done.tag, oldest_tag_r, active_r);
  assign sat_active   = tag_active(i_sat_tag, oldest_tag_r, active_r);

  assign active_nxt   = active_r + active_count_t'(i_open_valid) - active_count_t'(retire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      busy_r       <= 1'b0;
      next_tag_r   <= '0;
      oldest_tag_r <= '0;
      done_r       <= '0;
      img_error_r  <= '0;
    end else begin
      active_r <= active_nxt;
      busy_r   <= active_nxt != '0;
      if (i_open_valid) begin
        next_tag_r             <= next_tag_r + 1'b1;
        done_r[open_slot]      <= 1'b0;
        img_error_r[open_slot] <= 1'b0;
      end
      if (retire) begin
        oldest_tag_r        <= oldest_tag_r + 1'b1;
        done_r[oldest_slot] <= 1'b0;
      end
      if (i_done_valid && done_active) begin
        done_r[done_slot] <= 1'b1;
      end
      if (i_img_error_valid && error_active) begin
        img_error_r[error_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_open_valid) begin
      info_r[open_slot] <= i_open_info;
    end
    if (i_done_valid) begin
      done_status_r[done_slot]  <= i_done.status;
      done_dropped_r[done_slot] <= i_done.dropped;
    end
  end

  // Cycles since each slot's ticket. The open loads 1, so the count in a cycle is the
  // number of cycles since the one of the open.
  for (genvar s = 0; s < MAX_ACTIVE; s++) begin : g_elapsed
    cbf_counter_split #(
        .WIDTH(CYCLE_W),
        .LOW_W(COUNTER_LOW_W),
        .INC_W(1)
    ) u_elapsed (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_open_valid && open_slot == active_t'(s)),
        .i_inc  (1'b1),
        .o_value(elapsed[s])
    );
  end

  // Saturated pixels by tag, up to a whole 4,096-row half-pitch image. The sum is
  // added in one stage, so it must not be wider than STAGE_ADD_W.
  if (SAT_COUNT_W > STAGE_ADD_W) begin : g_sat_width_check
    $error("saturated pixel count of %0d bits needs a split add", SAT_COUNT_W);
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_ACTIVE; s++) begin
      if (i_open_valid && open_slot == active_t'(s)) begin
        sat_r[s] <= '0;
      end else if (i_sat_valid && sat_slot == active_t'(s)) begin
        sat_r[s] <= sat_r[s] + sat_sum_t'(i_sat_count);
      end
    end
  end

  assign o_done_ready = 1'b1;
  assign o_next_tag   = next_tag_r;
  assign o_busy       = busy_r;

  // Bank release at the done of a RUN ensemble, abort at the first image write error
  // of an ensemble still running
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bank_free_valid <= 1'b0;
      o_abort_valid     <= 1'b0;
    end else begin
      o_bank_free_valid <= i_done_valid && done_active && info_r[done_slot].kind == ENS_RUN;
      o_abort_valid <= i_img_error_valid && error_active && !img_error_r[error_slot]
          && !done_r[error_slot] && !(i_done_valid && i_done.tag == i_img_error_tag);
    end
  end

  always_ff @(posedge i_clk) begin
    o_bank_free <= info_r[done_slot].bank;
    o_abort_tag <= i_img_error_tag;
  end

  // Completion ring space: the next record entry to reserve must not reach the tail
  ring_t cpl_head_r;
  ring_t cpl_alloc_r;
  ring_t alloc_next;
  ring_t alloc_prev;
  ring_t head_next;
  logic  ring_ok;
  logic  admit_r;
  logic  record_error;

  assign ring_ok = i_cpl_size > ring_t'(1) && i_cpl_tail < i_cpl_size && cpl_head_r < i_cpl_size
      && cpl_alloc_r < i_cpl_size;
  assign alloc_next = (cpl_alloc_r + 1'b1 == i_cpl_size) ? '0 : cpl_alloc_r + 1'b1;
  assign alloc_prev = (cpl_alloc_r == '0) ? i_cpl_size - 1'b1 : cpl_alloc_r - 1'b1;
  assign head_next = (cpl_head_r + 1'b1 == i_cpl_size) ? '0 : cpl_head_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_r <= 1'b0;
    end else begin
      admit_r <= active_r < active_count_t'(MAX_ACTIVE) && ring_ok && alloc_next != i_cpl_tail;
    end
  end

  assign o_admit = admit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_alloc_r <= '0;
    end else if (i_open_valid && !record_error) begin
      cpl_alloc_r <= alloc_next;
    end else if (record_error && !i_open_valid) begin
      cpl_alloc_r <= alloc_prev;
    end
  end

  // Record of the oldest ensemble
  rec_state_e state_r;
  logic       oldest_ready;
  status_e    status;
  status_e    status_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Kind and bank of an ensemble are read at its done, not at its record
  ens_info_t  oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t      ensemble;
  beat_t      rec_data_r;
  addr_t      rec_addr_r;

  assign oldest = info_r[oldest_slot];
  assign oldest_ready = active_r != '0 && done_r[oldest_slot] && i_tag_idle[oldest_tag_r];
  assign retire = state_r == REC_WAIT && i_rec_resp_valid;
  assign record_error = retire && i_rec_resp_error;

  // Ensemble number, one step per record response
  cbf_counter_split #(
      .WIDTH(WORD_W),
      .LOW_W(COUNTER_LOW_W),
      .INC_W(1)
  ) u_ensemble (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_inc  (retire),
      .o_value(ensemble)
  );

  always_comb begin
    if (oldest.own_status_valid) begin
      status = oldest.own_status;
    end else if (img_error_r[oldest_slot]
                 && done_status_r[oldest_slot] inside {STATUS_OK, STATUS_DROPPED}) begin
      status = STATUS_IMG_WRITE_ERR;
    end else begin
      status = done_status_r[oldest_slot];
    end
  end

  // The request valid is a copy of the REC_SEND state, so it leaves from a flop
  logic rec_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= REC_IDLE;
      rec_valid_r <= 1'b0;
      cpl_head_r  <= '0;
    end else begin
      case (state_r)
        REC_IDLE: begin
          if (oldest_ready) begin
            state_r <= REC_ADDR;
          end
        end
        REC_ADDR: begin
          state_r     <= REC_SEND;
          rec_valid_r <= 1'b1;
        end
        REC_SEND: begin
          if (i_rec_ready) begin
            state_r     <= REC_WAIT;
            rec_valid_r <= 1'b0;
          end
        end
        REC_WAIT: begin
          if (i_rec_resp_valid) begin
            state_r <= REC_IDLE;
            if (!i_rec_resp_error) begin
              cpl_head_r <= head_next;
            end
          end
        end
        default: state_r <= REC_IDLE;
      endcase
    end
  end

  // The entry's address is added in two halves, the high one in REC_ADDR
  addr_t rec_offset;
  logic [ADDR_LO_W:0] rec_addr_lo_r;
  logic [ADDR_HI_W-1:0] rec_base_hi_r;
  logic [ADDR_HI_W-1:0] rec_offset_hi_r;

  assign rec_offset = addr_t'(cpl_head_r) << RECORD_SHIFT;

  always_ff @(posedge i_clk) begin
    if (state_r == REC_ADDR) begin
      rec_addr_r <= {
        rec_base_hi_r + rec_offset_hi_r + ADDR_HI_W'(rec_addr_lo_r[ADDR_LO_W]),
        rec_addr_lo_r[ADDR_LO_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == REC_IDLE) begin
      status_r <= status;
      rec_addr_lo_r <= (ADDR_LO_W + 1)'(i_cpl_base[ADDR_LO_W-1:0])
          + (ADDR_LO_W + 1)'(rec_offset[ADDR_LO_W-1:0]);
      rec_base_hi_r <= i_cpl_base[AXI_ADDR_W-1:ADDR_LO_W];
      rec_offset_hi_r <= rec_offset[AXI_ADDR_W-1:ADDR_LO_W];
      rec_data_r <= beat_t'({
        word_t'(sat_r[oldest_slot]),
        done_dropped_r[oldest_slot],
        word_t'({status, oldest.seq0}),
        word_t'({oldest.num_angles, oldest.epoch, oldest.desc_index}),
        ensemble
      });
      rec_data_r[WORD_USER*WORD_W+:WORD_W] <= oldest.user;
      rec_data_r[WORD_CYCLES*WORD_W+:WORD_W] <= elapsed[oldest_slot];
    end
  end

  // Retirement, for the coefficient set bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_retire_valid <= 1'b0;
    end else begin
      o_retire_valid <= retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) o_retire_set <= oldest.coef_set;
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec_addr  = rec_addr_r;
  assign o_rec_data  = rec_data_r;
  assign o_cpl_head  = cpl_head_r;

  // Record events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_record_error  <= 1'b0;
      o_irq_record    <= 1'b0;
      o_irq_error     <= 1'b0;
      o_cnt_ensembles <= 1'b0;
      o_cnt_aborted   <= 1'b0;
    end else begin
      o_record_error  <= record_error;
      o_irq_record    <= retire && !i_rec_resp_error && oldest.irq;
      o_irq_error     <= retire && !i_rec_resp_error && status_r >= STATUS_RF_READ_ERR;
      o_cnt_ensembles <= retire && !i_rec_resp_error;
      o_cnt_aborted   <= retire && !i_rec_resp_error && status_r >= STATUS_RF_READ_ERR;
    end
  end

  // Assertions

  a_open_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_open_valid |-> active_r < active_count_t'(MAX_ACTIVE))
  else $error("more than MAX_ACTIVE ensembles between ticket and record");

  a_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_done_valid |-> done_active && !done_r[done_slot])
  else $error("done for a tag that is not open or already done");

  a_sat_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sat_valid |-> sat_active && !done_r[sat_slot])
  else $error("saturation count for a tag that is not running");

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid |-> active_r != '0 && done_r[oldest_slot]
                   && i_tag_idle[oldest_tag_r])
  else $error("record before its ensemble's done or its last image response");

  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec_addr
  ) && $stable(
      o_rec_data
  ))
  else $error("record request changed before it was taken");

  a_record_valid_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid == (state_r == REC_SEND) && o_busy == (active_r != '0))
  else $error("record valid or busy copy differs from its state");

  a_record_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_resp_valid |-> state_r == REC_WAIT)
  else $error("record response with no record outstanding");

endmodule
