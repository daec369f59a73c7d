// Multi-bit crossing by two-phase handshake. The source holds i_src_valid and
// i_src_data until o_src_ready, which comes once the destination has taken the
// word, so the data bits cross without synchronizers.
//
// Each half is cleared while its enable is low. The enables come from the FIFO link,
// whose state crosses in two flops, while the toggles here take three, so a toggle
// cleared by a reset on one side never reaches the other side before its link drops.

module cbf_sync_bus #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 3
) (
    // Source side
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_enable,
    input  logic             i_src_valid,
    output logic             o_src_ready,
    input  logic [WIDTH-1:0] i_src_data,
    // Destination side
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    input  logic             i_dst_enable,
    output logic             o_dst_valid,
    input  logic             i_dst_ready,
    output logic [WIDTH-1:0] o_dst_data
);

  logic src_clear;
  logic req_r;
  logic sent_r;
  logic ack_seen;
  logic dst_clear;
  logic ack_r;
  logic req_seen;

  // Source toggle
  assign src_clear = !i_src_rst_n || !i_src_enable;

  cbf_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(!src_clear),
      .i_data (ack_r),
      .o_data (ack_seen)
  );

  assign o_src_ready = i_src_enable && sent_r && (ack_seen == req_r);

  always_ff @(posedge i_src_clk) begin
    if (src_clear) begin
      req_r  <= 1'b0;
      sent_r <= 1'b0;
    end else if (!sent_r && i_src_valid) begin
      req_r  <= !req_r;
      sent_r <= 1'b1;
    end else if (o_src_ready) begin
      sent_r <= 1'b0;
    end
  end

  // Destination toggle
  assign dst_clear = !i_dst_rst_n || !i_dst_enable;

  cbf_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(!dst_clear),
      .i_data (req_r),
      .o_data (req_seen)
  );

  assign o_dst_valid = i_dst_enable && (req_seen != ack_r);
  assign o_dst_data  = i_src_data;

  always_ff @(posedge i_dst_clk) begin
    if (dst_clear) begin
      ack_r <= 1'b0;
    end else if (o_dst_valid && i_dst_ready) begin
      ack_r <= !ack_r;
    end
  end

  // Handshake rules
  property p_src_hold;
    @(posedge i_src_clk) disable iff (src_clear)
      (i_src_valid && !sent_r) || (sent_r && !o_src_ready) |=> $stable(
        i_src_data
    );
  endproperty
  a_src_hold :
  assert property (p_src_hold)
  else $error("cbf_sync_bus: source data changed in flight");

  a_src_valid_held :
  assert property (@(posedge i_src_clk) disable iff (src_clear)
    sent_r && !o_src_ready |=> i_src_valid)
  else $error("cbf_sync_bus: source valid dropped in flight");

  a_dst_valid_held :
  assert property (@(posedge i_dst_clk) disable iff (dst_clear)
    o_dst_valid && !i_dst_ready |=> o_dst_valid)
  else $error("cbf_sync_bus: destination valid dropped before ready");

  if (STAGES < 3) begin : g_bad_stages
    $error("cbf_sync_bus toggles need one stage more than the link state");
  end

endmodule
