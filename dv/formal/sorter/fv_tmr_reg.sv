// =============================================================================
// fv_tmr_reg.sv : single-copy model of the triplicated register
// =============================================================================

// Proof model only, read instead of the triplicated register. Without an
// upset the three copies hold one value, since they share reset and next
// value, so the order proof keeps a single copy to stay within its time.
module oq_tmr_reg #(
    parameter int               WIDTH        = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE  = '0,
    parameter bit               SELF_CORRECT = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_value,
    output logic             o_mismatch
);

  logic [WIDTH-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= RESET_VALUE;
    end else if (i_load || !SELF_CORRECT) begin
      copy_r <= i_load ? i_d : copy_r;
    end
  end

  assign o_value        = copy_r;
  assign o_mismatch = 1'b0;

endmodule
