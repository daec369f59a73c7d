// Descriptor engine and image port testbench top; the C++ side does the rest

module tb_desc;
  import cbf_pkg::*;
  import cbf_axi_pkg::*;

  localparam int NUM_OUTPUTS = 54;
  localparam int NUM_INPUTS = 44;
  localparam int CFG_W = $bits(cfg_bank_t);
  localparam int COEF_BITS = $bits(coef_table_t);
  localparam int COUNT_W = 16;
  localparam int SAT_W = $clog2(2 * NUM_DEPTHS + 1);
  localparam int NUM_TAGS = 1 << TAG_W;

  import "DPI-C" function void desc_init(
    input int seed,
    input int channels,
    input int depths,
    input int cfg_bits,
    input int verbose
  );
  import "DPI-C" function int desc_step(
    input bit [32*NUM_OUTPUTS-1:0] out_bits,
    input bit [AXI_DATA_W-1:0] wdata,
    input bit [2*CFG_W-1:0] cfg,
    input bit [2*COEF_BITS-1:0] coef_set,
    output bit [32*NUM_INPUTS-1:0] in_bits,
    output bit [AXI_DATA_W-1:0] rdata,
    output bit [AXI_DATA_W-1:0] img_wdata,
    output bit [COEF_BITS-1:0] coef
  );

  logic clk;
  logic rst_n;

  // Registers
  logic enable;
  logic resume;
  addr_t desc_base;
  logic [15:0] desc_size;
  logic [15:0] desc_tail;
  addr_t cpl_base;
  logic [15:0] cpl_size;
  logic [15:0] cpl_tail;
  logic epoch_start;
  logic [EPOCH_W-1:0] epoch;
  coef_table_t interp_coef;
  logic arm_hold;
  logic wait_starts;
  logic halted;
  logic ticket_hold;
  logic [2:0] halt_cause;
  logic busy;
  logic [15:0] desc_head;
  logic [15:0] cpl_head;
  logic irq_record;
  logic irq_halt;
  logic irq_error;
  logic cnt_ensembles;
  logic cnt_aborted;
  logic [COUNT_W-1:0] cnt_out_sat;

  // Capture
  logic start;
  logic epoch_end_valid;
  logic [EPOCH_W-1:0] epoch_end_epoch;
  logic [SEQ_W-1:0] epoch_end_total;

  // Scheduler
  logic ticket_valid;
  logic ticket_ready;
  ticket_t ticket;
  logic done_valid;
  logic done_ready;
  done_t done;
  logic abort_valid;
  tag_t abort_tag;

  // Datapath
  coef_table_t [1:0] coef_set;
  cfg_bank_t [1:0] cfg;
  logic [1:0] cfg_load;
  logic [1:0] cfg_ready;
  logic sat_valid;
  tag_t sat_tag;
  logic [SAT_W-1:0] sat_count;
  logic img_aw_valid;
  logic img_aw_ready;
  addr_t img_aw_addr;
  logic [AXI_LEN_W-1:0] img_aw_len;
  tag_t img_aw_tag;
  logic img_aw_final;
  logic img_w_valid;
  logic img_w_ready;
  beat_t img_w_data;
  logic img_w_last;

  // Engine to port
  logic rd_valid;
  logic rd_ready;
  addr_t rd_addr;
  logic rd_beat_valid;
  beat_t rd_beat_data;
  logic rd_beat_error;
  logic rd_beat_last;
  logic rec_valid;
  logic rec_ready;
  addr_t rec_addr;
  beat_t rec_data;
  logic rec_resp_valid;
  logic rec_resp_error;
  logic [NUM_TAGS-1:0] tag_idle;
  logic img_error_valid;
  tag_t img_error_tag;

  // AXI
  logic awvalid;
  logic awready;
  axi_aw_t axi_aw;
  logic wvalid;
  logic wready;
  axi_w_t axi_w;
  logic bvalid;
  logic bready;
  axi_b_t axi_b;
  logic arvalid;
  logic arready;
  axi_ar_t axi_ar;
  logic rvalid;
  logic rready;
  axi_r_t axi_r;

  cbf_desc #(
      .COUNT_W(COUNT_W)
  ) u_desc (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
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
      .o_wait_starts    (wait_starts),
      .o_halted         (halted),
      .o_ticket_hold    (ticket_hold),
      .o_halt_cause     (halt_cause),
      .o_busy           (busy),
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
      .i_epoch_end_total(epoch_end_total),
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
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd_addr        (rd_addr),
      .i_rd_beat_valid  (rd_beat_valid),
      .i_rd_beat_data   (rd_beat_data),
      .i_rd_beat_error  (rd_beat_error),
      .i_rd_beat_last   (rd_beat_last),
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

  cbf_axi_img u_port (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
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
      .i_rd_valid       (rd_valid),
      .o_rd_ready       (rd_ready),
      .i_rd_addr        (rd_addr),
      .o_rd_beat_valid  (rd_beat_valid),
      .o_rd_beat_data   (rd_beat_data),
      .o_rd_beat_error  (rd_beat_error),
      .o_rd_beat_last   (rd_beat_last),
      .o_awvalid        (awvalid),
      .i_awready        (awready),
      .o_aw             (axi_aw),
      .o_wvalid         (wvalid),
      .i_wready         (wready),
      .o_w              (axi_w),
      .i_bvalid         (bvalid),
      .o_bready         (bready),
      .i_b              (axi_b),
      .o_arvalid        (arvalid),
      .i_arready        (arready),
      .o_ar             (axi_ar),
      .i_rvalid         (rvalid),
      .o_rready         (rready),
      .i_r              (axi_r)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int seed;
    int verbose;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    desc_init(seed, NUM_CHANNELS, NUM_DEPTHS, CFG_W, verbose);
  end

  // DUT outputs as the C++ side sees them, one word each
  bit [32*NUM_OUTPUTS-1:0] out_bits;
  bit [32*NUM_INPUTS-1:0] in_bits;
  bit [2*CFG_W-1:0] cfg_bits;
  bit [2*COEF_BITS-1:0] coef_set_bits;
  bit [AXI_DATA_W-1:0] rdata_bits;
  bit [AXI_DATA_W-1:0] img_wdata_bits;
  bit [COEF_BITS-1:0] coef_bits;

  always_comb begin
    out_bits = '0;
    out_bits[0*32+:32] = 32'(awvalid);
    out_bits[1*32+:32] = axi_aw.addr[31:0];
    out_bits[2*32+:32] = 32'(axi_aw.addr[AXI_ADDR_W-1:32]);
    out_bits[3*32+:32] = 32'(axi_aw.len);
    out_bits[4*32+:32] = 32'(axi_aw.size);
    out_bits[5*32+:32] = 32'(axi_aw.burst);
    out_bits[6*32+:32] = 32'(axi_aw.id);
    out_bits[7*32+:32] = 32'(axi_aw.lock);
    out_bits[8*32+:32] = 32'(axi_aw.cache);
    out_bits[9*32+:32] = 32'(axi_aw.prot);
    out_bits[10*32+:32] = 32'(axi_aw.qos);
    out_bits[11*32+:32] = 32'(wvalid);
    out_bits[12*32+:32] = axi_w.strb[31:0];
    out_bits[13*32+:32] = axi_w.strb[63:32];
    out_bits[14*32+:32] = 32'(axi_w.last);
    out_bits[15*32+:32] = 32'(bready);
    out_bits[16*32+:32] = 32'(arvalid);
    out_bits[17*32+:32] = axi_ar.addr[31:0];
    out_bits[18*32+:32] = 32'(axi_ar.addr[AXI_ADDR_W-1:32]);
    out_bits[19*32+:32] = 32'(axi_ar.len);
    out_bits[20*32+:32] = 32'(axi_ar.size);
    out_bits[21*32+:32] = 32'(axi_ar.burst);
    out_bits[22*32+:32] = 32'(axi_ar.id);
    out_bits[23*32+:32] = 32'(axi_ar.lock);
    out_bits[24*32+:32] = 32'(axi_ar.cache);
    out_bits[25*32+:32] = 32'(axi_ar.prot);
    out_bits[26*32+:32] = 32'(axi_ar.qos);
    out_bits[27*32+:32] = 32'(rready);
    out_bits[28*32+:32] = 32'(img_aw_ready);
    out_bits[29*32+:32] = 32'(img_w_ready);
    out_bits[30*32+:32] = 32'(halted);
    out_bits[31*32+:32] = 32'(halt_cause);
    out_bits[32*32+:32] = 32'(busy);
    out_bits[33*32+:32] = 32'(desc_head);
    out_bits[34*32+:32] = 32'(cpl_head);
    out_bits[35*32+:32] = 32'(irq_record);
    out_bits[36*32+:32] = 32'(irq_halt);
    out_bits[37*32+:32] = 32'(irq_error);
    out_bits[38*32+:32] = 32'(cnt_ensembles);
    out_bits[39*32+:32] = 32'(cnt_aborted);
    out_bits[40*32+:32] = 32'(cnt_out_sat);
    out_bits[41*32+:32] = 32'(ticket_valid);
    out_bits[42*32+:32] = 32'(ticket.bank);
    out_bits[43*32+:32] = 32'(ticket.tag);
    out_bits[44*32+:32] = 32'(ticket.epoch);
    out_bits[45*32+:32] = 32'(ticket.seq0);
    out_bits[46*32+:32] = 32'(ticket.num_angles);
    out_bits[47*32+:32] = 32'(ticket.kind);
    out_bits[48*32+:32] = 32'(ticket.seq_limit);
    out_bits[49*32+:32] = 32'(done_ready);
    out_bits[50*32+:32] = 32'(abort_valid);
    out_bits[51*32+:32] = 32'(abort_tag);
    out_bits[52*32+:32] = 32'(cfg_load);
    out_bits[53*32+:32] = 32'(arm_hold);
    cfg_bits = cfg;
    coef_set_bits = coef_set;
  end

  function automatic logic [31:0] word_in(int index);
    return in_bits[index*32+:32];
  endfunction

  // One call per cycle: the C++ side sees this cycle's values and returns the next
  // cycle's drive
  int status;

  initial rst_n = 1'b0;

  // The call's result is needed in the same edge, so it takes a blocking assignment
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    status = desc_step(out_bits, axi_w.data, cfg_bits, coef_set_bits, in_bits, rdata_bits,
                       img_wdata_bits, coef_bits);

    rst_n <= word_in(0) [0];
    enable <= word_in(1) [0];
    resume <= word_in(2) [0];
    desc_base <= {word_in(4) [AXI_ADDR_W-33:0], word_in(3)};
    desc_size <= word_in(5) [15:0];
    desc_tail <= word_in(6) [15:0];
    cpl_base <= {word_in(8) [AXI_ADDR_W-33:0], word_in(7)};
    cpl_size <= word_in(9) [15:0];
    cpl_tail <= word_in(10) [15:0];
    epoch_start <= word_in(11) [0];
    epoch <= word_in(12) [EPOCH_W-1:0];
    interp_coef <= coef_bits;
    start <= word_in(13) [0];
    epoch_end_valid <= word_in(14) [0];
    epoch_end_epoch <= word_in(15) [EPOCH_W-1:0];
    epoch_end_total <= word_in(16) [SEQ_W-1:0];
    ticket_ready <= word_in(17) [0];
    done_valid <= word_in(18) [0];
    done.tag <= word_in(19) [TAG_W-1:0];
    done.status <= status_e'(word_in(20) [3:0]);
    done.dropped <= word_in(21);
    cfg_ready <= word_in(22) [1:0];
    sat_valid <= word_in(23) [0];
    sat_tag <= word_in(24) [TAG_W-1:0];
    sat_count <= word_in(25) [SAT_W-1:0];
    img_aw_valid <= word_in(26) [0];
    img_aw_addr <= {word_in(28) [AXI_ADDR_W-33:0], word_in(27)};
    img_aw_len <= word_in(29) [AXI_LEN_W-1:0];
    img_aw_tag <= word_in(30) [TAG_W-1:0];
    img_aw_final <= word_in(31) [0];
    img_w_valid <= word_in(32) [0];
    img_w_last <= word_in(33) [0];
    img_w_data <= img_wdata_bits;
    awready <= word_in(34) [0];
    wready <= word_in(35) [0];
    bvalid <= word_in(36) [0];
    axi_b.id <= word_in(37) [AXI_ID_W-1:0];
    axi_b.resp <= word_in(38) [1:0];
    arready <= word_in(39) [0];
    rvalid <= word_in(40) [0];
    axi_r.id <= word_in(41) [AXI_ID_W-1:0];
    axi_r.resp <= word_in(42) [1:0];
    axi_r.last <= word_in(43) [0];
    axi_r.data <= rdata_bits;

    if (status == 1) begin
      $display("PASS desc");
      $finish;
    end else if (status == 2) begin
      $fatal(1, "FAIL desc");
    end
  end
  /* verilator lint_on BLKSEQ */

  // Failed record response since reset
  logic record_failed_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_failed_r <= 1'b0;
    end else if (rec_resp_valid && rec_resp_error) begin
      record_failed_r <= 1'b1;
    end
  end

  // From the first cycle after every reset, tickets are held only while halted until a
  // record response fails
  assert property (@(posedge clk) disable iff (!rst_n) !record_failed_r |-> !ticket_hold || halted);

  // Tickets are held whenever halted, and from the second cycle after a failed record
  // response's handshake on the image port, one cycle before HALTED. The image port
  // reports the response in the cycle after its handshake.
  assert property (@(posedge clk) disable iff (!rst_n) halted |-> ticket_hold);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_resp_valid && rec_resp_error |=> ticket_hold ##1 halted);

endmodule
