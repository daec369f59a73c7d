// Capture front end: the frame-domain pipeline, the row FIFO into the core clock,
// and the core side that arms capture and hands FIFO entries on as a valid/ready
// stream. An ARM takes a snapshot of the capture set, which crosses as one command
// and is applied by the frame domain only once the previous epoch has drained. The
// core side numbers the starts of each epoch. When the frame domain resets, the core
// side serves the entries already in the FIFO, then closes the open acquisition and
// the epoch with marks of its own, which also carry any start counted in the frame
// domain whose entry never came. The frame domain takes its reset from a one-level
// register tree, one frame cycle after the pin.

module cbf_capture
  import cbf_pkg::*;
#(
    parameter int COUNT_W = 16
) (
    // Frame domain
    input  logic                                i_frame_clk,
    input  logic                                i_frame_rst_n,
    input  logic                                i_frame_valid,
    input  logic                                i_frame_start,
    input  logic    [NUM_CHANNELS*SAMPLE_W-1:0] i_frame_data,
    // Core domain
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Arming and the capture set
    input  logic                                i_arm,
    input  logic                                i_arm_go,
    input  logic                                i_arm_hold,
    input  logic                                i_disarm,
    input  logic    [                LEN_W-1:0] i_acq_length,
    input  sample_t [         NUM_CHANNELS-1:0] i_offset,
    input  logic    [         NUM_CHANNELS-1:0] i_mask,
    input  coef_t   [         NUM_EQ_COEFS-1:0] i_eq_coef,
    output logic                                o_armed,
    output logic                                o_arming,
    // Entry stream
    output logic                                o_entry_valid,
    input  logic                                i_entry_ready,
    output logic                                o_entry_drop,
    output logic    [                SEQ_W-1:0] o_entry_lost,
    output logic                                o_entry_row,
    output logic                                o_entry_first,
    output logic                                o_entry_last,
    output row_t                                o_entry_index,
    output sample_t [         NUM_CHANNELS-1:0] o_entry_data,
    output logic                                o_entry_epoch_end,
    output logic    [                SEQ_W-1:0] o_entry_seq,
    // Frame-domain counter increments
    output logic                                o_count_valid,
    output logic    [              COUNT_W-1:0] o_count_sat,
    output logic    [              COUNT_W-1:0] o_count_ignored
);

  localparam int FIFO_DEPTH = 32;
  localparam int EPOCHS_W = 2;
  localparam int COUNT_STAGES = 3;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic seq_t gray2bin(seq_t gray);
    seq_t bin;
    bin[SEQ_W-1] = gray[SEQ_W-1];
    for (int i = SEQ_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // Capture set as sent to the frame domain
  typedef struct packed {
    len_t                       length;
    coef_t [NUM_EQ_COEFS-1:0]   eq;
    logic [NUM_CHANNELS-1:0]    mask;
    sample_t [NUM_CHANNELS-1:0] offset;
  } set_t;

  typedef struct packed {
    logic arm;
    set_t set;
  } cmd_t;

  // FIFO entry: drop, then lost starts, then the row, then the epoch end
  typedef struct packed {
    logic                       drop;
    logic [SEQ_W-1:0]           lost;
    logic                       epoch_end;
    logic                       row;
    logic                       first;
    logic                       last;
    row_t                       index;
    sample_t [NUM_CHANNELS-1:0] data;
  } entry_t;

  typedef struct packed {
    logic [COUNT_W-1:0] sat;
    logic [COUNT_W-1:0] ignored;
  } counts_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Frame side
  logic                     frame_rst_n;
  logic    [NUM_GROUPS-1:0] frame_group_rst_n;
  logic                     frame_valid;
  logic                     wr_link;
  logic                     cmd_valid_frame;
  logic                     cmd_ready_frame;
  cmd_t                     cmd_frame;
  entry_t                   push_entry;
  logic                     push_valid;
  logic                     push_ready;
  logic                     count_valid_frame;
  logic                     count_ready_frame;
  counts_t                  counts_frame;
  seq_t                     starts_gray_frame;

  // Core side
  logic                     rd_link;
  logic                     rd_lost;
  logic                     rd_valid;
  logic                     rd_ready;
  entry_t                   rd_entry;
  logic                     count_valid_core;
  counts_t                  counts_core;
  logic                     count_valid_r;
  counts_t                  counts_r;
  seq_t                     starts_gray_core;
  seq_t                     starts_seen_r;
  seq_t                     link_starts_r;
  seq_t                     extra_lost_r;

  set_t                     set_r;
  len_t                     length_decoded;
  logic                     armed_r;
  logic                     pending_arm_r;
  logic                     pending_disarm_r;
  logic                     disarm_held_r;
  logic                     go_seen_r;
  logic                     took_r;
  logic                     end_due_r;
  logic                     arm_waits;
  logic                     arm_drop;
  logic                     arm_cut;
  logic                     link_r;
  logic                     sent_r;
  logic                     sent_arm_r;
  logic                     armed_nxt;
  logic                     pending_arm_nxt;
  logic                     pending_disarm_nxt;
  logic                     disarm_held_nxt;
  logic                     go_seen_nxt;
  logic                     end_due_nxt;
  logic                     sent_nxt;
  logic                     sent_arm_nxt;
  logic                     arming_r;
  logic                     cmd_done;
  cmd_t                     cmd_core;
  logic                     arm_take;
  logic                     disarm_take;
  logic                     launch_ok;
  logic                     launch_arm;
  logic                     launch_disarm;
  logic                     launch_end;
  logic    [  EPOCHS_W-1:0] open_epochs_r;
  logic                     synth_r;
  logic                     acq_open_r;
  logic                     acq_open_nxt;
  logic    [     SEQ_W-1:0] seq_r;
  logic                     out_load;
  logic                     fifo_take;
  logic                     synth_take;
  logic                     entry_load;
  entry_t                   entry_in;
  entry_t                   synth_entry;
  logic                     out_valid_r;
  entry_t                   out_entry_r;
  logic    [     SEQ_W-1:0] out_seq_r;

  // Frame-domain reset tree
  // The pin is registered once for the domain's control and once per group of
  // channels, so that no flop drives every reset load of the domain. The copies are
  // kept apart in synthesis, and being reset flops they have no reset of their own.
  (* keep *)logic                     frame_rst_r;

  always_ff @(posedge i_frame_clk) begin
    frame_rst_r <= i_frame_rst_n;
  end

  assign frame_rst_n = frame_rst_r;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_frame_rst
    (* keep *) logic rst_r;

    always_ff @(posedge i_frame_clk) begin
      rst_r <= i_frame_rst_n;
    end

    assign frame_group_rst_n[g] = rst_r;
  end

  // The domain takes the reset a cycle after the pin, so frames are refused from the
  // edge that samples the pin low, which keeps that edge's frame out of the counts
  assign frame_valid = i_frame_valid && i_frame_rst_n;

  // Frame-domain pipeline
  cbf_capture_frame #(
      .LOST_W (SEQ_W),
      .COUNT_W(COUNT_W)
  ) u_frame (
      .i_clk           (i_frame_clk),
      .i_rst_n         (frame_rst_n),
      .i_group_rst_n   (frame_group_rst_n),
      .i_frame_valid   (frame_valid),
      .i_frame_start   (i_frame_start),
      .i_frame_data    (i_frame_data),
      .i_link          (wr_link),
      .i_cmd_valid     (cmd_valid_frame),
      .o_cmd_ready     (cmd_ready_frame),
      .i_cmd_arm       (cmd_frame.arm),
      .i_cmd_length    (cmd_frame.set.length),
      .i_cmd_offset    (cmd_frame.set.offset),
      .i_cmd_mask      (cmd_frame.set.mask),
      .i_cmd_eq        (cmd_frame.set.eq),
      .o_push_valid    (push_valid),
      .i_push_ready    (push_ready),
      .o_push_drop     (push_entry.drop),
      .o_push_lost     (push_entry.lost),
      .o_push_epoch_end(push_entry.epoch_end),
      .o_push_row      (push_entry.row),
      .o_push_first    (push_entry.first),
      .o_push_last     (push_entry.last),
      .o_push_index    (push_entry.index),
      .o_push_data     (push_entry.data),
      .o_count_valid   (count_valid_frame),
      .i_count_ready   (count_ready_frame),
      .o_count_sat     (counts_frame.sat),
      .o_count_ignored (counts_frame.ignored),
      .o_starts_gray   (starts_gray_frame)
  );

  // Row FIFO
  cbf_capture_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_wr_clk  (i_frame_clk),
      .i_wr_rst_n(frame_rst_n),
      .o_wr_link (wr_link),
      .i_wr_valid(push_valid),
      .o_wr_ready(push_ready),
      .i_wr_data (push_entry),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_link (rd_link),
      .o_rd_lost (rd_lost),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_entry)
  );

  // Commands to the frame domain
  cbf_sync_bus #(
      .WIDTH($bits(cmd_t))
  ) u_cmd_bus (
      .i_src_clk   (i_clk),
      .i_src_rst_n (i_rst_n),
      .i_src_enable(rd_link),
      .i_src_valid (sent_r),
      .o_src_ready (cmd_done),
      .i_src_data  (cmd_core),
      .i_dst_clk   (i_frame_clk),
      .i_dst_rst_n (frame_rst_n),
      .i_dst_enable(wr_link),
      .o_dst_valid (cmd_valid_frame),
      .i_dst_ready (cmd_ready_frame),
      .o_dst_data  (cmd_frame)
  );

  // Counter increments to the core
  cbf_sync_bus #(
      .WIDTH($bits(counts_t))
  ) u_count_bus (
      .i_src_clk   (i_frame_clk),
      .i_src_rst_n (frame_rst_n),
      .i_src_enable(wr_link),
      .i_src_valid (count_valid_frame),
      .o_src_ready (count_ready_frame),
      .i_src_data  (counts_frame),
      .i_dst_clk   (i_clk),
      .i_dst_rst_n (i_rst_n),
      .i_dst_enable(rd_link),
      .o_dst_valid (count_valid_core),
      .i_dst_ready (1'b1),
      .o_dst_data  (counts_core)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      counts_r      <= '0;
    end else begin
      count_valid_r <= count_valid_core;
      if (count_valid_core) counts_r <= counts_core;
    end
  end

  assign o_count_valid = count_valid_r;
  assign o_count_sat = counts_r.sat;
  assign o_count_ignored = counts_r.ignored;

  // Frame-domain start count
  // After a frame reset the entries drained from the FIFO may lack starts that were
  // still in the equalizer or held as lost, so the count crossed beside the FIFO is
  // compared with the starts delivered and the rest become lost starts.
  cbf_sync #(
      .WIDTH (SEQ_W),
      .STAGES(COUNT_STAGES)
  ) u_starts_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && rd_link),
      .i_data (starts_gray_frame),
      .o_data (starts_gray_core)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rd_lost) begin
      starts_seen_r <= '0;
      link_starts_r <= '0;
    end else begin
      if (rd_link) starts_seen_r <= gray2bin(starts_gray_core);
      if (fifo_take)
        link_starts_r <= link_starts_r + rd_entry.lost + seq_t'(rd_entry.row && rd_entry.first);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_lost_r <= '0;
    end else if (rd_lost) begin
      extra_lost_r <= starts_seen_r - link_starts_r;
    end else if (synth_take) begin
      extra_lost_r <= '0;
    end
  end

  // Arming
  // Commands cross one at a time, in the order written. DISARM behind a queued ARM
  // waits for it; a link loss fails a command in flight, and the epoch it may have
  // opened is closed by the marks made after the drain.
  //
  // A DISARM taken while arming is held and sent once the ARM is done, and ARMING
  // stays set until the frame domain has disarmed again. Dropping it when the ARM
  // alone completes would show capture idle while the frame domain still takes
  // starts.
  //
  // An ARM is sent at its epoch start (i_arm_go), which comes the cycle after it is
  // taken unless both coefficient sets are in use. While it waits, a DISARM command
  // ends the open epoch, and a frame reset drops the arming before any epoch starts.
  // The drop is taken only in a cycle with the hold asserted, because the register
  // file starts no epoch behind such a cycle.
  //
  // An ARM whose epoch started while the link was up, but that still waits behind
  // another command when the link drops, is cut. Its epoch is counted open and closed
  // by the marks as if the ARM had been sent and lost, so the outcome depends only on
  // when the epoch started. An epoch start seen with the link down goes ahead once
  // the link is up again.
  assign o_arming = arming_r;
  assign o_armed = armed_r;
  assign arm_take = i_arm && !o_arming;
  assign disarm_take = i_disarm && !i_arm && ((o_arming && !disarm_held_r) || armed_r);
  assign arm_waits = pending_arm_r && !go_seen_r && !i_arm_go && i_arm_hold;
  assign arm_drop = arm_waits && rd_lost;
  assign arm_cut = link_r && !rd_link && pending_arm_r && go_seen_r;
  assign launch_ok = rd_link && !sent_r && !synth_r;
  assign launch_arm = launch_ok && pending_arm_r && (go_seen_r || i_arm_go);
  assign launch_end = launch_ok && arm_waits && end_due_r;
  assign launch_disarm = launch_ok && !pending_arm_r && pending_disarm_r;
  assign cmd_core = sent_arm_r ? '{arm: 1'b1, set: set_r} : '0;

  assign length_decoded = (i_acq_length == '0 || i_acq_length > len_t'(MAX_SAMPLES))
                        ? len_t'(MAX_SAMPLES) : i_acq_length;

  // The set is taken with the ARM, and again at a later epoch start, so that an arming
  // that waited takes the registers as they are when it proceeds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r  <= '0;
      took_r <= 1'b0;
    end else begin
      took_r <= arm_take;
      if (arm_take || (i_arm_go && !took_r)) begin
        set_r <= '{length: length_decoded, eq: i_eq_coef, mask: i_mask, offset: i_offset};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_r <= 1'b0;
    else link_r <= rd_link;
  end

  always_comb begin
    armed_nxt = armed_r;
    pending_arm_nxt = pending_arm_r;
    pending_disarm_nxt = pending_disarm_r;
    disarm_held_nxt = disarm_held_r;
    go_seen_nxt = go_seen_r;
    end_due_nxt = end_due_r;
    sent_nxt = sent_r;
    sent_arm_nxt = sent_arm_r;
    if (cmd_done) begin
      sent_nxt = 1'b0;
      if (sent_arm_r) armed_nxt = !pending_disarm_r;
      else if (!pending_arm_r) disarm_held_nxt = 1'b0;
    end
    if (i_arm_go) go_seen_nxt = 1'b1;
    if (launch_arm) begin
      sent_nxt        = 1'b1;
      sent_arm_nxt    = 1'b1;
      pending_arm_nxt = 1'b0;
      go_seen_nxt     = 1'b0;
      end_due_nxt     = 1'b0;
    end
    if (launch_end) begin
      sent_nxt     = 1'b1;
      sent_arm_nxt = 1'b0;
      end_due_nxt  = 1'b0;
    end
    if (launch_disarm) begin
      sent_nxt           = 1'b1;
      sent_arm_nxt       = 1'b0;
      pending_disarm_nxt = 1'b0;
    end
    if (arm_take) begin
      armed_nxt          = 1'b0;
      pending_arm_nxt    = 1'b1;
      pending_disarm_nxt = 1'b0;
      end_due_nxt        = armed_r || pending_disarm_r;
    end
    if (disarm_take) begin
      armed_nxt          = 1'b0;
      pending_disarm_nxt = 1'b1;
      disarm_held_nxt    = o_arming;
    end
    if (!rd_link) begin
      armed_nxt   = 1'b0;
      sent_nxt    = 1'b0;
      end_due_nxt = 1'b0;
      if (!pending_arm_r && !arm_take) begin
        pending_disarm_nxt = 1'b0;
        disarm_held_nxt    = 1'b0;
      end
    end
    if (arm_drop || arm_cut) begin
      pending_arm_nxt    = 1'b0;
      pending_disarm_nxt = 1'b0;
      disarm_held_nxt    = 1'b0;
    end
    if (arm_cut) go_seen_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r          <= 1'b0;
      pending_arm_r    <= 1'b0;
      pending_disarm_r <= 1'b0;
      disarm_held_r    <= 1'b0;
      go_seen_r        <= 1'b0;
      end_due_r        <= 1'b0;
      sent_r           <= 1'b0;
      sent_arm_r       <= 1'b0;
      arming_r         <= 1'b0;
    end else begin
      armed_r          <= armed_nxt;
      pending_arm_r    <= pending_arm_nxt;
      pending_disarm_r <= pending_disarm_nxt;
      disarm_held_r    <= disarm_held_nxt;
      go_seen_r        <= go_seen_nxt;
      end_due_r        <= end_due_nxt;
      sent_r           <= sent_nxt;
      sent_arm_r       <= sent_arm_nxt;
      arming_r         <= pending_arm_nxt || (sent_nxt && sent_arm_nxt) || disarm_held_nxt;
    end
  end

  // Entry stream
  // Marks made here after a frame reset follow the drained entries, and no ARM is
  // sent before they are out, so they never pass an entry of the next epoch.
  assign out_load = !out_valid_r || i_entry_ready;
  assign fifo_take = out_load && rd_valid;
  assign synth_take = out_load && !rd_valid && synth_r
                    && (acq_open_r || open_epochs_r != '0 || extra_lost_r != '0);
  assign entry_load = fifo_take || synth_take;
  assign rd_ready = out_load;

  always_comb begin
    synth_entry           = '0;
    synth_entry.drop      = acq_open_r;
    synth_entry.lost      = extra_lost_r;
    synth_entry.epoch_end = (open_epochs_r != '0);
  end

  assign entry_in = fifo_take ? rd_entry : synth_entry;

  always_comb begin
    acq_open_nxt = acq_open_r && !entry_in.drop;
    if (entry_in.row) begin
      if (entry_in.first) acq_open_nxt = !entry_in.last;
      else if (entry_in.last) acq_open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_open_r    <= 1'b0;
      seq_r         <= '0;
      open_epochs_r <= '0;
      synth_r       <= 1'b0;
    end else begin
      if (entry_load) begin
        acq_open_r <= acq_open_nxt;
        if (entry_in.epoch_end) seq_r <= '0;
        else seq_r <= seq_r + entry_in.lost + seq_t'(entry_in.row && entry_in.first);
      end
      open_epochs_r <= open_epochs_r + EPOCHS_W'(launch_arm) + EPOCHS_W'(arm_cut)
                     - EPOCHS_W'(entry_load && entry_in.epoch_end);
      if (rd_lost) synth_r <= 1'b1;
      else if (!acq_open_r && open_epochs_r == '0 && extra_lost_r == '0) synth_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= entry_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_load) begin
      out_entry_r <= entry_in;
      out_seq_r   <= seq_r;
    end
  end

  assign o_entry_valid     = out_valid_r;
  assign o_entry_drop      = out_entry_r.drop;
  assign o_entry_lost      = out_entry_r.lost;
  assign o_entry_row       = out_entry_r.row;
  assign o_entry_first     = out_entry_r.first;
  assign o_entry_last      = out_entry_r.last;
  assign o_entry_index     = out_entry_r.index;
  assign o_entry_data      = out_entry_r.data;
  assign o_entry_epoch_end = out_entry_r.epoch_end;
  assign o_entry_seq       = out_seq_r;

  // Reset tree: every copy follows the pin by one frame cycle
  a_frame_rst_tree :
  assert property (@(posedge i_frame_clk) 1'b1 ##1 1'b1 |-> frame_rst_n == $past(
      i_frame_rst_n
  ) && frame_group_rst_n == {NUM_GROUPS{frame_rst_n}})
  else $error("frame reset tree copy differs from the delayed pin");

  // Stream and arming rules
  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_entry_valid && !i_entry_ready |=> o_entry_valid && $stable(
      out_entry_r
  ) && $stable(
      out_seq_r
  ))
  else $error("capture entry changed before it was taken");

  a_epoch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (entry_load && entry_in.epoch_end |-> open_epochs_r != '0 || launch_arm)
    and open_epochs_r != '1)
  else $error("capture epoch count out of range");

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_load && entry_in.row |-> entry_in.first == !(acq_open_r && !entry_in.drop))
  else $error("capture row out of acquisition order");

  a_synth_before_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_arm |-> !synth_r && !rd_lost)
  else $error("ARM sent before the marks of a frame reset");

  a_synth_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) synth_r |-> !rd_valid)
  else $error("FIFO entry behind the marks of a frame reset");

  a_arm_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_armed && o_arming))
  else $error("capture armed and arming at once");

  a_arming_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arming == (pending_arm_r || (sent_r && sent_arm_r) || disarm_held_r))
  else $error("ARMING differs from the command state");

  a_go_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_go |-> pending_arm_r && !go_seen_r)
  else $error("epoch start with no arming waiting for it");

  a_end_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_end |-> !armed_r)
  else $error("epoch end sent while capture is armed");

  a_open_in_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    synth_r && (acq_open_r || extra_lost_r != '0) |-> open_epochs_r != '0)
  else $error("open acquisition outside any epoch");

  a_starts_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_link && $past(
      rd_link
  ) |-> $countones(
      starts_gray_core ^ $past(starts_gray_core)
  ) <= 1)
  else $error("frame start count jumped across the crossing");

  a_starts_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_link |-> starts_seen_r - link_starts_r < seq_t'(1 << (SEQ_W - 1)))
  else $error("more starts delivered than counted");

endmodule
