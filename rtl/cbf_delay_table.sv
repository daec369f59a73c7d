// Band table buffers and the delay ring

// Two buffers of NUM_DEPTHS x APERTURE entries. A buffer is written in place while it
// is idle (position i holds offset i, or i - APERTURE for i >= HALF_APERTURE) and,
// while its band runs, rotates by one position per beat, so position i holds offset
// ((i - p + HALF_APERTURE) mod APERTURE) - HALF_APERTURE in beat p. Each position has
// a single writer: |d| = i below HALF_APERTURE from the +|d| side, and |d| = APERTURE - i
// from the -|d| side.

module cbf_delay_table
  import cbf_pkg::*;
#(
    parameter int GROUPS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window weights of +|d| and -|d|
    input logic i_weight_valid,
    input logic i_weight_buf,
    input half_t i_weight_m,
    input apod_t [NUM_DEPTHS-1:0] i_weight_pos,
    input apod_t [NUM_DEPTHS-1:0] i_weight_neg,

    // Receive delays of |d|
    input logic i_rx_valid,
    input logic i_rx_buf,
    input half_t i_rx_m,
    input rx_t [NUM_DEPTHS-1:0] i_rx,

    // Ring, with one copy of the rotate and buffer select per group of positions
    input  logic       [  GROUPS-1:0][           1:0] i_rotate,
    input  logic       [  GROUPS-1:0]                 i_ring_buf,
    output dly_entry_t [APERTURE-1:0][NUM_DEPTHS-1:0] o_ring
);

  localparam int GROUP_POSITIONS = (APERTURE + GROUPS - 1) / GROUPS;

  dly_entry_t [1:0][APERTURE-1:0][NUM_DEPTHS-1:0] entry_r;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    for (genvar i = 0; i < APERTURE; i++) begin : g_position
      localparam int ABS_OFFSET = (i < HALF_APERTURE) ? i : APERTURE - i;
      localparam int PREVIOUS = (i + APERTURE - 1) % APERTURE;
      localparam int GROUP = i / GROUP_POSITIONS;

      logic weight_write;
      logic rx_write;

      assign weight_write = i_weight_valid && (i_weight_buf == 1'(b)) &&
          (i_weight_m == half_t'(ABS_OFFSET));
      assign rx_write = i_rx_valid && (i_rx_buf == 1'(b)) && (i_rx_m == half_t'(ABS_OFFSET));

      for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_depth
        always_ff @(posedge i_clk) begin
          if (i_rotate[GROUP][b]) begin
            entry_r[b][i][j] <= entry_r[b][PREVIOUS][j];
          end else begin
            if (weight_write) begin
              entry_r[b][i][j].weight <= (i < HALF_APERTURE) ? i_weight_pos[j] : i_weight_neg[j];
            end
            if (rx_write) begin
              entry_r[b][i][j].rx <= i_rx[j];
            end
          end
        end
      end
    end
  end

  for (genvar i = 0; i < APERTURE; i++) begin : g_out
    assign o_ring[i] = entry_r[i_ring_buf[i/GROUP_POSITIONS]][i];
  end

  // A rotating buffer is never written
  for (genvar g = 0; g < GROUPS; g++) begin : g_assert
    for (genvar b = 0; b < 2; b++) begin : g_rotating
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_rotate[g][b] |-> !(i_weight_valid && i_weight_buf == 1'(b)));
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_rotate[g][b] |-> !(i_rx_valid && i_rx_buf == 1'(b)));
    end

    // Only one buffer runs at a time, and every group turns with the first
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_rotate[g]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rotate[g] == i_rotate[0]);
  end

endmodule
