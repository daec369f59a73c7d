// Capture front end testbench: random frames against the reference model

module tb_capture;
  import cbf_pkg::*;

  localparam int NC = NUM_CHANNELS;
  // Delays in picoseconds, the simulator's default unit
  localparam int FRAME_HALF = 8000;  // 62.5 MHz
  localparam int CORE_HALF = 1042;  // 480 MHz, ratio 7.68
  localparam int TIMEOUT_CYCLES = 200000;

  // Reference model and checker
  import "DPI-C" function void cap_init(input int num_channels);
  import "DPI-C" function void cap_set(
    input int length,
    input int eq0,
    input int eq1,
    input int eq2,
    input int offset[],
    input int mask  []
  );
  import "DPI-C" function void cap_frame(
    input int valid,
    input int start,
    input int armed,
    input int data []
  );
  import "DPI-C" function void cap_frame_reset();
  import "DPI-C" function void cap_epoch_lost();
  import "DPI-C" function void cap_core_reset();
  import "DPI-C" function void cap_entry(
    input int drop,
    input int lost,
    input int epoch_end,
    input int row,
    input int first,
    input int last,
    input int index,
    input int seq,
    input int data[]
  );
  import "DPI-C" function void cap_count(
    input int sat,
    input int ignored
  );
  import "DPI-C" function void cap_drops_allowed(input int allowed);
  import "DPI-C" function void cap_checkpoint();
  import "DPI-C" function int cap_drop_events();
  import "DPI-C" function int cap_errors();
  import "DPI-C" function int cap_finish();

  // Capture set as the registers hold it
  typedef struct {
    int length;  // register value, 0 means 4096
    int eq[3];
    int offset[NC];
    int mask[NC];
  } set_t;

  logic                       frame_clk;
  logic                       frame_rst_n;
  logic                       frame_valid;
  logic                       frame_start;
  logic    [ NC*SAMPLE_W-1:0] frame_data;
  logic                       clk;
  logic                       rst_n;
  logic                       arm;
  logic                       disarm;
  logic    [       LEN_W-1:0] acq_length;
  sample_t [          NC-1:0] offset;
  logic    [          NC-1:0] mask;
  coef_t   [NUM_EQ_COEFS-1:0] eq_coef;
  logic                       armed;
  logic                       arming;
  logic                       arm_go;
  logic                       arm_hold;
  logic                       arm_wait;
  logic                       entry_valid;
  logic                       entry_ready;
  logic                       entry_drop;
  logic    [       SEQ_W-1:0] entry_lost;
  logic                       entry_row;
  logic                       entry_first;
  logic                       entry_last;
  row_t                       entry_index;
  sample_t [          NC-1:0] entry_data;
  logic                       entry_epoch_end;
  logic    [       SEQ_W-1:0] entry_seq;
  logic                       count_valid;
  logic    [            15:0] count_sat;
  logic    [            15:0] count_ignored;

  // Stimulus state
  int                         stall_mode;  // 0 ready, 1 random, 2 random with long stalls
  int                         stall_left;
  int                         stall_request;
  bit                         stall_toggle;
  bit                         stall_seen;
  int                         ready_percent;
  int                         extreme_percent;
  int                         cap_length;  // decoded length of the set in use
  longint                     core_cycle;

  // Starting values
  initial begin
    frame_clk = 1'b0;
    frame_rst_n = 1'b0;
    frame_valid = 1'b0;
    frame_start = 1'b0;
    frame_data = '0;
    clk = 1'b0;
    rst_n = 1'b0;
    arm = 1'b0;
    disarm = 1'b0;
    acq_length = '0;
    offset = '0;
    mask = '0;
    eq_coef = '0;
    entry_ready = 1'b0;
    arm_hold = 1'b0;
    stall_mode = 0;
    stall_left = 0;
    stall_request = 0;
    stall_toggle = 1'b0;
    stall_seen = 1'b0;
    ready_percent = 100;
    extreme_percent = 10;
    cap_length = 16;
    core_cycle = 0;
    frame_reset_teen = 1'b0;
    frame_rst_late_n = 1'b0;
    frame_cycle = 0;
    first_start_time = 0;
    first_row_time = 0;
    core_reset_teen = 1'b0;
  end

  // Clocks, with a seed-dependent phase between them
  initial begin
    int unsigned phase;
    phase = $urandom_range(FRAME_HALF * 2 - 1);
    repeat (phase) #1;
    forever #(FRAME_HALF) frame_clk = !frame_clk;
  end

  // The frame domain takes its reset from a register stage, which holds no known value
  // until the first frame clock edge has loaded the pin, so assertions start after it
  initial begin
    $assertoff;
    @(posedge frame_clk);
    @(negedge frame_clk);
    $asserton;
  end

  always #(CORE_HALF) clk = !clk;

  // Epoch start as the register file gives it: the cycle after an ARM is taken, or
  // the cycle after the hold for a coefficient set is released
  always_ff @(posedge clk) begin
    logic due;
    due = (arm && !arming) || (arm_wait && arming);
    arm_wait <= rst_n && due && arm_hold;
    arm_go <= rst_n && due && !arm_hold;
  end

  cbf_capture dut (
      .i_frame_clk      (frame_clk),
      .i_frame_rst_n    (frame_rst_n),
      .i_frame_valid    (frame_valid),
      .i_frame_start    (frame_start),
      .i_frame_data     (frame_data),
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_arm            (arm),
      .i_arm_go         (arm_go),
      .i_arm_hold       (arm_hold),
      .i_disarm         (disarm),
      .i_acq_length     (acq_length),
      .i_offset         (offset),
      .i_mask           (mask),
      .i_eq_coef        (eq_coef),
      .o_armed          (armed),
      .o_arming         (arming),
      .o_entry_valid    (entry_valid),
      .i_entry_ready    (entry_ready),
      .o_entry_drop     (entry_drop),
      .o_entry_lost     (entry_lost),
      .o_entry_row      (entry_row),
      .o_entry_first    (entry_first),
      .o_entry_last     (entry_last),
      .o_entry_index    (entry_index),
      .o_entry_data     (entry_data),
      .o_entry_epoch_end(entry_epoch_end),
      .o_entry_seq      (entry_seq),
      .o_count_valid    (count_valid),
      .o_count_sat      (count_sat),
      .o_count_ignored  (count_ignored)
  );

  // Frame monitor: framing at an edge uses the frame on the port and the arm state
  // from before the edge. The frame domain takes its reset one frame cycle after the
  // pin, so the frame of the first edge that samples the pin high again is refused too.
  logic    frame_reset_teen;
  logic    frame_rst_late_n;
  longint  frame_cycle;
  realtime first_start_time;

  always @(posedge frame_clk) begin
    int data[NC];
    frame_cycle <= frame_cycle + 1;
    frame_rst_late_n <= frame_rst_n;
    if (!frame_rst_n) begin
      if (!frame_reset_teen) cap_frame_reset();
      frame_reset_teen <= 1'b1;
    end else if (!frame_rst_late_n) begin
      frame_reset_teen <= 1'b0;
    end else begin
      frame_reset_teen <= 1'b0;
      for (int c = 0; c < NC; c++) data[c] = int'(signed'(frame_data[c*SAMPLE_W+:SAMPLE_W]));
      cap_frame(int'(frame_valid), int'(frame_start), int'(dut.u_frame.armed_r), data);
      if (frame_valid && frame_start && dut.u_frame.armed_r && first_start_time == 0) begin
        first_start_time <= $realtime;
      end
    end
  end

  // Commands into the frame domain
  // A DISARM must find capture armed there, because it has an epoch to end. The arm
  // state is sampled while the command waits, since the frame domain disarms as soon
  // as the command arrives and takes it only once the epoch has drained.
  logic command_found_armed;
  int   disarm_commands = 0;

  always @(posedge frame_clk) begin
    if (!frame_rst_late_n || !dut.wr_link) begin
      command_found_armed <= 1'b0;
    end else if (dut.u_frame.i_cmd_valid && dut.u_frame.o_cmd_ready) begin
      if (!dut.u_frame.i_cmd_arm && !command_found_armed)
        fail("DISARM sent to the frame domain with capture already disarmed");
      if (!dut.u_frame.i_cmd_arm) disarm_commands++;
      command_found_armed <= 1'b0;
    end else if (dut.u_frame.i_cmd_valid && dut.u_frame.armed_r) begin
      command_found_armed <= 1'b1;
    end
  end

  // Core monitor
  realtime first_row_time;
  logic core_reset_teen;

  always @(posedge clk) begin
    int data[NC];
    core_cycle <= core_cycle + 1;
    if (!rst_n) begin
      if (!core_reset_teen) cap_core_reset();
      core_reset_teen <= 1'b1;
    end else begin
      core_reset_teen <= 1'b0;
      if (entry_valid && entry_ready) begin
        for (int c = 0; c < NC; c++) data[c] = int'(entry_data[c]);
        if (entry_row && entry_first && first_row_time == 0) first_row_time <= $realtime;
        cap_entry(int'(entry_drop), int'(entry_lost), int'(entry_epoch_end), int'(entry_row),
                  int'(entry_first), int'(entry_last), int'(entry_index), int'(entry_seq), data);
      end
      if (count_valid) cap_count(int'(count_sat), int'(count_ignored));
    end
  end

  // Entry consumer with stalls
  always @(posedge clk) begin
    stall_seen <= stall_toggle;
    if (stall_toggle != stall_seen) begin
      stall_left  <= stall_request - 1;
      entry_ready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left  <= stall_left - 1;
      entry_ready <= 1'b0;
    end else begin
      case (stall_mode)
        0: entry_ready <= 1'b1;
        1: entry_ready <= ($urandom_range(99) < ready_percent);
        default: begin
          entry_ready <= ($urandom_range(99) < ready_percent);
          if ($urandom_range(999) == 0) stall_left <= $urandom_range(600, 100);
        end
      endcase
    end
  end

  // Helpers
  bit arm_reported = 1'b0;

  task automatic request_stall(int cycles);
    stall_request = cycles;
    stall_toggle  = !stall_toggle;
  endtask

  function automatic void fail(string what);
    $error("tb_capture: %s", what);
    $fatal(1, "tb_capture: FAIL");
  endfunction

  task automatic frame_cycles(int n);
    repeat (n) @(posedge frame_clk);
  endtask

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One frame on the transport interface
  task automatic drive_frame(bit valid, bit start);
    logic [NC*SAMPLE_W-1:0] data;
    bit extreme;
    extreme = ($urandom_range(99) < extreme_percent);
    for (int c = 0; c < NC; c++) begin
      if (extreme) data[c*SAMPLE_W+:SAMPLE_W] = ($urandom_range(1) != 0) ? 14'h1FFF : 14'h2000;
      else data[c*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'($urandom);
    end
    @(posedge frame_clk);
    frame_valid <= valid;
    frame_start <= start;
    frame_data  <= data;
  endtask

  // Tail kinds: 0 gap, 1 next start right away, 2 valid frames without start
  task automatic acquisition(int frames, int tail);
    drive_frame(1'b1, 1'b1);
    for (int i = 1; i < frames; i++) drive_frame(1'b1, 1'b0);
    case (tail)
      0: repeat ($urandom_range(3, 1)) drive_frame(1'b0, 1'b0);
      1: ;
      default: repeat ($urandom_range(6)) drive_frame(1'b1, 1'b0);
    endcase
  endtask

  task automatic random_frames(int acquisitions);
    for (int i = 0; i < acquisitions; i++) begin
      int kind;
      int frames;
      kind = $urandom_range(9);
      if (kind == 0) repeat ($urandom_range(8, 1)) drive_frame(1'b0, 1'b0);
      else if (kind == 1) repeat ($urandom_range(5, 1)) drive_frame(1'b1, 1'b0);
      frames = ($urandom_range(3) == 0) ? $urandom_range(cap_length + 4, 1) :
          $urandom_range(cap_length, 1);
      acquisition(frames, $urandom_range(2));
    end
  endtask

  task automatic idle_frames(int n);
    repeat (n) drive_frame(1'b0, 1'b0);
  endtask

  // Capture sets
  function automatic set_t random_set(int length, int eq_kind);
    set_t s;
    s.length = length;
    case (eq_kind)
      0: s.eq = '{1024, 0, 0};
      1: begin
        s.eq[0] = $urandom_range(1400, 600);
        s.eq[1] = int'($urandom_range(400)) - 200;
        s.eq[2] = int'($urandom_range(200)) - 100;
      end
      default: begin
        for (int j = 0; j < 3; j++) s.eq[j] = int'($urandom_range(4095)) - 2048;
      end
    endcase
    for (int c = 0; c < NC; c++) begin
      s.offset[c] = int'($urandom_range(16383)) - 8192;
      s.mask[c]   = int'($urandom_range(99) < 15);
    end
    return s;
  endfunction

  function automatic coef_t [NUM_EQ_COEFS-1:0] eq_vector(set_t s);
    for (int j = 0; j < NUM_EQ_COEFS; j++) eq_vector[j] = coef_t'(s.eq[j]);
  endfunction

  function automatic sample_t [NC-1:0] offset_vector(set_t s);
    for (int c = 0; c < NC; c++) offset_vector[c] = sample_t'(s.offset[c]);
  endfunction

  function automatic logic [NC-1:0] mask_vector(set_t s);
    for (int c = 0; c < NC; c++) mask_vector[c] = s.mask[c][0];
  endfunction

  function automatic int decoded_length(int length);
    return (length == 0 || length > MAX_SAMPLES) ? MAX_SAMPLES : length;
  endfunction

  // Writes ARM (and DISARM when asked) for one core cycle; returns whether the ARM
  // was taken, which is when capture was not already arming.
  task automatic write_ctrl(bit do_arm, bit do_disarm, set_t s, output bit taken);
    @(posedge clk);
    arm        <= do_arm;
    disarm     <= do_disarm;
    acq_length <= LEN_W'(s.length);
    eq_coef    <= eq_vector(s);
    offset     <= offset_vector(s);
    mask       <= mask_vector(s);
    @(posedge clk);
    taken = do_arm && !arming;
    if (taken) begin
      cap_set(decoded_length(s.length), s.eq[0], s.eq[1], s.eq[2], s.offset, s.mask);
      cap_length = decoded_length(s.length);
    end
    arm        <= 1'b0;
    disarm     <= 1'b0;
    // Registers change after the write, the snapshot must not follow
    offset     <= offset_vector(random_set(1, 2));
    eq_coef    <= eq_vector(random_set(1, 2));
    mask       <= '1;
    acq_length <= LEN_W'(1);
  endtask

  task automatic wait_armed(bit level);
    int n;
    n = 0;
    while (armed !== level) begin
      @(posedge clk);
      n++;
      if (n > 20000) fail($sformatf("STATUS.ARMED did not become %0d", level));
    end
  endtask

  task automatic arm_with(set_t s);
    bit taken;
    realtime written;
    written = $realtime;
    write_ctrl(1'b1, 1'b0, s, taken);
    if (!taken) fail("ARM not taken while idle");
    @(posedge clk);
    if (!arming && !armed) fail("ARM did not show ARMING");
    wait_armed(1'b1);
    if (!arm_reported)
      $display(
          "tb_capture: ARM from disarmed to STATUS.ARMED in %0.1f ns",
          ($realtime - written) / 1000.0
      );
    arm_reported = 1'b1;
  endtask

  task automatic disarm_now();
    bit   taken;
    set_t s;
    s = random_set(1, 0);
    write_ctrl(1'b0, 1'b1, s, taken);
    if (taken) fail("DISARM reported as an ARM");
    wait_armed(1'b0);
  endtask

  // Quiet point: no frames, FIFO drained, counters across
  task automatic checkpoint();
    int saved_mode;
    saved_mode = stall_mode;
    stall_mode = 0;
    while (stall_left > 0) @(posedge clk);
    idle_frames(40);
    core_cycles(100);
    cap_checkpoint();
    stall_mode = saved_mode;
  endtask

  // Continuous valid frames with back-to-back acquisitions while the core stalls
  task automatic stall_sweep(output int first_drop_stall);
    first_drop_stall = -1;
    for (int stall = 160; stall <= 320; stall += 16) begin
      int drops_seen;
      drops_seen = cap_drop_events();
      fork
        repeat (40) acquisition(8, 1);
        begin
          frame_cycles(60);
          @(posedge clk);
          request_stall(stall);
        end
      join
      idle_frames(30);
      if (first_drop_stall < 0 && cap_drop_events() > drops_seen) first_drop_stall = stall;
    end
  endtask

  initial begin
    set_t set_a;
    set_t set_b;
    set_t set_c;
    set_t set_d;
    set_t set_e;
    bit   taken;
    int   first_drop_stall;
    int   drops_before;

    cap_init(NC);
    $display("tb_capture: %0d channels", NC);

    // Both resets, released in a seed-dependent order
    fork
      begin
        frame_cycles($urandom_range(8, 4));
        frame_rst_n <= 1'b1;
      end
      begin
        core_cycles($urandom_range(60, 4));
        rst_n <= 1'b1;
      end
    join
    frame_cycles(10);

    // Identity equalizer, no stalls
    cap_drops_allowed(0);
    set_a = random_set(16, 0);
    arm_with(set_a);
    random_frames(30);
    checkpoint();
    $display("tb_capture: first row out %0.1f ns after its start frame was taken",
             (first_row_time - first_start_time) / 1000.0);

    // ARM while armed with a saturating set, a second ARM while arming is ignored
    set_b = random_set($urandom_range(40, 3), 2);
    set_c = random_set(5, 1);
    write_ctrl(1'b1, 1'b0, set_b, taken);
    if (!taken) fail("ARM while armed not taken");
    write_ctrl(1'b1, 1'b0, set_c, taken);
    if (taken) fail("ARM while arming was taken");
    wait_armed(1'b1);
    random_frames(40);
    checkpoint();

    // Random stalls long enough to overflow the FIFO
    cap_drops_allowed(1);
    stall_mode    = 2;
    ready_percent = 60;
    drops_before  = cap_drop_events();
    random_frames(120);
    fork
      repeat (60) acquisition(cap_length, 1);
      begin
        frame_cycles(20);
        @(posedge clk);
        request_stall(400);
      end
    join
    stall_mode = 0;
    checkpoint();
    if (cap_drop_events() == drops_before) fail("no drop under long stalls");

    // The FIFO stays full past the last start: the lost starts must still arrive
    drops_before = cap_drop_events();
    fork
      repeat (12) acquisition(4, 1);
      request_stall(700);
    join
    idle_frames(4);
    checkpoint();
    if (cap_drop_events() == drops_before) fail("no lost start with the FIFO full at the end");

    // Absorption: a stall of 150 core cycles at the full frame rate drops nothing
    cap_drops_allowed(0);
    set_d = random_set(0, 1);
    write_ctrl(1'b1, 1'b0, set_d, taken);
    wait_armed(1'b1);
    fork
      repeat (6) acquisition(60, 1);
      begin
        frame_cycles(40);
        @(posedge clk);
        request_stall(150);
      end
    join
    idle_frames(2);
    checkpoint();

    // Smallest stall that drops, continuous frames
    cap_drops_allowed(1);
    set_e = random_set(8, 1);
    write_ctrl(1'b1, 1'b0, set_e, taken);
    wait_armed(1'b1);
    stall_sweep(first_drop_stall);
    $display("tb_capture: first drop at a stall of %0d core cycles (sweep 160..320 by 16)",
             first_drop_stall);
    if (first_drop_stall < 0) fail("stall sweep never dropped");
    checkpoint();

    // DISARM while arming, then ARM and DISARM in one write
    cap_drops_allowed(0);
    set_a = random_set($urandom_range(24, 2), 1);
    fork
      random_frames(20);
      begin
        frame_cycles(15);
        write_ctrl(1'b1, 1'b0, set_a, taken);
        if (!taken) fail("ARM not taken");
        write_ctrl(1'b0, 1'b1, set_a, taken);
        while (arming) @(posedge clk);
        core_cycles(200);
        if (armed) fail("DISARM while arming left capture armed");
        frame_cycles(20);
        set_b = random_set($urandom_range(24, 2), 2);
        write_ctrl(1'b1, 1'b1, set_b, taken);
        if (!taken) fail("ARM with DISARM not taken");
        wait_armed(1'b1);
      end
    join
    random_frames(20);
    disarm_now();
    random_frames(10);
    checkpoint();

    // Frame reset while disarmed, the next ARM written at a random point before or
    // after the link returns
    repeat (4) begin
      int arm_delay;
      set_d = random_set($urandom_range(24, 2), 1);
      arm_delay = $urandom_range(60);
      fork
        begin
          frame_rst_n <= 1'b0;
          repeat ($urandom_range(7, 3)) drive_frame(1'b1, 1'($urandom_range(1)));
          drive_frame(1'b1, 1'b1);
          frame_rst_n <= 1'b1;
          random_frames(15);
        end
        begin
          @(posedge frame_clk);
          while (!frame_rst_n) @(posedge clk);
          core_cycles(arm_delay);
          arm_with(set_d);
        end
      join
      random_frames(10);
      disarm_now();
      checkpoint();
    end

    // Frame reset alone: in the middle of an acquisition with entries in the FIFO, a
    // few frames after a start, and with lost starts held by a full FIFO. A start
    // comes in the first frame cycle after each reset. No frame is ignored just before
    // a reset, because an increment still in the frame domain is lost with it.
    for (int kind = 0; kind < 4; kind++) begin
      set_c = random_set((kind == 0 || kind == 3) ? 200 : 6, 2);
      arm_with(set_c);
      random_frames(10);
      idle_frames(5);
      cap_drops_allowed(int'(kind == 2));
      case (kind)
        0, 3: begin
          fork
            begin
              frame_cycles(30);
              @(posedge clk);
              request_stall($urandom_range(130));
            end
          join_none
          drive_frame(1'b1, 1'b1);
          repeat (35) drive_frame(1'b1, 1'b0);
        end
        1: begin
          repeat (5) acquisition(6, 1);
          drive_frame(1'b1, 1'b1);
          repeat ($urandom_range(5)) drive_frame(1'b1, 1'b0);
        end
        default: begin
          request_stall(700);
          repeat (15) acquisition(4, 1);
        end
      endcase
      frame_rst_n <= 1'b0;
      repeat ($urandom_range(7, 3)) drive_frame(1'b1, 1'($urandom_range(1)));
      drive_frame(1'b1, 1'b1);
      frame_rst_n <= 1'b1;
      repeat (20) drive_frame(1'b1, 1'b0);
      wait_armed(1'b0);
      idle_frames(10);
      // Same set again: the frame domain must have it resent
      arm_with(set_c);
      cap_drops_allowed(0);
      random_frames(15);
      checkpoint();
    end

    // Frame reset while an ARM that waited for a coefficient set has started its epoch
    // but cannot be sent yet, because the end command of the epoch it closed is still
    // crossing. The epoch started before the reset, so the reset ends it with no start,
    // as it ends one whose ARM was already sent, and capture stays disarmed.
    repeat (2) begin
      set_a = random_set($urandom_range(24, 2), 1);
      set_b = random_set($urandom_range(24, 2), 1);
      arm_with(set_a);
      random_frames(6);
      idle_frames(12);
      @(posedge clk);
      arm_hold   <= 1'b1;
      arm        <= 1'b1;
      acq_length <= LEN_W'(set_b.length);
      eq_coef    <= eq_vector(set_b);
      offset     <= offset_vector(set_b);
      mask       <= mask_vector(set_b);
      @(posedge clk);
      if (arming) fail("ARM with both sets in use not taken");
      arm <= 1'b0;
      cap_set(decoded_length(set_b.length), set_b.eq[0], set_b.eq[1], set_b.eq[2], set_b.offset,
              set_b.mask);
      cap_length = decoded_length(set_b.length);
      core_cycles(4);
      arm_hold <= 1'b0;
      while (!arm_go) @(posedge clk);
      @(posedge clk);
      if (!dut.go_seen_r || !dut.sent_r || dut.sent_arm_r) begin
        fail("the end command was not crossing at the epoch start");
      end
      frame_rst_n <= 1'b0;
      @(posedge frame_clk);
      @(negedge frame_clk);
      cap_epoch_lost();
      repeat ($urandom_range(7, 4)) @(posedge frame_clk);
      frame_rst_n <= 1'b1;
      while (!dut.rd_link) @(posedge clk);
      core_cycles(200);
      if (armed || arming) fail("an epoch started before a frame reset was not ended by it");
      checkpoint();
    end

    // Core reset alone in the middle of an acquisition, ARM in its first cycle after
    repeat (2) begin
      set_d = random_set($urandom_range(30, 4), 2);
      fork
        random_frames(40);
        begin
          frame_cycles(25);
          @(posedge clk);
          rst_n <= 1'b0;
          core_cycles($urandom_range(12, 4));
          rst_n <= 1'b1;
          arm <= 1'b1;
          acq_length <= LEN_W'(set_d.length);
          eq_coef <= eq_vector(set_d);
          offset <= offset_vector(set_d);
          mask <= mask_vector(set_d);
          @(posedge clk);
          if (!rst_n) fail("core reset still low");
          cap_set(decoded_length(set_d.length), set_d.eq[0], set_d.eq[1], set_d.eq[2], set_d.offset,
                  set_d.mask);
          cap_length = decoded_length(set_d.length);
          arm <= 1'b0;
          @(posedge clk);
          if (!arming) fail("ARM in the first cycle after core reset not taken");
          wait_armed(1'b1);
        end
      join
      random_frames(30);
      checkpoint();
    end

    // Random stalls again, then the end
    cap_drops_allowed(1);
    stall_mode    = 2;
    ready_percent = 40;
    random_frames(80);
    stall_mode = 0;
    disarm_now();
    checkpoint();

    $display("tb_capture: %0d DISARM commands into the frame domain, each found capture armed",
             disarm_commands);
    if (disarm_commands == 0) fail("no DISARM reached the frame domain");
    if (cap_finish() != 0) $fatal(1, "tb_capture: FAIL");
    $display("tb_capture: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(longint'(TIMEOUT_CYCLES) * FRAME_HALF * 2);
    $fatal(1, "tb_capture: timeout");
  end

  // Stop at the first checker error
  always @(posedge clk) begin
    if (cap_errors() != 0) $fatal(1, "tb_capture: FAIL");
  end

endmodule
