// Backpressure and error responses of an AXI port, bound once per port
`ifndef CBF_COVER_AXI_SV
`define CBF_COVER_AXI_SV

// The same labels are bound under u_cover_img and u_cover_rf, and the coverage report
// names each point after its instance (img_aw_backpressure, rf_aw_backpressure).
module cbf_cover_axi #(
    parameter bit WRITE = 1'b1,
    parameter bit READ  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    // A port with one direction leaves the other direction's inputs unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_awvalid,
    input logic i_awready,
    input logic i_wvalid,
    input logic i_wready,
    input logic i_bvalid,
    input logic i_berror,
    input logic i_arvalid,
    input logic i_arready,
    input logic i_rvalid,
    input logic i_rready,
    input logic i_rerror
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (WRITE) begin : g_write
    aw_backpressure :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready);

    w_backpressure :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready);

    // SLVERR or DECERR
    write_error :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_berror);
  end

  if (READ) begin : g_read
    ar_backpressure :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !i_arready);

    read_error :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && i_rready && i_rerror);
  end

endmodule

// Image port: image and record writes, descriptor reads
bind cbf_axi_img cbf_cover_axi u_cover_img (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_awvalid),
    .i_awready(i_awready),
    .i_wvalid (o_wvalid),
    .i_wready (i_wready),
    .i_bvalid (i_bvalid),
    .i_berror (i_b.resp[1]),
    .i_arvalid(o_arvalid),
    .i_arready(i_arready),
    .i_rvalid (i_rvalid),
    .i_rready (o_rready),
    .i_rerror (i_r.resp[1])
);

// RF port, write channels
bind cbf_axi_rf_wr cbf_cover_axi #(
    .WRITE(1'b1),
    .READ (1'b0)
) u_cover_rf (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_awvalid),
    .i_awready(i_awready),
    .i_wvalid (o_wvalid),
    .i_wready (i_wready),
    .i_bvalid (i_bvalid),
    .i_berror (i_b.resp[1]),
    .i_arvalid(1'b0),
    .i_arready(1'b0),
    .i_rvalid (1'b0),
    .i_rready (1'b0),
    .i_rerror (1'b0)
);

// RF port, read channels
bind cbf_axi_rf_rd cbf_cover_axi #(
    .WRITE(1'b0),
    .READ (1'b1)
) u_cover_rf (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(1'b0),
    .i_awready(1'b0),
    .i_wvalid (1'b0),
    .i_wready (1'b0),
    .i_bvalid (1'b0),
    .i_berror (1'b0),
    .i_arvalid(o_arvalid),
    .i_arready(i_arready),
    .i_rvalid (i_rvalid),
    .i_rready (o_rready),
    .i_rerror (i_r.resp[1])
);

`endif
