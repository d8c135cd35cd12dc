// =============================================================================
// oq_seu_sum.sv : two-stage pipelined sum of column increments
// =============================================================================

module oq_seu_sum #(
    parameter  int N     = 16,
    parameter  int WIDTH = 1,
    localparam int SUM_W = $clog2(N * ((1 << WIDTH) - 1) + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [    N-1:0][WIDTH-1:0] i_values,
    output logic [SUM_W-1:0]            o_sum
);

  localparam int WAYS = 16;
  localparam int GROUPS = (N + WAYS - 1) / WAYS;
  localparam int GROUP_W = $clog2(WAYS * ((1 << WIDTH) - 1) + 1);

  logic [GROUPS*WAYS-1:0][  WIDTH-1:0] padded;
  logic [     GROUPS-1:0][GROUP_W-1:0] group_sum_r;
  logic [      SUM_W-1:0]              sum_r;

  assign padded = (GROUPS * WAYS * WIDTH)'(i_values);

  function automatic logic [GROUP_W-1:0] sum_group(logic [WAYS-1:0][WIDTH-1:0] values);
    logic [GROUP_W-1:0] sum;
    sum = '0;
    for (int way = 0; way < WAYS; way++) begin
      sum = sum + GROUP_W'(values[way]);
    end
    return sum;
  endfunction

  function automatic logic [SUM_W-1:0] sum_groups(logic [GROUPS-1:0][GROUP_W-1:0] sums);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      sum = sum + SUM_W'(sums[group]);
    end
    return sum;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_sum_r <= '0;
      sum_r       <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_sum_r[group] <= sum_group(padded[group*WAYS+:WAYS]);
      end
      sum_r <= sum_groups(group_sum_r);
    end
  end

  assign o_sum = sum_r;

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  function automatic longint reference_sum(logic [N-1:0][WIDTH-1:0] values);
    longint sum;
    sum = 0;
    for (int column = 0; column < N; column++) begin
      sum += longint'(values[column]);
    end
    return sum;
  endfunction

  initial begin
    assert (GROUPS <= WAYS)
    else $fatal(1, "oq_seu_sum: %0d inputs need a third stage", N);
  end

  // The inputs sampled at the edge that ends a reset are dropped with it,
  // and a reset of one cycle is over before the check of that edge starts,
  // so the check starts only from an edge that samples the reset high
  a_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_rst_n |-> ##2 longint'(o_sum) == reference_sum($past(i_values, 2)))
  else $error("oq_seu_sum: sum %0d differs from the input", o_sum);
`endif

endmodule
