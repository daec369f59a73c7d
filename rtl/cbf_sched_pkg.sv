// Tile scheduler internal types

package cbf_sched_pkg;
  import cbf_pkg::*;

  // Each scheduler unit uses a different subset of these
  /* verilator lint_off UNUSEDPARAM */

  // Ensembles held at once: one walked, one looked up or draining its reads
  localparam int NUM_CTX = 2;
  localparam int CTX_W = 1;
  localparam int NUM_TAGS = 1 << TAG_W;

  // Window pointers carry one wrap bit above a buffer position
  localparam int WPTR_W = POS_W + 1;

  // Bands of a tile, 1 to TILE_BANDS, and tiles of an image at either pitch
  localparam int BANDS_W = $clog2(TILE_BANDS + 1);
  localparam int TILE_W = $clog2(MAX_SAMPLES / HALF_TILE_ROWS);

  // Row range requests outstanding: passes of the walker and bands of the band stage.
  // The bands cover the range latency of about 35 cycles, so the reduced build, whose
  // bands take 8 cycles, keeps more of them.
  localparam int RANGE_PASSES = 2;
  localparam int RANGE_BANDS = (NUM_PAIRS < 16) ? 8 : 4;

  // Band order counters for the exit marks
  localparam int MARK_W = 8;

  localparam int BURST_BEATS = FETCH_ROWS * ROW_BEATS;
  localparam int BURST_BEAT_W = $clog2(BURST_BEATS);

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [WPTR_W-1:0] wptr_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ANGLE_W-1:0] angle_idx_t;
  typedef logic [ANGLE_W:0] angle_count_t;
  typedef logic [BANDS_W-1:0] bands_t;
  typedef logic [MARK_W-1:0] mark_t;

  // An accepted ensemble: its surviving angles in order with their slots and lengths
  typedef struct packed {
    logic bank;
    tag_t tag;
    angle_count_t survivors;
    angle_idx_t [MAX_ANGLES-1:0] angle;
    slot_t [MAX_ANGLES-1:0] slot;
    len_t [MAX_ANGLES-1:0] length;
  } ens_ctx_t;

  // One (tile, angle) pass
  typedef struct packed {
    ctx_t ctx;
    logic bank;
    tag_t tag;
    angle_idx_t angle;
    role_e role;
    pitch_e pitch;
    slot_t slot;
    len_t length;
    row_t row;  // absolute row of its first band
    row_t img_row;
    bands_t bands;
    logic last_tile;
    logic final_seg;  // last pass of its ensemble
  } seg_t;

  // Rows needed, clipped to the acquisition
  typedef struct packed {
    row_t low;
    row_t high;
    logic empty;
  } range_t;

  // A pass with its place in the buffer: row R sits at window pointer R + offset
  typedef struct packed {
    seg_t   seg;
    range_t range;
    wptr_t  offset;
  } seg_pos_t;

  // A prepared band waiting for issue
  typedef struct packed {
    ctx_t ctx;
    tag_t tag;
    wptr_t low;
    wptr_t high;
    logic rows;  // needs landed rows
    logic out_band;  // holds an output band buffer
    logic angle_end;  // last band of an angle
    pitch_e pitch;
    logic odd;  // half-band h
  } issue_t;

endpackage
