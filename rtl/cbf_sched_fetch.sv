// Pass walker, RF row fetch and landing

// The walker steps through the tiles of each ensemble and, inside a tile, through its
// surviving angles, asking for each pass's row range. A half-pitch tile has half the
// rows, so that it holds as many pixels as a full-pitch one. The fetcher takes the
// passes in the same order. A pass starts at the window's reserved pointer, so its rows
// follow the previous pass's rows in the buffer, and the pass is handed to the band
// stage before its 4-row reads go out, one per window grant. Reads return in order, so
// each landed beat is written at the window's landed pointer and every completed row
// moves that pointer on. An aborted ensemble stops reading at once, and the walker
// jumps to its last pass so that the later stages still see the ensemble end.
module cbf_sched_fetch
  import cbf_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Banks and the acquisition ring base
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first row, row count and pitch are read here, and the base's slot bits
    input cfg_bank_t [1:0] i_cfg,
    input logic      [1:0] i_cfg_ready,
    input addr_t           i_acq_base,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ensembles to walk, in order, and their contexts
    input logic                   i_walk_valid,
    input ctx_t                   i_walk_ctx,
    input ens_ctx_t [NUM_CTX-1:0] i_ctx,
    input logic     [NUM_CTX-1:0] i_ctx_aborted,

    // Row ranges of passes
    output logic       o_range_valid,
    input  logic       i_range_ready,
    output logic       o_range_bank,
    output angle_idx_t o_range_angle,
    output row_t       o_range_row_low,
    output row_t       o_range_row_high,
    output len_t       o_range_length,
    input  logic       i_range_result_valid,
    input  range_t     i_range_result,

    // Passes with their buffer place, to the band stage
    output logic     o_seg_valid,
    input  logic     i_seg_ready,
    output seg_pos_t o_seg,

    // Window
    output logic  o_win_rd_valid,
    input  logic  i_win_rd_ready,
    input  wptr_t i_win_rd_pos,
    output logic  o_win_land_valid,
    output logic  o_win_land_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // A buffer position drops the pointer's wrap bit
    input  wptr_t i_win_land_pos,
    /* verilator lint_on UNUSEDSIGNAL */

    // RF reads
    output logic                  o_rd_req_valid,
    input  logic                  i_rd_req_ready,
    output addr_t                 o_rd_req_addr,
    output logic  [AXI_LEN_W-1:0] o_rd_req_len,
    output tag_t                  o_rd_req_tag,
    input  logic                  i_beat_valid,
    input  beat_t                 i_beat_data,
    input  logic                  i_beat_last,

    // Landed beats
    output logic                        o_wr_valid,
    output pos_t                        o_wr_pos,
    output logic    [   ROW_BEAT_W-1:0] o_wr_beat,
    output sample_t [BEAT_CHANNELS-1:0] o_wr_data,

    // An ensemble's last read went out
    output logic o_fetch_end_valid,
    output ctx_t o_fetch_end_ctx
);

  localparam int PASS_QUEUE = RANGE_PASSES;
  localparam int BAND_ROWS_W = $clog2(BAND_ROWS);
  localparam int TILE_SHIFT = $clog2(TILE_ROWS);
  localparam int HALF_TILE_SHIFT = $clog2(HALF_TILE_ROWS);
  localparam int ROW_SHIFT = $clog2(RF_ROW_BYTES);
  localparam int SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int TOTAL_BANDS_W = LEN_W - BAND_ROWS_W;

  typedef enum logic [1:0] {
    W_IDLE,
    W_SETUP,
    W_RUN
  } walk_state_e;

  typedef enum logic [1:0] {
    X_IDLE,
    X_START,
    X_READ
  } fetch_state_e;

  // Ensembles waiting for the walker
  logic walk_queue_valid;
  ctx_t walk_queue_ctx;
  logic walk_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // At most one ensemble per context waits here
  cbf_sched_fifo #(
      .DATA_T(ctx_t),
      .DEPTH (NUM_CTX)
  ) u_walk_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_walk_valid),
      .i_data (i_walk_ctx),
      .i_pop  (walk_pop),
      .o_valid(walk_queue_valid),
      .o_data (walk_queue_ctx),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Walker
  walk_state_e                      walk_state_r;
  ctx_t                             walk_ctx_r;
  angle_count_t                     index_r;
  angle_count_t                     last_index_r;
  logic         [       TILE_W-1:0] tile_r;
  logic         [       TILE_W-1:0] last_tile_r;
  bands_t                           last_bands_r;
  row_t                             row_r;
  row_t                             img_row_r;
  row_t                             row_end_r;
  row_t                             last_row_r;
  row_t                             last_tile_img_r;
  row_t                             last_tile_span_r;
  row_t                             rows_less_one_r;

  logic                             queue_bank;
  len_t                             row_count;
  row_t                             first_row;
  logic         [TOTAL_BANDS_W-1:0] bands_less_one;
  logic         [       TILE_W-1:0] tiles_less_one;
  logic                             queue_half;
  logic         [TOTAL_BANDS_W-1:0] tile_band_mask;
  logic                             walk_half_r;
  ens_ctx_t                         walk_ctx;
  logic                             walk_aborted;
  logic                             at_last_tile;
  logic                             at_final;
  logic                             pass_room;
  logic                             emit;
  logic                             jump;
  seg_t                             pass;
  row_t                             tile_rows;

  // Geometry of the ensemble at the queue head
  assign queue_bank = i_ctx[walk_queue_ctx].bank;
  assign row_count = i_cfg[queue_bank].row_count;
  assign first_row = i_cfg[queue_bank].first_row;
  assign queue_half = i_cfg[queue_bank].pitch == PITCH_HALF;
  assign bands_less_one = TOTAL_BANDS_W'((row_count >> BAND_ROWS_W) - 1'b1);
  assign tiles_less_one = queue_half ? TILE_W'(bands_less_one >> (HALF_TILE_SHIFT - BAND_ROWS_W))
                                     : TILE_W'(bands_less_one >> (TILE_SHIFT - BAND_ROWS_W));
  assign tile_band_mask = queue_half ? TOTAL_BANDS_W'(HALF_TILE_BANDS - 1)
                                     : TOTAL_BANDS_W'(TILE_BANDS - 1);
  assign walk_ctx = i_ctx[walk_ctx_r];
  assign tile_rows = walk_half_r ? row_t'(HALF_TILE_ROWS) : row_t'(TILE_ROWS);
  assign walk_aborted = i_ctx_aborted[walk_ctx_r];
  assign at_last_tile = tile_r == last_tile_r;
  assign at_final = at_last_tile && index_r == last_index_r;

  assign jump = walk_state_r == W_RUN && walk_aborted && !at_final;
  assign emit = walk_state_r == W_RUN && !jump && pass_room && i_range_ready;
  assign walk_pop = walk_state_r == W_SETUP;

  always_comb begin
    pass.ctx   = walk_ctx_r;
    pass.bank  = walk_ctx.bank;
    pass.tag   = walk_ctx.tag;
    pass.angle = walk_ctx.angle[index_r[ANGLE_W-1:0]];
    if (walk_ctx.survivors == angle_count_t'(1)) begin
      pass.role = ROLE_ONLY;
    end else if (index_r == '0) begin
      pass.role = ROLE_FIRST;
    end else if (index_r == last_index_r) begin
      pass.role = ROLE_LAST;
    end else begin
      pass.role = ROLE_MIDDLE;
    end
    pass.pitch = walk_half_r ? PITCH_HALF : PITCH_FULL;
    pass.slot = walk_ctx.slot[index_r[ANGLE_W-1:0]];
    pass.length = walk_ctx.length[index_r[ANGLE_W-1:0]];
    pass.row = row_r;
    pass.img_row = img_row_r;
    if (at_last_tile) begin
      pass.bands = last_bands_r;
    end else if (walk_half_r) begin
      pass.bands = bands_t'(HALF_TILE_BANDS);
    end else begin
      pass.bands = bands_t'(TILE_BANDS);
    end
    pass.last_tile = at_last_tile;
    pass.final_seg = at_final;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r <= W_IDLE;
    end else begin
      case (walk_state_r)
        W_IDLE: begin
          if (walk_queue_valid && i_cfg_ready[queue_bank]) begin
            walk_state_r <= W_SETUP;
          end
        end
        W_SETUP: begin
          walk_state_r <= W_RUN;
        end
        W_RUN: begin
          if (emit && at_final) begin
            walk_state_r <= W_IDLE;
          end
        end
        default: walk_state_r <= W_IDLE;
      endcase
    end
  end

  // The row count less one is taken from the queue head a cycle ahead of the setup, so
  // that the last row costs one add there. The head and its bank stay put until the
  // setup pops it.
  always_ff @(posedge i_clk) begin
    rows_less_one_r <= row_t'(row_count - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (walk_state_r == W_SETUP) begin
      walk_ctx_r <= walk_queue_ctx;
      walk_half_r <= queue_half;
      index_r <= '0;
      last_index_r <= i_ctx[walk_queue_ctx].survivors - 1'b1;
      tile_r <= '0;
      last_tile_r <= tiles_less_one;
      last_bands_r <= bands_t'(bands_less_one & tile_band_mask) + 1'b1;
      row_r <= first_row;
      img_row_r <= '0;
      last_row_r <= first_row + rows_less_one_r;
      last_tile_img_r <= row_t'(tiles_less_one) << (queue_half ? HALF_TILE_SHIFT : TILE_SHIFT);
      last_tile_span_r <= row_t'({bands_less_one & tile_band_mask, BAND_ROWS_W'(0)})
          + row_t'(BAND_ROWS - 1);
      if (tiles_less_one == '0) begin
        row_end_r <= first_row + rows_less_one_r;
      end else if (queue_half) begin
        row_end_r <= first_row + row_t'(HALF_TILE_ROWS - 1);
      end else begin
        row_end_r <= first_row + row_t'(TILE_ROWS - 1);
      end
    end else if (jump) begin
      tile_r <= last_tile_r;
      index_r <= last_index_r;
      row_r <= last_row_r - last_tile_span_r;
      img_row_r <= last_tile_img_r;
      row_end_r <= last_row_r;
    end else if (emit && !at_final) begin
      if (index_r == last_index_r) begin
        index_r <= '0;
        tile_r <= tile_r + 1'b1;
        row_r <= row_r + tile_rows;
        img_row_r <= img_row_r + tile_rows;
        if (tile_r + 1'b1 == last_tile_r) begin
          row_end_r <= last_row_r;
        end else begin
          row_end_r <= row_end_r + tile_rows;
        end
      end else begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  // Range requests of passes, and the passes waiting for their ranges
  seg_t pass_head;
  logic pass_head_valid;
  logic [$clog2(PASS_QUEUE+1)-1:0] pass_count;
  range_t range_head;
  logic range_head_valid;
  logic pass_pop;

  assign pass_room = pass_count != PASS_QUEUE[$clog2(PASS_QUEUE+1)-1:0];

  assign o_range_valid = emit;
  assign o_range_bank = walk_ctx.bank;
  assign o_range_angle = pass.angle;
  assign o_range_row_low = row_r;
  assign o_range_row_high = row_end_r;
  assign o_range_length = pass.length;

  cbf_sched_fifo #(
      .DATA_T(seg_t),
      .DEPTH (PASS_QUEUE)
  ) u_pass_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (emit),
      .i_data (pass),
      .i_pop  (pass_pop),
      .o_valid(pass_head_valid),
      .o_data (pass_head),
      .o_count(pass_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Ranges pair with the passes queued above, which bound its fill level
  cbf_sched_fifo #(
      .DATA_T(range_t),
      .DEPTH (PASS_QUEUE)
  ) u_range_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_range_result_valid),
      .i_data (i_range_result),
      .i_pop  (pass_pop),
      .o_valid(range_head_valid),
      .o_data (range_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fetcher
  typedef logic [AXI_ADDR_W-SLOT_SHIFT-1:0] slot_base_t;

  fetch_state_e fetch_state_r;
  seg_t         seg_r;
  range_t       seg_range_r;
  row_t         first_group_r;
  row_t         last_group_r;
  row_t         next_row_r;
  logic         skip_r;
  slot_base_t   slot_base_r;
  logic         seg_aborted;
  logic         want;
  logic         read_take;
  logic         last_read;
  logic         seg_push;

  assign seg_aborted = i_ctx_aborted[seg_r.ctx];
  assign pass_pop = fetch_state_r == X_IDLE && pass_head_valid && range_head_valid;
  assign seg_push = fetch_state_r == X_START && i_seg_ready;
  assign want = fetch_state_r == X_READ && !seg_aborted;
  assign read_take = want && i_win_rd_ready && i_rd_req_ready;
  assign last_read = next_row_r == last_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r <= X_IDLE;
    end else begin
      case (fetch_state_r)
        X_IDLE: begin
          if (pass_pop) begin
            fetch_state_r <= X_START;
          end
        end
        X_START: begin
          if (seg_push) begin
            fetch_state_r <= (skip_r || seg_aborted) ? X_IDLE : X_READ;
          end
        end
        X_READ: begin
          if (seg_aborted || (read_take && last_read)) begin
            fetch_state_r <= X_IDLE;
          end
        end
        default: fetch_state_r <= X_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_pop) begin
      seg_r <= pass_head;
      seg_range_r <= range_head;
      first_group_r <= range_head.low & ~row_t'(FETCH_ROWS - 1);
      last_group_r <= range_head.high & ~row_t'(FETCH_ROWS - 1);
      skip_r <= range_head.empty;
      slot_base_r <= i_acq_base[AXI_ADDR_W-1:SLOT_SHIFT] + slot_base_t'(pass_head.slot);
    end
    if (seg_push) begin
      next_row_r <= first_group_r;
    end else if (read_take) begin
      next_row_r <= next_row_r + row_t'(FETCH_ROWS);
    end
  end

  assign o_seg_valid = fetch_state_r == X_START;
  assign o_seg = '{
          seg: seg_r,
          range: seg_range_r,
          offset: i_win_rd_pos - wptr_t'(first_group_r)
      };

  assign o_win_rd_valid = want && i_rd_req_ready;
  assign o_rd_req_valid = want && i_win_rd_ready;
  assign o_rd_req_addr = {slot_base_r, SLOT_SHIFT'(next_row_r) << ROW_SHIFT};
  assign o_rd_req_len = AXI_LEN_W'(BURST_BEATS - 1);
  assign o_rd_req_tag = seg_r.tag;

  assign o_fetch_end_valid = seg_r.final_seg && (
      (seg_push && (skip_r || seg_aborted))
      || (fetch_state_r == X_READ && (seg_aborted || (read_take && last_read))));
  assign o_fetch_end_ctx = seg_r.ctx;

  // Landing
  logic [BURST_BEAT_W-1:0] beat_r;
  logic [  ROW_BEAT_W-1:0] row_beat;
  logic                    row_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (i_beat_valid) begin
      beat_r <= i_beat_last ? '0 : beat_r + 1'b1;
    end
  end

  if (ROW_BEATS > 1) begin : g_row_beats
    assign row_beat = beat_r[ROW_BEAT_W-1:0];
    assign row_end  = beat_r[ROW_BEAT_W-1:0] == ROW_BEAT_W'(ROW_BEATS - 1);
  end else begin : g_row_beat
    assign row_beat = '0;
    assign row_end  = 1'b1;
  end

  // Landing stages toward the buffers. The window counts a row as landed only as its
  // last beat leaves them, so the buffers' write position is the landed pointer and
  // no band is issued on a row still in these stages.
  logic                        land_valid_r [LAND_STAGES];
  logic                        land_last_r  [LAND_STAGES];
  logic                        land_end_r   [LAND_STAGES];
  logic    [   ROW_BEAT_W-1:0] land_beat_r  [LAND_STAGES];
  sample_t [BEAT_CHANNELS-1:0] land_data_r  [LAND_STAGES];
  sample_t [BEAT_CHANNELS-1:0] beat_samples;

  always_comb begin
    for (int ch = 0; ch < BEAT_CHANNELS; ch++) begin
      beat_samples[ch] = i_beat_data[16*ch+:SAMPLE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LAND_STAGES; stage++) begin
        land_valid_r[stage] <= 1'b0;
      end
    end else begin
      land_valid_r[0] <= i_beat_valid;
      for (int stage = 1; stage < LAND_STAGES; stage++) begin
        land_valid_r[stage] <= land_valid_r[stage-1];
      end
    end
  end

  // The read port holds a beat's data until the next, so the stages need no enable
  always_ff @(posedge i_clk) begin
    land_last_r[0] <= i_beat_last;
    land_end_r[0]  <= row_end;
    land_beat_r[0] <= row_beat;
    land_data_r[0] <= beat_samples;
    for (int stage = 1; stage < LAND_STAGES; stage++) begin
      land_last_r[stage] <= land_last_r[stage-1];
      land_end_r[stage]  <= land_end_r[stage-1];
      land_beat_r[stage] <= land_beat_r[stage-1];
      land_data_r[stage] <= land_data_r[stage-1];
    end
  end

  assign o_wr_valid = land_valid_r[LAND_STAGES-1];
  assign o_wr_pos = i_win_land_pos[POS_W-1:0];
  assign o_wr_beat = land_beat_r[LAND_STAGES-1];
  assign o_wr_data = land_data_r[LAND_STAGES-1];
  assign o_win_land_valid = o_wr_valid && land_end_r[LAND_STAGES-1];
  assign o_win_land_last = o_wr_valid && land_last_r[LAND_STAGES-1];

  // Assertions

  // The staged row count is the setup's own
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walk_state_r == W_SETUP |-> rows_less_one_r == row_t'(row_count - 1'b1));

  // Landed beats reach the buffers exactly LAND_STAGES cycles after the read port
  if (LAND_STAGES < 1) begin : g_bad_land_stages
    $error("at least one landing stage is needed, the package says %0d", LAND_STAGES);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid == $past(
      i_beat_valid, LAND_STAGES
  ) && (o_wr_valid -> o_wr_beat == $past(
      row_beat, LAND_STAGES
  ) && o_wr_data == $past(
      beat_samples, LAND_STAGES
  ) && o_win_land_last == $past(
      i_beat_last, LAND_STAGES
  ) && o_win_land_valid == $past(
      row_end, LAND_STAGES
  )));

  // Bursts are whole groups of rows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat_valid |-> i_beat_last == (beat_r == BURST_BEAT_W'(BURST_BEATS - 1)));

  // A pass's fetch range is aligned, inside the acquisition and in row order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_state_r == X_START && !skip_r |-> first_group_r <= last_group_r
                   && len_t'(seg_range_r.high) < seg_r.length);

  // Passes and ranges pair up
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_range_result_valid |-> pass_count != '0);

  // A pass handed to the band stage is held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      seg_r
  ));

  // Passes leave the walker only with a complete context
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   emit |-> walk_ctx.survivors != '0 && index_r <= last_index_r);

endmodule
