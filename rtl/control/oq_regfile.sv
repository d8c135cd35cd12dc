// =============================================================================
// oq_regfile.sv : triplicated global register file
// =============================================================================

module oq_regfile
  import oq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_wr_en,
    input  logic                                i_rd_en,
    input  oq_reg_addr_t                        i_addr,
    input  oq_reg_data_t                        i_wdata,
    output oq_reg_data_t                        o_rdata,
    input  logic         [                 3:0] i_chip_id,
    input  logic                                i_locked,
    input  logic                                i_per_ready,
    output logic         [                 7:0] o_lock_count,
    output logic         [                 7:0] o_unlock_count,
    output logic         [         LABEL_W-1:0] o_bcr_value,
    output oq_per_cfg_t                         o_per_cfg,
    output logic         [   PULSE_COUNT_W-1:0] o_pulse_delay,
    output logic         [   PULSE_COUNT_W-1:0] o_pulse_count,
    output logic         [   PULSE_WIDTH_W-1:0] o_pulse_width,
    output logic         [   PULSE_COUNT_W-1:0] o_pulse_period,
    output logic                                o_pulse_start,
    output logic                                o_pulse_stop,
    input  logic                                i_pulse_busy,
    output logic         [ MATRIX_COLUMN_W-1:0] o_matrix_column,
    output logic         [MATRIX_STATION_W-1:0] o_matrix_station,
    output logic                                o_mismatch
);

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------

  localparam int COUNT_W = 8;
  localparam int N_REGS = 15;

  typedef enum int {
    R_MODE            = 0,
    R_LANES           = 1,
    R_BCR_VALUE       = 2,
    R_AGE_LIMIT       = 3,
    R_LOCK_COUNT      = 4,
    R_UNLOCK_COUNT    = 5,
    R_TRIGGER_LATENCY = 6,
    R_TRIGGER_WINDOW  = 7,
    R_FORMAT          = 8,
    R_PULSE_DELAY     = 9,
    R_PULSE_COUNT     = 10,
    R_PULSE_WIDTH     = 11,
    R_PULSE_PERIOD    = 12,
    R_MATRIX_COLUMN   = 13,
    R_MATRIX_STATION  = 14
  } reg_index_e;

  localparam oq_reg_addr_t REG_ADDRESS[N_REGS] = '{
      REG_MODE,
      REG_LANES,
      REG_BCR_VALUE,
      REG_AGE_LIMIT,
      REG_LOCK_COUNT,
      REG_UNLOCK_COUNT,
      REG_TRIGGER_LATENCY,
      REG_TRIGGER_WINDOW,
      REG_FORMAT,
      REG_PULSE_DELAY,
      REG_PULSE_COUNT,
      REG_PULSE_WIDTH,
      REG_PULSE_PERIOD,
      REG_MATRIX_COLUMN,
      REG_MATRIX_STATION
  };

  localparam int REG_WIDTH[N_REGS] = '{
      1,
      LANES_W,
      LABEL_W,
      AGE_LIMIT_W,
      COUNT_W,
      COUNT_W,
      LATENCY_W,
      WINDOW_W,
      1,
      PULSE_COUNT_W,
      PULSE_COUNT_W,
      PULSE_WIDTH_W,
      PULSE_COUNT_W,
      MATRIX_COLUMN_W,
      MATRIX_STATION_W
  };

  localparam oq_reg_data_t REG_RESET[N_REGS] = '{
      '0,
      REG_DATA_W'(LANES_RESET),
      '0,
      REG_DATA_W'(AGE_LIMIT_RESET),
      REG_DATA_W'(LOCK_COUNT_RESET),
      REG_DATA_W'(UNLOCK_COUNT_RESET),
      REG_DATA_W'(LATENCY_RESET),
      REG_DATA_W'(WINDOW_RESET),
      '0,
      REG_DATA_W'(PULSE_DELAY_RESET),
      REG_DATA_W'(PULSE_COUNT_RESET),
      REG_DATA_W'(PULSE_WIDTH_RESET),
      REG_DATA_W'(PULSE_PERIOD_RESET),
      '0,
      '0
  };

  // ---------------------------------------------------------------------------
  // Triplicated registers
  // ---------------------------------------------------------------------------

  oq_reg_data_t              value    [N_REGS];
  logic         [N_REGS-1:0] mismatch;

  for (genvar r = 0; r < N_REGS; r++) begin : g_reg
    localparam int WIDTH = REG_WIDTH[r];

    logic [WIDTH-1:0] field_r;

    oq_tmr_reg #(
        .WIDTH       (WIDTH),
        .RESET_VALUE (REG_RESET[r][WIDTH-1:0]),
        .SELF_CORRECT(1'b1)
    ) u_reg (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_wr_en && (i_addr == REG_ADDRESS[r])),
        .i_d       (i_wdata[WIDTH-1:0]),
        .o_value   (field_r),
        .o_mismatch(mismatch[r])
    );

    assign value[r] = REG_DATA_W'(field_r);
  end

  assign o_mismatch = |mismatch;

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------

  always_comb begin
    o_rdata = '0;
    case (i_addr)
      REG_CHIP_INFO:       o_rdata = {CHIP_VERSION, 4'b0, i_chip_id};
      REG_MODE:            o_rdata = value[R_MODE];
      REG_LANES:           o_rdata = value[R_LANES];
      REG_BCR_VALUE:       o_rdata = value[R_BCR_VALUE];
      REG_AGE_LIMIT:       o_rdata = value[R_AGE_LIMIT];
      REG_LOCK_COUNT:      o_rdata = value[R_LOCK_COUNT];
      REG_UNLOCK_COUNT:    o_rdata = value[R_UNLOCK_COUNT];
      REG_TRIGGER_LATENCY: o_rdata = value[R_TRIGGER_LATENCY];
      REG_TRIGGER_WINDOW:  o_rdata = value[R_TRIGGER_WINDOW];
      REG_FORMAT:          o_rdata = value[R_FORMAT];
      REG_STATUS: begin
        o_rdata[STATUS_LOCKED_BIT]    = i_locked;
        o_rdata[STATUS_PER_READY_BIT] = i_per_ready;
      end
      REG_PULSE_DELAY:     o_rdata = value[R_PULSE_DELAY];
      REG_PULSE_COUNT:     o_rdata = value[R_PULSE_COUNT];
      REG_PULSE_WIDTH:     o_rdata = value[R_PULSE_WIDTH];
      REG_PULSE_PERIOD:    o_rdata = value[R_PULSE_PERIOD];
      REG_PULSE_STATUS:    o_rdata[PULSE_BUSY_BIT] = i_pulse_busy;
      REG_MATRIX_COLUMN:   o_rdata = value[R_MATRIX_COLUMN];
      REG_MATRIX_STATION:  o_rdata = value[R_MATRIX_STATION];
      default:             o_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_lock_count = value[R_LOCK_COUNT][COUNT_W-1:0];
  assign o_unlock_count = value[R_UNLOCK_COUNT][COUNT_W-1:0];
  assign o_bcr_value = value[R_BCR_VALUE][LABEL_W-1:0];

  assign o_per_cfg.trigger_mode = value[R_MODE][0];
  assign o_per_cfg.lanes = value[R_LANES][LANES_W-1:0];
  assign o_per_cfg.age_limit = value[R_AGE_LIMIT][AGE_LIMIT_W-1:0];
  assign o_per_cfg.trigger_latency = value[R_TRIGGER_LATENCY][LATENCY_W-1:0];
  assign o_per_cfg.trigger_window = value[R_TRIGGER_WINDOW][WINDOW_W-1:0];
  assign o_per_cfg.fine_time = value[R_FORMAT][FORMAT_FINE_TIME_BIT];

  assign o_pulse_delay = value[R_PULSE_DELAY][PULSE_COUNT_W-1:0];
  assign o_pulse_count = value[R_PULSE_COUNT][PULSE_COUNT_W-1:0];
  assign o_pulse_width = value[R_PULSE_WIDTH][PULSE_WIDTH_W-1:0];
  assign o_pulse_period = value[R_PULSE_PERIOD][PULSE_COUNT_W-1:0];
  assign o_matrix_column = value[R_MATRIX_COLUMN][MATRIX_COLUMN_W-1:0];
  assign o_matrix_station = value[R_MATRIX_STATION][MATRIX_STATION_W-1:0];

  // Commands
  assign o_pulse_start = i_wr_en && (i_addr == REG_PULSE_CONTROL) && i_wdata[PULSE_START_BIT];
  assign o_pulse_stop = i_wr_en && (i_addr == REG_PULSE_CONTROL) && i_wdata[PULSE_STOP_BIT];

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

  property p_one_access;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !(i_wr_en && i_rd_en);
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("oq_regfile: read and write in one cycle");

  property p_write_lands;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      i_wr_en && (i_addr == REG_BCR_VALUE) |=> o_bcr_value == $past(
        i_wdata[LABEL_W-1:0]
    );
  endproperty
  a_write_lands :
  assert property (p_write_lands)
  else $error("oq_regfile: BCR_VALUE write lost");
`endif

endmodule
