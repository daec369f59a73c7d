// Ensemble tracking by tag: aborts, outstanding reads and completion

// Every accepted ensemble holds its tag's entry until its done is taken. An entry
// records the status and dropped mask, the reads still outstanding and the causes of
// an abort. An ensemble has left the array once every band issued up to its end has
// made its last buffer read and every output band up to then has returned its credit.
// We latch that in the first cycle it holds, because the band counts wrap. Dones are
// reported in acceptance order once the ensemble has left and its slots are freed.
module cbf_sched_track
  import cbf_pkg::*;
  import cbf_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted ensembles
    input logic                     i_accept_valid,
    input tag_t                     i_accept_tag,
    input status_e                  i_accept_status,
    input logic    [MAX_ANGLES-1:0] i_accept_dropped,
    input logic                     i_accept_run,

    // Band order counts and ensemble ends
    input mark_t i_issue_count,
    input mark_t i_output_count,
    input mark_t i_read_count,
    input mark_t i_return_count,
    input logic  i_band_end_valid,
    input tag_t  i_band_end_tag,
    input logic  i_freed_valid,
    input tag_t  i_freed_tag,

    // RF reads
    input logic i_read_start_valid,
    input tag_t i_read_start_tag,
    input logic i_read_end_valid,
    input tag_t i_read_end_tag,
    input logic i_read_error_valid,
    input tag_t i_read_error_tag,

    // Abort requests
    input logic i_abort_valid,
    input tag_t i_abort_tag,
    input logic i_abort_again_valid,
    input tag_t i_abort_again_tag,

    // State by tag
    output logic [NUM_TAGS-1:0] o_tag_busy,
    output logic [NUM_TAGS-1:0] o_aborted,
    output logic [NUM_TAGS-1:0] o_reads_idle,

    // Datapath abort
    output logic o_dp_abort_valid,
    output tag_t o_dp_abort_tag,

    // Completion
    output logic  o_done_valid,
    input  logic  i_done_ready,
    output done_t o_done
);

  localparam int READS_W = $clog2(MAX_OUTSTANDING_READS + 1);

  logic    [NUM_TAGS-1:0]                 valid_r;
  status_e [NUM_TAGS-1:0]                 status_r;
  logic    [NUM_TAGS-1:0][MAX_ANGLES-1:0] dropped_r;
  logic    [NUM_TAGS-1:0]                 aborted_r;
  logic    [NUM_TAGS-1:0]                 ended_r;
  logic    [NUM_TAGS-1:0]                 left_r;
  logic    [NUM_TAGS-1:0]                 freed_r;
  mark_t   [NUM_TAGS-1:0]                 issue_mark_r;
  mark_t   [NUM_TAGS-1:0]                 output_mark_r;
  logic    [NUM_TAGS-1:0][   READS_W-1:0] reads_r;
  logic    [NUM_TAGS-1:0]                 pulse_r;
  logic    [NUM_TAGS-1:0]                 closing_r;

  // Completion order
  tag_t                                   order_head;
  logic                                   order_valid;
  logic                                   order_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // One entry per tag held, so it cannot overflow
  cbf_sched_fifo #(
      .DATA_T(tag_t),
      .DEPTH (NUM_TAGS)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_accept_valid),
      .i_data (i_accept_tag),
      .i_pop  (order_pop),
      .o_valid(order_valid),
      .o_data (order_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Events decoded per tag
  logic done_take;
  tag_t done_tag_r;
  logic [NUM_TAGS-1:0] accept_hit;
  logic [NUM_TAGS-1:0] error_hit;
  logic [NUM_TAGS-1:0] abort_hit;
  logic [NUM_TAGS-1:0] again_hit;
  logic [NUM_TAGS-1:0] end_hit;
  logic [NUM_TAGS-1:0] freed_hit;
  logic [NUM_TAGS-1:0] start_hit;
  logic [NUM_TAGS-1:0] finish_hit;
  logic [NUM_TAGS-1:0] release_hit;
  logic [NUM_TAGS-1:0] passed;
  mark_t [NUM_TAGS-1:0] issue_gap;
  mark_t [NUM_TAGS-1:0] output_gap;

  assign done_take = o_done_valid && i_done_ready;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      accept_hit[t] = i_accept_valid && i_accept_tag == tag_t'(t);
      error_hit[t] = i_read_error_valid && i_read_error_tag == tag_t'(t) && valid_r[t]
          && !closing_r[t];
      abort_hit[t] = i_abort_valid && i_abort_tag == tag_t'(t) && valid_r[t] && !closing_r[t];
      again_hit[t] = i_abort_again_valid && i_abort_again_tag == tag_t'(t) && !closing_r[t];
      end_hit[t] = i_band_end_valid && i_band_end_tag == tag_t'(t);
      freed_hit[t] = i_freed_valid && i_freed_tag == tag_t'(t);
      start_hit[t] = i_read_start_valid && i_read_start_tag == tag_t'(t);
      finish_hit[t] = i_read_end_valid && i_read_end_tag == tag_t'(t);
      release_hit[t] = done_take && done_tag_r == tag_t'(t);
      issue_gap[t] = i_read_count - issue_mark_r[t];
      output_gap[t] = i_return_count - output_mark_r[t];
      passed[t] = !issue_gap[t][MARK_W-1] && !output_gap[t][MARK_W-1];
    end
  end

  // Entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      aborted_r <= '0;
      ended_r   <= '0;
      left_r    <= '0;
      freed_r   <= '0;
      reads_r   <= '0;
      pulse_r   <= '0;
      closing_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (accept_hit[t]) begin
          closing_r[t] <= 1'b0;
        end else if (order_pop && order_head == tag_t'(t)) begin
          closing_r[t] <= 1'b1;
        end

        if (accept_hit[t]) begin
          valid_r[t]   <= 1'b1;
          aborted_r[t] <= 1'b0;
          ended_r[t]   <= !i_accept_run;
          left_r[t]    <= 1'b0;
          freed_r[t]   <= 1'b0;
        end else begin
          if (release_hit[t]) begin
            valid_r[t] <= 1'b0;
          end
          if (error_hit[t] || abort_hit[t]) begin
            aborted_r[t] <= 1'b1;
          end
          if (end_hit[t]) begin
            ended_r[t] <= 1'b1;
          end
          if (ended_r[t] && passed[t]) begin
            left_r[t] <= 1'b1;
          end
          if (freed_hit[t]) begin
            freed_r[t] <= 1'b1;
          end
        end

        reads_r[t] <= reads_r[t] + READS_W'(start_hit[t]) - READS_W'(finish_hit[t]);

        if (error_hit[t] || abort_hit[t] || again_hit[t]) begin
          pulse_r[t] <= 1'b1;
        end else if (o_dp_abort_valid && o_dp_abort_tag == tag_t'(t)) begin
          pulse_r[t] <= 1'b0;
        end
      end
    end
  end

  // Status, with a read error ahead of an image write error
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (accept_hit[t]) begin
        status_r[t]      <= i_accept_status;
        dropped_r[t]     <= i_accept_dropped;
        issue_mark_r[t]  <= i_issue_count;
        output_mark_r[t] <= i_output_count;
      end else begin
        if (error_hit[t]) begin
          status_r[t] <= STATUS_RF_READ_ERR;
        end else if (abort_hit[t] && status_r[t] inside {STATUS_OK, STATUS_DROPPED}) begin
          status_r[t] <= STATUS_IMG_WRITE_ERR;
        end
        if (end_hit[t]) begin
          issue_mark_r[t]  <= i_issue_count;
          output_mark_r[t] <= i_output_count;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      o_reads_idle[t] = reads_r[t] == '0;
    end
  end

  assign o_tag_busy = valid_r;
  assign o_aborted  = aborted_r & valid_r;

  // Datapath abort, one tag per cycle. The output stage forgets a tag's abort when its
  // done is taken, so no abort of a tag goes out once its done is loaded.
  logic pulse_any;
  tag_t pulse_tag;

  always_comb begin
    pulse_any = 1'b0;
    pulse_tag = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (pulse_r[t] && !(o_dp_abort_valid && o_dp_abort_tag == tag_t'(t))) begin
        pulse_any = 1'b1;
        pulse_tag = tag_t'(t);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dp_abort_valid <= 1'b0;
    end else begin
      o_dp_abort_valid <= pulse_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pulse_any) begin
      o_dp_abort_tag <= pulse_tag;
    end
  end

  // Completion, in order. An abort taken in the cycle of the pop would reach the
  // datapath only after the done has released the tag, so the pop waits for it.
  logic head_ready;

  assign head_ready = order_valid && valid_r[order_head] && left_r[order_head]
      && freed_r[order_head] && !pulse_r[order_head]
      && !(o_dp_abort_valid && o_dp_abort_tag == order_head)
      && !abort_hit[order_head] && !error_hit[order_head];
  assign order_pop = head_ready && (!o_done_valid || i_done_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else if (order_pop) begin
      o_done_valid <= 1'b1;
    end else if (i_done_ready) begin
      o_done_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (order_pop) begin
      done_tag_r <= order_head;
      o_done <= '{tag: order_head, status: status_r[order_head], dropped: dropped_r[order_head]};
    end
  end

  // Assertions

  // A tag is accepted only when free, and its events come while it is held
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_accept_valid |-> !valid_r[i_accept_tag]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_band_end_valid |-> valid_r[i_band_end_tag] && !ended_r[i_band_end_tag]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_freed_valid |-> valid_r[i_freed_tag] && !freed_r[i_freed_tag]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_read_start_valid |-> valid_r[i_read_start_tag]);

  // Reads end only when outstanding, and never beyond the port's limit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_read_end_valid |-> reads_r[i_read_end_tag] != '0);
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     reads_r[t] <= READS_W'(MAX_OUTSTANDING_READS));
    // Slots are freed only after the last read of the ensemble
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_freed_valid && i_freed_tag == tag_t'(t) |-> reads_r[t] == '0);
  end

  // A datapath abort names a held tag that is not being released
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dp_abort_valid |-> valid_r[o_dp_abort_tag]
                   && !(done_take && done_tag_r == o_dp_abort_tag));

  // A done is held unchanged until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));

endmodule
