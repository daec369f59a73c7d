// Top-level testbench: both clocks, the block, and the C++ transactors called every edge

module tb_top_harness;
  import cbf_pkg::*;

  localparam int FRAME_W = NUM_CHANNELS * SAMPLE_W;
  localparam int CORE_HALF = 1042;  // 479.8 MHz
  localparam int FRAME_HALF = 8000;  // 62.5 MHz
  localparam int PORT_OUT = 26;
  localparam int PORT_IN = 8;
  localparam int CORE_CTL = 8;
  localparam int FRAME_CTL = 3;

  import "DPI-C" function void top_init(
    input int    num_channels,
    input int    num_depths,
    input int    seed,
    input string coef_path
  );
  import "DPI-C" function int top_core(
    input  int                  apb_out  [       4],
    input  int                  rf_ctl   [PORT_OUT],
    input  bit [AXI_DATA_W-1:0] rf_wdata,
    input  bit [AXI_STRB_W-1:0] rf_wstrb,
    input  int                  img_ctl  [PORT_OUT],
    input  bit [AXI_DATA_W-1:0] img_wdata,
    input  bit [AXI_STRB_W-1:0] img_wstrb,
    output int                  ctl      [CORE_CTL],
    output int                  rf_in    [ PORT_IN],
    output bit [AXI_DATA_W-1:0] rf_rdata,
    output int                  img_in   [ PORT_IN],
    output bit [AXI_DATA_W-1:0] img_rdata
  );
  import "DPI-C" function void top_frame(
    output int               ctl [FRAME_CTL],
    output bit [FRAME_W-1:0] data
  );

  // The path is relative to the repository root, where every target runs
  `include "dv/top/tb_top_dut.svh"

  // Starting values: both resets asserted, nothing valid
  initial begin
    int    seed;
    string coef_path;
    clk = 1'b0;
    frame_clk = 1'b0;
    rst_n = 1'b0;
    frame_rst_n = 1'b0;
    frame_valid = 1'b0;
    frame_start = 1'b0;
    frame_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    {rf_awready, rf_wready, rf_arready, rf_bvalid, rf_rvalid, rf_rlast} = '0;
    {img_awready, img_wready, img_arready, img_bvalid, img_rvalid, img_rlast} = '0;
    rf_bresp = '0;
    rf_rresp = '0;
    rf_rdata = '0;
    img_bresp = '0;
    img_rresp = '0;
    img_rdata = '0;
    seed = 1;
    coef_path = "dv/tests/cases/coef_15m625.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("coef=%s", coef_path));
    top_init(NUM_CHANNELS, NUM_DEPTHS, seed, coef_path);
  end

  assign rf_bid  = '0;
  assign rf_rid  = '0;
  assign img_bid = '0;
  assign img_rid = '0;

  // Clocks with a seed-dependent phase between them
  always #(CORE_HALF) clk = !clk;
  initial begin
    int unsigned phase;
    phase = $urandom_range(FRAME_HALF * 2 - 1);
    repeat (phase) #1;
    forever #(FRAME_HALF) frame_clk = !frame_clk;
  end

  // The frame domain takes its reset from a register stage, which holds no known value
  // until the first frame clock edge has loaded the pin, so assertions start after it
  initial begin
    $assertoff;
    @(posedge frame_clk);
    @(negedge frame_clk);
    $asserton;
  end

  // Core side: sample the block's outputs at the edge, drive the next values after it
  int                  apb_out        [       4];
  int                  rf_ctl         [PORT_OUT];
  int                  img_ctl        [PORT_OUT];
  int                  core_ctl       [CORE_CTL];
  int                  rf_in          [ PORT_IN];
  int                  img_in         [ PORT_IN];
  bit [AXI_DATA_W-1:0] rf_rdata_next;
  bit [AXI_DATA_W-1:0] img_rdata_next;
  int                  core_result;

  /* verilator lint_off BLKSEQ */
  // The DPI arguments are staged in blocking temporaries; the block's inputs change by
  // nonblocking assignment only.
  always @(posedge clk) begin
    apb_out[0] = int'(prdata);
    apb_out[1] = int'(pready);
    apb_out[2] = int'(pslverr);
    apb_out[3] = int'(irq);
    rf_ctl = '{
        int'(rf_awvalid),
        int'(rf_awaddr[31:0]),
        int'(rf_awaddr[AXI_ADDR_W-1:32]),
        int'(rf_awid),
        int'(rf_awlen),
        int'(rf_awsize),
        int'(rf_awburst),
        int'(rf_awlock),
        int'(rf_awcache),
        int'(rf_awprot),
        int'(rf_awqos),
        int'(rf_wvalid),
        int'(rf_wlast),
        int'(rf_bready),
        int'(rf_arvalid),
        int'(rf_araddr[31:0]),
        int'(rf_araddr[AXI_ADDR_W-1:32]),
        int'(rf_arid),
        int'(rf_arlen),
        int'(rf_arsize),
        int'(rf_arburst),
        int'(rf_arlock),
        int'(rf_arcache),
        int'(rf_arprot),
        int'(rf_arqos),
        int'(rf_rready)
    };
    img_ctl = '{
        int'(img_awvalid),
        int'(img_awaddr[31:0]),
        int'(img_awaddr[AXI_ADDR_W-1:32]),
        int'(img_awid),
        int'(img_awlen),
        int'(img_awsize),
        int'(img_awburst),
        int'(img_awlock),
        int'(img_awcache),
        int'(img_awprot),
        int'(img_awqos),
        int'(img_wvalid),
        int'(img_wlast),
        int'(img_bready),
        int'(img_arvalid),
        int'(img_araddr[31:0]),
        int'(img_araddr[AXI_ADDR_W-1:32]),
        int'(img_arid),
        int'(img_arlen),
        int'(img_arsize),
        int'(img_arburst),
        int'(img_arlock),
        int'(img_arcache),
        int'(img_arprot),
        int'(img_arqos),
        int'(img_rready)
    };
    core_result = top_core(
      apb_out,
      rf_ctl,
      rf_wdata,
      rf_wstrb,
      img_ctl,
      img_wdata,
      img_wstrb,
      core_ctl,
      rf_in,
      rf_rdata_next,
      img_in,
      img_rdata_next
    );
    rst_n <= core_ctl[0][0];
    psel <= core_ctl[1][0];
    penable <= core_ctl[2][0];
    pwrite <= core_ctl[3][0];
    paddr <= core_ctl[4][APB_ADDR_W-1:0];
    pwdata <= core_ctl[5];
    pstrb <= core_ctl[6][3:0];
    pprot <= core_ctl[7][2:0];
    rf_awready <= rf_in[0][0];
    rf_wready <= rf_in[1][0];
    rf_bvalid <= rf_in[2][0];
    rf_bresp <= rf_in[3][1:0];
    rf_arready <= rf_in[4][0];
    rf_rvalid <= rf_in[5][0];
    rf_rresp <= rf_in[6][1:0];
    rf_rlast <= rf_in[7][0];
    rf_rdata <= rf_rdata_next;
    img_awready <= img_in[0][0];
    img_wready <= img_in[1][0];
    img_bvalid <= img_in[2][0];
    img_bresp <= img_in[3][1:0];
    img_arready <= img_in[4][0];
    img_rvalid <= img_in[5][0];
    img_rresp <= img_in[6][1:0];
    img_rlast <= img_in[7][0];
    img_rdata <= img_rdata_next;
    if (core_result == 1) $finish;
    if (core_result == 2) $fatal(1, "tb_top: FAIL");
  end

  // Frame side: the transport layer
  int               frame_ctl  [FRAME_CTL];
  bit [FRAME_W-1:0] frame_next;

  always @(posedge frame_clk) begin
    top_frame(frame_ctl, frame_next);
    frame_rst_n <= frame_ctl[0][0];
    frame_valid <= frame_ctl[1][0];
    frame_start <= frame_ctl[2][0];
    frame_data  <= frame_next;
  end
  /* verilator lint_on BLKSEQ */

endmodule
