// =============================================================================
// oq_sync.sv : multi-flop synchronizer wrapper
// =============================================================================

// Each bit is synchronized on its own, so a multi-bit input must be Gray coded
// or otherwise change one bit at a time.
module oq_sync #(
  parameter int               WIDTH       = 1,
  parameter int               STAGES      = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_value
);

  (* keep = "true", async_reg = "true" *) logic [WIDTH-1:0] stage_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_r[i] <= RESET_VALUE;
      end
    end else begin
      stage_r[0] <= i_d;
      for (int i = 1; i < STAGES; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end
  end

  assign o_value = stage_r[STAGES-1];

endmodule
