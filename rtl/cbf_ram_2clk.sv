// Two-clock register file: write on one clock, asynchronous read by the other

module cbf_ram_2clk #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Flops, no reset: an entry is read only after its write pointer has crossed
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_wr_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  assign o_rd_data = mem_r[i_rd_addr];

  // Address range
  if ((1 << ADDR_W) != DEPTH) begin : g_bad_depth
    $error("cbf_ram_2clk depth must be a power of two");
  end

endmodule
