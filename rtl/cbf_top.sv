// Colonia-BF top level. Capture writes every acquisition into the ring in DRAM, the
// descriptor engine turns descriptors into tickets and configuration banks, and the
// tile scheduler walks each ticket through the datapath, which writes the image.
// The RF port is split into its write side (capture) and read side (scheduler), and
// the image port carries image bursts, records and descriptor reads.

module cbf_top
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
(
    // Frame domain
    input  logic                                  i_frame_clk,
    input  logic                                  i_frame_rst_n,
    input  logic                                  i_frame_valid,
    input  logic                                  i_frame_start,
    input  logic      [NUM_CHANNELS*SAMPLE_W-1:0] i_frame_data,

    // Core domain
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,

    // APB4 subordinate
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    input  logic      [APB_ADDR_W-1:0]            i_paddr,
    input  logic      [APB_DATA_W-1:0]            i_pwdata,
    input  logic      [APB_DATA_W/8-1:0]          i_pstrb,
    input  logic      [2:0]                       i_pprot,
    output logic      [APB_DATA_W-1:0]            o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    output logic                                  o_irq,

    // RF port
    output logic                                  o_rf_awvalid,
    input  logic                                  i_rf_awready,
    output addr_t                                 o_rf_awaddr,
    output logic      [AXI_LEN_W-1:0]             o_rf_awlen,
    output logic      [2:0]                       o_rf_awsize,
    output logic      [1:0]                       o_rf_awburst,
    output logic      [AXI_ID_W-1:0]              o_rf_awid,
    output logic                                  o_rf_awlock,
    output logic      [3:0]                       o_rf_awcache,
    output logic      [2:0]                       o_rf_awprot,
    output logic      [3:0]                       o_rf_awqos,
    output logic                                  o_rf_wvalid,
    input  logic                                  i_rf_wready,
    output beat_t                                 o_rf_wdata,
    output logic      [AXI_STRB_W-1:0]            o_rf_wstrb,
    output logic                                  o_rf_wlast,
    input  logic                                  i_rf_bvalid,
    output logic                                  o_rf_bready,
    input  logic      [AXI_ID_W-1:0]              i_rf_bid,
    input  logic      [1:0]                       i_rf_bresp,
    output logic                                  o_rf_arvalid,
    input  logic                                  i_rf_arready,
    output addr_t                                 o_rf_araddr,
    output logic      [AXI_LEN_W-1:0]             o_rf_arlen,
    output logic      [2:0]                       o_rf_arsize,
    output logic      [1:0]                       o_rf_arburst,
    output logic      [AXI_ID_W-1:0]              o_rf_arid,
    output logic                                  o_rf_arlock,
    output logic      [3:0]                       o_rf_arcache,
    output logic      [2:0]                       o_rf_arprot,
    output logic      [3:0]                       o_rf_arqos,
    input  logic                                  i_rf_rvalid,
    output logic                                  o_rf_rready,
    input  logic      [AXI_ID_W-1:0]              i_rf_rid,
    input  beat_t                                 i_rf_rdata,
    input  logic      [1:0]                       i_rf_rresp,
    input  logic                                  i_rf_rlast,

    // Image port
    output logic                                  o_img_awvalid,
    input  logic                                  i_img_awready,
    output addr_t                                 o_img_awaddr,
    output logic      [AXI_LEN_W-1:0]             o_img_awlen,
    output logic      [2:0]                       o_img_awsize,
    output logic      [1:0]                       o_img_awburst,
    output logic      [AXI_ID_W-1:0]              o_img_awid,
    output logic                                  o_img_awlock,
    output logic      [3:0]                       o_img_awcache,
    output logic      [2:0]                       o_img_awprot,
    output logic      [3:0]                       o_img_awqos,
    output logic                                  o_img_wvalid,
    input  logic                                  i_img_wready,
    output beat_t                                 o_img_wdata,
    output logic      [AXI_STRB_W-1:0]            o_img_wstrb,
    output logic                                  o_img_wlast,
    input  logic                                  i_img_bvalid,
    output logic                                  o_img_bready,
    input  logic      [AXI_ID_W-1:0]              i_img_bid,
    input  logic      [1:0]                       i_img_bresp,
    output logic                                  o_img_arvalid,
    input  logic                                  i_img_arready,
    output addr_t                                 o_img_araddr,
    output logic      [AXI_LEN_W-1:0]             o_img_arlen,
    output logic      [2:0]                       o_img_arsize,
    output logic      [1:0]                       o_img_arburst,
    output logic      [AXI_ID_W-1:0]              o_img_arid,
    output logic                                  o_img_arlock,
    output logic      [3:0]                       o_img_arcache,
    output logic      [2:0]                       o_img_arprot,
    output logic      [3:0]                       o_img_arqos,
    input  logic                                  i_img_rvalid,
    output logic                                  o_img_rready,
    input  logic      [AXI_ID_W-1:0]              i_img_rid,
    input  beat_t                                 i_img_rdata,
    input  logic      [1:0]                       i_img_rresp,
    input  logic                                  i_img_rlast
);

  localparam int COUNT_W = 16;
  localparam int RING_W = 16;
  localparam int HALT_CAUSE_W = 3;
  localparam int SAT_W = $clog2(2 * NUM_DEPTHS + 1);
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int RING_COUNT_W = $clog2(NUM_SLOTS + 1);

  // Registers
  logic                                      enable;
  logic                                      arm;
  logic                                      disarm;
  logic                                      resume;
  addr_t                                     acq_base;
  addr_t                                     desc_base;
  logic    [RING_W-1:0]                      desc_size;
  logic    [RING_W-1:0]                      desc_tail;
  addr_t                                     cpl_base;
  logic    [RING_W-1:0]                      cpl_size;
  logic    [RING_W-1:0]                      cpl_tail;
  len_t                                      acq_length;
  sample_t [NUM_CHANNELS-1:0]                offset;
  logic    [NUM_CHANNELS-1:0]                mask;
  coef_t   [NUM_EQ_COEFS-1:0]                eq_coef;
  coef_table_t                               interp_coef;
  logic                                      epoch_start;
  logic    [EPOCH_W-1:0]                     epoch;

  // Capture
  logic                                      armed;
  logic                                      arming;
  logic                                      entry_valid;
  logic                                      entry_ready;
  logic                                      entry_drop;
  logic    [SEQ_W-1:0]                       entry_lost;
  logic                                      entry_row;
  logic                                      entry_first;
  logic                                      entry_last;
  row_t                                      entry_index;
  sample_t [NUM_CHANNELS-1:0]                entry_data;
  logic                                      entry_epoch_end;
  logic    [SEQ_W-1:0]                       entry_seq;
  logic                                      count_valid;
  logic    [COUNT_W-1:0]                     count_sat;
  logic    [COUNT_W-1:0]                     count_ignored;

  // Capture writer
  logic                                      alloc_valid;
  logic    [EPOCH_W-1:0]                     alloc_epoch;
  logic    [SEQ_W-1:0]                       alloc_seq;
  logic                                      alloc_grant;
  logic                                      alloc_drop;
  logic    [SLOT_W-1:0]                      alloc_slot;
  logic                                      complete_valid;
  logic    [SLOT_W-1:0]                      complete_slot;
  len_t                                      complete_length;
  logic    [1:0]                             complete_status;
  logic                                      start;
  logic                                      epoch_end_valid;
  logic    [EPOCH_W-1:0]                     epoch_end_epoch;
  logic    [SEQ_W-1:0]                       epoch_end_count;
  logic                                      cnt_captured;
  logic                                      cnt_drop_ring;
  logic                                      cnt_drop_fifo;
  logic                                      cnt_write_err;
  logic                                      irq_drop;

  // Acquisition ring
  logic                                      ring_move_valid;
  logic    [SEQ_W-1:0]                       ring_move_seq;
  logic                                      ring_move_next_epoch;
  logic    [EPOCH_W-1:0]                     ring_move_epoch;
  logic                                      ring_look_req;
  logic    [SEQ_W-1:0]                       ring_look_seq;
  logic                                      ring_look_valid;
  logic    [SLOT_W-1:0]                      ring_look_slot;
  logic                                      ring_look_seen;
  logic                                      ring_look_hit;
  logic                                      ring_look_ready;
  len_t                                      ring_look_length;
  logic    [1:0]                             ring_look_status;
  logic                                      ring_claim_valid;
  logic    [SLOT_W-1:0]                      ring_claim_slot;
  logic                                      ring_free_valid;
  logic    [SLOT_W-1:0]                      ring_free_slot;
  logic                                      ring_discard_valid;
  logic    [EPOCH_W-1:0]                     ring_discard_epoch;
  logic                                      ring_discard_ready;
  logic                                      ring_discard_done;
  logic    [RING_COUNT_W-1:0]                ring_discard_count;
  logic    [RING_COUNT_W-1:0]                ring_free_count;
  logic                                      ring_refused;

  // Descriptor engine and image port
  logic                                      arm_hold;
  coef_table_t [1:0]                         coef_set;
  logic                                      halted;
  logic                                      ticket_hold;
  logic    [HALT_CAUSE_W-1:0]                halt_cause;
  logic                                      desc_busy;
  logic                                      desc_wait_starts;
  logic    [RING_W-1:0]                      desc_head;
  logic    [RING_W-1:0]                      cpl_head;
  logic                                      irq_record;
  logic                                      irq_halt;
  logic                                      irq_error;
  logic                                      cnt_ensembles;
  logic                                      cnt_aborted;
  logic    [COUNT_W-1:0]                     cnt_out_sat;
  logic                                      ticket_valid;
  logic                                      ticket_ready;
  ticket_t                                   ticket;
  logic                                      done_valid;
  logic                                      done_ready;
  done_t                                     done;
  logic                                      abort_valid;
  tag_t                                      abort_tag;
  cfg_bank_t [1:0]                           cfg;
  logic    [1:0]                             cfg_load;
  logic    [1:0]                             cfg_ready;
  logic                                      desc_rd_valid;
  logic                                      desc_rd_ready;
  addr_t                                     desc_rd_addr;
  logic                                      desc_beat_valid;
  beat_t                                     desc_beat_data;
  logic                                      desc_beat_error;
  logic                                      desc_beat_last;
  logic                                      rec_valid;
  logic                                      rec_ready;
  addr_t                                     rec_addr;
  beat_t                                     rec_data;
  logic                                      rec_resp_valid;
  logic                                      rec_resp_error;
  logic    [NUM_TAGS-1:0]                    tag_idle;
  logic                                      img_error_valid;
  tag_t                                      img_error_tag;

  // Scheduler and datapath
  logic    [1:0][APERTURE:1][THR_W-1:0] thr;
  logic    [1:0][APERTURE:0][DSQ_W-1:0] dsq;
  slope_t  [1:0][MAX_ANGLES-1:0]             slope;
  logic                                      prep_valid;
  logic                                      prep_ready;
  band_t                                     prep_band;
  logic                                      issue_ready;
  logic                                      issue;
  logic                                      wr_valid;
  pos_t                                      wr_pos;
  logic    [ROW_BEAT_W-1:0]                  wr_beat;
  sample_t [BEAT_CHANNELS-1:0]               wr_data;
  logic                                      read_done;
  logic                                      dp_busy;
  logic                                      dp_abort_valid;
  tag_t                                      dp_abort_tag;
  logic                                      credit;
  logic                                      sat_valid;
  tag_t                                      sat_tag;
  logic    [SAT_W-1:0]                       sat_count;
  logic                                      img_aw_valid;
  logic                                      img_aw_ready;
  addr_t                                     img_aw_addr;
  logic    [AXI_LEN_W-1:0]                   img_aw_len;
  tag_t                                      img_aw_tag;
  logic                                      img_aw_final;
  logic                                      img_w_valid;
  logic                                      img_w_ready;
  beat_t                                     img_w_data;
  logic                                      img_w_last;
  logic                                      perf_busy;
  logic                                      perf_starved;
  logic                                      perf_stall_rows;
  logic                                      perf_stall_delay;
  logic                                      perf_stall_out;
  logic                                      perf_idle;
  logic                                      perf_angle;

  cbf_regs #(
      .COUNT_W(COUNT_W)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_enable         (enable),
      .o_arm            (arm),
      .o_disarm         (disarm),
      .o_resume         (resume),
      .i_armed          (armed),
      .i_arming         (arming),
      .i_halted         (halted),
      .i_halt_cause     (halt_cause),
      .i_busy           (desc_busy),
      .i_arm_hold       (arm_hold),
      .i_desc_head      (desc_head),
      .i_cpl_head       (cpl_head),
      .i_irq_record     (irq_record),
      .i_irq_halt       (irq_halt),
      .i_irq_drop       (irq_drop),
      .i_irq_error      (irq_error),
      .i_cnt_captured   (cnt_captured),
      .i_cnt_drop_ring  (COUNT_W'(cnt_drop_ring)),
      .i_cnt_drop_fifo  (COUNT_W'(cnt_drop_fifo)),
      .i_cnt_write_err  (cnt_write_err),
      .i_cnt_out_sat    (cnt_out_sat),
      .i_cnt_ensembles  (cnt_ensembles),
      .i_cnt_aborted    (cnt_aborted),
      .i_perf_busy      (perf_busy),
      .i_perf_starved   (perf_starved),
      .i_perf_angles    (perf_angle),
      .i_perf_stall_rows(perf_stall_rows),
      .i_perf_stall_delay(perf_stall_delay),
      .i_perf_stall_out (perf_stall_out),
      .i_perf_idle      (perf_idle),
      .i_discard_done   (ring_discard_done),
      .i_discard_count  (COUNT_W'(ring_discard_count)),
      .i_acq_free       (ring_free_count),
      .i_count_valid    (count_valid),
      .i_count_ignored  (count_ignored),
      .i_count_sat      (count_sat),
      .o_acq_base       (acq_base),
      .o_desc_base      (desc_base),
      .o_desc_size      (desc_size),
      .o_desc_tail      (desc_tail),
      .o_cpl_base       (cpl_base),
      .o_cpl_size       (cpl_size),
      .o_cpl_tail       (cpl_tail),
      .o_acq_length     (acq_length),
      .o_offset         (offset),
      .o_mask           (mask),
      .o_eq_coef        (eq_coef),
      .o_interp_coef    (interp_coef),
      .o_epoch_start    (epoch_start),
      .o_epoch          (epoch)
  );

  cbf_capture #(
      .COUNT_W(COUNT_W)
  ) u_capture (
      .i_frame_clk      (i_frame_clk),
      .i_frame_rst_n    (i_frame_rst_n),
      .i_frame_valid    (i_frame_valid),
      .i_frame_start    (i_frame_start),
      .i_frame_data     (i_frame_data),
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_arm            (arm),
      .i_arm_go         (epoch_start),
      .i_arm_hold       (arm_hold),
      .i_disarm         (disarm),
      .i_acq_length     (acq_length),
      .i_offset         (offset),
      .i_mask           (mask),
      .i_eq_coef        (eq_coef),
      .o_armed          (armed),
      .o_arming         (arming),
      .o_entry_valid    (entry_valid),
      .i_entry_ready    (entry_ready),
      .o_entry_drop     (entry_drop),
      .o_entry_lost     (entry_lost),
      .o_entry_row      (entry_row),
      .o_entry_first    (entry_first),
      .o_entry_last     (entry_last),
      .o_entry_index    (entry_index),
      .o_entry_data     (entry_data),
      .o_entry_epoch_end(entry_epoch_end),
      .o_entry_seq      (entry_seq),
      .o_count_valid    (count_valid),
      .o_count_sat      (count_sat),
      .o_count_ignored  (count_ignored)
  );

  // Memory port channels, flattened at the ports
  axi_aw_t rf_aw;
  axi_w_t  rf_w;
  axi_b_t  rf_b;
  axi_ar_t rf_ar;
  axi_r_t  rf_r;
  axi_aw_t img_aw;
  axi_w_t  img_w;
  axi_b_t  img_b;
  axi_ar_t img_ar;
  axi_r_t  img_r;

  assign o_rf_awid    = rf_aw.id;
  assign o_rf_awaddr  = rf_aw.addr;
  assign o_rf_awlen   = rf_aw.len;
  assign o_rf_awsize  = rf_aw.size;
  assign o_rf_awburst = rf_aw.burst;
  assign o_rf_awlock  = rf_aw.lock;
  assign o_rf_awcache = rf_aw.cache;
  assign o_rf_awprot  = rf_aw.prot;
  assign o_rf_awqos   = rf_aw.qos;
  assign o_rf_wdata   = rf_w.data;
  assign o_rf_wstrb   = rf_w.strb;
  assign o_rf_wlast   = rf_w.last;
  assign o_rf_arid    = rf_ar.id;
  assign o_rf_araddr  = rf_ar.addr;
  assign o_rf_arlen   = rf_ar.len;
  assign o_rf_arsize  = rf_ar.size;
  assign o_rf_arburst = rf_ar.burst;
  assign o_rf_arlock  = rf_ar.lock;
  assign o_rf_arcache = rf_ar.cache;
  assign o_rf_arprot  = rf_ar.prot;
  assign o_rf_arqos   = rf_ar.qos;
  assign rf_b = '{id: i_rf_bid, resp: i_rf_bresp};
  assign rf_r = '{id: i_rf_rid, data: i_rf_rdata, resp: i_rf_rresp, last: i_rf_rlast};

  assign o_img_awid    = img_aw.id;
  assign o_img_awaddr  = img_aw.addr;
  assign o_img_awlen   = img_aw.len;
  assign o_img_awsize  = img_aw.size;
  assign o_img_awburst = img_aw.burst;
  assign o_img_awlock  = img_aw.lock;
  assign o_img_awcache = img_aw.cache;
  assign o_img_awprot  = img_aw.prot;
  assign o_img_awqos   = img_aw.qos;
  assign o_img_wdata   = img_w.data;
  assign o_img_wstrb   = img_w.strb;
  assign o_img_wlast   = img_w.last;
  assign o_img_arid    = img_ar.id;
  assign o_img_araddr  = img_ar.addr;
  assign o_img_arlen   = img_ar.len;
  assign o_img_arsize  = img_ar.size;
  assign o_img_arburst = img_ar.burst;
  assign o_img_arlock  = img_ar.lock;
  assign o_img_arcache = img_ar.cache;
  assign o_img_arprot  = img_ar.prot;
  assign o_img_arqos   = img_ar.qos;
  assign img_b = '{id: i_img_bid, resp: i_img_bresp};
  assign img_r = '{id: i_img_rid, data: i_img_rdata, resp: i_img_rresp, last: i_img_rlast};

  cbf_capture_writer u_capture_writer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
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
      // Outstanding burst count is for debug only
      /* verilator lint_off PINCONNECTEMPTY */
      .o_outstanding    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_awvalid        (o_rf_awvalid),
      .i_awready        (i_rf_awready),
      .o_aw             (rf_aw),
      .o_wvalid         (o_rf_wvalid),
      .i_wready         (i_rf_wready),
      .o_w              (rf_w),
      .i_bvalid         (i_rf_bvalid),
      .o_bready         (o_rf_bready),
      .i_b              (rf_b)
  );

  cbf_acq_ring u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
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
      .i_move_valid     (ring_move_valid),
      .i_move_seq       (ring_move_seq),
      .i_move_next_epoch(ring_move_next_epoch),
      .i_move_epoch     (ring_move_epoch),
      .i_look_valid     (ring_look_req),
      .i_look_seq       (ring_look_seq),
      .o_look_valid     (ring_look_valid),
      .o_look_slot      (ring_look_slot),
      .o_look_seen      (ring_look_seen),
      .o_look_hit       (ring_look_hit),
      .o_look_ready     (ring_look_ready),
      .o_look_length    (ring_look_length),
      .o_look_status    (ring_look_status),
      .i_claim_valid    (ring_claim_valid),
      .i_claim_slot     (ring_claim_slot),
      .i_free_valid     (ring_free_valid),
      .i_free_slot      (ring_free_slot),
      .i_discard_valid  (ring_discard_valid),
      .i_discard_epoch  (ring_discard_epoch),
      .o_discard_ready  (ring_discard_ready),
      .o_discard_done   (ring_discard_done),
      .o_discard_count  (ring_discard_count),
      .o_free_count     (ring_free_count),
      .o_refused        (ring_refused)
  );

  cbf_desc u_desc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable),
      .i_resume         (resume),
      .i_desc_base      (desc_base),
      .i_desc_size      (desc_size),
      .i_desc_tail      (desc_tail),
      .i_cpl_base       (cpl_base),
      .i_cpl_size       (cpl_size),
      .i_cpl_tail       (cpl_tail),
      .i_epoch_start    (epoch_start),
      .i_epoch          (epoch),
      .i_interp_coef    (interp_coef),
      .o_arm_hold       (arm_hold),
      .o_wait_starts    (desc_wait_starts),
      .o_halted         (halted),
      .o_ticket_hold    (ticket_hold),
      .o_halt_cause     (halt_cause),
      .o_busy           (desc_busy),
      .o_desc_head      (desc_head),
      .o_cpl_head       (cpl_head),
      .o_irq_record     (irq_record),
      .o_irq_halt       (irq_halt),
      .o_irq_error      (irq_error),
      .o_cnt_ensembles  (cnt_ensembles),
      .o_cnt_aborted    (cnt_aborted),
      .o_cnt_out_sat    (cnt_out_sat),
      .i_start          (start),
      .i_epoch_end_valid(epoch_end_valid),
      .i_epoch_end_epoch(epoch_end_epoch),
      .i_epoch_end_total(epoch_end_count),
      .o_ticket_valid   (ticket_valid),
      .i_ticket_ready   (ticket_ready),
      .o_ticket         (ticket),
      .i_done_valid     (done_valid),
      .o_done_ready     (done_ready),
      .i_done           (done),
      .o_abort_valid    (abort_valid),
      .o_abort_tag      (abort_tag),
      .o_coef_set       (coef_set),
      .o_cfg            (cfg),
      .o_cfg_load       (cfg_load),
      .i_cfg_ready      (cfg_ready),
      .i_sat_valid      (sat_valid),
      .i_sat_tag        (sat_tag),
      .i_sat_count      (sat_count),
      .o_rd_valid       (desc_rd_valid),
      .i_rd_ready       (desc_rd_ready),
      .o_rd_addr        (desc_rd_addr),
      .i_rd_beat_valid  (desc_beat_valid),
      .i_rd_beat_data   (desc_beat_data),
      .i_rd_beat_error  (desc_beat_error),
      .i_rd_beat_last   (desc_beat_last),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec_addr       (rec_addr),
      .o_rec_data       (rec_data),
      .i_rec_resp_valid (rec_resp_valid),
      .i_rec_resp_error (rec_resp_error),
      .i_tag_idle       (tag_idle),
      .i_img_error_valid(img_error_valid),
      .i_img_error_tag  (img_error_tag)
  );

  cbf_axi_img u_axi_img (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_img_aw_valid   (img_aw_valid),
      .o_img_aw_ready   (img_aw_ready),
      .i_img_aw_addr    (img_aw_addr),
      .i_img_aw_len     (img_aw_len),
      .i_img_aw_tag     (img_aw_tag),
      .i_img_aw_final   (img_aw_final),
      .i_img_w_valid    (img_w_valid),
      .o_img_w_ready    (img_w_ready),
      .i_img_w_data     (img_w_data),
      .i_img_w_last     (img_w_last),
      .o_tag_idle       (tag_idle),
      .o_img_error_valid(img_error_valid),
      .o_img_error_tag  (img_error_tag),
      .i_rec_valid      (rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec_addr       (rec_addr),
      .i_rec_data       (rec_data),
      .o_rec_resp_valid (rec_resp_valid),
      .o_rec_resp_error (rec_resp_error),
      .i_rd_valid       (desc_rd_valid),
      .o_rd_ready       (desc_rd_ready),
      .i_rd_addr        (desc_rd_addr),
      .o_rd_beat_valid  (desc_beat_valid),
      .o_rd_beat_data   (desc_beat_data),
      .o_rd_beat_error  (desc_beat_error),
      .o_rd_beat_last   (desc_beat_last),
      .o_awvalid        (o_img_awvalid),
      .i_awready        (i_img_awready),
      .o_aw             (img_aw),
      .o_wvalid         (o_img_wvalid),
      .i_wready         (i_img_wready),
      .o_w              (img_w),
      .i_bvalid         (i_img_bvalid),
      .o_bready         (o_img_bready),
      .i_b              (img_b),
      .o_arvalid        (o_img_arvalid),
      .i_arready        (i_img_arready),
      .o_ar             (img_ar),
      .i_rvalid         (i_img_rvalid),
      .o_rready         (o_img_rready),
      .i_r              (img_r)
  );

  cbf_sched u_sched (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (cfg),
      .i_cfg_ready           (cfg_ready),
      .i_thr                 (thr),
      .i_dsq                 (dsq),
      .i_slope               (slope),
      .i_acq_base            (acq_base),
      .i_ticket_valid        (ticket_valid),
      .o_ticket_ready        (ticket_ready),
      .i_ticket              (ticket),
      .i_ticket_hold         (ticket_hold),
      .o_done_valid          (done_valid),
      .i_done_ready          (done_ready),
      .o_done                (done),
      .i_abort_valid         (abort_valid),
      .i_abort_tag           (abort_tag),
      .o_ring_move_valid     (ring_move_valid),
      .o_ring_move_seq       (ring_move_seq),
      .o_ring_move_next_epoch(ring_move_next_epoch),
      .o_ring_move_epoch     (ring_move_epoch),
      .o_ring_look_valid     (ring_look_req),
      .o_ring_look_seq       (ring_look_seq),
      .i_ring_look_valid     (ring_look_valid),
      .i_ring_look_slot      (ring_look_slot),
      .i_ring_look_seen      (ring_look_seen),
      .i_ring_look_hit       (ring_look_hit),
      .i_ring_look_ready     (ring_look_ready),
      .i_ring_look_length    (ring_look_length),
      .i_ring_look_status    (ring_look_status),
      .o_ring_claim_valid    (ring_claim_valid),
      .o_ring_claim_slot     (ring_claim_slot),
      .o_ring_free_valid     (ring_free_valid),
      .o_ring_free_slot      (ring_free_slot),
      .o_ring_discard_valid  (ring_discard_valid),
      .o_ring_discard_epoch  (ring_discard_epoch),
      .i_ring_discard_ready  (ring_discard_ready),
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
      .i_dp_busy             (dp_busy),
      .i_wait_starts         (desc_wait_starts),
      .o_dp_abort_valid      (dp_abort_valid),
      .o_dp_abort_tag        (dp_abort_tag),
      .i_dp_credit           (credit),
      .o_rf_arvalid          (o_rf_arvalid),
      .i_rf_arready          (i_rf_arready),
      .o_rf_ar               (rf_ar),
      .i_rf_rvalid           (i_rf_rvalid),
      .o_rf_rready           (o_rf_rready),
      .i_rf_r                (rf_r),
      .o_perf_busy           (perf_busy),
      .o_perf_starved        (perf_starved),
      .o_perf_stall_rows     (perf_stall_rows),
      .o_perf_stall_delay    (perf_stall_delay),
      .o_perf_stall_out      (perf_stall_out),
      .o_perf_idle           (perf_idle),
      .o_perf_angle          (perf_angle)
  );

  // The tag of an ensemble that has reported done can be reused, so the output
  // stage forgets any abort of it there
  cbf_datapath u_datapath (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_coef_set     (coef_set),
      .i_cfg          (cfg),
      .i_cfg_load     (cfg_load),
      .o_cfg_ready    (cfg_ready),
      .o_thr          (thr),
      .o_dsq          (dsq),
      .o_slope        (slope),
      .i_prep_valid   (prep_valid),
      .o_prep_ready   (prep_ready),
      .i_prep_band    (prep_band),
      .o_issue_ready  (issue_ready),
      .i_issue        (issue),
      .i_wr_valid     (wr_valid),
      .i_wr_pos       (wr_pos),
      .i_wr_beat      (wr_beat),
      .i_wr_data      (wr_data),
      .o_read_done    (read_done),
      .o_busy         (dp_busy),
      .i_abort_valid  (dp_abort_valid),
      .i_abort_tag    (dp_abort_tag),
      .i_done_valid   (done_valid),
      .i_done_ready   (done_ready),
      .i_done_tag     (done.tag),
      .o_credit       (credit),
      .o_sat_valid    (sat_valid),
      .o_sat_tag      (sat_tag),
      .o_sat_count    (sat_count),
      .o_aw_valid     (img_aw_valid),
      .i_aw_ready     (img_aw_ready),
      .o_aw_addr      (img_aw_addr),
      .o_aw_len       (img_aw_len),
      .o_aw_tag       (img_aw_tag),
      .o_aw_final     (img_aw_final),
      .o_w_valid      (img_w_valid),
      .i_w_ready      (img_w_ready),
      .o_w_data       (img_w_data),
      .o_w_last       (img_w_last)
  );

  // Assertions
  a_ring_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ring_refused)
  else $error("acquisition ring refused a request from a unit that does not own the slot");

  // A halted engine starts no ensemble
  a_halt_holds_tickets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   halted && ticket_valid && ticket.kind != ENS_EPOCH |-> !ticket_ready)
  else $error("an ensemble was started while the descriptor engine was halted");

endmodule
