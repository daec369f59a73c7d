// Delay generator

// Bands are built one ahead into two table buffers that alternate. A band is accepted
// for a buffer once the buffer's previous band will have left the ring by the time the
// first table write lands, so a band can be built while the one before it still runs.
// An issued band reads its buffer as a rotating ring for NUM_PAIRS beats, and its
// transmit delays come from split accumulators seeded from the same buffer. The first
// beat appears two cycles after i_issue. Both readies come from registers. A band that
// cannot start its build at once waits in a one-entry hold, and the issue ready runs a
// cycle ahead, because the scheduler registers its issue. The two halves of a
// half-pitch band are prepared and issued as two bands, h = 1 right behind h = 0.

module cbf_delay_gen
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration banks
    input  cfg_bank_t [1:0] i_cfg,
    input  logic      [1:0] i_cfg_load,
    output logic      [1:0] o_cfg_ready,

    // Bands to prepare
    input  logic  i_prep_valid,
    output logic  o_prep_ready,
    input  band_t i_prep_band,

    // Issue
    output logic o_issue_ready,
    input  logic i_issue,

    // Beats
    output logic                                        o_valid,
    output beat_ctx_t                                   o_ctx,
    output base_t      [NUM_DEPTHS-1:0][           1:0] o_base,
    output dly_entry_t [  APERTURE-1:0][NUM_DEPTHS-1:0] o_ring,

    // Derived tables, shared with the scheduler's row ranges
    output logic   [1:0][    APERTURE:1][THR_W-1:0] o_thr,
    output logic   [1:0][    APERTURE:0][DSQ_W-1:0] o_dsq,
    output slope_t [1:0][MAX_ANGLES-1:0]            o_slope
);

  // Cycles from a band's acceptance to its first table write, and the cycles after
  // issue before a buffer may be written again (its last beat leaves the ring)
  localparam int BUILD_LEAD = NUM_DEPTHS + 7;
  localparam int RELEASE_AGE = NUM_PAIRS + 1;
  localparam int ACCEPT_AGE = (RELEASE_AGE - BUILD_LEAD > 1) ? RELEASE_AGE - BUILD_LEAD : 1;
  localparam int AGE_W = $clog2(RELEASE_AGE + 1);

  // Ring positions per copy of the ring controls
  localparam int RING_GROUPS = (APERTURE + GROUP_CHANNELS - 1) / GROUP_CHANNELS;

  // Band second is the h = 1 of the half-pitch band whose h = 0 is first
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic second_half(input band_t first, input band_t second);
    return first.pitch == PITCH_HALF && second.pitch == PITCH_HALF && !first.odd && second.odd &&
        first.bank == second.bank && first.tag == second.tag && first.angle == second.angle &&
        first.row == second.row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Derived tables
  logic [1:0][APERTURE:1][THR_W-1:0] thr;
  logic [1:0][APERTURE:0][DSQ_W-1:0] dsq;
  slope_t [1:0][MAX_ANGLES-1:0] slope;

  assign o_thr   = thr;
  assign o_dsq   = dsq;
  assign o_slope = slope;

  // Buffers
  logic [1:0] filling_r;
  logic [1:0] full_r;
  logic [1:0] running_r;
  logic [1:0][AGE_W-1:0] age_r;
  band_t [1:0] band_r;
  logic fill_buf_r;
  logic issue_buf_r;
  logic [1:0] writable;
  logic [1:0] in_use;
  logic prep_take;
  logic prep_fire;
  logic prep_stall;
  logic build_idle;
  logic prep_ready_r;
  logic hold_valid_r;
  band_t hold_band_r;
  band_t start_band;
  logic start_valid;
  logic start_ok;
  logic hold_valid_nxt;
  logic issue_ready_r;
  logic issue_ready_nxt;
  logic issue_legal;
  logic last_prep_valid_r;
  logic issue_first_half;
  logic other_buffer_taken;
  logic second_half_running;
  logic second_half_held;

  // Builder outputs
  logic weight_valid;
  logic weight_buf;
  logic weight_odd;
  half_t weight_m;
  apod_t [NUM_DEPTHS-1:0] weight_pos;
  apod_t [NUM_DEPTHS-1:0] weight_neg;
  logic rx_valid;
  logic rx_buf;
  logic rx_odd;
  half_t rx_m;
  logic rx_last;
  logic rx_last_soon;
  logic rx_soon_buf;
  rx_t [NUM_DEPTHS-1:0] rx;
  logic step_valid;
  logic step_buf;
  slope_t step;
  logic seed_valid;
  logic seed_buf;
  logic [DEPTH_W-1:0] seed_depth;
  logic seed_col;
  logic [BASE_W+TX_FRAC-RX_FRAC-1:0] seed;

  // Beats
  logic beat_valid_r;
  beat_ctx_t beat_ctx_r;
  logic beat_buf_r;
  logic out_valid_r;
  beat_ctx_t out_ctx_r;
  logic out_buf_r;
  logic [RING_GROUPS-1:0][1:0] rotate;
  logic [RING_GROUPS-1:0] ring_buf;

  // Per-bank tables
  cbf_delay_setup u_setup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_cfg_load (i_cfg_load),
      .o_cfg_ready(o_cfg_ready),
      .o_thr      (thr),
      .o_dsq      (dsq),
      .o_slope    (slope)
  );

  // Buffer state
  for (genvar b = 0; b < 2; b++) begin : g_writable
    assign writable[b] = !running_r[b] || (age_r[b] >= AGE_W'(RELEASE_AGE));
  end

  // Preparation hold
  // A band taken while its build cannot start waits here, so that the ready is a
  // register. The held band starts first, and nothing is taken while it waits.
  assign prep_take = i_prep_valid && prep_ready_r;
  assign start_valid = hold_valid_r || prep_take;
  assign start_band = hold_valid_r ? hold_band_r : i_prep_band;

  // A band of a bank whose tables are being derived waits
  assign start_ok = build_idle && !filling_r[fill_buf_r] && !full_r[fill_buf_r] &&
      (!running_r[fill_buf_r] || age_r[fill_buf_r] >= AGE_W'(ACCEPT_AGE)) &&
      o_cfg_ready[start_band.bank];
  assign prep_fire = start_valid && start_ok;
  assign hold_valid_nxt = start_valid && !start_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      prep_ready_r <= 1'b1;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      prep_ready_r <= !hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_take) begin
      hold_band_r <= i_prep_band;
    end
  end

  assign o_prep_ready = prep_ready_r;

  // Issue ready, one cycle ahead
  // The ready in cycle t allows an issue in cycle t + 1, provided none arrives in
  // cycle t. In cycle t + 1 the running band is then in its final beat or gone, so
  // a band issued on the penultimate beat of the one before still follows it back to
  // back. The builder's last write is taken a cycle early too, so that a band waiting
  // for its table reaches the array as soon as with an unregistered issue.
  assign issue_legal = full_r[issue_buf_r] && (!beat_valid_r || beat_ctx_r.final_cycle);
  assign issue_ready_nxt = !i_issue &&
      (full_r[issue_buf_r] || (rx_last && rx_buf == issue_buf_r) ||
       (rx_last_soon && rx_soon_buf == issue_buf_r)) &&
      (!beat_valid_r || beat_ctx_r.pair >= pair_t'(NUM_PAIRS - 3));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ready_r <= 1'b0;
    end else begin
      issue_ready_r <= issue_ready_nxt;
    end
  end

  assign o_issue_ready = issue_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_r <= '0;
      full_r <= '0;
      running_r <= '0;
      age_r <= '0;
      fill_buf_r <= 1'b0;
      issue_buf_r <= 1'b0;
    end else begin
      if (prep_fire) begin
        fill_buf_r <= !fill_buf_r;
      end
      if (i_issue) begin
        issue_buf_r <= !issue_buf_r;
      end

      for (int b = 0; b < 2; b++) begin
        if (prep_fire && fill_buf_r == 1'(b)) begin
          filling_r[b] <= 1'b1;
        end else if (rx_last && rx_buf == 1'(b)) begin
          filling_r[b] <= 1'b0;
        end

        if (rx_last && rx_buf == 1'(b)) begin
          full_r[b] <= 1'b1;
        end else if (i_issue && issue_buf_r == 1'(b)) begin
          full_r[b] <= 1'b0;
        end

        if (i_issue && issue_buf_r == 1'(b)) begin
          running_r[b] <= 1'b1;
          age_r[b] <= AGE_W'(1);
        end else if (running_r[b]) begin
          if (age_r[b] == AGE_W'(RELEASE_AGE)) begin
            running_r[b] <= 1'b0;
          end else begin
            age_r[b] <= age_r[b] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_fire) begin
      band_r[fill_buf_r] <= start_band;
    end
  end

  // Table builder
  cbf_delay_build u_build (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_thr         (thr),
      .i_dsq         (dsq),
      .i_slope       (slope),
      .i_start       (prep_fire),
      .i_band        (start_band),
      .i_buf         (fill_buf_r),
      .o_idle        (build_idle),
      .o_weight_valid(weight_valid),
      .o_weight_buf  (weight_buf),
      .o_weight_odd  (weight_odd),
      .o_weight_m    (weight_m),
      .o_weight_pos  (weight_pos),
      .o_weight_neg  (weight_neg),
      .o_rx_valid    (rx_valid),
      .o_rx_buf      (rx_buf),
      .o_rx_odd      (rx_odd),
      .o_rx_m        (rx_m),
      .o_rx_last     (rx_last),
      .o_rx_last_soon(rx_last_soon),
      .o_rx_soon_buf (rx_soon_buf),
      .o_rx          (rx),
      .o_step_valid  (step_valid),
      .o_step_buf    (step_buf),
      .o_step        (step),
      .o_seed_valid  (seed_valid),
      .o_seed_buf    (seed_buf),
      .o_seed_depth  (seed_depth),
      .o_seed_col    (seed_col),
      .o_seed        (seed)
  );

  // Beat context, then the output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      if (i_issue) begin
        beat_valid_r <= 1'b1;
      end else if (beat_valid_r && beat_ctx_r.final_cycle) begin
        beat_valid_r <= 1'b0;
      end
      out_valid_r <= beat_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      beat_ctx_r <= '{
          band: band_r[issue_buf_r],
          pair: '0,
          first: 1'b1,
          final_cycle: (NUM_PAIRS == 1)
      };
      beat_buf_r <= issue_buf_r;
    end else if (beat_valid_r) begin
      beat_ctx_r.pair <= beat_ctx_r.pair + 1'b1;
      beat_ctx_r.first <= 1'b0;
      beat_ctx_r.final_cycle <= (beat_ctx_r.pair == pair_t'(NUM_PAIRS - 2));
    end
    out_ctx_r <= beat_ctx_r;
    out_buf_r <= beat_buf_r;
  end

  assign o_valid = out_valid_r;
  assign o_ctx   = out_ctx_r;

  // Ring controls, one copy per group of positions
  // Each group's rotate enables and output select come from registers of their own,
  // which are kept apart in synthesis because together they load every ring entry.
  for (genvar g = 0; g < RING_GROUPS; g++) begin : g_ring_group
    (* keep *) logic [1:0] rotate_r;
    (* keep *) logic buf_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rotate_r <= '0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          rotate_r[b] <= beat_valid_r && (beat_buf_r == 1'(b)) && !beat_ctx_r.final_cycle;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      buf_r <= beat_buf_r;
    end

    assign rotate[g]   = rotate_r;
    assign ring_buf[g] = buf_r;
  end

  cbf_delay_table #(
      .GROUPS(RING_GROUPS)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_weight_valid(weight_valid),
      .i_weight_buf  (weight_buf),
      .i_weight_odd  (weight_odd),
      .i_weight_m    (weight_m),
      .i_weight_pos  (weight_pos),
      .i_weight_neg  (weight_neg),
      .i_rx_valid    (rx_valid),
      .i_rx_buf      (rx_buf),
      .i_rx_odd      (rx_odd),
      .i_rx_m        (rx_m),
      .i_rx          (rx),
      .i_rotate      (rotate),
      .i_ring_buf    (ring_buf),
      .o_ring        (o_ring)
  );

  // Transmit delays
  cbf_delay_tx u_tx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step_valid(step_valid),
      .i_step_buf  (step_buf),
      .i_step      (step),
      .i_seed_valid(seed_valid),
      .i_seed_buf  (seed_buf),
      .i_seed_depth(seed_depth),
      .i_seed_col  (seed_col),
      .i_seed      (seed),
      .i_issue     (i_issue),
      .i_issue_buf (issue_buf_r),
      .i_beat_valid(beat_valid_r),
      .o_base      (o_base)
  );

  // The hold register keeps the last band taken, for the order of the halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_prep_valid_r <= 1'b0;
    end else if (prep_take) begin
      last_prep_valid_r <= 1'b1;
    end
  end

  // An issued h = 0 finds its h = 1 taken already, in the other buffer or the hold
  assign issue_first_half = band_r[issue_buf_r].pitch == PITCH_HALF && !band_r[issue_buf_r].odd;
  assign other_buffer_taken = filling_r[!issue_buf_r] || full_r[!issue_buf_r];
  assign second_half_running = other_buffer_taken && second_half(
      band_r[issue_buf_r], band_r[!issue_buf_r]
  );
  assign second_half_held = hold_valid_r && second_half(band_r[issue_buf_r], hold_band_r);

  // Banks in use by a band held here
  always_comb begin
    in_use = '0;
    for (int b = 0; b < 2; b++) begin
      if (filling_r[b] || full_r[b] || running_r[b]) begin
        in_use[band_r[b].bank] = 1'b1;
      end
    end
    if (hold_valid_r) begin
      in_use[hold_band_r.bank] = 1'b1;
    end
  end

  // Issue only with a complete table and a free slot, and never twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> issue_legal);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> $past(o_issue_ready));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |=> !i_issue);

  // The halves of a half-pitch band are prepared back to back, h = 0 first, and h = 0
  // is issued only once its h = 1 is taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prep_take && last_prep_valid_r && hold_band_r.pitch == PITCH_HALF &&
                   !hold_band_r.odd |-> second_half(hold_band_r, i_prep_band));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prep_take && i_prep_band.odd |->
                   last_prep_valid_r && second_half(hold_band_r, i_prep_band));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_issue && issue_first_half |-> second_half_running || second_half_held);

  // A prepared band waits until accepted
  assign prep_stall = i_prep_valid && !o_prep_ready;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep_stall |=> i_prep_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep_stall |=> $stable(i_prep_band));

  // The hold fills only from a taken band and empties only into the builder
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prep_ready == !hold_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hold_valid_r && !prep_fire |=> hold_valid_r && $stable(hold_band_r));

  // A bank is reloaded only when no band of it is held
  for (genvar b = 0; b < 2; b++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_cfg_load[b] |-> !(in_use[b] || (prep_take && i_prep_band.bank == 1'(b))));

    // Table writes land only in a buffer whose band has left the ring
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (weight_valid && weight_buf == 1'(b)) |-> (writable[b] && filling_r[b]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (rx_valid && rx_buf == 1'(b)) |-> (writable[b] && filling_r[b]));

    // Buffer states
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(full_r[b] && running_r[b]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(full_r[b] && filling_r[b]));
  end

  // Every copy of the ring controls follows the output stage
  for (genvar g = 0; g < RING_GROUPS; g++) begin : g_ring_assert
    for (genvar b = 0; b < 2; b++) begin : g_buffer
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       rotate[g][b] == (out_valid_r && (out_buf_r == 1'(b)) && !out_ctx_r.final_cycle));
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> ring_buf[g] == out_buf_r);
  end

  // Beats of a band are consecutive
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (beat_valid_r && !beat_ctx_r.final_cycle) |=> beat_valid_r);

endmodule
