// Image port: image bursts and completion records on the write channels,
// descriptor reads on the read channels

// Each request stream (image AW, image W, record, descriptor read) enters through a
// skid entry, so every ready we return is a flop. Behind the skids, image bursts and
// records are arbitrated per burst, records first, and every burst pushes {record,
// tag} into one queue that the W beats follow and the write responses pop, in order.
// We count the image bursts of each tag from their handshake at the skid to their
// response; a tag reads idle one cycle after the error report of its last response,
// so the engine has taken the error before it may write the tag's record. Descriptor
// reads are 8-beat bursts on one ID, and a response with nothing outstanding is
// dropped.
module cbf_axi_img
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
#(
    parameter  int WRITE_QUEUE = 16,
    parameter  int READ_QUEUE  = 2,
    localparam int NUM_TAGS    = 1 << TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Image bursts from the datapath
    input  logic                  i_img_aw_valid,
    output logic                  o_img_aw_ready,
    input  addr_t                 i_img_aw_addr,
    input  logic  [AXI_LEN_W-1:0] i_img_aw_len,
    input  tag_t                  i_img_aw_tag,
    input  logic                  i_img_aw_final,
    input  logic                  i_img_w_valid,
    output logic                  o_img_w_ready,
    input  beat_t                 i_img_w_data,
    input  logic                  i_img_w_last,

    // Image bursts per tag
    output logic [NUM_TAGS-1:0] o_tag_idle,
    output logic                o_img_error_valid,
    output tag_t                o_img_error_tag,

    // Completion records, one beat each
    input  logic  i_rec_valid,
    output logic  o_rec_ready,
    input  addr_t i_rec_addr,
    input  beat_t i_rec_data,
    output logic  o_rec_resp_valid,
    output logic  o_rec_resp_error,

    // Descriptor reads
    input  logic  i_rd_valid,
    output logic  o_rd_ready,
    input  addr_t i_rd_addr,
    output logic  o_rd_beat_valid,
    output beat_t o_rd_beat_data,
    output logic  o_rd_beat_error,
    output logic  o_rd_beat_last,

    // AXI4 write address
    output logic    o_awvalid,
    input  logic    i_awready,
    output axi_aw_t o_aw,

    // AXI4 write data
    output logic   o_wvalid,
    input  logic   i_wready,
    output axi_w_t o_w,

    // AXI4 write response
    input  logic   i_bvalid,
    output logic   o_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // One ID is used, so the returned ID is only checked; SLVERR and DECERR both set
    // the upper response bit
    input  axi_b_t i_b,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read address
    output logic    o_arvalid,
    input  logic    i_arready,
    output axi_ar_t o_ar,

    // AXI4 read data
    input  logic   i_rvalid,
    output logic   o_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_r_t i_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WQ_W = $clog2(WRITE_QUEUE);
  localparam int WQ_COUNT_W = $clog2(WRITE_QUEUE + 1);
  localparam int RQ_COUNT_W = $clog2(READ_QUEUE + 1);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_W = $clog2(PAGE_BYTES);
  localparam int RECORD_ALIGN_W = $clog2(RECORD_BYTES);
  localparam int DESC_ALIGN_W = $clog2(DESC_BEATS * BEAT_BYTES);
  localparam int RESP_ERROR = 1;

  typedef logic [WQ_W-1:0] wq_ptr_t;
  typedef logic [WQ_COUNT_W-1:0] wq_count_t;
  typedef logic [RQ_COUNT_W-1:0] rq_count_t;

  initial begin
    if (WRITE_QUEUE < 2 || WRITE_QUEUE != 2 ** WQ_W) $error("WRITE_QUEUE must be a power of two");
    if (READ_QUEUE < 1) $error("READ_QUEUE must be at least 1");
  end

  // Fixed request attributes
  assign o_aw.size  = 3'($clog2(BEAT_BYTES));
  assign o_aw.burst = 2'b01;
  assign o_aw.id    = '0;
  assign o_aw.lock  = 1'b0;
  assign o_aw.cache = 4'b0011;
  assign o_aw.prot  = 3'b000;
  assign o_aw.qos   = 4'd0;
  assign o_w.strb   = '1;
  assign o_ar.size  = 3'($clog2(BEAT_BYTES));
  assign o_ar.burst = 2'b01;
  assign o_ar.id    = '0;
  assign o_ar.lock  = 1'b0;
  assign o_ar.cache = 4'b0011;
  assign o_ar.prot  = 3'b000;
  assign o_ar.qos   = 4'd0;
  assign o_ar.len   = AXI_LEN_W'(DESC_BEATS - 1);

  // Response channels are ready from the cycle after reset
  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_bready = ready_r && i_rst_n;
  assign o_rready = ready_r && i_rst_n;

  // Request skids. The ready of a stream is a flop that reads set while its skid
  // entry is free, and a request passes straight through while the entry is empty.
  logic                  img_aw_ready_r;
  logic                  img_aw_skid_r;
  addr_t                 img_aw_addr_r;
  logic  [AXI_LEN_W-1:0] img_aw_len_r;
  tag_t                  img_aw_tag_r;
  logic                  img_aw_in;
  logic                  img_aw_valid;
  addr_t                 img_aw_addr;
  logic  [AXI_LEN_W-1:0] img_aw_len;
  tag_t                  img_aw_tag;
  logic                  img_aw_skid_nxt;

  logic                  img_w_ready_r;
  logic                  img_w_skid_r;
  beat_t                 img_w_data_r;
  logic                  img_w_last_r;
  logic                  img_w_in;
  logic                  img_w_valid;
  beat_t                 img_w_data;
  logic                  img_w_last;
  logic                  img_w_skid_nxt;

  logic                  rec_ready_r;
  logic                  rec_skid_r;
  addr_t                 rec_addr_r;
  beat_t                 rec_beat_r;
  logic                  rec_in;
  logic                  rec_valid;
  addr_t                 rec_addr;
  beat_t                 rec_beat;
  logic                  rec_skid_nxt;

  logic                  rd_ready_r;
  logic                  rd_skid_r;
  addr_t                 rd_addr_r;
  logic                  rd_in;
  logic                  rd_valid;
  addr_t                 rd_addr;
  logic                  rd_skid_nxt;

  // Takes behind the skids
  logic                  img_take;
  logic                  img_w_take;
  logic                  rec_take;
  logic                  rd_take;

  assign img_aw_in       = i_img_aw_valid && img_aw_ready_r;
  assign img_aw_valid    = img_aw_skid_r || img_aw_in;
  assign img_aw_addr     = img_aw_skid_r ? img_aw_addr_r : i_img_aw_addr;
  assign img_aw_len      = img_aw_skid_r ? img_aw_len_r : i_img_aw_len;
  assign img_aw_tag      = img_aw_skid_r ? img_aw_tag_r : i_img_aw_tag;
  assign img_aw_skid_nxt = img_aw_valid && !img_take;

  assign img_w_in        = i_img_w_valid && img_w_ready_r;
  assign img_w_valid     = img_w_skid_r || img_w_in;
  assign img_w_data      = img_w_skid_r ? img_w_data_r : i_img_w_data;
  assign img_w_last      = img_w_skid_r ? img_w_last_r : i_img_w_last;
  assign img_w_skid_nxt  = img_w_valid && !img_w_take;

  assign rec_in          = i_rec_valid && rec_ready_r;
  assign rec_valid       = rec_skid_r || rec_in;
  assign rec_addr        = rec_skid_r ? rec_addr_r : i_rec_addr;
  assign rec_beat        = rec_skid_r ? rec_beat_r : i_rec_data;
  assign rec_skid_nxt    = rec_valid && !rec_take;

  assign rd_in           = i_rd_valid && rd_ready_r;
  assign rd_valid        = rd_skid_r || rd_in;
  assign rd_addr         = rd_skid_r ? rd_addr_r : i_rd_addr;
  assign rd_skid_nxt     = rd_valid && !rd_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      img_aw_skid_r  <= 1'b0;
      img_aw_ready_r <= 1'b0;
      img_w_skid_r   <= 1'b0;
      img_w_ready_r  <= 1'b0;
      rec_skid_r     <= 1'b0;
      rec_ready_r    <= 1'b0;
      rd_skid_r      <= 1'b0;
      rd_ready_r     <= 1'b0;
    end else begin
      img_aw_skid_r  <= img_aw_skid_nxt;
      img_aw_ready_r <= !img_aw_skid_nxt;
      img_w_skid_r   <= img_w_skid_nxt;
      img_w_ready_r  <= !img_w_skid_nxt;
      rec_skid_r     <= rec_skid_nxt;
      rec_ready_r    <= !rec_skid_nxt;
      rd_skid_r      <= rd_skid_nxt;
      rd_ready_r     <= !rd_skid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!img_aw_skid_r) begin
      img_aw_addr_r <= i_img_aw_addr;
      img_aw_len_r  <= i_img_aw_len;
      img_aw_tag_r  <= i_img_aw_tag;
    end
    if (!img_w_skid_r) begin
      img_w_data_r <= i_img_w_data;
      img_w_last_r <= i_img_w_last;
    end
    if (!rec_skid_r) begin
      rec_addr_r <= i_rec_addr;
      rec_beat_r <= i_rec_data;
    end
    if (!rd_skid_r) begin
      rd_addr_r <= i_rd_addr;
    end
  end

  assign o_img_aw_ready = img_aw_ready_r;
  assign o_img_w_ready  = img_w_ready_r;
  assign o_rec_ready    = rec_ready_r;
  assign o_rd_ready     = rd_ready_r;

  // Burst queue: W order from the tail to the W pointer, responses to the B pointer
  logic      [WRITE_QUEUE-1:0] q_record_r;
  tag_t      [WRITE_QUEUE-1:0] q_tag_r;
  wq_ptr_t                     q_tail_r;
  wq_ptr_t                     q_w_r;
  wq_ptr_t                     q_b_r;
  wq_count_t                   q_held_r;
  wq_count_t                   q_wait_w_r;

  // Address channel and arbitration
  logic                        awvalid_r;
  addr_t                       awaddr_r;
  logic      [  AXI_LEN_W-1:0] awlen_r;
  logic                        aw_free;
  logic                        rec_offer;
  logic                        aw_push;
  logic                        aw_issue;
  logic                        rec_held_r;
  beat_t                       rec_data_r;

  assign aw_free   = (!awvalid_r || i_awready) && q_held_r != wq_count_t'(WRITE_QUEUE) && i_rst_n;
  assign rec_offer = rec_valid && !rec_held_r;
  assign rec_take  = rec_offer && aw_free;
  assign img_take  = img_aw_valid && aw_free && !rec_offer;
  assign aw_push   = rec_take || img_take;
  assign aw_issue  = awvalid_r && i_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_push) begin
      awvalid_r <= 1'b1;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_push) begin
      awaddr_r <= rec_take ? rec_addr : img_aw_addr;
      awlen_r  <= rec_take ? '0 : img_aw_len;
    end
    if (rec_take) begin
      rec_data_r <= rec_beat;
    end
    if (aw_push) begin
      q_record_r[q_tail_r] <= rec_take;
      q_tag_r[q_tail_r]    <= img_aw_tag;
    end
  end

  assign o_awvalid = awvalid_r && i_rst_n;
  assign o_aw.addr = awaddr_r;
  assign o_aw.len  = awlen_r;

  // Write data in burst order
  logic  wvalid_r;
  beat_t wdata_r;
  logic  wlast_r;
  logic  w_free;
  logic  w_pending;
  logic  w_head_record;
  logic  rec_w_load;
  logic  w_done;

  assign w_free = !wvalid_r || i_wready;
  assign w_pending = q_wait_w_r != '0;
  assign w_head_record = q_record_r[q_w_r];
  assign img_w_take = img_w_valid && w_pending && !w_head_record && w_free;
  assign rec_w_load = w_pending && w_head_record && w_free && i_rst_n;
  assign w_done = rec_w_load || (img_w_take && img_w_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r   <= 1'b0;
      wlast_r    <= 1'b0;
      rec_held_r <= 1'b0;
    end else begin
      if (img_w_take || rec_w_load) begin
        wvalid_r <= 1'b1;
        wlast_r  <= rec_w_load || img_w_last;
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end
      if (rec_take) begin
        rec_held_r <= 1'b1;
      end else if (rec_w_load) begin
        rec_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (img_w_take || rec_w_load) begin
      wdata_r <= rec_w_load ? rec_data_r : img_w_data;
    end
  end

  assign o_wvalid = wvalid_r && i_rst_n;
  assign o_w.data = wdata_r;
  assign o_w.last = wlast_r;

  // Write responses, in burst order
  wq_count_t aw_issued_r;
  logic      b_take;
  logic      b_stray;
  logic      b_record;
  tag_t      b_tag;
  logic      b_error;

  assign b_take   = i_bvalid && o_bready && aw_issued_r != '0;
  assign b_stray  = i_bvalid && o_bready && aw_issued_r == '0;
  assign b_record = q_record_r[q_b_r];
  assign b_tag    = q_tag_r[q_b_r];
  assign b_error  = i_b.resp[RESP_ERROR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_tail_r    <= '0;
      q_w_r       <= '0;
      q_b_r       <= '0;
      q_held_r    <= '0;
      q_wait_w_r  <= '0;
      aw_issued_r <= '0;
    end else begin
      if (aw_push) begin
        q_tail_r <= q_tail_r + 1'b1;
      end
      if (w_done) begin
        q_w_r <= q_w_r + 1'b1;
      end
      if (b_take) begin
        q_b_r <= q_b_r + 1'b1;
      end
      q_held_r    <= q_held_r + wq_count_t'(aw_push) - wq_count_t'(b_take);
      q_wait_w_r  <= q_wait_w_r + wq_count_t'(aw_push) - wq_count_t'(w_done);
      aw_issued_r <= aw_issued_r + wq_count_t'(aw_issue) - wq_count_t'(b_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_img_error_valid <= 1'b0;
    end else begin
      o_img_error_valid <= b_take && !b_record && b_error;
    end
  end

  always_ff @(posedge i_clk) begin
    o_img_error_tag <= b_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec_resp_valid <= 1'b0;
    end else begin
      o_rec_resp_valid <= b_take && b_record;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rec_resp_error <= b_error;
  end

  // Image bursts outstanding per tag, counted from the skid's handshake. A tag is idle
  // when its count was zero in this cycle and the one before.
  localparam int TAG_COUNT_W = $clog2(WRITE_QUEUE + 2);

  typedef logic [TAG_COUNT_W-1:0] tag_count_t;

  tag_count_t [NUM_TAGS-1:0] tag_count_r;
  tag_count_t [NUM_TAGS-1:0] tag_count_nxt;
  logic       [NUM_TAGS-1:0] tag_idle_r;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_count_nxt[t] = tag_count_r[t]
          + tag_count_t'(img_aw_in && i_img_aw_tag == tag_t'(t))
          - tag_count_t'(b_take && !b_record && b_tag == tag_t'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_count_r <= '0;
      tag_idle_r  <= '1;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_count_r[t] <= tag_count_nxt[t];
        tag_idle_r[t]  <= tag_count_r[t] == '0 && tag_count_nxt[t] == '0;
      end
    end
  end

  assign o_tag_idle = tag_idle_r;

  // Descriptor reads
  logic      arvalid_r;
  addr_t     araddr_r;
  rq_count_t rd_held_r;
  rq_count_t rd_issued_r;
  logic      ar_issue;
  logic      r_take;
  logic      r_stray;
  logic      r_end;

  assign rd_take = rd_valid && (!arvalid_r || i_arready) && rd_held_r != rq_count_t'(READ_QUEUE);
  assign ar_issue = arvalid_r && i_arready;
  assign r_take = i_rvalid && o_rready && rd_issued_r != '0;
  assign r_stray = i_rvalid && o_rready && rd_issued_r == '0;
  assign r_end = r_take && i_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r   <= 1'b0;
      rd_held_r   <= '0;
      rd_issued_r <= '0;
    end else begin
      if (rd_take) begin
        arvalid_r <= 1'b1;
      end else if (i_arready) begin
        arvalid_r <= 1'b0;
      end
      rd_held_r   <= rd_held_r + rq_count_t'(rd_take) - rq_count_t'(r_end);
      rd_issued_r <= rd_issued_r + rq_count_t'(ar_issue) - rq_count_t'(r_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      araddr_r <= rd_addr;
    end
  end

  assign o_arvalid = arvalid_r && i_rst_n;
  assign o_ar.addr = araddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_beat_valid <= 1'b0;
    end else begin
      o_rd_beat_valid <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      o_rd_beat_data  <= i_r.data;
      o_rd_beat_error <= i_r.resp[RESP_ERROR];
      o_rd_beat_last  <= i_r.last;
    end
  end

  // Assertions

  // Requests hold until accepted, and nothing is offered or accepted in reset
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_aw.addr
  ) && $stable(
      o_aw.len
  ))
  else $error("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_w.data
  ) && $stable(
      o_w.last
  ))
  else $error("W changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_ar.addr
  ))
  else $error("AR changed before it was accepted");

  a_reset_quiet :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_awvalid && !o_wvalid && !o_arvalid && !o_bready && !o_rready)
  else $error("AXI valid or ready in reset");

  // Request readies are flops, low from the first edge of a reset
  a_reset_ready :
  assert property (@(posedge i_clk)
                   !i_rst_n |=> !o_img_aw_ready && !o_img_w_ready && !o_rec_ready && !o_rd_ready)
  else $error("request ready in the cycle after a reset");

  // A skid entry is taken only while its ready is set, and a full entry drops the ready
  a_skid_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(img_aw_skid_r && img_aw_ready_r) && !(img_w_skid_r && img_w_ready_r)
                   && !(rec_skid_r && rec_ready_r) && !(rd_skid_r && rd_ready_r))
  else $error("request skid full with its ready set");

  // A full skid entry holds its request until the arbitration or the read side takes it
  a_img_aw_skid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   img_aw_skid_r && !img_take |=> img_aw_skid_r
                   && $stable(
      {img_aw_addr_r, img_aw_len_r, img_aw_tag_r}
  ))
  else $error("image AW skid entry changed before it was taken");

  a_img_w_skid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   img_w_skid_r && !img_w_take |=> img_w_skid_r
                   && $stable(
      {img_w_data_r, img_w_last_r}
  ))
  else $error("image W skid entry changed before it was taken");

  a_rec_skid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_skid_r && !rec_take |=> rec_skid_r && $stable(
      {rec_addr_r, rec_beat_r}
  ))
  else $error("record skid entry changed before it was taken");

  a_rd_skid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_skid_r && !rd_take |=> rd_skid_r && $stable(
      rd_addr_r
  ))
  else $error("descriptor read skid entry changed before it was taken");

  // Responses belong to outstanding bursts on ID 0
  a_b_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_stray)
  else $error("write response with no burst outstanding, dropped");

  a_r_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_stray)
  else $error("read beat with no burst outstanding, dropped");

  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> i_b.id == '0)
  else $error("write response on an unused ID");

  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> i_r.id == '0)
  else $error("read beat on an unused ID");

  // Queue bounds and tag counts
  a_queue_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   q_held_r <= wq_count_t'(WRITE_QUEUE) && q_wait_w_r <= q_held_r
                   && aw_issued_r <= q_held_r && rd_issued_r <= rd_held_r)
  else $error("image port queue count out of range");

  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_take && !b_record |-> tag_count_r[b_tag] != '0)
  else $error("image response for a tag with no burst outstanding");

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_w_load |-> rec_held_r)
  else $error("record beat due with no record held");

  // Bursts stay inside one 4 KiB page and records and descriptors are aligned
  a_image_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   img_aw_in |-> i_img_aw_len < AXI_LEN_W'(MAX_BURST)
                   && int'(i_img_aw_addr[PAGE_W-1:0]) + (int'(i_img_aw_len) + 1) * BEAT_BYTES
                   <= PAGE_BYTES && i_img_aw_addr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("image burst crosses a 4 KiB page or is misaligned");

  a_record_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_in |-> i_rec_addr[RECORD_ALIGN_W-1:0] == '0)
  else $error("record address not aligned");

  a_desc_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_in |-> i_rd_addr[DESC_ALIGN_W-1:0] == '0)
  else $error("descriptor address not aligned");

  // Image W beats match their burst length
  logic [WRITE_QUEUE-1:0][AXI_LEN_W-1:0] q_len_r;
  logic [AXI_LEN_W-1:0] w_beat_r;

  always_ff @(posedge i_clk) begin
    if (img_take) begin
      q_len_r[q_tail_r] <= img_aw_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (img_w_take) begin
      w_beat_r <= img_w_last ? '0 : w_beat_r + 1'b1;
    end
  end

  a_w_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   img_w_take |-> img_w_last == (w_beat_r == q_len_r[q_w_r]))
  else $error("image burst with the wrong number of W beats");

  // No image burst of a tag follows its ensemble's final burst until the tag is idle
  logic [NUM_TAGS-1:0] final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (img_aw_in && i_img_aw_final && i_img_aw_tag == tag_t'(t)) begin
          final_r[t] <= 1'b1;
        end else if (o_tag_idle[t]) begin
          final_r[t] <= 1'b0;
        end
      end
    end
  end

  a_after_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) img_aw_in |-> !final_r[i_img_aw_tag])
  else $error("image burst after the final burst of its ensemble");

endmodule
