// =============================================================================
// tb_trigger.sv : trigger matcher unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_trigger;
  import oq_pkg::*;
  import trigger_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int DEPTH           = TRIG_DEPTH;

  // The records arrive younger than the largest latency in some scenarios, as
  // in a build with a short sort window, so the design holds their loss
  // counts in a queue as deep as its buffer
  localparam int LOSS_DEPTH      = DEPTH;
  localparam int CROSSING_CYCLES = 10;
  localparam int RESET_CYCLES    = 8;

  string scenario;
  int    crossings;
  int    mode_trigger;
  int    latency;
  int    window;
  int    release_delay;
  int    packets_mean;
  int    empty_percent;
  int    gap_percent;
  int    late_percent;
  int    trigger_period;
  int    trigger_percent;
  int    out_percent;
  int    start_time;
  int    lag_at;
  int    lag_length;
  int    stall_length;
  int    packets_in;
  int    stall_until;
  int    hold_from;
  int    hold_length;
  int    trigger_at[$];
  int    ecr_at[$];
  int    per_reset_at[$];
  int    restart_at[$];
  int    watchdog;
  bit    full_rate;
  bit    expect_truncation;
  bit    expect_refusal;
  bit    exact_unmatched;
  bit    exact_losses;
  bit    exact_window_losses;
  bit    expect_window_losses;
  bit    expect_start_losses;
  bit    quiet_after_reset;
  int    reset_cycles;
  int    latency_at[$];
  int    latency_to[$];
  int    mode_at[$];
  int    mode_after_restart[$];
  int    drain_wait;
  bit    resets_wait;
  bit    mode_with_restart;
  bit    mode_checks;
  bit    drain_checks;
  int    big_at;
  int    big_count;
  int    big_packets;

  // Register values written when they differ from the latency and window in
  // use, which the matcher clamps to its range
  int    latency_register = -1;
  int    window_register  = -1;
  int    saturated_heads;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  oq_per_cfg_t            cfg;
  logic                   xing_valid;
  oq_xing_t               xing;
  logic                   in_valid;
  oq_sorted_t             in_data;
  logic                   in_ready;
  oq_time_t               in_released;
  logic                   in_released_valid;
  logic                   in_released_restart;
  logic                   out_valid;
  oq_out_t                out_data;
  logic                   out_ready;
  oq_time_t               out_released;
  logic                   out_released_valid;
  logic                   out_released_restart;
  logic                   accepted_inc;
  logic [5:0]             refused_inc;
  logic                   unmatched_inc;
  logic [COL_W-1:0]       unmatched_column;
  logic                   truncated_inc;
  logic                   truncated_packets_inc;
  logic                   upset;
  bit                     generating;

  initial clk = 1'b0;
  always #1.3 clk = ~clk;

  oq_trigger #(
      .DEPTH     (DEPTH),
      .LOSS_DEPTH(LOSS_DEPTH)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ram_rst_n         (rst_n),
      .i_trigger_mode      (cfg.trigger_mode),
      .i_latency           (cfg.trigger_latency),
      .i_window            (cfg.trigger_window),
      .i_xing_valid        (xing_valid),
      .i_xing              (xing),
      .i_valid             (in_valid),
      .i_data              (in_data),
      .o_ready             (in_ready),
      .i_released          (in_released),
      .i_released_valid    (in_released_valid),
      .i_released_restart  (in_released_restart),
      .o_valid             (out_valid),
      .o_data              (out_data),
      .i_ready             (out_ready),
      .o_released          (out_released),
      .o_released_valid    (out_released_valid),
      .o_released_restart  (out_released_restart),
      .o_accepted_inc      (accepted_inc),
      .o_refused_inc       (refused_inc),
      .o_unmatched_inc     (unmatched_inc),
      .o_unmatched_column  (unmatched_column),
      .o_truncated_inc     (truncated_inc),
      .o_truncated_packets_inc(truncated_packets_inc),
      .o_upset             (upset)
  );

  // ---------------------------------------------------------------------------
  // Single-copy upsets
  // ---------------------------------------------------------------------------

  // With +upsets, one bit of one copy of a random matcher register is flipped
  // at a time. A twin without upsets takes the same inputs, and every output
  // of the design must match it.
  logic                   twin_ready;
  logic                   twin_valid;
  oq_out_t                twin_data;
  oq_time_t               twin_released;
  logic                   twin_released_valid;
  logic                   twin_released_restart;
  logic                   twin_accepted_inc;
  logic [5:0]             twin_refused_inc;
  logic                   twin_unmatched_inc;
  logic [COL_W-1:0]       twin_unmatched_column;
  logic                   twin_truncated_inc;
  logic                   twin_truncated_packets_inc;
  logic                   twin_upset;

  oq_trigger #(
      .DEPTH     (DEPTH),
      .LOSS_DEPTH(LOSS_DEPTH)
  ) twin (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ram_rst_n         (rst_n),
      .i_trigger_mode      (cfg.trigger_mode),
      .i_latency           (cfg.trigger_latency),
      .i_window            (cfg.trigger_window),
      .i_xing_valid        (xing_valid),
      .i_xing              (xing),
      .i_valid             (in_valid),
      .i_data              (in_data),
      .o_ready             (twin_ready),
      .i_released          (in_released),
      .i_released_valid    (in_released_valid),
      .i_released_restart  (in_released_restart),
      .o_valid             (twin_valid),
      .o_data              (twin_data),
      .i_ready             (out_ready),
      .o_released          (twin_released),
      .o_released_valid    (twin_released_valid),
      .o_released_restart  (twin_released_restart),
      .o_accepted_inc      (twin_accepted_inc),
      .o_refused_inc       (twin_refused_inc),
      .o_unmatched_inc     (twin_unmatched_inc),
      .o_unmatched_column  (twin_unmatched_column),
      .o_truncated_inc     (twin_truncated_inc),
      .o_truncated_packets_inc(twin_truncated_packets_inc),
      .o_upset             (twin_upset)
  );

  bit upsets_on;

  initial upsets_on = $test$plusargs("upsets");

  oq_upset_check u_upsets (
      .i_clk       (clk),
      .i_check     (rst_n === 1'b1),
      .i_on        (upsets_on),
      .i_upset     (upset),
      .i_twin_upset(twin_upset),
      .i_running   (generating),
      .i_allowed   (generating && rst_n === 1'b1),
      .i_phase     (1'b1)
  );

  always @(posedge clk) begin
    if (rst_n === 1'b1 && upsets_on) begin
      if (in_ready !== twin_ready || out_valid !== twin_valid || (twin_valid && out_data !== twin_data)
          || out_released_valid !== twin_released_valid
          || (twin_released_valid && out_released !== twin_released)
          || out_released_restart !== twin_released_restart
          || accepted_inc !== twin_accepted_inc || refused_inc !== twin_refused_inc
          || unmatched_inc !== twin_unmatched_inc
          || (twin_unmatched_inc && unmatched_column !== twin_unmatched_column)
          || truncated_inc !== twin_truncated_inc
          || truncated_packets_inc !== twin_truncated_packets_inc)
        fail($sformatf("outputs differ from the twin at cycle %0d", cycle));
    end
  end

  // ---------------------------------------------------------------------------
  // Matching properties
  // ---------------------------------------------------------------------------

  // The properties of the matching proof watch one accepted trigger and one
  // record. The record is picked inside the watched window when it reaches
  // the matcher after the trigger, and at random otherwise. They need a
  // constant latency and no restart, so other scenarios hold them in reset.
  int   watch_trigger;
  int   watch_record;
  bit   watch_record_set;
  int   watch_first_n;
  int   accepted_since_reset;
  int   transfers_since_reset;
  logic sva_rst_n;

  assign sva_rst_n = rst_n && mode_trigger && latency_at.size() == 0 && restart_at.size() == 0;

  trigger_match_sva u_match (
      .i_clk          (clk),
      .i_rst_n        (sva_rst_n),
      .i_latency      (cfg.trigger_latency),
      .i_window       (cfg.trigger_window),
      .i_xing_valid   (xing_valid),
      .i_xing         (xing),
      .i_accepted     (accepted_inc),
      .i_in_valid     (in_valid),
      .i_in_data      (in_data),
      .i_in_ready     (in_ready),
      .i_valid        (out_valid),
      .i_data         (out_data),
      .i_ready        (out_ready),
      .i_full_wait    (dut.write_waiting),
      .i_floor_load   (dut.floor_load),
      .i_floor_valid  (in_released_valid),
      .i_floor        (in_released),
      .i_watch_record (16'(watch_record)),
      .i_watch_trigger(16'(watch_trigger))
  );

  // ---------------------------------------------------------------------------
  // Model and error count
  // ---------------------------------------------------------------------------

  trigger_model model;
  int           errors;
  int           cycle;

  function automatic void fail(string message);
    errors++;
    $error("tb_trigger: %s", message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  function automatic void set_scenario();
    crossings         = 3000;
    mode_trigger      = 1;
    latency           = 400;
    window            = 3;
    release_delay     = 512;
    packets_mean      = 4;
    empty_percent     = 20;
    gap_percent       = 2;
    late_percent      = 0;
    trigger_period    = 0;
    trigger_percent   = 3;
    out_percent       = 100;
    start_time        = $urandom_range(0, TIME_MOD - 1);
    lag_at            = -1;
    lag_length        = 0;
    stall_length      = 0;
    stall_until       = -1;
    hold_from         = -1;
    hold_length       = 0;
    full_rate         = 0;
    expect_truncation = 0;
    expect_refusal    = 0;
    exact_unmatched   = 1;
    exact_losses      = 1;
    exact_window_losses = 1;
    expect_window_losses = 0;
    expect_start_losses = 0;
    quiet_after_reset = 1;
    reset_cycles      = 0;
    big_at            = -1;
    big_count         = 0;
    big_packets       = 0;
    drain_wait        = 0;
    resets_wait       = 1;
    mode_with_restart = 0;
    mode_checks       = 0;
    drain_checks      = 0;

    case (scenario)
      "passthrough": begin
        mode_trigger  = 0;
        out_percent   = 100;
        late_percent  = 3;
        full_rate     = 1;
        packets_mean  = 12;
        empty_percent = 0;
        release_delay = 64;
      end
      "passthrough_bp": begin
        mode_trigger = 0;
        late_percent = 3;
        out_percent  = 60;
      end
      "overlap": begin
        window = 8;
        for (int n = 450; n < crossings - 600; n += 37) begin
          for (int k = 0; k < 6; k++) trigger_at.push_back(n + k);
        end
        trigger_percent = 0;
      end
      "pending": begin
        latency = 100;
        window  = 2;
        trigger_percent = 0;
        for (int k = 0; k < TRIG_PENDING + 1; k++) trigger_at.push_back(600 + k);
        for (int k = 0; k < 4; k++) trigger_at.push_back(1400 + 40 * k);
        expect_refusal = 1;
      end
      "latency1_w1": begin
        latency = 1;
        window  = 1;
        trigger_percent = 3;
      end
      "latency1_w8": begin
        latency = 1;
        window  = 8;
        trigger_percent = 5;
        release_delay = 64;
      end
      "latency500": begin
        latency       = 500;
        window        = 8;
        release_delay = 64;
        packets_mean  = 2;
      end
      "wrap": begin
        start_time    = TIME_MOD - 300;
        latency       = 450;
        window        = 5;
        release_delay = 64;
        packets_mean  = 2;
      end
      "full": begin
        latency           = 100;
        window            = 8;
        release_delay     = 64;
        packets_mean      = 3;
        trigger_percent   = 2;
        big_at            = 1000;
        big_count         = 4;
        big_packets       = 700;
        for (int k = 0; k < 8; k++) trigger_at.push_back(1100 + k);
        expect_truncation = 1;
        exact_unmatched   = 0;
      end
      "empty": begin
        packets_mean   = 0;
        empty_percent  = 100;
        gap_percent    = 0;
        trigger_percent = 0;
        trigger_period = 40;
      end
      "backpressure": begin
        window         = 8;
        out_percent    = 25;
        trigger_percent = 4;
      end
      "lag": begin
        release_delay = 600;
        lag_at        = 700;
        lag_length    = 1500;
        crossings     = 4000;
        empty_percent = 70;
        packets_mean  = 2;
        trigger_percent = 3;
      end
      "per_reset": begin
        crossings = 4000;
        window    = 8;
        trigger_percent = 5;
        per_reset_at = '{1300, 2500};
        out_percent  = 40;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      "per_reset_one": begin
        crossings    = 4000;
        window       = 8;
        trigger_percent = 5;
        per_reset_at = '{1000, 1600, 2200, 2800};
        out_percent  = 30;
        reset_cycles = 1;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      // Triggers go on through each reset, so the windows of the first
      // triggers after it start before its first crossing record
      "per_reset_pending": begin
        crossings       = 4000;
        latency         = 100;
        window          = 8;
        release_delay   = 64;
        trigger_percent = 5;
        per_reset_at    = '{1300, 2500};
        out_percent     = 40;
        quiet_after_reset = 0;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      "restart": begin
        crossings = 4000;
        window    = 8;
        trigger_percent = 5;
        restart_at = '{1300, 2600};
        out_percent  = 40;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      // The output stalls at an event start until records of the time base
      // of a restart taken inside that event have reached the buffer
      "restart_stall": begin
        crossings       = 4000;
        start_time      = 3000;
        latency         = 20;
        window          = 8;
        release_delay   = 64;
        trigger_percent = 5;
        restart_at      = '{1300};
        stall_length    = 150;
        out_percent     = 40;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      // Events of the old time base still leave after the crossing record of
      // a bx reset, with triggers of the new time base pending behind them
      "restart_held": begin
        crossings       = 2500;
        latency         = 20;
        window          = 8;
        release_delay   = 64;
        trigger_percent = 0;
        for (int k = 0; k < 40; k++) trigger_at.push_back(1200 + 3 * k);
        for (int k = 0; k < 10; k++) trigger_at.push_back(1330 + 5 * k);
        restart_at      = '{1300};
        out_percent     = 20;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      // Two or three bx resets inside an event whose output is stalled, so
      // that every restart release waits for the event. The triggerless
      // variant holds the output over the resets instead, and in
      // restart_drain_cover MODE is cleared and the sorter restarts before
      // the event ends.
      "restart_burst", "restart_burst_two", "restart_drain_cover": begin
        crossings       = 2500;
        latency         = 20;
        window          = 8;
        release_delay   = 64;
        trigger_percent = 5;
        restart_at      = '{1300, 1302, 1304};
        stall_length    = 150;
        out_percent     = 40;
        exact_unmatched = 0;
        exact_losses    = 0;
        if (scenario == "restart_burst_two") restart_at = '{1300, 1302};
        if (scenario == "restart_drain_cover") begin
          restart_at         = '{1300};
          mode_after_restart = '{3};
          stall_length       = 40;
          packets_mean       = 0;
          empty_percent      = 100;
          gap_percent        = 0;
          drain_checks       = 1;
        end
      end
      "restart_burst_pass": begin
        crossings       = 2500;
        mode_trigger    = 0;
        trigger_percent = 0;
        restart_at      = '{1300, 1302, 1304};
        resets_wait     = 0;
        hold_from       = 1298;
        hold_length     = 20;
      end
      // The register image clears MODE three crossings after a bx reset that
      // drops pending triggers, while the sorter still sends old crossings at
      // its normal pace for 100 crossings before it drains the rest. The
      // variants add a second bx reset, or a periphery reset, while the
      // sorter drains the first.
      "restart_drain", "restart_drain_twice", "restart_drain_reset": begin
        crossings          = 1500;
        trigger_percent    = 2;
        trigger_at         = '{460, 462, 464};
        restart_at         = '{520};
        resets_wait        = 0;
        mode_after_restart = '{3};
        drain_wait         = 100;
        drain_checks       = 1;
        exact_unmatched    = 0;
        exact_losses       = 0;
        if (scenario == "restart_drain_twice") restart_at = '{520, 560};
        if (scenario == "restart_drain_reset") per_reset_at = '{560};
      end
      // MODE is written back to 1 while the sorter drains, after a bx reset
      // taken inside an event
      "restart_drain_return": begin
        crossings          = 1500;
        trigger_percent    = 3;
        restart_at         = '{600};
        mode_after_restart = '{3, 40};
        drain_wait         = 100;
        drain_checks       = 1;
        exact_unmatched    = 0;
        exact_losses       = 0;
      end
      // MODE is written to 1 after a bx reset taken in triggerless mode,
      // while the sorter drains the old crossings, which must still pass
      "restart_mode_set": begin
        crossings          = 1500;
        mode_trigger       = 0;
        trigger_percent    = 0;
        restart_at         = '{520};
        resets_wait        = 0;
        mode_after_restart = '{3};
        drain_wait         = 100;
        mode_checks        = 1;
      end
      // MODE is written to 1 in the cycle of the crossing record of a bx
      // reset taken in triggerless mode, at a boundary of the sorter stream
      "restart_mode_with": begin
        crossings          = 1500;
        mode_trigger       = 0;
        trigger_percent    = 0;
        packets_mean       = 1;
        restart_at         = '{520};
        resets_wait        = 0;
        mode_with_restart  = 1;
        drain_wait         = 100;
        mode_checks        = 1;
      end
      "refused_saturation": begin
        latency = 100;
        window  = 2;
        trigger_percent = 0;
        for (int k = 0; k < 300; k++) trigger_at.push_back(600 + k);
        for (int k = 0; k < 10; k++) trigger_at.push_back(1300 + 40 * k);
        expect_refusal = 1;
      end
      "latency_change": begin
        window = 5;
        trigger_percent = 4;
        release_delay = 64;
        packets_mean  = 2;
        latency_at    = '{900, 1700, 2400};
        latency_to    = '{150, 480, 300};
        exact_unmatched = 0;
      end
      // Records arrive final, as with the default sort window, so every
      // trigger whose window holds a record is taken before the record
      // arrives, and each record freed unsent has one right count
      "latency_raise": begin
        latency         = 150;
        window          = 5;
        trigger_percent = 4;
        packets_mean    = 2;
        latency_at      = '{900, 1700, 2300};
        latency_to      = '{480, 200, 450};
        expect_window_losses = 1;
      end
      // Records freed at a latency of 300 are held young, then the latency is
      // raised to the largest value, so that each later trigger's window
      // starts at a held record that becomes due as the trigger is taken
      "latency_max_raise": begin
        latency         = 300;
        window          = 3;
        trigger_percent = 0;
        release_delay   = 64;
        packets_mean    = 2;
        latency_at      = '{1200};
        latency_to      = '{TRIG_LATENCY_MAX};
        for (int n = 400; n < 1150; n += 60) trigger_at.push_back(n);
        for (int n = 1201; n < 1400; n += 7) trigger_at.push_back(n);
        for (int n = 1600; n < 2800; n += 50) trigger_at.push_back(n);
        expect_window_losses = 1;
        expect_start_losses  = 1;
      end
      "mode_change": begin
        mode_trigger    = 0;
        latency         = 100;
        release_delay   = 64;
        packets_mean    = 6;
        empty_percent   = 10;
        trigger_percent = 0;
        mode_at         = '{300, 700, 1100, 1500, 1900, 2300};
      end
      "random": begin
        latency       = $urandom_range(1, TRIG_LATENCY_MAX);
        window        = $urandom_range(1, TRIG_WINDOW_MAX);
        release_delay = (latency > 64 && $urandom_range(0, 1)) ? 64 : 512;
        out_percent   = $urandom_range(40, 100);
        trigger_percent = $urandom_range(1, 5);
        packets_mean  = $urandom_range(1, 4);
        for (int n = 100; n < crossings; n += $urandom_range(300, 900)) ecr_at.push_back(n);
      end
      "clamp_low": begin
        latency          = 1;
        window           = 1;
        latency_register = 0;
        window_register  = 0;
        trigger_percent  = 4;
      end
      "clamp_high": begin
        latency          = TRIG_LATENCY_MAX;
        window           = TRIG_WINDOW_MAX;
        latency_register = (1 << LATENCY_W) - 1;
        window_register  = (1 << WINDOW_W) - 1;
        release_delay    = 64;
        packets_mean     = 2;
      end
      // Triggers held pending for a sort window, so that more than 255 are
      // refused, then dropped by a restart on top of the saturated count
      "refused_restart": begin
        crossings       = 3000;
        latency         = 1;
        window          = 2;
        trigger_percent = 0;
        for (int k = 0; k < 300; k++) trigger_at.push_back(600 + k);
        for (int k = 0; k < 10; k++) trigger_at.push_back(2000 + 40 * k);
        restart_at      = '{905};
        expect_refusal  = 1;
        exact_unmatched = 0;
        exact_losses    = 0;
      end
      // Each event ends before the next trigger, so every head is read in
      // the cycle its trigger is taken
      "sparse": begin
        latency         = 1;
        window          = 4;
        release_delay   = 64;
        packets_mean    = 3;
        trigger_percent = 0;
        trigger_period  = 150;
      end
      // Records of 20 crossings are discarded, then only empty crossings
      // follow for longer than half the time range. A discard or a freed
      // entry that the matcher still held would then look newer than the
      // later windows and mark their events truncated.
      "forget": begin
        crossings       = 10500;
        empty_percent   = 100;
        gap_percent     = 0;
        big_at          = 500;
        big_count       = 20;
        big_packets     = 3;
        trigger_percent = 0;
        trigger_period  = 100;
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    if (mode_at.size() > 0) mode_checks = 1;
    void'($value$plusargs("crossings=%d", crossings));
    watchdog = (crossings + release_delay + lag_length + stall_length + 2000) * CROSSING_CYCLES * 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing records
  // ---------------------------------------------------------------------------

  // Crossing n of the run. Labels differ from times on purpose, because the
  // matcher must copy them from the crossing record.
  int                 now_n;
  int                 event_count;
  int                 trigger_crossings[int];
  int                 ecr_crossings[int];
  int                 restart_crossings[int];
  int                 restart_index;
  int                 reset_index;
  int                 last_restart_n;
  int                 first_restart_n;

  // Triggers start once the whole window lies in crossings that the sorter
  // stand-in produced after the latest reset or restart
  int quiet_until;

  function automatic oq_xing_t crossing_record(int n);
    oq_xing_t record;
    record              = '0;
    if (restart_crossings.exists(n)) begin
      model.restart_n.push_back(n);
      event_count = 0;
      quiet_until = n + latency + 1;
    end
    record.crossing     = model.time_of(n);
    record.label        = oq_label_t'((7 * n + 1000) % (1 << LABEL_W));
    record.ecr          = ecr_crossings.exists(n);
    record.restart      = restart_crossings.exists(n);
    if (record.ecr) event_count = 0;
    record.trigger      = trigger_crossings.exists(n)
                          || (trigger_period > 0 && n % trigger_period == 0)
                          || (trigger_percent > 0 && $urandom_range(0, 99) < trigger_percent);
    if (n < quiet_until || n >= crossings) record.trigger = 1'b0;
    record.event_number = EVENT_W'(event_count);
    if (record.trigger) event_count++;
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Sorter stand-in
  // ---------------------------------------------------------------------------

  // Crossing n is released release_delay crossings after it, one record per
  // cycle, and the released-through value steps over it one cycle after its
  // last record. Gap records leave between crossings.
  typedef struct {
    int n;
    int first;
    int count;
  } batch_t;

  batch_t     batches[$];
  oq_sorted_t items[$];
  oq_sorted_t gap_items[$];
  int         next_id;
  int         emit_index;
  bit         emitting;
  int         released_n;
  int         in_cycles[$];
  int         packet_n[int];

  // Packets of the newest time base taken after its restart, by id, and
  // those of them passed outside an event
  bit         drain_new[int];
  int         drain_passed;

  function automatic oq_record_t new_packet(int n);
    oq_record_t rec;
    rec          = '0;
    rec.kind     = REC_PACKET;
    rec.column   = COL_W'($urandom_range(0, N_SP_COLS - 1));
    rec.station  = STATION_W'($urandom);
    rec.crossing = model.time_of(n);
    rec.hitmap   = HITMAP_W'($urandom) | HITMAP_W'(1);
    rec.hit_data = tagged_hit_data(next_id, 1'b0);
    next_id++;
    return rec;
  endfunction

  function automatic void make_crossing(int n);
    batch_t     batch;
    oq_sorted_t item;
    int         count;
    count = 0;
    if (n < crossings && $urandom_range(0, 99) >= empty_percent && packets_mean > 0) begin
      count = full_rate ? packets_mean : $urandom_range(0, 2 * packets_mean);
    end
    if (big_at >= 0 && n >= big_at && n < big_at + big_count) count = big_packets;
    batch.n     = n;
    batch.first = items.size();
    batch.count = count;
    for (int i = 0; i < count; i++) begin
      item                = '0;
      item.record         = new_packet(n);
      packet_n[record_id(item.record)] = n;
      item.crossing_start = (i == 0);
      item.crossing_end   = (i == count - 1);
      items.push_back(item);
    end
    batches.push_back(batch);

    // Gap and late records leave at once, between crossings
    if (n >= crossings) return;
    if ($urandom_range(0, 99) < gap_percent) offer_gap(n);
    if (!mode_trigger && $urandom_range(0, 99) < late_percent) begin
      item                = '0;
      item.record         = new_packet(n - release_delay - $urandom_range(1, 100));
      item.crossing_start = 1'b1;
      item.crossing_end   = 1'b1;
      item.late           = 1'b1;
      gap_items.push_back(item);
    end
  endfunction

  function automatic void offer_gap(int n);
    oq_sorted_t item;
    item        = '0;
    item.record = make_gap(COL_W'($urandom_range(0, N_SP_COLS - 1)), model.time_of(n), '0, '0);
    item.record.hit_data = tagged_hit_data(next_id, 1'b1);
    next_id++;
    item.crossing_start = 1'b1;
    item.crossing_end   = 1'b1;
    gap_items.push_back(item);
  endfunction

  function automatic bit lagging();
    return lag_at >= 0 && now_n >= lag_at && now_n < lag_at + lag_length;
  endfunction

  // After a restart the stand-in sends every crossing of the old time base
  // at once, from drain_wait crossings on, then shows the restart with a
  // released-through value one sort window behind the new time. Each restart
  // is shown once, after the crossings before it, as the sorter does when a
  // second restart comes during its drain.
  int  drain_before;
  int  drain_from;
  int  restarts_due[$];

  function automatic bit due(batch_t batch);
    if (batch.n < drain_before && now_n >= drain_from) return 1;
    return batch.n + release_delay <= now_n && !lagging();
  endfunction

  // One step of the sorter stand-in after the transfer of this edge
  function automatic void sorter_step();
    batch_t   batch;
    int       restart_shown;
    oq_time_t released_time;
    in_valid            <= 1'b0;
    in_released_restart <= 1'b0;
    if (emitting) begin
      batch = batches[0];
      if (emit_index < batch.count) begin
        in_valid <= 1'b1;
        in_data  <= items[batch.first + emit_index];
        return;
      end
      // Whole crossing sent, released-through steps over it
      emitting = 0;
      void'(batches.pop_front());
      released_n = batch.n;
      in_released       <= model.time_of(batch.n);
      in_released_valid <= 1'b1;
      return;
    end
    if (gap_items.size() > 0) begin
      in_valid <= 1'b1;
      in_data  <= gap_items[0];
      return;
    end
    if (restarts_due.size() > 0 && (batches.size() == 0 || batches[0].n >= restarts_due[0])) begin
      restart_shown = restarts_due.pop_front();

      // A time base that a later restart has already closed is drained next,
      // from just before its first crossing
      if (restarts_due.size() > 0) begin
        released_n    = restart_shown - 1;
        released_time = oq_time_t'(model.time_of(restart_shown) - 1'b1);
      end else begin
        released_n    = now_n - release_delay;
        released_time = oq_time_t'(model.time_of(now_n) - release_delay);
      end
      $display("tb_trigger: restart shown at crossing %0d (time %0d), released-through time %0d", now_n,
               model.time_of(now_n), released_time);
      in_released         <= released_time;
      in_released_valid   <= 1'b1;
      in_released_restart <= 1'b1;
      return;
    end
    if (batches.size() > 0 && due(batches[0])) begin
      emitting   = 1;
      emit_index = 0;
      if (batches[0].count > 0) begin
        if (!watch_record_set && watch_first_n >= 0 && batches[0].n >= watch_first_n
            && batches[0].n < watch_first_n + window) begin
          watch_record     = transfers_since_reset + $urandom_range(0, batches[0].count - 1);
          watch_record_set = 1;
        end
        in_valid <= 1'b1;
        in_data  <= items[batches[0].first];
      end else begin
        emitting   = 0;
        released_n = batches[0].n;
        in_released       <= model.time_of(batches[0].n);
        in_released_valid <= 1'b1;
        void'(batches.pop_front());
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int crossing_phase;
  int latency_pending;

  // The output checks of an edge run after its input transfer, because the
  // triggerless path passes a record through in the cycle it is taken
  event inputs_taken;

  always @(posedge clk) begin
    xing_valid <= 1'b0;

    // Register changes fall between crossing records
    if (generating && crossing_phase == CROSSING_CYCLES / 2) begin
      foreach (latency_at[i]) begin
        if (latency_at[i] == now_n) begin
          $display("tb_trigger: latency %0d after crossing %0d", latency_to[i], now_n);
          cfg.trigger_latency <= LATENCY_W'(latency_to[i]);
          latency_pending = latency_to[i];
        end
      end
      foreach (mode_at[i]) begin
        if (mode_at[i] == now_n) begin
          $display("tb_trigger: mode %0d after crossing %0d", !cfg.trigger_mode, now_n);
          cfg.trigger_mode <= !cfg.trigger_mode;
        end
      end

      // The model takes triggers from the next crossing record on, as the
      // design does
      foreach (mode_after_restart[i]) begin
        if (first_restart_n >= 0 && first_restart_n + mode_after_restart[i] == now_n) begin
          $display("tb_trigger: mode %0d after crossing %0d", !cfg.trigger_mode, now_n);
          cfg.trigger_mode   <= !cfg.trigger_mode;
          model.trigger_mode = !cfg.trigger_mode;
        end
      end
    end

    // Crossing records go on during a periphery reset, and are ignored
    if (generating) begin
      crossing_phase++;
      if (crossing_phase >= CROSSING_CYCLES) begin
        crossing_phase = 0;
        now_n++;

        // Each restart waits for an event being sent, for a while
        if (restart_index < restart_at.size() && now_n >= restart_at[restart_index]
            && (stall_length == 0 || stall_until >= 0)
            && (!resets_wait || model.in_event || now_n >= restart_at[restart_index] + 300)) begin
          $display("tb_trigger: restart at crossing %0d, %0d events sent, in an event %0b", now_n,
                   model.events_out, model.in_event);
          restart_crossings[now_n] = 1;
          restart_index++;
        end
        if (restart_crossings.exists(now_n)) begin
          drain_before   = now_n;
          drain_from     = now_n + drain_wait;
          last_restart_n = now_n;
          restarts_due.push_back(now_n);
          if (first_restart_n < 0 && mode_with_restart) begin
            $display("tb_trigger: mode %0d with crossing record %0d", !cfg.trigger_mode, now_n);
            cfg.trigger_mode   <= !cfg.trigger_mode;
            model.trigger_mode = !cfg.trigger_mode;
          end
          if (first_restart_n < 0) first_restart_n = now_n;
        end
        xing       <= crossing_record(now_n);
        xing_valid <= 1'b1;
        if (rst_n) make_crossing(now_n);
      end
    end

    if (!rst_n) begin
      transfers_since_reset = 0;
      in_valid          <= 1'b0;
      in_released_valid <= 1'b0;
      in_released_restart <= 1'b0;
      emitting = 0;
    end else begin
      // Transfer of this edge
      if (in_valid && in_ready) begin
        transfers_since_reset++;
        if (!mode_checks) begin
          model.take_input(in_data, in_data.record.kind == REC_GAP || in_data.late ? -1 :
                                    batches[0].n);
        end
        if (drain_checks && in_data.record.kind != REC_GAP && !in_data.late && first_restart_n >= 0
            && batches[0].n >= last_restart_n) begin
          drain_new[record_id(in_data.record)] = 1;
        end
        in_cycles.push_back(cycle);
        if (in_data.record.kind != REC_GAP && !in_data.late) packets_in++;
        if (in_data.record.kind == REC_GAP || in_data.late) begin
          void'(gap_items.pop_front());
        end else begin
          emit_index++;
        end
      end
      if (in_released_valid) model.take_released(released_n);

      if (!(in_valid && !in_ready)) sorter_step();
    end
    -> inputs_taken;
  end


  // Output backpressure
  always @(posedge clk) begin
    if (!rst_n) out_ready <= 1'b0;
    else if (now_n < stall_until) out_ready <= 1'b0;
    else if (hold_from >= 0 && now_n >= hold_from && now_n < hold_from + hold_length) out_ready <= 1'b0;
    else out_ready <= ($urandom_range(0, 99) < out_percent);
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  int out_cycles[$];
  int out_records;
  int in_stalls;
  int reset_edges;
  bit xing_taken;
  int oldest_trigger_n;
  int out_released_n;
  bit out_released_seen;
  int restarts_released;
  int restarts_taken;

  // Newest event start not yet covered by a labelled release
  bit       cover_wait;
  oq_time_t cover_crossing;
  int       covered_restarts;
  bit       restart_waiting;
  int       held_ends;

  // A released-through crossing at or after the crossing, in its time base
  function automatic bit released_covers(oq_time_t released, oq_time_t crossing);
    oq_time_t ahead;
    ahead = released - crossing;
    return !ahead[TIME_W-1];
  endfunction

  always @(inputs_taken) begin
    if (!rst_n) begin
      xing_taken = 0;
      cover_wait = 0;
      restart_waiting = 0;
      accepted_since_reset = 0;
      if (reset_edges > 0 && (out_valid === 1'b1 || in_ready === 1'b1)) fail("port open during reset");
      reset_edges++;
    end else begin
      reset_edges = 0;
      if (accepted_inc) begin
        if (accepted_since_reset == watch_trigger) watch_first_n = now_n - latency;
        accepted_since_reset++;
        model.count_accepted++;
      end
      model.count_refused += int'(refused_inc);
      if (truncated_inc) model.count_truncated++;
      if (truncated_packets_inc) model.count_truncated_packets++;
      if (unmatched_inc) begin
        if (!model.count_unmatched.exists(int'(unmatched_column))) model.count_unmatched[int'(unmatched_column)] = 0;
        model.count_unmatched[int'(unmatched_column)]++;
      end

      if (in_valid && !in_ready) in_stalls++;

      // Restart releases in the order of the bx resets, none ahead of its own
      if (xing_valid && xing.restart && restart_crossings.exists(now_n)) restarts_taken++;
      if (out_released_valid && out_released_restart) begin
        restarts_released++;
        if (restarts_released > restarts_taken) begin
          fail($sformatf("restart release %0d with %0d bx resets taken", restarts_released,
                         restarts_taken));
        end
      end

      // The framer cannot label a restart release, so the last event of the
      // old time base must have been covered by a labelled one before it
      if (out_released_valid && out_released_restart) begin
        if (cover_wait) begin
          fail($sformatf("restart released with the event of trigger crossing %0d not covered by a labelled release",
                         cover_crossing));
        end else if (mode_trigger && model.events_out > 0) begin
          covered_restarts++;
        end
        cover_wait      = 0;
        restart_waiting = 0;
      end else if (out_released_valid && cover_wait && released_covers(out_released, cover_crossing)) begin
        cover_wait = 0;
      end
      if (out_valid && out_ready && out_data.kind == OUT_EVENT_START) begin
        cover_wait     = 1;
        cover_crossing = out_data.head.trigger_crossing;
      end
      if (out_valid && out_ready && out_data.kind == OUT_EVENT_END && restart_waiting) held_ends++;
      if (xing_valid && xing.restart && mode_trigger) restart_waiting = 1;
      if (!mode_trigger && !mode_checks && (out_released_valid !== in_released_valid
                            || out_released_restart !== in_released_restart
                            || (in_released_valid && out_released !== in_released))) begin
        fail("released-through differs from the sorter's in triggerless mode");
      end
      if (out_valid && out_ready) begin
        if (stall_length > 0 && stall_until < 0 && restart_index < restart_at.size()
            && now_n >= restart_at[restart_index] && out_data.kind == OUT_EVENT_START) begin
          stall_until = now_n + stall_length;
          $display("tb_trigger: output stalled from crossing %0d to %0d", now_n, stall_until);
        end
        out_cycles.push_back(cycle);
        out_records++;
        if (mode_checks) mode_output(out_data, in_valid && in_ready);
        else if (drain_checks && !model.in_event && out_data.kind == OUT_RECORD
                 && out_data.sorted.record.kind != REC_GAP) drain_output(out_data);
        else if (mode_trigger) model.take_event_item(out_data);
        else model.take_passed(out_data);
      end

      // The model sees a crossing record and a register change when the
      // design does
      if (latency_pending > 0) begin
        model.set_latency(latency_pending);
        latency_pending = 0;
      end
      if (mode_trigger && !xing_taken && out_released_valid) begin
        fail("released-through valid before the first crossing record");
      end
      if (xing_valid) begin
        xing_taken = 1;
        if (xing.restart) model.restart();
        void'(model.take_crossing(now_n, xing.trigger, xing.label, int'(xing.event_number)));
      end

      // Released-through never moves back. In trigger mode it stays behind
      // the oldest event that has not left and at or before the newest
      // crossing record.
      if (out_released_valid && restart_at.size() == 0 && !mode_checks) begin
        if (out_released_seen && model.n_of(out_released, now_n) < out_released_n) begin
          fail($sformatf("released-through moved back to %0d", out_released));
        end
        out_released_n    = model.n_of(out_released, now_n);
        out_released_seen = 1;
        if (mode_trigger) begin
          oldest_trigger_n = model.in_event ? model.current.trigger_n :
                             (model.events.size() > 0) ? model.events[0].trigger_n : now_n + 1;
          if (out_released_n >= oldest_trigger_n) begin
            fail($sformatf("released-through %0d with the event of trigger crossing %0d not sent",
                           out_released, model.time_of(oldest_trigger_n)));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain after a bx reset
  // ---------------------------------------------------------------------------

  // A packet may leave outside an event only when the matcher passes it in
  // triggerless mode, and only a packet of the time base after the restart
  function automatic void drain_output(oq_out_t item);
    int id;
    id = record_id(item.sorted.record);
    if (item.offset != '0 || item.head != '0) fail("passed record with offset or head set");
    if (!drain_new.exists(id)) begin
      fail($sformatf("packet record %0d of crossing %0d (run crossing %0d) passed outside an event, %s",
                     id, item.sorted.record.crossing, packet_n.exists(id) ? packet_n[id] : -1,
                     (packet_n.exists(id) && packet_n[id] < last_restart_n) ?
                     "though its time base ended at a restart" : "though it was not taken after the restart"));
    end else begin
      drain_new.delete(id);
      drain_passed++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mode changes
  // ---------------------------------------------------------------------------

  // A record passed in triggerless mode leaves in the cycle it arrives. Each
  // crossing of the sorter stream must be passed whole or taken whole in
  // trigger mode. With no trigger, packets taken in trigger mode are counted
  // as unmatched and gap records leave on their own.
  localparam int PASSED = 1;
  localparam int TAKEN  = 2;

  int         mode_last;
  int         mode_last_packet;
  int         mode_switches;
  int         mode_taken[int];
  int         mode_packets[2];
  oq_record_t mode_gaps[$];

  function automatic bit passed_now();
    return out_valid && out_ready && out_data.kind == OUT_RECORD && out_data.sorted === in_data
           && out_data.offset == '0 && out_data.head == '0;
  endfunction

  function automatic void mode_output(oq_out_t item, bit in_transfer);
    if (in_transfer && passed_now()) return;
    if (item.kind != OUT_RECORD || item.sorted.record.kind != REC_GAP || item.offset != '0
        || item.head != '0) begin
      fail($sformatf("item of kind %0d (record %0d of crossing %0d) with no trigger accepted", item.kind,
                     record_id(item.sorted.record), item.sorted.record.crossing));
    end else if (mode_gaps.size() == 0 || item.sorted.record !== mode_gaps[0]) begin
      fail($sformatf("gap record %0d not taken in trigger mode, or out of order",
                     record_id(item.sorted.record)));
    end else begin
      void'(mode_gaps.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    int passed;
    if (rst_n && mode_checks && in_valid && in_ready) begin
      passed = passed_now() ? PASSED : TAKEN;
      if (!in_data.crossing_start && passed != mode_last) begin
        fail($sformatf("crossing %0d split between the modes at record %0d", in_data.record.crossing,
                       record_id(in_data.record)));
      end
      if (in_data.record.kind == REC_GAP) begin
        if (passed == TAKEN) mode_gaps.push_back(in_data.record);
      end else begin
        if (mode_last_packet != 0 && passed != mode_last_packet) begin
          mode_switches++;
          $display("tb_trigger: records %s from crossing %0d on, at crossing record %0d",
                   (passed == PASSED) ? "passed" : "taken in trigger mode", in_data.record.crossing, now_n);
        end
        mode_packets[passed-1]++;
        mode_last_packet = passed;
        if (passed == TAKEN) begin
          if (!mode_taken.exists(int'(in_data.record.column))) mode_taken[int'(in_data.record.column)] = 0;
          mode_taken[int'(in_data.record.column)]++;

          // Crossings of a time base that ended in triggerless mode are passed
          if (packet_n.exists(record_id(in_data.record)) && packet_n[record_id(in_data.record)] < last_restart_n)
            fail($sformatf("packet record %0d of crossing %0d, before the restart at run crossing %0d, taken in trigger mode",
                           record_id(in_data.record), in_data.record.crossing, last_restart_n));
        end
      end
      mode_last = passed;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturated refused field
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && out_data.kind == OUT_EVENT_START
        && restart_index > 0 && out_data.head.refused == '1) begin
      saturated_heads++;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  // Periphery reset: the sorter stand-in is reset with the matcher
  task automatic reset_all(int cycles_low);
    $display("tb_trigger: periphery reset of %0d cycles at crossing %0d, %0d events sent, in an event %0b",
             cycles_low, now_n, model.events_out, model.in_event);
    rst_n <= 1'b0;
    repeat (cycles_low) @(posedge clk);
    model.periphery_reset();
    batches.delete();
    items.delete();
    gap_items.delete();
    restarts_due.delete();
    emitting = 0;
    out_released_seen = 0;
    cover_wait = 0;
    restart_waiting = 0;

    // A gap record is offered in the first cycle after the reset
    offer_gap(now_n);
    rst_n <= 1'b1;
  endtask

  initial begin
    int last_final;
    int unmatched_by_column[int];
    int unmatched_total;
    int counted_unmatched;
    int latency_max;
    int unsent_in_window;
    int unsent_outside;
    int unsent_at_start;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    model = new("trigger model");
    set_scenario();
    watch_trigger    = $urandom_range(2, 20);
    watch_record     = $urandom_range(0, 3000);
    watch_record_set = 0;
    watch_first_n    = -1;
    foreach (trigger_at[i]) trigger_crossings[trigger_at[i]] = 1;
    foreach (ecr_at[i]) ecr_crossings[ecr_at[i]] = 1;
    restart_index = 0;
    reset_index   = 0;
    quiet_until = latency + 1;

    model.trigger_mode = mode_trigger;
    model.latency      = latency;
    model.window       = window;
    model.start_time   = start_time;
    model.truncation_allowed = expect_truncation;
    cfg                        = '0;
    cfg.trigger_mode           = mode_trigger;
    cfg.trigger_latency        = LATENCY_W'(latency);
    cfg.trigger_window         = WINDOW_W'(window);
    if (latency_register >= 0) cfg.trigger_latency = LATENCY_W'(latency_register);
    if (window_register >= 0) cfg.trigger_window = WINDOW_W'(window_register);
    cfg.lanes                  = LANES_W'(N_LANES);
    cfg.age_limit              = AGE_LIMIT_RESET;
    $display("tb_trigger: scenario %s, %0d crossings, mode %0d, latency %0d, window %0d, release %0d, depth %0d, start %0d",
             scenario, crossings, mode_trigger, latency, window, release_delay, DEPTH, start_time);

    rst_n      = 1'b0;
    xing_valid = 1'b0;
    in_valid   = 1'b0;
    out_ready  = 1'b0;
    now_n      = -1;
    generating = 0;
    drain_before    = -1000000;
    drain_from      = -1000000;
    last_restart_n  = -1000000;
    first_restart_n = -1;
    u_upsets.start("tb_trigger");
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    generating = 1;
    if (upsets_on) begin
      fork
        if (u_upsets.find("tb_trigger.dut.", "matcher") != 0) u_upsets.inject(100, 1500);
      join_none
    end

    // Run the crossings, then enough more for every window to close, every
    // record to become final and every held loss to be counted
    latency_max = latency;
    foreach (latency_to[i]) if (latency_to[i] > latency_max) latency_max = latency_to[i];
    if (release_delay < TRIG_LATENCY_MAX) latency_max = TRIG_LATENCY_MAX;
    while (now_n < crossings + latency_max + release_delay + lag_length + 20) begin
      @(posedge clk);

      // Each periphery reset waits for an event being sent, for a while
      if (reset_index < per_reset_at.size() && now_n >= per_reset_at[reset_index]
          && (!resets_wait || model.in_event || now_n >= per_reset_at[reset_index] + 300)) begin
        reset_index++;
        reset_all((reset_cycles > 0) ? reset_cycles : $urandom_range(1, 6));
        if (quiet_after_reset) quiet_until = now_n + latency + 1;
      end
    end
    // The stand-in may still hold a backlog, and its crossings are sent first
    while (batches.size() > 0 && batches[0].n < crossings + latency + 8 || gap_items.size() > 0) begin
      @(posedge clk);
    end
    generating = 0;
    repeat (2000) @(posedge clk);

    // Accounting
    if (model.in_event) fail("run ended inside an event");
    if (model.events.size() != 0) fail($sformatf("%0d accepted triggers without an event", model.events.size()));
    if (mode_trigger && model.gaps.size() != 0) fail($sformatf("%0d gap records not forwarded", model.gaps.size()));
    if (!mode_trigger && model.passed.size() != 0)
      fail($sformatf("%0d records not passed, the first of crossing %0d (id %0d)", model.passed.size(),
                     model.passed[0].record.crossing, record_id(model.passed[0].record)));
    if (model.count_accepted != model.accepted) fail($sformatf("accepted count %0d, expected %0d", model.count_accepted, model.accepted));
    if (model.count_refused != model.refused_total) fail($sformatf("refused count %0d, expected %0d", model.count_refused, model.refused_total));
    if (model.count_truncated != model.events_truncated) fail($sformatf("truncated count %0d, %0d events marked", model.count_truncated, model.events_truncated));
    if (expect_truncation && model.events_truncated == 0) fail("the full buffer truncated no event");

    // With no trigger pending the released-through crossing is the newest
    // crossing record
    if (cfg.trigger_mode && (!out_released_valid || out_released != model.time_of(now_n))) begin
      fail($sformatf("released-through %0d (valid %0b) at the end, newest crossing record %0d", out_released,
                     out_released_valid, model.time_of(now_n)));
    end
    if (expect_refusal && model.refused_total == 0) fail("no trigger was refused");
    if (!quiet_after_reset && model.events_before_first == 0) begin
      fail("no event had a window before the first crossing record after a reset");
    end

    // Packets taken in trigger mode are all counted as unmatched by now
    if (mode_checks) begin
      if (mode_switches != mode_at.size() + mode_after_restart.size() + mode_with_restart)
        fail($sformatf("%0d changes of mode in the stream, %0d set", mode_switches,
                       mode_at.size() + mode_after_restart.size() + mode_with_restart));
      if (mode_gaps.size() != 0) fail($sformatf("%0d gap records taken in trigger mode not sent", mode_gaps.size()));
      foreach (mode_taken[c]) begin
        if (!model.count_unmatched.exists(c) || model.count_unmatched[c] != mode_taken[c])
          fail($sformatf("column %0d: %0d unmatched counted, %0d packets taken in trigger mode", c,
                         model.count_unmatched.exists(c) ? model.count_unmatched[c] : 0, mode_taken[c]));
      end
      foreach (model.count_unmatched[c]) begin
        if (!mode_taken.exists(c)) fail($sformatf("column %0d: %0d unmatched counted, none taken in trigger mode",
                                                  c, model.count_unmatched[c]));
      end
      $display("tb_trigger: %0d packets passed, %0d taken in trigger mode, %0d changes of mode",
               mode_packets[0], mode_packets[1], mode_switches);
    end

    // One record per cycle with no bubble: every input transfer leaves after
    // the same number of cycles, and the input never waits
    if (full_rate) begin
      if (in_stalls != 0) fail($sformatf("input held for %0d cycles with the output always ready", in_stalls));
      if (out_cycles.size() != in_cycles.size()) begin
        fail($sformatf("%0d records in, %0d out", in_cycles.size(), out_cycles.size()));
      end else if (in_cycles.size() > 0) begin
        foreach (in_cycles[i]) begin
          if (out_cycles[i] - in_cycles[i] != out_cycles[0] - in_cycles[0]) begin
            fail($sformatf("record %0d took %0d cycles, the first took %0d", i, out_cycles[i] - in_cycles[i],
                           out_cycles[0] - in_cycles[0]));
            break;
          end
        end
        $display("tb_trigger: %0d records passed, each after %0d cycles", in_cycles.size(),
                 out_cycles[0] - in_cycles[0]);
        if (out_cycles[0] != in_cycles[0]) fail("triggerless mode adds latency");
      end
    end

    if (mode_trigger && !expect_truncation && exact_unmatched) begin
      last_final = now_n - latency - 1;
      model.unmatched_expected(last_final, unmatched_by_column, unmatched_total);
      counted_unmatched = 0;
      foreach (model.count_unmatched[c]) counted_unmatched += model.count_unmatched[c];
      foreach (unmatched_by_column[c]) begin
        if (!model.count_unmatched.exists(c) || model.count_unmatched[c] != unmatched_by_column[c])
          fail($sformatf("column %0d: %0d unmatched counted, expected %0d", c,
                         model.count_unmatched.exists(c) ? model.count_unmatched[c] : 0, unmatched_by_column[c]));
      end
      if (counted_unmatched != unmatched_total)
        fail($sformatf("%0d unmatched counted, expected %0d", counted_unmatched, unmatched_total));
    end

    // Every packet of a final crossing that no event sent is counted once,
    // as a truncation loss when it lies in a window of an accepted trigger
    // and as unmatched otherwise
    if (mode_trigger && !mode_checks && exact_losses) begin
      last_final = now_n - model.latency - 1;
      model.unsent_expected(last_final, unsent_in_window, unsent_outside);
      counted_unmatched = 0;
      foreach (model.count_unmatched[c]) counted_unmatched += model.count_unmatched[c];
      if (counted_unmatched + model.count_truncated_packets != unsent_in_window + unsent_outside)
        fail($sformatf("%0d unmatched and %0d truncation losses counted, %0d packets not sent",
                       counted_unmatched, model.count_truncated_packets, unsent_in_window + unsent_outside));
      if (exact_window_losses && model.count_truncated_packets != unsent_in_window)
        fail($sformatf("%0d truncation losses counted, %0d packets of accepted windows not sent",
                       model.count_truncated_packets, unsent_in_window));
      if (exact_window_losses && counted_unmatched != unsent_outside)
        fail($sformatf("%0d unmatched counted, %0d packets outside every accepted window not sent",
                       counted_unmatched, unsent_outside));
      if (expect_window_losses && unsent_in_window == 0) fail("no packet of an accepted window was lost");
      if (expect_start_losses) begin
        unsent_at_start = model.unsent_at_latency_max_start(last_final);
        if (unsent_at_start == 0) fail("no packet lost at the first crossing of a window of the largest latency");
        $display("tb_trigger: %0d packets lost only at the first crossing of a window of latency %0d",
                 unsent_at_start, TRIG_LATENCY_MAX);
      end
      $display("tb_trigger: %0d packets not sent, %0d of them in accepted windows; %0d counted unmatched, %0d as truncation losses",
               unsent_in_window + unsent_outside, unsent_in_window, counted_unmatched,
               model.count_truncated_packets);
    end

    // Where resets keep the count from balancing, a packet is still sent or
    // counted, never both
    if (mode_trigger && !mode_checks && !exact_losses) begin
      counted_unmatched = 0;
      foreach (model.count_unmatched[c]) counted_unmatched += model.count_unmatched[c];
      if (counted_unmatched + model.count_truncated_packets > packets_in - model.records_out)
        fail($sformatf("%0d unmatched and %0d truncation losses counted, but only %0d of %0d packets not sent",
                       counted_unmatched, model.count_truncated_packets, packets_in - model.records_out,
                       packets_in));
    end

    // Each restart reaches the framer exactly once, from the matcher in
    // trigger mode or from the sorter through the triggerless path
    if (restarts_released != restart_crossings.size())
      fail($sformatf("%0d restart releases for %0d restarts", restarts_released, restart_crossings.size()));

    // After a restart in trigger mode every packet of the old time bases is
    // sent in an event or counted, and those of the new time base are passed
    // once MODE is clear. A periphery reset loses what the matcher holds
    // uncounted.
    if (drain_checks) begin
      counted_unmatched = 0;
      foreach (model.count_unmatched[c]) counted_unmatched += model.count_unmatched[c];
      if (per_reset_at.size() == 0
          && counted_unmatched + model.count_truncated_packets != packets_in - model.records_out - drain_passed)
        fail($sformatf("%0d unmatched and %0d truncation losses counted, %0d packets neither sent nor passed",
                       counted_unmatched, model.count_truncated_packets,
                       packets_in - model.records_out - drain_passed));
      if (!cfg.trigger_mode && drain_new.size() != 0)
        fail($sformatf("%0d packets of the new time base not passed in triggerless mode", drain_new.size()));
      if (cfg.trigger_mode && drain_passed != 0)
        fail($sformatf("%0d packets passed with MODE set", drain_passed));
      $display("tb_trigger: %0d packets in, %0d sent in events, %0d passed, %0d unmatched, %0d truncation losses",
               packets_in, model.records_out, drain_passed, counted_unmatched, model.count_truncated_packets);
    end

    $display("tb_trigger: %0d triggers accepted, %0d refused, %0d events (%0d empty, %0d truncated, %0d before the first crossing record after a reset), %0d records, %0d copies, %0d gaps, pending up to %0d",
             model.accepted, model.refused_total, model.events_out, model.events_empty,
             model.events_truncated, model.events_before_first, model.records_out, model.copies_out, model.gaps_out, model.max_pending);
    $display("tb_trigger: matching properties %s, watching accepted trigger %0d and input record %0d%s",
             (mode_trigger && latency_at.size() == 0 && restart_at.size() == 0) ? "on" : "off",
             watch_trigger, watch_record, watch_record_set ? " of its window" : "");

    // Checks of the added scenarios
    if (latency_register >= 0 && model.events_out == 0) fail("no event with the clamped latency and window");
    if (scenario == "refused_restart") begin
      if (saturated_heads == 0) fail("no event start after the restart reported 255 refused triggers");
      $display("tb_trigger: %0d event starts with a saturated refused field", saturated_heads);
    end
    if (scenario == "restart_held") begin
      if (held_ends == 0 || covered_restarts != restart_crossings.size())
        fail($sformatf("%0d events ended between a bx reset and its restart release, %0d of %0d restarts covered",
                       held_ends, covered_restarts, restart_crossings.size()));
      $display("tb_trigger: %0d events ended between a bx reset and its restart release", held_ends);
    end
    if (scenario == "sparse" && model.max_pending != 1) begin
      fail($sformatf("up to %0d triggers pending, every trigger should find none", model.max_pending));
    end
    if (scenario == "forget") begin
      counted_unmatched = 0;
      foreach (model.count_unmatched[c]) counted_unmatched += model.count_unmatched[c];
      if (counted_unmatched == 0 || model.events_out < 90) begin
        fail($sformatf("%0d records discarded, %0d events", counted_unmatched, model.events_out));
      end
    end

    if (upsets_on) u_upsets.report(5);
    errors += model.errors + u_upsets.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
