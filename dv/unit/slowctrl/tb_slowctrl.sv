// =============================================================================
// tb_slowctrl.sv : I2C target and register file testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_slowctrl;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real CLK_PERIOD = 25.0;
  localparam logic [3:0] CHIP_ID = 4'hA;
  localparam int CORRECTED_STEP = 97;
  localparam int DROPPED_STEP = 131;
  localparam int WATCHDOG = 4000000;
  localparam int N_RW = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset, bus and DUT
  // ---------------------------------------------------------------------------

  logic                      clk;
  logic                      rst_n;
  logic                      scl_drive;
  logic                      sda_drive;
  logic                      scl_spike;
  logic                      sda_spike;
  logic                      scl_bus;
  logic                      sda_bus;
  logic                      sda_low;
  logic        [        7:0] lock_count;
  logic        [        7:0] unlock_count;
  logic        [LABEL_W-1:0] bcr_value;
  oq_per_cfg_t               per_cfg;
  logic                      locked;
  logic                      per_ready;
  logic        [       31:0] corrected_count;
  logic        [       31:0] dropped_count;
  logic                      upset;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // Open-drain bus, with injected spikes added on top
  assign scl_bus = scl_drive ^ scl_spike;
  assign sda_bus = (sda_drive && !sda_low) ^ sda_spike;

  oq_slowctrl u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_scl            (scl_bus),
      .i_sda            (sda_bus),
      .o_sda_low        (sda_low),
      .i_chip_id        (CHIP_ID),
      .o_lock_count     (lock_count),
      .o_unlock_count   (unlock_count),
      .o_bcr_value      (bcr_value),
      .o_per_cfg        (per_cfg),
      .i_locked         (locked),
      .i_per_ready      (per_ready),
      .i_corrected_count(corrected_count),
      .i_dropped_count  (dropped_count),
      .o_upset          (upset)
  );

  // ---------------------------------------------------------------------------
  // Error accounting and watchdog
  // ---------------------------------------------------------------------------

  int errors;
  int cycles;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Counters seen by the register file
  // ---------------------------------------------------------------------------

  logic [31:0] corrected_base;
  logic [31:0] dropped_base;
  int          counter_ticks = 0;

  always @(posedge clk) begin
    counter_ticks <= counter_ticks + 1;
  end

  assign corrected_count = corrected_base + 32'(counter_ticks) * CORRECTED_STEP;
  assign dropped_count   = dropped_base + 32'(counter_ticks) * DROPPED_STEP;

  // ---------------------------------------------------------------------------
  // Bus checks
  // ---------------------------------------------------------------------------

  bit spiking;
  bit in_reset_prev;
  int upset_window;
  bit upset_seen;
  int upsets_flagged;

  // The target drives SDA only while SCL is low, apart from the release at reset
  always @(sda_low) begin
    if (rst_n === 1'b1 && !spiking && scl_bus !== 1'b0) begin
      fail($sformatf("o_sda_low changed to %0b while SCL high", sda_low));
    end
  end

  always @(posedge clk) begin
    if (in_reset_prev && sda_low !== 1'b0) begin
      fail("SDA pulled low while in reset");
    end
    in_reset_prev <= !rst_n;
    if (rst_n === 1'b1 && upset === 1'b1) begin
      if (upset_window > 0) begin
        upsets_flagged += int'(!upset_seen);
        upset_seen = 1'b1;
      end else begin
        fail("o_upset with no injected upset");
      end
    end
    if (upset_window > 0) begin
      upset_window--;
      if (upset_window == 0 && !upset_seen) begin
        fail("injected upset not flagged on o_upset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Upset injection
  // ---------------------------------------------------------------------------

  // One copy of a triplicated register is flipped for one edge, in the middle
  // of transfers that must still complete unchanged
  localparam int UPSET_WINDOW = 4;
  localparam int TARGET_W = 33;

  logic [TARGET_W-1:0] upset_target;
  logic [        13:0] upset_bcr;
  logic [         8:0] upset_latency;
  int                  upsets_injected;

  task automatic inject_upset();
    int which;
    which = $urandom_range(0, 2);
    @(negedge clk);
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upsets_injected++;
    upset_target = u_dut.u_target.u_state.copy2_r ^
        (TARGET_W'(1) << $urandom_range(0, TARGET_W - 1));
    upset_bcr = u_dut.u_regfile.g_reg[2].u_reg.copy0_r ^ (14'd1 << $urandom_range(0, 13));
    upset_latency = u_dut.u_regfile.g_reg[6].u_reg.copy1_r ^ (9'd1 << $urandom_range(0, 8));
    case (which)
      0:       force u_dut.u_target.u_state.copy2_r = upset_target;
      1:       force u_dut.u_regfile.g_reg[2].u_reg.copy0_r = upset_bcr;
      default: force u_dut.u_regfile.g_reg[6].u_reg.copy1_r = upset_latency;
    endcase
    @(posedge clk);
    #1;
    release u_dut.u_target.u_state.copy2_r;
    release u_dut.u_regfile.g_reg[2].u_reg.copy0_r;
    release u_dut.u_regfile.g_reg[6].u_reg.copy1_r;
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  oq_reg_addr_t rw_address[N_RW] = '{
      REG_MODE,
      REG_LANES,
      REG_BCR_VALUE,
      REG_AGE_LIMIT,
      REG_LOCK_COUNT,
      REG_UNLOCK_COUNT,
      REG_TRIGGER_LATENCY,
      REG_TRIGGER_WINDOW
  };
  oq_reg_data_t rw_mask[N_RW] = '{
      16'h0001,
      16'h0007,
      16'h3FFF,
      16'h03FF,
      16'h00FF,
      16'h00FF,
      16'h01FF,
      16'h000F
  };
  oq_reg_data_t rw_reset[N_RW] = '{
      16'd0,
      16'(N_LANES),
      16'd0,
      16'd128,
      16'd4,
      16'd4,
      16'd400,
      16'd3
  };
  oq_reg_data_t model_rw[N_RW];
  oq_reg_addr_t model_pointer;

  function automatic int rw_index(oq_reg_addr_t address);
    for (int i = 0; i < N_RW; i++) begin
      if (rw_address[i] == address) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < N_RW; i++) begin
      model_rw[i] = rw_reset[i];
    end
    model_pointer = '0;
  endtask

  task automatic model_write(oq_reg_addr_t address, oq_reg_data_t data);
    int index;
    index = rw_index(address);
    if (index >= 0) begin
      model_rw[index] = data & rw_mask[index];
    end
  endtask

  // Expected value of a register that does not change during the read
  function automatic oq_reg_data_t model_read(oq_reg_addr_t address);
    int index;
    index = rw_index(address);
    if (index >= 0) begin
      return model_rw[index];
    end
    case (address)
      REG_CHIP_INFO: return {8'h01, 4'h0, CHIP_ID};
      REG_STATUS:    return {14'b0, per_ready, locked};
      default:       return '0;
    endcase
  endfunction

  function automatic bit is_counter(oq_reg_addr_t address);
    return address inside {REG_CORRECTED_LO, REG_CORRECTED_HI, REG_DROPPED_LO, REG_DROPPED_HI};
  endfunction

  task automatic check_outputs(string where);
    if (lock_count !== model_rw[4][7:0] || unlock_count !== model_rw[5][7:0] ||
        bcr_value !== model_rw[2][13:0] || per_cfg.trigger_mode !== model_rw[0][0] ||
        per_cfg.lanes !== model_rw[1][2:0] || per_cfg.age_limit !== model_rw[3][9:0] ||
        per_cfg.trigger_latency !== model_rw[6][8:0] ||
        per_cfg.trigger_window !== model_rw[7][3:0]) begin
      fail($sformatf("%s: register outputs differ from the model", where));
    end
  endtask

  // ---------------------------------------------------------------------------
  // I2C controller
  // ---------------------------------------------------------------------------

  real t_low;
  real t_high;
  real t_su_dat;
  real t_hd_sta;
  real t_su_sta;
  real t_su_sto;
  real t_buf;
  bit  inject_spikes;
  int  spikes_injected;

  task automatic set_rate(int khz);
    case (khz)
      100: begin
        t_low = 4700;
        t_high = 4000;
        t_su_dat = 250;
        t_hd_sta = 4000;
        t_su_sta = 4700;
        t_su_sto = 4000;
        t_buf = 4700;
      end
      400: begin
        t_low = 1300;
        t_high = 600;
        t_su_dat = 100;
        t_hd_sta = 600;
        t_su_sta = 600;
        t_su_sto = 600;
        t_buf = 1300;
      end
      default: begin
        t_low = 500;
        t_high = 260;
        t_su_dat = 50;
        t_hd_sta = 260;
        t_su_sta = 260;
        t_su_sto = 260;
        t_buf = 500;
      end
    endcase
    inject_spikes = (khz != 100);
  endtask

  // Data hold anywhere from zero to the least setup time the rate allows
  function automatic real hold_time();
    return (t_low - t_su_dat) * real'($urandom_range(0, 100)) / 100.0;
  endfunction

  // A spike of at most 50 ns on one line, away from the edges of SCL
  task automatic spike(bit on_scl);
    spiking = 1'b1;
    if (on_scl) begin
      scl_spike = 1'b1;
    end else begin
      sda_spike = 1'b1;
    end
    #(real'($urandom_range(10, 45)));
    scl_spike = 1'b0;
    sda_spike = 1'b0;
    #1;
    spiking = 1'b0;
    spikes_injected++;
  endtask

  task automatic send_bit(bit value);
    real hold;
    hold = hold_time();
    #(hold);
    sda_drive = value;
    if (inject_spikes && $urandom_range(0, 15) == 0 && t_low - hold > 150) begin
      #((t_low - hold) / 2 - 30);
      spike(1'b1);
      #((t_low - hold) / 2 - 16);
    end else begin
      #(t_low - hold);
    end
    scl_drive = 1'b1;
    if (inject_spikes && $urandom_range(0, 15) == 0) begin
      #(t_high / 2 - 30);
      spike(1'b0);
      #(t_high / 2 - 16);
    end else begin
      #(t_high);
    end
    scl_drive = 1'b0;
  endtask

  task automatic receive_bit(output bit value);
    real hold;
    hold = hold_time();
    #(hold);
    sda_drive = 1'b1;
    #(t_low - hold);
    scl_drive = 1'b1;
    #(t_high / 2);
    value = sda_bus;
    #(t_high / 2);
    scl_drive = 1'b0;
  endtask

  task automatic bus_start();
    sda_drive = 1'b0;
    #(t_hd_sta);
    scl_drive = 1'b0;
  endtask

  task automatic bus_restart();
    #(hold_time());
    sda_drive = 1'b1;
    #(t_low);
    scl_drive = 1'b1;
    #(t_su_sta);
    sda_drive = 1'b0;
    #(t_hd_sta);
    scl_drive = 1'b0;
  endtask

  task automatic bus_stop();
    #(hold_time());
    sda_drive = 1'b0;
    #(t_low);
    scl_drive = 1'b1;
    #(t_su_sto);
    sda_drive = 1'b1;
    #(t_buf);
  endtask

  task automatic send_byte(logic [7:0] value, output bit acked);
    bit sda_seen;
    for (int i = 7; i >= 0; i--) begin
      send_bit(value[i]);
    end
    receive_bit(sda_seen);
    acked = !sda_seen;
  endtask

  task automatic receive_byte(output logic [7:0] value, input bit ack);
    bit sda_seen;
    for (int i = 7; i >= 0; i--) begin
      receive_bit(sda_seen);
      value[i] = sda_seen;
    end
    send_bit(!ack);
  endtask

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------

  int acks_checked;

  task automatic expect_ack(bit acked, bit expected, string what);
    acks_checked++;
    if (acked !== expected) begin
      fail($sformatf("%s: acknowledge %0b, expected %0b", what, acked, expected));
    end
  endtask

  // Write words from an address; the model is updated only for a matching chip
  task automatic reg_write(logic [6:0] chip, oq_reg_addr_t address, oq_reg_data_t data[$]);
    bit acked;
    bit match;
    match = (chip == {I2C_ADDR_HIGH, CHIP_ID});
    bus_start();
    send_byte({chip, 1'b0}, acked);
    expect_ack(acked, match, "write address");
    send_byte(address[15:8], acked);
    expect_ack(acked, match, "register address high");
    send_byte(address[7:0], acked);
    expect_ack(acked, match, "register address low");
    foreach (data[i]) begin
      send_byte(data[i][15:8], acked);
      expect_ack(acked, match, "data high");
      send_byte(data[i][7:0], acked);
      expect_ack(acked, match, "data low");
    end
    bus_stop();
    if (match) begin
      foreach (data[i]) begin
        model_write(address + oq_reg_addr_t'(i), data[i]);
      end
      model_pointer = address + oq_reg_addr_t'(data.size());
    end
  endtask

  task automatic read_words(int count, output oq_reg_data_t data[$]);
    logic [7:0] high;
    logic [7:0] low;
    data.delete();
    for (int i = 0; i < count; i++) begin
      receive_byte(high, 1'b1);
      receive_byte(low, i != count - 1);
      data.push_back({high, low});
    end
  endtask

  task automatic reg_read(oq_reg_addr_t address, int count, output oq_reg_data_t data[$]);
    bit acked;
    bus_start();
    send_byte({I2C_ADDR_HIGH, CHIP_ID, 1'b0}, acked);
    expect_ack(acked, 1'b1, "read: write address");
    send_byte(address[15:8], acked);
    expect_ack(acked, 1'b1, "read: register address high");
    send_byte(address[7:0], acked);
    expect_ack(acked, 1'b1, "read: register address low");
    bus_restart();
    send_byte({I2C_ADDR_HIGH, CHIP_ID, 1'b1}, acked);
    expect_ack(acked, 1'b1, "read address");
    read_words(count, data);
    bus_stop();
    model_pointer = address + oq_reg_addr_t'(count);
  endtask

  task automatic reg_read_current(int count, output oq_reg_data_t data[$]);
    bit acked;
    bus_start();
    send_byte({I2C_ADDR_HIGH, CHIP_ID, 1'b1}, acked);
    expect_ack(acked, 1'b1, "current read address");
    read_words(count, data);
    bus_stop();
  endtask

  task automatic check_read(oq_reg_addr_t address, oq_reg_data_t data[$], string what);
    foreach (data[i]) begin
      oq_reg_addr_t at;
      at = address + oq_reg_addr_t'(i);
      if (!is_counter(at) && data[i] !== model_read(at)) begin
        fail($sformatf("%s: 0x%04h read 0x%04h, expected 0x%04h", what, at, data[i], model_read(at)
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic basic_access(int khz);
    oq_reg_data_t data [$];
    oq_reg_data_t words[$];

    set_rate(khz);
    locked    = 1'($urandom());
    per_ready = 1'($urandom());

    // Chip information and status
    reg_read(REG_CHIP_INFO, 1, data);
    check_read(REG_CHIP_INFO, data, "chip info");
    reg_read(REG_STATUS, 1, data);
    check_read(REG_STATUS, data, "status");

    // Burst write over every read-write register, then read back across the gap
    words.delete();
    for (int i = 0; i < N_RW; i++) begin
      words.push_back(16'($urandom()));
    end
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_MODE, words);
    check_outputs("burst write");
    reg_read(REG_CHIP_INFO, 18, data);
    check_read(REG_CHIP_INFO, data, "burst read");

    // Read without an address write continues from the pointer
    reg_read(REG_LANES, 2, data);
    reg_read_current(3, data);
    check_read(REG_AGE_LIMIT, data, "current read");

    // Read-only, unmapped and reserved addresses ignore writes and read 0
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_CHIP_INFO, '{16'hFFFF});
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_STATUS, '{16'hFFFF, 16'h1234});
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'h0100, '{16'h5A5A});
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'h2000, '{16'h5A5A});
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'hFFFF, '{16'hA5A5, 16'h0003});
    check_outputs("read-only writes");
    reg_read(REG_STATUS, 2, data);
    check_read(REG_STATUS, data, "status after writes");
    reg_read(16'h0100, 2, data);
    check_read(16'h0100, data, "reserved read");
    reg_read(16'hFFFE, 3, data);
    check_read(16'hFFFE, data, "wrapping read");

    // Another target's address: no acknowledge and no effect
    reg_write({I2C_ADDR_HIGH, CHIP_ID ^ 4'h1}, REG_BCR_VALUE, '{16'h1111, 16'h2222});
    reg_write({~I2C_ADDR_HIGH, CHIP_ID}, REG_MODE, '{16'h0001});
    check_outputs("wrong address");
    reg_read(REG_MODE, 3, data);
    check_read(REG_MODE, data, "after wrong address");

    atomic_read();
  endtask

  // The pair read through the low half must be one value the counter really had
  task automatic check_counter(string name, logic [31:0] value, logic [31:0] first,
                               logic [31:0] last, int step);
    logic [31:0] offset;
    offset = value - first;
    if (offset > last - first || offset % step != 0) begin
      fail($sformatf(
           "%s read 0x%08h, not a value between 0x%08h and 0x%08h", name, value, first, last));
    end
  endtask

  int atomic_reads;

  task automatic atomic_read();
    oq_reg_data_t data[$];
    logic [31:0] corrected_first;
    logic [31:0] dropped_first;
    for (int i = 0; i < 3; i++) begin
      corrected_first = corrected_count;
      dropped_first   = dropped_count;
      reg_read(REG_CORRECTED_LO, 4, data);
      check_counter("CORRECTED", {data[1], data[0]}, corrected_first, corrected_count,
                    CORRECTED_STEP);
      check_counter("DROPPED", {data[3], data[2]}, dropped_first, dropped_count, DROPPED_STEP);
      atomic_reads++;
    end
  endtask

  // A bx reset at a random point of a write, then an access in the first cycle
  task automatic reset_mid_transfer(int khz);
    oq_reg_data_t data          [$];
    oq_reg_data_t words         [$];
    int           length;
    bit           acked;
    real          transfer_time;

    set_rate(khz);
    words.delete();
    for (int i = 0; i < 4; i++) begin
      words.push_back(16'($urandom()));
    end
    transfer_time = 9.0 * 11.0 * (t_low + t_high);
    length        = ($urandom_range(0, 2) == 0) ? 1 : $urandom_range(2, 400);

    fork
      begin
        bit aborted;
        aborted = 1'b0;
        bus_start();
        send_byte({I2C_ADDR_HIGH, CHIP_ID, 1'b0}, acked);
        aborted = !acked;
        if (!aborted) begin
          send_byte(REG_BCR_VALUE[15:8], acked);
          aborted = !acked;
        end
        if (!aborted) begin
          send_byte(REG_BCR_VALUE[7:0], acked);
          aborted = !acked;
        end
        foreach (words[i]) begin
          if (!aborted) begin
            send_byte(words[i][15:8], acked);
            aborted = !acked;
          end
          if (!aborted) begin
            send_byte(words[i][7:0], acked);
            aborted = !acked;
            if (acked) begin
              model_write(REG_BCR_VALUE + oq_reg_addr_t'(i), words[i]);
            end
          end
        end
        bus_stop();
      end
      begin
        #(real'($urandom_range(0, 1000)) / 1000.0 * transfer_time);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (length) @(negedge clk);
        model_reset();
        rst_n = 1'b1;
      end
    join

    // Words acknowledged before the reset are lost, and later ones cannot be
    // acknowledged because the target waits for a new START
    check_outputs("after reset");
    reg_read(REG_MODE, N_RW, data);
    check_read(REG_MODE, data, "after reset");

    // Reset once more and start an access in the first cycle after it, that is
    // just after the first edge that samples the reset released
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    words.delete();
    words.push_back(16'($urandom()));
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_AGE_LIMIT, words);
    check_outputs("first-cycle access");
    reg_read(REG_AGE_LIMIT, 1, data);
    check_read(REG_AGE_LIMIT, data, "first-cycle access");

    // START driven with the release, so the releasing edge samples the SDA fall
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    words.delete();
    words.push_back(16'($urandom()));
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_BCR_VALUE, words);
    check_outputs("access from the releasing edge");
    reg_read(REG_BCR_VALUE, 1, data);
    check_read(REG_BCR_VALUE, data, "access from the releasing edge");
  endtask

  // ---------------------------------------------------------------------------
  // Software register header
  // ---------------------------------------------------------------------------

  import "DPI-C" function int oq_header_rw_address(int index);
  import "DPI-C" function int oq_header_rw_mask(int index);
  import "DPI-C" function int oq_header_rw_reset(int index);
  import "DPI-C" function int oq_header_constant(int index);

  // The header must agree with the map this testbench checks the DUT against
  task automatic check_header();
    int expected[10];
    expected = '{
        REG_CHIP_INFO,
        REG_STATUS,
        REG_CORRECTED_LO,
        REG_CORRECTED_HI,
        REG_DROPPED_LO,
        REG_DROPPED_HI,
        {I2C_ADDR_HIGH, CHIP_ID},
        16'h0100,
        16'h0001,
        16'h0002
    };
    for (int i = 0; i < N_RW; i++) begin
      if (oq_header_rw_address(
              i
          ) != int'(rw_address[i]) || oq_header_rw_mask(
              i
          ) != int'(rw_mask[i]) || oq_header_rw_reset(
              i
          ) != int'(rw_reset[i])) begin
        fail($sformatf("register header differs for register 0x%04h", rw_address[i]));
      end
    end
    foreach (expected[i]) begin
      if (oq_header_constant(i) != expected[i]) begin
        fail($sformatf(
             "register header constant %0d is 0x%0h, expected 0x%0h",
             i,
             oq_header_constant(
                 i
             ),
             expected[i]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int rates[3] = '{100, 400, 1000};

  initial begin
    errors         = 0;
    cycles         = 0;
    rst_n          = 1'b0;
    scl_drive      = 1'b1;
    sda_drive      = 1'b1;
    scl_spike      = 1'b0;
    sda_spike      = 1'b0;
    spiking        = 1'b0;
    locked         = 1'b0;
    per_ready      = 1'b0;
    corrected_base = $urandom();
    dropped_base   = $urandom();
    set_rate(100);
    model_reset();
    check_header();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    check_outputs("reset values");

    if ($bits(u_dut.u_target.u_state.copy0_r) != TARGET_W) begin
      $fatal(1, "target state width changed, update TARGET_W");
    end

    foreach (rates[r]) begin
      basic_access(rates[r]);
    end

    // The same accesses again with upsets injected meanwhile
    fork
      begin
        forever begin
          repeat ($urandom_range(100, 2000)) @(negedge clk);
          inject_upset();
        end
      end
    join_none
    basic_access(400);
    disable fork;
    foreach (rates[r]) begin
      for (int i = 0; i < 3; i++) begin
        reset_mid_transfer(rates[r]);
      end
    end

    $display("acknowledges checked %0d, spikes %0d, atomic reads %0d", acks_checked,
             spikes_injected, atomic_reads);
    $display("upsets injected %0d, flagged %0d", upsets_injected, upsets_flagged);
    if (spikes_injected == 0 || atomic_reads == 0 || upsets_injected == 0) begin
      fail("a scenario was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
