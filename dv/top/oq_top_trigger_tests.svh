// =============================================================================
// oq_top_trigger_tests.svh : trigger-matched mode tests of the top level
// =============================================================================

localparam logic [15:0] TRIG_ADDR_MODE    = 16'h0001;
localparam logic [15:0] TRIG_ADDR_LANES   = 16'h0002;
localparam logic [15:0] TRIG_ADDR_LATENCY = 16'h0007;

// Crossings after the end of a register write until the periphery is sure to
// use it: the bridge copy with a wide margin
localparam int TRIG_SETTLE = 200;

// Crossings before the end of a register write in which the register can
// change: the last data byte, its acknowledge and the stop condition, ten
// bit times of 40 crossings at 1 MHz
localparam int TRIG_WRITE_TAIL = 400;

// Bx cycles to wait for the events still owed at the end of a test
localparam int TRIG_DRAIN = 4 * `OQ_SORT_WINDOW + 3000;

// =============================================================================
// State
// =============================================================================

oq_trigger_board trig_board;
int              trig_period;
int              trig_sent;
longint          trig_missing_events;
longint          trig_window_hits;
longint          trig_delivered_copies;
longint          trig_at_risk;
longint          trig_excused_copies;
longint          trig_excused_hits;
longint          trig_excused_by_busy;
test_totals_t    trig_totals;

// Triggers are queued a symbol ahead of the driver, so they act exactly
// trig_period crossings apart
always @(posedge bx_clk) begin
  if (env_ready && trig_period > 0 && fastcmd.queued_bits() < 8) begin
    fastcmd.send(FC_TRIGGER);
    fastcmd.send_idle(trig_period - 1);
    trig_sent++;
  end
end

// Largest distance from now back to the released-through crossing that the
// idle blocks of lane 0 name
int trig_max_lag;

always @(posedge bx_clk) begin
  int key;
  int released;
  if (trig_board != null) begin
    trig_board.update();

    // The newest crossing with the label and epoch of the idle blocks
    key = rx[0].released_epoch * LABEL_MOD + rx[0].released_label;
    if (trig_board.trigger_mode && model.next_crossing > trig_board.unsure_until && rx[0].locked
        && rx[0].released_valid != 0 && model.crossings_of_key.exists(key)) begin
      released = model.crossings_of_key[key][$];
      if (model.next_crossing - released > trig_max_lag) trig_max_lag = model.next_crossing - released;
    end
  end
end

// =============================================================================
// Helpers
// =============================================================================

function automatic int trig_owed();
  int owed;
  owed = 0;
  foreach (trig_board.triggers[i]) begin
    if (!trig_board.triggers[i].got && trig_board.triggers[i].need == TRIG_REQUIRED) owed++;
  end
  return owed;
endfunction

// Hits of crossings first to last that were not delivered outside events and
// carry no busy-pixel risk
function automatic longint trig_undelivered(int first, int last);
  longint count;
  count = 0;
  foreach (model.hits[i]) begin
    if (model.hits[i].crossing < first || model.hits[i].crossing > last) continue;
    if (!model.hits[i].delivered && !model.hits[i].at_risk) count++;
  end
  return count;
endfunction

function automatic longint trig_delivered(int first, int last);
  longint count;
  count = 0;
  foreach (model.hits[i]) begin
    if (model.hits[i].crossing < first || model.hits[i].crossing > last) continue;
    if (model.hits[i].delivered) count++;
  end
  return count;
endfunction

// Bodies of the shared tasks, compiled once as static methods
class trigger_tasks;

  static task automatic trig_write(logic [15:0] address, logic [15:0] data);
    i2c_write(address, data);
    if (!i2c_ok) harness_fail($sformatf("trigger: write of %h to register %h not acknowledged", data, address));
  endtask

  // The change acts somewhere inside the write, so triggers during it and
  // shortly after may meet either setting
  static task automatic trig_set_mode(bit trigger_mode);
    int start;
    bit old_mode;
    start    = model.next_crossing;
    old_mode = trig_board.trigger_mode;
    trig_board.set_unsure(1000000);
    // merge of crossings restarts as the write starts
    if (old_mode && !trigger_mode) merge.mode_return(rx);
    trig_write(TRIG_ADDR_MODE, 16'(trigger_mode));
    trig_board.trigger_mode = trigger_mode;
    trig_board.settle_change(start, model.next_crossing - TRIG_WRITE_TAIL, old_mode, TRIG_SETTLE);
  endtask

  static task automatic trig_set_latency(int latency, int window);
    logic [15:0] words[$];
    trig_board.set_unsure(1000000);
    words.push_back(16'(latency));
    words.push_back(16'(window));
    i2c.write_words(i2c.chip_address(chip_id), TRIG_ADDR_LATENCY, words, i2c_ok);
    if (!i2c_ok) harness_fail("trigger: latency and window write not acknowledged");
    trig_board.raise_latency(trig_board.latency_in_use(latency));
    trig_board.latency = trig_board.latency_in_use(latency);
    trig_board.window  = trig_board.window_in_use(window);
    trig_board.set_unsure(TRIG_SETTLE);
  endtask

  static task automatic trig_start(int crossings);
    set_watchdog(crossings + TRIG_DRAIN + TEST_BALANCE_CYCLES + 15000);
    trig_board = new(cfg, model, scoreboard);
    power_up();
    i2c.set_rate(1000);
  endtask

  // Waits for every owed event, then prints the accounting; returns the
  // unexplained misses
  static task automatic trig_finish(string what, output longint unexplained);
    int     waited;
    int     due;
    longint window_hits;
    longint delivered;
    longint at_risk;
    longint sure;
    longint required_missing;

    trig_period = 0;
    stop_tracks();
    waited = 0;
    while (trig_owed() > 0 && waited < TRIG_DRAIN) begin
      wait_bx(10);
      waited += 10;
    end
    wait_bx(200);
    merge.flush(rx);
    while (merge.merged.size() > 0) scoreboard.take_merged(merge.merged.pop_front());
    scoreboard.check_format_turns();

    for (int l = 0; l < N_LANES; l++) begin
      if (rx[l].header_errors != 0 || rx[l].format_errors != 0) begin
        scoreboard.fail($sformatf("lane %0d: %0d header errors, %0d format errors", l,
                                  rx[l].header_errors, rx[l].format_errors));
      end
    end
    if (merge.order_errors != 0) scoreboard.fail($sformatf("%0d lane merge order errors", merge.order_errors));

    due = model.next_crossing;
    unexplained = trig_board.account(due, window_hits, delivered, at_risk, sure, required_missing);
    trig_missing_events   = required_missing;
    trig_window_hits      = window_hits;
    trig_delivered_copies = delivered;
    trig_at_risk          = at_risk;
    $display("%s: %0d triggers acted, %0d events received (%0d empty, %0d truncated), %0d owed events missing",
             what, trig_board.triggers.size(), trig_board.events_received, trig_board.events_empty,
             trig_board.events_truncated, required_missing);
    $display("%s: %0d hit copies in the windows of received events, %0d delivered, %0d missing after a busy-pixel risk, %0d missing otherwise",
             what, window_hits, delivered, at_risk, sure);
    trig_board.print_needs(what);
    $display("%s: released-through of lane 0 at most %0d crossings behind now", what, trig_max_lag);
    $display("%s: %0d crossings outside events (%0d late, %0d gap), %0d hits in them",
             what, scoreboard.normal_crossings + scoreboard.late_crossings, scoreboard.late_crossings,
             scoreboard.gap_crossings, scoreboard.delivered_hits);
    trig_balance(what, due);
    final_checked = 1;
    final_not_due = 0;
  endtask

  // Losses against the chip-wide counters. Every hit is written into an end
  // of column (TOTAL_HITS), lost at its pixel (TOTAL_LOST_HITS) or dropped at
  // a full end of column (TOTAL_OVERFLOW_HITS), which the gap crossings
  // report. TOTAL_LOST_HITS also holds hits outside every window, which no
  // event shows, so the excused copies are matched against it as a bound:
  // their hits must be within the counted losses, and every counted pixel
  // loss must be a hit with a busy cause that reached no event and no
  // crossing. A periphery reset counts the hits that it flushes twice and
  // loses the gap records that the periphery holds, so it leaves bounds only.
  static task automatic trig_balance(string what, int due);
    longint sent;
    longint gap_total;
    longint counted;
    longint risky;
    longint elsewhere;
    bit     exact;

    // Hits of the last crossings are still in their columns
    wait_bx(TOT_MAX + 4 * N_STATIONS + 64);
    test_read_totals(directed_tasks::test_totals_from_columns(), trig_totals);
    trig_board.excused_hits(due, trig_excused_copies, trig_excused_hits, trig_excused_by_busy, elsewhere);
    risky     = trig_board.risky_undelivered(due);
    sent      = 0;
    foreach (model.hits[i]) if (model.hits[i].crossing <= due) sent++;
    gap_total = 0;
    foreach (scoreboard.gap_hits[c]) gap_total += scoreboard.gap_hits[c];
    counted   = trig_totals.lost_hits + trig_totals.overflow_hits;
    exact     = trig_board.periphery_resets == 0;

    $display("%s: hits sent %0d, TOTAL_HITS %0d, TOTAL_LOST_HITS %0d, TOTAL_OVERFLOW_HITS %0d in %0d packets (gap crossings report %0d), PER_LOST_HITS %0d, TRUNCATED_PACKETS %0d",
             what, sent, trig_totals.hits, trig_totals.lost_hits, trig_totals.overflow_hits,
             trig_totals.overflow_packets, gap_total, trig_totals.per_lost_hits, trig_totals.truncated_packets);
    $display("%s: %0d copies missing from events that are not truncated excused by a busy pixel or a reset, %0d distinct hits in no event (%0d of them with a busy cause), counted losses %0d, hits with a busy cause or a reset in no event %0d",
             what, trig_excused_copies, trig_excused_hits, trig_excused_by_busy, counted, risky);

    if (exact && trig_totals.hits + counted != sent)
      harness_fail($sformatf("%s: %0d hits sent, TOTAL_HITS + TOTAL_LOST_HITS + TOTAL_OVERFLOW_HITS %0d", what, sent,
                             trig_totals.hits + counted));
    if (!exact && trig_totals.hits + counted < sent)
      harness_fail($sformatf("%s: %0d hits sent, TOTAL_HITS + TOTAL_LOST_HITS + TOTAL_OVERFLOW_HITS only %0d", what, sent,
                             trig_totals.hits + counted));
    if (exact && trig_totals.per_lost_hits == 0 && gap_total != trig_totals.overflow_hits)
      harness_fail($sformatf("%s: gap crossings report %0d hits, TOTAL_OVERFLOW_HITS %0d", what, gap_total,
                             trig_totals.overflow_hits));
    if (exact && trig_excused_hits > counted)
      harness_fail($sformatf("%s: %0d excused hits in no event, %0d counted as lost", what, trig_excused_hits,
                             counted));
    if (!exact && trig_excused_by_busy > counted)
      harness_fail($sformatf("%s: %0d hits in no event with a busy cause, %0d counted as lost", what,
                             trig_excused_by_busy, counted));
    if (trig_board.events_truncated == 0 && trig_totals.truncated_packets != 0)
      harness_fail($sformatf("%s: TRUNCATED_PACKETS %0d with no event marked truncated", what,
                             trig_totals.truncated_packets));
    if (trig_totals.lost_hits > risky)
      harness_fail($sformatf("%s: TOTAL_LOST_HITS %0d, only %0d hits with a busy cause reached no event", what,
                             trig_totals.lost_hits, risky));
  endtask
endclass

task automatic trig_write(logic [15:0] address, logic [15:0] data);
  trigger_tasks::trig_write(address, data);
endtask

task automatic trig_set_mode(bit trigger_mode);
  trigger_tasks::trig_set_mode(trigger_mode);
endtask

task automatic trig_set_latency(int latency, int window);
  trigger_tasks::trig_set_latency(latency, window);
endtask

task automatic trig_start(int crossings);
  trigger_tasks::trig_start(crossings);
endtask

task automatic trig_finish(string what, output longint unexplained);
  trigger_tasks::trig_finish(what, unexplained);
endtask

// =============================================================================
// Tests
// =============================================================================

// Trigger target of the requirements: half the peak load, a trigger every 40
// crossings, latency 400 and window 3 over 10,000 crossings
task automatic trig_target();
  longint unexplained;
  longint outside;
  longint hits_before;
  string  target;
  trig_start(10000);

  // Latency 400 and window 3 are the reset values, so only the mode is
  // written, which keeps the setup of the full-size build short
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  hits_before = scoreboard.delivered_hits;

  model.measuring = 1;
  start_random_tracks(0.11);
  trig_period = 40;
  wait_bx(10000);
  model.measuring = 0;
  trig_finish("trigger_target", unexplained);

  outside = trig_board.hits_outside(model.next_crossing);
  target = "top_trigger_target";
  if (fine_time_on) target = "top_trigger_target_ft";
  $display("Trigger-mode target measured by make test (%s)", target);
  $display("  hit copies in windows: %0d, delivered %0d, missing %0d (%0d of them on a pixel that an earlier hit may have kept busy)",
           trig_window_hits, trig_delivered_copies, trig_window_hits - trig_delivered_copies, trig_at_risk);
  $display("  every hit in a window delivered in each of its events: %s (%0d misses without a busy pixel, %0d events missing)",
           (unexplained == 0) ? "met" : "MISSED", unexplained - trig_missing_events, trig_missing_events);
  $display("  hits outside every window delivered: %0d of %0d, %s",
           scoreboard.delivered_hits - hits_before, outside,
           (scoreboard.delivered_hits == hits_before) ? "met" : "MISSED");
  $display("  copies delivered of copies in windows: %0d of %0d; %0d copies excused by a busy pixel, from %0d hits in no event",
           trig_delivered_copies, trig_window_hits, trig_excused_copies, trig_excused_hits);
  $display("  excused hits within the counted losses: %0d of TOTAL_LOST_HITS %0d (+ TOTAL_OVERFLOW_HITS %0d), %s",
           trig_excused_hits, trig_totals.lost_hits, trig_totals.overflow_hits,
           (trig_excused_hits <= trig_totals.lost_hits + trig_totals.overflow_hits) ? "met" : "MISSED");
  if (unexplained != 0 || scoreboard.delivered_hits != hits_before) harness_fail("trigger-mode target missed");
  if (trig_board.events_received < 200) harness_fail($sformatf("only %0d events", trig_board.events_received));
  expect_fine_time();
endtask

// No hits: every event is sent, empty
task automatic trig_empty();
  longint unexplained;
  trig_start(2000);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  trig_period = 40;
  wait_bx(2000);
  trig_finish("trigger_empty", unexplained);
  if (trig_board.events_empty != trig_board.events_received)
    harness_fail($sformatf("%0d events not empty", trig_board.events_received - trig_board.events_empty));
  if (trig_board.events_received < 45) harness_fail($sformatf("only %0d events", trig_board.events_received));
  if (unexplained != 0) harness_fail("events missing");
endtask

// Latency 500 with the 64-crossing sort window at peak, which the latency
// buffer must hold without truncation
task automatic trig_latency_buffer(int crossings);
  longint unexplained;
  trig_start(crossings);
  trig_set_latency(500, 3);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  start_random_tracks(0.22);
  trig_period = 40;
  wait_bx(crossings);
  trig_finish("trigger_latency_buffer", unexplained);

  // Events whose windows start before the change to trigger mode may be
  // truncated by rule, and the scoreboard fails any other
  if (unexplained != 0) harness_fail($sformatf("%0d hits or events missing", unexplained));
endtask

// Periphery reset alone in trigger mode, with triggers during the recovery
task automatic trig_per_reset();
  longint unexplained;
  trig_start(3000);
  trig_set_latency(100, 3);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  start_random_tracks(0.1);
  trig_period = 20;
  wait_bx(700);
  trig_board.periphery_reset(1000000);
  $display("trigger_per_reset: periphery reset at crossing %0d", model.next_crossing);
  per_reset(5);
  trig_board.periphery_reset(TRIG_SETTLE + 400);
  wait_bx(1500);
  trig_finish("trigger_per_reset", unexplained);
  if (unexplained != 0) harness_fail($sformatf("%0d hits or events missing", unexplained));
endtask

// Mode changes under traffic: hits are sent as crossings in triggerless mode
// and only in events in trigger mode
task automatic trig_mode_change();
  longint unexplained;
  int     start;
  int     on_first[2];
  int     on_last[2];
  int     off_first;
  int     off_last;
  longint count;

  trig_start(5000);
  trig_set_latency(100, 4);
  start_random_tracks(0.08);
  trig_period = 30;
  start = model.next_crossing;
  wait_bx(900);
  for (int round = 0; round < 2; round++) begin
    if (round == 1) begin
      off_first = model.next_crossing;
      trig_set_mode(0);
      off_last = model.next_crossing;
      wait_bx(1500);
    end
    on_first[round] = model.next_crossing;
    trig_set_mode(1);
    on_last[round] = model.next_crossing;
    wait_bx(1200);
  end
  trig_finish("trigger_mode_change", unexplained);
  if (unexplained != 0) harness_fail($sformatf("%0d hits or events missing", unexplained));

  // Crossings released before each change to trigger mode, and those of the
  // triggerless stretch once its last event has left, go out as crossings
  count = trig_undelivered(start, on_first[0] - `OQ_SORT_WINDOW - 50);
  if (count != 0) harness_fail($sformatf("%0d hits before the first change not sent as crossings", count));
  count = trig_undelivered(off_last + 300, on_first[1] - `OQ_SORT_WINDOW - 50);
  if (count != 0) harness_fail($sformatf("%0d hits of the triggerless stretch not sent as crossings", count));
  count = trig_delivered(on_last[0] + 50, off_first - 50);
  if (count != 0) harness_fail($sformatf("%0d hits sent as crossings in trigger mode", count));
  count = trig_delivered(on_last[1] + 50, model.next_crossing);
  if (count != 0) harness_fail($sformatf("%0d hits sent as crossings after the second change", count));
endtask

// One lane and a burst of whole super-pixels under windows that overlap four
// times, so that the events back up on the lane and the release lags far
// behind the crossing records, then empty crossings. Each super-pixel is hit
// once in 64 crossings, which no busy rule of the model touches.
task automatic trig_release_lag();
  longint unexplained;
  longint beyond;
  int     sp;
  trig_start(3000);
  trig_write(TRIG_ADDR_LANES, 16'd1);
  trig_set_latency(400, 8);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE + 200);
  trig_period = 40;
  for (int i = 0; i < 300; i++) begin
    sp = i % (N_STATIONS * (N_COLS / SP_COLS));
    for (int p = 0; p < 4 * SP_COLS; p++) begin
      add_hit(4 * (sp / (N_COLS / SP_COLS)) + p / SP_COLS, (sp % (N_COLS / SP_COLS)) * SP_COLS + p % SP_COLS,
              model.next_internal + 20 + i, 1 + (i + p) % 3);
    end
  end

  // Overlapping windows over the whole burst, then sparse triggers
  wait_bx(410);
  trig_period = 2;
  wait_bx(310);
  trig_period = 40;
  wait_bx(1500);
  trig_finish("trigger_release_lag", unexplained);
  beyond = trig_board.missing_beyond_gaps();
  $display("trigger_release_lag: %0d hits of windows missing beyond the losses of the gap crossings", beyond);
  if (beyond != 0) harness_fail($sformatf("%0d hits of windows lost without a gap", beyond));
  if (trig_missing_events != 0) harness_fail($sformatf("%0d events missing", trig_missing_events));
  if (trig_board.events_truncated != 0) harness_fail($sformatf("%0d events truncated", trig_board.events_truncated));
endtask

// BCR and ECR between triggers and their windows: labels and epochs change,
// event numbers restart at each ECR, and the windows stay in internal time
task automatic trig_bcr_ecr();
  longint unexplained;
  trig_start(3000);
  trig_write(16'h0003, 16'd3000);
  trig_set_latency(100, 8);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  start_random_tracks(0.1);
  trig_period = 25;
  for (int i = 0; i < 6; i++) begin
    wait_bx(330);
    fastcmd.send((i % 2 == 0) ? FC_ECR : FC_BCR);
  end
  wait_bx(600);
  if (model.epoch != 6 % 4) harness_fail($sformatf("epoch %0d after six BCR and ECR commands", model.epoch));
  trig_finish("trigger_bcr_ecr", unexplained);
  if (unexplained != 0) harness_fail($sformatf("%0d hits or events missing", unexplained));
endtask

// =============================================================================
// Dispatch
// =============================================================================

// One static method per test, so that Verilator compiles each test as a
// function of its own and not into the process that dispatches
class trigger_tests;

  static task automatic target();
    trig_target();
  endtask

  static task automatic empty();
    trig_empty();
  endtask

  static task automatic latency_buffer(int crossings);
    trig_latency_buffer(crossings);
  endtask

  static task automatic per_reset();
    trig_per_reset();
  endtask

  static task automatic mode_change();
    trig_mode_change();
  endtask

  static task automatic release_lag();
    trig_release_lag();
  endtask

  static task automatic bcr_ecr();
    trig_bcr_ecr();
  endtask

  static task automatic upset();
    trig_upset();
  endtask

endclass

function automatic bit trig_test_known(string name);
  return name inside {"trigger_target", "trigger_empty", "trigger_latency_buffer",
                      "trigger_per_reset", "trigger_mode_change", "trigger_release_lag",
                      "trigger_bcr_ecr", "trigger_upset"};
endfunction

task automatic run_trigger_test(string name);
  case (name)
    "trigger_target":         trigger_tests::target();
    "trigger_empty":          trigger_tests::empty();
    "trigger_latency_buffer": trigger_tests::latency_buffer(2000);
    "trigger_per_reset":      trigger_tests::per_reset();
    "trigger_mode_change":    trigger_tests::mode_change();
    "trigger_release_lag":    trigger_tests::release_lag();
    "trigger_bcr_ecr":        trigger_tests::bcr_ecr();
    "trigger_upset":          trigger_tests::upset();
    default:                  harness_fail($sformatf("unknown test %s", name));
  endcase
endtask
