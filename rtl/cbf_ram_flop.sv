// Flop-array RAM with one write port, lane write enables and a registered read.
// With READ_ADDRESS_REG the read address comes a cycle ahead of i_rd_en and is
// registered here, so the address port reaches only flops. A copy synthesized on
// its own then asks for no early address from the logic in front of it.

module cbf_ram_flop #(
    parameter  int WORDS            = 16,
    parameter  int LANES            = 16,
    parameter  int LANE_W           = 14,
    parameter  bit READ_ADDRESS_REG = 1'b0,
    localparam int ADDR_W           = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,

    // Write port, lane l of the addressed word takes i_wr_data[l] when i_wr_en[l]
    input logic [ LANES-1:0]             i_wr_en,
    input logic [ADDR_W-1:0]             i_wr_addr,
    input logic [ LANES-1:0][LANE_W-1:0] i_wr_data,

    // Read port, data a cycle after i_rd_en, the address with i_rd_en or, with
    // READ_ADDRESS_REG, a cycle before it
    input  logic                          i_rd_en,
    input  logic [ADDR_W-1:0]             i_rd_addr,
    output logic [ LANES-1:0][LANE_W-1:0] o_rd_data
);

  logic [ LANES-1:0][LANE_W-1:0] mem_r     [WORDS];
  logic [ LANES-1:0][LANE_W-1:0] rd_data_r;
  logic [ADDR_W-1:0]             rd_addr;

  // Storage
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_wr_en[lane]) begin
        mem_r[i_wr_addr][lane] <= i_wr_data[lane];
      end
    end
  end

  // Read address, loaded in every cycle so that no enable fans out to it
  if (READ_ADDRESS_REG) begin : g_address_reg
    logic [ADDR_W-1:0] rd_addr_r;

    always_ff @(posedge i_clk) begin
      rd_addr_r <= i_rd_addr;
    end

    assign rd_addr = rd_addr_r;
  end else begin : g_address_port
    assign rd_addr = i_rd_addr;
  end

  // Read
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // Assertions
  write_in_range :
  assert property (@(posedge i_clk) (|i_wr_en) |-> (32'(i_wr_addr) < WORDS))
  else $error("write address %0d past %0d words", i_wr_addr, WORDS);

  read_in_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(rd_addr) < WORDS))
  else $error("read address %0d past %0d words", rd_addr, WORDS);

endmodule
