// Channel buffers: a cyclic buffer of BUF_DEPTH samples per channel, kept as blocks
// of BUF_BLOCK with even blocks in bank 0 and odd blocks in bank 1. Each channel reads
// its own block and the next one, one from each bank, so it gets a window of
// BUF_WINDOW consecutive positions every cycle. The write port and the read valid are
// registered into one copy per group of GROUP_CHANNELS channels, so no flop drives the
// banks of more than one group, and a read in the cycle of a write returns the old
// sample. The window leaves through the bank order mux, so every reader must take it
// straight into registers.

module cbf_chbuf
  import cbf_pkg::*;
#(
    parameter int CHANNELS = NUM_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Landed RF beats
    input logic                        i_wr_valid,
    input pos_t                        i_wr_pos,
    input logic    [   ROW_BEAT_W-1:0] i_wr_beat,
    input sample_t [BEAT_CHANNELS-1:0] i_wr_data,

    // Window reads
    input  logic                                   i_rd_valid,
    input  block_t  [CHANNELS-1:0]                 i_rd_block,
    output sample_t [CHANNELS-1:0][BUF_WINDOW-1:0] o_rd_data
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_WORDS = BUF_BLOCKS / NUM_BANKS;
  localparam int WORD_W = $clog2(BANK_WORDS);
  localparam int LANE_W = $clog2(BUF_BLOCK);
  localparam int GROUPS = (CHANNELS + GROUP_CHANNELS - 1) / GROUP_CHANNELS;  // last may be partial

  typedef logic [WORD_W-1:0] word_t;

  // Write copies, one per group, kept apart in synthesis so that equal copies are
  // not merged back into one
  logic                                     wr_valid;
  logic    [GROUPS-1:0][     NUM_BANKS-1:0] wr_sel_nxt;
  (* keep *)logic    [GROUPS-1:0][     NUM_BANKS-1:0] wr_sel_r;
  (* keep *)word_t   [GROUPS-1:0]                     wr_word_r;
  (* keep *)logic    [GROUPS-1:0][     BUF_BLOCK-1:0] wr_lane_r;
  sample_t [GROUPS-1:0][GROUP_CHANNELS-1:0] wr_data_r;

  assign wr_valid = i_wr_valid && (32'(i_wr_beat) < ROW_BEATS);

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        wr_sel_nxt[group][bank] = wr_valid
            && (i_wr_beat == ROW_BEAT_W'(group * GROUP_CHANNELS / BEAT_CHANNELS))
            && (i_wr_pos[LANE_W] == bank[0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_sel_r <= '0;
    end else begin
      wr_sel_r <= wr_sel_nxt;
    end
  end

  // Word, lane and samples load in every cycle and count only under the select, so
  // the write valid has no enable to fan out to
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      wr_word_r[group] <= i_wr_pos[POS_W-1:LANE_W+1];
      wr_lane_r[group] <= BUF_BLOCK'(1) << i_wr_pos[LANE_W-1:0];
      for (int lane = 0; lane < GROUP_CHANNELS; lane++) begin
        wr_data_r[group][lane] <= i_wr_data[(group*GROUP_CHANNELS+lane)%BEAT_CHANNELS];
      end
    end
  end

  // Read addresses and copies: bank 1 holds block b or b - 1, bank 0 block b or b + 1.
  // The banks register their own read addresses, so the address ports reach only
  // flops. Only the valid is copied, since the addresses and flags are per channel.
  (* keep *)logic  [  GROUPS-1:0]                rd_valid_r;
  logic  [CHANNELS-1:0]                rd_odd_r;
  logic  [CHANNELS-1:0]                data_odd_r;
  word_t [CHANNELS-1:0][NUM_BANKS-1:0] rd_word;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      rd_word[channel][0] = word_t'((i_rd_block[channel] + block_t'(1)) >> 1);
      rd_word[channel][1] = word_t'(i_rd_block[channel] >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {GROUPS{i_rd_valid}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      rd_odd_r[channel] <= i_rd_block[channel][0];
      if (rd_valid_r[channel/GROUP_CHANNELS]) begin
        data_odd_r[channel] <= rd_odd_r[channel];
      end
    end
  end

  // Banks and window order
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    localparam int GROUP = channel / GROUP_CHANNELS;
    localparam int LANE = channel % GROUP_CHANNELS;

    sample_t [NUM_BANKS-1:0][BUF_BLOCK-1:0] bank_data;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      cbf_ram_flop #(
          .WORDS           (BANK_WORDS),
          .LANES           (BUF_BLOCK),
          .LANE_W          (SAMPLE_W),
          .READ_ADDRESS_REG(1'b1)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_sel_r[GROUP][bank] ? wr_lane_r[GROUP] : '0),
          .i_wr_addr(wr_word_r[GROUP]),
          .i_wr_data({BUF_BLOCK{wr_data_r[GROUP][LANE]}}),
          .i_rd_en  (rd_valid_r[GROUP]),
          .i_rd_addr(rd_word[channel][bank]),
          .o_rd_data(bank_data[bank])
      );
    end

    assign o_rd_data[channel] = data_odd_r[channel] ? {bank_data[0], bank_data[1]}
                                                    : {bank_data[1], bank_data[0]};
  end

  // Assertions
  if (BEAT_CHANNELS % GROUP_CHANNELS != 0) begin : g_bad_groups
    $error("groups of %0d channels must divide a beat of %0d", GROUP_CHANNELS, BEAT_CHANNELS);
  end

  // Each group's copy holds the port one cycle earlier
  for (genvar group = 0; group < GROUPS; group++) begin : g_copy_checks
    localparam int BEAT = group * GROUP_CHANNELS / BEAT_CHANNELS;
    localparam int FIRST_LANE = group * GROUP_CHANNELS % BEAT_CHANNELS;

    write_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|wr_sel_r[group]) == $past(
        i_wr_valid && i_wr_beat == ROW_BEAT_W'(BEAT)
    ) && ((|wr_sel_r[group]) -> wr_word_r[group] == $past(
        i_wr_pos[POS_W-1:LANE_W+1]
    ) && wr_lane_r[group] == BUF_BLOCK'(1) << $past(
        i_wr_pos[LANE_W-1:0]
    ) && wr_data_r[group] == $past(
        i_wr_data[FIRST_LANE+:GROUP_CHANNELS]
    )))
    else $error("write copy of group %0d does not hold the landed beat", group);

    read_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r[group] == rd_valid_r[0])
    else $error("read valid of group %0d differs from group 0", group);
  end

  write_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      wr_sel_r[0]
  ) && $onehot0(
      wr_lane_r[0]
  ))
  else $error("write selects more than one bank or lane");

  write_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (32'(i_wr_beat) < ROW_BEATS))
  else $error("landed beat %0d past %0d beats per row", i_wr_beat, ROW_BEATS);

  write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_wr_valid
  ) && (i_wr_valid -> !$isunknown(
      {i_wr_pos, i_wr_beat}
  )))
  else $error("unknown write control");

  read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_rd_valid
  ) && (i_rd_valid -> !$isunknown(
      i_rd_block
  )))
  else $error("unknown read control");

endmodule
