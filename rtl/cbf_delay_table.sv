// Band table buffers and the delay ring

// Two buffers of NUM_DEPTHS x APERTURE entries. A buffer is written in place while it
// is idle and, while its band runs, rotates by one position per beat. Position i holds
// the entry of the element-to-column distance x = i mod APERTURE, taken in
// -HALF_APERTURE .. HALF_APERTURE - 1 for h = 0 and one higher for h = 1, with offset
// D = 2 x - h. In beat p it has moved on to position i + p, so slice e reads its own x
// at position e mod APERTURE. Each position has one writer per half: the +D side at
// feed step s = x - h for x > 0 (and x = 0 at h = 0), the -D side at s = -x otherwise.

module cbf_delay_table
  import cbf_pkg::*;
#(
    parameter int GROUPS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window weights of +D and -D
    input logic i_weight_valid,
    input logic i_weight_buf,
    input logic i_weight_odd,
    input half_t i_weight_m,
    input apod_t [NUM_DEPTHS-1:0] i_weight_pos,
    input apod_t [NUM_DEPTHS-1:0] i_weight_neg,

    // Receive delays of |D|
    input logic i_rx_valid,
    input logic i_rx_buf,
    input logic i_rx_odd,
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
      // Feed step and side of the position's writer in each half
      localparam int EVEN_STEP = (i < HALF_APERTURE) ? i : APERTURE - i;
      localparam bit EVEN_POS = (i < HALF_APERTURE);
      localparam int ODD_STEP = (i >= 1 && i <= HALF_APERTURE) ? i - 1 : (APERTURE - i) % APERTURE;
      localparam bit ODD_POS = (i >= 1 && i <= HALF_APERTURE);
      localparam int PREVIOUS = (i + APERTURE - 1) % APERTURE;
      localparam int GROUP = i / GROUP_POSITIONS;

      logic weight_write;
      logic rx_write;
      logic weight_pos_side;

      assign weight_write = i_weight_valid && (i_weight_buf == 1'(b)) &&
          (i_weight_m == (i_weight_odd ? half_t'(ODD_STEP) : half_t'(EVEN_STEP)));
      assign rx_write = i_rx_valid && (i_rx_buf == 1'(b)) &&
          (i_rx_m == (i_rx_odd ? half_t'(ODD_STEP) : half_t'(EVEN_STEP)));
      assign weight_pos_side = i_weight_odd ? ODD_POS : EVEN_POS;

      for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_depth
        always_ff @(posedge i_clk) begin
          if (i_rotate[GROUP][b]) begin
            entry_r[b][i][j] <= entry_r[b][PREVIOUS][j];
          end else begin
            if (weight_write) begin
              entry_r[b][i][j].weight <= weight_pos_side ? i_weight_pos[j] : i_weight_neg[j];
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
