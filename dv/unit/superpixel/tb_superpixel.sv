// =============================================================================
// tb_superpixel.sv : super-pixel testbench with real pixels
// =============================================================================

module tb_superpixel;

  import oq_pkg::*;
  import sp_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int RANDOM_CROSSINGS = 6000;
  localparam int TP_FIRST = SP_PIXELS - 3;
  localparam int TP_SECOND = SP_PIXELS - 2;

  // Idle pixels for spurious hitmap bits, in both super-pixel shapes
  localparam int SPARE_FIRST = SP_PIXELS / 2 + 1;
  localparam int SPARE_SECOND = SP_PIXELS / 2 + 2;

  // Share of rising edges whose TDC value is bin 0 or bin 15, in percent
  localparam int EDGE_BIN_PERCENT = 20;

  // Two-bit state and five-bit timer of each slot, the older-slot bit and the
  // waiting flag
  localparam int CONTROL_W = 16;
  localparam int SLOT_TIMEOUT = TOT_MAX + 4;
  localparam int PIXEL_STATE_W = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                            clk;
  logic                                            rst_n;
  oq_time_t                                        crossing;
  logic           [  SP_PIXELS-1:0]                discriminator;
  logic           [  SP_PIXELS-1:0][FINE_BITS-1:0] fine_time;
  logic                                            test_pulse;
  logic                                            cfg_we;
  logic           [2*SP_PIXELS-1:0]                cfg_data;
  logic           [2*SP_PIXELS-1:0]                cfg_rdata;
  logic                                            cfg_mismatch;
  logic                                            state_mismatch;
  logic                                            request;
  logic                                            grant;
  oq_bus_packet_t                                  packet;
  logic           [       HITS_W:0]                lost_hits;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  oq_superpixel dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_crossing     (crossing),
      .i_discriminator(discriminator),
      .i_fine_time    (fine_time),
      .i_test_pulse   (test_pulse),
      .i_cfg_we       (cfg_we),
      .i_cfg_data     (cfg_data),
      .o_cfg_data     (cfg_rdata),
      .o_cfg_mismatch (cfg_mismatch),
      .o_state_mismatch(state_mismatch),
      .o_request      (request),
      .i_grant        (grant),
      .o_packet       (packet),
      .o_lost_hits    (lost_hits)
  );

  // ---------------------------------------------------------------------------
  // Super-pixel and pixel assertions
  // ---------------------------------------------------------------------------

  // In the design the column holds these checks for all of its stations
  logic [SP_PIXELS-1:0] state_legal;
  logic [SP_PIXELS-1:0] busy;

  for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel_probe
    assign state_legal[p] = dut.g_pixel[p].u_pixel.state_legal;
    assign busy[p]        = dut.g_pixel[p].u_pixel.busy;
  end

  oq_station_checks #(
      .N_STATIONS(1)
  ) u_station_checks (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_request       (request),
      .i_grant         (grant),
      .i_packet_hitmap (packet.hitmap),
      .i_slot_free     (dut.slot_free),
      .i_slot_filling  (dut.slot_filling),
      .i_slot_ready    (dut.slot_ready),
      .i_slot_hitmap   (dut.slot_hitmap_r),
      .i_waiting       (dut.control.waiting),
      .i_waiting_hitmap(dut.waiting_hitmap_r),
      .i_orphan        (dut.orphan),
      .i_hit           (dut.hit),
      .i_lost          (dut.lost),
      .i_done          (dut.done),
      .i_release       (dut.release_pixel),
      .i_tot           (dut.pixel_tot),
      .i_fine          (dut.pixel_fine),
      .i_busy          (busy),
      .i_state_legal   (state_legal)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  int cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "tb_superpixel: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  sp_model                          model;
  int                               errors;
  int                               high_left       [SP_PIXELS];
  int                               gap             [SP_PIXELS];
  bit                               test_pulse_next;
  int                               grant_percent;
  bit                               cfg_we_next;
  bit             [2*SP_PIXELS-1:0] cfg_data_next;

  // Independent accounting from the driven samples
  bit                               shadow_sample   [SP_PIXELS];
  bit                               shadow_previous [SP_PIXELS];
  bit                               shadow_mask     [SP_PIXELS];
  bit                               shadow_tp_enable[SP_PIXELS];
  int                               rises;
  int                               delivered;
  int                               lost_total;
  int                               state_upsets;
  bit                               model_checks;

  // Packets seen on grants
  oq_bus_packet_t                   received        [        $];

  // TDC: the value of a rising edge at crossing T is presented in the
  // crossing after it, and any other crossing shows the background value, or
  // a random one where none is set
  bit                               driven          [SP_PIXELS];
  bit                               edge_pending    [SP_PIXELS];
  int                               edge_value      [SP_PIXELS];
  int                               edge_pick       [SP_PIXELS];
  int                               background      [SP_PIXELS];
  int                               edge_fine       [int];
  int                               fine_checked;
  int                               fine_pulse_only;
  int                               fine_bin_low;
  int                               fine_bin_high;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic void fail(string what);
    errors++;
    $error("tb_superpixel: %s", what);
  endfunction

  function automatic void check_outputs();
    oq_bus_packet_t expected;
    if (!model_checks) return;
    if (request !== model.request()) begin
      fail($sformatf("crossing %0d: request %b, model %b", crossing, request, model.request()));
    end
    if (int'(lost_hits) != model.lost_hits()) begin
      fail($sformatf(
           "crossing %0d: lost hits %0d, model %0d", crossing, lost_hits, model.lost_hits()));
    end
    expected = model.packet();
    if (model.request() && packet !== expected) begin
      fail($sformatf("crossing %0d: packet %h, model %h", crossing, packet, expected));
    end
    if (cfg_rdata !== model.config_word()) begin
      fail($sformatf("configuration %h, model %h", cfg_rdata, model.config_word()));
    end
    if (cfg_mismatch !== 1'b0) begin
      fail("configuration copies differ");
    end
  endfunction

  function automatic int edge_key(int edge_crossing, int pixel);
    return (edge_crossing % (1 << TIME_W)) * SP_PIXELS + pixel;
  endfunction

  function automatic int pick_edge_value(int pixel);
    int roll;
    if (edge_pick[pixel] >= 0) return edge_pick[pixel];
    roll = $urandom % 100;
    if (roll < EDGE_BIN_PERCENT / 2) return 0;
    if (roll < EDGE_BIN_PERCENT) return 15;
    return $urandom % 16;
  endfunction

  // Each hit of a packet against the TDC value of its own edge, or 0 where
  // the test pulse made the hit without a discriminator edge
  function automatic void check_fine(oq_bus_packet_t pkt);
    int entry;
    entry = 0;
    for (int p = 0; p < SP_PIXELS; p++) begin
      if (pkt.hitmap[p]) begin
        int key;
        int expected;
        key = edge_key(int'(pkt.crossing), p);
        expected = edge_fine.exists(key) ? edge_fine[key] : 0;
        if (!edge_fine.exists(key)) fine_pulse_only++;
        else if (expected == 0) fine_bin_low++;
        else if (expected == 15) fine_bin_high++;
        if (int'(pkt.hit_data[entry].fine) != expected) begin
          fail($sformatf(
               "crossing %0d pixel %0d: fine time %0d, TDC %0d",
               pkt.crossing,
               p,
               pkt.hit_data[entry].fine,
               expected
               ));
        end
        fine_checked++;
        entry++;
      end
    end
    for (int k = entry; k < SP_PIXELS; k++) begin
      if (pkt.hit_data[k] != '0) begin
        fail($sformatf("crossing %0d: hit data entry %0d past the hits is %h", pkt.crossing, k,
                       pkt.hit_data[k]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One crossing
  // ---------------------------------------------------------------------------

  task automatic tick();
    bit [SP_PIXELS-1:0]                next_discriminator;
    bit [SP_PIXELS-1:0][FINE_BITS-1:0] next_fine;

    check_outputs();
    lost_total += int'(lost_hits);
    state_upsets += int'(state_mismatch);

    for (int p = 0; p < SP_PIXELS; p++) begin
      next_discriminator[p] = (high_left[p] > 0);
      if (high_left[p] > 0) high_left[p]--;
    end

    // TDC values of this crossing, then the edges it samples
    for (int p = 0; p < SP_PIXELS; p++) begin
      if (edge_pending[p]) next_fine[p] = FINE_BITS'(edge_value[p]);
      else if (background[p] >= 0) next_fine[p] = FINE_BITS'(background[p]);
      else next_fine[p] = FINE_BITS'($urandom);
      edge_pending[p] = next_discriminator[p] && !driven[p];
      if (edge_pending[p]) begin
        edge_value[p] = pick_edge_value(p);
        edge_fine[edge_key(int'(crossing), p)] = edge_value[p];
      end else begin
        edge_fine.delete(edge_key(int'(crossing), p));
      end
      driven[p] = next_discriminator[p];
    end

    grant         = request && (($urandom % 100) < grant_percent);
    discriminator = next_discriminator;
    fine_time     = next_fine;
    test_pulse    = test_pulse_next;
    cfg_we        = cfg_we_next;
    cfg_data      = cfg_data_next;
    if (grant) begin
      received.push_back(packet);
      delivered += int'(hit_count(packet.hitmap));
      check_fine(packet);
    end

    @(posedge clk);
    model.advance(grant, next_discriminator, next_fine, test_pulse_next, int'(crossing),
                  cfg_we_next, cfg_data_next);

    // Shadow accounting
    for (int p = 0; p < SP_PIXELS; p++) begin
      shadow_previous[p] = shadow_sample[p];
      shadow_sample[p]   = next_discriminator[p] || (test_pulse_next && shadow_tp_enable[p]);
    end
    if (cfg_we_next) begin
      for (int p = 0; p < SP_PIXELS; p++) begin
        shadow_mask[p]      = cfg_data_next[2*p];
        shadow_tp_enable[p] = cfg_data_next[2*p+1];
      end
    end
    for (int p = 0; p < SP_PIXELS; p++) begin
      if (shadow_sample[p] && !shadow_previous[p] && !shadow_mask[p]) rises++;
    end

    cfg_we_next     = 1'b0;
    test_pulse_next = 1'b0;
    #1;
    crossing = crossing + 1'b1;
    @(negedge clk);
  endtask

  task automatic ticks(int count);
    for (int i = 0; i < count; i++) tick();
  endtask

  task automatic write_config(bit [2*SP_PIXELS-1:0] word);
    cfg_we_next   = 1'b1;
    cfg_data_next = word;
    tick();
  endtask

  // Lets the pulses end, then grants until the buffer is empty
  task automatic drain();
    int guard;
    int longest;
    grant_percent = 100;
    longest = 0;
    for (int p = 0; p < SP_PIXELS; p++) begin
      if (high_left[p] > longest) longest = high_left[p];
    end
    guard = 0;
    ticks(longest + 20);
    while (model.request() || request) begin
      tick();
      guard++;
      if (guard > 100) begin
        fail("buffer did not drain");
        break;
      end
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      discriminator = SP_PIXELS'($urandom);
      fine_time     = (SP_PIXELS * FINE_BITS)'({$urandom, $urandom});
      test_pulse    = 1'($urandom);
      cfg_we        = 1'b0;
      grant         = 1'b0;
      crossing      = '0;
      @(negedge clk);
    end
    rst_n = 1'b1;
    model.reset();
    for (int p = 0; p < SP_PIXELS; p++) begin
      shadow_sample[p]    = 1'b1;
      shadow_previous[p]  = 1'b1;
      shadow_mask[p]      = 1'b0;
      shadow_tp_enable[p] = 1'b0;
      high_left[p]        = 0;
      gap[p]              = 0;
      driven[p]           = 1'b0;
      edge_pending[p]     = 1'b0;
      edge_pick[p]        = -1;
      background[p]       = -1;
    end
    edge_fine.delete();
    received.delete();
    model_checks = 1'b1;
    state_upsets = 0;
    rises      = 0;
    delivered  = 0;
    lost_total = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed expectations
  // ---------------------------------------------------------------------------

  // ToT entries alone, in pixel order, with zeros past the hits
  function automatic bit [SP_PIXELS*TOT_BITS-1:0] pack(int values[$]);
    bit [SP_PIXELS*TOT_BITS-1:0] word;
    word = '0;
    foreach (values[i]) word[i*TOT_BITS+:TOT_BITS] = TOT_BITS'(values[i]);
    return word;
  endfunction

  function automatic bit [SP_PIXELS*TOT_BITS-1:0] tots_of(oq_hit_data_t hit_data);
    bit [SP_PIXELS*TOT_BITS-1:0] word;
    for (int k = 0; k < SP_PIXELS; k++) word[k*TOT_BITS+:TOT_BITS] = hit_data[k].tot;
    return word;
  endfunction

  function automatic void expect_fine(int index, int values[$], string label);
    oq_hit_data_t expected;
    if (index >= received.size()) return;
    expected = '0;
    foreach (values[i]) expected[i].fine = FINE_BITS'(values[i]);
    for (int k = 0; k < SP_PIXELS; k++) begin
      if (received[index].hit_data[k].fine != expected[k].fine) begin
        fail($sformatf("%s: packet %0d entry %0d fine time %0d, expected %0d", label, index, k,
                       received[index].hit_data[k].fine, expected[k].fine));
      end
    end
  endfunction

  function automatic void expect_packet(int index, int expected_crossing, bit [HITMAP_W-1:0] hitmap,
                                        int values[$], string label);
    if (index >= received.size()) begin
      fail($sformatf("%s: packet %0d missing", label, index));
      return;
    end
    if (int'(received[index].crossing) != expected_crossing || received[index].hitmap != hitmap
        || tots_of(received[index].hit_data) != pack(
            values
        )) begin
      fail($sformatf(
           "%s: packet %0d is %0d/%h/%h, expected %0d/%h/%h",
           label,
           index,
           received[index].crossing,
           received[index].hitmap,
           tots_of(received[index].hit_data),
           expected_crossing,
           hitmap,
           pack(
               values
           )
           ));
    end
  endfunction

  function automatic void expect_count(int actual, int expected, string label);
    if (actual != expected) fail($sformatf("%s: %0d, expected %0d", label, actual, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic case_single();
    int start;
    apply_reset();
    ticks(3);
    start = int'(crossing);
    high_left[2] = 3;
    high_left[6] = 1;
    drain();
    expect_count(received.size(), 1, "single: packets");
    expect_packet(0, start, HITMAP_W'((1 << 2) | (1 << 6)), {3, 1}, "single");
  endtask

  task automatic case_saturation();
    int first;
    int second;
    apply_reset();
    ticks(2);
    first = int'(crossing);
    high_left[0] = 40;
    ticks(42);
    second = int'(crossing);
    high_left[0] = 2;
    drain();
    expect_count(received.size(), 2, "saturation: packets");
    expect_packet(0, first, HITMAP_W'(1), {15}, "saturation");
    expect_packet(1, second, HITMAP_W'(1), {2}, "saturation re-arm");
  endtask

  task automatic case_high_at_reset();
    apply_reset();
    high_left[3] = 10;
    ticks(12);
    drain();
    expect_count(received.size(), 0, "high at crossing 0: packets");
    expect_count(lost_total, 0, "high at crossing 0: losses");
  endtask

  task automatic case_full_buffer();
    int time_a;
    int time_b;
    int time_c;
    int time_e;
    apply_reset();
    grant_percent = 0;
    ticks(2);

    // Two groups fill both slots
    time_a = int'(crossing);
    high_left[0] = 2;
    high_left[1] = 2;
    ticks(3);
    time_b = int'(crossing);
    high_left[2] = 1;
    ticks(3);

    // A third group waits
    time_c = int'(crossing);
    high_left[3] = 2;
    high_left[4] = 3;
    ticks(5);
    expect_count(int'(model.waiting), 1, "full buffer: waiting group");

    // A busy pixel of the waiting group rises again
    high_left[3] = 1;
    tick();
    expect_count(int'(lost_hits), 1, "full buffer: busy pixel loss");
    tick();

    // A group that rises while another waits is lost and its pixels released
    high_left[5] = 30;
    high_left[6] = 30;
    tick();
    expect_count(int'(lost_hits), 2, "full buffer: lost group");
    ticks(10);

    // Service resumes, the waiting group keeps its own time
    grant_percent = 100;
    ticks(24);

    // Pixels of the lost group hit again once they have been low
    time_e = int'(crossing);
    high_left[5] = 4;
    high_left[6] = 2;
    drain();

    expect_count(lost_total, 3, "full buffer: lost hits");
    expect_count(received.size(), 4, "full buffer: packets");
    expect_packet(0, time_a, HITMAP_W'(3), {2, 2}, "full buffer slot A");
    expect_packet(1, time_b, HITMAP_W'(4), {1}, "full buffer slot B");
    expect_packet(2, time_c, HITMAP_W'(8 | 16), {2, 3}, "full buffer waiting group");
    expect_packet(3, time_e, HITMAP_W'(32 | 64), {4, 2}, "full buffer released group");
  endtask

  task automatic case_mask_and_test_pulse();
    bit [2*SP_PIXELS-1:0] word;
    int                   start;
    apply_reset();
    word = '0;
    for (int p = 0; p < 4; p++) word[2*p] = 1'b1;
    word[2*TP_FIRST+1]  = 1'b1;
    word[2*TP_SECOND+1] = 1'b1;
    word[2*0+1]         = 1'b1;
    write_config(word);
    ticks(2);

    // Masked pixels give neither hits nor losses, even with the test pulse
    for (int p = 0; p < 4; p++) high_left[p] = 3;
    ticks(5);
    for (int p = 0; p < 4; p++) high_left[p] = 2;
    ticks(4);

    // Test pulse on the enabled pixels only
    start = int'(crossing);
    test_pulse_next = 1'b1;
    tick();
    test_pulse_next = 1'b1;
    tick();
    drain();

    expect_count(lost_total, 0, "mask: losses");
    expect_count(received.size(), 1, "test pulse: packets");
    expect_packet(0, start, HITMAP_W'((1 << TP_FIRST) | (1 << TP_SECOND)), {2, 2}, "test pulse");

    write_config('0);
    ticks(2);
  endtask

  // One copy of a self-correcting register flipped for one cycle, which must
  // leave every output as the model predicts
  logic [    CONTROL_W-1:0] control_upset;
  logic [PIXEL_STATE_W-1:0] state_upset;
  int                       upsets;

  task automatic inject_upset(int which);
    control_upset = CONTROL_W'(1 + ($urandom % ((1 << CONTROL_W) - 1)));
    state_upset   = PIXEL_STATE_W'(1 + ($urandom % 3));
    case (which)
      0: begin
        control_upset = control_upset ^ dut.u_control.copy0_r;
        force dut.u_control.copy0_r = control_upset;
        #1;
        release dut.u_control.copy0_r;
      end
      1: begin
        control_upset = control_upset ^ dut.u_control.copy2_r;
        force dut.u_control.copy2_r = control_upset;
        #1;
        release dut.u_control.copy2_r;
      end
      2: begin
        state_upset = state_upset ^ dut.g_pixel[0].u_pixel.u_state.copy1_r;
        force dut.g_pixel[0].u_pixel.u_state.copy1_r = state_upset;
        #1;
        release dut.g_pixel[0].u_pixel.u_state.copy1_r;
      end
      default: begin
        state_upset = state_upset ^ dut.g_pixel[SP_PIXELS-1].u_pixel.u_state.copy0_r;
        force dut.g_pixel[SP_PIXELS-1].u_pixel.u_state.copy0_r = state_upset;
        #1;
        release dut.g_pixel[SP_PIXELS-1].u_pixel.u_state.copy0_r;
      end
    endcase
    upsets++;
  endtask

  // Random pulses with pile-up, clusters and service that changes by phase
  task automatic traffic(int count);
    for (int t = 0; t < count; t++) begin
      if (t % 500 == 0) begin
        grant_percent = 10 + ($urandom % 91);
      end
      if (t % 1500 == 750) begin
        bit [2*SP_PIXELS-1:0] word;
        word = '0;
        for (int p = 0; p < SP_PIXELS; p++) begin
          word[2*p]   = (($urandom % 8) == 0);
          word[2*p+1] = (($urandom % 4) == 0);
        end
        cfg_we_next   = 1'b1;
        cfg_data_next = word;
      end
      if (($urandom % 200) == 0) test_pulse_next = 1'b1;

      // Clusters start together, single pixels on their own
      if (($urandom % 6) == 0) begin
        int base;
        int size;
        base = $urandom % SP_PIXELS;
        size = 1 + ($urandom % 4);
        for (int k = 0; k < size; k++) begin
          int p;
          p = (base + k * (1 + ($urandom % 3))) % SP_PIXELS;
          if (high_left[p] == 0 && gap[p] == 0) high_left[p] = 1 + ($urandom % 18);
        end
      end
      for (int p = 0; p < SP_PIXELS; p++) begin
        if (high_left[p] == 0 && gap[p] == 0 && ($urandom % 90) == 0)
          high_left[p] = 1 + ($urandom % 6);
        if (high_left[p] == 1) gap[p] = 1 + ($urandom % 3);
        else if (high_left[p] == 0 && gap[p] > 0) gap[p]--;
      end
      if (($urandom % 40) == 0) inject_upset($urandom % 4);
      tick();
    end
  endtask

  task automatic case_random();
    int waited;
    int groups_lost;
    int busy_lost;
    int saturated;
    int both_ready;

    apply_reset();
    fine_checked    = 0;
    fine_pulse_only = 0;
    fine_bin_low    = 0;
    fine_bin_high   = 0;
    waited      = model.count_waited;
    groups_lost = model.count_lost_group;
    busy_lost   = model.count_lost_busy;
    saturated   = model.count_saturated;
    both_ready  = model.count_both_ready;
    traffic(RANDOM_CROSSINGS);
    drain();

    expect_count(delivered + lost_total, rises, "random: delivered plus lost against rising edges");
    if (upsets == 0) fail("random: no upset was injected");
    expect_count(state_upsets, upsets, "random: state upsets reported");
    waited      = model.count_waited - waited;
    groups_lost = model.count_lost_group - groups_lost;
    busy_lost   = model.count_lost_busy - busy_lost;
    saturated   = model.count_saturated - saturated;
    both_ready  = model.count_both_ready - both_ready;
    if (waited == 0 || groups_lost == 0 || busy_lost == 0
        || saturated == 0 || both_ready == 0) begin
      fail($sformatf(
           "random: a case was never reached (%0d %0d %0d %0d %0d)",
           waited,
           groups_lost,
           busy_lost,
           saturated,
           both_ready
           ));
    end
    if (fine_pulse_only == 0 || fine_bin_low == 0 || fine_bin_high == 0) begin
      fail($sformatf(
           "random: a fine-time case was never reached (%0d %0d %0d)",
           fine_pulse_only,
           fine_bin_low,
           fine_bin_high
           ));
    end
    $display("tb_superpixel: %0d rises, %0d delivered, %0d lost, %0d packets, %0d waits, %0d lost",
             rises, delivered, lost_total, received.size(), waited, groups_lost);
    $display("tb_superpixel: %0d fine times, %0d from the test pulse alone, %0d in bin 0, %0d in bin 15",
             fine_checked, fine_pulse_only, fine_bin_low, fine_bin_high);
  endtask

  // ---------------------------------------------------------------------------
  // Hitmap upsets
  // ---------------------------------------------------------------------------

  // A flipped hitmap bit is packet data: the model no longer applies, and the
  // checks are that no slot or pixel is held and every rising edge is either
  // delivered or counted lost
  logic [1:0][HITMAP_W-1:0] slot_hitmap_upset;
  logic      [HITMAP_W-1:0] waiting_hitmap_upset;

  task automatic flip_slot_hitmap(int slot, int pixel);
    slot_hitmap_upset = dut.slot_hitmap_r;
    if (pixel < 0) slot_hitmap_upset[slot] = '0;
    else slot_hitmap_upset[slot][pixel] = ~slot_hitmap_upset[slot][pixel];
    force dut.slot_hitmap_r = slot_hitmap_upset;
    #1;
    release dut.slot_hitmap_r;
  endtask

  task automatic flip_waiting_hitmap(int pixel);
    waiting_hitmap_upset = dut.waiting_hitmap_r;
    waiting_hitmap_upset[pixel] = ~waiting_hitmap_upset[pixel];
    force dut.waiting_hitmap_r = waiting_hitmap_upset;
    #1;
    release dut.waiting_hitmap_r;
  endtask

  // Grants until the super-pixel has been idle for a while
  task automatic drain_unchecked(string label);
    int guard;
    grant_percent = 100;
    guard = 0;
    ticks(SLOT_TIMEOUT + 20);
    while (request) begin
      tick();
      guard++;
      if (guard > 100) begin
        fail($sformatf("%s: buffer did not drain", label));
        break;
      end
    end
    if (dut.control.slot != '0 || dut.control.waiting || dut.done != '0) begin
      fail($sformatf("%s: slot, waiting group or pixel still held", label));
    end
    expect_count(delivered + lost_total, rises, {label, ": delivered plus lost"});
  endtask

  task automatic case_hitmap_upsets();
    int start;
    int waited;

    // Spurious bit of an idle pixel in a filling slot: the slot times out
    apply_reset();
    model_checks = 1'b0;
    ticks(2);
    start = int'(crossing);
    high_left[0] = 10;
    ticks(3);
    flip_slot_hitmap(0, 5);
    waited = 0;
    while (!request && waited < 40) begin
      tick();
      waited++;
    end
    if (waited < 8 || waited > SLOT_TIMEOUT) begin
      fail($sformatf("spurious slot bit: packet after %0d crossings", waited));
    end
    tick();
    high_left[5] = 2;
    drain_unchecked("spurious slot bit");
    expect_count(received.size(), 2, "spurious slot bit: packets");
    expect_packet(0, start, HITMAP_W'(1), {10}, "spurious slot bit");
    expect_count(lost_total, 0, "spurious slot bit: losses");

    // Cleared bit of a counting pixel: that pixel becomes an orphan
    apply_reset();
    model_checks = 1'b0;
    ticks(2);
    start = int'(crossing);
    high_left[0] = 3;
    high_left[1] = 3;
    ticks(2);
    flip_slot_hitmap(0, 1);
    ticks(10);
    high_left[1] = 2;
    drain_unchecked("cleared slot bit");
    expect_count(received.size(), 2, "cleared slot bit: packets");
    expect_packet(0, start, HITMAP_W'(1), {3}, "cleared slot bit");
    expect_count(lost_total, 1, "cleared slot bit: losses");

    // Empty hitmap: the slot frees without a packet
    apply_reset();
    model_checks = 1'b0;
    ticks(2);
    high_left[2] = 5;
    ticks(2);
    flip_slot_hitmap(0, -1);
    ticks(10);
    start = int'(crossing);
    high_left[2] = 1;
    drain_unchecked("empty slot hitmap");
    expect_count(received.size(), 1, "empty slot hitmap: packets");
    expect_packet(0, start, HITMAP_W'(4), {1}, "empty slot hitmap");
    expect_count(lost_total, 1, "empty slot hitmap: losses");

    // Spurious and cleared bits in the waiting group
    for (int cleared = 0; cleared < 2; cleared++) begin
      int time_c;
      apply_reset();
      model_checks  = 1'b0;
      grant_percent = 0;
      ticks(2);
      high_left[0] = 2;
      ticks(3);
      high_left[1] = 1;
      ticks(3);
      time_c = int'(crossing);
      high_left[3] = 2;
      high_left[4] = 3;
      ticks(2);
      if (!dut.control.waiting) fail("waiting hitmap: no waiting group");
      flip_waiting_hitmap(cleared ? 4 : SPARE_FIRST);
      ticks(4);
      grant_percent = 100;
      ticks(SLOT_TIMEOUT + 10);
      high_left[4] = 2;
      drain_unchecked(cleared ? "cleared waiting bit" : "spurious waiting bit");
      expect_count(received.size(), 4, "waiting hitmap: packets");
      expect_packet(2, time_c, HITMAP_W'(cleared ? 8 : 8 | 16), cleared ? {2} : {2, 3},
                    "waiting hitmap: waiting group");
      expect_count(lost_total, cleared, "waiting hitmap: losses");
    end
  endtask

  // Reset with pulses in flight, then a write and a hit as early as they can be
  task automatic case_reset_in_traffic();
    bit [2*SP_PIXELS-1:0] word;
    apply_reset();
    traffic(300);
    apply_reset();
    grant_percent = 100;

    word          = '0;
    word[2*0]     = 1'b1;
    write_config(word);
    high_left[0] = 2;
    high_left[1] = 2;
    tick();
    drain();

    expect_count(received.size(), 1, "reset in traffic: packets");
    expect_packet(0, 1, HITMAP_W'(2), {2}, "reset in traffic: first hit");
    expect_count(lost_total, 0, "reset in traffic: losses");
    expect_count(delivered, rises, "reset in traffic: delivered against rising edges");
  endtask

  // ---------------------------------------------------------------------------
  // Both slots opened at once
  // ---------------------------------------------------------------------------

  // Slot 1 holds the older group and slot 0 a ready packet when an upset
  // empties slot 1 in the cycle that slot 0 is granted. Both slots free
  // together while a group waits, and a new group in the next crossing takes
  // slot 1 beside the waiting group in slot 0, which must become the older.
  // The two groups fall in the same crossing, so the packer takes the older
  // first. With timeout set, spurious bits hold both slots to the timeout.
  localparam int BOTH_OPEN_TRIES = 3;

  task automatic case_both_slots_open(bit timeout);
    int time_first;
    int time_second;
    int time_waiting;
    int time_new;
    int tot_waiting;
    bit both_opened;

    both_opened = 1'b0;
    for (int delay = 0; delay < BOTH_OPEN_TRIES && !both_opened; delay++) begin
      apply_reset();
      model_checks  = 1'b0;
      grant_percent = 0;
      ticks(2);

      // Slot 0 opens and is sent while slot 1 fills
      time_first   = int'(crossing);
      high_left[0] = 1;
      tick();
      high_left[1] = 14;
      ticks(3);
      grant_percent = 100;
      tick();
      grant_percent = 0;

      // Slot 0 opens again, now the younger, and a third group waits
      time_second   = int'(crossing);
      high_left[4]  = 1;
      ticks(3);
      time_waiting = int'(crossing);
      high_left[2] = 8;
      ticks(2);
      if (!dut.control.waiting || dut.control.slot != {2'd1, 2'd2} || !dut.control.older) begin
        fail("both slots open: no waiting group beside a ready slot and an older filling slot");
      end

      // Slot 1 empties as slot 0 is granted, with the new group's hit. The
      // waiting group's pixel falls with it.
      time_new = int'(crossing);
      high_left[3] = 1;
      high_left[2] = 1;
      tot_waiting = time_new - time_waiting + 1;
      ticks(delay);
      flip_slot_hitmap(1, -1);
      grant_percent = 100;
      tick();
      grant_percent = 0;
      tick();
      both_opened = (dut.control.slot == {2'd1, 2'd1}) && !dut.control.waiting;
    end
    if (!both_opened) begin
      fail("both slots open: the waiting and the new group never opened together");
      return;
    end
    if (dut.control.older !== 1'b0 || dut.slot_hitmap_r[0] != HITMAP_W'(4)) begin
      fail($sformatf(
           "both slots open: older slot %b, slot 0 hitmap %h, expected the waiting group",
           dut.control.older,
           dut.slot_hitmap_r[0]
           ));
    end

    if (timeout) begin
      flip_slot_hitmap(0, SPARE_FIRST);
      flip_slot_hitmap(1, SPARE_SECOND);
    end
    grant_percent = 100;
    drain_unchecked("both slots open");
    expect_count(received.size(), 4, "both slots open: packets");
    expect_packet(0, time_first, HITMAP_W'(1), {1}, "both slots open: first group");
    expect_packet(1, time_second, HITMAP_W'(16), {1}, "both slots open: second group");
    expect_packet(2, time_waiting, HITMAP_W'(4), {tot_waiting}, "both slots open: waiting group");
    expect_packet(3, time_new, HITMAP_W'(8), {1}, "both slots open: new group");
    expect_count(lost_total, 1, "both slots open: losses");
  endtask

  // ---------------------------------------------------------------------------
  // Fine time
  // ---------------------------------------------------------------------------

  // Bins 0 and 15 of the TDC, each against a fixed value on the port at every
  // other crossing, and a third pixel with random values around its edge
  task automatic case_fine_capture();
    int start;
    apply_reset();
    ticks(2);
    background[2] = 5;
    edge_pick[2]  = 15;
    background[5] = 15;
    edge_pick[5]  = 0;
    edge_pick[7]  = 9;
    start         = int'(crossing);
    high_left[2]  = 3;
    high_left[5]  = 2;
    high_left[7]  = 1;
    drain();
    expect_count(received.size(), 1, "fine capture: packets");
    expect_packet(0, start, HITMAP_W'((1 << 2) | (1 << 5) | (1 << 7)), {3, 2, 1}, "fine capture");
    expect_fine(0, {15, 0, 9}, "fine capture");
  endtask

  // Pixels hit again while busy, in the waiting group and in a filling slot,
  // keep the fine time of their pending hit
  task automatic case_fine_busy_hold();
    int time_a;
    int time_b;
    int time_c;
    int time_d;
    apply_reset();
    grant_percent = 0;
    ticks(2);

    // Both slots taken, then a waiting group
    time_a       = int'(crossing);
    edge_pick[0] = 7;
    edge_pick[1] = 8;
    high_left[0] = 2;
    high_left[1] = 2;
    ticks(3);
    time_b       = int'(crossing);
    edge_pick[2] = 3;
    high_left[2] = 1;
    ticks(3);
    time_c       = int'(crossing);
    edge_pick[3] = 11;
    edge_pick[4] = 0;
    high_left[3] = 2;
    high_left[4] = 3;
    ticks(5);
    expect_count(int'(model.waiting), 1, "fine busy hold: waiting group");

    // Lost edges of the waiting pixels
    edge_pick[3] = 2;
    high_left[3] = 1;
    tick();
    expect_count(int'(lost_hits), 1, "fine busy hold: first lost edge");
    ticks(2);
    edge_pick[4] = 15;
    high_left[4] = 2;
    tick();
    expect_count(int'(lost_hits), 1, "fine busy hold: second lost edge");
    ticks(3);

    // A slot filling behind a long ToT, with a done pixel hit again
    grant_percent = 100;
    ticks(6);
    grant_percent = 0;
    time_d        = int'(crossing);
    edge_pick[5]  = 6;
    edge_pick[6]  = 13;
    high_left[5]  = 1;
    high_left[6]  = 12;
    ticks(4);
    edge_pick[5]  = 10;
    high_left[5]  = 1;
    tick();
    expect_count(int'(lost_hits), 1, "fine busy hold: lost edge in a filling slot");
    drain();

    expect_count(lost_total, 3, "fine busy hold: lost hits");
    expect_count(received.size(), 4, "fine busy hold: packets");
    expect_packet(0, time_a, HITMAP_W'(3), {2, 2}, "fine busy hold slot A");
    expect_fine(0, {7, 8}, "fine busy hold slot A");
    expect_packet(1, time_b, HITMAP_W'(4), {1}, "fine busy hold slot B");
    expect_fine(1, {3}, "fine busy hold slot B");
    expect_packet(2, time_c, HITMAP_W'(8 | 16), {2, 3}, "fine busy hold waiting group");
    expect_fine(2, {11, 0}, "fine busy hold waiting group");
    expect_packet(3, time_d, HITMAP_W'(32 | 64), {1, 12}, "fine busy hold filling slot");
    expect_fine(3, {6, 13}, "fine busy hold filling slot");
  endtask

  // A test-pulse hit without a discriminator edge takes 0 whatever the TDC
  // port shows, one whose discriminator rises with the pulse keeps the TDC
  // value, and so does a real hit on a pixel without the pulse
  task automatic case_fine_test_pulse();
    bit [2*SP_PIXELS-1:0] word;
    int                   start;
    apply_reset();
    word        = '0;
    word[2*1+1] = 1'b1;
    word[2*2+1] = 1'b1;
    write_config(word);
    ticks(2);

    background[1]   = 9;
    edge_pick[2]    = 13;
    edge_pick[3]    = 6;
    start           = int'(crossing);
    high_left[2]    = 2;
    high_left[3]    = 1;
    test_pulse_next = 1'b1;
    tick();
    test_pulse_next = 1'b1;
    tick();
    drain();

    expect_count(lost_total, 0, "fine test pulse: losses");
    expect_count(received.size(), 1, "fine test pulse: packets");
    expect_packet(0, start, HITMAP_W'(2 | 4 | 8), {2, 2, 1}, "fine test pulse");
    expect_fine(0, {0, 13, 6}, "fine test pulse");

    write_config('0);
    ticks(2);
  endtask

  // Every pixel at once, then the first and last pixels alone, with the
  // entries past the hits zero
  task automatic case_fine_packing();
    int start;
    int tots[$];
    int fines[$];
    apply_reset();
    ticks(2);
    start = int'(crossing);
    for (int p = 0; p < SP_PIXELS; p++) begin
      high_left[p] = 1 + (p % 15);
      edge_pick[p] = (7 * p + 3) % 16;
      tots.push_back(1 + (p % 15));
      fines.push_back((7 * p + 3) % 16);
    end
    drain();
    expect_count(received.size(), 1, "fine packing: full packets");
    expect_packet(0, start, '1, tots, "fine packing: full");
    expect_fine(0, fines, "fine packing: full");

    apply_reset();
    ticks(2);
    start                  = int'(crossing);
    edge_pick[1]           = 14;
    edge_pick[SP_PIXELS-1] = 1;
    high_left[1]           = 4;
    high_left[SP_PIXELS-1] = 2;
    drain();
    expect_count(received.size(), 1, "fine packing: sparse packets");
    expect_packet(0, start, HITMAP_W'((1 << 1) | (1 << (SP_PIXELS - 1))), {4, 2},
                  "fine packing: sparse");
    expect_fine(0, {14, 1}, "fine packing: sparse");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  string case_name;

  initial begin
    model           = new();
    errors          = 0;
    grant_percent   = 100;
    test_pulse_next = 1'b0;
    cfg_we_next     = 1'b0;
    cfg_data_next   = '0;
    rst_n           = 1'b0;
    crossing        = '0;
    discriminator   = '0;
    fine_time       = '0;
    test_pulse      = 1'b0;
    cfg_we          = 1'b0;
    cfg_data        = '0;
    grant           = 1'b0;
    @(negedge clk);

    // Cases run alone
    if ($value$plusargs("case=%s", case_name)) begin
      case (case_name)
        "both_open":    case_both_slots_open(1'b0);
        "both_timeout": case_both_slots_open(1'b1);
        default:        fail($sformatf("unknown case %s", case_name));
      endcase
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d mismatches", errors);
      $finish;
    end

    case_single();
    case_saturation();
    case_high_at_reset();
    case_full_buffer();
    case_mask_and_test_pulse();
    case_random();
    case_reset_in_traffic();
    case_hitmap_upsets();
    case_fine_capture();
    case_fine_busy_hold();
    case_fine_test_pulse();
    case_fine_packing();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
