// Transmit delays of a running band

// Each depth and column keeps tx + 2^14 + ((2 - T0) << 15) in Q.23, so its bits
// [37:15] are the base tx8 - T0 + 2. The accumulators are seeded at issue from the
// buffer of the band and add its step once per beat (S, or 2 S at half pitch). Each
// is split at bit 19 with the carry of the low half registered, so the value is
// high + carry : low and the output register resolves the carry with a 19-bit
// increment. The even split keeps both adds short, because the low add's step
// register fans out to every accumulator.

module cbf_delay_tx
  import cbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Steps and seeds from the builder
    input logic i_step_valid,
    input logic i_step_buf,
    input slope_t i_step,
    input logic i_seed_valid,
    input logic i_seed_buf,
    input logic [DEPTH_W-1:0] i_seed_depth,
    input logic i_seed_col,
    input logic [BASE_W+TX_FRAC-RX_FRAC-1:0] i_seed,

    // Band start and beats
    input logic i_issue,
    input logic i_issue_buf,
    input logic i_beat_valid,

    output base_t [NUM_DEPTHS-1:0][1:0] o_base
);

  localparam int TXA_SHIFT = TX_FRAC - RX_FRAC;
  localparam int TXA_W = BASE_W + TXA_SHIFT;
  localparam int TXA_LO_W = 19;
  localparam int TXA_HI_W = TXA_W - TXA_LO_W;

  slope_t [1:0] step_r;
  logic [1:0][NUM_DEPTHS-1:0][1:0][TXA_W-1:0] seed_r;
  logic [TXA_LO_W-1:0] step_low_r;
  logic [TXA_HI_W-1:0] step_high_r;
  logic [NUM_DEPTHS-1:0][1:0][TXA_LO_W-1:0] low_r;
  logic [NUM_DEPTHS-1:0][1:0][TXA_HI_W-1:0] high_r;
  logic [NUM_DEPTHS-1:0][1:0] carry_r;
  base_t [NUM_DEPTHS-1:0][1:0] base_r;

  // Steps and seeds of both buffers
  always_ff @(posedge i_clk) begin
    if (i_step_valid) begin
      step_r[i_step_buf] <= i_step;
    end
    if (i_seed_valid) begin
      seed_r[i_seed_buf][i_seed_depth][i_seed_col] <= i_seed;
    end
  end

  // Step of the running band
  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      step_low_r  <= step_r[i_issue_buf][TXA_LO_W-1:0];
      step_high_r <= TXA_HI_W'($signed(step_r[i_issue_buf][SLOPE_W-1:TXA_LO_W]));
    end
  end

  for (genvar j = 0; j < NUM_DEPTHS; j++) begin : g_depth
    for (genvar k = 0; k < 2; k++) begin : g_col
      logic [TXA_LO_W:0] low_sum;

      assign low_sum = {1'b0, low_r[j][k]} + {1'b0, step_low_r};

      // Split accumulator
      always_ff @(posedge i_clk) begin
        if (i_issue) begin
          low_r[j][k]   <= seed_r[i_issue_buf][j][k][TXA_LO_W-1:0];
          high_r[j][k]  <= seed_r[i_issue_buf][j][k][TXA_W-1:TXA_LO_W];
          carry_r[j][k] <= 1'b0;
        end else if (i_beat_valid) begin
          low_r[j][k]   <= low_sum[TXA_LO_W-1:0];
          carry_r[j][k] <= low_sum[TXA_LO_W];
          high_r[j][k]  <= high_r[j][k] + step_high_r + TXA_HI_W'(carry_r[j][k]);
        end
      end

      // Base of the beat
      always_ff @(posedge i_clk) begin
        base_r[j][k] <= {
          high_r[j][k] + TXA_HI_W'(carry_r[j][k]), low_r[j][k][TXA_LO_W-1:TXA_SHIFT]
        };
      end
    end
  end

  assign o_base = base_r;

  // A step or seed never lands in the buffer of the band being started
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_issue && i_seed_valid) |-> (i_seed_buf != i_issue_buf));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_issue && i_step_valid) |-> (i_step_buf != i_issue_buf));

endmodule
