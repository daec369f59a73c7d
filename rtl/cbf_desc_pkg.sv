// Descriptor engine internal types

package cbf_desc_pkg;
  import cbf_pkg::*;

  // Each engine unit uses a different subset of these
  /* verilator lint_off UNUSEDPARAM */

  // Ring registers and descriptor ordinals. An ordinal counts descriptors taken since
  // reset and is compared modulo 2^ORD_W, which covers a full ring with room to spare.
  localparam int RING_W = 16;
  localparam int ORD_W = RING_W + 2;

  // Ensembles between ticket and record; tags in flight differ in their low bits
  localparam int MAX_ACTIVE = 4;
  localparam int ACTIVE_W = $clog2(MAX_ACTIVE);
  localparam int ACTIVE_COUNT_W = $clog2(MAX_ACTIVE + 1);
  localparam int NUM_TAGS = 1 << TAG_W;

  // Halt causes as STATUS shows them
  localparam int HALT_CAUSE_W = 3;
  localparam logic [HALT_CAUSE_W-1:0] HALT_BAD_COUNT = 3'd1;
  localparam logic [HALT_CAUSE_W-1:0] HALT_BUS_ERROR = 3'd2;

  // Saturated pixels in one output beat
  localparam int SAT_W = $clog2(2 * NUM_DEPTHS + 1);
  localparam int CYCLE_W = 32;
  localparam int WORD_W = 32;

  // Descriptor layout, in 32-bit words
  localparam int BEAT_WORDS = AXI_DATA_W / WORD_W;
  localparam int ANGLE_BEAT_FIRST = 1;
  localparam int ANGLES_PER_BEAT = BEAT_WORDS / 2;
  localparam int WINDOW_BEAT_FIRST = 5;
  localparam int WINDOW_PER_BEAT = AXI_DATA_W / 16;
  localparam int DESC_BEAT_W = $clog2(DESC_BEATS);

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [ORD_W-1:0] ord_t;
  typedef logic [ANGLE_W:0] angle_count_t;
  typedef logic [ACTIVE_W-1:0] active_t;

  // An ensemble from its ticket to its record
  typedef struct packed {
    ens_kind_e kind;
    logic bank;
    logic coef_set;
    logic own_status_valid;  // INVALID or EPOCH_END, decided by the engine
    status_e own_status;
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0] seq0;
    angle_count_t num_angles;
    ring_t desc_index;
    logic irq;
    logic [WORD_W-1:0] user;
  } ens_info_t;

endpackage
