// =============================================================================
// oq_macro_model.sv : behavioral single-port SRAM macro
// =============================================================================

// Read data appears one clock after a read and is undefined after a write or
// an idle cycle, so that a reader that samples it at the wrong time sees x.
module oq_macro_model #(
  parameter  int WIDTH  = 39,
  parameter  int DEPTH  = 2048,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      o_rdata <= mem[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_known_controls :
  assert property (@(posedge i_clk) !$isunknown(i_ce) && (!i_ce || !$isunknown({i_we, i_addr})))
  else $error("oq_macro_model: unknown enable, write enable or address");
`endif

endmodule
