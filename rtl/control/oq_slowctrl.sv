// =============================================================================
// oq_slowctrl.sv : I2C target and global register file
// =============================================================================

module oq_slowctrl
  import oq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_scl,
    input  logic                      i_sda,
    output logic                      o_sda_low,
    input  logic        [        3:0] i_chip_id,
    output logic        [        7:0] o_lock_count,
    output logic        [        7:0] o_unlock_count,
    output logic        [LABEL_W-1:0] o_bcr_value,
    output oq_per_cfg_t               o_per_cfg,
    input  logic                      i_locked,
    input  logic                      i_per_ready,
    input  logic        [       31:0] i_corrected_count,
    input  logic        [       31:0] i_dropped_count,
    output logic                      o_upset
);

  logic         wr_en;
  logic         rd_en;
  oq_reg_addr_t addr;
  oq_reg_data_t wdata;
  oq_reg_data_t rdata;
  logic         target_mismatch;
  logic         regfile_mismatch;

  oq_i2c_target u_target (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scl     (i_scl),
      .i_sda     (i_sda),
      .o_sda_low (o_sda_low),
      .i_chip_id (i_chip_id),
      .o_wr_en   (wr_en),
      .o_rd_en   (rd_en),
      .o_addr    (addr),
      .o_wdata   (wdata),
      .i_rdata   (rdata),
      .o_mismatch(target_mismatch)
  );

  oq_regfile u_regfile (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_en          (wr_en),
      .i_rd_en          (rd_en),
      .i_addr           (addr),
      .i_wdata          (wdata),
      .o_rdata          (rdata),
      .i_chip_id        (i_chip_id),
      .i_locked         (i_locked),
      .i_per_ready      (i_per_ready),
      .i_corrected_count(i_corrected_count),
      .i_dropped_count  (i_dropped_count),
      .o_lock_count     (o_lock_count),
      .o_unlock_count   (o_unlock_count),
      .o_bcr_value      (o_bcr_value),
      .o_per_cfg        (o_per_cfg),
      .o_mismatch       (regfile_mismatch)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= target_mismatch || regfile_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_released_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_sda_low;
  endproperty
  a_released_in_reset :
  assert property (p_released_in_reset)
  else $error("oq_slowctrl: SDA pulled low after a reset edge");
`endif

endmodule
