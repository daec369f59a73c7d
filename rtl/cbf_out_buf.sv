// Output band buffers: column pairs in, raster beats out
//
// Each buffer keeps one band in two RAM sides of 16-pixel lines, and a beat is one
// line of each side at the beat's own address. The array brings two columns of every
// row per beat, so we collect STAGE_CYCLES beats in one of two staging blocks and
// write the block out a line per cycle while the other block fills. At full pitch a
// line holds 16 neighbouring pixels and the sides take alternate lines of the raster.
// At half pitch h = 0 fills side 0 with the even columns of each 32-column span and
// h = 1 fills side 1 with the odd ones, and the read interleaves the two.

module cbf_out_buf
  import cbf_pkg::*;
#(
    localparam int BUF_W  = $clog2(OUT_BUFFERS),
    localparam int BEATS  = NUM_DEPTHS * GRID_COLUMNS * PIXEL_W / AXI_DATA_W,  // half-pitch band
    localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    input  logic   [     BUF_W-1:0]      i_wr_buf,
    input  pair_t                        i_wr_pair,
    input  pitch_e                       i_wr_pitch,
    input  logic                         i_wr_odd,
    input  pixel_t [NUM_DEPTHS-1:0][1:0] i_wr_pix,
    output logic                         o_wr_done,
    output logic   [     BUF_W-1:0]      o_wr_done_buf,
    input  logic                         i_rd_en,
    input  logic   [     BUF_W-1:0]      i_rd_buf,
    input  logic   [    BEAT_W-1:0]      i_rd_beat,
    input  pitch_e                       i_rd_pitch,
    output beat_t                        o_rd_data
);

  // Geometry
  localparam int LINE_PIXELS = 16;
  localparam int LINE_BITS = LINE_PIXELS * PIXEL_W;
  localparam int STAGE_CYCLES = (NUM_PAIRS < LINE_PIXELS) ? NUM_PAIRS : LINE_PIXELS;
  localparam int ROW_STAGE = 2 * STAGE_CYCLES;  // pixels of one row in a block
  localparam int ROW_LINES = ROW_STAGE / LINE_PIXELS;  // lines of one row in a block
  localparam int BLOCK_LINES = NUM_DEPTHS * ROW_LINES;
  localparam int BLOCKS = NUM_PAIRS / STAGE_CYCLES;  // blocks of a half-band
  localparam int CHUNKS = NUM_CHANNELS / LINE_PIXELS;  // full-pitch lines or half-pitch spans of a row
  localparam int SIDE_LINES = NUM_DEPTHS * CHUNKS;
  localparam int LINE_W = $clog2(BLOCK_LINES);
  localparam int BLOCK_IDX_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int SIDE_W = $clog2(SIDE_LINES);

  // A side of the full-size buffer fills a quarter of the 256-line macro, and the
  // single-port macros cannot be shared between buffers, because any buffer may be
  // read while another fills. Smaller builds keep their few lines in flops.
  localparam int MACRO_LINES = 256;
  localparam int RAM_DEPTH = (4 * SIDE_LINES >= MACRO_LINES) ? MACRO_LINES : SIDE_LINES;
  localparam int RAM_ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;

  typedef pixel_t [LINE_PIXELS-1:0] line_t;
  typedef pixel_t [ROW_STAGE-1:0] stage_row_t;
  typedef logic [LINE_W-1:0] line_idx_t;
  typedef logic [BLOCK_IDX_W-1:0] block_t;
  typedef logic [SIDE_W-1:0] side_addr_t;

  // Staging blocks: a row's pixels of tree t at t * STAGE_CYCLES + slot. The port
  // comes straight from registers, so it writes the blocks without a copy of its own.
  logic       ping_r;
  logic       wr_block_end;
  int         wr_slot;
  stage_row_t stage_r      [2][NUM_DEPTHS];

  assign wr_slot      = int'(i_wr_pair) % STAGE_CYCLES;
  assign wr_block_end = wr_slot == STAGE_CYCLES - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ping_r <= 1'b0;
    end else if (i_wr_valid && wr_block_end) begin
      ping_r <= !ping_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        for (int t = 0; t < 2; t++) begin
          for (int s = 0; s < STAGE_CYCLES; s++) begin
            if (i_wr_valid && int'(ping_r) == k && wr_slot == s) begin
              stage_r[k][d][t*STAGE_CYCLES+s] <= i_wr_pix[d][t];
            end
          end
        end
      end
    end
  end

  // Line sequencer: a full block goes out a line per cycle, from the cycle after its
  // last column is in
  logic                  seq_active_r;
  line_idx_t             seq_line_r;
  logic                  seq_ping_r;
  logic      [BUF_W-1:0] seq_buf_r;
  block_t                seq_block_r;
  pitch_e                seq_pitch_r;
  logic                  seq_odd_r;
  logic                  seq_band_end_r;
  logic                  seq_last;

  assign seq_last = int'(seq_line_r) == BLOCK_LINES - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      seq_line_r   <= '0;
    end else if (i_wr_valid && wr_block_end) begin
      seq_active_r <= 1'b1;
      seq_line_r   <= '0;
    end else if (seq_active_r) begin
      seq_active_r <= !seq_last;
      seq_line_r   <= seq_line_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid && wr_block_end) begin
      seq_ping_r     <= ping_r;
      seq_buf_r      <= i_wr_buf;
      seq_block_r    <= block_t'(int'(i_wr_pair) / STAGE_CYCLES);
      seq_pitch_r    <= i_wr_pitch;
      seq_odd_r      <= i_wr_odd;
      seq_band_end_r <= int'(i_wr_pair) == NUM_PAIRS - 1 && (i_wr_pitch == PITCH_FULL || i_wr_odd);
    end
  end

  // Place of the line: row d, line j of the row in the block, chunk j * BLOCKS + block
  int         seq_depth;
  int         seq_chunk;
  int         seq_raster;
  logic       seq_side;
  side_addr_t seq_addr;
  line_t      seq_data;

  always_comb begin
    seq_depth  = int'(seq_line_r) / ROW_LINES;
    seq_chunk  = (int'(seq_line_r) % ROW_LINES) * BLOCKS + ((BLOCKS > 1) ? int'(seq_block_r) : 0);
    seq_raster = seq_depth * CHUNKS + seq_chunk;
    if (seq_pitch_r == PITCH_HALF) begin
      seq_side = seq_odd_r;
      seq_addr = side_addr_t'(seq_raster);
    end else begin
      seq_side = seq_raster[0];
      seq_addr = side_addr_t'(seq_raster / 2);
    end
    seq_data = stage_r[seq_ping_r][seq_depth][(int'(seq_line_r)%ROW_LINES)*LINE_PIXELS+:LINE_PIXELS];
  end

  // Macro write, registered. The band is done with the write of its last line, since
  // a read of that line comes a cycle later at the earliest.
  logic                   mw_valid_r;
  logic       [BUF_W-1:0] mw_buf_r;
  logic                   mw_side_r;
  side_addr_t             mw_addr_r;
  line_t                  mw_data_r;
  logic                   mw_band_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mw_valid_r <= 1'b0;
    end else begin
      mw_valid_r <= seq_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mw_buf_r      <= seq_buf_r;
    mw_side_r     <= seq_side;
    mw_addr_r     <= seq_addr;
    mw_data_r     <= seq_data;
    mw_band_end_r <= seq_band_end_r && seq_last;
  end

  assign o_wr_done     = mw_valid_r && mw_band_end_r;
  assign o_wr_done_buf = mw_buf_r;

  // RAM sides, one macro each per buffer
  logic  [RAM_ADDR_W-1:0] mw_ram_addr;
  logic  [RAM_ADDR_W-1:0] rd_ram_addr;
  line_t                  rd_line     [OUT_BUFFERS][2];

  always_comb begin
    mw_ram_addr = '0;
    rd_ram_addr = '0;
    mw_ram_addr[SIDE_W-1:0] = mw_addr_r;
    rd_ram_addr[BEAT_W-1:0] = i_rd_beat;
  end

  for (genvar b = 0; b < OUT_BUFFERS; b++) begin : g_buffer
    for (genvar s = 0; s < 2; s++) begin : g_side
      logic wr_hit;
      logic rd_hit;

      assign wr_hit = mw_valid_r && int'(mw_buf_r) == b && int'(mw_side_r) == s;
      assign rd_hit = i_rd_en && int'(i_rd_buf) == b;

      cbf_ram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(LINE_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ce   (wr_hit || rd_hit),
          .i_we   (wr_hit),
          .i_addr (wr_hit ? mw_ram_addr : rd_ram_addr),
          .i_wdata(mw_data_r),
          .o_rdata(rd_line[b][s])
      );
    end
  end

  // Read: the two lines of the buffer read a cycle earlier, side by side at full
  // pitch and interleaved at half pitch
  logic   [BUF_W-1:0] rd_buf_r;
  pitch_e             rd_pitch_r;
  line_t              rd_low;
  line_t              rd_high;
  beat_t              rd_full;
  beat_t              rd_half;

  always_ff @(posedge i_clk) begin
    rd_buf_r   <= i_rd_buf;
    rd_pitch_r <= i_rd_pitch;
  end

  assign rd_low  = rd_line[rd_buf_r][0];
  assign rd_high = rd_line[rd_buf_r][1];
  assign rd_full = {rd_high, rd_low};

  for (genvar i = 0; i < LINE_PIXELS; i++) begin : g_interleave
    assign rd_half[2*i*PIXEL_W+:2*PIXEL_W] = {rd_high[i], rd_low[i]};
  end

  assign o_rd_data = (rd_pitch_r == PITCH_HALF) ? rd_half : rd_full;

  // Assertions
`ifndef SYNTHESIS
  if (AXI_DATA_W != 2 * LINE_BITS || BEATS != SIDE_LINES) begin : g_bad_beat
    $error("cbf_out_buf: a beat must be one line of each side");
  end
  if (ROW_LINES < 1 || NUM_PAIRS % STAGE_CYCLES != 0 || BLOCK_LINES > STAGE_CYCLES) begin
    : g_bad_block
    $error(
        "cbf_out_buf: %0d pairs and %0d depths do not fit the staging blocks", NUM_PAIRS, NUM_DEPTHS
    );
  end
  if (OUT_BUFFERS != (1 << BUF_W)) begin : g_bad_count
    $error("cbf_out_buf: the buffer count must be a power of two");
  end

  // A block is written out before the next one is full, so the block after that
  // never overwrites a line still to go
  a_block_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && wr_block_end && seq_active_r |-> seq_last)
  else $error("cbf_out_buf: block full while line %0d of the last one is still out", seq_line_r);

  // The beats of a block arrive back to back
  a_block_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !wr_block_end |=> i_wr_valid && i_wr_pair == $past(
      i_wr_pair
  ) + 1'b1)
  else $error("cbf_out_buf: block broken off after pair %0d", $past(i_wr_pair));

  // No buffer is read and written in one cycle
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mw_valid_r && i_rd_en && mw_buf_r == i_rd_buf))
  else $error("cbf_out_buf: buffer %0d read while it is written", i_rd_buf);

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && i_rd_pitch == PITCH_FULL |-> int'(i_rd_beat) < BEATS / 2)
  else $error("cbf_out_buf: full-pitch beat %0d beyond its band", i_rd_beat);
`endif

endmodule
