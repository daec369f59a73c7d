// Gate-level netlist started from unknown state, held in reset and then released

module tb_gate_reset;
  import cbf_pkg::*;

  localparam int FRAME_W = NUM_CHANNELS * SAMPLE_W;
  localparam int CORE_HALF = 1042;
  localparam int FRAME_HALF = 8000;
  localparam int NUM_CONTROLS = 15;
  localparam int NUM_QUALIFIED = 4;

  // The path is relative to the repository root, where every target runs
  `include "dv/top/tb_top_dut.svh"

  // Quiet buses: every subordinate ready, no response, no frame
  assign {rf_awready, rf_wready, rf_arready, img_awready, img_wready, img_arready} = '1;
  assign {rf_bvalid, rf_rvalid, rf_rlast, img_bvalid, img_rvalid, img_rlast} = '0;
  assign {rf_bid, rf_bresp, rf_rid, rf_rresp, rf_rdata} = '0;
  assign {img_bid, img_bresp, img_rid, img_rresp, img_rdata} = '0;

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
