// =============================================================================
// oq_bridge_ratio.sv : bridge with a bx clock drawn from the periphery clock
// =============================================================================

module oq_bridge_ratio (
    input  logic        i_per_clk,
    input  logic        i_bx_toggle,
    input  logic        i_bx_rst_n,
    input  logic        i_per_rst_n,
    input  logic [27:0] i_cfg,
    output logic        o_bx_per_ready,
    output logic        o_bx_upset,
    output logic [27:0] o_per_cfg,
    output logic        o_per_cfg_valid,
    output logic        o_per_upset
);

  // The bx clock changes level only when asked and after at least HALF
  // periphery cycles, so that its period is never shorter than eight of
  // them. The specified clocks give 9.6.
  localparam int HALF = 4;

  logic       bx_clk_r = 1'b0;
  logic [2:0] count_r = 3'd0;

  always_ff @(posedge i_per_clk) begin
    if (count_r == 3'(HALF - 1)) begin
      if (i_bx_toggle) begin
        bx_clk_r <= !bx_clk_r;
        count_r  <= 3'd0;
      end
    end else begin
      count_r <= count_r + 3'd1;
    end
  end

  oq_bridge u_bridge (
      .i_bx_clk       (bx_clk_r),
      .i_bx_rst_n     (i_bx_rst_n),
      .i_cfg          (i_cfg),
      .o_bx_per_ready (o_bx_per_ready),
      .o_bx_upset     (o_bx_upset),
      .i_per_clk      (i_per_clk),
      .i_per_rst_n    (i_per_rst_n),
      .o_per_cfg      (o_per_cfg),
      .o_per_cfg_valid(o_per_cfg_valid),
      .o_per_upset    (o_per_upset)
  );

endmodule
