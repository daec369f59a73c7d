// Register file testbench: directed and random APB traffic, events and resets, checked
// every cycle by the register model

module tb_regs;
  import cbf_pkg::*;

  localparam int NC = NUM_CHANNELS;
  localparam int COUNT_W = 16;
  localparam int RING_W = 16;
  localparam int MASK_WORDS = (NC + 31) / 32;
  localparam int NUM_COEFS = COEF_SETS * NUM_TAPS;
  localparam int NUM_COUNTERS = 18;
  localparam int PERF_CYCLES = 10;
  localparam int CLOCK_HALF = 1042;
  localparam int WRAP_CYCLES = 65600;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int FREE_W = $clog2(NUM_SLOTS + 1);

  // Counters fed by a one-bit pulse; the others take a count
  localparam logic [NUM_COUNTERS-1:0] PULSE_COUNTER = 18'b11_1111_1111_0000_1001;

  // Counters fed by a count beside a strobe (CNT_DISCARDED, CNT_IGNORED_FRAMES and
  // CNT_CAPTURE_SAT), and interrupt bits with a port of their own (all but DISCARD)
  localparam logic [NUM_COUNTERS-1:0] STROBED_COUNTER = 18'b00_0000_0000_0111_0000;
  localparam int CNT_DISCARDED = 4;
  localparam int CNT_IGNORED = 5;
  localparam int IRQ_DISCARD = 3;
  localparam logic [4:0] IRQ_PORTS = 5'b10111;

  // Busy and the idle causes, of which the scheduler asserts exactly one per cycle
  localparam logic [NUM_COUNTERS-1:0] CAUSE_COUNTER = 18'b11_1101_1000_0000_0000;
  localparam int NUM_CAUSES = 6;
  localparam int CAUSE_INDEX[NUM_CAUSES] = '{11, 12, 14, 16, 15, 17};

  // Event counters that the testbench alone drives, and counters that take a count
  // on a port of their own
  localparam int RAMP_COUNTERS = 5;
  localparam int RAMP_COUNTER[RAMP_COUNTERS] = '{0, 3, 8, 9, 13};
  localparam int WIDE_COUNTER[3] = '{1, 2, 7};

  // Register model and checker
  import "DPI-C" function void regs_init(
    input int num_channels,
    input int num_depths
  );
  import "DPI-C" function void regs_cycle(
    input int rst_n,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata,
    input int pstrb,
    input int prdata,
    input int pready,
    input int pslverr,
    input int irq,
    input int controls,
    input int status_in,
    input int irq_set,
    input int desc_head,
    input int cpl_head,
    input int inc[],
    input int epoch,
    input int epoch_start,
    input int ring[],
    input int acq_length,
    input int offset[],
    input int mask[],
    input int eq[],
    input int interp_coef[],
    input int arm_hold,
    input int arm_dropped,
    input int discard_done,
    input int discard_count,
    input int count_valid,
    input int count_ignored,
    input int count_sat,
    input int acq_free
  );
  import "DPI-C" function int regs_errors();
  import "DPI-C" function int regs_finish();

  // One APB transfer as queued by a test sequence
  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          gap;         // idle cycles before the setup phase
    int          setup_inc;   // counter incremented in the setup cycle, or -1
    int          access_irq;  // interrupt events forced in the access cycle, or -1
    int          near_inc;    // counter given near_amount near_offset cycles from setup, or -1
    logic [15:0] near_amount;
    int          near_offset;
  } xfer_t;

  // An increment placed at a given clock edge of the driver
  typedef struct {
    longint      edge_index;
    int          counter;
    logic [15:0] amount;
  } placed_inc_t;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic    [  APB_ADDR_W-1:0]               paddr;
  logic    [  APB_DATA_W-1:0]               pwdata;
  logic    [             3:0]               pstrb;
  logic    [             2:0]               pprot;
  logic    [  APB_DATA_W-1:0]               prdata;
  logic                                     pready;
  logic                                     pslverr;
  logic                                     irq;
  logic                                     enable;
  logic                                     arm;
  logic                                     disarm;
  logic                                     resume;
  logic                                     armed;
  logic                                     arming;
  logic                                     halted;
  logic    [             2:0]               halt_cause;
  logic                                     busy;
  logic    [      RING_W-1:0]               desc_head;
  logic    [      RING_W-1:0]               cpl_head;
  logic    [             4:0]               irq_set;
  logic    [     COUNT_W-1:0]               count_inc   [NUM_COUNTERS];
  logic                                     discard_done;
  logic    [     COUNT_W-1:0]               discard_count;
  logic                                     count_valid;
  logic    [     COUNT_W-1:0]               count_ignored;
  logic    [     COUNT_W-1:0]               count_sat;
  logic    [      FREE_W-1:0]               acq_free;
  addr_t                                    acq_base;
  addr_t                                    desc_base;
  logic    [      RING_W-1:0]               desc_size;
  logic    [      RING_W-1:0]               desc_tail;
  addr_t                                    cpl_base;
  logic    [      RING_W-1:0]               cpl_size;
  logic    [      RING_W-1:0]               cpl_tail;
  logic    [       LEN_W-1:0]               acq_length;
  sample_t [          NC-1:0]               offset;
  logic    [          NC-1:0]               mask;
  coef_t   [NUM_EQ_COEFS-1:0]               eq_coef;
  logic                                     arm_hold;
  coef_table_t                              interp_coef;
  logic                                     epoch_start;
  logic    [             7:0]               epoch;

  cbf_regs #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .o_enable         (enable),
      .o_arm            (arm),
      .o_disarm         (disarm),
      .o_resume         (resume),
      .i_armed          (armed),
      .i_arming         (arming),
      .i_halted         (halted),
      .i_halt_cause     (halt_cause),
      .i_busy           (busy),
      .i_arm_hold       (arm_hold),
      .i_desc_head      (desc_head),
      .i_cpl_head       (cpl_head),
      .i_irq_record     (irq_set[0]),
      .i_irq_halt       (irq_set[1]),
      .i_irq_drop       (irq_set[2]),
      .i_irq_error      (irq_set[4]),
      .i_cnt_captured   (count_inc[0][0]),
      .i_cnt_drop_ring  (count_inc[1]),
      .i_cnt_drop_fifo  (count_inc[2]),
      .i_cnt_write_err  (count_inc[3][0]),
      .i_cnt_out_sat    (count_inc[7]),
      .i_cnt_ensembles  (count_inc[8][0]),
      .i_cnt_aborted    (count_inc[9][0]),
      .i_perf_busy      (count_inc[11][0]),
      .i_perf_starved   (count_inc[12][0]),
      .i_perf_angles    (count_inc[13][0]),
      .i_perf_stall_rows(count_inc[14][0]),
      .i_perf_stall_delay(count_inc[16][0]),
      .i_perf_stall_out (count_inc[15][0]),
      .i_perf_idle      (count_inc[17][0]),
      .i_discard_done   (discard_done),
      .i_discard_count  (discard_count),
      .i_count_valid    (count_valid),
      .i_count_ignored  (count_ignored),
      .i_count_sat      (count_sat),
      .i_acq_free       (acq_free),
      .o_acq_base       (acq_base),
      .o_desc_base      (desc_base),
      .o_desc_size      (desc_size),
      .o_desc_tail      (desc_tail),
      .o_cpl_base       (cpl_base),
      .o_cpl_size       (cpl_size),
      .o_cpl_tail       (cpl_tail),
      .o_acq_length     (acq_length),
      .o_offset         (offset),
      .o_mask           (mask),
      .o_eq_coef        (eq_coef),
      .o_interp_coef    (interp_coef),
      .o_epoch_start    (epoch_start),
      .o_epoch          (epoch)
  );

  // Clock
  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Stimulus settings
  xfer_t queue[$];
  int    reset_request;
  int    event_percent;
  bit    events_on;
  bit    wrap_mode;
  bit    empty_discards;
  int    free_percent;
  int    take_percent;
  int    ramp_left;
  logic  [NUM_COUNTERS-1:0] ramp_mask;
  placed_inc_t placed[$];
  longint edge_index;

  // Driver state
  typedef enum {
    STAGE_NONE,
    STAGE_GAP,
    STAGE_SETUP,
    STAGE_ACCESS
  } stage_e;
  stage_e stage;
  xfer_t  cur;
  int     gap_left;
  int     reset_left;
  int     cause;
  int     free_next;

  // Nonzero amounts: small, moderate, any, and the largest
  function automatic logic [COUNT_W-1:0] amount_of(int pick);
    case (pick)
      0: return COUNT_W'($urandom_range(1, 3));
      1: return COUNT_W'($urandom_range(1, 64));
      2: return COUNT_W'($urandom);
      default: return '1;
    endcase
  endfunction

  function automatic logic [COUNT_W-1:0] random_count(int k);
    if (STROBED_COUNTER[k]) return '0;
    if (wrap_mode && !PULSE_COUNTER[k] && k != PERF_CYCLES) return '1;
    if (!events_on || $urandom_range(99) >= event_percent || k == PERF_CYCLES) return '0;
    if (PULSE_COUNTER[k]) return COUNT_W'(1);
    return amount_of($urandom_range(3));
  endfunction

  // A strobe and the count beside it are drawn apart, so counts also arrive with the
  // strobe low, where they must count nothing
  function automatic logic random_strobe();
    if (wrap_mode) return 1'b1;
    return events_on && $urandom_range(99) < event_percent;
  endfunction

  function automatic logic [COUNT_W-1:0] random_amount();
    int pick;
    if (wrap_mode) return '1;
    pick = $urandom_range(4);
    return (pick == 0) ? '0 : amount_of(pick - 1);
  endfunction

  // Events, status inputs and the APB manager, all driven from one process. The
  // driver's own state takes blocking assignments, so later steps of the same edge see it.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    // Events of the next cycle
    irq_set <= (events_on && $urandom_range(99) < event_percent) ? 5'($urandom) & IRQ_PORTS :
        5'd0;
    cause = CAUSE_INDEX[$urandom_range(NUM_CAUSES-1)];
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_inc[k] <= CAUSE_COUNTER[k] ? COUNT_W'(k == cause) : random_count(k);
    end
    discard_done  <= empty_discards ? 1'($urandom) : random_strobe();
    discard_count <= empty_discards ? '0 : random_amount();
    count_valid   <= random_strobe();
    count_ignored <= random_amount();
    count_sat     <= random_amount();
    if ($urandom_range(99) < 5) begin
      halted     <= 1'($urandom);
      halt_cause <= 3'($urandom);
      busy       <= 1'($urandom);
    end
    if ($urandom_range(99) < 5) desc_head <= RING_W'($urandom);
    if ($urandom_range(99) < 5) cpl_head <= RING_W'($urandom);

    // Ring stand-in: its free count is a register reset with the block, and it moves
    // by a take, a free, both, or a discard of several slots
    free_next = int'(acq_free);
    if (events_on && $urandom_range(99) < free_percent) begin
      if ($urandom_range(99) < take_percent && free_next > 0) free_next--;
      if ($urandom_range(99) >= take_percent && free_next < NUM_SLOTS) free_next++;
      if ($urandom_range(29) == 0) free_next += $urandom_range(NUM_SLOTS - free_next);
    end
    acq_free <= rst_n ? FREE_W'(free_next) : FREE_W'(NUM_SLOTS);

    // Reset
    if (reset_request > 0) begin
      reset_left    = reset_request;
      reset_request = 0;
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n   <= 1'b0;
      psel    <= 1'b0;
      penable <= 1'b0;
      stage = STAGE_NONE;
    end else begin
      rst_n <= 1'b1;

      // A transfer completes in an access cycle with PREADY
      if (stage == STAGE_ACCESS && pready) stage = STAGE_NONE;
      if (stage == STAGE_SETUP) begin
        penable <= 1'b1;
        stage = STAGE_ACCESS;
        if (cur.access_irq >= 0) begin
          irq_set      <= 5'(cur.access_irq) & IRQ_PORTS;
          discard_done <= cur.access_irq[IRQ_DISCARD];
          if (cur.access_irq[IRQ_DISCARD]) discard_count <= COUNT_W'($urandom_range(1, 64));
        end
      end
      if (stage == STAGE_NONE && queue.size() > 0) begin
        cur      = queue.pop_front();
        gap_left = cur.gap;
        stage    = STAGE_GAP;
        if (cur.near_inc >= 0) begin
          placed.push_back('{edge_index + longint'(cur.gap + cur.near_offset), cur.near_inc,
                             cur.near_amount});
        end
      end
      if (stage == STAGE_GAP && gap_left == 0) begin
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= cur.write;
        paddr   <= cur.addr;
        pwdata  <= cur.write ? cur.data : 32'($urandom);
        pstrb   <= cur.write ? cur.strb : 4'($urandom);
        pprot   <= 3'($urandom);
        stage = STAGE_SETUP;
        if (cur.setup_inc >= 0 && CAUSE_COUNTER[cur.setup_inc]) begin
          for (int k = 0; k < NUM_COUNTERS; k++) begin
            if (CAUSE_COUNTER[k]) count_inc[k] <= COUNT_W'(k == cur.setup_inc);
          end
        end else if (cur.setup_inc == CNT_DISCARDED) begin
          discard_done  <= 1'b1;
          discard_count <= 7;
        end else if (cur.setup_inc >= 0 && STROBED_COUNTER[cur.setup_inc]) begin
          count_valid <= 1'b1;
          if (cur.setup_inc == CNT_IGNORED) count_ignored <= 7;
          else count_sat <= 7;
        end else if (cur.setup_inc >= 0) begin
          count_inc[cur.setup_inc] <= PULSE_COUNTER[cur.setup_inc] ? 1 : 7;
        end
      end else if (stage == STAGE_GAP || stage == STAGE_NONE) begin
        // Idle: PENABLE and the buses may be anything while PSEL is low
        if (stage == STAGE_GAP) gap_left--;
        psel    <= 1'b0;
        penable <= 1'($urandom);
        pwrite  <= 1'($urandom);
        paddr   <= APB_ADDR_W'($urandom);
        pwdata  <= 32'($urandom);
        pstrb   <= 4'($urandom);
      end
    end

    // Ramps and placed increments override the events drawn above
    if (ramp_left > 0) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (ramp_mask[k]) count_inc[k] <= COUNT_W'(1);
      end
      ramp_left--;
    end
    foreach (placed[i]) begin
      if (placed[i].edge_index == edge_index) count_inc[placed[i].counter] <= placed[i].amount;
    end
    for (int i = placed.size() - 1; i >= 0; i--) begin
      if (placed[i].edge_index <= edge_index) placed.delete(i);
    end
    edge_index++;
  end
  /* verilator lint_on BLKSEQ */

  // Coefficient-set hold as the engine would drive it: off, on, or in random stretches
  typedef enum {
    HOLD_OFF,
    HOLD_ON,
    HOLD_RANDOM
  } hold_mode_e;
  hold_mode_e hold_mode;
  int         hold_left;

  always @(posedge clk) begin
    case (hold_mode)
      HOLD_OFF: arm_hold <= 1'b0;
      HOLD_ON:  arm_hold <= 1'b1;
      default: begin
        if (hold_left == 0) begin
          arm_hold  <= 1'($urandom_range(1));
          hold_left <= ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 40);
        end else begin
          hold_left <= hold_left - 1;
        end
      end
    endcase
  end

  // Capture stand-in. An ARM waits for its epoch start and completes a few cycles
  // after it. A DISARM while arming is held to the end of the arming, and one while
  // armed ends it at once. A frame reset stand-in drops a waiting arming in a cycle
  // with the hold asserted.
  int arm_timer;
  bit go_seen;
  bit disarm_held;
  bit arm_dropped;
  int drop_percent;

  always @(posedge clk) begin
    arm_dropped <= 1'b0;
    if (!rst_n) begin
      arming      <= 1'b0;
      armed       <= 1'b0;
      arm_timer   <= 0;
      go_seen     <= 1'b0;
      disarm_held <= 1'b0;
    end else if (arm && !arming) begin
      arming      <= 1'b1;
      armed       <= 1'b0;
      go_seen     <= 1'b0;
      disarm_held <= 1'b0;
    end else if (disarm && !arming) begin
      armed <= 1'b0;
    end else if (arming && !go_seen) begin
      if (epoch_start) begin
        go_seen   <= 1'b1;
        arm_timer <= $urandom_range(2, 12);
      end else if (arm_hold && $urandom_range(99) < drop_percent) begin
        arming      <= 1'b0;
        disarm_held <= 1'b0;
        arm_dropped <= 1'b1;
      end
      if (disarm) disarm_held <= 1'b1;
    end else if (arming) begin
      if (disarm) disarm_held <= 1'b1;
      if (arm_timer == 0) begin
        arming <= 1'b0;
        armed  <= !disarm_held && !disarm;
      end else if (arm_timer > 0) begin
        arm_timer <= arm_timer - 1;
      end
    end
  end

  // Monitor: every cycle goes to the checker
  int inc_int[NUM_COUNTERS];
  int ring_int[10];
  int offset_int[NC];
  int mask_int[MASK_WORDS];
  int eq_int[NUM_EQ_COEFS];
  int coef_int[NUM_COEFS];
  logic [MASK_WORDS*32-1:0] mask_padded;

  // The arrays are filled and handed over in the same step, hence blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      inc_int[k] = PULSE_COUNTER[k] ? int'(count_inc[k][0]) : int'(count_inc[k]);
    end
    ring_int[0] = int'(acq_base[31:0]);
    ring_int[1] = int'(acq_base[AXI_ADDR_W-1:32]);
    ring_int[2] = int'(desc_base[31:0]);
    ring_int[3] = int'(desc_base[AXI_ADDR_W-1:32]);
    ring_int[4] = int'(desc_size);
    ring_int[5] = int'(desc_tail);
    ring_int[6] = int'(cpl_base[31:0]);
    ring_int[7] = int'(cpl_base[AXI_ADDR_W-1:32]);
    ring_int[8] = int'(cpl_size);
    ring_int[9] = int'(cpl_tail);
    for (int c = 0; c < NC; c++) offset_int[c] = int'(unsigned'(offset[c]));
    mask_padded = '0;
    mask_padded[NC-1:0] = mask;
    for (int w = 0; w < MASK_WORDS; w++) mask_int[w] = int'(mask_padded[32*w+:32]);
    for (int k = 0; k < NUM_EQ_COEFS; k++) eq_int[k] = int'(unsigned'(eq_coef[k]));
    for (int k = 0; k < NUM_COEFS; k++) begin
      coef_int[k] = int'(unsigned'(interp_coef[k/NUM_TAPS][k%NUM_TAPS]));
    end
    regs_cycle(int'(rst_n), int'(psel), int'(penable), int'(pwrite), int'(paddr), int'(pwdata),
               int'(pstrb), int'(prdata), int'(pready), int'(pslverr), int'(irq), int'({
               resume, disarm, arm, enable}), int'({busy, halt_cause, halted, arming, armed}),
               int'(irq_set), int'(desc_head), int'(cpl_head), inc_int, int'(epoch),
               int'(epoch_start), ring_int, int'(acq_length), offset_int, mask_int, eq_int,
               coef_int, int'(arm_hold), int'(arm_dropped), int'(discard_done),
               int'(discard_count), int'(count_valid), int'(count_ignored), int'(count_sat),
               int'(acq_free));
    if (regs_errors() != 0) $fatal(1, "tb_regs: FAIL");
  end
  /* verilator lint_on BLKSEQ */

  // Sequence helpers
  function automatic xfer_t make(logic write, int addr, int data, int strb = 'hF, int gap = 0);
    xfer_t t;
    t.write      = write;
    t.addr       = 12'(addr);
    t.data       = 32'(data);
    t.strb       = 4'(strb);
    t.gap        = gap;
    t.setup_inc  = -1;
    t.access_irq = -1;
    t.near_inc   = -1;
    t.near_amount = '0;
    t.near_offset = 0;
    return t;
  endfunction

  task automatic wr(int addr, int data, int strb = 'hF, int gap = 0);
    queue.push_back(make(1'b1, addr, data, strb, gap));
  endtask

  task automatic rd(int addr, int gap = 0);
    queue.push_back(make(1'b0, addr, 0, 'hF, gap));
  endtask

  task automatic drain();
    while (queue.size() > 0 || stage != STAGE_NONE) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic reset_now(int cycles);
    reset_request = cycles;
    @(posedge clk);
    while (reset_left > 0) @(posedge clk);
  endtask

  // A read with the carrying increment placed offset cycles from its setup, then
  // three reads back to back
  task automatic carry_reads(int addr, int counter, logic [15:0] amount, int offset);
    xfer_t t = make(1'b0, addr, 0, 'hF, 4);
    t.near_inc = counter;
    t.near_amount = amount;
    t.near_offset = offset;
    queue.push_back(t);
    repeat (3) rd(addr);
  endtask

  // Coefficient k of the table in tap order, and a reserved word past a phase's taps
  function automatic int coef_addr(int k);
    return 'h400 + 32 * (k / NUM_TAPS) + 4 * (k % NUM_TAPS);
  endfunction

  function automatic int reserved_coef_addr();
    return 'h400 + 32 * $urandom_range(COEF_SETS - 1) + 4 * $urandom_range(NUM_TAPS, 7);
  endfunction

  // Unmapped word addresses of this build
  function automatic int hole_addr();
    case ($urandom_range(
        9
    ))
      0: return 'h01C;
      1: return 'h03C;
      2: return 'h054 + 8 * $urandom_range(1);
      3: return 'h088 + 4 * $urandom_range(1);
      4: return 'h0B0 + 4 * $urandom_range(19);
      5: return (NC < 128) ? 'h100 + 4 * $urandom_range(NC, 127) : 'h30C;
      6: return 'h300 + 4 * $urandom_range(MASK_WORDS, 3);
      7: return 'h31C + 4 * $urandom_range(56);
      8: return 'h820 + 4 * $urandom_range(503);
      default: return (NC < 128) ? 'h200 + 4 * $urandom_range(63) : 'h3FC;
    endcase
  endfunction

  function automatic int fixed_addr();
    int fixed[] = '{
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h018,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h034,
        'h038,
        'h040,
        'h044,
        'h048,
        'h04C,
        'h050,
        'h058
    };
    if ($urandom_range(2) == 0) begin
      return ($urandom_range(1) == 0) ? 'h060 + 4 * $urandom_range(9) :
          'h090 + 4 * $urandom_range(7);
    end
    return fixed[$urandom_range(fixed.size()-1)];
  endfunction

  function automatic int random_addr();
    int a;
    int r = $urandom_range(99);
    if (r < 35) a = fixed_addr();
    else if (r < 50) a = 'h100 + 4 * $urandom_range(NC - 1);
    else if (r < 55) a = 'h300 + 4 * $urandom_range(MASK_WORDS - 1);
    else if (r < 60) a = 'h310 + 4 * $urandom_range(2);
    else if (r < 75) a = coef_addr($urandom_range(NUM_COEFS - 1));
    else if (r < 78) a = reserved_coef_addr();
    else if (r < 92) a = hole_addr();
    else a = $urandom_range('hFFC);
    if ($urandom_range(7) == 0) a = a | $urandom_range(3);
    return a;
  endfunction

  function automatic int random_data(int addr);
    int d = $urandom;
    // Keep ARM and DISARM from flooding CTRL writes
    if ((addr & 'hFFC) == 'h008 && $urandom_range(1) == 0) d = d & ~32'h6;
    return d;
  endfunction

  task automatic random_transfers(int count, int max_gap);
    for (int i = 0; i < count; i++) begin
      int a = random_addr();
      int g = ($urandom_range(2) == 0) ? 0 : $urandom_range(max_gap);
      if ($urandom_range(1) == 0) begin
        rd(a, g);
      end else begin
        wr(a, random_data(a), ($urandom_range(4) == 0) ? $urandom_range(15) : 'hF, g);
      end
      if (queue.size() > 16) @(posedge clk);
    end
  endtask

  // Test sequence
  initial begin
    int counter_addr[NUM_COUNTERS];
    logic [31:0] wide_total[3];
    int values[$];
    xfer_t t;

    reset_request = 0;
    ramp_left = 0;
    ramp_mask = '0;
    edge_index = 0;
    hold_mode = HOLD_OFF;
    hold_left = 0;
    drop_percent = 0;
    arm_hold = 1'b0;
    event_percent = 30;
    events_on = 1'b1;
    wrap_mode = 1'b0;
    empty_discards = 1'b0;
    free_percent = 30;
    take_percent = 50;
    stage = STAGE_NONE;
    gap_left = 0;
    reset_left = 0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    irq_set = '0;
    discard_done = 1'b0;
    discard_count = '0;
    count_valid = 1'b0;
    count_ignored = '0;
    count_sat = '0;
    acq_free = FREE_W'(NUM_SLOTS);
    halted  = 1'b0;
    halt_cause = '0;
    busy    = 1'b0;
    desc_head = '0;
    cpl_head = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) count_inc[k] = '0;
    for (int k = 0; k < 10; k++) counter_addr[k] = 'h060 + 4 * k;
    for (int k = 10; k < NUM_COUNTERS; k++) counter_addr[k] = 'h090 + 4 * (k - 10);
    regs_init(NUM_CHANNELS, NUM_DEPTHS);
    reset_now(6);

    // Reset values and decode of every word, then write every word and read it back
    events_on = 1'b0;
    for (int a = 0; a < 'h1000; a += 4) rd(a, $urandom_range(1));
    drain();
    for (int a = 0; a < 'h1000; a += 4) begin
      if (a != 'h008) wr(a, $urandom, 'hF, $urandom_range(1));
    end
    for (int a = 0; a < 'h1000; a += 4) rd(a);
    drain();

    // Reserved coefficient words read 0 and ignore writes, beside a tap that holds data
    for (int i = 0; i < 40; i++) begin
      automatic int phase = $urandom_range(COEF_SETS - 1);
      automatic int last_tap = coef_addr(phase * NUM_TAPS + NUM_TAPS - 1);
      automatic int reserved = 'h400 + 32 * phase + 4 * $urandom_range(NUM_TAPS, 7);
      wr(last_tap, $urandom, 'hF, $urandom_range(1));
      wr(reserved, $urandom | 1, 'hF, $urandom_range(1));
      rd(reserved, $urandom_range(1));
      rd(last_tap);
    end
    drain();

    // Strobes: only all four write
    for (int s = 0; s < 16; s++) begin
      wr(coef_addr(s), $urandom, s);
      wr('h030, $urandom, s);
      rd(coef_addr(s));
      rd('h030);
    end
    drain();

    // Read-only registers ignore writes, unmapped addresses answer with an error
    foreach (counter_addr[k]) wr(counter_addr[k], $urandom);
    wr('h000, $urandom);
    wr('h004, $urandom);
    wr('h00C, $urandom);
    wr('h034, $urandom);
    wr('h04C, $urandom);
    wr('h058, $urandom);
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(1) == 0) rd(hole_addr(), $urandom_range(2));
      else wr(hole_addr(), $urandom, $urandom_range(15), $urandom_range(2));
    end
    rd('h000);
    rd('h004);
    drain();

    // Interrupt: W1C against a set of the same bit in the same cycle
    events_on = 1'b1;
    event_percent = 20;
    wr('h014, 'h1F);
    for (int i = 0; i < 40; i++) begin
      t = make(1'b1, 'h010, $urandom_range(31), 'hF, $urandom_range(3));
      t.access_irq = (i % 2 == 0) ? 'h1F : $urandom_range(31);
      queue.push_back(t);
      rd('h010);
    end
    wr('h014, 'h00);
    rd('h010);
    drain();

    // Discards that freed no slot, alone: IRQ_STATUS stays clear and the line low
    events_on = 1'b0;
    empty_discards = 1'b1;
    wr('h014, 'h1F);
    wr('h010, 'h1F);
    for (int i = 0; i < 20; i++) rd('h010, $urandom_range(4));
    rd('h060 + 4 * CNT_DISCARDED);
    wr('h014, 'h00);
    drain();
    empty_discards = 1'b0;

    // ACQ_FREE while the ring takes and frees slots: reads back to back and apart,
    // writes ignored, the ring running empty and then filling up, and core resets
    // with the low-water mark below the slot count
    events_on = 1'b1;
    event_percent = 20;
    for (int phase = 0; phase < 6; phase++) begin
      free_percent = (phase % 3 == 2) ? 100 : 50;
      take_percent = (phase % 2 == 0) ? 75 : 25;
      for (int i = 0; i < 300; i++) begin
        rd('h058, ($urandom_range(2) == 0) ? 0 : $urandom_range(8));
        if ($urandom_range(3) == 0) rd('h058);
        if ($urandom_range(9) == 0) wr('h058, $urandom, $urandom_range(15), $urandom_range(2));
        if ($urandom_range(9) == 0) rd(random_addr(), $urandom_range(2));
        if (queue.size() > 16) @(posedge clk);
      end
      drain();
      if (phase % 2 == 0) begin
        repeat ($urandom_range(20, 200)) @(posedge clk);
        reset_now($urandom_range(4, 9));
        rd('h058);
        rd('h058);
        drain();
      end
    end
    free_percent = 30;
    take_percent = 50;

    // Counters read in the cycle of an increment
    for (int i = 0; i < 64; i++) begin
      automatic int k = $urandom_range(NUM_COUNTERS - 1);
      t = make(1'b0, counter_addr[k], 0, 'hF, $urandom_range(2));
      if (k != PERF_CYCLES) t.setup_inc = k;
      queue.push_back(t);
    end
    wr('h008, 'h1);
    for (int i = 0; i < 8; i++) rd('h090, $urandom_range(3));
    drain();

    // Busy and the idle causes split PERF_CYCLES, read once the counters have stopped
    for (int i = 0; i < 4; i++) begin
      wr('h008, 'h1);
      for (int j = 0; j < 30; j++) rd('h090 + 4 * $urandom_range(7), $urandom_range(6));
      wr('h008, 'h0);
      for (int a = 'h090; a <= 'h0AC; a += 4) rd(a, (a == 'h090) ? 2 : $urandom_range(3));
    end
    wr('h008, 'h1);
    drain();

    // Shadow coefficients around an accepted ARM
    events_on = 1'b0;
    for (int k = 0; k < NUM_COEFS; k++) wr(coef_addr(k), $urandom);
    wr('h008, 'h3);
    for (int k = 0; k < NUM_COEFS; k++) wr(coef_addr(k), $urandom, 'hF, $urandom_range(1));
    for (int k = 0; k < NUM_COEFS; k++) rd(coef_addr(k));
    rd('h00C);
    wr('h008, 'h3);
    wr('h008, 'h3);
    rd('h00C);
    repeat (30) rd('h00C, 1);
    wr('h008, 'h7);
    rd('h00C);
    wr('h008, 'h4, 'hF, 4);
    wr('h008, 'h6, 'hF, 20);
    wr('h008, 'h8, 'hF, 20);
    wr('h008, 'h1, 'hF, 20);
    drain();

    // ARM and DISARM at random distances from an arming in progress
    for (int i = 0; i < 40; i++) begin
      for (int k = 0; k < 4; k++) wr(coef_addr($urandom_range(NUM_COEFS - 1)), $urandom);
      wr('h008, ($urandom_range(3) == 0) ? 'h7 : 'h3, 'hF, $urandom_range(12));
      if ($urandom_range(1) == 0) wr('h008, 'h3, 'hF, $urandom_range(3));
      if ($urandom_range(2) == 0) wr('h008, 'h5, 'hF, $urandom_range(8));
      rd('h00C, $urandom_range(6));
    end
    drain();

    // An ARM held for a coefficient set starts its epoch the cycle after the release,
    // with coefficient writes during the wait
    hold_mode = HOLD_ON;
    wr('h008, 'h2);
    repeat (10) rd('h00C, 2);
    for (int k = 0; k < 16; k++) wr(coef_addr($urandom_range(NUM_COEFS - 1)), $urandom);
    wr('h008, 'h2, 'hF, 3);
    drain();
    hold_mode = HOLD_OFF;
    repeat (20) rd('h00C, 1);
    drain();

    // A DISARM during the wait is held, and a second ARM is ignored
    hold_mode = HOLD_ON;
    wr('h008, 'h2, 'hF, 4);
    wr('h008, 'h4, 'hF, 6);
    wr('h008, 'h2, 'hF, 2);
    repeat (10) rd('h00C, 3);
    drain();
    hold_mode = HOLD_OFF;
    repeat (20) rd('h00C, 1);
    drain();

    // A frame reset drops a waiting arming, and no epoch start follows the release
    hold_mode = HOLD_ON;
    drop_percent = 10;
    wr('h008, 'h2, 'hF, 4);
    repeat (20) rd('h00C, 2);
    drain();
    drop_percent = 0;
    hold_mode = HOLD_OFF;
    repeat (10) rd('h00C, 1);
    wr('h008, 'h2, 'hF, 4);
    repeat (20) rd('h00C, 1);
    drain();

    // A core reset during the wait
    hold_mode = HOLD_ON;
    wr('h008, 'h2, 'hF, 4);
    repeat (6) rd('h00C, 2);
    drain();
    reset_now(5);
    hold_mode = HOLD_OFF;
    wr('h008, 'h2, 'hF, 2);
    repeat (10) rd('h00C, 1);
    drain();

    // The hold in random stretches against ARM and DISARM at random distances
    hold_mode = HOLD_RANDOM;
    drop_percent = 2;
    for (int i = 0; i < 200; i++) begin
      if ($urandom_range(1) == 0) wr(coef_addr($urandom_range(NUM_COEFS - 1)), $urandom);
      case ($urandom_range(3))
        0: wr('h008, 'h2, 'hF, $urandom_range(6));
        1: wr('h008, 'h4, 'hF, $urandom_range(6));
        2: wr('h008, 'h6, 'hF, $urandom_range(6));
        default: rd('h00C, $urandom_range(20));
      endcase
    end
    drain();
    drop_percent = 0;
    hold_mode = HOLD_OFF;
    repeat (40) rd('h00C, 1);
    drain();

    // Resets in the middle of traffic, each followed by a setup in its first cycle out
    events_on = 1'b1;
    for (int i = 0; i < 24; i++) begin
      random_transfers($urandom_range(5, 30), 2);
      repeat ($urandom_range(0, 40)) @(posedge clk);
      queue.delete();
      reset_request = $urandom_range(4, 9);
      @(posedge clk);
      t = ($urandom_range(1) == 0) ? make(1'b0, random_addr(), 0) :
          make(1'b1, coef_addr($urandom_range(63)), $urandom);
      queue.push_back(t);
      while (reset_left > 0) @(posedge clk);
      drain();
    end

    // Random traffic
    for (int round = 0; round < 6; round++) begin
      event_percent = (round % 2 == 0) ? 10 : 60;
      random_transfers(1500, (round < 3) ? 0 : 4);
      drain();
    end

    // Reads around the carry from the low half of a counter into its high half. After
    // a reset five event counters step together to 0x0000_FFFF, and each then takes
    // its carrying event at another distance from a read of it, followed by reads
    // back to back. The counters that take a count are brought to a low half of
    // 0xFFFF and then carried by one, or by a larger count, at every distance.
    events_on = 1'b0;
    reset_now(4);
    wide_total = '{default: '0};
    ramp_mask = '0;
    foreach (RAMP_COUNTER[j]) ramp_mask[RAMP_COUNTER[j]] = 1'b1;
    ramp_left = 'hFFFF;
    while (ramp_left > 0) begin
      rd(counter_addr[RAMP_COUNTER[$urandom_range(RAMP_COUNTERS - 1)]], $urandom_range(200));
      drain();
    end
    drain();
    foreach (RAMP_COUNTER[j]) carry_reads(counter_addr[RAMP_COUNTER[j]], RAMP_COUNTER[j], 1, j - 2);
    drain();
    foreach (WIDE_COUNTER[j]) begin
      for (int offset = -4; offset <= 2; offset++) begin
        automatic logic [15:0] carry_amount = (offset % 2 == 0) ? 16'd1 : 16'($urandom_range(1, 'hFFFF));
        automatic logic [15:0] low_half = 16'(wide_total[j]);
        t = make(1'b0, counter_addr[WIDE_COUNTER[j]], 0, 'hF, 4);
        t.near_inc = WIDE_COUNTER[j];
        t.near_amount = 16'hFFFF - low_half;
        t.near_offset = -4;
        queue.push_back(t);
        wide_total[j] += 32'(16'hFFFF - low_half);
        carry_reads(counter_addr[WIDE_COUNTER[j]], WIDE_COUNTER[j], carry_amount, offset);
        wide_total[j] += 32'(carry_amount);
        drain();
      end
    end
    events_on = 1'b1;

    // Counters that take a count run past 2^32
    wrap_mode = 1'b1;
    for (int i = 0; i < WRAP_CYCLES / 48; i++) begin
      automatic int k = $urandom_range(NUM_COUNTERS - 1);
      rd(counter_addr[k], 60);
    end
    drain();
    wrap_mode = 1'b0;
    foreach (counter_addr[k]) rd(counter_addr[k]);
    drain();

    if (regs_finish() != 0) $fatal(1, "tb_regs: FAIL");
    $display("tb_regs: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(longint'(TIMEOUT_CYCLES) * CLOCK_HALF * 2);
    $fatal(1, "tb_regs: timeout");
  end

endmodule
