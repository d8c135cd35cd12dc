// =============================================================================
// oq_seu_popcount.sv : two-stage pipelined bit count
// =============================================================================

module oq_seu_popcount #(
    parameter  int N       = 16,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_bits,
    output logic [COUNT_W-1:0] o_count
);

  localparam int WAYS = 16;
  localparam int GROUPS = (N + WAYS - 1) / WAYS;
  localparam int GROUP_W = $clog2(WAYS + 1);

  logic [GROUPS*WAYS-1:0]              padded;
  logic [     GROUPS-1:0][GROUP_W-1:0] group_count_r;
  logic [    COUNT_W-1:0]              count_r;

  assign padded = (GROUPS * WAYS)'(i_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_count_r <= '0;
      count_r       <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_count_r[g] <= GROUP_W'($countones(padded[g*WAYS+:WAYS]));
      end
      count_r <= sum_groups(group_count_r);
    end
  end

  function automatic logic [COUNT_W-1:0] sum_groups(logic [GROUPS-1:0][GROUP_W-1:0] counts);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      sum = sum + COUNT_W'(counts[g]);
    end
    return sum;
  endfunction

  assign o_count = count_r;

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

  initial begin
    assert (GROUPS <= WAYS)
    else $fatal(1, "oq_seu_popcount: %0d bits need a third stage", N);
  end

  a_count :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) ##2 o_count == COUNT_W'($countones(
      $past(i_bits, 2)
  )))
  else $error("oq_seu_popcount: count %0d differs from the input", o_count);
`endif

endmodule
