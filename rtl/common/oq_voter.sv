// =============================================================================
// oq_voter.sv : bitwise two-of-three voter
// =============================================================================

module oq_voter #(
  parameter int WIDTH = 1
) (
  input  logic [WIDTH-1:0] i_a,
  input  logic [WIDTH-1:0] i_b,
  input  logic [WIDTH-1:0] i_c,
  output logic [WIDTH-1:0] o_voted,
  output logic             o_mismatch
);

  assign o_voted    = (i_a & i_b) | (i_a & i_c) | (i_b & i_c);
  assign o_mismatch = (i_a != i_b) || (i_a != i_c);

endmodule
