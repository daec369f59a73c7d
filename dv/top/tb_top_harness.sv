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

  // Clocks and resets
  logic                   clk;
  logic                   rst_n;
  logic                   frame_clk;
  logic                   frame_rst_n;

  // Frame input
  logic                   frame_valid;
  logic                   frame_start;
  logic  [   FRAME_W-1:0] frame_data;

  // APB
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic  [APB_ADDR_W-1:0] paddr;
  logic  [APB_DATA_W-1:0] pwdata;
  logic  [           3:0] pstrb;
  logic  [           2:0] pprot;
  logic  [APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  // RF port
  logic  [  AXI_ID_W-1:0] rf_awid;
  addr_t                  rf_awaddr;
  logic  [ AXI_LEN_W-1:0] rf_awlen;
  logic  [           2:0] rf_awsize;
  logic  [           1:0] rf_awburst;
  logic                   rf_awlock;
  logic  [           3:0] rf_awcache;
  logic  [           2:0] rf_awprot;
  logic  [           3:0] rf_awqos;
  logic                   rf_awvalid;
  logic                   rf_awready;
  logic  [AXI_DATA_W-1:0] rf_wdata;
  logic  [AXI_STRB_W-1:0] rf_wstrb;
  logic                   rf_wlast;
  logic                   rf_wvalid;
  logic                   rf_wready;
  logic  [  AXI_ID_W-1:0] rf_bid;
  logic  [           1:0] rf_bresp;
  logic                   rf_bvalid;
  logic                   rf_bready;
  logic  [  AXI_ID_W-1:0] rf_arid;
  addr_t                  rf_araddr;
  logic  [ AXI_LEN_W-1:0] rf_arlen;
  logic  [           2:0] rf_arsize;
  logic  [           1:0] rf_arburst;
  logic                   rf_arlock;
  logic  [           3:0] rf_arcache;
  logic  [           2:0] rf_arprot;
  logic  [           3:0] rf_arqos;
  logic                   rf_arvalid;
  logic                   rf_arready;
  logic  [  AXI_ID_W-1:0] rf_rid;
  logic  [AXI_DATA_W-1:0] rf_rdata;
  logic  [           1:0] rf_rresp;
  logic                   rf_rlast;
  logic                   rf_rvalid;
  logic                   rf_rready;

  // Image port
  logic  [  AXI_ID_W-1:0] img_awid;
  addr_t                  img_awaddr;
  logic  [ AXI_LEN_W-1:0] img_awlen;
  logic  [           2:0] img_awsize;
  logic  [           1:0] img_awburst;
  logic                   img_awlock;
  logic  [           3:0] img_awcache;
  logic  [           2:0] img_awprot;
  logic  [           3:0] img_awqos;
  logic                   img_awvalid;
  logic                   img_awready;
  logic  [AXI_DATA_W-1:0] img_wdata;
  logic  [AXI_STRB_W-1:0] img_wstrb;
  logic                   img_wlast;
  logic                   img_wvalid;
  logic                   img_wready;
  logic  [  AXI_ID_W-1:0] img_bid;
  logic  [           1:0] img_bresp;
  logic                   img_bvalid;
  logic                   img_bready;
  logic  [  AXI_ID_W-1:0] img_arid;
  addr_t                  img_araddr;
  logic  [ AXI_LEN_W-1:0] img_arlen;
  logic  [           2:0] img_arsize;
  logic  [           1:0] img_arburst;
  logic                   img_arlock;
  logic  [           3:0] img_arcache;
  logic  [           2:0] img_arprot;
  logic  [           3:0] img_arqos;
  logic                   img_arvalid;
  logic                   img_arready;
  logic  [  AXI_ID_W-1:0] img_rid;
  logic  [AXI_DATA_W-1:0] img_rdata;
  logic  [           1:0] img_rresp;
  logic                   img_rlast;
  logic                   img_rvalid;
  logic                   img_rready;

  cbf_top u_dut (
      .i_frame_clk  (frame_clk),
      .i_frame_rst_n(frame_rst_n),
      .i_frame_valid(frame_valid),
      .i_frame_start(frame_start),
      .i_frame_data (frame_data),
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_rf_awid    (rf_awid),
      .o_rf_awaddr  (rf_awaddr),
      .o_rf_awlen   (rf_awlen),
      .o_rf_awsize  (rf_awsize),
      .o_rf_awburst (rf_awburst),
      .o_rf_awlock  (rf_awlock),
      .o_rf_awcache (rf_awcache),
      .o_rf_awprot  (rf_awprot),
      .o_rf_awqos   (rf_awqos),
      .o_rf_awvalid (rf_awvalid),
      .i_rf_awready (rf_awready),
      .o_rf_wdata   (rf_wdata),
      .o_rf_wstrb   (rf_wstrb),
      .o_rf_wlast   (rf_wlast),
      .o_rf_wvalid  (rf_wvalid),
      .i_rf_wready  (rf_wready),
      .i_rf_bid     (rf_bid),
      .i_rf_bresp   (rf_bresp),
      .i_rf_bvalid  (rf_bvalid),
      .o_rf_bready  (rf_bready),
      .o_rf_arid    (rf_arid),
      .o_rf_araddr  (rf_araddr),
      .o_rf_arlen   (rf_arlen),
      .o_rf_arsize  (rf_arsize),
      .o_rf_arburst (rf_arburst),
      .o_rf_arlock  (rf_arlock),
      .o_rf_arcache (rf_arcache),
      .o_rf_arprot  (rf_arprot),
      .o_rf_arqos   (rf_arqos),
      .o_rf_arvalid (rf_arvalid),
      .i_rf_arready (rf_arready),
      .i_rf_rid     (rf_rid),
      .i_rf_rdata   (rf_rdata),
      .i_rf_rresp   (rf_rresp),
      .i_rf_rlast   (rf_rlast),
      .i_rf_rvalid  (rf_rvalid),
      .o_rf_rready  (rf_rready),
      .o_img_awid   (img_awid),
      .o_img_awaddr (img_awaddr),
      .o_img_awlen  (img_awlen),
      .o_img_awsize (img_awsize),
      .o_img_awburst(img_awburst),
      .o_img_awlock (img_awlock),
      .o_img_awcache(img_awcache),
      .o_img_awprot (img_awprot),
      .o_img_awqos  (img_awqos),
      .o_img_awvalid(img_awvalid),
      .i_img_awready(img_awready),
      .o_img_wdata  (img_wdata),
      .o_img_wstrb  (img_wstrb),
      .o_img_wlast  (img_wlast),
      .o_img_wvalid (img_wvalid),
      .i_img_wready (img_wready),
      .i_img_bid    (img_bid),
      .i_img_bresp  (img_bresp),
      .i_img_bvalid (img_bvalid),
      .o_img_bready (img_bready),
      .o_img_arid   (img_arid),
      .o_img_araddr (img_araddr),
      .o_img_arlen  (img_arlen),
      .o_img_arsize (img_arsize),
      .o_img_arburst(img_arburst),
      .o_img_arlock (img_arlock),
      .o_img_arcache(img_arcache),
      .o_img_arprot (img_arprot),
      .o_img_arqos  (img_arqos),
      .o_img_arvalid(img_arvalid),
      .i_img_arready(img_arready),
      .i_img_rid    (img_rid),
      .i_img_rdata  (img_rdata),
      .i_img_rresp  (img_rresp),
      .i_img_rlast  (img_rlast),
      .i_img_rvalid (img_rvalid),
      .o_img_rready (img_rready)
  );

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
