// Two-clock FIFO from the frame domain (write) to the core domain (read). Gray
// pointers cross in three flops. A link handshake (write request, read acknowledge
// and read up) holds both pointers and their synchronizers at zero until both sides
// are out of reset and have seen each other, and drops the link on either side's
// reset. The link state crosses in two flops, one fewer than the pointers, so a side
// always sees its peer leave before the peer's cleared pointer can arrive. When the
// write side resets, the read side first serves the entries it had already seen, then
// clears its own pointer and reports the loss.

module cbf_capture_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32
) (
    // Write side, frame clock
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    output logic             o_wr_link,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    // Read side, core clock
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_link,
    output logic             o_rd_lost,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int LINK_STAGES = 2;
  localparam int PTR_STAGES = LINK_STAGES + 1;
  localparam int SETTLE_W = $clog2(LINK_STAGES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE = SETTLE_W'(LINK_STAGES);

  typedef logic [PTR_W-1:0] ptr_t;

  localparam ptr_t FULL = ptr_t'(DEPTH);

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,  // request low
    WR_REQ  = 2'd1,  // request high, waiting for the acknowledge
    WR_LINK = 2'd2
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_DOWN  = 2'd0,  // after own reset, until the request is seen low
    RD_IDLE  = 2'd1,
    RD_LINK  = 2'd2,
    RD_DRAIN = 2'd3   // writer gone, serving what was already seen
  } rd_state_e;

  function automatic ptr_t bin2gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray2bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  wr_state_e                wr_state_r;
  wr_state_e                wr_state_nxt;
  logic      [SETTLE_W-1:0] wr_settle_r;
  logic                     wr_req_r;
  logic                     wr_ack_seen;
  logic                     wr_up_seen;
  logic                     wr_ptr_clear;
  ptr_t                     wr_ptr_r;
  ptr_t                     wr_gray_r;
  ptr_t                     wr_rd_gray;
  ptr_t                     wr_level;
  logic                     wr_push;

  rd_state_e                rd_state_r;
  rd_state_e                rd_state_nxt;
  logic      [SETTLE_W-1:0] rd_settle_r;
  logic                     rd_ack_r;
  logic                     rd_up_r;
  logic                     rd_req_seen;
  logic                     rd_active;
  logic                     rd_ptr_clear;
  ptr_t                     rd_ptr_r;
  ptr_t                     rd_gray_r;
  ptr_t                     rd_wr_gray;
  ptr_t                     rd_wr_seen_r;
  ptr_t                     rd_level;
  logic                     rd_empty;
  logic                     rd_pop;

  // Write link state
  cbf_sync #(
      .WIDTH (1),
      .STAGES(LINK_STAGES)
  ) u_wr_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_ack_r),
      .o_data (wr_ack_seen)
  );

  cbf_sync #(
      .WIDTH (1),
      .STAGES(LINK_STAGES)
  ) u_wr_up_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_up_r),
      .o_data (wr_up_seen)
  );

  // The acknowledge may read low for LINK_STAGES cycles after reset only because
  // its synchronizer was cleared, so the write side waits that long before trusting it.
  always_comb begin
    wr_state_nxt = wr_state_r;
    case (wr_state_r)
      WR_IDLE: if (wr_settle_r == '0 && !wr_ack_seen && wr_up_seen) wr_state_nxt = WR_REQ;
      WR_REQ: begin
        if (!wr_up_seen) wr_state_nxt = WR_IDLE;
        else if (wr_ack_seen) wr_state_nxt = WR_LINK;
      end
      WR_LINK: if (!wr_ack_seen || !wr_up_seen) wr_state_nxt = WR_IDLE;
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_state_r  <= WR_IDLE;
      wr_settle_r <= SETTLE;
      wr_req_r    <= 1'b0;
    end else begin
      wr_state_r <= wr_state_nxt;
      wr_req_r   <= (wr_state_nxt != WR_IDLE);
      if (wr_settle_r != '0) wr_settle_r <= wr_settle_r - 1'b1;
    end
  end

  assign o_wr_link = (wr_state_r == WR_LINK) && wr_ack_seen && wr_up_seen;

  // Write pointer
  assign wr_ptr_clear = !i_wr_rst_n || (wr_state_r != WR_LINK);

  cbf_sync #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(!wr_ptr_clear),
      .i_data (rd_gray_r),
      .o_data (wr_rd_gray)
  );

  assign wr_level   = wr_ptr_r - gray2bin(wr_rd_gray);
  assign o_wr_ready = o_wr_link && (wr_level != FULL);
  assign wr_push    = i_wr_valid && o_wr_ready;

  always_ff @(posedge i_wr_clk) begin
    if (wr_ptr_clear) begin
      wr_ptr_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_push) begin
      wr_ptr_r  <= wr_ptr_r + 1'b1;
      wr_gray_r <= bin2gray(wr_ptr_r + 1'b1);
    end
  end

  // Storage
  cbf_ram_2clk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_store (
      .i_wr_clk (i_wr_clk),
      .i_wr_en  (wr_push),
      .i_wr_addr(wr_ptr_r[ADDR_W-1:0]),
      .i_wr_data(i_wr_data),
      .i_rd_addr(rd_ptr_r[ADDR_W-1:0]),
      .o_rd_data(o_rd_data)
  );

  // Read link state
  cbf_sync #(
      .WIDTH (1),
      .STAGES(LINK_STAGES)
  ) u_rd_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_req_r),
      .o_data (rd_req_seen)
  );

  always_comb begin
    rd_state_nxt = rd_state_r;
    case (rd_state_r)
      RD_DOWN:  if (rd_settle_r == '0 && !rd_req_seen) rd_state_nxt = RD_IDLE;
      RD_IDLE:  if (rd_req_seen) rd_state_nxt = RD_LINK;
      RD_LINK:  if (!rd_req_seen) rd_state_nxt = RD_DRAIN;
      RD_DRAIN: if (rd_empty) rd_state_nxt = RD_IDLE;
      default:  rd_state_nxt = RD_DOWN;
    endcase
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_state_r  <= RD_DOWN;
      rd_settle_r <= SETTLE;
      rd_ack_r    <= 1'b0;
      rd_up_r     <= 1'b0;
    end else begin
      rd_state_r <= rd_state_nxt;
      rd_ack_r   <= (rd_state_nxt == RD_LINK);
      rd_up_r    <= (rd_state_nxt != RD_DOWN);
      if (rd_settle_r != '0) rd_settle_r <= rd_settle_r - 1'b1;
    end
  end

  assign o_rd_link = (rd_state_r == RD_LINK) && rd_req_seen;
  assign o_rd_lost = (rd_state_r == RD_DRAIN) && rd_empty;
  assign rd_active = (rd_state_r == RD_LINK) || (rd_state_r == RD_DRAIN);

  // Read pointer
  assign rd_ptr_clear = !i_rd_rst_n || !rd_active;

  cbf_sync #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_wr_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n && (rd_state_r == RD_LINK)),
      .i_data (wr_gray_r),
      .o_data (rd_wr_gray)
  );

  // The seen pointer loads only while the link holds, so the cleared pointer of a
  // writer in reset never gets in; in the drain it keeps the last trusted value.
  always_ff @(posedge i_rd_clk) begin
    if (rd_ptr_clear) begin
      rd_wr_seen_r <= '0;
    end else if (o_rd_link) begin
      rd_wr_seen_r <= rd_wr_gray;
    end
  end

  assign rd_empty   = (rd_gray_r == rd_wr_seen_r);
  assign rd_level   = gray2bin(rd_wr_seen_r) - rd_ptr_r;
  assign o_rd_valid = rd_active && !rd_empty;
  assign rd_pop     = o_rd_valid && i_rd_ready;

  always_ff @(posedge i_rd_clk) begin
    if (rd_ptr_clear) begin
      rd_ptr_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_pop) begin
      rd_ptr_r  <= rd_ptr_r + 1'b1;
      rd_gray_r <= bin2gray(rd_ptr_r + 1'b1);
    end
  end

  // Write side rules
  a_wr_not_full :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) i_wr_valid |-> o_wr_ready)
  else $error("capture FIFO written while full or down");

  a_wr_level :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) o_wr_link |-> wr_level <= FULL)
  else $error("capture FIFO write level out of range");

  // The reader may pop several entries in one frame cycle, so here the seen read
  // pointer may advance by more than one step, but never past what was written.
  a_wr_gray_advance :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) o_wr_link && $past(
      o_wr_link
  ) |-> gray2bin(
      wr_rd_gray
  ) - gray2bin(
      $past(wr_rd_gray)
  ) <= $past(
      wr_level
  ))
  else $error("capture FIFO read pointer jumped across the crossing");

  a_wr_ptr_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !wr_ptr_clear && $past(
      !wr_ptr_clear
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1)
  else $error("capture FIFO write pointer moved more than one step");

  // Read side rules
  a_rd_not_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_pop |-> rd_level != '0)
  else $error("capture FIFO read while empty");

  a_rd_level :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_active |-> rd_level <= FULL)
  else $error("capture FIFO read level out of range");

  a_rd_ptr_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) !rd_ptr_clear && $past(
      !rd_ptr_clear
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1)
  else $error("capture FIFO read pointer moved more than one step");

  // The frame clock is slower than the core clock, so one step at most per cycle
  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_link && $past(
      o_rd_link
  ) |-> $countones(
      rd_wr_gray ^ $past(rd_wr_gray)
  ) <= 1)
  else $error("capture FIFO write pointer jumped across the crossing");

  a_rd_seen_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_active && $past(
      rd_active
  ) |-> $countones(
      rd_wr_seen_r ^ $past(rd_wr_seen_r)
  ) <= 1)
  else $error("capture FIFO trusted write pointer jumped");

  a_rd_valid_held :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid)
  else $error("capture FIFO entry withdrawn");

  if ((1 << ADDR_W) != DEPTH || DEPTH < 4) begin : g_bad_depth
    $error("capture FIFO depth must be a power of two of at least 4");
  end

endmodule
