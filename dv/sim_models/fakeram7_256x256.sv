// Simulation model of the 256 x 256 single-port SRAM macro

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_r[256];

  // A write leaves the output undefined, so nothing may use it in that cycle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
