// Frame-domain capture: framing, offset, mask, equalizer, saturation and the FIFO
// write side. The centered equalizer needs x[n+2], so row n leaves two frames after
// its sample. The pipeline shifts on every frame clock, valid or not, so the last two
// rows of an acquisition come out in the slots that the next acquisition's first two
// rows leave free. A start or a drop that finds the FIFO full is held here and pushed
// as an entry without a row as soon as there is room, ahead of any later row.

module cbf_capture_frame
  import cbf_pkg::*;
#(
    parameter int LOST_W  = 16,
    parameter int COUNT_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Reset copies of the channel groups
    input  logic    [  NUM_GROUPS-1:0] i_group_rst_n,
    // Converter input
    input  logic                       i_frame_valid,
    input  logic                       i_frame_start,
    input  sample_t [NUM_CHANNELS-1:0] i_frame_data,
    // FIFO link to the core side is up
    input  logic                       i_link,
    // Command from the core: arm with a capture set, or disarm
    input  logic                       i_cmd_valid,
    output logic                       o_cmd_ready,
    input  logic                       i_cmd_arm,
    input  len_t                       i_cmd_length,
    input  sample_t [NUM_CHANNELS-1:0] i_cmd_offset,
    input  logic    [NUM_CHANNELS-1:0] i_cmd_mask,
    input  coef_t   [NUM_EQ_COEFS-1:0] i_cmd_eq,
    // FIFO write
    output logic                       o_push_valid,
    input  logic                       i_push_ready,
    output logic                       o_push_drop,
    output logic    [      LOST_W-1:0] o_push_lost,
    output logic                       o_push_epoch_end,
    output logic                       o_push_row,
    output logic                       o_push_first,
    output logic                       o_push_last,
    output row_t                       o_push_index,
    output sample_t [NUM_CHANNELS-1:0] o_push_data,
    // Counter increments toward the core
    output logic                       o_count_valid,
    input  logic                       i_count_ready,
    output logic    [     COUNT_W-1:0] o_count_sat,
    output logic    [     COUNT_W-1:0] o_count_ignored,
    // Starts taken since the link came up, Gray coded
    output logic    [       SEQ_W-1:0] o_starts_gray
);

  localparam int X_W = CAP_DIFF_W;
  localparam int PAIR_SUM_W = X_W + 1;
  localparam int CENTER_PROD_W = X_W + COEF_W;
  localparam int PAIR_PROD_W = PAIR_SUM_W + COEF_W;
  localparam int SUM_W = PAIR_PROD_W + 1;
  localparam int SUM_LO_W = STAGE_ADD_W;
  localparam int SUM_HI_W = SUM_W - SUM_LO_W;
  localparam int EQ_ROUND = 1 << (COEF_FRAC - 1);
  localparam int SHIFTED_W = SUM_W - COEF_FRAC;
  localparam int TAPS = 5;
  localparam int POP_LEVELS = $clog2(NUM_CHANNELS);
  localparam int POP_W = POP_LEVELS + 1;
  localparam len_t LENGTH_RESET = len_t'(2560);
  localparam coef_t EQ_UNITY = coef_t'(1 << COEF_FRAC);
  localparam sample_t SAMPLE_MAX = sample_t'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam sample_t SAMPLE_MIN = sample_t'(-(1 <<< (SAMPLE_W - 1)));

  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [PAIR_SUM_W-1:0] pair_sum_t;
  typedef logic signed [CENTER_PROD_W-1:0] center_prod_t;
  typedef logic signed [PAIR_PROD_W-1:0] pair_prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [SUM_LO_W-1:0] sum_lo_t;
  typedef logic [SUM_LO_W:0] sum_carry_t;
  typedef logic [SUM_HI_W-1:0] sum_hi_t;
  typedef logic [SUM_LO_W-1:COEF_FRAC] sum_kept_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;

  // Sample slot in the tap line
  typedef struct packed {
    logic member;
    logic first;
    row_t index;
  } slot_t;

  // Row on its way through the equalizer
  typedef struct packed {
    logic member;
    logic first;
    logic last;
    row_t index;
  } row_ctl_t;

  slot_t                           in_slot_r;
  sample_t      [NUM_CHANNELS-1:0] in_data_r;

  logic                            armed_r;
  logic                            armed_nxt;
  logic                            ending_r;
  logic                            ending_nxt;
  logic                            quiet;
  logic                            cmd_take;
  len_t                            length_r;
  sample_t      [NUM_CHANNELS-1:0] offset_r;
  logic         [NUM_CHANNELS-1:0] mask_r;
  coef_t        [NUM_EQ_COEFS-1:0] eq_r;

  logic                            open_r;
  row_t                            count_r;
  logic                            start_take;
  logic                            cont_take;
  logic                            member;
  row_t                            index;
  len_t                            index_next;
  logic                            ignored;
  logic         [       SEQ_W-1:0] starts_r;
  logic         [       SEQ_W-1:0] starts_gray_r;
  x_t           [NUM_CHANNELS-1:0] x_new;

  x_t           [NUM_CHANNELS-1:0] tap_x_r          [TAPS];
  slot_t                           tap_r            [TAPS];
  logic                            gate_next1;
  logic                            gate_next2;
  logic                            gate_prev1;
  logic                            gate_prev2;

  x_t           [NUM_CHANNELS-1:0] e1_center_r;
  pair_sum_t    [NUM_CHANNELS-1:0] e1_inner_r;
  pair_sum_t    [NUM_CHANNELS-1:0] e1_outer_r;
  center_prod_t [NUM_CHANNELS-1:0] e2_center_r;
  pair_prod_t   [NUM_CHANNELS-1:0] e2_inner_r;
  pair_prod_t   [NUM_CHANNELS-1:0] e2_outer_r;
  sum_lo_t      [NUM_CHANNELS-1:0] e3_near_lo_r;
  logic         [NUM_CHANNELS-1:0] e3_near_carry_r;
  sum_hi_t      [NUM_CHANNELS-1:0] e3_center_hi_r;
  sum_hi_t      [NUM_CHANNELS-1:0] e3_inner_hi_r;
  sum_lo_t      [NUM_CHANNELS-1:0] e3_outer_lo_r;
  logic         [NUM_CHANNELS-1:0] e3_outer_carry_r;
  sum_hi_t      [NUM_CHANNELS-1:0] e3_outer_hi_r;
  sum_kept_t    [NUM_CHANNELS-1:0] e4_sum_lo_r;
  logic         [NUM_CHANNELS-1:0] e4_sum_carry_r;
  sum_hi_t      [NUM_CHANNELS-1:0] e4_near_hi_r;
  sum_hi_t      [NUM_CHANNELS-1:0] e4_outer_hi_r;
  sum_t         [NUM_CHANNELS-1:0] center_ext;
  sum_t         [NUM_CHANNELS-1:0] inner_ext;
  sum_t         [NUM_CHANNELS-1:0] outer_ext;
  sum_carry_t   [NUM_CHANNELS-1:0] near_low;
  sum_carry_t   [NUM_CHANNELS-1:0] outer_low;
  // Bits below the rounding point only carry into the kept ones
  /* verilator lint_off UNUSEDSIGNAL */
  sum_carry_t   [NUM_CHANNELS-1:0] sum_low;
  /* verilator lint_on UNUSEDSIGNAL */
  shifted_t     [NUM_CHANNELS-1:0] shifted;
  sample_t      [NUM_CHANNELS-1:0] e5_y_r;
  logic         [NUM_CHANNELS-1:0] e5_sat_r;
  row_ctl_t                        e1_ctl_r;
  row_ctl_t                        e2_ctl_r;
  row_ctl_t                        e3_ctl_r;
  row_ctl_t                        e4_ctl_r;
  row_ctl_t                        e5_ctl_r;
  logic                            pipe_busy;

  logic                            capture_r;
  logic                            drop_r;
  logic         [      LOST_W-1:0] lost_r;
  logic                            row_wanted;
  logic                            push_row;
  logic                            end_due;
  logic                            marks_due;
  logic                            end_push;

  logic         [       POP_W-1:0] row_sat;
  logic         [     COUNT_W-1:0] sat_acc_r;
  logic         [     COUNT_W-1:0] ignored_acc_r;
  logic                            count_valid_r;
  logic         [     COUNT_W-1:0] count_sat_r;
  logic         [     COUNT_W-1:0] count_ignored_r;
  logic                            count_load;
  logic                            count_clear;
  logic                            link_r;

  // Arming
  // A command that finds capture armed first ends the epoch. It is taken only once
  // the epoch's last row and its end mark have entered the FIFO, so a new set never
  // reaches rows of the old epoch.
  assign quiet       = !armed_r && !ending_r && !pipe_busy;
  assign o_cmd_ready = i_link && quiet;
  assign cmd_take    = i_cmd_valid && o_cmd_ready;

  always_comb begin
    armed_nxt  = armed_r;
    ending_nxt = ending_r;
    if (end_push) ending_nxt = 1'b0;
    if (i_cmd_valid && armed_r) begin
      armed_nxt  = 1'b0;
      ending_nxt = 1'b1;
    end
    if (cmd_take && i_cmd_arm) armed_nxt = 1'b1;
    if (!i_link) begin
      armed_nxt  = 1'b0;
      ending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r  <= 1'b0;
      ending_r <= 1'b0;
    end else begin
      armed_r  <= armed_nxt;
      ending_r <= ending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      length_r <= LENGTH_RESET;
      eq_r     <= '0;
      eq_r[0]  <= EQ_UNITY;
    end else if (cmd_take && i_cmd_arm) begin
      length_r <= i_cmd_length;
      eq_r     <= i_cmd_eq;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_set
    always_ff @(posedge i_clk) begin
      if (!i_group_rst_n[c/GROUP_CHANNELS]) begin
        offset_r[c] <= '0;
        mask_r[c]   <= 1'b0;
      end else if (cmd_take && i_cmd_arm) begin
        offset_r[c] <= i_cmd_offset[c];
        mask_r[c]   <= i_cmd_mask[c];
      end
    end
  end

  // Framing, decided on the frame as it arrives so that every frame taken while out
  // of reset is counted
  assign start_take = i_frame_valid && i_frame_start && armed_r;
  assign cont_take  = i_frame_valid && !i_frame_start && armed_r && open_r;
  assign member     = start_take || cont_take;
  assign index      = start_take ? '0 : count_r;
  assign index_next = len_t'(index) + 1'b1;
  assign ignored    = i_frame_valid && !member;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      count_r <= '0;
    end else begin
      open_r  <= member && (index_next < length_r);
      count_r <= member ? index_next[ROW_W-1:0] : '0;
    end
  end

  // Input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      in_slot_r <= '0;
    end else begin
      in_slot_r <= '{member: member, first: start_take, index: index};
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_frame_data;
  end

  // Start count for the core, which closes an epoch cut by a frame reset with it.
  // Like a FIFO pointer it moves one step at a time and is held at zero without link.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      starts_r      <= '0;
      starts_gray_r <= '0;
    end else if (start_take) begin
      starts_r      <= starts_r + 1'b1;
      starts_gray_r <= (starts_r + 1'b1) ^ ((starts_r + 1'b1) >> 1);
    end
  end

  assign o_starts_gray = starts_gray_r;

  // Offset and mask
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      x_new[c] = mask_r[c] ? '0 : x_t'(in_data_r[c]) - x_t'(offset_r[c]);
    end
  end

  // Tap line, newest first: taps 0 to 4 hold x[n+2] down to x[n-2] of the row at tap 2
  always_ff @(posedge i_clk) begin
    tap_x_r[0] <= x_new;
    for (int k = 1; k < TAPS; k++) tap_x_r[k] <= tap_x_r[k-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      for (int k = 0; k < TAPS; k++) tap_r[k] <= '0;
    end else begin
      tap_r[0] <= in_slot_r;
      for (int k = 1; k < TAPS; k++) tap_r[k] <= tap_r[k-1];
    end
  end

  // Taps outside the row's own acquisition read zero
  assign gate_next1 = tap_r[1].member && !tap_r[1].first;
  assign gate_next2 = gate_next1 && tap_r[0].member && !tap_r[0].first;
  assign gate_prev1 = !tap_r[2].first;
  assign gate_prev2 = gate_prev1 && !tap_r[3].first;

  // Equalizer: pair sums
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      e1_center_r[c] <= tap_x_r[2][c];
      e1_inner_r[c]  <= (gate_prev1 ? pair_sum_t'(tap_x_r[3][c]) : '0)
                      + (gate_next1 ? pair_sum_t'(tap_x_r[1][c]) : '0);
      e1_outer_r[c]  <= (gate_prev2 ? pair_sum_t'(tap_x_r[4][c]) : '0)
                      + (gate_next2 ? pair_sum_t'(tap_x_r[0][c]) : '0);
    end
  end

  // Equalizer: products
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      e2_center_r[c] <= center_prod_t'(eq_r[0]) * center_prod_t'(e1_center_r[c]);
      e2_inner_r[c]  <= pair_prod_t'(eq_r[1]) * pair_prod_t'(e1_inner_r[c]);
      e2_outer_r[c]  <= pair_prod_t'(eq_r[2]) * pair_prod_t'(e1_outer_r[c]);
    end
  end

  // Equalizer: sums in 24-bit halves
  // The three products and the rounding constant are added as two sums of two over
  // three stages. A stage adds either the low 24 bits of a sum or the 5-bit high parts
  // with the carry registered below them, to keep to one 24-bit add per stage.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      center_ext[c] = sum_t'(e2_center_r[c]);
      inner_ext[c]  = sum_t'(e2_inner_r[c]);
      outer_ext[c]  = sum_t'(e2_outer_r[c]);
      near_low[c]   = {1'b0, center_ext[c][SUM_LO_W-1:0]} + {1'b0, inner_ext[c][SUM_LO_W-1:0]};
      outer_low[c]  = {1'b0, outer_ext[c][SUM_LO_W-1:0]} + (SUM_LO_W + 1)'(EQ_ROUND);
      sum_low[c]    = {1'b0, e3_near_lo_r[c]} + {1'b0, e3_outer_lo_r[c]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      e3_near_lo_r[c]     <= near_low[c][SUM_LO_W-1:0];
      e3_near_carry_r[c]  <= near_low[c][SUM_LO_W];
      e3_center_hi_r[c]   <= center_ext[c][SUM_W-1:SUM_LO_W];
      e3_inner_hi_r[c]    <= inner_ext[c][SUM_W-1:SUM_LO_W];
      e3_outer_lo_r[c]    <= outer_low[c][SUM_LO_W-1:0];
      e3_outer_carry_r[c] <= outer_low[c][SUM_LO_W];
      e3_outer_hi_r[c]    <= outer_ext[c][SUM_W-1:SUM_LO_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      e4_sum_lo_r[c]    <= sum_low[c][SUM_LO_W-1:COEF_FRAC];
      e4_sum_carry_r[c] <= sum_low[c][SUM_LO_W];
      e4_near_hi_r[c]   <= e3_center_hi_r[c] + e3_inner_hi_r[c] + sum_hi_t'(e3_near_carry_r[c]);
      e4_outer_hi_r[c]  <= e3_outer_hi_r[c] + sum_hi_t'(e3_outer_carry_r[c]);
    end
  end

  // High part, shift and saturate
  // The sum always fits SUM_W bits, so the halves wrap exactly as the whole would. The
  // shifted sum fits a sample when every bit from the sample's sign bit up agrees.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      shifted[c] = {
        e4_near_hi_r[c] + e4_outer_hi_r[c] + sum_hi_t'(e4_sum_carry_r[c]), e4_sum_lo_r[c]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (shifted[c][SHIFTED_W-1:SAMPLE_W-1] == '0 ||
          shifted[c][SHIFTED_W-1:SAMPLE_W-1] == '1) begin
        e5_y_r[c]   <= shifted[c][SAMPLE_W-1:0];
        e5_sat_r[c] <= 1'b0;
      end else begin
        e5_y_r[c]   <= shifted[c][SHIFTED_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
        e5_sat_r[c] <= 1'b1;
      end
    end
  end

  // Row control through the equalizer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      e1_ctl_r <= '0;
      e2_ctl_r <= '0;
      e3_ctl_r <= '0;
      e4_ctl_r <= '0;
      e5_ctl_r <= '0;
    end else begin
      e1_ctl_r <= '{
          member: tap_r[2].member,
          first: tap_r[2].first,
          last: !gate_next1,
          index: tap_r[2].index
      };
      e2_ctl_r <= e1_ctl_r;
      e3_ctl_r <= e2_ctl_r;
      e4_ctl_r <= e3_ctl_r;
      e5_ctl_r <= e4_ctl_r;
    end
  end

  assign pipe_busy = in_slot_r.member || tap_r[0].member || tap_r[1].member || tap_r[2].member
                   || e1_ctl_r.member || e2_ctl_r.member || e3_ctl_r.member
                   || e4_ctl_r.member || e5_ctl_r.member;

  // FIFO write
  // A row goes in when it opens an acquisition or continues a captured one. A first
  // row without room is a lost start, a later row without room drops the rest.
  assign row_wanted = e5_ctl_r.member && (e5_ctl_r.first || capture_r);
  assign push_row = row_wanted && i_push_ready;
  assign end_due = ending_r && !pipe_busy;
  assign marks_due = drop_r || (lost_r != '0) || end_due;
  assign end_push = end_due && i_push_ready;

  assign o_push_valid = i_push_ready && (row_wanted || marks_due);
  assign o_push_drop = drop_r;
  assign o_push_lost = lost_r;
  assign o_push_epoch_end = end_due;
  assign o_push_row = row_wanted;
  assign o_push_first = e5_ctl_r.first;
  assign o_push_last = e5_ctl_r.last;
  assign o_push_index = e5_ctl_r.index;
  assign o_push_data = e5_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      capture_r <= 1'b0;
      drop_r    <= 1'b0;
      lost_r    <= '0;
    end else begin
      if (o_push_valid) begin
        drop_r <= 1'b0;
        lost_r <= '0;
      end
      if (e5_ctl_r.member) begin
        capture_r <= push_row && !e5_ctl_r.last;
        if (row_wanted && !i_push_ready) begin
          if (e5_ctl_r.first) lost_r <= lost_r + 1'b1;
          else drop_r <= 1'b1;
        end
      end
    end
  end

  // Saturation count, one adder level per stage, each node reset by the group of its
  // first channel
  for (genvar level = 0; level <= POP_LEVELS; level++) begin : g_pop
    localparam int NODES = NUM_CHANNELS >> level;
    logic [level:0] node_r[NODES];
    if (level == 0) begin : g_leaf
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < NODES; i++) begin
          if (!i_group_rst_n[i/GROUP_CHANNELS]) node_r[i] <= '0;
          else node_r[i] <= e5_ctl_r.member && e5_sat_r[i];
        end
      end
    end else begin : g_node
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < NODES; i++) begin
          if (!i_group_rst_n[(i<<level)/GROUP_CHANNELS]) node_r[i] <= '0;
          else
            node_r[i] <= (level + 1)'(g_pop[level-1].node_r[2*i])
                        + (level + 1)'(g_pop[level-1].node_r[2*i+1]);
        end
      end
    end
  end

  assign row_sat = g_pop[POP_LEVELS].node_r[0];

  // Counter increments toward the core, held while they cross
  // Counting goes on while the link is down, so that frames in the first cycles after
  // a frame reset are counted; what was pending when a core reset took the link down
  // is cleared, as the core counters are. The ignored count stops at its maximum.
  assign count_load = i_link && !count_valid_r && (sat_acc_r != '0 || ignored_acc_r != '0);
  assign count_clear = !i_rst_n || (link_r && !i_link);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_r <= 1'b0;
    else link_r <= i_link;
  end

  always_ff @(posedge i_clk) begin
    if (count_clear) begin
      sat_acc_r     <= '0;
      ignored_acc_r <= '0;
    end else begin
      sat_acc_r <= (count_load ? '0 : sat_acc_r) + COUNT_W'(row_sat);
      if (count_load) ignored_acc_r <= COUNT_W'(ignored);
      else if (ignored_acc_r != '1) ignored_acc_r <= ignored_acc_r + COUNT_W'(ignored);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link) begin
      count_valid_r   <= 1'b0;
      count_sat_r     <= '0;
      count_ignored_r <= '0;
    end else if (count_load) begin
      count_valid_r   <= 1'b1;
      count_sat_r     <= sat_acc_r;
      count_ignored_r <= ignored_acc_r;
    end else if (i_count_ready) begin
      count_valid_r <= 1'b0;
    end
  end

  assign o_count_valid   = count_valid_r;
  assign o_count_sat     = count_sat_r;
  assign o_count_ignored = count_ignored_r;

  // Widths of the split sums
  if (SUM_HI_W < 1 || SUM_HI_W > STAGE_ADD_W || COEF_FRAC >= SUM_LO_W ||
      SHIFTED_W < SAMPLE_W) begin : g_bad_split
    $error("cbf_capture_frame: the equalizer sum does not split at STAGE_ADD_W");
  end

  // Write rules
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_valid |-> i_push_ready)
  else $error("capture pushed without room");

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_due |-> !row_wanted)
  else $error("epoch end together with a row");

  a_first_not_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e5_ctl_r.member && e5_ctl_r.first |-> !capture_r)
  else $error("acquisition start while the previous one is still capturing");

  a_lost_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r != '1)
  else $error("lost-start count overflow");

  a_quiet_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet |-> !drop_r && lost_r == '0 && !capture_r)
  else $error("marks left behind an ended epoch");

  a_counts_range :
  assert property (@(posedge i_clk) disable iff (count_clear)
    {1'b0, sat_acc_r} + (COUNT_W + 1)'(row_sat) <= (COUNT_W + 1)'({COUNT_W{1'b1}}))
  else $error("saturation increment overflow");

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid)
  else $error("command withdrawn before it was taken");

endmodule
