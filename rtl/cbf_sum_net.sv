// Summing network: per depth, two masked adder trees over the channel slices
//
// Each depth has one tree for the slices tagged COL_LOW and one for COL_HIGH. A
// slice's contribution enters a tree only when its tag matches, and the trees add
// pairs level by level with one registered add per stage. At most APERTURE slices
// reach a column, so every partial sum is exact in TREE_W bits.

module cbf_sum_net
  import cbf_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_valid,
    input  beat_ctx_t                                      i_ctx,
    input  contrib_t  [  NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] i_contrib,
    input  col_sel_e  [NUM_CHANNELS-1:0]                   i_sel,
    output logic                                           o_valid,
    output beat_ctx_t                                      o_ctx,
    output tree_t     [  NUM_DEPTHS-1:0][             1:0] o_sum
);

  localparam int LEVELS = CHANNEL_W;  // also the latency in cycles
  localparam int NUM_TREES = 2;

  // Masked leaves
  contrib_t [NUM_DEPTHS-1:0][NUM_TREES-1:0][NUM_CHANNELS-1:0] leaf;

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int e = 0; e < NUM_CHANNELS; e++) begin
        leaf[d][0][e] = (i_sel[e] == COL_LOW) ? i_contrib[d][e] : '0;
        leaf[d][1][e] = (i_sel[e] == COL_HIGH) ? i_contrib[d][e] : '0;
      end
    end
  end

  // Context and valid pipeline
  logic      [LEVELS-1:0] valid_r;
  beat_ctx_t [LEVELS-1:0] ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= {ctx_r[LEVELS-2:0], i_ctx};
  end

  // Adder levels: level l holds NUM_CHANNELS >> (l + 1) sums per tree, each one bit
  // wider than its operands until TREE_W is reached
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int NODES = NUM_CHANNELS >> (l + 1);
    localparam int IN_W = (CONTRIB_W + l < TREE_W) ? CONTRIB_W + l : TREE_W;
    localparam int OUT_W = (IN_W + 1 < TREE_W) ? IN_W + 1 : TREE_W;

    logic signed [IN_W-1:0] operand[NUM_DEPTHS][NUM_TREES][2*NODES];
    logic signed [IN_W:0] sum_full[NUM_DEPTHS][NUM_TREES][NODES];
    logic signed [OUT_W-1:0] sum_r[NUM_DEPTHS][NUM_TREES][NODES];

    if (l == 0) begin : g_leaves
      always_comb begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < 2 * NODES; i++) begin
              operand[d][t][i] = leaf[d][t][i];
            end
          end
        end
      end
    end else begin : g_nodes
      always_comb begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < 2 * NODES; i++) begin
              operand[d][t][i] = g_level[l-1].sum_r[d][t][i];
            end
          end
        end
      end
    end

    always_comb begin
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        for (int t = 0; t < NUM_TREES; t++) begin
          for (int i = 0; i < NODES; i++) begin
            sum_full[d][t][i] = (IN_W + 1)'(operand[d][t][2*i]) + (IN_W + 1)'(operand[d][t][2*i+1]);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int d = 0; d < NUM_DEPTHS; d++) begin
        for (int t = 0; t < NUM_TREES; t++) begin
          for (int i = 0; i < NODES; i++) begin
            sum_r[d][t][i] <= sum_full[d][t][i][OUT_W-1:0];
          end
        end
      end
    end

    // Where a level stops growing, its sums must still be exact
`ifndef SYNTHESIS
    if (OUT_W == IN_W) begin : g_fit_check
      logic level_valid;
      if (l == 0) begin : g_first
        assign level_valid = i_valid;
      end else begin : g_later
        assign level_valid = valid_r[l-1];
      end

      for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_depth
        for (genvar t = 0; t < NUM_TREES; t++) begin : g_tree
          for (genvar i = 0; i < NODES; i++) begin : g_node
            a_node_fits :
            assert property (@(posedge i_clk) disable iff (!i_rst_n)
                level_valid |-> sum_full[d][t][i][IN_W] == sum_full[d][t][i][IN_W-1])
            else $error("cbf_sum_net: level %0d sum needs more than %0d bits", l, TREE_W);
          end
        end
      end
    end
`endif
  end

  // Outputs
  assign o_valid = valid_r[LEVELS-1];
  assign o_ctx   = ctx_r[LEVELS-1];

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int t = 0; t < NUM_TREES; t++) begin
        o_sum[d][t] = tree_t'(g_level[LEVELS-1].sum_r[d][t][0]);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  function automatic int count_sel(input col_sel_e [NUM_CHANNELS-1:0] sel, input col_sel_e tag);
    int n = 0;
    for (int e = 0; e < NUM_CHANNELS; e++) begin
      if (sel[e] == tag) n++;
    end
    return n;
  endfunction

  initial begin
    assert (NUM_CHANNELS == (1 << LEVELS))
    else $fatal(1, "cbf_sum_net: NUM_CHANNELS must be a power of two");
    assert (LEVELS >= 2)
    else $fatal(1, "cbf_sum_net: at least two levels are needed");
  end

  a_low_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
      i_sel, COL_LOW
  ) <= APERTURE)
  else $error("cbf_sum_net: more than %0d slices tagged COL_LOW", APERTURE);

  a_high_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
      i_sel, COL_HIGH
  ) <= APERTURE)
  else $error("cbf_sum_net: more than %0d slices tagged COL_HIGH", APERTURE);

  a_sel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
      i_sel, COL_IDLE
  ) + count_sel(
      i_sel, COL_LOW
  ) + count_sel(
      i_sel, COL_HIGH
  ) == NUM_CHANNELS)
  else $error("cbf_sum_net: reserved column tag");
`endif

endmodule
