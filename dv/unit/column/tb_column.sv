// =============================================================================
// tb_column.sv : column testbench with real super-pixels
// =============================================================================

// One copy of the configuration of pixel 3 in the last station
`define UPSET_COPY dut.g_station[N_STATIONS-1].u_superpixel.g_pixel[3].u_pixel.u_config.copy2_r

module tb_column #(
    parameter int N_STATIONS = 64
);

  import oq_pkg::*;
  import sp_model_pkg::*;

  localparam int N_INPUTS = N_STATIONS * SP_PIXELS;
  localparam int LOST_W = $clog2(2 * N_INPUTS + 1);
  localparam int UPSET_W = $clog2(N_STATIONS + 2);
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int RANDOM_CROSSINGS = 4000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                            clk;
  logic                                            rst_n;
  oq_time_t                                        crossing;
  logic           [   N_INPUTS-1:0]                discriminator;
  logic           [   N_INPUTS-1:0][FINE_BITS-1:0] fine_time;
  logic                                            test_pulse;
  logic                                            cfg_we;
  logic           [  STATION_W-1:0]                cfg_station;
  logic           [2*SP_PIXELS-1:0]                cfg_data;
  logic           [2*SP_PIXELS-1:0]                cfg_rdata;
  logic                                            bus_valid;
  oq_bus_packet_t                                  bus_packet;
  logic           [     LOST_W-1:0]                lost_hits;
  logic           [    UPSET_W-1:0]                upset_inc;
  logic           [  STATION_W-1:0]                scrub_station;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  oq_column #(
      .N_STATIONS(N_STATIONS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_crossing     (crossing),
      .i_discriminator(discriminator),
      .i_fine_time    (fine_time),
      .i_test_pulse   (test_pulse),
      .i_cfg_we       (cfg_we),
      .i_cfg_station  (cfg_station),
      .i_cfg_data     (cfg_data),
      .o_cfg_rdata    (cfg_rdata),
      .i_scrub_station(scrub_station),
      .o_bus_valid    (bus_valid),
      .o_bus_packet   (bus_packet),
      .o_lost_hits    (lost_hits),
      .o_upset_inc    (upset_inc)
  );

  column_sva #(
      .N_STATIONS(N_STATIONS),
      .STATION_W (STATION_W)
  ) u_sva (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_request    (dut.request),
      .i_grant      (dut.grant),
      .i_bus_valid  (bus_valid),
      .i_bus_station(bus_packet.station)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  int cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "tb_column: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Models and stimulus state
  // ---------------------------------------------------------------------------

  sp_model                          station_model    [N_STATIONS];
  int                               token;
  int                               scrub;
  bit                               upset_pending    [N_STATIONS];
  bit                               token_upset_now;
  int                               state_upsets_now;
  int                               upsets_seen;
  int                               upsets_expected;
  int                               errors;

  int                               high_left        [  N_INPUTS];
  int                               gap              [  N_INPUTS];
  bit                               test_pulse_next;
  bit                               cfg_we_next;
  int                               cfg_station_next;
  bit      [       2*SP_PIXELS-1:0] cfg_data_next;

  int                               grants           [         $];
  int                               wait_cycles      [N_STATIONS];
  int                               longest_wait;
  int                               rises;
  int                               delivered;
  int                               lost_total;
  bit                               shadow_sample    [  N_INPUTS];
  bit                               shadow_previous  [  N_INPUTS];
  bit                               shadow_mask      [  N_INPUTS];
  bit                               shadow_tp_enable [  N_INPUTS];
  logic    [$clog2(N_STATIONS)-1:0] token_corrupted;
  logic    [                   1:0] config_corrupted;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic void fail(string what);
    errors++;
    $error("tb_column: %s", what);
  endfunction

  // Round-robin over the stations from the token position
  function automatic int expected_grant();
    for (int k = 0; k < N_STATIONS; k++) begin
      int s;
      s = (token + k) % N_STATIONS;
      if (station_model[s].request()) return s;
    end
    return -1;
  endfunction

  function automatic void check_outputs();
    int             granted;
    int             lost_sum;
    oq_bus_packet_t expected;

    granted = expected_grant();
    if (bus_valid !== (granted >= 0)) begin
      fail($sformatf("crossing %0d: bus valid %b, model grants %0d", crossing, bus_valid, granted));
    end
    if (granted >= 0) begin
      expected         = station_model[granted].packet();
      expected.station = STATION_W'(granted);
      if (bus_packet !== expected) begin
        fail($sformatf("crossing %0d: bus packet %h, model %h", crossing, bus_packet, expected));
      end
    end

    lost_sum = 0;
    for (int s = 0; s < N_STATIONS; s++) lost_sum += station_model[s].lost_hits();
    if (int'(lost_hits) != lost_sum) begin
      fail($sformatf("crossing %0d: lost hits %0d, model %0d", crossing, lost_hits, lost_sum));
    end

    if (int'(cfg_station) < N_STATIONS
        && cfg_rdata !== station_model[int'(cfg_station)].config_word()) begin
      fail($sformatf(
           "station %0d: configuration %h, model %h",
           cfg_station,
           cfg_rdata,
           station_model[int'(cfg_station)].config_word()
           ));
    end

    if (upsets_seen != upsets_expected) begin
      fail($sformatf(
           "crossing %0d: %0d upsets counted, expected %0d", crossing, upsets_seen, upsets_expected));
      upsets_seen = upsets_expected;
    end
  endfunction

  // Upsets as a counter would take them, at the clock edge
  always @(posedge clk) begin
    if (rst_n) upsets_seen += int'(upset_inc);
  end

  // ---------------------------------------------------------------------------
  // One crossing
  // ---------------------------------------------------------------------------

  task automatic tick();
    logic [N_INPUTS-1:0]                next_discriminator;
    logic [N_INPUTS-1:0][FINE_BITS-1:0] next_fine;
    int                                 granted;

    check_outputs();
    granted = expected_grant();
    lost_total += int'(lost_hits);
    if (bus_valid) begin
      grants.push_back(int'(bus_packet.station));
      delivered += int'(hit_count(bus_packet.hitmap));
    end

    // Service bound seen from outside the token ring
    for (int s = 0; s < N_STATIONS; s++) begin
      if (station_model[s].request() && s != granted) begin
        wait_cycles[s]++;
        if (wait_cycles[s] > longest_wait) longest_wait = wait_cycles[s];
        if (wait_cycles[s] >= N_STATIONS)
          fail($sformatf("station %0d waited %0d crossings", s, wait_cycles[s]));
      end else begin
        wait_cycles[s] = 0;
      end
    end

    // Random TDC values, which the models take as the pixels do
    for (int i = 0; i < N_INPUTS; i++) begin
      next_discriminator[i] = (high_left[i] > 0);
      if (high_left[i] > 0) high_left[i]--;
      next_fine[i] = FINE_BITS'($urandom);
    end

    discriminator = next_discriminator;
    fine_time     = next_fine;
    test_pulse    = test_pulse_next;
    cfg_we        = cfg_we_next;
    cfg_data      = cfg_data_next;
    if (cfg_we_next) cfg_station = STATION_W'(cfg_station_next);

    @(posedge clk);

    // Models
    for (int s = 0; s < N_STATIONS; s++) begin
      station_model[s].advance(granted == s, next_discriminator[s*SP_PIXELS+:SP_PIXELS],
                               next_fine[s*SP_PIXELS+:SP_PIXELS], test_pulse_next, int'(crossing),
                               cfg_we_next && (cfg_station_next == s), cfg_data_next);
    end
    if (granted >= 0) token = (granted + 1) % N_STATIONS;
    for (int s = 0; s < N_STATIONS; s++) begin
      if (upset_pending[s] && (s == scrub || (cfg_we_next && cfg_station_next == s))) begin
        upsets_expected++;
        upset_pending[s] = 1'b0;
      end
    end
    upsets_expected += int'(token_upset_now) + state_upsets_now;
    state_upsets_now = 0;
    scrub = (scrub + 1) % N_STATIONS;

    // Rising edges on unmasked pixels, from the driven samples
    for (int i = 0; i < N_INPUTS; i++) begin
      shadow_previous[i] = shadow_sample[i];
      shadow_sample[i]   = next_discriminator[i] || (test_pulse_next && shadow_tp_enable[i]);
    end
    if (cfg_we_next) begin
      for (int p = 0; p < SP_PIXELS; p++) begin
        shadow_mask[cfg_station_next*SP_PIXELS+p]      = cfg_data_next[2*p];
        shadow_tp_enable[cfg_station_next*SP_PIXELS+p] = cfg_data_next[2*p+1];
      end
    end
    for (int i = 0; i < N_INPUTS; i++) begin
      if (shadow_sample[i] && !shadow_previous[i] && !shadow_mask[i]) rises++;
    end

    cfg_we_next     = 1'b0;
    test_pulse_next = 1'b0;
    token_upset_now = 1'b0;
    #1;
    crossing      = crossing + 1'b1;
    scrub_station = STATION_W'(scrub);
    if (!cfg_we) cfg_station = STATION_W'($urandom % N_STATIONS);
    @(negedge clk);
  endtask

  task automatic ticks(int count);
    for (int i = 0; i < count; i++) tick();
  endtask

  task automatic drain();
    int longest;
    int guard;
    longest = 0;
    for (int i = 0; i < N_INPUTS; i++) begin
      if (high_left[i] > longest) longest = high_left[i];
    end
    ticks(longest + 20);
    guard = 0;
    while (bus_valid || expected_grant() >= 0) begin
      tick();
      guard++;
      if (guard > 4 * N_STATIONS) begin
        fail("column did not drain");
        break;
      end
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int w = 0; w < N_INPUTS; w += 32) discriminator[w+:32] = $urandom;
      for (int i = 0; i < N_INPUTS; i++) fine_time[i] = FINE_BITS'($urandom);
      test_pulse  = 1'($urandom);
      cfg_we      = 1'b0;
      cfg_station = '0;
      crossing    = '0;
      scrub_station = '0;
      @(negedge clk);
    end
    rst_n = 1'b1;
    for (int s = 0; s < N_STATIONS; s++) begin
      station_model[s].reset();
      upset_pending[s] = 1'b0;
      wait_cycles[s]   = 0;
    end
    for (int i = 0; i < N_INPUTS; i++) begin
      high_left[i]        = 0;
      gap[i]              = 0;
      shadow_sample[i]    = 1'b1;
      shadow_previous[i]  = 1'b1;
      shadow_mask[i]      = 1'b0;
      shadow_tp_enable[i] = 1'b0;
    end
    token      = 0;
    scrub      = 0;
    upsets_seen     = 0;
    upsets_expected = 0;
    rises      = 0;
    delivered  = 0;
    lost_total = 0;
    grants.delete();
  endtask

  function automatic void expect_count(int actual, int expected, string label);
    if (actual != expected) fail($sformatf("%s: %0d, expected %0d", label, actual, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Every station gets one packet ready in the same crossing, and the grants
  // must then run once round the ring from the token position
  task automatic all_request(int start_token, bit with_token_upset);
    int first;
    int guard;
    grants.delete();
    for (int s = 0; s < N_STATIONS; s++) high_left[s*SP_PIXELS+(s%SP_PIXELS)] = 1;
    guard = 0;
    while (dut.request != '1) begin
      tick();
      guard++;
      if (guard > 10) begin
        fail("all stations never requested together");
        return;
      end
    end
    expect_count(token, start_token, "all request: token position");
    first = grants.size();

    for (int k = 0; k < N_STATIONS; k++) begin
      if (with_token_upset && k == N_STATIONS / 2) begin
        // Flip one copy of the token position for one cycle
        token_corrupted = dut.u_token_ring.u_token.copy1_r ^ '1;
        force dut.u_token_ring.u_token.copy1_r = token_corrupted;
        token_upset_now = 1'b1;
        #1;
        release dut.u_token_ring.u_token.copy1_r;
      end
      tick();
    end

    expect_count(grants.size() - first, N_STATIONS, "all request: grants in N crossings");
    for (int k = 0; k < N_STATIONS && first + k < grants.size(); k++) begin
      expect_count(grants[first+k], (start_token + k) % N_STATIONS, $sformatf(
                   "all request: grant %0d", k));
    end
  endtask

  task automatic case_all_request();
    apply_reset();
    ticks(3);
    all_request(0, 1'b0);
    drain();

    // Move the token by serving one station alone, then repeat with an upset
    high_left[5*SP_PIXELS] = 2;
    drain();
    all_request(6 % N_STATIONS, 1'b1);
    drain();
    expect_count(lost_total, 0, "all request: losses");
  endtask

  task automatic case_configuration();
    bit [2*SP_PIXELS-1:0] words[N_STATIONS];
    apply_reset();

    // Bus writes, one of them into the station being scrubbed
    for (int s = 0; s < N_STATIONS; s++) begin
      words[s]         = (2 * SP_PIXELS)'($urandom);
      cfg_we_next      = 1'b1;
      cfg_station_next = (s == N_STATIONS / 2) ? scrub : s;
      cfg_data_next    = words[s];
      tick();
    end
    ticks(N_STATIONS + 2);

    // Upset in one copy of a pixel configuration, found by the scrubber
    config_corrupted = `UPSET_COPY ^ 2'b11;
    force `UPSET_COPY = config_corrupted;
    #1;
    release `UPSET_COPY;
    upset_pending[N_STATIONS-1] = 1'b1;
    ticks(N_STATIONS + 2);
    expect_count(int'(dut.station_cfg_mismatch != '0), 0, "configuration: copies after scrubbing");

    // Clear the masks again
    for (int s = 0; s < N_STATIONS; s++) begin
      cfg_we_next      = 1'b1;
      cfg_station_next = s;
      cfg_data_next    = '0;
      tick();
    end
  endtask

  // Random pulses with pile-up over the column, in light and heavy phases
  task automatic traffic(int count);
    int cluster_percent;
    cluster_percent = 20;
    for (int t = 0; t < count; t++) begin
      if (t % 400 == 0) cluster_percent = (($urandom % 3) == 0) ? 150 : 10 + ($urandom % 40);
      if (t % 1000 == 500) begin
        bit [2*SP_PIXELS-1:0] word;
        for (int p = 0; p < SP_PIXELS; p++) begin
          word[2*p]   = (($urandom % 8) == 0);
          word[2*p+1] = (($urandom % 4) == 0);
        end
        cfg_we_next      = 1'b1;
        cfg_station_next = $urandom % N_STATIONS;
        cfg_data_next    = word;
      end
      if (($urandom % 300) == 0) test_pulse_next = 1'b1;

      // Clusters per column, in hundredths per crossing
      for (int c = 0; c < 2; c++) begin
        if (($urandom % 200) < cluster_percent) begin
          int base;
          int size;
          base = $urandom % N_INPUTS;
          size = 1 + ($urandom % 4);
          for (int k = 0; k < size; k++) begin
            int i;
            i = (base + k * (1 + ($urandom % 4))) % N_INPUTS;
            if (high_left[i] == 0 && gap[i] == 0) high_left[i] = 1 + ($urandom % 16);
          end
        end
      end
      for (int i = 0; i < N_INPUTS; i++) begin
        if (high_left[i] == 1) gap[i] = 1 + ($urandom % 3);
        else if (high_left[i] == 0 && gap[i] > 0) gap[i]--;
      end
      tick();
    end
  endtask

  task automatic case_random();
    apply_reset();
    traffic(RANDOM_CROSSINGS);
    drain();

    expect_count(delivered + lost_total, rises, "random: delivered plus lost against rising edges");
    $display("tb_column: %0d stations, %0d rises, %0d delivered, %0d lost, %0d packets, wait %0d",
             N_STATIONS, rises, delivered, lost_total, grants.size(), longest_wait);
  endtask

  // One copy of a state register flipped for one cycle: counted once per
  // station in the cycle the copies disagree
  logic [1:0]  pixel_state_upset;
  logic [15:0] control_upset;

  task automatic flip_pixel_state(int station, int pixel);
    case (station)
      1: begin
        pixel_state_upset = dut.g_station[1].u_superpixel.g_pixel[0].u_pixel.u_state.copy1_r ^ 2'b01;
        force dut.g_station[1].u_superpixel.g_pixel[0].u_pixel.u_state.copy1_r = pixel_state_upset;
        #1;
        release dut.g_station[1].u_superpixel.g_pixel[0].u_pixel.u_state.copy1_r;
      end
      default: begin
        pixel_state_upset = dut.g_station[2].u_superpixel.g_pixel[1].u_pixel.u_state.copy0_r ^ 2'b10;
        force dut.g_station[2].u_superpixel.g_pixel[1].u_pixel.u_state.copy0_r = pixel_state_upset;
        #1;
        release dut.g_station[2].u_superpixel.g_pixel[1].u_pixel.u_state.copy0_r;
      end
    endcase
  endtask

  task automatic flip_control(int bit_index);
    control_upset = dut.g_station[2].u_superpixel.u_control.copy2_r;
    control_upset[bit_index] = ~control_upset[bit_index];
    force dut.g_station[2].u_superpixel.u_control.copy2_r = control_upset;
    #1;
    release dut.g_station[2].u_superpixel.u_control.copy2_r;
  endtask

  task automatic case_state_upsets();
    apply_reset();
    traffic(200);

    // Pixel state, then super-pixel control, one cycle each
    flip_pixel_state(1, 0);
    state_upsets_now = 1;
    tick();
    traffic(20);
    flip_control($urandom % 16);
    state_upsets_now = 1;
    tick();
    traffic(20);

    // A pixel state and the control of one station together count once, two
    // stations count twice
    flip_pixel_state(2, 1);
    flip_control($urandom % 16);
    state_upsets_now = 1;
    tick();
    flip_pixel_state(1, 0);
    flip_pixel_state(2, 1);
    state_upsets_now = 2;
    tick();
    traffic(20);

    // A configuration upset overwritten by the bus before the scrubber gets
    // there counts at the write
    while (scrub != 0) tick();
    config_corrupted = `UPSET_COPY ^ 2'b01;
    force `UPSET_COPY = config_corrupted;
    #1;
    release `UPSET_COPY;
    upset_pending[N_STATIONS-1] = 1'b1;
    tick();
    cfg_we_next      = 1'b1;
    cfg_station_next = N_STATIONS - 1;
    cfg_data_next    = '0;
    tick();
    expect_count(int'(upset_pending[N_STATIONS-1]), 0, "state upsets: written station");
    ticks(N_STATIONS + 2);
    drain();
    expect_count(upsets_expected, 6, "state upsets: expected count");
    expect_count(delivered + lost_total, rises, "state upsets: delivered plus lost");
  endtask

  // Reset with pulses in flight, then a write and hits as early as they can be
  task automatic case_reset_in_traffic();
    apply_reset();
    traffic(300);
    apply_reset();

    cfg_we_next      = 1'b1;
    cfg_station_next = 3;
    cfg_data_next    = (2 * SP_PIXELS)'(1);
    tick();
    high_left[3*SP_PIXELS]   = 2;
    high_left[3*SP_PIXELS+1] = 2;
    high_left[5*SP_PIXELS+2] = 2;
    tick();
    drain();

    expect_count(grants.size(), 2, "reset in traffic: packets");
    if (grants.size() == 2) begin
      expect_count(grants[0], 3, "reset in traffic: first station");
      expect_count(grants[1], 5, "reset in traffic: second station");
    end
    expect_count(delivered, rises, "reset in traffic: delivered against rising edges");
    expect_count(lost_total, 0, "reset in traffic: losses");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    for (int s = 0; s < N_STATIONS; s++) station_model[s] = new();
    errors           = 0;
    longest_wait     = 0;
    token_upset_now  = 1'b0;
    state_upsets_now = 0;
    scrub_station    = '0;
    test_pulse_next  = 1'b0;
    cfg_we_next      = 1'b0;
    cfg_station_next = 0;
    cfg_data_next    = '0;
    rst_n            = 1'b0;
    crossing         = '0;
    discriminator    = '0;
    fine_time        = '0;
    test_pulse       = 1'b0;
    cfg_we           = 1'b0;
    cfg_station      = '0;
    cfg_data         = '0;
    @(negedge clk);

    case_all_request();
    case_configuration();
    case_random();
    case_state_upsets();
    case_reset_in_traffic();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule

`undef UPSET_COPY
