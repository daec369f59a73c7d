// Colonia-BF shared parameters, numeric formats and inter-unit types

package cbf_pkg;

  // Each build and each unit uses a different subset of these
  /* verilator lint_off UNUSEDPARAM */

  // Array size, selected per build
`ifdef CBF_SMALL
  localparam int NUM_CHANNELS = 16;
  localparam int NUM_DEPTHS = 2;
`elsif CBF_CHANNELS_32
  localparam int NUM_CHANNELS = 32;
  localparam int NUM_DEPTHS = 8;
`elsif CBF_CHANNELS_64
  localparam int NUM_CHANNELS = 64;
  localparam int NUM_DEPTHS = 8;
`else
  localparam int NUM_CHANNELS = 128;
  localparam int NUM_DEPTHS = 8;
`endif

  // Derived array geometry
  localparam int NUM_PAIRS = NUM_CHANNELS / 2;  // column pairs, cycles per band
  localparam int APERTURE = NUM_CHANNELS / 2;  // offsets -APERTURE/2 .. APERTURE/2-1
  localparam int HALF_APERTURE = APERTURE / 2;
  localparam int BAND_ROWS = NUM_DEPTHS;
  localparam int PAIR_W = $clog2(NUM_PAIRS);
  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int DEPTH_W = (NUM_DEPTHS > 1) ? $clog2(NUM_DEPTHS) : 1;
  localparam int OFFSET_W = $clog2(APERTURE) + 1;  // signed offset d
  localparam int HALF_W = $clog2(HALF_APERTURE + 1);  // aperture half-width m
  // Half-pitch grids: lateral distances counted in half pitches in either pitch
  localparam int GRID_COLUMNS = 2 * NUM_CHANNELS;  // columns of a half-pitch grid
  localparam int HOFFSET_W = OFFSET_W + 1;  // signed offset D = 2 d
  localparam int HWIDTH_W = $clog2(APERTURE + 1);  // half-width W in half pitches

  // Fixed sizes
  localparam int BUF_DEPTH = 512;
  localparam int BUF_BLOCK = 16;
  localparam int BUF_WINDOW = 2 * BUF_BLOCK;
  localparam int BUF_BLOCKS = BUF_DEPTH / BUF_BLOCK;
  localparam int POS_W = $clog2(BUF_DEPTH);
  localparam int BLOCK_W = $clog2(BUF_BLOCKS);
  localparam int WIN_OFF_W = $clog2(BUF_WINDOW);
  localparam int TILE_ROWS = 512;
  localparam int TILE_BANDS = TILE_ROWS / BAND_ROWS;
  localparam int TILE_BAND_W = $clog2(TILE_BANDS);
  localparam int HALF_TILE_ROWS = TILE_ROWS / 2;  // a half-pitch tile keeps the pixel count
  localparam int HALF_TILE_BANDS = HALF_TILE_ROWS / BAND_ROWS;
  localparam int MAX_ANGLES = 32;
  localparam int ANGLE_W = $clog2(MAX_ANGLES);
  localparam int NUM_SLOTS = 64;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int MAX_SAMPLES = 4096;
  localparam int ROW_W = $clog2(MAX_SAMPLES);  // row index 0..4095
  localparam int LEN_W = ROW_W + 1;  // length or count 0..4096
  localparam int FETCH_ROWS = 4;  // rows per RF read burst
  localparam int WINDOW_TAPS = 64;  // apodization window entries
  localparam int WINDOW_IDX_W = $clog2(WINDOW_TAPS);
  localparam int NUM_PHASES = 64;
  localparam int PHASE_W = $clog2(NUM_PHASES);
  localparam int COEF_SETS = NUM_PHASES / 2 + 1;  // phases 0..32 stored, the rest mirrored
  localparam int COEF_SET_W = $clog2(COEF_SETS);
  localparam int NUM_TAPS = 6;
  localparam int TAP_LEAD = NUM_TAPS / 2 - 1;  // taps before row n
  localparam int NUM_EQ_COEFS = 3;  // symmetric 5-tap equalizer
  localparam int TAG_W = 3;  // ensemble tag on every burst and band

  // Sample and coefficient formats
  localparam int SAMPLE_W = 14;  // two's complement
  localparam int CAP_DIFF_W = SAMPLE_W + 1;  // input minus offset
  localparam int COEF_W = 12;  // Q1.10, interpolation and equalizer
  localparam int COEF_FRAC = 10;
  localparam int APOD_W = 10;  // unsigned window weight 0..1023

  // Interpolation chain, see the numeric contract
  localparam int PROD_W = SAMPLE_W + COEF_W;  // 26: sample x coefficient
  localparam int PROD_SHIFT = 6;
  localparam int TAPQ_W = PROD_W - PROD_SHIFT;  // 20: rounded product, Q.4
  localparam int FSUM_W = TAPQ_W + $clog2(NUM_TAPS);  // 23: sum of the taps, Q.4
  localparam int FSUM_SHIFT = 4;
  localparam int INTERP_W = FSUM_W - FSUM_SHIFT;  // 19: interpolated sample
  localparam int APROD_W = INTERP_W + APOD_W + 1;  // 30: times weight
  localparam int APOD_SHIFT = 9;
  localparam int CONTRIB_W = 19;  // apodized contribution to the trees
  localparam int TREE_W = 25;  // column sum of one angle
  localparam int STAGE_ADD_W = 24;  // widest add in one pipeline stage
  localparam int ACC_W = 32;  // compound sum
  localparam int PIXEL_W = 16;  // beamformed output
  localparam int SHIFT_W = 4;  // output shift 0..15

  // Delay formats: every delay is in samples
  localparam int ANGLE_FRAC = 22;  // sine and cosine, signed Q2.22
  localparam int TRIG_W = 24;
  localparam int SCALE_FRAC = 12;  // sound-speed scale k, unsigned Q4.12
  localparam int SCALE_W = 16;
  localparam int FNUM_FRAC = 4;  // F-number, unsigned Q4.4
  localparam int FNUM_W = 8;
  localparam int TX_FRAC = 23;  // transmit delay, C = cos/2 is the cosine code
  localparam int TX_W = 36;  // signed
  localparam int SLOPE_W = 30;  // S = k sin, signed Q.23
  localparam int RX_FRAC = 8;  // receive delay and fine sum
  localparam int RX_W = 20;  // unsigned Q12.8
  localparam int RXSQ_FRAC = 16;  // square-root operand
  localparam int RXSQ_W = 40;  // unsigned Q24.16
  localparam int DSQ_W = 34;  // (m k)^2 table entry, Q18.16
  localparam int T0_W = 21;  // time zero, signed Q12.8
  localparam int BASE_W = 23;  // tx8 - t0 + 2, signed Q.8
  localparam int DELAY_FRAC = PHASE_W;  // total delay, signed Q.6
  localparam int DELAY_W = 21;
  localparam int TAPROW_W = DELAY_W - DELAY_FRAC;  // signed row of a tap
  localparam int THR_W = LEN_W;  // aperture threshold, integer row
  localparam int FK_W = 26;  // 4 F k, unsigned Q10.16
  localparam int RECIP_FRAC = 16;  // window index reciprocal
  localparam int RECIP_W = 22;

  // Memory ports
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int MAX_BURST = 16;
  localparam int MAX_OUTSTANDING_READS = 32;
  localparam int CHANNELS_PER_BEAT = AXI_DATA_W / 16;  // 32
  localparam int ROW_BEATS = (NUM_CHANNELS + CHANNELS_PER_BEAT - 1) / CHANNELS_PER_BEAT;
  localparam int ROW_BEAT_W = (ROW_BEATS > 1) ? $clog2(ROW_BEATS) : 1;
  localparam int BEAT_CHANNELS = (NUM_CHANNELS < CHANNELS_PER_BEAT) ? NUM_CHANNELS : CHANNELS_PER_BEAT;
  localparam int RF_ROW_BYTES = ROW_BEATS * (AXI_DATA_W / 8);  // 256, or 64 at 16 channels
  localparam int SLOT_BYTES = 1 << 20;
  localparam int IMG_ROW_BYTES = NUM_CHANNELS * 2;  // full pitch, twice this at half pitch
  localparam int DESC_BEATS = 8;
  localparam int RECORD_BYTES = AXI_DATA_W / 8;

  // Distribution groups: every broadcast into the array or the channel buffers is
  // copied once per group of this many channels, in channel order
  localparam int GROUP_CHANNELS = 8;
  localparam int NUM_GROUPS = NUM_CHANNELS / GROUP_CHANNELS;

  // Fixed latencies between units
  localparam int LAND_STAGES = 1;  // RF read beat to the buffers' write port
  localparam int CHBUF_WR_LAT = 1;  // write port to the first read that returns the sample
  localparam int CHBUF_RD_LAT = 2;  // read block to window data
  localparam int INTERP_LATENCY = CHBUF_RD_LAT + 13;  // interpolation array, beat in to contributions out
  localparam int DELAY_ISSUE_LAT = 2;  // band issue to the delay generator's first beat
  localparam int OUT_BUFFERS = 4;  // output band buffers, one credit each

  // Summing network: one stage per tree level, and a second stage for each level
  // whose operands are wider than STAGE_ADD_W. Level l adds CONTRIB_W + l bit
  // operands, capped at TREE_W.
  localparam int SUM_SPLIT_FIRST = STAGE_ADD_W + 1 - CONTRIB_W;  // first level that is split
  localparam int SUM_SPLIT_LEVELS = (TREE_W <= STAGE_ADD_W || CHANNEL_W <= SUM_SPLIT_FIRST) ? 0
                                    : CHANNEL_W - SUM_SPLIT_FIRST;
  localparam int SUM_LATENCY = CHANNEL_W + SUM_SPLIT_LEVELS;  // contributions in to column sums out

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Counters wider than STAGE_ADD_W are split here, with the carry registered
  localparam int COUNTER_LOW_W = 16;

  // Saturated pixels of one image, up to 4,096 rows of GRID_COLUMNS
  localparam int SAT_COUNT_W = ROW_W + $clog2(GRID_COLUMNS) + 1;
  // Release in the ID register
  localparam logic [7:0] BLOCK_RELEASE = 8'h11;
  // Grid pitch of an ensemble (descriptor codes 2 and 3 are invalid)
  typedef enum logic {
    PITCH_FULL = 1'b0,  // columns under the elements
    PITCH_HALF = 1'b1   // columns at every half element pitch
  } pitch_e;
  localparam int PITCH_CODE_W = 2;
  // Compound role of a (tile, angle) pass
  typedef enum logic [1:0] {
    ROLE_FIRST  = 2'd0,  // write the tree sum
    ROLE_MIDDLE = 2'd1,  // add to the stored sum
    ROLE_LAST   = 2'd2,  // add and send to output
    ROLE_ONLY   = 2'd3   // send the tree sum to output
  } role_e;

  // Column a channel slice serves in one band cycle
  typedef enum logic [1:0] {
    COL_IDLE = 2'd0,
    COL_LOW  = 2'd1,  // column p
    COL_HIGH = 2'd2   // column p + NUM_PAIRS
  } col_sel_e;

  // Completion status
  typedef enum logic [3:0] {
    STATUS_OK           = 4'd0,
    STATUS_DROPPED      = 4'd1,  // one or more angles dropped, image formed
    STATUS_ALL_DROPPED  = 4'd2,  // every angle dropped, no image
    STATUS_RF_READ_ERR  = 4'd3,
    STATUS_IMG_WRITE_ERR = 4'd4,
    STATUS_CAP_WRITE_ERR = 4'd5,
    STATUS_INVALID      = 4'd6,  // descriptor rejected, acquisitions skipped
    STATUS_EPOCH_END    = 4'd7   // epoch ended before its acquisitions arrived
  } status_e;

  // What the scheduler does with an ensemble
  typedef enum logic [1:0] {
    ENS_RUN  = 2'd0,  // beamform it
    ENS_SKIP = 2'd1,  // invalid descriptor: take and free its acquisitions
    ENS_CUT  = 2'd2,  // its epoch ended early: free those numbered below the limit
    ENS_EPOCH = 2'd3  // no ensemble: discard the ended epoch's leftovers, move to the next
  } ens_kind_e;

  // Slot status kept by the acquisition ring
  typedef enum logic [1:0] {
    SLOT_OK        = 2'd0,
    SLOT_DROPPED   = 2'd1,
    SLOT_WRITE_ERR = 2'd2
  } slot_status_e;

  localparam int SEQ_W = 16;
  localparam int EPOCH_W = 8;

  // Scalar types
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [APOD_W-1:0] apod_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [FNUM_W-1:0] fnum_t;
  typedef logic signed [TX_W-1:0] tx_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic [RX_W-1:0] rx_t;
  typedef logic signed [T0_W-1:0] t0_t;
  typedef logic signed [BASE_W-1:0] base_t;
  typedef logic signed [DELAY_W-1:0] delay_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef coef_t [COEF_SETS-1:0][NUM_TAPS-1:0] coef_table_t;
  typedef logic signed [INTERP_W-1:0] interp_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PIXEL_W-1:0] pixel_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [TILE_BAND_W-1:0] tile_band_t;

  // One angle of a descriptor
  typedef struct packed {
    trig_t sin;
    trig_t cos;
  } angle_t;

  // Configuration bank: one applied descriptor and the coefficient set of its epoch
  typedef struct packed {
    logic [ANGLE_W:0] num_angles;
    angle_t [MAX_ANGLES-1:0] angle;
    scale_t k;
    fnum_t fnum;
    t0_t t0;
    row_t first_row;
    len_t row_count;
    shift_t out_shift;
    pitch_e pitch;
    addr_t image_base;
    apod_t [WINDOW_TAPS-1:0] window;
    logic coef_set;  // epoch coefficient set of the ensemble
  } cfg_bank_t;

  // A band as issued by the scheduler; it travels with its data to the output
  typedef struct packed {
    logic bank;
    tag_t tag;
    logic [ANGLE_W-1:0] angle;
    role_e role;
    pitch_e pitch;
    logic odd;  // half-band h of a half-pitch band, 0 at full pitch
    row_t row;  // absolute row of depth 0
    row_t img_row;  // image row of depth 0
    tile_band_t tile_band;  // band index inside its tile
    row_t need_low;  // rows the band's pass fetched, for the tap checks
    row_t need_high;
    logic need_empty;
    len_t length;  // acquisition length L
    pos_t pos_off;  // buffer position = (row + pos_off) mod BUF_DEPTH
    logic last;  // last band of its ensemble
  } band_t;

  // Ensemble handed from the descriptor engine to the scheduler
  typedef struct packed {
    logic bank;
    tag_t tag;
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0] seq0;
    logic [ANGLE_W:0] num_angles;
    ens_kind_e kind;
    logic [SEQ_W-1:0] seq_limit;  // ENS_CUT, ENS_EPOCH: starts seen by the ended epoch (T)
  } ticket_t;

  // Scheduler's report of an ensemble that has left the array
  typedef struct packed {
    tag_t tag;
    status_e status;  // OK, DROPPED, ALL_DROPPED, RF_READ_ERR, CAP_WRITE_ERR or, after an abort request, IMG_WRITE_ERR
    logic [MAX_ANGLES-1:0] dropped;
  } done_t;

  // Per-cycle context of a band in flight
  typedef struct packed {
    band_t band;
    pair_t pair;
    logic first;  // pair 0
    logic final_cycle;  // pair NUM_PAIRS-1
  } beat_ctx_t;

  // Delay table entry of one offset and depth
  typedef struct packed {
    rx_t rx;
    apod_t weight;  // zero outside the aperture
  } dly_entry_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
