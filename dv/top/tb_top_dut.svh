// The block and its port signals, for a testbench module that imports cbf_pkg and sets FRAME_W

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
