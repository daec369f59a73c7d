// Receive delay square root test: exhaustive rows and half-pitch offsets, random operands

module tb_delay_sqrt;
  import cbf_pkg::*;

  localparam int LATENCY = RXSQ_W / 2 + 2;
  localparam longint CYCLE_LIMIT = 4_000_000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              in_valid = 1'b0;
  logic [RXSQ_W-1:0] in_x = '0;
  logic              out_valid;
  rx_t               out_rx;

  always #1 clk = ~clk;

  cbf_delay_sqrt u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_x    (in_x),
      .o_valid(out_valid),
      .o_rx   (out_rx)
  );

  // Operand source and checker in the C++ glue
  import "DPI-C" function void sqrt_init(input int seed);
  import "DPI-C" function int sqrt_next(output longint x);
  import "DPI-C" function void sqrt_result(input int rx);
  import "DPI-C" function int sqrt_finish();

  logic [LATENCY-1:0] expect_valid = '0;
  longint cycle = 0;
  int valid_errors = 0;
  int done = 0;
  int seed = 1;

  // Drive an operand most cycles, with idle cycles in between
  always @(negedge clk) begin
    longint x;
    if (rst_n && !done) begin
      if (($urandom % 16) != 0) begin
        if (sqrt_next(x) != 0) begin
          in_valid = 1'b1;
          in_x = RXSQ_W'(x);
        end else begin
          in_valid = 1'b0;
          done = 1;
        end
      end else begin
        in_valid = 1'b0;
      end
    end else begin
      in_valid = 1'b0;
    end
  end

  // Results arrive exactly LATENCY cycles after their operands
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-2:0], in_valid};
      if (out_valid != expect_valid[LATENCY-1]) begin
        valid_errors <= valid_errors + 1;
        if (valid_errors < 10)
          $display(
              "ERROR cycle %0d: o_valid %0b, expected %0b",
              cycle,
              out_valid,
              expect_valid[LATENCY-1]
          );
      end
      if (out_valid) sqrt_result(int'(out_rx));
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sqrt_init(seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (done != 0 || cycle > CYCLE_LIMIT);
    repeat (LATENCY + 4) @(posedge clk);
    if (cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle limit reached");
      $fatal(1, "delay_sqrt: FAIL");
    end
    if (sqrt_finish() != 0 || valid_errors != 0) begin
      $fatal(1, "delay_sqrt: FAIL");
    end
    $display("delay_sqrt: PASS");
    $finish;
  end

endmodule
