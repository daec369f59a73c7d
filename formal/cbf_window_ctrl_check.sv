// Proof harness for the window controller: shadow buffer of landed positions

module cbf_window_ctrl_check #(
    parameter int DEPTH = 16,
    parameter int FETCH = 4,
    parameter int QUEUE_DEPTH = 2,
    localparam int PTR_W = $clog2(DEPTH) + 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_rd_valid,
    input logic             i_land_valid,
    input logic             i_land_last,
    input logic             i_band_valid,
    input logic [PTR_W-1:0] i_band_low,
    input logic [PTR_W-1:0] i_band_high,
    input logic             i_band_issue,
    input logic             i_band_done
);

  localparam int IDX_W = PTR_W - 1;
  localparam int FETCH_W = $clog2(FETCH);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;

  logic rd_ready;
  ptr_t rd_pos;
  ptr_t land_pos;
  logic band_ready;

  cbf_window_ctrl #(
      .DEPTH(DEPTH),
      .FETCH(FETCH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (i_rd_valid),
      .o_rd_ready  (rd_ready),
      .o_rd_pos    (rd_pos),
      .i_land_valid(i_land_valid),
      .i_land_last (i_land_last),
      .o_land_pos  (land_pos),
      .i_band_valid(i_band_valid),
      .i_band_low  (i_band_low),
      .i_band_high (i_band_high),
      .o_band_ready(band_ready),
      .i_band_issue(i_band_issue),
      .i_band_done (i_band_done)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Shadow buffer: each landed position holds its own stream position
  ptr_t [DEPTH-1:0] token_r;
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FETCH; f++) begin
      if (i_rst_n && i_land_valid
          && (f == int'(land_pos[FETCH_W-1:0])
              || (i_land_last && f > int'(land_pos[FETCH_W-1:0])))) begin
        token_r[{
          land_pos[IDX_W-1:FETCH_W], FETCH_W'(f)
        }] <= {
          land_pos[PTR_W-1:FETCH_W], FETCH_W'(f)
        };
      end
    end
  end

  function automatic logic run_intact(ptr_t first, ptr_t count, ptr_t [DEPTH-1:0] token);
    logic intact = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      ptr_t position = first + ptr_t'(j);
      if (ptr_t'(j) < count && token[position[IDX_W-1:0]] != position) begin
        intact = 1'b0;
      end
    end
    return intact;
  endfunction

  function automatic logic range_intact(ptr_t low, ptr_t high, ptr_t [DEPTH-1:0] token);
    return run_intact(low, high - low + 1'b1, token);
  endfunction

  // Issued bands, oldest first
  ptr_t [QUEUE_DEPTH-1:0] issued_low_r;
  ptr_t [QUEUE_DEPTH-1:0] issued_high_r;
  logic [QUEUE_W-1:0] issued_head_r;
  logic [QUEUE_W-1:0] issued_tail_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_head_r <= '0;
      issued_tail_r <= '0;
    end else begin
      if (i_band_issue) begin
        issued_low_r[issued_tail_r] <= i_band_low;
        issued_high_r[issued_tail_r] <= i_band_high;
        issued_tail_r <= issued_tail_r + 1'b1;
      end
      if (i_band_done) begin
        issued_head_r <= issued_head_r + 1'b1;
      end
    end
  end

  // No underrun: an issued band finds every position it needs landed
  assert property (@(posedge i_clk) !i_rst_n || !i_band_issue || range_intact(
      i_band_low, i_band_high, token_r
  ));

  // No overwrite: a band still holds its rows at its last buffer read
  assert property (@(posedge i_clk) !i_rst_n || !i_band_done || range_intact(
      issued_low_r[issued_head_r], issued_high_r[issued_head_r], token_r
  ));

  // Every position from released up to landed holds its own stream position
  ptr_t released;
  assign released = u_dut.released_r;
  assert property (@(posedge i_clk) !i_rst_n || run_intact(released, land_pos - released, token_r));

  // The issued bands match the controller's queue, and each has landed
  assert property (@(posedge i_clk)
    !i_rst_n || (issued_head_r == u_dut.head_r && issued_tail_r == u_dut.tail_r));
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_issued
    logic [QUEUE_W-1:0] rank;
    logic valid;
    assign rank  = QUEUE_W'(k) - issued_head_r;
    assign valid = {1'b0, rank} < u_dut.count_r;
    assert property (@(posedge i_clk)
      !i_rst_n || !valid
      || (issued_low_r[k] == u_dut.queue_low_r[k]
          && ptr_t'(issued_high_r[k] - released) < ptr_t'(land_pos - released)
          && ptr_t'(issued_high_r[k] - issued_low_r[k]) < ptr_t'(DEPTH)));
  end

endmodule
