// =============================================================================
// oq_seu_counter.sv : saturating 32-bit statistics counter
// =============================================================================

module oq_seu_counter
  import oq_seu_pkg::*;
#(
    parameter int INC_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic      [INC_W-1:0] i_inc,
    output oq_count_t             o_count
);

  oq_count_t count_r;
  oq_count_t stepped;

  // A one-bit increment only selects the next count, so that it stays off
  // the carry chain
  assign stepped = add_saturate(count_r, (INC_W == 1) ? COUNT_W'(1) : COUNT_W'(i_inc));

  // A clear keeps the increment of its own cycle. The clear selects after the
  // adder, because it comes late and fans out to every counter of the bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= COUNT_W'(i_inc);
    end else if (i_inc != '0) begin
      count_r <= stepped;
    end
  end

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
    assert (INC_W < COUNT_W)
    else $fatal(1, "oq_seu_counter: increment of %0d bits is too wide", INC_W);
  end

  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !i_clear |=> count_r >= $past(count_r))
  else $error("oq_seu_counter: counter went down without a clear");

  a_saturated :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    !i_clear && (count_r == '1) |=> count_r == '1)
  else $error("oq_seu_counter: counter left saturation");
`endif

endmodule
