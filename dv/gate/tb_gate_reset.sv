// Gate-level netlist started from unknown state, held in reset and then released

module tb_gate_reset;
  import cbf_pkg::*;

  localparam int FRAME_W = NUM_CHANNELS * SAMPLE_W;
  localparam int CORE_HALF = 1042;
  localparam int FRAME_HALF = 8000;
  localparam int NUM_CONTROLS = 15;
  localparam int NUM_QUALIFIED = 4;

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
  logic  [AXI_DATA_W-1:0] rf_wdata;
  logic  [AXI_STRB_W-1:0] rf_wstrb;
  logic                   rf_wlast;
  logic                   rf_wvalid;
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
  logic  [AXI_DATA_W-1:0] img_wdata;
  logic  [AXI_STRB_W-1:0] img_wstrb;
  logic                   img_wlast;
  logic                   img_wvalid;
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
  logic                   img_rready;

  // Quiet buses: every subordinate ready, no response, no frame
  logic                   axi_ready;
  logic                   axi_response;
  logic  [  AXI_ID_W-1:0] axi_id;
  logic  [           1:0] axi_resp;
  logic  [AXI_DATA_W-1:0] axi_rdata;

  assign axi_ready    = 1'b1;
  assign axi_response = 1'b0;
  assign axi_id       = '0;
  assign axi_resp     = '0;
  assign axi_rdata    = '0;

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
      .i_rf_awready (axi_ready),
      .o_rf_wdata   (rf_wdata),
      .o_rf_wstrb   (rf_wstrb),
      .o_rf_wlast   (rf_wlast),
      .o_rf_wvalid  (rf_wvalid),
      .i_rf_wready  (axi_ready),
      .i_rf_bid     (axi_id),
      .i_rf_bresp   (axi_resp),
      .i_rf_bvalid  (axi_response),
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
      .i_rf_arready (axi_ready),
      .i_rf_rid     (axi_id),
      .i_rf_rdata   (axi_rdata),
      .i_rf_rresp   (axi_resp),
      .i_rf_rlast   (axi_response),
      .i_rf_rvalid  (axi_response),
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
      .i_img_awready(axi_ready),
      .o_img_wdata  (img_wdata),
      .o_img_wstrb  (img_wstrb),
      .o_img_wlast  (img_wlast),
      .o_img_wvalid (img_wvalid),
      .i_img_wready (axi_ready),
      .i_img_bid    (axi_id),
      .i_img_bresp  (axi_resp),
      .i_img_bvalid (axi_response),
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
      .i_img_arready(axi_ready),
      .i_img_rid    (axi_id),
      .i_img_rdata  (axi_rdata),
      .i_img_rresp  (axi_resp),
      .i_img_rlast  (axi_response),
      .i_img_rvalid (axi_response),
      .o_img_rready (img_rready)
  );

  // Control bits that must be known from the release of reset on
  logic  [NUM_CONTROLS-1:0] controls;
  string                    control_names[NUM_CONTROLS];

  assign controls = {
    pready,
    pslverr,
    irq,
    rf_awvalid,
    rf_wvalid,
    rf_wlast,
    rf_bready,
    rf_arvalid,
    rf_rready,
    img_awvalid,
    img_wvalid,
    img_wlast,
    img_bready,
    img_arvalid,
    img_rready
  };

  initial begin
    control_names = '{
        "o_pready",
        "o_pslverr",
        "o_irq",
        "o_rf_awvalid",
        "o_rf_wvalid",
        "o_rf_wlast",
        "o_rf_bready",
        "o_rf_arvalid",
        "o_rf_rready",
        "o_img_awvalid",
        "o_img_wvalid",
        "o_img_wlast",
        "o_img_bready",
        "o_img_arvalid",
        "o_img_rready"
    };
  end

  // Address and length of each request channel, known whenever its valid is high
  logic  [NUM_QUALIFIED-1:0] qualifier_valid;
  logic  [NUM_QUALIFIED-1:0] qualified_known;
  string                     qualified_names [NUM_QUALIFIED];

  assign qualifier_valid = {rf_awvalid, rf_arvalid, img_awvalid, img_arvalid};
  assign qualified_known = {
    !$isunknown({rf_awaddr, rf_awlen, rf_awsize, rf_awburst, rf_awid}),
    !$isunknown({rf_araddr, rf_arlen, rf_arsize, rf_arburst, rf_arid}),
    !$isunknown({img_awaddr, img_awlen, img_awsize, img_awburst, img_awid}),
    !$isunknown({img_araddr, img_arlen, img_arsize, img_arburst, img_arid})
  };

  initial begin
    qualified_names = '{
        "rf write address",
        "rf read address",
        "image write address",
        "image read address"
    };
  end

  // Clocks
  always #(CORE_HALF) clk = !clk;
  initial begin
    #(CORE_HALF / 3);
    forever #(FRAME_HALF) frame_clk = !frame_clk;
  end

  // Stimulus. The block starts from unknown state: nothing here sets its registers.
  int reset_frame_cycles;
  int watch_cycles;
  int checked_cycles;
  int failures;
  bit watching;

  initial begin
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
    reset_frame_cycles = 4;
    watch_cycles = 400;
    checked_cycles = 0;
    failures = 0;
    watching = 1'b0;
    void'($value$plusargs("reset_frame_cycles=%d", reset_frame_cycles));
    void'($value$plusargs("watch_cycles=%d", watch_cycles));

    // Both resets held for a few frame cycles, during which the core clock runs too
    repeat (reset_frame_cycles) @(posedge frame_clk);
    frame_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    watching = 1'b1;
    $display("tb_gate_reset: reset released after %0d frame cycles", reset_frame_cycles);
  end

  // Checks halfway through each core cycle, when the outputs have settled. Each signal
  // is reported at its first unknown cycle and counted after that.
  int control_unknown  [ NUM_CONTROLS];
  int qualified_unknown[NUM_QUALIFIED];

  initial begin
    control_unknown   = '{default: 0};
    qualified_unknown = '{default: 0};
  end

  always @(negedge clk) begin
    if (watching) begin
      for (int i = 0; i < NUM_CONTROLS; i++) begin
        if ($isunknown(controls[NUM_CONTROLS-1-i])) begin
          if (control_unknown[i] == 0) begin
            $error("tb_gate_reset: %s is %b, %0d cycles after reset", control_names[i],
                   controls[NUM_CONTROLS-1-i], checked_cycles);
          end
          control_unknown[i]++;
          failures++;
        end
      end
      for (int i = 0; i < NUM_QUALIFIED; i++) begin
        if (qualifier_valid[NUM_QUALIFIED-1-i] === 1'b1 && !qualified_known[NUM_QUALIFIED-1-i]) begin
          if (qualified_unknown[i] == 0) begin
            $error("tb_gate_reset: %s unknown while valid, %0d cycles after reset",
                   qualified_names[i], checked_cycles);
          end
          qualified_unknown[i]++;
          failures++;
        end
      end
      checked_cycles++;
      if (checked_cycles == watch_cycles) begin
        for (int i = 0; i < NUM_CONTROLS; i++) begin
          if (control_unknown[i] != 0) begin
            $display("tb_gate_reset: %s unknown in %0d of %0d cycles", control_names[i],
                     control_unknown[i], checked_cycles);
          end
        end
        for (int i = 0; i < NUM_QUALIFIED; i++) begin
          if (qualified_unknown[i] != 0) begin
            $display("tb_gate_reset: %s unknown while valid in %0d of %0d cycles",
                     qualified_names[i], qualified_unknown[i], checked_cycles);
          end
        end
        if (failures != 0) begin
          $fatal(1, "tb_gate_reset: FAIL, %0d unknown control values in %0d cycles", failures,
                 checked_cycles);
        end
        $display("tb_gate_reset: PASS, %0d control outputs known for %0d cycles after reset",
                 NUM_CONTROLS, checked_cycles);
        $finish;
      end
    end
  end

endmodule
