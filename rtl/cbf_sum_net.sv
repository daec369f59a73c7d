// Summing network: per depth, two masked adder trees over the channel slices
//
// Each depth has one tree for the slices tagged COL_LOW and one for COL_HIGH. A
// slice's contribution enters a tree only when its tag matches, and the trees add
// pairs level by level with one registered add per stage. A level whose operands
// are wider than STAGE_ADD_W takes two stages: the low STAGE_ADD_W bits first, then
// the high bits with the registered carry. At most APERTURE slices reach a column,
// so every partial sum is exact in TREE_W bits. The tags come with one copy per
// depth, so that each tag flop masks the leaves of one depth only.

module cbf_sum_net
  import cbf_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  beat_ctx_t                                    i_ctx,
    input  contrib_t  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] i_contrib,
    input  col_sel_e  [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] i_sel,
    output logic                                         o_valid,
    output beat_ctx_t                                    o_ctx,
    output tree_t     [NUM_DEPTHS-1:0][             1:0] o_sum
);

  localparam int LEVELS = CHANNEL_W;
  localparam int NUM_TREES = 2;

  // Stage plan
  function automatic int level_in_w(input int level);
    return (CONTRIB_W + level < TREE_W) ? CONTRIB_W + level : TREE_W;
  endfunction

  function automatic int level_stages(input int level);
    return (level_in_w(level) > STAGE_ADD_W) ? 2 : 1;
  endfunction

  function automatic int level_start(input int level);
    int stage = 0;
    for (int k = 0; k < level; k++) begin
      stage += level_stages(k);
    end
    return stage;
  endfunction

  localparam int STAGES = level_start(LEVELS);

  if (STAGES != SUM_LATENCY) begin : g_latency_check
    $error("the tree takes %0d cycles, the package says %0d", STAGES, SUM_LATENCY);
  end

  // Masked leaves
  contrib_t [NUM_DEPTHS-1:0][NUM_TREES-1:0][NUM_CHANNELS-1:0] leaf;

  always_comb begin
    for (int d = 0; d < NUM_DEPTHS; d++) begin
      for (int e = 0; e < NUM_CHANNELS; e++) begin
        leaf[d][0][e] = (i_sel[d][e] == COL_LOW) ? i_contrib[d][e] : '0;
        leaf[d][1][e] = (i_sel[d][e] == COL_HIGH) ? i_contrib[d][e] : '0;
      end
    end
  end

  // Context and valid pipeline
  logic      [STAGES-1:0] valid_r;
  beat_ctx_t [STAGES-1:0] ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= {ctx_r[STAGES-2:0], i_ctx};
  end

  // Adder levels: level l holds NUM_CHANNELS >> (l + 1) sums per tree, each one bit
  // wider than its operands until TREE_W is reached
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int NODES = NUM_CHANNELS >> (l + 1);
    localparam int IN_W = level_in_w(l);
    localparam int OUT_W = (IN_W + 1 < TREE_W) ? IN_W + 1 : TREE_W;
    localparam int FIRST_STAGE = level_start(l);
    localparam int LAST_STAGE = FIRST_STAGE + level_stages(l) - 1;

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

    if (level_stages(l) == 1) begin : g_single
      always_comb begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < NODES; i++) begin
              sum_full[d][t][i] = (IN_W + 1)'(operand[d][t][2*i]) + (IN_W + 1)'(operand[d][t][2*i+1]);
            end
          end
        end
      end
    end else begin : g_split
      localparam int HIGH_W = IN_W - STAGE_ADD_W;

      logic        [  STAGE_ADD_W:0] low_sum [NUM_DEPTHS][NUM_TREES][  NODES];
      logic        [STAGE_ADD_W-1:0] low_r   [NUM_DEPTHS][NUM_TREES][  NODES];
      logic                          carry_r [NUM_DEPTHS][NUM_TREES][  NODES];
      logic signed [     HIGH_W-1:0] high_r  [NUM_DEPTHS][NUM_TREES][2*NODES];
      logic        [       HIGH_W:0] high_sum[NUM_DEPTHS][NUM_TREES][  NODES];

      // Low half
      always_comb begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < NODES; i++) begin
              low_sum[d][t][i] = {1'b0, operand[d][t][2*i][STAGE_ADD_W-1:0]}
                  + {1'b0, operand[d][t][2*i+1][STAGE_ADD_W-1:0]};
            end
          end
        end
      end

      always_ff @(posedge i_clk) begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < NODES; i++) begin
              low_r[d][t][i]   <= low_sum[d][t][i][STAGE_ADD_W-1:0];
              carry_r[d][t][i] <= low_sum[d][t][i][STAGE_ADD_W];
            end
            for (int i = 0; i < 2 * NODES; i++) begin
              high_r[d][t][i] <= operand[d][t][i][IN_W-1:STAGE_ADD_W];
            end
          end
        end
      end

      // High half with the carry
      always_comb begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < NODES; i++) begin
              high_sum[d][t][i] = (HIGH_W + 1)'(high_r[d][t][2*i]) + (HIGH_W + 1)'(high_r[d][t][2*i+1])
                  + (HIGH_W + 1)'(carry_r[d][t][i]);
              sum_full[d][t][i] = {high_sum[d][t][i], low_r[d][t][i]};
            end
          end
        end
      end

      // The halves must give the sum of the operands a cycle earlier
`ifndef SYNTHESIS
      logic signed [IN_W:0] direct_r[NUM_DEPTHS][NUM_TREES][NODES];
      logic split_valid;

      always_ff @(posedge i_clk) begin
        for (int d = 0; d < NUM_DEPTHS; d++) begin
          for (int t = 0; t < NUM_TREES; t++) begin
            for (int i = 0; i < NODES; i++) begin
              direct_r[d][t][i] <= (IN_W + 1)'(operand[d][t][2*i]) + (IN_W + 1)'(operand[d][t][2*i+1]);
            end
          end
        end
      end

      assign split_valid = valid_r[FIRST_STAGE];

      for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_depth
        for (genvar t = 0; t < NUM_TREES; t++) begin : g_tree
          for (genvar i = 0; i < NODES; i++) begin : g_node
            a_split_sum :
            assert property (@(posedge i_clk) disable iff (!i_rst_n)
                split_valid |-> sum_full[d][t][i] == direct_r[d][t][i])
            else $error("cbf_sum_net: level %0d halves do not recombine to the sum", l);
          end
        end
      end
`endif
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
      if (LAST_STAGE == 0) begin : g_first
        assign level_valid = i_valid;
      end else begin : g_later
        assign level_valid = valid_r[LAST_STAGE-1];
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
  assign o_valid = valid_r[STAGES-1];
  assign o_ctx   = ctx_r[STAGES-1];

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
    assert (STAGES >= 2)
    else $fatal(1, "cbf_sum_net: at least two stages are needed");
  end

  for (genvar d = 0; d < NUM_DEPTHS; d++) begin : g_tag_check
    a_low_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
        i_sel[d], COL_LOW
    ) <= APERTURE)
    else $error("cbf_sum_net: more than %0d slices of depth %0d tagged COL_LOW", APERTURE, d);

    a_high_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
        i_sel[d], COL_HIGH
    ) <= APERTURE)
    else $error("cbf_sum_net: more than %0d slices of depth %0d tagged COL_HIGH", APERTURE, d);

    a_sel_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_sel(
        i_sel[d], COL_IDLE
    ) + count_sel(
        i_sel[d], COL_LOW
    ) + count_sel(
        i_sel[d], COL_HIGH
    ) == NUM_CHANNELS)
    else $error("cbf_sum_net: reserved column tag at depth %0d", d);
  end
`endif

endmodule
