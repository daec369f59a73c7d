// Output band buffers: written a column pair per beat, read a raster beat at a time.
// Writes and read addresses are registered into one copy per group of GROUP_CHANNELS
// columns, so a write reaches the buffers a cycle after the port and a beat leaves a
// cycle after its address.

module cbf_out_buf
  import cbf_pkg::*;
#(
    parameter  int NUM_BUFFERS = 4,
    localparam int BUF_W       = $clog2(NUM_BUFFERS),
    localparam int BAND_BEATS  = NUM_DEPTHS * IMG_ROW_BYTES / (AXI_DATA_W / 8),
    localparam int BEAT_W      = (BAND_BEATS > 1) ? $clog2(BAND_BEATS) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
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

  localparam int HALF_GROUPS = NUM_GROUPS / 2;  // groups of the low columns
  localparam int COLUMN_W = $clog2(GROUP_CHANNELS);

  // Write copies, one per group of columns. The low half of the groups takes tree 0
  // of each depth, the high half tree 1. Equal copies are kept apart in synthesis.
  logic   [NUM_GROUPS-1:0]                 wr_valid_r;
  (* keep *)logic   [NUM_GROUPS-1:0][     BUF_W-1:0] wr_buf_r;
  (* keep *)logic   [NUM_GROUPS-1:0][  COLUMN_W-1:0] wr_column_r;
  (* keep *)pixel_t [NUM_GROUPS-1:0][NUM_DEPTHS-1:0] wr_pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        wr_valid_r[group] <= i_wr_valid && (int'(i_wr_pair) / GROUP_CHANNELS == group % HALF_GROUPS);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      wr_buf_r[group]    <= i_wr_buf;
      wr_column_r[group] <= i_wr_pair[COLUMN_W-1:0];
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        wr_pix_r[group][d] <= i_wr_pix[d][group/HALF_GROUPS];
      end
    end
  end

  // Storage
  band_pix_t band_r[NUM_BUFFERS];

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (wr_valid_r[group]) begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          band_r[wr_buf_r[group]][d][group*GROUP_CHANNELS+int'(wr_column_r[group])] <= wr_pix_r[group][d];
        end
      end
    end
  end

  // Read copies: one per group of columns for the buffer and first row, and one per
  // group of beat lanes for the column chunk. At the reduced size a beat holds more
  // than one row.
  localparam int BEAT_PIXELS = AXI_DATA_W / PIXEL_W;
  localparam int LANE_GROUPS = BEAT_PIXELS / GROUP_CHANNELS;
  localparam int ROW_SLOTS = (BEAT_PIXELS > NUM_CHANNELS) ? BEAT_PIXELS / NUM_CHANNELS : 1;
  localparam int CHUNKS = (NUM_CHANNELS > BEAT_PIXELS) ? NUM_CHANNELS / BEAT_PIXELS : 1;
  localparam int ROW_UP = $clog2(ROW_SLOTS);
  localparam int ROW_DOWN = $clog2(CHUNKS);

  typedef logic [DEPTH_W-1:0] row_t;

  row_t                                                       rd_row;
  (* keep *)logic   [NUM_GROUPS-1:0][    BUF_W-1:0]                     rd_buf_r;
  (* keep *)row_t   [NUM_GROUPS-1:0]                                    rd_row_r;
  pixel_t [NUM_GROUPS-1:0][ROW_SLOTS-1:0][GROUP_CHANNELS-1:0] group_pix;

  assign rd_row = row_t'((32'(i_rd_beat) << ROW_UP) >> ROW_DOWN);

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      rd_buf_r[group] <= i_rd_buf;
      rd_row_r[group] <= rd_row;
    end
  end

  // Each group picks its pixels of every row the beat covers
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        group_pix[group][slot] =
            band_r[rd_buf_r[group]][rd_row_r[group]+row_t'(slot)][group*GROUP_CHANNELS+:GROUP_CHANNELS];
      end
    end
  end

  // Each group of beat lanes takes the column group of its chunk
  for (genvar lanes = 0; lanes < LANE_GROUPS; lanes++) begin : g_lanes
    localparam int SLOT = lanes * GROUP_CHANNELS / NUM_CHANNELS;
    localparam int FIRST_GROUP = (lanes * GROUP_CHANNELS % NUM_CHANNELS) / GROUP_CHANNELS;
    localparam int LANE_BITS = GROUP_CHANNELS * PIXEL_W;

    if (CHUNKS > 1) begin : g_chunks
      logic [ROW_DOWN-1:0] chunk_r;

      always_ff @(posedge i_clk) begin
        chunk_r <= i_rd_beat[ROW_DOWN-1:0];
      end

      assign o_rd_data[lanes*LANE_BITS+:LANE_BITS] = group_pix[int'(chunk_r)*LANE_GROUPS+FIRST_GROUP][SLOT];
    end else begin : g_one_chunk
      assign o_rd_data[lanes*LANE_BITS+:LANE_BITS] = group_pix[FIRST_GROUP][SLOT];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (BAND_BEATS * AXI_DATA_W != NUM_DEPTHS * NUM_CHANNELS * PIXEL_W) begin : g_bad_band
    $error("cbf_out_buf: a band is not a whole number of beats");
  end
  if (NUM_BUFFERS != (1 << BUF_W)) begin : g_bad_count
    $error("cbf_out_buf: the buffer count must be a power of two");
  end
  if (NUM_PAIRS % GROUP_CHANNELS != 0) begin : g_bad_groups
    $error("cbf_out_buf: groups of %0d columns must divide %0d pairs", GROUP_CHANNELS, NUM_PAIRS);
  end

  // Each group's copy holds the port one cycle earlier, and a pair writes one group
  // of each half
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_copy_checks
    a_write_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r[group] == $past(
        i_wr_valid && int'(i_wr_pair) / GROUP_CHANNELS == group % HALF_GROUPS
    ) && (wr_valid_r[group] -> wr_buf_r[group] == $past(
        i_wr_buf
    ) && wr_column_r[group] == $past(
        i_wr_pair[COLUMN_W-1:0]
    )))
    else $error("cbf_out_buf: write copy of group %0d does not hold the port", group);
  end

  // The copies return the beat of the address one cycle earlier
  logic        [BUF_W-1:0] rd_buf_past_r;
  band_beats_t             rd_band_past;
  beat_t                   rd_data_past;

  always_ff @(posedge i_clk) begin
    rd_buf_past_r <= i_rd_buf;
  end

  assign rd_band_past = band_beats_t'(band_r[rd_buf_past_r]);

  if (BAND_BEATS > 1) begin : g_past_beats
    logic [BEAT_W-1:0] rd_beat_past_r;

    always_ff @(posedge i_clk) begin
      rd_beat_past_r <= i_rd_beat;
    end

    assign rd_data_past = rd_band_past[rd_beat_past_r];
  end else begin : g_past_beat
    assign rd_data_past = rd_band_past[0];
  end

  a_read_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_buf_r == {NUM_GROUPS{rd_buf_past_r}} && o_rd_data == rd_data_past)
  else $error("cbf_out_buf: read copies do not return the beat of the last address");

  a_write_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      wr_valid_r
  ) == (wr_valid_r == '0 ? 0 : 2))
  else $error("cbf_out_buf: a pair wrote %0d groups", $countones(wr_valid_r));
`endif

endmodule
