// Proof harness for the split counter: a plain counter beside it

module cbf_counter_split_check #(
    parameter int WIDTH = 32,
    parameter int LOW_W = 16,
    parameter int INC_W = 16
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic [INC_W-1:0] i_inc
);

  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] expected_r;

  cbf_counter_split #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W),
      .INC_W(INC_W)
  ) u_counter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_inc  (i_inc),
      .o_value(value)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Reference count with a single full-width add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
    end else begin
      expected_r <= (i_clear ? '0 : expected_r) + WIDTH'(i_inc);
    end
  end

  // The view is the count in every cycle after the first
  assert property (@(posedge i_clk) !started_r || value == expected_r);

endmodule
