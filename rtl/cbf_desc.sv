// Descriptor engine

// While enabled and not halted we read the descriptor at DESC_HEAD into the staging
// register, one at a time, and check it; DESC_HEAD moves on with its last beat. A
// bad count or a read error halts the engine and frees the stage. Any other
// descriptor waits there until the sequencer gives it a ticket, which starts the
// next read. The sequencer keeps epochs, coefficient sets, banks and tickets, and
// the record unit keeps the ensembles from ticket to record.
module cbf_desc
  import cbf_pkg::*;
  import cbf_desc_pkg::*;
#(
    parameter int COUNT_W     = 16,
    parameter int EPOCH_QUEUE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  logic                           i_enable,
    input  logic                           i_resume,
    input  addr_t                          i_desc_base,
    input  ring_t                          i_desc_size,
    input  ring_t                          i_desc_tail,
    input  addr_t                          i_cpl_base,
    input  ring_t                          i_cpl_size,
    input  ring_t                          i_cpl_tail,
    input  logic                           i_epoch_start,
    input  logic        [     EPOCH_W-1:0] i_epoch,
    input  coef_table_t                    i_interp_coef,
    output logic                           o_arm_hold,
    output logic                           o_wait_starts,
    output logic                           o_halted,
    output logic                           o_ticket_hold,
    output logic        [HALT_CAUSE_W-1:0] o_halt_cause,
    output logic                           o_busy,
    output ring_t                          o_desc_head,
    output ring_t                          o_cpl_head,
    output logic                           o_irq_record,
    output logic                           o_irq_halt,
    output logic                           o_irq_error,
    output logic                           o_cnt_ensembles,
    output logic                           o_cnt_aborted,
    output logic        [     COUNT_W-1:0] o_cnt_out_sat,

    // Capture
    input logic               i_start,
    input logic               i_epoch_end_valid,
    input logic [EPOCH_W-1:0] i_epoch_end_epoch,
    input logic [  SEQ_W-1:0] i_epoch_end_total,

    // Scheduler
    output logic    o_ticket_valid,
    input  logic    i_ticket_ready,
    output ticket_t o_ticket,
    input  logic    i_done_valid,
    output logic    o_done_ready,
    input  done_t   i_done,
    output logic    o_abort_valid,
    output tag_t    o_abort_tag,

    // Datapath
    output coef_table_t [      1:0] o_coef_set,
    output cfg_bank_t   [      1:0] o_cfg,
    output logic        [      1:0] o_cfg_load,
    input  logic        [      1:0] i_cfg_ready,
    input  logic                    i_sat_valid,
    input  tag_t                    i_sat_tag,
    input  logic        [SAT_W-1:0] i_sat_count,

    // Image port
    output logic                 o_rd_valid,
    input  logic                 i_rd_ready,
    output addr_t                o_rd_addr,
    input  logic                 i_rd_beat_valid,
    input  beat_t                i_rd_beat_data,
    input  logic                 i_rd_beat_error,
    input  logic                 i_rd_beat_last,
    output logic                 o_rec_valid,
    input  logic                 i_rec_ready,
    output addr_t                o_rec_addr,
    output beat_t                o_rec_data,
    input  logic                 i_rec_resp_valid,
    input  logic                 i_rec_resp_error,
    input  logic  [NUM_TAGS-1:0] i_tag_idle,
    input  logic                 i_img_error_valid,
    input  tag_t                 i_img_error_tag
);

  localparam int DESC_SHIFT = $clog2(DESC_BEATS * AXI_DATA_W / 8);

  // Read address add, split so no stage holds more than a 24-bit add
  localparam int ADDR_LO_W = STAGE_ADD_W;
  localparam int ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;

  // Descriptor ring and the stage
  ring_t                  head_r;
  ord_t                   taken_r;
  logic                   stage_busy_r;
  logic                   stage_valid_r;
  ord_t                   stage_ord_r;
  ring_t                  stage_index_r;
  logic                   rd_valid_r;
  addr_t                  rd_addr_r;
  logic                   ring_ready;
  logic                   fetch;
  logic                   rd_take;
  logic                   halted_r;
  ring_t                  head_next;

  // Verdict and stage release
  logic                   verdict_valid;
  logic                   verdict_read_error;
  logic                   verdict_count_ok;
  logic                   verdict_accept;
  cfg_bank_t              stage_desc;
  logic                   stage_irq;
  logic      [WORD_W-1:0] stage_user;
  logic                   stage_take;
  logic                   desc_halt;

  assign ring_ready = i_desc_size != '0 && head_r < i_desc_size && i_desc_tail < i_desc_size
      && head_r != i_desc_tail;
  assign fetch = i_enable && !halted_r && !stage_busy_r && ring_ready;
  assign rd_take = rd_valid_r && i_rd_ready;
  assign head_next = (head_r + 1'b1 == i_desc_size) ? '0 : head_r + 1'b1;
  assign desc_halt = verdict_valid && (verdict_read_error || !verdict_count_ok);

  // Read address halves
  logic                  rd_form_r;
  addr_t                 rd_offset;
  logic  [  ADDR_LO_W:0] rd_addr_lo_r;
  logic  [ADDR_HI_W-1:0] rd_base_hi_r;
  logic  [ADDR_HI_W-1:0] rd_offset_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      taken_r       <= '0;
      stage_busy_r  <= 1'b0;
      stage_valid_r <= 1'b0;
      rd_form_r     <= 1'b0;
      rd_valid_r    <= 1'b0;
    end else begin
      rd_form_r <= fetch;
      if (fetch) begin
        stage_busy_r <= 1'b1;
      end
      if (rd_form_r) begin
        rd_valid_r <= 1'b1;
      end else if (rd_take) begin
        rd_valid_r <= 1'b0;
      end
      if (i_rd_beat_valid && i_rd_beat_last) begin
        head_r  <= head_next;
        taken_r <= taken_r + 1'b1;
      end
      if (verdict_valid) begin
        stage_busy_r  <= !desc_halt;
        stage_valid_r <= !desc_halt;
      end
      if (stage_take) begin
        stage_busy_r  <= 1'b0;
        stage_valid_r <= 1'b0;
      end
    end
  end

  // The read address takes the cycle after the fetch for its high half
  assign rd_offset = addr_t'(head_r) << DESC_SHIFT;

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      rd_addr_lo_r <= (ADDR_LO_W + 1)'(i_desc_base[ADDR_LO_W-1:0])
          + (ADDR_LO_W + 1)'(rd_offset[ADDR_LO_W-1:0]);
      rd_base_hi_r <= i_desc_base[AXI_ADDR_W-1:ADDR_LO_W];
      rd_offset_hi_r <= rd_offset[AXI_ADDR_W-1:ADDR_LO_W];
      stage_ord_r <= taken_r;
      stage_index_r <= head_r;
    end
    if (rd_form_r) begin
      rd_addr_r <= {
        rd_base_hi_r + rd_offset_hi_r + ADDR_HI_W'(rd_addr_lo_r[ADDR_LO_W]),
        rd_addr_lo_r[ADDR_LO_W-1:0]
      };
    end
  end

  assign o_rd_valid  = rd_valid_r;
  assign o_rd_addr   = rd_addr_r;
  assign o_desc_head = head_r;

  // Parse and checks
  cbf_desc_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_beat_valid   (i_rd_beat_valid),
      .i_beat_data    (i_rd_beat_data),
      .i_beat_error   (i_rd_beat_error),
      .i_beat_last    (i_rd_beat_last),
      .o_verdict_valid(verdict_valid),
      .o_read_error   (verdict_read_error),
      .o_count_ok     (verdict_count_ok),
      .o_accept       (verdict_accept),
      .o_desc         (stage_desc),
      .o_irq          (stage_irq),
      .o_user         (stage_user)
  );

  // Ring tail as a descriptor ordinal, for the epoch ends. Head and taken count move
  // together, so each stage sees one consistent pair.
  localparam int DIFF_W = RING_W + 1;

  logic  [DIFF_W-1:0] tail_diff_r;
  logic               tail_ring_ok_r;
  ring_t              tail_size_r;
  ord_t               tail_taken_r;
  ring_t              tail_remain_r;
  ord_t               tail_taken_2_r;
  ord_t               tail_ord_r;

  always_ff @(posedge i_clk) begin
    tail_diff_r    <= DIFF_W'(i_desc_tail) - DIFF_W'(head_r);
    tail_ring_ok_r <= i_desc_size != '0 && head_r < i_desc_size && i_desc_tail < i_desc_size;
    tail_size_r    <= i_desc_size;
    tail_taken_r   <= taken_r;

    if (!tail_ring_ok_r) begin
      tail_remain_r <= '0;
    end else if (tail_diff_r[DIFF_W-1]) begin
      tail_remain_r <= RING_W'(tail_diff_r) + tail_size_r;
    end else begin
      tail_remain_r <= RING_W'(tail_diff_r);
    end
    tail_taken_2_r <= tail_taken_r;

    tail_ord_r <= tail_taken_2_r + ord_t'(tail_remain_r);
  end

  // Epochs, banks and tickets. A halt holds back the staged descriptor too, because a
  // failed record write hands its completion entry back and would otherwise admit it.
  logic      admit;
  logic      admit_staged;
  tag_t      next_tag;
  logic      open_valid;
  ens_info_t open_info;
  logic      bank_free_valid;
  logic      bank_free;
  logic      retire_valid;
  logic      retire_set;
  ord_t      next_ord;

  assign next_ord = stage_busy_r ? stage_ord_r : taken_r;

  cbf_desc_seq #(
      .EPOCH_QUEUE(EPOCH_QUEUE)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stage_valid    (stage_valid_r),
      .i_stage_accept   (verdict_accept),
      .i_stage_desc     (stage_desc),
      .i_stage_index    (stage_index_r),
      .i_stage_irq      (stage_irq),
      .i_stage_user     (stage_user),
      .i_next_ord       (next_ord),
      .i_tail_ord       (tail_ord_r),
      .o_stage_take     (stage_take),
      .i_start          (i_start),
      .i_epoch_end_valid(i_epoch_end_valid),
      .i_epoch_end_epoch(i_epoch_end_epoch),
      .i_epoch_end_total(i_epoch_end_total),
      .i_epoch_start    (i_epoch_start),
      .i_epoch          (i_epoch),
      .i_interp_coef    (i_interp_coef),
      .o_coef_set       (o_coef_set),
      .o_arm_hold       (o_arm_hold),
      .o_wait_starts    (o_wait_starts),
      .i_retire_valid   (retire_valid),
      .i_retire_set     (retire_set),
      .o_cfg            (o_cfg),
      .o_cfg_load       (o_cfg_load),
      .i_cfg_ready      (i_cfg_ready),
      .i_bank_free_valid(bank_free_valid),
      .i_bank_free      (bank_free),
      .i_admit          (admit_staged),
      .i_next_tag       (next_tag),
      .o_open_valid     (open_valid),
      .o_open_info      (open_info),
      .o_ticket_valid   (o_ticket_valid),
      .i_ticket_ready   (i_ticket_ready),
      .o_ticket         (o_ticket)
  );

  // Ensembles and records. The image port registers the record response, so the
  // record unit and the halt take it straight from the port.
  logic record_error;

  cbf_desc_record u_record (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cpl_base       (i_cpl_base),
      .i_cpl_size       (i_cpl_size),
      .i_cpl_tail       (i_cpl_tail),
      .o_cpl_head       (o_cpl_head),
      .o_admit          (admit),
      .o_next_tag       (next_tag),
      .i_open_valid     (open_valid),
      .i_open_info      (open_info),
      .o_busy           (o_busy),
      .i_done_valid     (i_done_valid),
      .o_done_ready     (o_done_ready),
      .i_done           (i_done),
      .o_abort_valid    (o_abort_valid),
      .o_abort_tag      (o_abort_tag),
      .o_bank_free_valid(bank_free_valid),
      .o_bank_free      (bank_free),
      .o_retire_valid   (retire_valid),
      .o_retire_set     (retire_set),
      .i_sat_valid      (i_sat_valid),
      .i_sat_tag        (i_sat_tag),
      .i_sat_count      (i_sat_count),
      .i_tag_idle       (i_tag_idle),
      .i_img_error_valid(i_img_error_valid),
      .i_img_error_tag  (i_img_error_tag),
      .o_rec_valid      (o_rec_valid),
      .i_rec_ready      (i_rec_ready),
      .o_rec_addr       (o_rec_addr),
      .o_rec_data       (o_rec_data),
      .i_rec_resp_valid (i_rec_resp_valid),
      .i_rec_resp_error (i_rec_resp_error),
      .o_record_error   (record_error),
      .o_irq_record     (o_irq_record),
      .o_irq_error      (o_irq_error),
      .o_cnt_ensembles  (o_cnt_ensembles),
      .o_cnt_aborted    (o_cnt_aborted)
  );

  // Halt; the latest halt sets the cause, and RESUME loses to a halt in its cycle
  logic [HALT_CAUSE_W-1:0] halt_cause_r;
  logic                    halt_event;
  logic                    halted_nxt;
  logic                    rec_failed;
  logic                    ticket_hold_r;

  assign halt_event = desc_halt || record_error;
  assign halted_nxt = halt_event || (halted_r && !i_resume);
  assign rec_failed = i_rec_resp_valid && i_rec_resp_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r     <= 1'b0;
      halt_cause_r <= '0;
      o_irq_halt   <= 1'b0;
    end else begin
      halted_r   <= halted_nxt;
      o_irq_halt <= halt_event;
      if (halt_event) begin
        halt_cause_r <= (desc_halt && !verdict_read_error) ? HALT_BAD_COUNT : HALT_BUS_ERROR;
      end else if (i_resume) begin
        halt_cause_r <= '0;
      end
    end
  end

  // Tickets are held from the second cycle after a failed record response's
  // handshake at the image port, one cycle ahead of HALTED, so that no ensemble starts
  // once the record unit has taken that response. The hold leaves this unit from a
  // flop because the scheduler decides on it in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticket_hold_r <= 1'b0;
    end else begin
      ticket_hold_r <= halted_nxt || rec_failed;
    end
  end

  assign o_halted      = halted_r;
  assign o_halt_cause  = halt_cause_r;
  assign admit_staged  = admit && !halted_r;
  assign o_ticket_hold = ticket_hold_r;

  // Saturated pixels counted as they are reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_out_sat <= '0;
    end else begin
      o_cnt_out_sat <= i_sat_valid ? COUNT_W'(i_sat_count) : '0;
    end
  end

  // Assertions

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ))
  else $error("descriptor read changed before it was taken");

  a_verdict_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   verdict_valid |-> stage_busy_r && !stage_valid_r && !rd_form_r && !rd_valid_r)
  else $error("descriptor verdict with no descriptor being read");

  a_take_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_take |-> stage_valid_r)
  else $error("ticket for a descriptor that is not staged");

  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_beat_valid |-> stage_busy_r && !stage_valid_r && !rd_form_r && !rd_valid_r)
  else $error("descriptor beat with no read outstanding");

endmodule
