// Small flop FIFO for the scheduler's queues, head readable without a pop

module cbf_sched_fifo #(
    parameter  type DATA_T  = logic,
    parameter  int  DEPTH   = 2,
    localparam int  INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int  COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  DATA_T               i_data,
    input  logic                i_pop,
    output logic                o_valid,
    output DATA_T               o_data,
    output logic  [COUNT_W-1:0] o_count
);

  initial begin
    if (DEPTH < 2 || DEPTH != 2 ** INDEX_W) begin
      $error("DEPTH must be a power of two, at least 2");
    end
  end

  DATA_T [  DEPTH-1:0] data_r;
  logic  [INDEX_W-1:0] head_r;
  logic  [INDEX_W-1:0] tail_r;
  logic  [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      data_r[tail_r] <= i_data;
    end
  end

  assign o_valid = count_r != '0;
  assign o_data  = data_r[head_r];
  assign o_count = count_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push |-> count_r != COUNT_W'(DEPTH) || i_pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

endmodule
