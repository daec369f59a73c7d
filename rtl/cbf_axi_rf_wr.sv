// RF port write channels

// Beats are written into a circular buffer and become visible to the W channel only
// when their burst is committed, so the beats of an unfinished burst can still be
// taken back. A commit queues the burst's address for AW and its tag for the write
// response. AW and W run independently, and a response is taken only once both the
// address and the last beat of the oldest unanswered burst have been accepted.
module cbf_axi_rf_wr
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
#(
    parameter  int BUF_BEATS       = 2 * FETCH_ROWS * ROW_BEATS,
    parameter  int AW_DEPTH        = 4,
    parameter  int MAX_OUTSTANDING = 16,
    parameter  int TAG_BITS        = 4,
    localparam int COUNT_W         = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beat input; a commit comes with the last beat of its burst
    input  logic                        i_beat_valid,
    input  sample_t [BEAT_CHANNELS-1:0] i_beat_data,
    input  logic                        i_beat_last,
    output logic                        o_beat_room,
    input  logic                        i_discard,
    input  logic                        i_commit_valid,
    input  addr_t                       i_commit_addr,
    input  logic    [    AXI_LEN_W-1:0] i_commit_len,
    input  logic    [     TAG_BITS-1:0] i_commit_tag,
    output logic                        o_commit_ready,

    // Write responses
    output logic                o_resp_valid,
    output logic [TAG_BITS-1:0] o_resp_tag,
    output logic                o_resp_error,

    // Bursts committed and not yet answered
    output logic [COUNT_W-1:0] o_outstanding,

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
    // One ID is used, so the returned ID is only checked. Bit 0 of the response tells
    // OKAY from EXOKAY, and both are a success here.
    input  axi_b_t i_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BUF_W = $clog2(BUF_BEATS);
  localparam int AW_W = $clog2(AW_DEPTH);
  localparam int QUEUE_W = $clog2(MAX_OUTSTANDING);
  localparam int AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int SERIAL_W = QUEUE_W + 1;
  localparam int EXT_W = 16 - SAMPLE_W;

  initial begin
    if (BUF_BEATS != 2 ** BUF_W || AW_DEPTH != 2 ** AW_W || MAX_OUTSTANDING != 2 ** QUEUE_W) begin
      $error("BUF_BEATS, AW_DEPTH and MAX_OUTSTANDING must be powers of two");
    end
    if (BUF_BEATS < FETCH_ROWS * ROW_BEATS) begin
      $error("the beat buffer must hold one whole burst");
    end
  end

  typedef logic [BUF_W:0] ptr_t;
  typedef logic [SERIAL_W-1:0] serial_t;

  // Fixed request attributes
  assign o_aw.size  = 3'($clog2(AXI_DATA_W / 8));
  assign o_aw.burst = 2'b01;
  assign o_aw.id    = '0;
  assign o_aw.lock  = 1'b0;
  assign o_aw.cache = 4'b0011;
  assign o_aw.prot  = 3'b000;
  assign o_aw.qos   = 4'd0;
  assign o_w.strb   = '1;

  // Beat buffer pointers
  // Beats from cm_ptr_r to wr_ptr_r belong to the burst being collected.
  ptr_t                        wr_ptr_r;
  ptr_t                        cm_ptr_r;
  ptr_t                        rd_ptr_r;
  ptr_t                        wr_ptr_inc;
  logic    [    BUF_BEATS-1:0] last_r;
  logic                        rd_take;
  logic                        rd_avail;
  logic                        wvalid_r;
  logic                        wlast_r;
  sample_t [BEAT_CHANNELS-1:0] rd_data;

  assign wr_ptr_inc = wr_ptr_r + 1'b1;
  assign o_beat_room = !(wr_ptr_r[BUF_W] != rd_ptr_r[BUF_W]
                         && wr_ptr_r[BUF_W-1:0] == rd_ptr_r[BUF_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      cm_ptr_r <= '0;
    end else begin
      if (i_discard) begin
        wr_ptr_r <= cm_ptr_r;
      end else if (i_beat_valid) begin
        wr_ptr_r <= wr_ptr_inc;
      end
      if (i_commit_valid) begin
        cm_ptr_r <= wr_ptr_inc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (i_beat_valid) begin
      last_r[wr_ptr_r[BUF_W-1:0]] <= i_beat_last;
    end
  end

  cbf_ram_flop #(
      .WORDS (BUF_BEATS),
      .LANES (BEAT_CHANNELS),
      .LANE_W(SAMPLE_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  ({BEAT_CHANNELS{i_beat_valid}}),
      .i_wr_addr(wr_ptr_r[BUF_W-1:0]),
      .i_wr_data(i_beat_data),
      .i_rd_en  (rd_take),
      .i_rd_addr(rd_ptr_r[BUF_W-1:0]),
      .o_rd_data(rd_data)
  );

  // W channel
  // The buffer's read register is the W data register: a read is made only when
  // the register is empty or its beat is being accepted.
  assign rd_avail = rd_ptr_r != cm_ptr_r;
  assign rd_take  = rd_avail && (!wvalid_r || i_wready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wvalid_r <= 1'b0;
      wlast_r  <= 1'b0;
    end else begin
      if (rd_take) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
        wlast_r  <= last_r[rd_ptr_r[BUF_W-1:0]];
      end
      if (rd_take) begin
        wvalid_r <= 1'b1;
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_w.data = '0;
    for (int c = 0; c < BEAT_CHANNELS; c++) begin
      o_w.data[16*c+:16] = {{EXT_W{rd_data[c][SAMPLE_W-1]}}, rd_data[c]};
    end
  end

  // Valids and ready are gated so that nothing is offered in the first cycle of a reset
  assign o_wvalid = wvalid_r && i_rst_n;
  assign o_w.last = wlast_r;

  // AW queue
  addr_t [AW_DEPTH-1:0] aw_addr_r;
  logic [AW_DEPTH-1:0][AXI_LEN_W-1:0] aw_len_r;
  logic [AW_W-1:0] aw_head_r;
  logic [AW_W-1:0] aw_tail_r;
  logic [AW_COUNT_W-1:0] aw_count_r;
  logic aw_take;

  assign aw_take = o_awvalid && i_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_count_r <= '0;
    end else begin
      if (i_commit_valid) aw_tail_r <= aw_tail_r + 1'b1;
      if (aw_take) aw_head_r <= aw_head_r + 1'b1;
      aw_count_r <= aw_count_r + AW_COUNT_W'(i_commit_valid) - AW_COUNT_W'(aw_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit_valid) begin
      aw_addr_r[aw_tail_r] <= i_commit_addr;
      aw_len_r[aw_tail_r]  <= i_commit_len;
    end
  end

  assign o_awvalid = (aw_count_r != '0) && i_rst_n;
  assign o_aw.addr = aw_addr_r[aw_head_r];
  assign o_aw.len  = aw_len_r[aw_head_r];

  // Response queue, one tag per committed burst
  logic [MAX_OUTSTANDING-1:0][TAG_BITS-1:0] tag_r;
  logic [QUEUE_W-1:0] tag_head_r;
  logic [QUEUE_W-1:0] tag_tail_r;
  logic [COUNT_W-1:0] held_r;
  serial_t aw_done_r;
  serial_t w_done_r;
  serial_t resp_done_r;
  logic bready_r;
  logic resp_due;
  logic b_take;
  logic b_stray;
  logic w_last_take;

  assign o_commit_ready = aw_count_r != AW_COUNT_W'(AW_DEPTH)
                       && held_r != COUNT_W'(MAX_OUTSTANDING);
  assign w_last_take = o_wvalid && i_wready && o_w.last;
  assign resp_due = resp_done_r != aw_done_r && resp_done_r != w_done_r;
  assign b_take = i_bvalid && bready_r && resp_due;
  assign b_stray = i_bvalid && bready_r && !resp_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r    <= 1'b0;
      tag_head_r  <= '0;
      tag_tail_r  <= '0;
      held_r      <= '0;
      aw_done_r   <= '0;
      w_done_r    <= '0;
      resp_done_r <= '0;
    end else begin
      bready_r <= 1'b1;
      if (i_commit_valid) tag_tail_r <= tag_tail_r + 1'b1;
      if (b_take) tag_head_r <= tag_head_r + 1'b1;
      held_r <= held_r + COUNT_W'(i_commit_valid) - COUNT_W'(b_take);
      if (aw_take) aw_done_r <= aw_done_r + 1'b1;
      if (w_last_take) w_done_r <= w_done_r + 1'b1;
      if (b_take) resp_done_r <= resp_done_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit_valid) begin
      tag_r[tag_tail_r] <= i_commit_tag;
    end
  end

  assign o_bready = bready_r && i_rst_n;
  assign o_outstanding = held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_resp_valid <= 1'b0;
    end else begin
      o_resp_valid <= b_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      o_resp_tag   <= tag_r[tag_head_r];
      o_resp_error <= i_b.resp[1];
    end
  end

  // Assertions

  ptr_t    buf_used;
  ptr_t    buf_ready;
  ptr_t    buf_burst;
  serial_t aw_ahead;
  serial_t w_ahead;
  assign buf_used  = wr_ptr_r - rd_ptr_r;
  assign buf_ready = cm_ptr_r - rd_ptr_r;
  assign buf_burst = wr_ptr_inc - cm_ptr_r;
  assign aw_ahead  = aw_done_r - resp_done_r;
  assign w_ahead   = w_done_r - resp_done_r;

  // Both channels hold their transfer until accepted; nothing is offered in reset
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_aw.addr
  ) && $stable(
      o_aw.len
  ))
  else $error("cbf_axi_rf_wr: AW changed before it was accepted");

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_w.data
  ) && $stable(
      o_w.last
  ))
  else $error("cbf_axi_rf_wr: W changed before it was accepted");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_awvalid && !o_wvalid && !o_bready)
  else $error("cbf_axi_rf_wr: valid or ready in reset");

  // Commits follow the rules of the beat buffer
  a_commit_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> o_commit_ready && i_beat_valid && i_beat_last && !i_discard
    && 32'(i_commit_len) + 1 == 32'(buf_burst))
  else $error("cbf_axi_rf_wr: commit does not match the collected beats");

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> o_beat_room && !i_discard)
  else $error("cbf_axi_rf_wr: beat written without room");

  a_burst_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> i_commit_len < AXI_LEN_W'(MAX_BURST)
    && int'(i_commit_addr[11:0]) + (int'(i_commit_len) + 1) * AXI_STRB_W <= 4096
    && i_commit_addr[$clog2(
      AXI_STRB_W
  )-1:0] == '0)
  else $error("cbf_axi_rf_wr: burst crosses 4 KiB or exceeds 16 beats");

  // Pointer and count bounds
  a_buffer_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_used <= ptr_t'(BUF_BEATS) && buf_ready <= buf_used)
  else $error("cbf_axi_rf_wr: beat buffer pointers out of order");

  a_outstanding_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r <= COUNT_W'(MAX_OUTSTANDING) && aw_count_r <= AW_COUNT_W'(AW_DEPTH)
    && 32'(aw_ahead) <= 32'(held_r) && 32'(w_ahead) <= 32'(held_r))
  else $error("cbf_axi_rf_wr: outstanding count out of range");

  // A response with nothing outstanding is dropped
  a_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_stray)
  else $error("cbf_axi_rf_wr: write response with no burst outstanding, dropped");

  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> i_b.id == '0)
  else $error("cbf_axi_rf_wr: write response on an unused ID");

endmodule
