// =============================================================================
// oq_tmr_reset_sync.sv : voted synchronizer of a far reset
// =============================================================================

// The three chains sample the same asynchronous level, so at an edge of it
// they can resolve one cycle apart. Such a disagreement is followed by a
// change of the voted output and is not reported. A disagreement that leaves
// the voted output as it was is an upset. The chains and the filter have no
// reset, because they carry the reset, and they settle within four cycles.
module oq_tmr_reset_sync #(
  parameter int STAGES = 2
) (
  input  logic i_clk,
  input  logic i_d,
  output logic o_value,
  output logic o_mismatch
);

  // ---------------------------------------------------------------------------
  // Chains and vote
  // ---------------------------------------------------------------------------

  logic sync0;
  logic sync1;
  logic sync2;
  logic voted;
  logic disagree;

  oq_sync #(
    .WIDTH      (1),
    .STAGES     (STAGES),
    .RESET_VALUE(1'b0)
  ) u_sync0 (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    (i_d),
    .o_value (sync0)
  );

  oq_sync #(
    .WIDTH      (1),
    .STAGES     (STAGES),
    .RESET_VALUE(1'b0)
  ) u_sync1 (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    (i_d),
    .o_value (sync1)
  );

  oq_sync #(
    .WIDTH      (1),
    .STAGES     (STAGES),
    .RESET_VALUE(1'b0)
  ) u_sync2 (
    .i_clk  (i_clk),
    .i_rst_n(1'b1),
    .i_d    (i_d),
    .o_value (sync2)
  );

  oq_voter #(
    .WIDTH(1)
  ) u_voter (
    .i_a       (sync0),
    .i_b       (sync1),
    .i_c       (sync2),
    .o_voted   (voted),
    .o_mismatch(disagree)
  );

  assign o_value = voted;

  // ---------------------------------------------------------------------------
  // Upset filter
  // ---------------------------------------------------------------------------

  logic disagree_r;
  logic voted_r;
  logic voted_before_r;

  always_ff @(posedge i_clk) begin
    disagree_r     <= disagree;
    voted_r        <= voted;
    voted_before_r <= voted_r;
  end

  assign o_mismatch = disagree_r && (voted == voted_before_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [STAGES+1:0] past_valid;

  oq_assert_start #(
    .EDGES(STAGES + 2)
  ) u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  // Holds unless an upset lands in the cycle after another
  a_one_cycle_apart :
  assert property (@(posedge i_clk) disable iff (!$sampled(&past_valid))
    disagree |=> !disagree)
  else $error("oq_tmr_reset_sync: chains disagree for two cycles");
`endif

endmodule
