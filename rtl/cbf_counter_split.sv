// Counter kept as two halves with a registered carry

// The low half takes the increment and registers its carry, which the high half adds
// one cycle later, so neither add is wider than a half. The view adds the pending
// carry to the high half with the same incrementer that updates it, so it always
// shows the exact count, with no lag and never torn. A clear loads the increment of
// its cycle.
module cbf_counter_split
  import cbf_pkg::*;
#(
    parameter  int WIDTH  = 32,
    parameter  int LOW_W  = COUNTER_LOW_W,
    parameter  int INC_W  = 1,
    localparam int HIGH_W = WIDTH - LOW_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [WIDTH-1:0] o_value
);

  initial begin
    if (LOW_W > STAGE_ADD_W || HIGH_W > STAGE_ADD_W) $error("a counter half exceeds STAGE_ADD_W");
    if (HIGH_W < 1) $error("WIDTH must exceed LOW_W");
    if (INC_W > LOW_W) $error("INC_W must not exceed LOW_W");
  end

  logic [ LOW_W-1:0] low_r;
  logic              carry_r;
  logic [   LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_r;
  logic [HIGH_W-1:0] high_nxt;

  assign low_sum  = (i_clear ? '0 : {1'b0, low_r}) + (LOW_W + 1)'(i_inc);
  assign high_nxt = high_r + HIGH_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      high_r  <= '0;
    end else begin
      low_r   <= low_sum[LOW_W-1:0];
      carry_r <= low_sum[LOW_W];
      high_r  <= i_clear ? '0 : high_nxt;
    end
  end

  assign o_value = {high_nxt, low_r};

  // The view is the count: zero out of reset, then the last view plus the last
  // increment, or the increment alone after a clear
  a_view_after_reset :
  assert property (@(posedge i_clk) !i_rst_n || $past(i_rst_n) || o_value == '0)
  else $error("counter view not zero after reset");

  a_view_counts :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n && !i_clear
  ) || o_value == $past(
      o_value
  ) + WIDTH'($past(
      i_inc
  )))
  else $error("counter view is not the last view plus its increment");

  a_view_cleared :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n && i_clear
  ) || o_value == WIDTH'($past(
      i_inc
  )))
  else $error("counter view after a clear is not the increment");

  // A carry is left only by an add that wrapped the low half
  a_carry_from_wrap :
  assert property (@(posedge i_clk) !i_rst_n || !carry_r || {1'b0, low_r} < (LOW_W + 1)'($past(
      i_inc
  )))
  else $error("carry without a wrap of the low half");

endmodule
