// =============================================================================
// oq_assert_start.sv : first-edge guard of the assertion sections
// =============================================================================

// Verification only, so synthesis never reads it. Checks are held off at the
// first edge, because the sampled state there comes from before any reset,
// which reaches most blocks through a register. Bit N of the output is low
// until N + 1 edges have passed, so that $past(x, N + 1) never reads the
// history before the first edge. Read the output through $sampled inside
// disable iff, which otherwise sees the value after the edge.
`ifndef SYNTHESIS
module oq_assert_start #(
  parameter int EDGES = 1
) (
  input  logic             i_clk,
  output logic [EDGES-1:0] o_past_valid
);

  logic [EDGES-1:0] past_valid_r;

  // The one register of the design that relies on its initial value. It has
  // no reset, because the reset is what the first edge cannot trust. It is
  // written from always rather than always_ff, which Verilator refuses beside
  // an initial assignment.
  initial past_valid_r = '0;

  always @(posedge i_clk) past_valid_r <= EDGES'({past_valid_r, 1'b1});

  assign o_past_valid = past_valid_r;

endmodule
`endif
