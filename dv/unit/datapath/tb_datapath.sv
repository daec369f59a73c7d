// Datapath test bench top: the C++ side plays scheduler, RF landing and image memory

module tb_datapath;
  import cbf_pkg::*;

  localparam int NUM_INPUTS = 16;
  localparam int NUM_OUTPUTS = 33;
  localparam int RESET_CYCLES = 8;

  import "DPI-C" function int dp_init(
    input int seed,
    input int channels,
    input int depths,
    input int row_beats,
    input int beat_channels,
    input int tile_rows,
    input int buf_depth,
    input int ensembles,
    input int abort_mode,
    input int verbose
  );
  import "DPI-C" function int dp_cfg(
    input int ensemble,
    input int field,
    input int index
  );
  import "DPI-C" function int dp_step(
    input bit [32*NUM_INPUTS-1:0] in_bits,
    input longint aw_addr,
    input bit [AXI_DATA_W-1:0] w_data,
    output bit [32*NUM_OUTPUTS-1:0] out_bits,
    output bit [AXI_DATA_W-1:0] wr_bits
  );
  import "DPI-C" function int dp_finish();

  logic clk;
  logic rst_n;

  cfg_bank_t [1:0] cfg;
  coef_table_t [1:0] coef_set;
  logic [1:0] cfg_load;
  logic [1:0] cfg_ready;
  logic prep_valid;
  logic prep_ready;
  band_t prep_band;
  logic issue_ready;
  logic issue_want;
  logic issue;
  logic wr_valid;
  pos_t wr_pos;
  logic [ROW_BEAT_W-1:0] wr_beat;
  sample_t [BEAT_CHANNELS-1:0] wr_data;
  logic read_done;
  logic busy;
  logic abort_valid;
  tag_t abort_tag;
  logic done_valid;
  logic done_ready;
  tag_t done_tag;
  logic credit;
  logic sat_valid;
  tag_t sat_tag;
  logic [$clog2(2*NUM_DEPTHS+1)-1:0] sat_count;
  logic aw_valid;
  logic aw_ready;
  addr_t aw_addr;
  logic [AXI_LEN_W-1:0] aw_len;
  tag_t aw_tag;
  logic aw_final;
  logic w_valid;
  logic w_ready;
  beat_t w_data;
  logic w_last;

  cbf_datapath dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_coef_set   (coef_set),
      .i_cfg_load   (cfg_load),
      .o_cfg_ready  (cfg_ready),
      .i_prep_valid (prep_valid),
      .o_prep_ready (prep_ready),
      .i_prep_band  (prep_band),
      .o_issue_ready(issue_ready),
      .i_issue      (issue),
      .i_wr_valid   (wr_valid),
      .i_wr_pos     (wr_pos),
      .i_wr_beat    (wr_beat),
      .i_wr_data    (wr_data),
      .o_read_done  (read_done),
      .o_busy       (busy),
      .i_abort_valid(abort_valid),
      .i_abort_tag  (abort_tag),
      .i_done_valid (done_valid),
      .i_done_ready (done_ready),
      .i_done_tag   (done_tag),
      .o_credit     (credit),
      .o_sat_valid  (sat_valid),
      .o_sat_tag    (sat_tag),
      .o_sat_count  (sat_count),
      .o_aw_valid   (aw_valid),
      .i_aw_ready   (aw_ready),
      .o_aw_addr    (aw_addr),
      .o_aw_len     (aw_len),
      .o_aw_tag     (aw_tag),
      .o_aw_final   (aw_final),
      .o_w_valid    (w_valid),
      .i_w_ready    (w_ready),
      .o_w_data     (w_data),
      .o_w_last     (w_last)
  );

  // Issue only in the cycle after the design offers it, and never twice in a row, as
  // the scheduler's issue register does
  logic issue_allowed;

  always @(posedge clk) begin
    issue_allowed <= rst_n && issue_ready && !issue;
  end

  assign issue = issue_want && issue_allowed;

  // Bank contents of one ensemble; angles past NUM_ANGLES carry junk
  function automatic cfg_bank_t bank_of(input int ensemble);
    cfg_bank_t bank;
    bank = '0;
    bank.num_angles = (ANGLE_W + 1)'(dp_cfg(ensemble, 0, 0));
    for (int a = 0; a < MAX_ANGLES; a++) begin
      bank.angle[a].sin = trig_t'(dp_cfg(ensemble, 1, a));
      bank.angle[a].cos = trig_t'(dp_cfg(ensemble, 2, a));
    end
    bank.k = scale_t'(dp_cfg(ensemble, 3, 0));
    bank.fnum = fnum_t'(dp_cfg(ensemble, 4, 0));
    bank.t0 = t0_t'(dp_cfg(ensemble, 5, 0));
    bank.first_row = row_t'(dp_cfg(ensemble, 6, 0));
    bank.row_count = len_t'(dp_cfg(ensemble, 7, 0));
    bank.out_shift = shift_t'(dp_cfg(ensemble, 8, 0));
    bank.image_base = {8'(dp_cfg(ensemble, 10, 0)), 32'(dp_cfg(ensemble, 9, 0))};
    for (int j = 0; j < WINDOW_TAPS; j++) bank.window[j] = apod_t'(dp_cfg(ensemble, 11, j));
    bank.coef_set = dp_cfg(ensemble, 13, 0) != 0;
    bank.pitch = pitch_e'(dp_cfg(ensemble, 14, 0));
    return bank;
  endfunction

  // Coefficient table of the epoch that starts with this ensemble
  function automatic coef_table_t coef_table_of(input int ensemble);
    coef_table_t coefs;
    for (int p = 0; p < COEF_SETS; p++) begin
      for (int j = 0; j < NUM_TAPS; j++) coefs[p][j] = coef_t'(dp_cfg(ensemble, 12, NUM_TAPS * p + j));
    end
    return coefs;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int seed;
    int ensembles;
    int abort_mode;
    int verbose;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ensembles=%d", ensembles)) ensembles = 0;
    if (!$value$plusargs("abort=%d", abort_mode)) abort_mode = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    void'(dp_init(
        seed,
        NUM_CHANNELS,
        NUM_DEPTHS,
        ROW_BEATS,
        BEAT_CHANNELS,
        TILE_ROWS,
        BUF_DEPTH,
        ensembles,
        abort_mode,
        verbose
    ));
  end

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // One call per cycle: the C++ side sees this cycle's values and returns the next cycle's drive
  bit [32*NUM_INPUTS-1:0] in_bits;
  bit [32*NUM_OUTPUTS-1:0] out_bits;
  bit [AXI_DATA_W-1:0] wr_bits;

  always_comb begin
    in_bits = '0;
    in_bits[0*32+:32] = 32'(cfg_ready);
    in_bits[1*32+:32] = 32'(prep_ready);
    in_bits[2*32+:32] = 32'(issue_ready);
    in_bits[3*32+:32] = 32'(issue);
    in_bits[4*32+:32] = 32'(read_done);
    in_bits[5*32+:32] = 32'(busy);
    in_bits[6*32+:32] = 32'(credit);
    in_bits[7*32+:32] = 32'(sat_valid);
    in_bits[8*32+:32] = 32'(sat_tag);
    in_bits[9*32+:32] = 32'(sat_count);
    in_bits[10*32+:32] = 32'(aw_valid);
    in_bits[11*32+:32] = 32'(aw_len);
    in_bits[12*32+:32] = 32'(aw_tag);
    in_bits[13*32+:32] = 32'(aw_final);
    in_bits[14*32+:32] = 32'(w_valid);
    in_bits[15*32+:32] = 32'(w_last);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
      coef_set <= '0;
      cfg_load <= '0;
      prep_valid <= 1'b0;
      prep_band <= '0;
      issue_want <= 1'b0;
      wr_valid <= 1'b0;
      wr_pos <= '0;
      wr_beat <= '0;
      wr_data <= '0;
      abort_valid <= 1'b0;
      abort_tag <= '0;
      done_valid <= 1'b0;
      done_ready <= 1'b0;
      done_tag <= '0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
    end else begin
      int done;
      band_t band;
      sample_t [BEAT_CHANNELS-1:0] data;
      done = dp_step(in_bits, longint'(aw_addr), w_data, out_bits, wr_bits);

      for (int b = 0; b < 2; b++) begin
        if (out_bits[0*32+b]) cfg[b] <= bank_of(int'(out_bits[(1+b)*32+:32]));
      end
      cfg_load <= out_bits[0*32+:2];
      for (int s = 0; s < 2; s++) begin
        if (out_bits[25*32+s]) coef_set[s] <= coef_table_of(int'(out_bits[(26+s)*32+:32]));
      end

      band.bank = out_bits[4*32];
      band.tag = tag_t'(out_bits[5*32+:32]);
      band.angle = out_bits[6*32+:ANGLE_W];
      band.role = role_e'(out_bits[7*32+:2]);
      band.row = row_t'(out_bits[8*32+:32]);
      band.img_row = row_t'(out_bits[9*32+:32]);
      band.tile_band = tile_band_t'(out_bits[10*32+:32]);
      band.length = len_t'(out_bits[11*32+:32]);
      band.pos_off = pos_t'(out_bits[12*32+:32]);
      band.last = out_bits[13*32];
      band.pitch = pitch_e'(out_bits[28*32]);
      band.odd = out_bits[29*32];
      band.need_low = row_t'(out_bits[30*32+:32]);
      band.need_high = row_t'(out_bits[31*32+:32]);
      band.need_empty = out_bits[32*32];
      prep_valid <= out_bits[3*32];
      prep_band  <= band;
      issue_want <= out_bits[14*32];

      for (int i = 0; i < BEAT_CHANNELS; i++) data[i] = wr_bits[16*i+:SAMPLE_W];
      wr_valid <= out_bits[15*32];
      wr_pos <= pos_t'(out_bits[16*32+:32]);
      wr_beat <= out_bits[17*32+:ROW_BEAT_W];
      wr_data <= data;

      aw_ready <= out_bits[18*32];
      w_ready <= out_bits[19*32];
      abort_valid <= out_bits[20*32];
      abort_tag <= tag_t'(out_bits[21*32+:32]);
      done_valid <= out_bits[22*32];
      done_ready <= out_bits[23*32];
      done_tag <= tag_t'(out_bits[24*32+:32]);

      if (done != 0) begin
        if (dp_finish() != 0) $fatal(1, "datapath test failed");
        $finish;
      end
    end
  end

endmodule
