// =============================================================================
// oq_bx_reset.sv : registered bx reset
// =============================================================================

// The port reset is taken into a register before it fans out, so that no
// path from the port ends in the periphery and the reset tree starts from a
// flop. The register is voted because a single upset would otherwise reset
// the whole bx domain for one cycle.
module oq_bx_reset (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n,
  output logic o_upset
);

  oq_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0),
    .SELF_CORRECT(1'b1)
  ) u_reset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (1'b1),
    .o_value   (o_rst_n),
    .o_mismatch(o_upset)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_cycle_late :
  assert property (@(posedge i_clk) 1'b1 |=> (o_rst_n == $past(i_rst_n)))
  else $error("oq_bx_reset: reset not passed on one cycle late");
`endif

endmodule
