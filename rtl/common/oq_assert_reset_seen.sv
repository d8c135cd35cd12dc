// =============================================================================
// oq_assert_reset_seen.sv : reset-seen guard of assertion sections
// =============================================================================

// Verification only, so synthesis never reads it. A side whose reset comes
// from a synchronizer without a reset of its own holds unknown state in the
// first cycles of the power-up reset, so its checks start only after an edge
// that has sampled that reset low. The output is low at the first edge as
// well, so it stands in for the first-edge guard. Read it through $sampled
// inside disable iff.
`ifndef SYNTHESIS
module oq_assert_reset_seen (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_seen
);

  logic past_valid;
  logic seen_r;

  oq_assert_start u_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!past_valid) begin
      seen_r <= 1'b0;
    end else if (!i_rst_n) begin
      seen_r <= 1'b1;
    end
  end

  assign o_seen = past_valid && seen_r;

endmodule
`endif
