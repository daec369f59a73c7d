// Single-port RAM wrapper with one-cycle registered read

module cbf_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 256;

  if (DEPTH == MACRO_DEPTH && WIDTH == MACRO_WIDTH) begin : g_macro

    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read data is held between reads, like the macro's output latch
    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) i_ce |-> int'(i_addr) < DEPTH)
    else $error("cbf_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);
  end
`endif

endmodule
