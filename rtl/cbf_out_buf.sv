// Output band buffers: written a column pair per beat, read a raster beat at a time

module cbf_out_buf
  import cbf_pkg::*;
#(
    parameter  int NUM_BUFFERS = 4,
    localparam int BUF_W       = $clog2(NUM_BUFFERS),
    localparam int BAND_BEATS  = NUM_DEPTHS * IMG_ROW_BYTES / (AXI_DATA_W / 8),
    localparam int BEAT_W      = (BAND_BEATS > 1) ? $clog2(BAND_BEATS) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_wr_valid,
    input  logic   [     BUF_W-1:0]      i_wr_buf,
    input  pair_t                        i_wr_pair,
    input  pixel_t [NUM_DEPTHS-1:0][1:0] i_wr_pix,
    input  logic   [     BUF_W-1:0]      i_rd_buf,
    /* verilator lint_off UNUSEDSIGNAL */
    // Always zero when a band is one beat
    input  logic   [    BEAT_W-1:0]      i_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output beat_t                        o_rd_data
);

  // A band in raster order: depth d is image row d, pixel c at bits 16c of its row
  typedef pixel_t [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] band_pix_t;
  typedef beat_t [BAND_BEATS-1:0] band_beats_t;

  band_pix_t band_r[NUM_BUFFERS];

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        band_r[i_wr_buf][d][i_wr_pair] <= i_wr_pix[d][0];
        band_r[i_wr_buf][d][int'(i_wr_pair)+NUM_PAIRS] <= i_wr_pix[d][1];
      end
    end
  end

  band_beats_t rd_band;

  assign rd_band = band_beats_t'(band_r[i_rd_buf]);

  // A one-beat band ignores the beat index
  if (BAND_BEATS > 1) begin : g_beats
    assign o_rd_data = rd_band[i_rd_beat];
  end else begin : g_one_beat
    assign o_rd_data = rd_band[0];
  end

  // Assertions
`ifndef SYNTHESIS
  if (BAND_BEATS * AXI_DATA_W != NUM_DEPTHS * NUM_CHANNELS * PIXEL_W) begin : g_bad_band
    $error("cbf_out_buf: a band is not a whole number of beats");
  end
  if (NUM_BUFFERS != (1 << BUF_W)) begin : g_bad_count
    $error("cbf_out_buf: the buffer count must be a power of two");
  end
`endif

endmodule
