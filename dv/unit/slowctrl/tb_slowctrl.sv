// =============================================================================
// tb_slowctrl.sv : slow-control testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_slowctrl;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real CLK_PERIOD = 25.0;
  localparam logic [3:0] CHIP_ID = 4'hA;
  localparam int WATCHDOG = 8000000;
  localparam int N_RW = 15;
  localparam int N_GLOBAL = 9;
  localparam int CNT_WORDS = 1 << CNT_ADDR_W;
  localparam int CNT_LATENCY_MAX = 8;
  localparam real SDA_DELAY_MAX = 250.0;

  localparam oq_reg_addr_t ADDR_PULSE_CONTROL = 16'h0204;
  localparam oq_reg_addr_t ADDR_PULSE_STATUS = 16'h0205;
  localparam oq_reg_addr_t ADDR_MATRIX_COLUMN = 16'h1000;
  localparam oq_reg_addr_t ADDR_MATRIX_STATION = 16'h1001;
  localparam oq_reg_addr_t ADDR_MATRIX_MASK = 16'h1002;
  localparam oq_reg_addr_t ADDR_MATRIX_TP_ENABLE = 16'h1003;
  localparam oq_reg_addr_t ADDR_COUNTER_FIRST = 16'h2000;
  localparam oq_reg_addr_t ADDR_COUNTER_LAST = 16'h3FFF;
  localparam oq_reg_addr_t ADDR_ALIAS_FIRST = 16'h0020;
  localparam oq_reg_addr_t ADDR_ALIAS_LAST = 16'h0023;
  localparam oq_reg_addr_t ADDR_FAST_CORRECTED = 16'h3002;

  // ---------------------------------------------------------------------------
  // Clock, reset, bus and DUT
  // ---------------------------------------------------------------------------

  logic                                                clk;
  logic                                                rst_n;
  logic                                                scl_drive;
  logic                                                sda_drive;
  logic                                                scl_spike;
  logic                                                sda_spike;
  logic                                                scl_bus;
  logic                                                sda_bus;
  logic                                                sda_low;
  logic         [              7:0]                    lock_count;
  logic         [              7:0]                    unlock_count;
  logic         [      LABEL_W-1:0]                    bcr_value;
  oq_per_cfg_t                                         per_cfg;
  logic                                                locked;
  logic                                                per_ready;
  logic                                                upset;
  logic                                                cal;
  logic                                                test_pulse;
  logic         [    N_SP_COLS-1:0]                    cfg_we;
  logic         [    STATION_W-1:0]                    cfg_station;
  logic         [STATION_CFG_W-1:0]                    cfg_data;
  logic         [    N_SP_COLS-1:0][STATION_CFG_W-1:0] cfg_rdata;
  logic                                                cnt_req;
  logic                                                cnt_write;
  logic         [   CNT_ADDR_W-1:0]                    cnt_addr;
  oq_reg_data_t                                        cnt_wdata;
  logic                                                cnt_ack;
  oq_reg_data_t                                        cnt_rdata;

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
      .i_cal            (cal),
      .o_test_pulse     (test_pulse),
      .o_cfg_we         (cfg_we),
      .o_cfg_station    (cfg_station),
      .o_cfg_data       (cfg_data),
      .i_cfg_rdata      (cfg_rdata),
      .o_cnt_req        (cnt_req),
      .o_cnt_write      (cnt_write),
      .o_cnt_addr       (cnt_addr),
      .o_cnt_wdata      (cnt_wdata),
      .i_cnt_ack        (cnt_ack),
      .i_cnt_rdata      (cnt_rdata),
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
  // Columns on the configuration bus
  // ---------------------------------------------------------------------------

  // Each station holds mask and test-pulse enable of pixel p at bits 2p and
  // 2p+1, as the column ports take them, and reads back what it holds
  logic   [STATION_CFG_W-1:0] column_cfg          [N_SP_COLS][N_STATIONS];
  longint                     edge_count;
  longint                     last_cfg_write_edge;
  int                         cfg_writes_seen;

  always_comb begin
    for (int c = 0; c < N_SP_COLS; c++) begin
      cfg_rdata[c] = (int'(cfg_station) < N_STATIONS) ? column_cfg[c][cfg_station] : '0;
    end
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (!rst_n) begin
      for (int c = 0; c < N_SP_COLS; c++) begin
        for (int st = 0; st < N_STATIONS; st++) begin
          column_cfg[c][st] <= '0;
        end
      end
    end else if (cfg_we != '0) begin
      last_cfg_write_edge <= edge_count;
      cfg_writes_seen++;
      for (int c = 0; c < N_SP_COLS; c++) begin
        if (cfg_we[c] && int'(cfg_station) < N_STATIONS) begin
          column_cfg[c][cfg_station] <= cfg_data;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter bank double
  // ---------------------------------------------------------------------------

  // Answers every request once, after 1 to 8 cycles drawn per request, with
  // 8 drawn often because it is the limit the read path must meet
  oq_reg_data_t counter_store     [CNT_WORDS];
  int           cnt_delay;
  bit           cnt_pending;
  bit           cnt_pending_write;
  int           cnt_pending_addr;
  int           cnt_requests;
  int           cnt_slowest;

  function automatic oq_reg_data_t counter_initial(int index);
    return oq_reg_data_t'((index * 40503) ^ 16'h5A5A);
  endfunction

  initial begin
    for (int i = 0; i < CNT_WORDS; i++) begin
      counter_store[i] = counter_initial(i);
    end
  end

  always @(posedge clk) begin
    int latency;
    cnt_ack <= 1'b0;
    if (!rst_n) begin
      cnt_pending <= 1'b0;
    end else if (cnt_req) begin
      if (cnt_pending) begin
        fail("counter request before the previous acknowledge");
      end
      latency = ($urandom_range(0, 2) == 0) ? CNT_LATENCY_MAX : $urandom_range(1, CNT_LATENCY_MAX);
      cnt_slowest = (latency > cnt_slowest) ? latency : cnt_slowest;
      cnt_requests++;
      if (cnt_write) begin
        counter_store[cnt_addr] = cnt_wdata;
      end
      if (latency == 1) begin
        cnt_ack   <= 1'b1;
        cnt_rdata <= cnt_write ? 16'hDEAD : counter_store[cnt_addr];
      end else begin
        cnt_pending       <= 1'b1;
        cnt_pending_write <= cnt_write;
        cnt_pending_addr  <= int'(cnt_addr);
        cnt_delay         <= latency - 2;
      end
    end else if (cnt_pending) begin
      if (cnt_delay == 0) begin
        cnt_ack     <= 1'b1;
        cnt_rdata   <= cnt_pending_write ? 16'hDEAD : counter_store[cnt_pending_addr];
        cnt_pending <= 1'b0;
      end else begin
        cnt_delay <= cnt_delay - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus checks
  // ---------------------------------------------------------------------------

  bit spiking;
  bit in_reset_prev;
  int upset_window;
  bit upset_seen;
  int upset_pulses;
  bit upset_single;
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
        upset_pulses++;
      end else begin
        fail("o_upset with no injected upset");
      end
    end
    if (upset_window > 0) begin
      upset_window--;
      if (upset_window == 0 && !upset_seen) begin
        fail("injected upset not flagged on o_upset");
      end
      if (upset_window == 0 && upset_single && upset_pulses != 1) begin
        fail($sformatf("one upset in flight gave %0d cycles of o_upset", upset_pulses));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes as the target takes them
  // ---------------------------------------------------------------------------

  // The specification times pulses and window writes from the bx edge that
  // takes the I2C write, so the testbench watches the target's write strobe
  logic         taken_write;
  oq_reg_addr_t taken_addr;
  oq_reg_data_t taken_data;

  assign taken_write = u_dut.u_target.o_wr_en;
  assign taken_addr  = u_dut.u_target.o_addr;
  assign taken_data  = u_dut.u_target.o_wdata;

  // Window writes reach the columns at the fourth edge after the taken one
  localparam int WINDOW_WRITE_EDGES = 4;

  longint window_write_edge;
  bit     window_write_selected;
  int     window_writes_timed;

  always @(posedge clk) begin
    if (rst_n && taken_write && taken_addr inside {ADDR_MATRIX_MASK, ADDR_MATRIX_TP_ENABLE}) begin
      window_write_edge <= edge_count;
      window_write_selected <= int'(u_dut.matrix_column) < N_SP_COLS
                             && int'(u_dut.matrix_station) < N_STATIONS;
    end
    if (rst_n && cfg_we != '0) begin
      if (edge_count != window_write_edge + WINDOW_WRITE_EDGES || !window_write_selected) begin
        fail($sformatf(
             "configuration write at edge %0d, window write taken at edge %0d",
             edge_count,
             window_write_edge
             ));
      end else begin
        window_writes_timed++;
      end
    end else if (rst_n && window_write_selected
                 && edge_count == window_write_edge + WINDOW_WRITE_EDGES) begin
      fail($sformatf("window write taken at edge %0d never reached the columns", window_write_edge
           ));
    end
  end

  // ---------------------------------------------------------------------------
  // Test-pulse model
  // ---------------------------------------------------------------------------

  // Register values as of the edge that takes each write
  logic   [15:0] pulse_setting     [4];
  bit            sequence_on;
  longint        sequence_first;
  longint        sequence_end;
  longint        sequence_stop;
  int            sequence_period;
  int            sequence_width;
  int            sequences_started;
  int            starts_ignored;
  int            pulse_crossings;
  int            stops_applied;

  function automatic bit sequence_busy(longint edge_number);
    return sequence_on && edge_number <= sequence_end && edge_number <= sequence_stop;
  endfunction

  function automatic bit pulse_expected(longint crossing);
    if (!sequence_on || crossing < sequence_first || crossing > sequence_end ||
        crossing > sequence_stop) begin
      return 1'b0;
    end
    return ((crossing - sequence_first) % sequence_period) < sequence_width;
  endfunction

  always @(posedge clk) begin
    bit start;
    bit stop;
    int width;
    int period;

    // The pulse seen at this edge is the one the pixels sample for its crossing
    if (rst_n) begin
      if (test_pulse !== pulse_expected(edge_count)) begin
        fail($sformatf(
             "test pulse %b at crossing %0d, expected %b",
             test_pulse,
             edge_count,
             pulse_expected(
                 edge_count
             )
             ));
      end
      pulse_crossings += int'(test_pulse === 1'b1);
    end

    if (!rst_n) begin
      sequence_on   = 1'b0;
      pulse_setting = '{16'd0, 16'd1, 16'd4, 16'd128};
    end else begin
      start = cal || (taken_write && taken_addr == ADDR_PULSE_CONTROL && taken_data[0]);
      stop  = taken_write && taken_addr == ADDR_PULSE_CONTROL && taken_data[1];

      if (stop) begin
        if (sequence_busy(edge_count)) begin
          sequence_stop = edge_count;
          stops_applied++;
        end
      end else if (start) begin
        if (sequence_busy(edge_count) || pulse_setting[1] == 0) begin
          starts_ignored++;
        end else begin
          width = (pulse_setting[2][7:0] == 0) ? 1 : int'(pulse_setting[2][7:0]);
          period = (int'(pulse_setting[3]) < width + 1) ? width + 1 : int'(pulse_setting[3]);
          sequence_on = 1'b1;
          sequence_first = edge_count + 1 + longint'(pulse_setting[0]);
          sequence_end = sequence_first - 1 + longint'(pulse_setting[1]) * period;
          sequence_stop = sequence_end;
          sequence_period = period;
          sequence_width = width;
          sequences_started++;
        end
      end

      if (taken_write && taken_addr >= 16'h0200 && taken_addr <= 16'h0203) begin
        pulse_setting[taken_addr-16'h0200] = (taken_addr == 16'h0202) ? 16'(taken_data[7:0])
                                           : taken_data;
      end
    end
  end

  // CAL as oq_fastcmd gives it, one cycle long, sampled at the next edge
  task automatic pulse_cal();
    @(negedge clk);
    cal = 1'b1;
    @(negedge clk);
    cal = 1'b0;
  endtask

  // CAL sampled at the given edge, which must still lie ahead, called at a
  // falling edge
  task automatic cal_at_edge(longint edge_number);
    if (edge_count > edge_number) begin
      fail($sformatf("CAL for edge %0d asked at edge %0d", edge_number, edge_count));
    end
    while (edge_count < edge_number) begin
      @(negedge clk);
    end
    cal = 1'b1;
    @(negedge clk);
    cal = 1'b0;
  endtask

  task automatic wait_sequence_end();
    while (sequence_busy(
        edge_count
    )) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // SDA timing
  // ---------------------------------------------------------------------------

  realtime last_scl_fall;
  real     sda_delay_max;
  int      write_edge_least;
  int      write_edge_most;

  always @(negedge scl_bus) begin
    if (!spiking) begin
      last_scl_fall = $realtime;
    end
  end

  // A write is taken at the fifth or sixth edge at or after the SCL fall that
  // ends its last data bit. Edges are counted from the times, because the
  // simulators order an edge at the very time of the fall differently.
  always @(posedge clk) begin
    longint first_edge;
    longint this_edge;
    int     edge_index;
    if (rst_n && taken_write) begin
      first_edge = longint'($ceil((last_scl_fall - CLK_PERIOD / 2) / CLK_PERIOD));
      this_edge = longint'(($realtime - CLK_PERIOD / 2) / CLK_PERIOD);
      edge_index = int'(this_edge - first_edge) + 1;
      write_edge_least = (edge_index < write_edge_least) ? edge_index : write_edge_least;
      write_edge_most = (edge_index > write_edge_most) ? edge_index : write_edge_most;
      if (!(edge_index inside {5, 6})) begin
        fail($sformatf("write taken at edge %0d at or after the SCL fall", edge_index));
      end
    end
  end

  always @(sda_low) begin
    if (rst_n === 1'b1 && !spiking && scl_bus === 1'b0) begin
      sda_delay_max = ($realtime - last_scl_fall > sda_delay_max) ? $realtime - last_scl_fall
                    : sda_delay_max;
      if ($realtime - last_scl_fall > SDA_DELAY_MAX) begin
        fail($sformatf("SDA driven %0.1f ns after the SCL fall", $realtime - last_scl_fall));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Upset injection
  // ---------------------------------------------------------------------------

  // One copy of a triplicated register is flipped for one edge, in the middle
  // of transfers that must still complete unchanged
  localparam int UPSET_WINDOW = 4;
  localparam int TARGET_W = 34;
  localparam int SEQUENCER_W = 59;
  localparam int WINDOW_W = 6;

  logic [   TARGET_W-1:0] upset_target;
  logic [           13:0] upset_bcr;
  logic [            8:0] upset_latency;
  logic [SEQUENCER_W-1:0] upset_sequencer;
  logic [   WINDOW_W-1:0] upset_window_state;
  int                     upsets_injected;

  task automatic inject_upset();
    int which;
    which = $urandom_range(0, 4);
    @(negedge clk);
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_single = 1'b0;
    upsets_injected++;
    upset_target = u_dut.u_target.u_state.copy2_r ^
        (TARGET_W'(1) << $urandom_range(0, TARGET_W - 1));
    upset_bcr = u_dut.u_regfile.g_reg[2].u_reg.copy0_r ^ (14'd1 << $urandom_range(0, 13));
    upset_latency = u_dut.u_regfile.g_reg[6].u_reg.copy1_r ^ (9'd1 << $urandom_range(0, 8));
    upset_sequencer = u_dut.u_pulse_seq.u_state.copy0_r ^
        (SEQUENCER_W'(1) << $urandom_range(0, SEQUENCER_W - 1));
    upset_window_state = u_dut.u_cfg_master.u_state.copy1_r ^
        (WINDOW_W'(1) << $urandom_range(0, WINDOW_W - 1));
    case (which)
      0:       force u_dut.u_target.u_state.copy2_r = upset_target;
      1:       force u_dut.u_regfile.g_reg[2].u_reg.copy0_r = upset_bcr;
      2:       force u_dut.u_regfile.g_reg[6].u_reg.copy1_r = upset_latency;
      3:       force u_dut.u_pulse_seq.u_state.copy0_r = upset_sequencer;
      default: force u_dut.u_cfg_master.u_state.copy1_r = upset_window_state;
    endcase
    @(posedge clk);
    #1;
    release u_dut.u_target.u_state.copy2_r;
    release u_dut.u_regfile.g_reg[2].u_reg.copy0_r;
    release u_dut.u_regfile.g_reg[6].u_reg.copy1_r;
    release u_dut.u_pulse_seq.u_state.copy0_r;
    release u_dut.u_cfg_master.u_state.copy1_r;
  endtask

  // ---------------------------------------------------------------------------
  // Upsets of window data in flight
  // ---------------------------------------------------------------------------

  // One copy of the write word, a readback stage or the merged station value
  // is flipped while it is held for a window write. The columns must still
  // take the written value at the usual edge, and the upset must give exactly
  // one cycle of o_upset.
  localparam int FLIGHT_STAGES = 4;

  int flight_upsets[FLIGHT_STAGES];

  task automatic flip_in_flight(string name);
    string fragments[$];
    int    found    [$];
    int    index;
    bit    done;

    fragments = '{".u_cfg_master.", name};
    oq_upset_pkg::find(fragments, found);
    if (found.size() != 1) begin
      fail($sformatf("%0d window registers named %s", found.size(), name));
      return;
    end
    index        = found[0];
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_pulses = 0;
    upset_single = 1'b1;
    upsets_injected++;
    oq_upset_pkg::flip(index, $urandom_range(0, 2), $urandom_range(0, oq_upset_pkg::widths[index] - 1),
                       done);
    if (!done) begin
      fail($sformatf("%s not flipped", oq_upset_pkg::paths[index]));
    end
  endtask

  // Stage k flips at the k-th falling edge after the edge that takes the
  // write: the word waits until the merge, the readback passes its two
  // stages, and the merged value waits for the write
  task automatic window_upsets_in_flight();
    int stage;
    stage = 0;
    forever begin
      @(negedge clk);
      if (rst_n && taken_write && taken_addr inside {ADDR_MATRIX_MASK, ADDR_MATRIX_TP_ENABLE} &&
          int'(u_dut.matrix_column) < N_SP_COLS && int'(u_dut.matrix_station) < N_STATIONS) begin
        repeat (stage + 1) @(negedge clk);
        case (stage)
          0:       flip_in_flight(".u_write_data.");
          1:       flip_in_flight(($urandom_range(0, 1) == 0) ? ".u_write_data." : ".u_bank.");
          2:       flip_in_flight(($urandom_range(0, 1) == 0) ? ".u_write_data." : ".u_readback.");
          default: flip_in_flight(".u_station_data.");
        endcase
        flight_upsets[stage]++;
        stage = (stage + 1) % FLIGHT_STAGES;
      end
    end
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
      REG_TRIGGER_WINDOW,
      REG_FORMAT,
      16'h0200,
      16'h0201,
      16'h0202,
      16'h0203,
      16'h1000,
      16'h1001
  };
  oq_reg_data_t rw_mask[N_RW] = '{
      16'h0001,
      16'h0007,
      16'h3FFF,
      16'h03FF,
      16'h00FF,
      16'h00FF,
      16'h01FF,
      16'h000F,
      16'h0001,
      16'hFFFF,
      16'hFFFF,
      16'h00FF,
      16'hFFFF,
      16'h00FF,
      16'h007F
  };
  oq_reg_data_t rw_reset[N_RW] = '{
      16'd0,
      16'(N_LANES),
      16'd0,
      16'd128,
      16'd4,
      16'd4,
      16'd400,
      16'd3,
      16'd0,
      16'd0,
      16'd1,
      16'd4,
      16'd128,
      16'd0,
      16'd0
  };

  localparam int RW_FORMAT = 8;
  localparam int RW_DELAY = 9;
  localparam int RW_COUNT = 10;
  localparam int RW_WIDTH = 11;
  localparam int RW_PERIOD = 12;
  localparam int RW_COLUMN = 13;
  localparam int RW_STATION = 14;


  oq_reg_data_t model_rw[N_RW];
  oq_reg_addr_t model_pointer;

  // Pixel configuration as the specification describes it, pixel p at bit p
  logic [SP_PIXELS-1:0] model_mask[N_SP_COLS][N_STATIONS];
  logic [SP_PIXELS-1:0] model_tp[N_SP_COLS][N_STATIONS];
  oq_reg_data_t model_counter[CNT_WORDS];

  function automatic int rw_index(oq_reg_addr_t address);
    for (int i = 0; i < N_RW; i++) begin
      if (rw_address[i] == address) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit window_selected();
    return int'(model_rw[RW_COLUMN]) < N_SP_COLS && int'(model_rw[RW_STATION]) < N_STATIONS;
  endfunction

  function automatic bit in_counters(oq_reg_addr_t address);
    return address >= ADDR_COUNTER_FIRST && address <= ADDR_COUNTER_LAST;
  endfunction

  // CORRECTED_LO to DROPPED_HI act as FAST_CORRECTED and FAST_DROPPED
  function automatic oq_reg_addr_t unalias(oq_reg_addr_t address);
    if (address >= ADDR_ALIAS_FIRST && address <= ADDR_ALIAS_LAST) begin
      return ADDR_FAST_CORRECTED + (address - ADDR_ALIAS_FIRST);
    end
    return address;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < N_RW; i++) begin
      model_rw[i] = rw_reset[i];
    end
    for (int c = 0; c < N_SP_COLS; c++) begin
      for (int st = 0; st < N_STATIONS; st++) begin
        model_mask[c][st] = '0;
        model_tp[c][st]   = '0;
      end
    end
    model_pointer = '0;
  endtask

  task automatic model_write(oq_reg_addr_t address, oq_reg_data_t data);
    int index;
    int column;
    int station;
    address = unalias(address);
    index   = rw_index(address);
    column  = int'(model_rw[RW_COLUMN]);
    station = int'(model_rw[RW_STATION]);
    if (index >= 0) begin
      model_rw[index] = data & rw_mask[index];
    end else if (address == ADDR_MATRIX_MASK && window_selected()) begin
      model_mask[column][station] = data[SP_PIXELS-1:0];
    end else if (address == ADDR_MATRIX_TP_ENABLE && window_selected()) begin
      model_tp[column][station] = data[SP_PIXELS-1:0];
    end else if (in_counters(address)) begin
      model_counter[address-ADDR_COUNTER_FIRST] = data;
    end
  endtask

  // Expected value of a register that does not change during the read
  function automatic oq_reg_data_t model_read(oq_reg_addr_t address);
    int index;
    int column;
    int station;
    address = unalias(address);
    index   = rw_index(address);
    column  = int'(model_rw[RW_COLUMN]);
    station = int'(model_rw[RW_STATION]);
    if (index >= 0) begin
      return model_rw[index];
    end
    if (in_counters(address)) begin
      return model_counter[address-ADDR_COUNTER_FIRST];
    end
    case (address)
      REG_CHIP_INFO: return {8'h01, 4'h0, CHIP_ID};
      REG_STATUS: return {14'b0, per_ready, locked};
      ADDR_MATRIX_MASK: return window_selected() ? 16'(model_mask[column][station]) : '0;
      ADDR_MATRIX_TP_ENABLE: return window_selected() ? 16'(model_tp[column][station]) : '0;
      default: return '0;
    endcase
  endfunction

  // Registers whose value moves on its own
  function automatic bit is_counter(oq_reg_addr_t address);
    return address == ADDR_PULSE_STATUS;
  endfunction

  task automatic check_outputs(string where);
    if (lock_count !== model_rw[4][7:0] || unlock_count !== model_rw[5][7:0] ||
        bcr_value !== model_rw[2][13:0] || per_cfg.trigger_mode !== model_rw[0][0] ||
        per_cfg.lanes !== model_rw[1][2:0] || per_cfg.age_limit !== model_rw[3][9:0] ||
        per_cfg.trigger_latency !== model_rw[6][8:0] ||
        per_cfg.trigger_window !== model_rw[7][3:0] ||
        per_cfg.fine_time !== model_rw[RW_FORMAT][FORMAT_FINE_TIME_BIT]) begin
      fail($sformatf("%s: register outputs differ from the model", where));
    end
  endtask

  // The columns must hold what the model holds, in the port bit order
  task automatic check_matrix(string where);
    int wrong;
    wrong = 0;
    for (int c = 0; c < N_SP_COLS; c++) begin
      for (int st = 0; st < N_STATIONS; st++) begin
        for (int p = 0; p < SP_PIXELS; p++) begin
          if (column_cfg[c][st][2*p] !== model_mask[c][st][p] ||
              column_cfg[c][st][2*p+1] !== model_tp[c][st][p]) begin
            wrong++;
            if (wrong <= 4) begin
              fail($sformatf(
                   "%s: column %0d station %0d pixel %0d holds %b%b, expected %b%b",
                   where,
                   c,
                   st,
                   p,
                   column_cfg[c][st][2*p+1],
                   column_cfg[c][st][2*p],
                   model_tp[c][st][p],
                   model_mask[c][st][p]
                   ));
            end
          end
        end
      end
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
    for (int i = 0; i < N_GLOBAL; i++) begin
      words.push_back(16'($urandom()));
    end
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_MODE, words);
    check_outputs("burst write");
    reg_read(REG_CHIP_INFO, 18, data);
    check_read(REG_CHIP_INFO, data, "burst read");

    // Test-pulse settings and window selects, read across their neighbours
    words.delete();
    for (int i = 0; i < 4; i++) begin
      words.push_back(16'($urandom()));
    end
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'h0200, words);
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'h0FFF,
              '{16'($urandom()), 16'($urandom()), 16'($urandom())});
    reg_read(16'h01FE, 10, data);
    check_read(16'h01FE, data, "test-pulse registers");
    reg_read(16'h0FFE, 8, data);
    check_read(16'h0FFE, data, "matrix window");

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

    alias_access();
  endtask

  // Window writes and reads over random stations, selects out of range,
  // single halves, and the bit of a pixel found by its row and column
  task automatic window_access(int khz, int stations);
    oq_reg_data_t data         [$];
    int           column;
    int           station;
    int           row;
    int           pixel_column;
    int           bit_index;
    oq_reg_data_t mask;

    set_rate(khz);
    for (int i = 0; i < stations; i++) begin
      column = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 255) :
          $urandom_range(0, N_SP_COLS - 1);
      station = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 127) :
          $urandom_range(0, N_STATIONS - 1);
      reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_MATRIX_COLUMN, '{16'(column)});
      case ($urandom_range(
          0, 3
      ))
        0: reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_MATRIX_MASK, '{16'($urandom())});
        1: reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_MATRIX_TP_ENABLE, '{16'($urandom())});
        default:
        reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_MATRIX_STATION,
                  '{16'(station), 16'($urandom()), 16'($urandom())});
      endcase
      reg_read(ADDR_MATRIX_COLUMN, 4, data);
      check_read(ADDR_MATRIX_COLUMN, data, "window read back");
    end

    // One pixel by row and column
    row          = $urandom_range(0, N_ROWS - 1);
    pixel_column = $urandom_range(0, N_COLS - 1);
    bit_index    = (row % 4) * SP_COLS + (pixel_column % SP_COLS);
    mask         = oq_reg_data_t'(1) << bit_index;
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_MATRIX_COLUMN,
              '{16'(pixel_column / SP_COLS), 16'(row / 4), mask, 16'h0000});
    reg_read(ADDR_MATRIX_MASK, 2, data);
    check_read(ADDR_MATRIX_MASK, data, "single pixel");
    check_matrix("after window accesses");
  endtask

  // FORMAT keeps FINE_TIME alone, the image output follows every write, and a
  // bx reset clears it
  int format_set_writes;
  int format_clear_writes;

  task automatic format_access(int khz);
    oq_reg_data_t data   [$];
    oq_reg_data_t values [$];

    set_rate(khz);
    values = '{16'h0001, 16'hFFFE, 16'h8001, 16'h0000, 16'hFFFF};
    foreach (values[i]) begin
      reg_write({I2C_ADDR_HIGH, CHIP_ID}, REG_FORMAT, '{values[i]});
      if (per_cfg.fine_time !== values[i][FORMAT_FINE_TIME_BIT]) begin
        fail($sformatf("FORMAT 0x%04h written, image FINE_TIME %b", values[i], per_cfg.fine_time));
      end
      check_outputs("FORMAT write");
      reg_read(REG_FORMAT, 1, data);
      if (data[0] !== {15'b0, values[i][FORMAT_FINE_TIME_BIT]}) begin
        fail($sformatf("FORMAT 0x%04h written, read 0x%04h", values[i], data[0]));
      end
      check_read(REG_FORMAT, data, "FORMAT read back");
      if (values[i][FORMAT_FINE_TIME_BIT]) begin
        format_set_writes++;
      end else begin
        format_clear_writes++;
      end
    end

    // Read across its neighbours
    reg_read(REG_TRIGGER_WINDOW, 3, data);
    check_read(REG_TRIGGER_WINDOW, data, "FORMAT and its neighbours");

    // Set when the bx reset comes
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (per_cfg.fine_time !== 1'b0) begin
      fail("FINE_TIME still set in the image after a bx reset");
    end
    check_outputs("FORMAT after a bx reset");
    reg_read(REG_FORMAT, 1, data);
    if (data[0] !== 16'h0000) begin
      fail($sformatf("FORMAT reads 0x%04h after a bx reset", data[0]));
    end
  endtask

  // Reads and writes of the counter range through the counter bank, bursts
  // across both ends of the range included
  task automatic counter_access(int khz);
    oq_reg_data_t data  [$];
    oq_reg_data_t words [$];
    oq_reg_addr_t first;

    set_rate(khz);
    for (int i = 0; i < 3; i++) begin
      first = ADDR_COUNTER_FIRST + oq_reg_addr_t'($urandom_range(0, CNT_WORDS - 8));
      words.delete();
      for (int w = 0; w < 3; w++) begin
        words.push_back(16'($urandom()));
      end
      reg_write({I2C_ADDR_HIGH, CHIP_ID}, first, words);
      reg_read(first - oq_reg_addr_t'(1), 6, data);
      check_read(first - oq_reg_addr_t'(1), data, "counter burst");
    end
    reg_read(ADDR_COUNTER_FIRST - oq_reg_addr_t'(3), 6, data);
    check_read(ADDR_COUNTER_FIRST - oq_reg_addr_t'(3), data, "into the counter range");
    reg_read(ADDR_COUNTER_LAST - oq_reg_addr_t'(2), 5, data);
    check_read(ADDR_COUNTER_LAST - oq_reg_addr_t'(2), data, "out of the counter range");
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_COUNTER_LAST, '{16'h1357, 16'h2468});
    reg_read(ADDR_COUNTER_LAST, 2, data);
    check_read(ADDR_COUNTER_LAST, data, "write across the counter range end");
  endtask

  task automatic pulse_settings(int delay, int count, int width, int period);
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, 16'h0200,
              '{16'(delay), 16'(count), 16'(width), 16'(period)});
  endtask

  task automatic expect_busy(bit busy, string what);
    oq_reg_data_t data[$];
    reg_read(ADDR_PULSE_STATUS, 1, data);
    if (data[0] !== {15'b0, busy}) begin
      fail($sformatf("%s: PULSE_STATUS reads 0x%04h, BUSY expected %0b", what, data[0], busy));
    end
  endtask

  // Sequences started by CAL and by START, with the pulse checked against the
  // model at every crossing
  task automatic pulse_sequences(int khz);
    longint boundary;

    set_rate(khz);
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0002});
    wait_sequence_end();

    // Register start, then CAL start, with small random settings
    for (int i = 0; i < 4; i++) begin
      pulse_settings($urandom_range(0, 40), $urandom_range(1, 6), $urandom_range(1, 20),
                     $urandom_range(2, 40));
      if (i % 2 == 0) begin
        reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0001});
      end else begin
        pulse_cal();
      end
      wait_sequence_end();
    end

    // Width 0 acts as 1, a period below width + 1 acts as width + 1, and
    // a sequence of no pulses does not start
    pulse_settings(3, 4, 0, 0);
    pulse_cal();
    wait_sequence_end();
    pulse_settings(0, 3, 9, 4);
    pulse_cal();
    wait_sequence_end();
    pulse_settings(2, 0, 3, 8);
    pulse_cal();
    repeat (20) @(negedge clk);
    expect_busy(1'b0, "start with no pulses");

    // CAL inside a sequence is ignored up to its last edge and taken after it
    pulse_settings(5, 3, 2, 6);
    pulse_cal();
    repeat ($urandom_range(1, 10)) @(negedge clk);
    pulse_cal();
    boundary = sequence_end;
    cal_at_edge(boundary);
    cal_at_edge(boundary + 1);
    wait_sequence_end();

    // A long sequence is busy, ignores START, and ends on STOP
    pulse_settings(0, 1000, 5, 60);
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0001});
    expect_busy(1'b1, "long sequence");
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0001});
    pulse_settings(1, 2, 3, 4);
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0003});
    expect_busy(1'b0, "after STOP");

    // STOP with START while idle starts nothing
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0003});
    expect_busy(1'b0, "STOP with START");

    // CAL at the very edge that takes a START starts one sequence
    pulse_settings(2, 2, 2, 5);
    fork
      begin
        reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_PULSE_CONTROL, '{16'h0001});
      end
      begin
        while (!(taken_write && taken_addr == ADDR_PULSE_CONTROL)) begin
          @(negedge clk);
        end
        cal = 1'b1;
        @(negedge clk);
        cal = 1'b0;
      end
    join
    wait_sequence_end();

    // A bx reset in the middle of a sequence
    pulse_settings(10, 50, 4, 20);
    pulse_cal();
    repeat ($urandom_range(20, 400)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    expect_busy(1'b0, "after a bx reset");
    reg_read_settings();
  endtask

  task automatic reg_read_settings();
    oq_reg_data_t data[$];
    reg_read(16'h0200, 6, data);
    check_read(16'h0200, data, "test-pulse registers after reset");
  endtask

  // The fast-command words of the register range are read, and written,
  // through the counter bank at their counter addresses
  int alias_reads;

  task automatic alias_access();
    oq_reg_data_t data[$];
    reg_read(ADDR_ALIAS_FIRST - oq_reg_addr_t'(1), 6, data);
    check_read(ADDR_ALIAS_FIRST - oq_reg_addr_t'(1), data, "fast-command aliases");
    reg_write({I2C_ADDR_HIGH, CHIP_ID}, ADDR_ALIAS_FIRST + oq_reg_addr_t'(1), '{16'h1234});
    reg_read(ADDR_ALIAS_FIRST, 4, data);
    check_read(ADDR_ALIAS_FIRST, data, "fast-command aliases after a write");
    alias_reads++;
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
    reg_read(REG_MODE, N_GLOBAL, data);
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
    int expected[21];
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
        16'h0002,
        ADDR_PULSE_CONTROL,
        ADDR_PULSE_STATUS,
        ADDR_MATRIX_MASK,
        ADDR_MATRIX_TP_ENABLE,
        16'h0001,
        16'h0002,
        16'h0001,
        9,
        2,
        1,
        ADDR_COUNTER_FIRST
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
    errors           = 0;
    cycles           = 0;
    rst_n            = 1'b0;
    scl_drive        = 1'b1;
    sda_drive        = 1'b1;
    scl_spike        = 1'b0;
    sda_spike        = 1'b0;
    spiking          = 1'b0;
    locked           = 1'b0;
    per_ready        = 1'b0;
    cal              = 1'b0;
    edge_count       = 0;
    sda_delay_max    = 0.0;
    write_edge_least = 1000;
    write_edge_most  = 0;
    last_scl_fall    = 0.0;
    for (int i = 0; i < CNT_WORDS; i++) begin
      model_counter[i] = counter_initial(i);
    end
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
    window_access(1000, 40);
    window_access(100, 4);
    format_access(400);
    counter_access(1000);
    counter_access(400);
    pulse_sequences(1000);
    pulse_sequences(400);

    // The same accesses again with upsets injected meanwhile, and a test-pulse
    // sequence that must run unchanged through them
    pulse_settings(7, 40, 6, 90);
    pulse_cal();
    fork
      begin
        forever begin
          repeat ($urandom_range(100, 2000)) @(negedge clk);
          inject_upset();
        end
      end
    join_none
    basic_access(400);
    window_access(400, 8);
    counter_access(1000);
    disable fork;
    check_matrix("after upsets");

    // Window writes with one copy of their data flipped in flight
    fork
      window_upsets_in_flight();
    join_none
    window_access(1000, 12);
    disable fork;
    check_matrix("after upsets in flight");
    foreach (rates[r]) begin
      for (int i = 0; i < 3; i++) begin
        reset_mid_transfer(rates[r]);
      end
    end

    $display("acknowledges checked %0d, spikes %0d, alias accesses %0d", acks_checked,
             spikes_injected, alias_reads);
    $display("upsets injected %0d, flagged %0d", upsets_injected, upsets_flagged);
    $display("window upsets in flight by stage %p", flight_upsets);
    $display("window writes on time %0d, counter requests %0d, slowest answer %0d cycles",
             window_writes_timed, cnt_requests, cnt_slowest);
    $display("sequences %0d, starts ignored %0d, stops %0d, pulse crossings %0d",
             sequences_started, starts_ignored, stops_applied, pulse_crossings);
    $display("FORMAT writes with FINE_TIME set %0d, cleared %0d", format_set_writes,
             format_clear_writes);
    $display("latest SDA change after an SCL fall %0.1f ns", sda_delay_max);
    $display("writes taken at edge %0d to %0d at or after the SCL fall", write_edge_least,
             write_edge_most);
    if (spikes_injected == 0 || alias_reads == 0 || upsets_injected == 0 ||
        window_writes_timed == 0 || cnt_slowest != CNT_LATENCY_MAX || sequences_started == 0 ||
        starts_ignored == 0 || stops_applied == 0 || pulse_crossings == 0 ||
        flight_upsets[FLIGHT_STAGES-1] == 0 || format_set_writes == 0 ||
        format_clear_writes == 0) begin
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
