// RF port read channels

// Requests become AR bursts on one ID, so data returns in request order. Each accepted
// request pushes its ensemble tag into an in-order queue that the burst's last beat
// pops, and every returned beat leaves with the tag at the queue head and its error
// flag. At most MAX_OUTSTANDING bursts are held between request and last beat. RREADY
// is high from the first cycle after reset, and a beat that arrives with no burst
// outstanding is dropped.
module cbf_axi_rf_rd
  import cbf_pkg::*;
  import cbf_axi_pkg::*;
#(
    parameter  int MAX_OUTSTANDING = MAX_OUTSTANDING_READS,
    localparam int COUNT_W         = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst requests
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  addr_t                 i_req_addr,
    input  logic  [AXI_LEN_W-1:0] i_req_len,
    input  tag_t                  i_req_tag,

    // Returned beats
    output logic  o_beat_valid,
    output beat_t o_beat_data,
    output tag_t  o_beat_tag,
    output logic  o_beat_error,
    output logic  o_beat_last,

    // AXI4 read address
    output logic    o_arvalid,
    input  logic    i_arready,
    output axi_ar_t o_ar,

    // AXI4 read data
    input  logic   i_rvalid,
    output logic   o_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    // One ID is used, so the returned ID is only checked. SLVERR and DECERR both set
    // the upper response bit.
    input  axi_r_t i_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int QUEUE_W = $clog2(MAX_OUTSTANDING);

  initial begin
    if (MAX_OUTSTANDING != 2 ** QUEUE_W) begin
      $error("MAX_OUTSTANDING must be a power of two");
    end
  end

  // Fixed request attributes
  assign o_ar.size  = 3'($clog2(AXI_DATA_W / 8));
  assign o_ar.burst = 2'b01;
  assign o_ar.id    = '0;
  assign o_ar.lock  = 1'b0;
  assign o_ar.cache = 4'b0011;
  assign o_ar.prot  = 3'b000;
  assign o_ar.qos   = 4'd0;

  // Address channel register
  logic                  arvalid_r;
  addr_t                 araddr_r;
  logic  [AXI_LEN_W-1:0] arlen_r;
  logic  [  COUNT_W-1:0] held_r;
  logic  [  COUNT_W-1:0] issued_r;
  logic                  req_take;
  logic                  ar_take;

  assign o_req_ready = (!arvalid_r || i_arready) && held_r != COUNT_W'(MAX_OUTSTANDING);
  assign req_take = i_req_valid && o_req_ready;
  assign ar_take = arvalid_r && i_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (req_take) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      araddr_r <= i_req_addr;
      arlen_r  <= i_req_len;
    end
  end

  // Gated so that nothing is offered in the first cycle of a reset
  assign o_arvalid = arvalid_r && i_rst_n;
  assign o_ar.addr = araddr_r;
  assign o_ar.len  = arlen_r;

  // Tag queue, one entry per held burst
  tag_t [MAX_OUTSTANDING-1:0] tag_r;
  logic [        QUEUE_W-1:0] tail_r;
  logic [        QUEUE_W-1:0] head_r;
  logic                       rready_r;
  logic                       beat_take;
  logic                       beat_stray;
  logic                       burst_end;

  assign o_rready   = rready_r && i_rst_n;
  assign beat_take  = i_rvalid && rready_r && issued_r != '0;
  assign beat_stray = i_rvalid && rready_r && issued_r == '0;
  assign burst_end  = beat_take && i_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
      tail_r   <= '0;
      head_r   <= '0;
      held_r   <= '0;
      issued_r <= '0;
    end else begin
      rready_r <= 1'b1;
      if (req_take) begin
        tail_r <= tail_r + 1'b1;
      end
      if (burst_end) begin
        head_r <= head_r + 1'b1;
      end
      held_r   <= held_r + COUNT_W'(req_take) - COUNT_W'(burst_end);
      issued_r <= issued_r + COUNT_W'(ar_take) - COUNT_W'(burst_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      tag_r[tail_r] <= i_req_tag;
    end
  end

  // Returned beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
    end else begin
      o_beat_valid <= beat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      o_beat_data  <= i_r.data;
      o_beat_tag   <= tag_r[head_r];
      o_beat_error <= i_r.resp[1];
      o_beat_last  <= i_r.last;
    end
  end

  // Assertions
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_W = $clog2(PAGE_BYTES);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  // The address channel holds its request until accepted, and offers nothing in reset
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_ar.addr
  ) && $stable(
      o_ar.len
  ))
  else $error("AR changed before it was accepted");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_arvalid && !o_rready)
  else $error("AR or RREADY high in the cycle after a reset cycle");

  // Bursts stay within 4 KiB and the queue
  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   req_take |-> i_req_len < AXI_LEN_W'(MAX_BURST)
                   && int'(i_req_addr[PAGE_W-1:0]) + (int'(i_req_len) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("RF read burst crosses a 4 KiB page or is too long");

  a_queue_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   held_r <= COUNT_W'(MAX_OUTSTANDING) && issued_r <= held_r)
  else $error("RF read queue count out of range");

  // Returned beats belong to an outstanding burst on ID 0
  a_r_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_stray)
  else $error("read beat with no burst outstanding, dropped");

  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> i_r.id == '0)
  else $error("read beat on an unused ID");

  // Every burst returns exactly the beats it asked for, so the tag queue stays aligned
  logic [MAX_OUTSTANDING-1:0][AXI_LEN_W-1:0] len_r;
  logic [AXI_LEN_W-1:0] r_beat_r;

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      len_r[tail_r] <= i_req_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_beat_r <= '0;
    end else if (beat_take) begin
      r_beat_r <= i_r.last ? '0 : r_beat_r + 1'b1;
    end
  end

  a_r_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_take |-> i_r.last == (r_beat_r == len_r[head_r]))
  else $error("RF read burst returned the wrong number of beats");

endmodule
