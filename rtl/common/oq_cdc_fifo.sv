// =============================================================================
// oq_cdc_fifo.sv : dual-clock Gray FIFO with reset handshake
// =============================================================================

module oq_cdc_fifo #(
  parameter int WIDTH                = 8,
  parameter int DEPTH                = 16,
  parameter bit DRAIN_AT_WRITE_RESET = 1'b0
) (
  // Write side
  input  logic             i_wr_clk,
  input  logic             i_wr_rst_n,
  input  logic             i_wr_valid,
  input  logic [WIDTH-1:0] i_wr_data,
  output logic             o_wr_ready,
  output logic             o_wr_open,
  output logic             o_wr_restart,
  output logic             o_wr_mismatch,

  // Read side
  input  logic             i_rd_clk,
  input  logic             i_rd_rst_n,
  output logic             o_rd_valid,
  output logic [WIDTH-1:0] o_rd_data,
  input  logic             i_rd_ready,
  output logic             o_rd_open,
  output logic             o_rd_mismatch
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int PTR_W  = ADDR_W + 1;

  logic [PTR_W-1:0]  wr_flushed;

  // The plain FIFO does not look back at flushed entries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] wr_flush_addr;
  logic [WIDTH-1:0]  wr_peek_data;
  /* verilator lint_on UNUSEDSIGNAL */

  oq_cdc_fifo_core #(
    .WIDTH               (WIDTH),
    .DEPTH               (DEPTH),
    .DRAIN_AT_WRITE_RESET(DRAIN_AT_WRITE_RESET)
  ) u_core (
    .i_wr_clk       (i_wr_clk),
    .i_wr_rst_n     (i_wr_rst_n),
    .i_wr_valid     (i_wr_valid),
    .i_wr_data      (i_wr_data),
    .o_wr_ready     (o_wr_ready),
    .o_wr_open      (o_wr_open),
    .o_wr_restart   (o_wr_restart),
    .o_wr_flushed   (wr_flushed),
    .o_wr_flush_addr(wr_flush_addr),
    .i_wr_peek_addr ('0),
    .o_wr_peek_data (wr_peek_data),
    .o_wr_mismatch  (o_wr_mismatch),
    .i_rd_clk       (i_rd_clk),
    .i_rd_rst_n     (i_rd_rst_n),
    .o_rd_valid     (o_rd_valid),
    .o_rd_data      (o_rd_data),
    .i_rd_ready     (i_rd_ready),
    .o_rd_open      (o_rd_open),
    .o_rd_mismatch  (o_rd_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // The write side's checks wait for an edge that samples its reset low
  logic wr_reset_seen;

  oq_assert_reset_seen u_wr_reset_seen (
    .i_clk  (i_wr_clk),
    .i_rst_n(i_wr_rst_n),
    .o_seen (wr_reset_seen)
  );

  property p_flushed_only_at_restart;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen))
    o_wr_open |-> (wr_flushed <= PTR_W'(DEPTH));
  endproperty
  a_flushed_only_at_restart :
  assert property (p_flushed_only_at_restart)
  else $error("oq_cdc_fifo: flush count %0d beyond depth", wr_flushed);
`endif
  // verilog_format: on

endmodule
