// Receive delay square root, one result per cycle

// Restoring radix-2 recurrence over the digit pairs of 4 X, one root bit per stage.
// The remainder of stage k never exceeds twice the partial root, so stage k holds a
// single subtract of k + 4 bits (24 bits in the last stage). The last register rounds
// the root of 4 X half up, which gives rx = round(sqrt(X)) in Q.8.

module cbf_delay_sqrt
  import cbf_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [RXSQ_W-1:0] i_x,
    output logic              o_valid,
    output rx_t               o_rx
);

  // Root of 4 X, one bit per stage, then the rounding register
  localparam int ROOT_W = RXSQ_W / 2 + 1;
  localparam int LATENCY = ROOT_W + 1;

  logic [LATENCY-1:0] valid_r;
  rx_t rx_r;

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  for (genvar k = 0; k < ROOT_W; k++) begin : g_digit
    localparam int LEFT_W = RXSQ_W - 2 * (k + 1);

    logic [    1:0] digit;
    logic [k+2 : 0] partial;
    logic           take;
    logic [    k:0] root_r;

    // Next digit pair of 4 X, whose last pair is zero
    if (k == 0) begin : g_first_digit
      assign digit = i_x[RXSQ_W-1-:2];
    end else if (k < ROOT_W - 1) begin : g_mid_digit
      assign digit = g_digit[k-1].g_operand.operand_r[LEFT_W+1-:2];
    end else begin : g_last_digit
      assign digit = 2'b00;
    end

    // Remainder with the digit pair appended
    if (k == 0) begin : g_first_partial
      assign partial = {1'b0, digit};
    end else begin : g_next_partial
      assign partial = {g_digit[k-1].g_rem.rem_r, digit};
    end

    // Trial subtraction of 4 root + 1, kept as the new remainder when it does not borrow
    if (k < ROOT_W - 1) begin : g_rem
      logic [k+3 : 0] trial;
      logic [k+1 : 0] rem_r;

      if (k == 0) begin : g_first_trial
        assign trial = {1'b0, partial} - 4'd1;
      end else begin : g_next_trial
        assign trial = {1'b0, partial} - {2'b00, g_digit[k-1].root_r, 2'b01};
      end
      assign take = !trial[k+3];

      always_ff @(posedge i_clk) begin
        rem_r <= take ? trial[k+1:0] : partial[k+1:0];
      end
    end else begin : g_last
      // Only the root bit is needed from the last stage
      assign take = {1'b0, partial} >= {2'b00, g_digit[k-1].root_r, 2'b01};
    end

    if (k == 0) begin : g_first_root
      always_ff @(posedge i_clk) begin
        root_r <= take;
      end
    end else begin : g_next_root
      always_ff @(posedge i_clk) begin
        root_r <= {g_digit[k-1].root_r, take};
      end
    end

    // Operand bits for the later stages
    if (LEFT_W > 0) begin : g_operand
      logic [LEFT_W-1:0] operand_r;
      if (k == 0) begin : g_from_input
        always_ff @(posedge i_clk) begin
          operand_r <= i_x[LEFT_W-1:0];
        end
      end else begin : g_from_stage
        always_ff @(posedge i_clk) begin
          operand_r <= g_digit[k-1].g_operand.operand_r[LEFT_W-1:0];
        end
      end
    end
  end

  // Round half up: (root + 1) >> 1
  always_ff @(posedge i_clk) begin
    rx_r <= g_digit[ROOT_W-1].root_r[ROOT_W-1:1] + rx_t'(g_digit[ROOT_W-1].root_r[0]);
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_rx = rx_r;

  // Widths and range
  if (ROOT_W - 1 != RX_W) begin : g_width_check
    $error("cbf_delay_sqrt: root width does not match RX_W");
  end

  // The dropped top bit of each kept remainder is zero while it stays within twice
  // the root
  for (genvar k = 0; k < ROOT_W - 1; k++) begin : g_remainder_check
    logic stage_valid;

    if (k == 0) begin : g_first
      assign stage_valid = i_valid;
    end else begin : g_next
      assign stage_valid = valid_r[k-1];
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     stage_valid |-> (g_digit[k].take ? !g_digit[k].g_rem.trial[k+2]
                                                      : !g_digit[k].partial[k+2]));
  end

  // The rounded root must fit RX_W bits (X below 2^40 - 2^20)
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[LATENCY-2] |-> !(&g_digit[ROOT_W-1].root_r));

endmodule
