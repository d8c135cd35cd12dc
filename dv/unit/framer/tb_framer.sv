// =============================================================================
// tb_framer.sv : framer testbench with lane receivers and merge
// =============================================================================

`timescale 1ns / 1ps

module tb_framer;
  import oq_pkg::*;
  import oq_lane_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real CLK_PERIOD   = 2.6;
  localparam int  WINDOW       = 16;
  localparam int  MAX_XINGS    = 20000;
  localparam int  TIME_MOD     = 1 << TIME_W;
  localparam int  LABEL_MOD    = 1 << LABEL_W;
  localparam int  BCR_VALUE    = 5;
  localparam int  DRAIN_CYCLES = 4000;

  // Scenario knobs, set from the scenario name
  string scenario;
  int    crossings;
  int    xing_period;
  int    mean_packets;
  int    lanes_start;
  int    lanes_change_at;
  int    lanes_change_to;
  int    late_percent;
  int    gap_percent;
  int    full_percent;
  int    big_at;
  int    big_packets;
  int    stall_percent;
  int    start_time;
  int    watchdog;
  int    bcr_at[$];
  int    ecr_at[$];
  int    restart_at;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic [LANES_W-1:0] lanes;
  logic               valid;
  oq_out_t            data;
  logic               ready;
  oq_time_t           released;
  logic               released_valid;
  logic               released_restart;
  logic               xing_valid;
  oq_xing_t           xing;
  logic [LANE_W-1:0]  lane_data[N_LANES];
  oq_lane_state_e     lane_state[N_LANES];

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  oq_framer u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_lanes           (lanes),
    .i_trigger_mode    (1'b0),
    .i_valid           (valid),
    .i_data            (data),
    .o_ready           (ready),
    .i_released        (released),
    .i_released_valid  (released_valid),
    .i_released_restart(released_restart),
    .i_xing_valid      (xing_valid),
    .i_xing            (xing),
    .o_lane_data       (lane_data),
    .o_lane_state      (lane_state)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and error count
  // ---------------------------------------------------------------------------

  int  cycles;
  int  errors;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing timeline (model of the fast-command records)
  // ---------------------------------------------------------------------------

  // Index n counts crossings from the start of the test and never wraps
  int  xing_time[MAX_XINGS];
  int  xing_label[MAX_XINGS];
  int  xing_epoch[MAX_XINGS];
  bit  xing_bcr[MAX_XINGS];
  bit  xing_ecr[MAX_XINGS];
  bit  xing_restart[MAX_XINGS];
  int  now_index;

  function automatic void build_timeline();
    for (int n = 0; n < MAX_XINGS; n++) begin
      xing_bcr[n]     = 1'b0;
      xing_ecr[n]     = 1'b0;
      xing_restart[n] = (n == restart_at);
    end
    foreach (bcr_at[i]) xing_bcr[bcr_at[i]] = 1'b1;
    foreach (ecr_at[i]) xing_ecr[ecr_at[i]] = 1'b1;
    for (int n = 0; n < MAX_XINGS; n++) begin
      if (n == 0) begin
        xing_time[n]  = start_time;
        xing_label[n] = start_time;
        xing_epoch[n] = 0;
      end else begin
        xing_time[n]  = xing_restart[n] ? 0 : (xing_time[n-1] + 1) % TIME_MOD;
        xing_label[n] = xing_restart[n] ? 0 : (xing_label[n-1] + 1) % LABEL_MOD;
        xing_epoch[n] = xing_epoch[n-1];
        if (xing_bcr[n] || xing_ecr[n] || xing_restart[n]) xing_epoch[n] = (xing_epoch[n] + 1) % 4;
      end
      if (xing_bcr[n]) xing_label[n] = BCR_VALUE;
    end
  endfunction

  function automatic bit is_boundary(int n);
    return (n == 0) || xing_bcr[n] || xing_ecr[n] || xing_restart[n];
  endfunction

  task automatic drive_crossings();
    forever begin
      repeat (xing_period - 1) @(negedge clk);
      xing_valid <= 1'b1;
      xing       <= '0;
      xing.crossing <= oq_time_t'(xing_time[now_index]);
      xing.label    <= oq_label_t'(xing_label[now_index]);
      xing.bcr      <= xing_bcr[now_index];
      xing.ecr      <= xing_ecr[now_index];
      xing.restart  <= xing_restart[now_index];
      @(negedge clk);
      xing_valid <= 1'b0;
      now_index++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected crossings
  // ---------------------------------------------------------------------------

  oq_rx_crossing expected[$];
  oq_rx_crossing special[$];
  longint        sent_hits;
  longint        sent_packets;
  int            sent_units;
  int            specials_across;

  function automatic oq_rx_packet random_packet(bit full);
    oq_rx_packet packet;
    int hits;
    int roll;
    packet         = new();
    packet.column  = $urandom_range(0, N_SP_COLS - 1);
    packet.station = $urandom_range(0, N_STATIONS - 1);
    if (full) begin
      packet.hitmap = 16'((1 << HITMAP_W) - 1);
    end else begin
      roll = $urandom_range(0, 99);
      hits = (roll < 35) ? 1 : (roll < 65) ? 2 : (roll < 85) ? 3 : (roll < 95) ? 4
           : $urandom_range(5, HITMAP_W);
      packet.hitmap = '0;
      while ($countones(packet.hitmap) < hits) begin
        packet.hitmap[$urandom_range(0, HITMAP_W - 1)] = 1'b1;
      end
    end
    for (int i = 0; i < HITMAP_W; i++) begin
      if (packet.hitmap[i]) packet.tot.push_back($urandom_range(1, TOT_MAX));
    end
    return packet;
  endfunction

  function automatic oq_record_t packet_record(oq_rx_packet packet, int time_value);
    oq_record_t record;
    record          = '0;
    record.kind     = REC_PACKET;
    record.column   = COL_W'(packet.column);
    record.station  = STATION_W'(packet.station);
    record.crossing = oq_time_t'(time_value);
    record.hitmap   = HITMAP_W'(packet.hitmap);
    foreach (packet.tot[i]) record.tot[TOT_BITS*i+:TOT_BITS] = TOT_BITS'(packet.tot[i]);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Sorted stream driver
  // ---------------------------------------------------------------------------

  // Inputs change on the falling edge, where o_ready already holds the value
  // that the next rising edge samples
  task automatic send_record(oq_record_t record, bit start, bit finish, bit late);
    while ($urandom_range(0, 99) < stall_percent) @(negedge clk);
    valid               = 1'b1;
    data                       = '0;
    data.kind                  = OUT_RECORD;
    data.sorted.record         = record;
    data.sorted.crossing_start = start;
    data.sorted.crossing_end   = finish;
    data.sorted.late           = late;
    while (!ready) @(negedge clk);
    @(negedge clk);
    valid = 1'b0;
    data  = oq_out_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  task automatic send_crossing(oq_rx_crossing crossing, int time_value);
    foreach (crossing.packets[i]) begin
      send_record(packet_record(crossing.packets[i], time_value), i == 0,
                  i == crossing.packets.size() - 1, 1'b0);
      sent_hits += crossing.packets[i].hits();
      sent_packets++;
    end
    sent_units++;
  endtask

  // A late or gap record refers to a crossing after the second newest
  // boundary that the released crossing has passed, where the label queue can
  // still convert it
  task automatic send_special(int released_index, int boundary_index, int newest_boundary);
    oq_rx_crossing crossing;
    int first;
    int index;
    first            = (released_index - 40 > boundary_index) ? released_index - 40 : boundary_index;
    index            = $urandom_range(first, released_index);
    if (index < newest_boundary) specials_across++;
    crossing         = new();
    crossing.epoch   = xing_epoch[index];
    crossing.label   = xing_label[index];
    if ($urandom_range(0, late_percent + gap_percent - 1) < late_percent) begin
      crossing.late = 1'b1;
      crossing.packets.push_back(random_packet(1'b0));
      send_record(packet_record(crossing.packets[0], xing_time[index]), 1'b1, 1'b1, 1'b1);
      sent_hits += crossing.packets[0].hits();
      sent_packets++;
    end else begin
      crossing.gap         = 1'b1;
      crossing.gap_column  = $urandom_range(0, N_SP_COLS - 1);
      crossing.gap_packets = $urandom_range(1, 65535);
      crossing.gap_hits    = $urandom_range(1, 65535);
      send_record(make_gap(COL_W'(crossing.gap_column), oq_time_t'(xing_time[index]),
                           GAP_COUNT_W'(crossing.gap_packets), GAP_COUNT_W'(crossing.gap_hits)),
                  1'b1, 1'b1, 1'b0);
    end
    special.push_back(crossing);
    sent_units++;
  endtask

  task automatic run_sorter();
    int boundary_index;
    int previous_boundary;
    int count;
    oq_rx_crossing crossing;
    boundary_index    = 0;
    previous_boundary = 0;
    for (int n = 0; n < crossings; n++) begin
      // the old time base drains at once after a restart
      while (now_index < n + WINDOW && !(restart_at > n && now_index > restart_at)) begin
        @(negedge clk);
      end
      if (n == restart_at) begin
        released         <= oq_time_t'((TIME_MOD - WINDOW) % TIME_MOD);
        released_valid   <= 1'b1;
        released_restart <= 1'b1;
        @(negedge clk);
        released_restart <= 1'b0;
      end
      if (late_percent + gap_percent > 0 && n > 0 && n != restart_at &&
          $urandom_range(0, 99) < late_percent + gap_percent) begin
        send_special(n - 1, previous_boundary, boundary_index);
      end

      // the lane count changes between crossings, with traffic on both sides
      if (n == lanes_change_at) lanes <= LANES_W'(lanes_change_to);

      crossing       = new();
      crossing.epoch = xing_epoch[n];
      crossing.label = xing_label[n];
      count          = (n == big_at) ? big_packets : $urandom_range(0, 2 * mean_packets);
      for (int i = 0; i < count; i++) begin
        crossing.packets.push_back(random_packet((n == big_at) || ($urandom_range(0, 99) < full_percent)));
      end
      if (count != 0) begin
        send_crossing(crossing, xing_time[n]);
        expected.push_back(crossing);
      end
      if (is_boundary(n)) begin
        previous_boundary = xing_restart[n] ? n : boundary_index;
        boundary_index    = n;
      end
      released       <= oq_time_t'(xing_time[n]);
      released_valid <= 1'b1;
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Receivers and checks
  // ---------------------------------------------------------------------------

  oq_lane_rx    rx[];
  oq_lane_merge merge;
  int           checked_normal;
  int           checked_special;
  longint       received_hits;

  function automatic bit same_crossing(oq_rx_crossing got, oq_rx_crossing want);
    if (got.epoch != want.epoch || got.label != want.label || got.late != want.late ||
        got.gap != want.gap || got.packets.size() != want.packets.size()) begin
      return 1'b0;
    end
    if (got.gap && (got.gap_column != want.gap_column || got.gap_packets != want.gap_packets ||
                    got.gap_hits != want.gap_hits)) begin
      return 1'b0;
    end
    foreach (want.packets[i]) begin
      if (got.packets[i].column != want.packets[i].column ||
          got.packets[i].station != want.packets[i].station ||
          got.packets[i].hitmap != want.packets[i].hitmap ||
          got.packets[i].tot != want.packets[i].tot) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void check_merged();
    oq_rx_crossing got;
    bit found;
    while (merge.merged.size() != 0) begin
      got = merge.merged.pop_front();
      received_hits += got.hits();
      if (got.late || got.gap) begin
        found = 1'b0;
        foreach (special[i]) begin
          if (!found && same_crossing(got, special[i])) begin
            special.delete(i);
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("unexpected special crossing: %s", got.sprint()));
        checked_special++;
      end else if (expected.size() == 0) begin
        fail($sformatf("crossing beyond those sent: %s", got.sprint()));
      end else begin
        if (!same_crossing(got, expected[0])) begin
          fail($sformatf("crossing %0d: got %s, expected %s", checked_normal, got.sprint(),
                         expected[0].sprint()));
          foreach (got.packets[i]) $display("  got  %s", got.packets[i].sprint());
          foreach (expected[0].packets[i]) $display("  want %s", expected[0].packets[i].sprint());
        end
        void'(expected.pop_front());
        checked_normal++;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rx.size() == N_LANES) begin
      for (int i = 0; i < N_LANES; i++) rx[i].push_word(lane_data[i]);
      merge.add(rx);
      check_merged();
    end
  end

  // The lane turns active as its last training block enters the gearbox, so
  // at least all the others have gone out by then
  localparam int TRAINING_CYCLES = (TRAINING_BLOCKS - 1) * BLOCK_W / LANE_W;

  oq_lane_state_e state_before[N_LANES];
  int             training_start[N_LANES];
  int             trainings[N_LANES];

  always @(negedge clk) begin
    for (int i = 0; i < N_LANES; i++) begin
      if (lane_state[i] == LANE_TRAINING && state_before[i] == LANE_OFF) begin
        training_start[i] = cycles;
        trainings[i]++;
      end
      if (lane_state[i] == LANE_ACTIVE && state_before[i] == LANE_TRAINING &&
          cycles - training_start[i] < TRAINING_CYCLES) begin
        fail($sformatf("lane %0d active after %0d cycles of training", i,
                       cycles - training_start[i]));
      end
    end
  end

  // Off lanes and lanes in reset send zero

  always @(negedge clk) begin
    for (int i = 0; i < N_LANES; i++) begin
      if ((!rst_n || (lane_state[i] == LANE_OFF && state_before[i] == LANE_OFF)) &&
          cycles > 2 && lane_data[i] !== '0) begin
        fail($sformatf("lane %0d sends %h while off", i, lane_data[i]));
      end
      state_before[i] <= lane_state[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  function automatic void set_scenario();
    crossings       = 300;
    xing_period     = 10;
    mean_packets    = 4;
    lanes_start     = N_LANES;
    lanes_change_at = -1;
    lanes_change_to = N_LANES;
    late_percent    = 0;
    gap_percent     = 0;
    full_percent    = 0;
    big_at          = -1;
    big_packets     = 0;
    stall_percent   = 10;
    start_time      = $urandom_range(0, TIME_MOD - 1);
    restart_at      = -1;
    bcr_at.delete();
    ecr_at.delete();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "tokens";
    case (scenario)
      "tokens": begin
        late_percent = 10;
        gap_percent  = 10;
        full_percent = 10;
        lanes_start  = 1;
        start_time   = TIME_MOD - 100;
      end
      "tokens4": begin
        late_percent = 8;
        gap_percent  = 8;
        full_percent = 10;
      end
      "big": begin
        crossings   = 120;
        big_at      = 60;
        big_packets = 60;
        lanes_start = 1;
      end
      "lanes12": begin
        crossings       = 500;
        mean_packets    = 6;
        lanes_start     = 1;
        lanes_change_at = 200;
        lanes_change_to = 2;
      end
      "lanes41": begin
        crossings       = 500;
        mean_packets    = 6;
        lanes_start     = 4;
        lanes_change_at = 200;
        lanes_change_to = 1;
        xing_period     = 14;
      end
      "bcr": begin
        crossings    = 600;
        mean_packets = 2 * N_LANES;
        bcr_at       = '{150, 320, 470};
        ecr_at       = '{240, 400};
        full_percent = 20;
        late_percent = 6;
        gap_percent  = 2;
      end
      // four-lane load on whatever lanes the build has
      "bcr_overload": begin
        crossings    = 600;
        mean_packets = 8;
        bcr_at       = '{150, 320, 470};
        ecr_at       = '{240, 400};
        full_percent = 20;
      end
      "restart": begin
        crossings    = 400;
        mean_packets = 5;
        restart_at   = 200;
        bcr_at       = '{100, 260};
        late_percent = 3;
        gap_percent  = 3;
      end
      "random": begin
        crossings     = 2000;
        mean_packets  = 7;
        stall_percent = 0;
      end
      default: begin
        $fatal(1, "unknown scenario %s", scenario);
      end
    endcase
    watchdog = crossings * xing_period * 4 + 40 * big_packets * 8 + 40000;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint blocks_total;
    longint busy_total;
    longint enabled_blocks;
    real    utilization;
    real    bits_per_hit;

    cycles           = 0;
    errors           = 0;
    now_index        = 0;
    sent_hits        = 0;
    sent_packets     = 0;
    sent_units       = 0;
    specials_across  = 0;
    received_hits    = 0;
    checked_normal   = 0;
    checked_special  = 0;
    for (int i = 0; i < N_LANES; i++) trainings[i] = 0;
    set_scenario();
    build_timeline();
    $display("scenario %s: %0d crossings, %0d lanes", scenario, crossings, lanes_start);

    rst_n            = 1'b0;
    lanes            = LANES_W'(lanes_start);
    valid            = 1'b0;
    data             = '0;
    released         = '0;
    released_valid   = 1'b0;
    released_restart = 1'b0;
    xing_valid       = 1'b0;
    xing             = '0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    merge = new(N_LANES);
    rx    = new[N_LANES];
    for (int i = 0; i < N_LANES; i++) rx[i] = new(i, HITMAP_W);

    fork
      drive_crossings();
    join_none
    run_sorter();

    // let the lanes drain and the released label pass the last crossing
    for (int c = 0; c < DRAIN_CYCLES && (expected.size() != 0 || special.size() != 0); c++) begin
      @(posedge clk);
    end
    repeat (400) @(posedge clk);
    merge.flush(rx);
    check_merged();

    // ---- final checks
    if (expected.size() != 0) fail($sformatf("%0d crossings never arrived", expected.size()));
    if (special.size() != 0) fail($sformatf("%0d late or gap crossings never arrived", special.size()));
    if (received_hits != sent_hits) begin
      fail($sformatf("received %0d hits, sent %0d", received_hits, sent_hits));
    end
    if (merge.order_errors != 0) fail("merge order errors");
    blocks_total   = 0;
    busy_total     = 0;
    enabled_blocks = 0;
    for (int i = 0; i < N_LANES; i++) begin
      if (rx[i].format_errors != 0 || rx[i].header_errors != 0 || rx[i].behind_released != 0) begin
        fail($sformatf("lane %0d: %0d format errors, %0d header errors, %0d behind released", i,
                       rx[i].format_errors, rx[i].header_errors, rx[i].behind_released));
      end
      $display("lane %0d: state %s, %0d blocks, %0d non-idle, %0d crossings, lock losses %0d", i,
               lane_state[i].name(), rx[i].blocks, rx[i].data_and_control_blocks,
               rx[i].crossings, rx[i].lock_losses);
      blocks_total += rx[i].blocks;
      busy_total   += rx[i].data_and_control_blocks;
    end
    case (scenario)
      "lanes12": begin
        if (lane_state[1] != LANE_ACTIVE && N_LANES > 1) fail("lane 1 not active after 1 to 2");
        if (N_LANES > 1 && trainings[1] != 1) fail("lane 1 not trained once");
        if (N_LANES > 1 && rx[1].crossings == 0) fail("lane 1 carried no crossing after 1 to 2");
      end
      "lanes41": begin
        for (int i = 1; i < N_LANES; i++) begin
          if (lane_state[i] != LANE_OFF) fail($sformatf("lane %0d not off after 4 to 1", i));
        end
      end
      "bcr", "bcr_overload", "random": begin
        for (int i = 0; i < N_LANES; i++) begin
          if (rx[i].crossings == 0) fail($sformatf("lane %0d carried no crossing", i));
        end
        if (scenario == "bcr" && specials_across == 0) fail("no late record from before a boundary");
      end
      default: ;
    endcase
    if (received_hits != 0) begin
      utilization  = 100.0 * real'(busy_total) / real'(blocks_total);
      bits_per_hit = real'(busy_total * BLOCK_W) / real'(received_hits);
      $display("load: %0d crossings, %0d packets, %0d hits, %0d late or gap (%0d across a boundary)",
               checked_normal, sent_packets, received_hits, checked_special, specials_across);
      $display("lane utilization %0.1f %%, output bits per hit %0.2f", utilization, bits_per_hit);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
