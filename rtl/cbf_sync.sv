// Multi-flop synchronizer for a level or a Gray-coded bus

module cbf_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[STAGES];

`ifdef CBF_SYNC_JITTER
  // Simulation only: when the input changed less than 1 ns before the edge, each bit
  // of that change may still be taken at its old value, as a metastable flop can
  // resolve to it, so tests see both arrival cycles of every change.
  logic    [WIDTH-1:0] last_seen;
  logic    [WIDTH-1:0] before_change;
  realtime             change_time;

  initial begin
    last_seen     = i_data;
    before_change = i_data;
    change_time   = 0.0;
  end

  always @(i_data) begin
    before_change = last_seen;
    last_seen     = i_data;
    change_time   = $realtime;
  end

  function automatic logic [WIDTH-1:0] sample_input();
    logic [WIDTH-1:0] coin;
    logic [WIDTH-1:0] hold;
    for (int b = 0; b < WIDTH; b++) coin[b] = 1'($urandom_range(1));
    hold = ($realtime - change_time < 1.0ns) ? coin & (i_data ^ before_change) : '0;
    return (i_data & ~hold) | (before_change & hold);
  endfunction

`else
  function automatic logic [WIDTH-1:0] sample_input();
    return i_data;
  endfunction
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < STAGES; i++) stage_r[i] <= RESET_VALUE;
    end else begin
      stage_r[0] <= sample_input();
      for (int i = 1; i < STAGES; i++) stage_r[i] <= stage_r[i-1];
    end
  end

  assign o_data = stage_r[STAGES-1];

  // Parameter checks
  if (STAGES < 2) begin : g_bad_stages
    $error("cbf_sync needs at least two stages");
  end

endmodule
