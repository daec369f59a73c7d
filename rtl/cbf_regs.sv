// APB4 register file with the control pulses, status, interrupt, ring registers,
// counters and the shadowed capture and interpolation settings

// The address is decoded in the setup phase, and the read data, the error, the write
// select and the write data are registered there, so a read returns the value of the
// setup cycle, before any increment in that cycle. CTRL.ARM leaves as a pulse. When it
// is taken (no arming in progress, the rule the capture unit applies too) the arming
// proceeds with the epoch-start pulse, at once or, while the engine holds both
// coefficient sets, once one of them is free. The epoch number steps with that pulse,
// the engine copies the shadow coefficients on it, and capture takes its settings again
// if the arming had to wait. The low-water mark of the ring's free count restarts from
// the count in the access phase of each read of ACQ_FREE.
module cbf_regs
  import cbf_pkg::*;
#(
    parameter int COUNT_W = 16,
    localparam int RING_W = 16,
    localparam int HALT_CAUSE_W = 3,
    localparam int FREE_W = $clog2(NUM_SLOTS + 1),
    localparam int MASK_WORDS = (NUM_CHANNELS + APB_DATA_W - 1) / APB_DATA_W
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // APB4 subordinate
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic        [  APB_ADDR_W-1:0] i_paddr,
    input  logic        [  APB_DATA_W-1:0] i_pwdata,
    input  logic        [APB_DATA_W/8-1:0] i_pstrb,
    input  logic        [             2:0] i_pprot,
    output logic        [  APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    // Controls
    output logic                           o_enable,
    output logic                           o_arm,
    output logic                           o_disarm,
    output logic                           o_resume,
    // Status
    input  logic                           i_armed,
    input  logic                           i_arming,
    input  logic                           i_halted,
    input  logic        [HALT_CAUSE_W-1:0] i_halt_cause,
    input  logic                           i_busy,
    input  logic                           i_arm_hold,
    input  logic        [      RING_W-1:0] i_desc_head,
    input  logic        [      RING_W-1:0] i_cpl_head,
    // Interrupt events
    input  logic                           i_irq_record,
    input  logic                           i_irq_halt,
    input  logic                           i_irq_drop,
    input  logic                           i_irq_error,
    // Counter increments
    input  logic                           i_cnt_captured,
    input  logic        [     COUNT_W-1:0] i_cnt_drop_ring,
    input  logic        [     COUNT_W-1:0] i_cnt_drop_fifo,
    input  logic                           i_cnt_write_err,
    input  logic        [     COUNT_W-1:0] i_cnt_out_sat,
    input  logic                           i_cnt_ensembles,
    input  logic                           i_cnt_aborted,
    input  logic                           i_perf_busy,
    input  logic                           i_perf_starved,
    input  logic                           i_perf_angles,
    input  logic                           i_perf_stall_rows,
    input  logic                           i_perf_stall_delay,
    input  logic                           i_perf_stall_out,
    input  logic                           i_perf_idle,
    // Discard report of the acquisition ring
    input  logic                           i_discard_done,
    input  logic        [     COUNT_W-1:0] i_discard_count,
    // Free slots of the acquisition ring
    input  logic        [      FREE_W-1:0] i_acq_free,
    // Frame counts from capture
    input  logic                           i_count_valid,
    input  logic        [     COUNT_W-1:0] i_count_ignored,
    input  logic        [     COUNT_W-1:0] i_count_sat,
    // Ring configuration
    output addr_t                          o_acq_base,
    output addr_t                          o_desc_base,
    output logic        [      RING_W-1:0] o_desc_size,
    output logic        [      RING_W-1:0] o_desc_tail,
    output addr_t                          o_cpl_base,
    output logic        [      RING_W-1:0] o_cpl_size,
    output logic        [      RING_W-1:0] o_cpl_tail,
    // Capture set, live register values
    output logic        [       LEN_W-1:0] o_acq_length,
    output sample_t     [NUM_CHANNELS-1:0] o_offset,
    output logic        [NUM_CHANNELS-1:0] o_mask,
    output coef_t       [NUM_EQ_COEFS-1:0] o_eq_coef,
    // Interpolation shadow registers and the epoch
    output coef_table_t                    o_interp_coef,
    output logic                           o_epoch_start,
    output logic        [     EPOCH_W-1:0] o_epoch
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int STRB_W = APB_DATA_W / 8;
  localparam int COUNTER_W = 32;
  localparam int STATUS_EPOCH_W = 8;

  // Interrupt bits
  localparam int IRQ_W = 5;
  localparam int IRQ_RECORD = 0;
  localparam int IRQ_HALT = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_DISCARD = 3;
  localparam int IRQ_ERROR = 4;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_ARM = 1;
  localparam int CTRL_DISARM = 2;
  localparam int CTRL_RESUME = 3;

  // Base register fields
  localparam int ACQ_BASE_LSB = 20;
  localparam int RING_BASE_LSB = 12;
  localparam int BASE_HIGH_W = AXI_ADDR_W - APB_DATA_W;

  // Reset and constant values
  localparam logic [15:0] ID_BLOCK = 16'hCBF0;
  localparam logic [7:0] ID_COEF_MAP = 8'h03;  // six taps, 64 phases
  localparam logic [APB_DATA_W-1:0] ID_VALUE = {ID_BLOCK, ID_COEF_MAP, BLOCK_RELEASE};
  localparam logic [LEN_W-1:0] ACQ_LENGTH_RESET = LEN_W'(2560);
  localparam coef_t EQ_CENTER_RESET = coef_t'(1 << COEF_FRAC);
  localparam logic PARAM_HALF_PITCH = 1'b1;
  localparam logic [APB_DATA_W-1:0] PARAM_VALUE = {
    PARAM_HALF_PITCH, 7'(MAX_ANGLES), 8'(NUM_SLOTS), 8'(NUM_DEPTHS), 8'(NUM_CHANNELS)
  };

  // ACQ_FREE fields
  localparam int ACQ_FREE_LSB = 0;
  localparam int ACQ_FREE_MIN_LSB = 8;

  // Counters, in address order
  localparam int NUM_COUNTERS = 18;
  localparam int CNT_CAPTURED = 0;
  localparam int CNT_DROP_RING = 1;
  localparam int CNT_DROP_FIFO = 2;
  localparam int CNT_WRITE_ERR = 3;
  localparam int CNT_DISCARDED = 4;
  localparam int CNT_IGNORED = 5;
  localparam int CNT_CAPTURE_SAT = 6;
  localparam int CNT_OUT_SAT = 7;
  localparam int CNT_ENSEMBLES = 8;
  localparam int CNT_ABORTED = 9;
  localparam int PERF_CYCLES = 10;
  localparam int PERF_BUSY = 11;
  localparam int PERF_STARVED = 12;
  localparam int PERF_ANGLES = 13;
  localparam int PERF_STALL_ROWS = 14;
  localparam int PERF_STALL_OUT = 15;
  localparam int PERF_STALL_DELAY = 16;
  localparam int PERF_IDLE = 17;
  localparam int NUM_EVENT_COUNTERS = PERF_CYCLES;
  localparam logic [NUM_COUNTERS-1:0] WIDE_INCREMENT = NUM_COUNTERS'(
      (1 << CNT_DROP_RING) | (1 << CNT_DROP_FIFO) | (1 << CNT_DISCARDED) | (1 << CNT_IGNORED) |
      (1 << CNT_CAPTURE_SAT) | (1 << CNT_OUT_SAT));

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Every stored phase takes eight words of the map. The words past its taps are
  // reserved: they read 0 and ignore writes, without an error.
  localparam int PHASE_WORDS = 8;

  if (NUM_TAPS > PHASE_WORDS) begin : g_phase_words_check
    $error("%0d taps do not fit the %0d words of a phase", NUM_TAPS, PHASE_WORDS);
  end

  // Word addresses
  localparam word_t WORD_ID = word_t'('h000 >> 2);
  localparam word_t WORD_PARAM = word_t'('h004 >> 2);
  localparam word_t WORD_CTRL = word_t'('h008 >> 2);
  localparam word_t WORD_STATUS = word_t'('h00C >> 2);
  localparam word_t WORD_IRQ_STATUS = word_t'('h010 >> 2);
  localparam word_t WORD_IRQ_ENABLE = word_t'('h014 >> 2);
  localparam word_t WORD_ACQ_LENGTH = word_t'('h018 >> 2);
  localparam word_t WORD_ACQ_BASE_LOW = word_t'('h020 >> 2);
  localparam word_t WORD_ACQ_BASE_HIGH = word_t'('h024 >> 2);
  localparam word_t WORD_DESC_BASE_LOW = word_t'('h028 >> 2);
  localparam word_t WORD_DESC_BASE_HIGH = word_t'('h02C >> 2);
  localparam word_t WORD_DESC_SIZE = word_t'('h030 >> 2);
  localparam word_t WORD_DESC_HEAD = word_t'('h034 >> 2);
  localparam word_t WORD_DESC_TAIL = word_t'('h038 >> 2);
  localparam word_t WORD_CPL_BASE_LOW = word_t'('h040 >> 2);
  localparam word_t WORD_CPL_BASE_HIGH = word_t'('h044 >> 2);
  localparam word_t WORD_CPL_SIZE = word_t'('h048 >> 2);
  localparam word_t WORD_CPL_HEAD = word_t'('h04C >> 2);
  localparam word_t WORD_CPL_TAIL = word_t'('h050 >> 2);
  localparam word_t WORD_ACQ_FREE = word_t'('h058 >> 2);
  localparam word_t WORD_CNT_FIRST = word_t'('h060 >> 2);
  localparam word_t WORD_CNT_LAST = WORD_CNT_FIRST + word_t'(NUM_EVENT_COUNTERS - 1);
  localparam word_t WORD_PERF_FIRST = word_t'('h090 >> 2);
  localparam word_t WORD_PERF_LAST = WORD_PERF_FIRST + word_t'(NUM_COUNTERS - PERF_CYCLES - 1);
  localparam word_t WORD_OFFSET_FIRST = word_t'('h100 >> 2);
  localparam word_t WORD_OFFSET_LAST = WORD_OFFSET_FIRST + word_t'(NUM_CHANNELS - 1);
  localparam word_t WORD_MASK_FIRST = word_t'('h300 >> 2);
  localparam word_t WORD_MASK_LAST = WORD_MASK_FIRST + word_t'(MASK_WORDS - 1);
  localparam word_t WORD_EQ_FIRST = word_t'('h310 >> 2);
  localparam word_t WORD_EQ_LAST = WORD_EQ_FIRST + word_t'(NUM_EQ_COEFS - 1);
  localparam word_t WORD_INTERP_FIRST = word_t'('h400 >> 2);
  localparam word_t WORD_INTERP_LAST = WORD_INTERP_FIRST + word_t'(COEF_SETS * PHASE_WORDS - 1);

  // Index bits of the register arrays
  localparam int COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam int COUNTER_READ_WORDS = 1 << COUNTER_INDEX_W;
  localparam int MASK_INDEX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int MASK_READ_WORDS = 1 << MASK_INDEX_W;
  localparam int EQ_INDEX_W = $clog2(NUM_EQ_COEFS);
  localparam int EQ_READ_WORDS = 1 << EQ_INDEX_W;
  localparam int TAP_INDEX_W = $clog2(PHASE_WORDS);
  localparam int COEF_INDEX_W = COEF_SET_W + TAP_INDEX_W;
  localparam int INTERP_READ_SETS = 1 << COEF_SET_W;
  localparam int MASK_WORD_BITS = (NUM_CHANNELS < APB_DATA_W) ? NUM_CHANNELS : APB_DATA_W;
  localparam int INDEX_W = (CHANNEL_W > COEF_INDEX_W) ? CHANNEL_W : COEF_INDEX_W;

  // Writable registers
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_CTRL,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ACQ_LENGTH,
    SEL_ACQ_BASE_LOW,
    SEL_ACQ_BASE_HIGH,
    SEL_DESC_BASE_LOW,
    SEL_DESC_BASE_HIGH,
    SEL_DESC_SIZE,
    SEL_DESC_TAIL,
    SEL_CPL_BASE_LOW,
    SEL_CPL_BASE_HIGH,
    SEL_CPL_SIZE,
    SEL_CPL_TAIL,
    SEL_OFFSET,
    SEL_MASK,
    SEL_EQ,
    SEL_INTERP
  } select_e;

  initial begin
    if (EPOCH_W < STATUS_EPOCH_W) $error("EPOCH_W must be at least 8");
    if (COUNT_W > COUNTER_LOW_W) $error("COUNT_W must not exceed 16");
    if (FREE_W > ACQ_FREE_MIN_LSB) $error("the free count must fit below FREE_MIN");
  end

  // APB pipeline
  logic                                                          setup;
  logic                                                          access;
  logic                                                          write_full;
  logic                                                          write_due_r;
  logic        [                APB_DATA_W-1:0]                  write_data_r;
  word_t                                                         setup_word;
  logic        [                   INDEX_W-1:0]                  setup_index;
  logic        [                APB_DATA_W-1:0]                  read_data;
  logic                                                          read_mapped;
  select_e                                                       read_select;
  logic                                                          ready_r;
  logic        [                APB_DATA_W-1:0]                  prdata_r;
  logic                                                          slverr_r;
  select_e                                                       select_r;
  logic        [                   INDEX_W-1:0]                  index_r;
  select_e                                                       write_select;

  // Registers
  logic                                                          enable_r;
  logic                                                          arm_r;
  logic                                                          disarm_r;
  logic                                                          resume_r;
  logic        [                     IRQ_W-1:0]                  irq_status_r;
  logic        [                     IRQ_W-1:0]                  irq_status_nxt;
  logic        [                     IRQ_W-1:0]                  irq_enable_r;
  logic        [                     IRQ_W-1:0]                  irq_enable_nxt;
  logic        [                     IRQ_W-1:0]                  irq_set;
  logic        [                     IRQ_W-1:0]                  irq_clear;
  logic                                                          irq_r;
  logic        [                     LEN_W-1:0]                  acq_length_r;
  logic        [     APB_DATA_W-1:ACQ_BASE_LSB]                  acq_base_low_r;
  logic        [               BASE_HIGH_W-1:0]                  acq_base_high_r;
  logic        [    APB_DATA_W-1:RING_BASE_LSB]                  desc_base_low_r;
  logic        [               BASE_HIGH_W-1:0]                  desc_base_high_r;
  logic        [                    RING_W-1:0]                  desc_size_r;
  logic        [                    RING_W-1:0]                  desc_tail_r;
  logic        [    APB_DATA_W-1:RING_BASE_LSB]                  cpl_base_low_r;
  logic        [               BASE_HIGH_W-1:0]                  cpl_base_high_r;
  logic        [                    RING_W-1:0]                  cpl_size_r;
  logic        [                    RING_W-1:0]                  cpl_tail_r;
  sample_t     [              NUM_CHANNELS-1:0]                  offset_r;
  logic        [              NUM_CHANNELS-1:0]                  mask_r;
  logic        [MASK_READ_WORDS*APB_DATA_W-1:0]                  mask_words;
  coef_t       [              NUM_EQ_COEFS-1:0]                  eq_r;
  coef_t       [             EQ_READ_WORDS-1:0]                  eq_words;
  coef_table_t                                                   interp_r;
  coef_t       [          INTERP_READ_SETS-1:0][PHASE_WORDS-1:0] interp_words;

  // Ring occupancy
  logic                                                          free_read_r;
  logic                                                          free_restart;
  logic        [                    FREE_W-1:0]                  free_low;
  logic        [                    FREE_W-1:0]                  free_min_r;
  logic        [                    FREE_W-1:0]                  free_min_nxt;

  // Epoch
  logic                                                          arm_take;
  logic                                                          arm_due;
  logic                                                          arm_go;
  logic                                                          arm_wait_r;
  logic                                                          epoch_start_r;
  logic        [                   EPOCH_W-1:0]                  epoch_r;

  // Counters
  logic                                                          perf_enable_r;
  logic        [                           5:0]                  perf_causes;
  counter_t    [              NUM_COUNTERS-1:0]                  counter_value;
  counter_t    [        COUNTER_READ_WORDS-1:0]                  counter_words;
  count_t      [              NUM_COUNTERS-1:0]                  counter_inc;
  logic        [                APB_DATA_W-1:0]                  status_value;
  logic        [           COUNTER_INDEX_W-1:0]                  counter_index;
  logic        [                 CHANNEL_W-1:0]                  offset_index;
  logic        [              MASK_INDEX_W-1:0]                  mask_index;
  logic        [                EQ_INDEX_W-1:0]                  eq_index;
  logic        [              COEF_INDEX_W-1:0]                  coef_index;
  logic        [                COEF_SET_W-1:0]                  coef_phase;
  logic        [               TAP_INDEX_W-1:0]                  coef_tap;
  logic        [                COEF_SET_W-1:0]                  write_phase;
  logic        [               TAP_INDEX_W-1:0]                  write_tap;

  // Phases of a transfer
  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable && o_pready;

  // A full write is taken in the setup phase and applied at the end of the access
  // phase, which APB puts right behind it with the same direction, strobes and data.
  // The late port enable then reaches no write enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_due_r <= 1'b0;
    end else begin
      write_due_r <= setup && i_pwrite && (i_pstrb == {STRB_W{1'b1}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) write_data_r <= i_pwdata;
  end

  assign write_full = write_due_r;
  assign setup_word = i_paddr[APB_ADDR_W-1:2];

  // Array indices of the setup address
  assign counter_index = (setup_word >= WORD_PERF_FIRST)
                       ? COUNTER_INDEX_W'(setup_word - WORD_PERF_FIRST + word_t'(PERF_CYCLES))
                       : COUNTER_INDEX_W'(setup_word - WORD_CNT_FIRST);
  assign offset_index = CHANNEL_W'(setup_word - WORD_OFFSET_FIRST);
  assign mask_index = MASK_INDEX_W'(setup_word - WORD_MASK_FIRST);
  assign eq_index = EQ_INDEX_W'(setup_word - WORD_EQ_FIRST);
  assign coef_index = COEF_INDEX_W'(setup_word - WORD_INTERP_FIRST);

  assign coef_phase = coef_index[COEF_INDEX_W-1:TAP_INDEX_W];
  assign coef_tap = coef_index[TAP_INDEX_W-1:0];

  // An arming taken this cycle shows at once, so a read right behind the ARM write
  // never sees the old epoch as armed. The epoch number moves on with the epoch start.
  logic [EPOCH_W-1:0] status_epoch;

  assign status_epoch = arm_go ? epoch_r + 1'b1 : epoch_r;
  assign status_value = {
    {(APB_DATA_W - 2 * STATUS_EPOCH_W) {1'b0}},
    status_epoch[STATUS_EPOCH_W-1:0],
    1'b0,
    i_busy,
    i_halt_cause,
    i_halted,
    i_arming || arm_take,
    i_armed && !arm_take
  };

  // Address decode
  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    read_select = SEL_NONE;
    setup_index = '0;
    case (setup_word) inside
      WORD_ID: read_data = ID_VALUE;
      WORD_PARAM: read_data = PARAM_VALUE;
      WORD_CTRL: begin
        read_data[CTRL_ENABLE] = enable_r;
        read_select = SEL_CTRL;
      end
      WORD_STATUS: read_data = status_value;
      WORD_IRQ_STATUS: begin
        read_data   = APB_DATA_W'(irq_status_r);
        read_select = SEL_IRQ_STATUS;
      end
      WORD_IRQ_ENABLE: begin
        read_data   = APB_DATA_W'(irq_enable_r);
        read_select = SEL_IRQ_ENABLE;
      end
      WORD_ACQ_LENGTH: begin
        read_data   = APB_DATA_W'(acq_length_r);
        read_select = SEL_ACQ_LENGTH;
      end
      WORD_ACQ_BASE_LOW: begin
        read_data[APB_DATA_W-1:ACQ_BASE_LSB] = acq_base_low_r;
        read_select = SEL_ACQ_BASE_LOW;
      end
      WORD_ACQ_BASE_HIGH: begin
        read_data   = APB_DATA_W'(acq_base_high_r);
        read_select = SEL_ACQ_BASE_HIGH;
      end
      WORD_DESC_BASE_LOW: begin
        read_data[APB_DATA_W-1:RING_BASE_LSB] = desc_base_low_r;
        read_select = SEL_DESC_BASE_LOW;
      end
      WORD_DESC_BASE_HIGH: begin
        read_data   = APB_DATA_W'(desc_base_high_r);
        read_select = SEL_DESC_BASE_HIGH;
      end
      WORD_DESC_SIZE: begin
        read_data   = APB_DATA_W'(desc_size_r);
        read_select = SEL_DESC_SIZE;
      end
      WORD_DESC_HEAD: read_data = APB_DATA_W'(i_desc_head);
      WORD_DESC_TAIL: begin
        read_data   = APB_DATA_W'(desc_tail_r);
        read_select = SEL_DESC_TAIL;
      end
      WORD_CPL_BASE_LOW: begin
        read_data[APB_DATA_W-1:RING_BASE_LSB] = cpl_base_low_r;
        read_select = SEL_CPL_BASE_LOW;
      end
      WORD_CPL_BASE_HIGH: begin
        read_data   = APB_DATA_W'(cpl_base_high_r);
        read_select = SEL_CPL_BASE_HIGH;
      end
      WORD_CPL_SIZE: begin
        read_data   = APB_DATA_W'(cpl_size_r);
        read_select = SEL_CPL_SIZE;
      end
      WORD_CPL_HEAD: read_data = APB_DATA_W'(i_cpl_head);
      WORD_CPL_TAIL: begin
        read_data   = APB_DATA_W'(cpl_tail_r);
        read_select = SEL_CPL_TAIL;
      end
      WORD_ACQ_FREE: begin
        read_data[ACQ_FREE_LSB+:FREE_W] = i_acq_free;
        read_data[ACQ_FREE_MIN_LSB+:FREE_W] = free_low;
      end
      [WORD_CNT_FIRST : WORD_CNT_LAST], [WORD_PERF_FIRST : WORD_PERF_LAST]: begin
        read_data = counter_words[counter_index];
      end
      [WORD_OFFSET_FIRST : WORD_OFFSET_LAST]: begin
        setup_index[CHANNEL_W-1:0] = offset_index;
        read_data = APB_DATA_W'(unsigned'(offset_r[offset_index]));
        read_select = SEL_OFFSET;
      end
      [WORD_MASK_FIRST : WORD_MASK_LAST]: begin
        setup_index[MASK_INDEX_W-1:0] = mask_index;
        read_data = mask_words[mask_index*APB_DATA_W+:APB_DATA_W];
        read_select = SEL_MASK;
      end
      [WORD_EQ_FIRST : WORD_EQ_LAST]: begin
        setup_index[EQ_INDEX_W-1:0] = eq_index;
        read_data = APB_DATA_W'(unsigned'(eq_words[eq_index]));
        read_select = SEL_EQ;
      end
      [WORD_INTERP_FIRST : WORD_INTERP_LAST]: begin
        setup_index[COEF_INDEX_W-1:0] = coef_index;
        read_data = APB_DATA_W'(unsigned'(interp_words[coef_phase][coef_tap]));
        if (int'(coef_tap) < NUM_TAPS) read_select = SEL_INTERP;
      end
      default: read_mapped = 1'b0;
    endcase
  end

  // Setup phase: registered response and write select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      prdata_r <= '0;
      slverr_r <= 1'b0;
      select_r <= SEL_NONE;
      index_r  <= '0;
    end else begin
      ready_r  <= 1'b1;
      prdata_r <= (setup && !i_pwrite) ? read_data : '0;
      slverr_r <= setup && !read_mapped;
      select_r <= setup ? read_select : SEL_NONE;
      if (setup) index_r <= setup_index;
    end
  end

  assign write_phase  = index_r[COEF_INDEX_W-1:TAP_INDEX_W];
  assign write_tap    = index_r[TAP_INDEX_W-1:0];
  assign o_pready     = ready_r && i_rst_n;
  assign o_prdata     = prdata_r;
  assign o_pslverr    = slverr_r;
  assign write_select = write_full ? select_r : SEL_NONE;

  // Controls; DISARM in the same write as ARM is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      arm_r    <= 1'b0;
      disarm_r <= 1'b0;
      resume_r <= 1'b0;
    end else begin
      arm_r    <= 1'b0;
      disarm_r <= 1'b0;
      resume_r <= 1'b0;
      if (write_select == SEL_CTRL) begin
        enable_r <= write_data_r[CTRL_ENABLE];
        arm_r    <= write_data_r[CTRL_ARM];
        disarm_r <= write_data_r[CTRL_DISARM] && !write_data_r[CTRL_ARM];
        resume_r <= write_data_r[CTRL_RESUME];
      end
    end
  end

  assign o_enable = enable_r;
  assign o_arm = arm_r;
  assign o_disarm = disarm_r;
  assign o_resume = resume_r;

  // Interrupt; a bit set in the cycle of its clear stays set. A discard that freed no
  // slot raises nothing.
  assign irq_set[IRQ_RECORD] = i_irq_record;
  assign irq_set[IRQ_HALT] = i_irq_halt;
  assign irq_set[IRQ_DROP] = i_irq_drop;
  assign irq_set[IRQ_DISCARD] = i_discard_done && (i_discard_count != '0);
  assign irq_set[IRQ_ERROR] = i_irq_error;
  assign irq_clear = (write_select == SEL_IRQ_STATUS) ? write_data_r[IRQ_W-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt = (write_select == SEL_IRQ_ENABLE) ? write_data_r[IRQ_W-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // Ring occupancy low-water mark. A read covers the counts up to its setup cycle,
  // and the next one starts with the count of this read's access phase.
  assign free_low = (i_acq_free < free_min_r) ? i_acq_free : free_min_r;
  assign free_restart = free_read_r && access;
  assign free_min_nxt = free_restart ? i_acq_free : free_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_read_r <= 1'b0;
      free_min_r  <= FREE_W'(NUM_SLOTS);
    end else begin
      free_read_r <= setup && !i_pwrite && setup_word == WORD_ACQ_FREE;
      free_min_r  <= free_min_nxt;
    end
  end

  // Ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_base_low_r   <= '0;
      acq_base_high_r  <= '0;
      desc_base_low_r  <= '0;
      desc_base_high_r <= '0;
      desc_size_r      <= '0;
      desc_tail_r      <= '0;
      cpl_base_low_r   <= '0;
      cpl_base_high_r  <= '0;
      cpl_size_r       <= '0;
      cpl_tail_r       <= '0;
    end else begin
      case (write_select)
        SEL_ACQ_BASE_LOW: acq_base_low_r <= write_data_r[APB_DATA_W-1:ACQ_BASE_LSB];
        SEL_ACQ_BASE_HIGH: acq_base_high_r <= write_data_r[BASE_HIGH_W-1:0];
        SEL_DESC_BASE_LOW: desc_base_low_r <= write_data_r[APB_DATA_W-1:RING_BASE_LSB];
        SEL_DESC_BASE_HIGH: desc_base_high_r <= write_data_r[BASE_HIGH_W-1:0];
        SEL_DESC_SIZE: desc_size_r <= write_data_r[RING_W-1:0];
        SEL_DESC_TAIL: desc_tail_r <= write_data_r[RING_W-1:0];
        SEL_CPL_BASE_LOW: cpl_base_low_r <= write_data_r[APB_DATA_W-1:RING_BASE_LSB];
        SEL_CPL_BASE_HIGH: cpl_base_high_r <= write_data_r[BASE_HIGH_W-1:0];
        SEL_CPL_SIZE: cpl_size_r <= write_data_r[RING_W-1:0];
        SEL_CPL_TAIL: cpl_tail_r <= write_data_r[RING_W-1:0];
        default: ;
      endcase
    end
  end

  assign o_acq_base  = {acq_base_high_r, acq_base_low_r, ACQ_BASE_LSB'(0)};
  assign o_desc_base = {desc_base_high_r, desc_base_low_r, RING_BASE_LSB'(0)};
  assign o_desc_size = desc_size_r;
  assign o_desc_tail = desc_tail_r;
  assign o_cpl_base  = {cpl_base_high_r, cpl_base_low_r, RING_BASE_LSB'(0)};
  assign o_cpl_size  = cpl_size_r;
  assign o_cpl_tail  = cpl_tail_r;

  // Capture set and interpolation coefficients
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_length_r <= ACQ_LENGTH_RESET;
      offset_r     <= '0;
      mask_r       <= '0;
      eq_r         <= '0;
      eq_r[0]      <= EQ_CENTER_RESET;
      interp_r     <= '0;
    end else begin
      case (write_select)
        SEL_ACQ_LENGTH: acq_length_r <= write_data_r[LEN_W-1:0];
        SEL_OFFSET: offset_r[index_r[CHANNEL_W-1:0]] <= write_data_r[SAMPLE_W-1:0];
        SEL_MASK: begin
          mask_r[index_r[MASK_INDEX_W-1:0]*APB_DATA_W+:MASK_WORD_BITS] <=
              write_data_r[MASK_WORD_BITS-1:0];
        end
        SEL_EQ: eq_r[index_r[EQ_INDEX_W-1:0]] <= write_data_r[COEF_W-1:0];
        SEL_INTERP: begin
          interp_r[write_phase][write_tap] <= write_data_r[COEF_W-1:0];
        end
        default: ;
      endcase
    end
  end

  assign o_acq_length = acq_length_r;
  assign o_offset     = offset_r;
  assign o_mask       = mask_r;
  assign o_eq_coef    = eq_r;

  // Read views padded to a power of two
  always_comb begin
    counter_words                   = '0;
    counter_words[NUM_COUNTERS-1:0] = counter_value;
    mask_words                      = '0;
    mask_words[NUM_CHANNELS-1:0]    = mask_r;
    eq_words                        = '0;
    eq_words[NUM_EQ_COEFS-1:0]      = eq_r;
    interp_words                    = '0;
    for (int set = 0; set < COEF_SETS; set++) begin
      interp_words[set][NUM_TAPS-1:0] = interp_r[set];
    end
  end

  assign o_interp_coef = interp_r;

  // Epoch number and start
  // An arming that finds both coefficient sets in use waits here while capture keeps
  // it pending. Capture drops it on a frame reset only in a cycle with the hold
  // asserted, so no start pulse follows a dropped arming.
  assign arm_take = arm_r && !i_arming;
  assign arm_due = arm_take || (arm_wait_r && i_arming);
  assign arm_go = arm_due && !i_arm_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_wait_r    <= 1'b0;
      epoch_start_r <= 1'b0;
      epoch_r       <= '0;
    end else begin
      arm_wait_r    <= arm_due && i_arm_hold;
      epoch_start_r <= arm_go;
      if (arm_go) epoch_r <= epoch_r + 1'b1;
    end
  end

  assign o_epoch_start                = epoch_start_r;
  assign o_epoch                      = epoch_r;

  // Counters
  assign counter_inc[CNT_CAPTURED]    = count_t'(i_cnt_captured);
  assign counter_inc[CNT_DROP_RING]   = i_cnt_drop_ring;
  assign counter_inc[CNT_DROP_FIFO]   = i_cnt_drop_fifo;
  assign counter_inc[CNT_WRITE_ERR]   = count_t'(i_cnt_write_err);
  assign counter_inc[CNT_DISCARDED]   = i_discard_done ? i_discard_count : '0;
  assign counter_inc[CNT_IGNORED]     = i_count_valid ? i_count_ignored : '0;
  assign counter_inc[CNT_CAPTURE_SAT] = i_count_valid ? i_count_sat : '0;
  assign counter_inc[CNT_OUT_SAT]     = i_cnt_out_sat;
  assign counter_inc[CNT_ENSEMBLES]   = count_t'(i_cnt_ensembles);
  assign counter_inc[CNT_ABORTED]     = count_t'(i_cnt_aborted);
  assign counter_inc[PERF_ANGLES]     = count_t'(i_perf_angles);

  // Delay the enable by the register stage of the scheduler's cycle events, so that
  // the cycle count and the six causes cover the same cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_enable_r <= 1'b0;
    end else begin
      perf_enable_r <= enable_r;
    end
  end

  assign perf_causes = {
    i_perf_idle,
    i_perf_stall_out,
    i_perf_stall_delay,
    i_perf_stall_rows,
    i_perf_starved,
    i_perf_busy
  } & {6{perf_enable_r}};

  assign counter_inc[PERF_CYCLES] = count_t'(perf_enable_r);
  assign counter_inc[PERF_BUSY] = count_t'(perf_causes[0]);
  assign counter_inc[PERF_STARVED] = count_t'(perf_causes[1]);
  assign counter_inc[PERF_STALL_ROWS] = count_t'(perf_causes[2]);
  assign counter_inc[PERF_STALL_DELAY] = count_t'(perf_causes[3]);
  assign counter_inc[PERF_STALL_OUT] = count_t'(perf_causes[4]);
  assign counter_inc[PERF_IDLE] = count_t'(perf_causes[5]);

  // Increments of more than one come late in the cycle from other units, so they are
  // registered ahead of their add and reach the count one cycle later. A single event
  // adds its own bit, which keeps the cycle accounting exact.
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    if (WIDE_INCREMENT[k]) begin : g_wide
      count_t inc_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          inc_r <= '0;
        end else begin
          inc_r <= counter_inc[k];
        end
      end

      cbf_counter_split #(
          .WIDTH(COUNTER_W),
          .LOW_W(COUNTER_LOW_W),
          .INC_W(COUNT_W)
      ) u_counter (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(1'b0),
          .i_inc  (inc_r),
          .o_value(counter_value[k])
      );
    end else begin : g_event
      cbf_counter_split #(
          .WIDTH(COUNTER_W),
          .LOW_W(COUNTER_LOW_W),
          .INC_W(1)
      ) u_counter (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(1'b0),
          .i_inc  (counter_inc[k][0]),
          .o_value(counter_value[k])
      );
    end
  end

  // APB protocol as seen here
  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
      i_psel && (!i_penable || !o_pready)
  ))
  else $error("APB access phase without a setup phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pprot
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))))
  else $error("APB address, direction or write data changed during a transfer");

  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_due_r |-> access && i_pwrite &&
    i_pwdata == write_data_r)
  else $error("register write taken outside the access phase of its transfer");

  a_apb_zero_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> o_pready)
  else $error("APB access phase with a wait state");

  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("PREADY high in reset");

  a_pslverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable)
  else $error("PSLVERR outside an access phase");

  // Controls and interrupt
  a_arm_disarm_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_arm && o_disarm))
  else $error("ARM and DISARM pulses together");

  a_arm_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm |=> !o_arm)
  else $error("ARM pulse longer than one cycle");

  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_set != '0 |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("interrupt event lost");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r))
  else $error("interrupt level differs from the enabled status");

  // Ring occupancy
  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_free <= FREE_W'(NUM_SLOTS))
  else $error("ring free count above the slot count");

  a_free_min_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_min_r <= FREE_W'(NUM_SLOTS))
  else $error("FREE_MIN above the slot count");

  a_free_min_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_read_r && access |->
    o_prdata[ACQ_FREE_MIN_LSB+:FREE_W] <= o_prdata[ACQ_FREE_LSB+:FREE_W])
  else $error("FREE_MIN read above FREE");

  a_free_min_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_restart |=> free_min_r == $past(
      i_acq_free
  ))
  else $error("FREE_MIN not restarted by a read");

  a_free_min_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_restart |=> free_min_r <= $past(
      free_min_r
  ) && free_min_r <= $past(
      i_acq_free
  ))
  else $error("FREE_MIN rose without a read");

  // Cycle accounting: one busy or idle cause with every counted cycle, none without
  a_perf_one_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      perf_causes
  ) == int'(counter_inc[PERF_CYCLES][0]))
  else $error("cycle counted without exactly one busy or idle cause");

endmodule
