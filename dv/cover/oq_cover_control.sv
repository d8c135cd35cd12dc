// =============================================================================
// oq_cover_control.sv : cover groups of fast commands and slow control
// =============================================================================

// -----------------------------------------------------------------------------
// Fast commands
// -----------------------------------------------------------------------------

module oq_cover_fastcmd (
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_locked,
  input logic [2:0] i_offset,
  input logic       i_trigger,
  input logic       i_bcr,
  input logic       i_ecr,
  input logic       i_cal
);

  typedef enum logic [1:0] {
    COMMAND_TRIGGER,
    COMMAND_BCR,
    COMMAND_ECR,
    COMMAND_CAL
  } command_e;

  command_e command;
  logic     acted;
  logic     locked_r;
  logic     lost_r;

  always_comb begin
    command = COMMAND_TRIGGER;
    if (i_bcr) command = COMMAND_BCR;
    if (i_ecr) command = COMMAND_ECR;
    if (i_cal) command = COMMAND_CAL;
  end

  assign acted = i_trigger || i_bcr || i_ecr || i_cal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      lost_r   <= 1'b0;
    end else begin
      locked_r <= i_locked;
      if (locked_r && !i_locked) lost_r <= 1'b1;
    end
  end

  covergroup cg_fastcmd @(posedge i_clk);
    option.per_instance = 0;
    command : coverpoint command iff (i_rst_n && acted) {
      bins trigger = {COMMAND_TRIGGER};
      bins bcr     = {COMMAND_BCR};
      bins ecr     = {COMMAND_ECR};
      bins cal     = {COMMAND_CAL};
    }
    offset : coverpoint i_offset iff (i_rst_n && acted) {
      bins offset[] = {[0:7]};
    }
    command_offset : cross command, offset;
    lock_lost : coverpoint (locked_r && !i_locked) iff (i_rst_n) {
      bins lost = {1'b1};
    }
    lock_regained : coverpoint (lost_r && !locked_r && i_locked) iff (i_rst_n) {
      bins regained = {1'b1};
    }
  endgroup

  cg_fastcmd fastcmd = new;

endmodule

// -----------------------------------------------------------------------------
// I2C target
// -----------------------------------------------------------------------------

module oq_cover_i2c (
  input logic i_scl,
  input logic i_write,
  input logic i_read,
  input logic i_clk
);

  timeunit 1ns;
  timeprecision 1ps;

  // Bus speed from the last SCL period, with the bounds halfway between the
  // standard rates of 100 kHz, 400 kHz and 1 MHz
  typedef enum logic [1:0] {
    SPEED_UNKNOWN,
    SPEED_100K,
    SPEED_400K,
    SPEED_1M
  } speed_e;

  realtime rise_r;
  realtime period;
  speed_e  speed;

  initial begin
    rise_r = 0.0;
    period = 0.0;
  end

  always @(posedge i_scl) begin
    period = $realtime - rise_r;
    rise_r = $realtime;
  end

  always_comb begin
    if (period > 5000.0 && period < 20000.0) speed = SPEED_100K;
    else if (period > 1600.0 && period <= 5000.0) speed = SPEED_400K;
    else if (period > 700.0 && period <= 1600.0) speed = SPEED_1M;
    else speed = SPEED_UNKNOWN;
  end

  covergroup cg_i2c @(posedge i_clk);
    option.per_instance = 0;
    write_speed : coverpoint speed iff (i_write) {
      bins khz_100  = {SPEED_100K};
      bins khz_400  = {SPEED_400K};
      bins khz_1000 = {SPEED_1M};
    }
    read_speed : coverpoint speed iff (i_read) {
      bins khz_100  = {SPEED_100K};
      bins khz_400  = {SPEED_400K};
      bins khz_1000 = {SPEED_1M};
    }
  endgroup

  cg_i2c i2c = new;

endmodule

// -----------------------------------------------------------------------------
// Matrix configuration and test pulses
// -----------------------------------------------------------------------------

module oq_cover_cfg (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_write,
  input logic i_read_back,
  input logic i_tp_word
);

  covergroup cg_cfg @(posedge i_clk);
    option.per_instance = 0;
    write : coverpoint i_tp_word iff (i_rst_n && i_write) {
      bins pixel_word      = {1'b0};
      bins test_pulse_word = {1'b1};
    }
    read_back : coverpoint i_tp_word iff (i_rst_n && i_read_back) {
      bins pixel_word      = {1'b0};
      bins test_pulse_word = {1'b1};
    }
  endgroup

  cg_cfg cfg = new;

endmodule

module oq_cover_pulse (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,
  input logic i_by_cal,
  input logic i_by_register
);

  covergroup cg_pulse @(posedge i_clk);
    option.per_instance = 0;
    started_by_cal : coverpoint i_by_cal iff (i_rst_n && i_start) {
      bins sequence_started = {1'b1};
    }
    started_by_register : coverpoint i_by_register iff (i_rst_n && i_start) {
      bins sequence_started = {1'b1};
    }
  endgroup

  cg_pulse pulse = new;

endmodule

// -----------------------------------------------------------------------------
// Register file
// -----------------------------------------------------------------------------

module oq_cover_regfile (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_format_write,
  input logic i_fine_time
);

  covergroup cg_regfile @(posedge i_clk);
    option.per_instance = 0;
    format_write : coverpoint i_fine_time iff (i_rst_n && i_format_write) {
      bins fine_time_cleared = {1'b0};
      bins fine_time_set     = {1'b1};
    }
  endgroup

  cg_regfile regfile = new;

endmodule

bind oq_fastcmd oq_cover_fastcmd u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_locked (align_r.locked),
  .i_offset (align_r.candidate),
  .i_trigger(act_trigger),
  .i_bcr    (act_bcr),
  .i_ecr    (act_ecr),
  .i_cal    (act_cal)
);

bind oq_i2c_target oq_cover_i2c u_cover (
  .i_scl  (i_scl),
  .i_write(o_wr_en),
  .i_read (o_rd_en),
  .i_clk  (i_clk)
);

bind oq_cfg_master oq_cover_cfg u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_write    (i_wr_en),
  .i_read_back(o_rd_valid),
  .i_tp_word  (o_rd_valid ? cfg_r.tp_word : i_tp_word)
);

bind oq_pulse_seq oq_cover_pulse u_cover (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_start      (start && !o_busy),
  .i_by_cal     (i_cal),
  .i_by_register(i_start)
);

bind oq_regfile oq_cover_regfile u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_format_write(i_wr_en && (i_addr == oq_pkg::REG_FORMAT)),
  .i_fine_time   (i_wdata[oq_pkg::FORMAT_FINE_TIME_BIT])
);
