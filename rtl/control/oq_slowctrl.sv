// =============================================================================
// oq_slowctrl.sv : I2C target, registers, matrix window and test pulses
// =============================================================================

module oq_slowctrl
  import oq_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_scl,
    input  logic                                                i_sda,
    output logic                                                o_sda_low,
    input  logic         [              3:0]                    i_chip_id,
    output logic         [              7:0]                    o_lock_count,
    output logic         [              7:0]                    o_unlock_count,
    output logic         [      LABEL_W-1:0]                    o_bcr_value,
    output oq_per_cfg_t                                         o_per_cfg,
    input  logic                                                i_locked,
    input  logic                                                i_per_ready,
    input  logic                                                i_cal,
    output logic                                                o_test_pulse,
    output logic         [    N_SP_COLS-1:0]                    o_cfg_we,
    output logic         [    STATION_W-1:0]                    o_cfg_station,
    output logic         [STATION_CFG_W-1:0]                    o_cfg_data,
    input  logic         [    N_SP_COLS-1:0][STATION_CFG_W-1:0] i_cfg_rdata,
    output logic                                                o_cnt_req,
    output logic                                                o_cnt_write,
    output logic         [   CNT_ADDR_W-1:0]                    o_cnt_addr,
    output oq_reg_data_t                                        o_cnt_wdata,
    input  logic                                                i_cnt_ack,
    input  oq_reg_data_t                                        i_cnt_rdata,
    output logic                                                o_upset
);

  localparam int CNT_LATENCY_MAX = 8;

  // CORRECTED_LO to DROPPED_HI alias the counters from FAST_CORRECTED on
  localparam oq_reg_addr_t ALIAS_TARGET = 16'h3002;

  // ---------------------------------------------------------------------------
  // I2C target
  // ---------------------------------------------------------------------------

  logic         wr_en;
  logic         rd_en;
  oq_reg_addr_t addr;
  oq_reg_data_t wdata;
  logic         rd_valid;
  oq_reg_data_t rdata;
  logic         target_mismatch;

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
      .i_rd_valid(rd_valid),
      .i_rdata   (rdata),
      .o_mismatch(target_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic         in_window;
  logic         in_alias;
  logic         in_counters;
  logic         in_registers;
  oq_reg_addr_t counter_addr;

  assign in_window    = (addr == REG_MATRIX_MASK) || (addr == REG_MATRIX_TP_ENABLE);
  assign in_alias     = (addr >= REG_CORRECTED_LO) && (addr <= REG_DROPPED_HI);
  assign in_counters  = in_alias || ((addr >= REG_COUNTER_BASE) && (addr <= REG_COUNTER_LAST));
  assign in_registers = !in_window && !in_counters;
  assign counter_addr = in_alias ? ALIAS_TARGET + (addr - REG_CORRECTED_LO) : addr;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------

  oq_reg_data_t                        regfile_rdata;
  logic         [   PULSE_COUNT_W-1:0] pulse_delay;
  logic         [   PULSE_COUNT_W-1:0] pulse_count;
  logic         [   PULSE_WIDTH_W-1:0] pulse_width;
  logic         [   PULSE_COUNT_W-1:0] pulse_period;
  logic                                pulse_start;
  logic                                pulse_stop;
  logic                                pulse_busy;
  logic         [ MATRIX_COLUMN_W-1:0] matrix_column;
  logic         [MATRIX_STATION_W-1:0] matrix_station;
  logic                                regfile_mismatch;

  oq_regfile u_regfile (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_en         (wr_en && in_registers),
      .i_rd_en         (rd_en && in_registers),
      .i_addr          (addr),
      .i_wdata         (wdata),
      .o_rdata         (regfile_rdata),
      .i_chip_id       (i_chip_id),
      .i_locked        (i_locked),
      .i_per_ready     (i_per_ready),
      .o_lock_count    (o_lock_count),
      .o_unlock_count  (o_unlock_count),
      .o_bcr_value     (o_bcr_value),
      .o_per_cfg       (o_per_cfg),
      .o_pulse_delay   (pulse_delay),
      .o_pulse_count   (pulse_count),
      .o_pulse_width   (pulse_width),
      .o_pulse_period  (pulse_period),
      .o_pulse_start   (pulse_start),
      .o_pulse_stop    (pulse_stop),
      .i_pulse_busy    (pulse_busy),
      .o_matrix_column (matrix_column),
      .o_matrix_station(matrix_station),
      .o_mismatch      (regfile_mismatch)
  );

  // Register reads answer in the next cycle
  logic         regfile_valid_r;
  oq_reg_data_t regfile_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regfile_valid_r <= 1'b0;
      regfile_rdata_r <= '0;
    end else begin
      regfile_valid_r <= rd_en && in_registers;
      regfile_rdata_r <= regfile_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix configuration window
  // ---------------------------------------------------------------------------

  logic         window_valid;
  oq_reg_data_t window_rdata;
  logic         window_mismatch;

  oq_cfg_master u_cfg_master (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_column     (matrix_column),
      .i_station    (matrix_station),
      .i_wr_en      (wr_en && in_window),
      .i_rd_en      (rd_en && in_window),
      .i_tp_word    (addr == REG_MATRIX_TP_ENABLE),
      .i_wdata      (wdata),
      .o_rd_valid   (window_valid),
      .o_rdata      (window_rdata),
      .o_cfg_we     (o_cfg_we),
      .o_cfg_station(o_cfg_station),
      .o_cfg_data   (o_cfg_data),
      .i_cfg_rdata  (i_cfg_rdata),
      .o_mismatch   (window_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Test-pulse sequencer
  // ---------------------------------------------------------------------------

  logic pulse_mismatch;

  oq_pulse_seq u_pulse_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cal       (i_cal),
      .i_start     (pulse_start),
      .i_stop      (pulse_stop),
      .i_delay     (pulse_delay),
      .i_count     (pulse_count),
      .i_width     (pulse_width),
      .i_period    (pulse_period),
      .o_test_pulse(o_test_pulse),
      .o_busy      (pulse_busy),
      .o_mismatch  (pulse_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Counter bank requests
  // ---------------------------------------------------------------------------

  logic cnt_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_req   <= 1'b0;
      o_cnt_write <= 1'b0;
      o_cnt_addr  <= '0;
      o_cnt_wdata <= '0;
      cnt_read_r  <= 1'b0;
    end else begin
      o_cnt_req <= (wr_en || rd_en) && in_counters;
      if ((wr_en || rd_en) && in_counters) begin
        o_cnt_write <= wr_en;
        o_cnt_addr  <= CNT_ADDR_W'(counter_addr - REG_COUNTER_BASE);
        o_cnt_wdata <= wdata;
      end
      if (rd_en && in_counters) begin
        cnt_read_r <= 1'b1;
      end else if (i_cnt_ack) begin
        cnt_read_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read answers
  // ---------------------------------------------------------------------------

  logic counter_valid;

  assign counter_valid = i_cnt_ack && cnt_read_r;
  assign rd_valid      = regfile_valid_r || window_valid || counter_valid;

  always_comb begin
    rdata = '0;
    if (regfile_valid_r) begin
      rdata = regfile_rdata_r;
    end else if (window_valid) begin
      rdata = window_rdata;
    end else if (counter_valid) begin
      rdata = i_cnt_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= target_mismatch || regfile_mismatch || window_mismatch || pulse_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  property p_released_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_sda_low;
  endproperty
  a_released_in_reset :
  assert property (p_released_in_reset)
  else $error("oq_slowctrl: SDA pulled low after a reset edge");

  // Counter bank handshake: one acknowledge per request, within its latency,
  // and no request while one is open
  logic cnt_open_r;
  int   cnt_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_open_r <= 1'b0;
      cnt_age_r  <= 0;
    end else if (o_cnt_req) begin
      cnt_open_r <= 1'b1;
      cnt_age_r  <= 1;
    end else if (i_cnt_ack) begin
      cnt_open_r <= 1'b0;
      cnt_age_r  <= 0;
    end else if (cnt_open_r) begin
      cnt_age_r <= cnt_age_r + 1;
    end
  end

  a_cnt_one_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) o_cnt_req |-> !cnt_open_r)
  else $error("oq_slowctrl: counter request before the previous acknowledge");

  a_cnt_ack_requested :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_cnt_ack |-> cnt_open_r)
  else $error("oq_slowctrl: counter acknowledge without a request");

  a_cnt_ack_in_time :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    cnt_open_r && !i_cnt_ack |-> cnt_age_r < CNT_LATENCY_MAX)
  else $error("oq_slowctrl: no counter acknowledge within %0d cycles", CNT_LATENCY_MAX);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) $onehot0(
      {regfile_valid_r, window_valid, counter_valid}
  ))
  else $error("oq_slowctrl: two read answers in one cycle");
`endif

endmodule
