// =============================================================================
// oq_xing_fifo.sv : crossing-record FIFO with corrected entries
// =============================================================================

module oq_xing_fifo
  import oq_pkg::*;
#(
    parameter int DEPTH = XING_FIFO_DEPTH
) (
    // Write side
    input  logic     i_wr_clk,
    input  logic     i_wr_rst_n,
    input  logic     i_wr_valid,
    input  oq_xing_t i_wr_data,
    output logic     o_wr_ready,
    output logic     o_wr_open,
    output logic     o_wr_restart,
    output logic     o_wr_mismatch,

    // Read side
    input  logic     i_rd_clk,
    input  logic     i_rd_rst_n,
    output logic     o_rd_valid,
    output oq_xing_t o_rd_data,
    input  logic     i_rd_ready,
    output logic     o_rd_open,
    output logic     o_rd_mismatch
);

  // Entries carry an extended Hamming code rather than three copies. Its seven
  // check bits cover the whole record, crossing and label included, where
  // three copies of the four flags alone would take eight, and the decoder adds
  // only a few XOR levels ahead of the register that takes the record.
  localparam int CODE_W = secded_code_w(XING_W);

  logic [CODE_W-1:0] wr_code;
  logic [CODE_W-1:0] rd_code;
  logic [XING_W-1:0] rd_record;
  logic              rd_single;
  logic              rd_double;
  logic              rd_pointer_mismatch;
  logic              code_error_r;

  // ---------------------------------------------------------------------------
  // Encode
  // ---------------------------------------------------------------------------

  oq_secded_enc #(
      .DATA_W(XING_W)
  ) u_encode (
      .i_data(i_wr_data),
      .o_code(wr_code)
  );

  // ---------------------------------------------------------------------------
  // Crossing
  // ---------------------------------------------------------------------------

  oq_cdc_fifo #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_wr_clk     (i_wr_clk),
      .i_wr_rst_n   (i_wr_rst_n),
      .i_wr_valid   (i_wr_valid),
      .i_wr_data    (wr_code),
      .o_wr_ready   (o_wr_ready),
      .o_wr_open    (o_wr_open),
      .o_wr_restart (o_wr_restart),
      .o_wr_mismatch(o_wr_mismatch),
      .i_rd_clk     (i_rd_clk),
      .i_rd_rst_n   (i_rd_rst_n),
      .o_rd_valid   (o_rd_valid),
      .o_rd_data    (rd_code),
      .i_rd_ready   (i_rd_ready),
      .o_rd_open    (o_rd_open),
      .o_rd_mismatch(rd_pointer_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Decode and count
  // ---------------------------------------------------------------------------

  oq_secded_dec #(
      .DATA_W(XING_W)
  ) u_decode (
      .i_code  (rd_code),
      .o_data  (rd_record),
      .o_single(rd_single),
      .o_double(rd_double)
  );

  assign o_rd_data = oq_xing_t'(rd_record);

  // An entry is counted once, when it is read, however long it is offered
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      code_error_r <= 1'b0;
    end else begin
      code_error_r <= o_rd_valid && i_rd_ready && (rd_single || rd_double);
    end
  end

  assign o_rd_mismatch = rd_pointer_mismatch || code_error_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  property p_record_known;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_valid |-> !$isunknown(o_rd_data);
  endproperty
  a_record_known :
  assert property (p_record_known)
  else $error("oq_xing_fifo: unknown record offered");
`endif
  // verilog_format: on

endmodule
