// =============================================================================
// oq_tmr_src.sv : triplicated register feeding a clock crossing
// =============================================================================

// Every copy loads i_d each cycle. The user computes i_d from o_value, so an upset
// in one copy lasts one cycle. The copies leave the module unvoted, each to its
// own synchronizer, and are voted again on the far side.
module oq_tmr_src #(
  parameter int               WIDTH       = 1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_copy0,
  output logic [WIDTH-1:0] o_copy1,
  output logic [WIDTH-1:0] o_copy2,
  output logic [WIDTH-1:0] o_value,
  output logic             o_mismatch
);

  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy0_r;
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy1_r;
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r <= RESET_VALUE;
      copy1_r <= RESET_VALUE;
      copy2_r <= RESET_VALUE;
    end else begin
      copy0_r <= i_d;
      copy1_r <= i_d;
      copy2_r <= i_d;
    end
  end

  oq_voter #(
    .WIDTH(WIDTH)
  ) u_voter (
    .i_a       (copy0_r),
    .i_b       (copy1_r),
    .i_c       (copy2_r),
    .o_voted   (o_value),
    .o_mismatch(o_mismatch)
  );

  assign o_copy0 = copy0_r;
  assign o_copy1 = copy1_r;
  assign o_copy2 = copy2_r;

endmodule
