// Compound accumulator: sums the column sums of every angle of a tile
//
// The tile sits in single-port RAM banks as pair words, one per band and column
// pair, holding both columns of the pair at every depth. A half-pitch tile has half
// the bands and two half-bands per band, so the half-band bit takes the place of the
// band index's top bit and the tile keeps its words. Each beat reads its pair
// word, adds the tree sums in two stages (low 24 bits, then the carry into the top)
// and writes the result back RMW_DIST cycles after the read, in another bank.
// Pairs map to banks in runs of RMW_DIST, so the reads of one beat and the
// write-back of the beat RMW_DIST earlier never share a bank. Where a pair word is
// narrower than a RAM line, FOLD words of distant bands share a line, and every
// write-back carries the partner words as they were read.

module cbf_compound
  import cbf_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  beat_ctx_t                       i_ctx,
    input  tree_t     [NUM_DEPTHS-1:0][1:0] i_sum,
    output logic                            o_valid,
    output beat_ctx_t                       o_ctx,
    output acc_t      [NUM_DEPTHS-1:0][1:0] o_pix
);

  // Geometry
  localparam int RMW_DIST = 4;  // read access to write-back access, in cycles
  localparam int BANK_SPAN = RMW_DIST;  // consecutive pairs in one bank
  localparam int NUM_BANKS = NUM_PAIRS / BANK_SPAN;
  localparam int COL_BITS = NUM_DEPTHS * ACC_W;
  localparam int PAIR_BITS = 2 * COL_BITS;
  localparam int RAM_WIDTH = 256;
  localparam int RAM_MAX_DEPTH = 256;
  localparam int WIDE = (PAIR_BITS >= RAM_WIDTH) ? PAIR_BITS / RAM_WIDTH : 1;
  localparam int FOLD = (PAIR_BITS >= RAM_WIDTH) ? 1 : RAM_WIDTH / PAIR_BITS;
  localparam int LINE_BITS = WIDE * RAM_WIDTH;
  localparam int BANK_WORDS = TILE_BANDS * BANK_SPAN;
  localparam int BANK_LINES = BANK_WORDS / FOLD;
  localparam int RAM_DEPTH = (BANK_LINES < RAM_MAX_DEPTH) ? BANK_LINES : RAM_MAX_DEPTH;
  localparam int DEEP = BANK_LINES / RAM_DEPTH;
  localparam int SPAN_W = $clog2(BANK_SPAN);
  localparam int WORD_W = TILE_BAND_W + SPAN_W;
  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int FOLD_W = (FOLD > 1) ? $clog2(FOLD) : 1;
  localparam int DEEP_W = (DEEP > 1) ? $clog2(DEEP) : 1;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int LO_W = 24;  // widest add of one stage
  localparam int HI_W = ACC_W - LO_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [FOLD_W-1:0] slot_t;
  typedef logic [DEEP_W-1:0] deep_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [LINE_BITS-1:0] line_t;
  typedef acc_t [1:0][NUM_DEPTHS-1:0] pair_word_t;  // [column][depth]

  // Place of a pair word: its RAM line and its slot in the line
  typedef struct packed {
    bank_t     bank;
    deep_t     deep;
    ram_addr_t addr;
  } line_place_t;

  typedef struct packed {
    line_place_t line;
    slot_t       slot;
  } place_t;

  // Single-valued fields read as zero, so that no index can pass its array
  function automatic int slot_index(input slot_t slot);
    return (FOLD > 1) ? int'(slot) : 0;
  endfunction

  function automatic int bank_index(input bank_t bank);
    return (NUM_BANKS > 1) ? int'(bank) : 0;
  endfunction

  function automatic int deep_index(input deep_t deep);
    return (DEEP > 1) ? int'(deep) : 0;
  endfunction

  function automatic place_t place_of(input tile_band_t tile_band, input pitch_e pitch,
                                      input logic odd, input pair_t pair);
    logic [WORD_W-1:0] word;
    int line;
    place_t place;
    if (pitch == PITCH_HALF) begin
      word = {tile_band[TILE_BAND_W-2:0], odd, pair[SPAN_W-1:0]};
    end else begin
      word = {tile_band, pair[SPAN_W-1:0]};
    end
    line = int'(word) % BANK_LINES;
    place.line.bank = bank_t'(int'(pair) / BANK_SPAN);
    place.line.deep = deep_t'(line / RAM_DEPTH);
    place.line.addr = ram_addr_t'(line % RAM_DEPTH);
    place.slot = slot_t'(int'(word) / BANK_LINES);
    return place;
  endfunction

  function automatic logic role_reads(input role_e role);
    return role == ROLE_MIDDLE || role == ROLE_LAST || (FOLD > 1 && role == ROLE_FIRST);
  endfunction

  // Stage 1: RAM address, read or write-back
  logic                            s1_valid_r;
  beat_ctx_t                       s1_ctx_r;
  tree_t     [NUM_DEPTHS-1:0][1:0] s1_sum_r;
  place_t                          s1_place_r;
  logic                            s1_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctx_r   <= i_ctx;
    s1_sum_r   <= i_sum;
    s1_place_r <= place_of(i_ctx.band.tile_band, i_ctx.band.pitch, i_ctx.band.odd, i_ctx.pair);
    s1_read_r  <= role_reads(i_ctx.band.role);
  end

  // Stage 2: RAM read data
  logic                            s2_valid_r;
  beat_ctx_t                       s2_ctx_r;
  tree_t     [NUM_DEPTHS-1:0][1:0] s2_sum_r;
  place_t                          s2_place_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r   <= s1_ctx_r;
    s2_sum_r   <= s1_sum_r;
    s2_place_r <= s1_place_r;
  end

  // Stage 3: read line registered
  logic                            s3_valid_r;
  beat_ctx_t                       s3_ctx_r;
  tree_t     [NUM_DEPTHS-1:0][1:0] s3_sum_r;
  place_t                          s3_place_r;
  line_t                           s3_line_r;
  line_t                           rd_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ctx_r   <= s2_ctx_r;
    s3_sum_r   <= s2_sum_r;
    s3_place_r <= s2_place_r;
    s3_line_r  <= rd_line;
  end

  // Stage 4: low add
  pair_word_t                            s3_old;
  acc_t       [     1:0][NUM_DEPTHS-1:0] s3_sum_wide;
  logic                                  s4_valid_r;
  beat_ctx_t                             s4_ctx_r;
  place_t                                s4_place_r;
  line_t                                 s4_line_r;
  logic       [LO_W-1:0]                 s4_lo_r     [NUM_DEPTHS][2];
  logic                                  s4_carry_r  [NUM_DEPTHS][2];
  logic       [HI_W-1:0]                 s4_hi_r     [NUM_DEPTHS][2];
  logic       [HI_W-1:0]                 s4_sum_hi_r [NUM_DEPTHS][2];

  always_comb begin
    s3_old = pair_word_t'(s3_line_r[slot_index(s3_place_r.slot)*PAIR_BITS+:PAIR_BITS]);
    if (s3_ctx_r.band.role != ROLE_MIDDLE && s3_ctx_r.band.role != ROLE_LAST) begin
      s3_old = '0;
    end
    for (int t = 0; t < 2; t++) begin
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        s3_sum_wide[t][d] = acc_t'(s3_sum_r[d][t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_ctx_r   <= s3_ctx_r;
    s4_place_r <= s3_place_r;
    s4_line_r  <= s3_line_r;
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        {s4_carry_r[d][t], s4_lo_r[d][t]} <= (LO_W + 1)'(s3_old[t][d][LO_W-1:0]) +
            (LO_W + 1)'(s3_sum_wide[t][d][LO_W-1:0]);
        s4_hi_r[d][t] <= s3_old[t][d][ACC_W-1:LO_W];
        s4_sum_hi_r[d][t] <= s3_sum_wide[t][d][ACC_W-1:LO_W];
      end
    end
  end

  // Stage 5: high add, write-back and output
  logic        s5_valid_r;
  beat_ctx_t   s5_ctx_r;
  line_place_t s5_place_r;
  line_t       s5_line_r;
  pair_word_t  s5_pix_r;
  pair_word_t  s4_pix;
  line_t       s4_line_new;

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        s4_pix[t][d][LO_W-1:0] = s4_lo_r[d][t];
        s4_pix[t][d][ACC_W-1:LO_W] = s4_hi_r[d][t] + s4_sum_hi_r[d][t] + HI_W'(s4_carry_r[d][t]);
      end
    end
    s4_line_new = s4_line_r;
    s4_line_new[slot_index(s4_place_r.slot)*PAIR_BITS+:PAIR_BITS] = s4_pix;
  end

  // A pixel leaves with the last band of its line, flagged from stage 4
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      s5_valid_r  <= s4_valid_r;
      out_valid_r <= s4_valid_r && s4_ctx_r.band.role inside {ROLE_LAST, ROLE_ONLY};
    end
  end

  always_ff @(posedge i_clk) begin
    s5_ctx_r   <= s4_ctx_r;
    s5_place_r <= s4_place_r.line;
    s5_line_r  <= s4_line_new;
    s5_pix_r   <= s4_pix;
  end

  // Accesses of this cycle
  logic rd_en;
  logic wr_en;

  assign rd_en = s1_valid_r && s1_read_r;
  assign wr_en = s5_valid_r &&
      (s5_ctx_r.band.role == ROLE_FIRST || s5_ctx_r.band.role == ROLE_MIDDLE);

  // RAM banks
  line_t rd_data[NUM_BANKS][DEEP];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar k = 0; k < DEEP; k++) begin : g_deep
      logic      rd_hit;
      logic      wr_hit;
      ram_addr_t addr;

      assign rd_hit = rd_en && int'(s1_place_r.line.bank) == b && int'(s1_place_r.line.deep) == k;
      assign wr_hit = wr_en && int'(s5_place_r.bank) == b && int'(s5_place_r.deep) == k;
      assign addr   = wr_hit ? s5_place_r.addr : s1_place_r.line.addr;

      for (genvar w = 0; w < WIDE; w++) begin : g_wide
        cbf_ram_sp #(
            .DEPTH(RAM_DEPTH),
            .WIDTH(RAM_WIDTH)
        ) u_ram (
            .i_clk  (i_clk),
            .i_ce   (rd_hit || wr_hit),
            .i_we   (wr_hit),
            .i_addr (addr),
            .i_wdata(s5_line_r[w*RAM_WIDTH+:RAM_WIDTH]),
            .o_rdata(rd_data[b][k][w*RAM_WIDTH+:RAM_WIDTH])
        );
      end
    end
  end

  assign rd_line = rd_data[bank_index(s2_place_r.line.bank)][deep_index(s2_place_r.line.deep)];

  // Outputs
  assign o_valid = out_valid_r;
  assign o_ctx   = s5_ctx_r;

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < 2; t++) begin
        o_pix[d][t] = s5_pix_r[t][d];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Static geometry
  if (NUM_PAIRS % BANK_SPAN != 0 || NUM_BANKS < 2) begin : g_bad_banks
    $error("cbf_compound: %0d pairs cannot form banks of %0d", NUM_PAIRS, BANK_SPAN);
  end
  if (RMW_DIST >= NUM_PAIRS) begin : g_bad_distance
    $error("cbf_compound: a band of %0d beats is shorter than the write-back", NUM_PAIRS);
  end
  if (BANK_LINES % RAM_DEPTH != 0 || LINE_BITS != FOLD * PAIR_BITS) begin : g_bad_lines
    $error("cbf_compound: pair words do not tile the RAM lines");
  end
  if (2 * HALF_TILE_BANDS != TILE_BANDS) begin : g_bad_half_tile
    $error("cbf_compound: a half-pitch tile must hold half the bands of a full one");
  end

  // Write-back still in flight in each stage
  function automatic logic pending_write(input logic valid, input role_e role,
                                         input line_place_t place, input line_place_t read);
    return valid && (role == ROLE_FIRST || role == ROLE_MIDDLE) && place == read;
  endfunction

  logic read_hazard;

  assign read_hazard = pending_write(
      s2_valid_r, s2_ctx_r.band.role, s2_place_r.line, s1_place_r.line
  ) || pending_write(
      s3_valid_r, s3_ctx_r.band.role, s3_place_r.line, s1_place_r.line
  ) || pending_write(
      s4_valid_r, s4_ctx_r.band.role, s4_place_r.line, s1_place_r.line
  );

  // A read never overtakes the write-back of the same line
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> !read_hazard)
  else
    $error(
        "cbf_compound: read of bank %0d line %0d before its write-back",
        s1_place_r.line.bank,
        s1_place_r.line.addr
    );

  // One access per RAM and cycle
  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en && wr_en |-> s1_place_r.line.bank != s5_place_r.bank)
  else $error("cbf_compound: read and write-back meet in bank %0d", s5_place_r.bank);

  // Beats of a band arrive back to back in pair order
  a_band_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_ctx.first == (i_ctx.pair == '0)) &&
      (i_ctx.final_cycle == (int'(i_ctx.pair) == NUM_PAIRS - 1)))
  else $error("cbf_compound: first or final flag out of place at pair %0d", i_ctx.pair);

  a_band_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_ctx.final_cycle |=> i_valid && i_ctx.pair == $past(
      i_ctx.pair
  ) + 1'b1 && i_ctx.band == $past(
      i_ctx.band
  ))
  else $error("cbf_compound: band interrupted after pair %0d", $past(i_ctx.pair));

  a_band_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ctx.first |-> $past(
      i_valid
  ) && !$past(
      i_ctx.final_cycle
  ))
  else $error("cbf_compound: beat of pair %0d without its band start", i_ctx.pair);

  // A half-pitch tile has HALF_TILE_BANDS bands, and a full-pitch band has no second half
  a_half_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.band.pitch == PITCH_HALF |-> int'(i_ctx.band.tile_band) < HALF_TILE_BANDS)
  else $error("cbf_compound: half-pitch band %0d outside its tile", i_ctx.band.tile_band);

  a_full_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_ctx.band.pitch == PITCH_FULL |-> !i_ctx.band.odd)
  else $error("cbf_compound: full-pitch band with its half-band bit set");

  a_output_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_ctx.band.role inside {ROLE_LAST, ROLE_ONLY})
  else $error("cbf_compound: output of a band that keeps accumulating");

  a_output_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == (s5_valid_r && s5_ctx_r.band.role inside {ROLE_LAST, ROLE_ONLY}))
  else $error("cbf_compound: output valid differs from stage 5");
`endif

endmodule
