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
  // unexplained misses. After a bx reset the hit balance starts at its first
  // crossing.
  static task automatic trig_finish(string what, output longint unexplained, input int first = 0);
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
      if (rx[l].idle_behind + rx[l].idle_unplaced != 0) begin
        scoreboard.fail($sformatf("lane %0d: %0d idle keys before the last key, %0d that name no crossing", l,
                                  rx[l].idle_behind, rx[l].idle_unplaced));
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
    trig_balance(what, due, first);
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
  // A balance from the first crossing after a bx reset, whose bx counters
  // start there, allows TOTAL_HITS the start-queue packets of the crossings
  // before it, and leaves the gap records, which span the reset, unchecked.
  static task automatic trig_balance(string what, int due, int first = 0);
    longint sent;
    longint gap_total;
    longint counted;
    longint risky;
    longint elsewhere;
    longint allowed;
    bit     exact;

    // Hits of the last crossings are still in their columns
    wait_bx(TOT_MAX + 4 * N_STATIONS + 64);
    test_read_totals(directed_tasks::test_totals_from_columns(), trig_totals);
    trig_board.excused_hits(due, trig_excused_copies, trig_excused_hits, trig_excused_by_busy, elsewhere);
    risky     = trig_board.risky_undelivered(due);
    sent      = 0;
    foreach (model.hits[i]) if (model.hits[i].crossing >= first && model.hits[i].crossing <= due) sent++;
    allowed   = (first > 0) ? longint'(TEST_SP_COLUMNS) * 4 * (4 * TEST_SP_COLS) : 0;
    gap_total = 0;
    foreach (scoreboard.gap_hits[c]) gap_total += scoreboard.gap_hits[c];
    counted   = trig_totals.lost_hits + trig_totals.overflow_hits;
    exact     = trig_board.periphery_resets == 0;

    if (first > 0) $display("%s: hit balance from crossing %0d, the first after the bx reset", what, first);
    $display("%s: hits sent %0d, TOTAL_HITS %0d, TOTAL_LOST_HITS %0d, TOTAL_OVERFLOW_HITS %0d in %0d packets (gap crossings report %0d), PER_LOST_HITS %0d, TRUNCATED_PACKETS %0d",
             what, sent, trig_totals.hits, trig_totals.lost_hits, trig_totals.overflow_hits,
             trig_totals.overflow_packets, gap_total, trig_totals.per_lost_hits, trig_totals.truncated_packets);
    $display("%s: %0d copies missing from events that are not truncated excused by a busy pixel or a reset, %0d distinct hits in no event (%0d of them with a busy cause), counted losses %0d, hits with a busy cause or a reset in no event %0d",
             what, trig_excused_copies, trig_excused_hits, trig_excused_by_busy, counted, risky);

    if (exact && (trig_totals.hits + counted < sent || trig_totals.hits + counted > sent + allowed))
      harness_fail($sformatf("%s: %0d hits sent, TOTAL_HITS + TOTAL_LOST_HITS + TOTAL_OVERFLOW_HITS %0d", what, sent,
                             trig_totals.hits + counted));
    if (!exact && trig_totals.hits + counted < sent)
      harness_fail($sformatf("%s: %0d hits sent, TOTAL_HITS + TOTAL_LOST_HITS + TOTAL_OVERFLOW_HITS only %0d", what, sent,
                             trig_totals.hits + counted));
    if (exact && first == 0 && trig_totals.per_lost_hits == 0 && gap_total != trig_totals.overflow_hits)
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

task automatic trig_finish(string what, output longint unexplained, input int first = 0);
  trigger_tasks::trig_finish(what, unexplained, first);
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
// Bx reset in trigger mode
// =============================================================================

// PER_LOST_PACKETS to TRUNCATED_PACKETS, low halves, in one transfer
localparam logic [15:0] TRIG_ADDR_PER_COUNTERS = 16'h3102;
localparam int          TRIG_PER_COUNTERS      = 7;
localparam int          TRIG_UNMATCHED         = 6;

// Clusters per four pixel columns per crossing, and the crossings from the
// start of the traffic to the first of the three triggers
localparam real TRIG_DRAIN_LOAD  = 0.03;
localparam int  TRIG_DRAIN_FIRST = 440;
localparam int  TRIG_DRAIN_SPAN  = 40;

// Crossings from the last trigger to the bx reset
localparam int TRIG_DRAIN_RESET = 60;

// Crossings before the bx reset from which a packet is sure to have reached
// the sorter, as the due crossing of the harness takes them
localparam int TRIG_DRAIN_SURE = TOT_MAX + 4 * N_STATIONS + 64;

// Bx cycles of the counter reads at 1 MHz: the periphery counters and the
// unmatched counter of every column, with margin
localparam int TRIG_DRAIN_READS = 8000 + 3000 * TEST_SP_COLUMNS;

typedef struct {
  longint lost_packets;
  longint lost_hits;
  longint accepted;
  longint refused;
  longint unmatched_packets;
  longint truncated_events;
  longint truncated_packets;
} trig_per_counts_t;

class trigger_drain_tasks;

  static task automatic read_periphery(string what, output trig_per_counts_t counts);
    logic [15:0] words[$];
    longint      values[TRIG_PER_COUNTERS];
    bit          ok;
    counts = '{default: -1};
    i2c.read_words(i2c.chip_address(chip_id), TRIG_ADDR_PER_COUNTERS, 2 * TRIG_PER_COUNTERS, words, ok);
    if (!ok || words.size() != 2 * TRIG_PER_COUNTERS) begin
      harness_fail($sformatf("%s: periphery counters not read", what));
      return;
    end
    foreach (values[k]) values[k] = longint'({words[2*k+1], words[2*k]});
    counts.lost_packets      = values[0];
    counts.lost_hits         = values[1];
    counts.accepted          = values[2];
    counts.refused           = values[3];
    counts.unmatched_packets = values[4];
    counts.truncated_events  = values[5];
    counts.truncated_packets = values[6];
  endtask

  static task automatic read_unmatched(string what, output longint unmatched[int]);
    logic [15:0] words[$];
    bit          ok;
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_COLUMN_COUNTERS + 16'(16 * c + 2 * TRIG_UNMATCHED), 2,
                     words, ok);
      if (!ok || words.size() != 2) begin
        harness_fail($sformatf("%s: UNMATCHED of column %0d not read", what, c));
        unmatched[c] = -1;
      end else begin
        unmatched[c] = longint'({words[1], words[0]});
      end
    end
  endtask

  // Packets of the old time base per column that reached no lane: at most
  // every group from the start of the traffic to the reset, and at least
  // those sure to have reached the sorter before it with a hit that no busy
  // rule can have lost, less the packets that gap records report. A group
  // delivered as a crossing counts in neither.
  static function automatic void old_packets(int first, int reset_at, ref longint most[int], ref longint least[int],
                                             ref longint delivered);
    oq_group group;
    bit      sure;
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      most[c]  = 0;
      least[c] = 0;
    end
    delivered = 0;
    foreach (model.groups[key]) begin
      group = model.groups[key];
      if (group.crossing < first || group.crossing >= reset_at) continue;
      if (group.packets > 0) begin
        delivered++;
        continue;
      end
      most[group.column]++;
      sure = 0;
      foreach (group.members[m]) if (!group.members[m].at_risk) sure = 1;
      if (sure && group.crossing <= reset_at - TRIG_DRAIN_SURE) least[group.column]++;
    end

    // A full end of column reports its dropped packets in a gap record
    foreach (scoreboard.gap_packets[c]) begin
      least[c] = (least[c] > scoreboard.gap_packets[c]) ? least[c] - scoreboard.gap_packets[c] : 0;
    end
  endfunction

  // Keys that the lanes sent from the given index on. The released-through
  // crossing that the bx reset names before crossing 0 of the new time base
  // is labelled back from its restart boundary, which the model holds no
  // crossing for, so that idle key is matched here by its epoch and label.
  // Every other key must name a crossing. Returns the restart keys seen.
  static function automatic int drain_keys(string what, int from[int], int epoch);
    oq_rx_key key;
    int       restart_keys;
    restart_keys = 0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = from[l]; k < rx[l].keys.size(); k++) begin
        key = rx[l].keys[k];
        if (model.crossing_of(key.epoch, key.label, 0) != NO_CROSSING) continue;
        if (key.idle && key.epoch == epoch && key.label == LABEL_MOD - 1) begin
          restart_keys++;
          continue;
        end
        harness_fail($sformatf("%s: lane %0d: %s epoch %0d label %0d during the drain names no crossing", what, l,
                               key.idle ? "idle key" : key.is_event ? "event" : "crossing", key.epoch, key.label));
      end
    end
    return restart_keys;
  endfunction

  // Three triggers two crossings apart, then a bx reset of one bx cycle
  // before the sorter releases their windows. The matcher must drop them at
  // the restart record and discard the old records of the drain as
  // unmatched, with no framer loss. MODE is then written again, and triggers
  // of the new time base must give their events, the first with the three
  // dropped triggers in its refused count.
  static task automatic run(string what);
    real              clusters;
    real              rate;
    int               traffic_from;
    int               first_index;
    int               trigger_at[$];
    int               reset_at;
    int               old_base;
    int               on_first;
    int               on_last;
    int               new_epoch;
    int               key_from[int];
    int               restart_keys;
    longint           most[int];
    longint           least[int];
    longint           unmatched[int];
    longint           unmatched_sum;
    longint           least_sum;
    longint           most_sum;
    longint           old_delivered;
    longint           unexplained;
    longint           count;
    longint           old_crossings;
    longint           old_late;
    trig_per_counts_t counts;

    clusters = TRIG_DRAIN_LOAD;
    void'($value$plusargs("CLUSTERS=%f", clusters));
    trig_start(6000 + TRIG_DRAIN_READS);
    scoreboard.check_epochs = 1;
    rate = clusters * tracks.mean_cluster_size() * real'(TEST_SP_COLS) / 4.0;
    $display("%s: %0.3f clusters per four pixel columns per crossing, %0.3f hits per super-pixel column", what,
             clusters, rate);

    trig_set_mode(1);
    wait_bx(TRIG_SETTLE);

    // Traffic, then the three triggers
    traffic_from = model.next_crossing;
    start_random_tracks(rate);
    wait_bx(TRIG_DRAIN_FIRST + $urandom_range(TRIG_DRAIN_SPAN));
    first_index = model.trigger_crossings.size();
    fastcmd.send(FC_TRIGGER);
    fastcmd.send_idle(1);
    fastcmd.send(FC_TRIGGER);
    fastcmd.send_idle(1);
    fastcmd.send(FC_TRIGGER);
    wait_bx(fastcmd.cycles_to_drain() + 4);
    for (int i = first_index; i < model.trigger_crossings.size(); i++) trigger_at.push_back(model.trigger_crossings[i]);
    if (trigger_at.size() != 3 || trigger_at[1] != trigger_at[0] + 2 || trigger_at[2] != trigger_at[0] + 4)
      harness_fail($sformatf("%s: %0d triggers acted, three two crossings apart expected", what, trigger_at.size()));
    if (trigger_at.size() == 0) return;
    wait_bx(trigger_at[$] + TRIG_DRAIN_RESET - model.next_crossing);

    // Bx reset, and the SYNC train that locks the decoder again. The lane
    // keys up to the end of the drain are checked apart.
    scoreboard.take_keys(rx);
    scoreboard.check_epochs = 0;
    for (int l = 0; l < N_LANES; l++) key_from[l] = rx[l].keys.size();
    old_base = model.time_base;
    // the reset clears MODE, so the merge of crossings restarts with it
    merge.mode_return(rx);
    bx_reset(1);
    reset_at = model.bx_reset_crossing;
    $display("%s: traffic from crossing %0d, triggers at crossings %0d, %0d and %0d, bx reset at crossing %0d", what,
             traffic_from, trigger_at[0], trigger_at[1], trigger_at[2], reset_at);
    wait (bx_units_rst_n);
    fastcmd.send_sync(8);
    new_epoch = model.epoch;

    // The reset leaves MODE at 0, and the three triggers without an event
    trig_board.trigger_mode = 0;
    for (int i = first_index; i < trig_board.triggers.size(); i++) begin
      if (trig_board.triggers[i].crossing < reset_at) trig_board.triggers[i].need = TRIG_MAY_REFUSE;
    end

    // Drain of the old crossings, then a sort window of the new time base
    wait_bx(`OQ_SORT_WINDOW + 200);
    stop_tracks();
    wait_bx(TOT_MAX + 4 * N_STATIONS + 64);

    // Keys of the drain, then the scoreboard's key checks again from the
    // keys before the reset
    restart_keys = drain_keys(what, key_from, new_epoch);
    $display("%s: %0d idle keys of epoch %0d label %0d, the restart release before crossing 0 of the new time base",
             what, restart_keys, new_epoch, LABEL_MOD - 1);
    for (int l = 0; l < N_LANES; l++) scoreboard.keys_taken[l] = rx[l].keys.size();
    scoreboard.check_epochs = 1;

    // Counts of the old time base
    read_periphery(what, counts);
    read_unmatched(what, unmatched);
    old_packets(traffic_from, reset_at, most, least, old_delivered);
    unmatched_sum = 0;
    least_sum     = 0;
    most_sum      = 0;
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      unmatched_sum += unmatched[c];
      least_sum     += least[c];
      most_sum      += most[c];
    end
    $display("%s: after the drain PER_LOST_PACKETS %0d, PER_LOST_HITS %0d, TRIGGERS_ACCEPTED %0d, TRIGGERS_REFUSED %0d",
             what, counts.lost_packets, counts.lost_hits, counts.accepted, counts.refused);
    $display("%s: after the drain UNMATCHED_PACKETS %0d, columns' UNMATCHED %0d, TRUNCATED_EVENTS %0d, TRUNCATED_PACKETS %0d",
             what, counts.unmatched_packets, unmatched_sum, counts.truncated_events, counts.truncated_packets);
    old_crossings = scoreboard.base_crossings.exists(old_base) ? scoreboard.base_crossings[old_base] : 0;
    old_late      = scoreboard.base_late.exists(old_base) ? scoreboard.base_late[old_base] : 0;
    $display("%s: old time base %0d: %0d to %0d packets in no crossing, %0d groups delivered in %0d late crossings",
             what, old_base, least_sum, most_sum, old_delivered, old_late);

    if (counts.lost_packets != 0 || counts.lost_hits != 0)
      harness_fail($sformatf("%s: PER_LOST_PACKETS %0d and PER_LOST_HITS %0d after the drain, expected 0", what,
                             counts.lost_packets, counts.lost_hits));
    if (counts.accepted != 3 || counts.refused != 3)
      harness_fail($sformatf("%s: TRIGGERS_ACCEPTED %0d and TRIGGERS_REFUSED %0d, expected 3 and 3", what,
                             counts.accepted, counts.refused));
    if (counts.truncated_events != 0 || counts.truncated_packets != 0)
      harness_fail($sformatf("%s: TRUNCATED_EVENTS %0d and TRUNCATED_PACKETS %0d, expected 0", what,
                             counts.truncated_events, counts.truncated_packets));
    if (unmatched_sum != counts.unmatched_packets)
      harness_fail($sformatf("%s: columns' UNMATCHED add up to %0d, UNMATCHED_PACKETS %0d", what, unmatched_sum,
                             counts.unmatched_packets));
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      if (unmatched[c] < least[c] || unmatched[c] > most[c])
        harness_fail($sformatf("%s: UNMATCHED of column %0d is %0d, expected %0d to %0d", what, c, unmatched[c],
                               least[c], most[c]));
    end
    if (old_crossings != 0)
      harness_fail($sformatf("%s: %0d crossings of the old time base sent", what, old_crossings));
    for (int i = first_index; i < trig_board.triggers.size(); i++) begin
      if (trig_board.triggers[i].crossing < reset_at && trig_board.triggers[i].got)
        harness_fail($sformatf("%s: event for the trigger at crossing %0d, which the bx reset drops", what,
                               trig_board.triggers[i].crossing));
    end

    // Events of the new time base
    on_first = model.next_crossing;
    trig_set_mode(1);
    on_last = model.next_crossing;
    wait_bx(TRIG_SETTLE);
    start_random_tracks(rate);
    trig_period = 40;
    wait_bx(800);
    trig_finish(what, unexplained, reset_at);
    scoreboard.take_keys(rx);
    scoreboard.report_epochs(what);
    for (int l = 0; l < N_LANES; l++) begin
      if (rx[l].behind_released != 0)
        harness_fail($sformatf("%s: lane %0d sent %0d crossings behind its released crossing", what, l,
                               rx[l].behind_released));
    end

    if (unexplained != 0) harness_fail($sformatf("%s: %0d hits or events missing", what, unexplained));
    if (trig_board.events_received < 15)
      harness_fail($sformatf("%s: only %0d events of the new time base", what, trig_board.events_received));
    count = trig_delivered(on_last + 50, model.next_crossing);
    if (count != 0) harness_fail($sformatf("%s: %0d hits sent as crossings in trigger mode", what, count));

    // MODE is 0 from the reset until it is written again
    count = trig_undelivered(reset_at, on_first - `OQ_SORT_WINDOW - 50);
    if (count != 0) harness_fail($sformatf("%s: %0d hits after the bx reset not sent as crossings", what, count));

    // The first event after the reset carries the three dropped triggers
    if (trig_board.triggers.size() > first_index + 3 && trig_board.triggers[first_index + 3].got)
      $display("%s: first event after the bx reset, trigger at crossing %0d, reports %0d refused triggers", what,
               trig_board.triggers[first_index + 3].crossing, trig_board.triggers[first_index + 3].refused_seen);
  endtask
endclass

// Three triggers and a bx reset before their windows leave the sorter
task automatic trig_bx_reset_drain();
  trigger_drain_tasks::run("trigger_bx_reset_drain");
endtask

// =============================================================================
// Commands in the last crossings before a bx reset
// =============================================================================

// Crossings from the first of the three triggers to the command before the
// reset
localparam int EDGE_GAP_MIN = 20;
localparam int EDGE_GAP_MAX = 40;

// Crossings after the first crossing of the new time base from which no
// lane key names a crossing of the old one, because the drain of the light
// load has ended well before
localparam int EDGE_NEW_KEYS = `OQ_SORT_WINDOW / 2;

// Crossings from the MODE write to the two triggers of the new time base,
// so that their windows hold traffic of the new time base in trigger mode
localparam int EDGE_NEW_TRIGGER = TRIG_SETTLE + 450;
localparam int EDGE_NEW_PERIOD  = 40;

// Placement of the command and the reset, drawn from the seed unless given
// by plusargs. The command acts at crossing R - back, where R is sampled at
// the first edge that samples the bx reset low.
class reset_edge_plan;
  int back;
  int cycles;
  int gap;
  int first_wait;
  int first_trigger;
  int triggers[$];
  int command_at;
  int reset_at;
  int reset_crossing;
  int old_epoch;
  int new_epoch;
  int key_from[int];
  int key_split[int];
  int done_split[int];

  // The draws come first, so that each seed gives the same placement
  // whatever the test does before the reset
  function new();
    back       = $urandom_range(1, 0);
    cycles     = $urandom_range(3, 1);
    gap        = $urandom_range(EDGE_GAP_MAX, EDGE_GAP_MIN);
    first_wait = TRIG_DRAIN_FIRST + $urandom_range(TRIG_DRAIN_SPAN);
    command_at = NO_CROSSING;
    void'($value$plusargs("EDGE_BACK=%d", back));
    void'($value$plusargs("EDGE_RESET=%d", cycles));
    void'($value$plusargs("EDGE_GAP=%d", gap));
  endfunction

  function string where();
    return $sformatf("command %0d crossings before the first edge that samples the bx reset low, reset of %0d bx cycles",
                     back, cycles);
  endfunction
endclass

class reset_edge_tasks;

  // Hits per super-pixel column per crossing of the given clusters per four
  // pixel columns
  static function automatic real rate_of(real clusters);
    return clusters * tracks.mean_cluster_size() * real'(TEST_SP_COLS) / 4.0;
  endfunction

  // Traffic, three triggers two crossings apart, then the command plan.gap
  // crossings after the first of them and a bx reset placed against it.
  // Returns once the bx domain has left the reset, with a SYNC train queued.
  static task automatic run_to_reset(string what, reset_edge_plan plan, logic [3:0] command, real rate,
                                     bit trigger_mode);
    int act;
    int acted;

    start_random_tracks(rate);
    wait_bx(plan.first_wait);
    plan.first_trigger = model.trigger_crossings.size();
    fastcmd.send(FC_TRIGGER);
    fastcmd.send_idle(1);
    fastcmd.send(FC_TRIGGER);
    fastcmd.send_idle(1);
    fastcmd.send(FC_TRIGGER);
    wait_bx(fastcmd.cycles_to_drain() + 4);
    for (int i = plan.first_trigger; i < model.trigger_crossings.size(); i++)
      plan.triggers.push_back(model.trigger_crossings[i]);
    if (plan.triggers.size() != 3 || plan.triggers[1] != plan.triggers[0] + 2 ||
        plan.triggers[2] != plan.triggers[0] + 4) begin
      harness_fail($sformatf("%s: %0d triggers acted, three two crossings apart expected", what,
                             plan.triggers.size()));
      return;
    end

    // Lane keys of the drain are checked apart, from here on
    act = plan.triggers[0] + plan.gap;
    wait_bx(act - 4 - model.next_crossing);
    scoreboard.take_keys(rx);
    scoreboard.check_epochs = 0;
    foreach (rx[l]) plan.key_from[l] = rx[l].keys.size();
    plan.old_epoch = model.epoch;
    if (trigger_mode) merge.mode_return(rx);

    // A symbol queued after the edge of crossing act - 2, with nothing
    // ahead of it, fills the next word and acts at the edge after that.
    // The step past the edge lets the harness commit that crossing first.
    #1ps;
    while (model.next_crossing < act - 1) begin
      wait_bx(1);
      #1ps;
    end
    if (model.next_crossing != act - 1 || fastcmd.queued_bits() != 0 || fastcmd.offset != 0) begin
      harness_fail($sformatf("%s: stimulus: crossing %0d committed, %0d bits queued at offset %0d before the %s due at %0d",
                             what, model.next_crossing - 1, fastcmd.queued_bits(), fastcmd.offset,
                             fc_name(int'(command)), act));
      return;
    end
    fastcmd.send(command);
    wait_bx(plan.back);
    bx_reset(plan.cycles);
    plan.reset_at       = model.bx_reset_crossing;
    plan.reset_crossing = plan.reset_at - 1;
    plan.new_epoch      = model.epoch;

    // Where the model saw the command act
    acted = NO_CROSSING;
    if (command == FC_TRIGGER) begin
      if (model.trigger_crossings.size() == plan.first_trigger + 4)
        acted = model.trigger_crossings[plan.first_trigger + 3];
    end else begin
      for (int c = plan.triggers[2] + 1; c < plan.reset_at; c++)
        if (model.info[c].epoch_count != model.info[c-1].epoch_count) acted = c;
    end
    plan.command_at = acted;
    $display("%s: %s, triggers at crossings %0d, %0d and %0d, %s at crossing %0d, bx reset first sampled at crossing %0d",
             what, plan.where(), plan.triggers[0], plan.triggers[1], plan.triggers[2], fc_name(int'(command)),
             acted, plan.reset_crossing);
    if (acted != act || plan.reset_crossing != act + plan.back)
      harness_fail($sformatf("%s: stimulus: %s acted at crossing %0d with the bx reset first sampled at %0d, due at %0d and %0d",
                             what, fc_name(int'(command)), acted, plan.reset_crossing, act, act + plan.back));

    wait (bx_units_rst_n);
    fastcmd.send_sync(8);
  endtask

  // Marks where the keys and crossings of the new time base begin on each
  // lane, EDGE_NEW_KEYS crossings into it
  static task automatic split_lanes(reset_edge_plan plan);
    wait_bx(plan.reset_at + EDGE_NEW_KEYS - model.next_crossing);
    foreach (rx[l]) begin
      plan.key_split[l]  = rx[l].keys.size();
      plan.done_split[l] = rx[l].done.size();
    end
  endtask

  // Every lane key from the drain on must name a crossing, or be the
  // released-through crossing that the bx reset names before crossing 0 of
  // the new time base, which is labelled back from its restart boundary
  // (label 2^14 - 1, epoch of the new time base). Keys past the split and
  // sorted crossings past it belong to the new time base and carry its
  // epoch, which is the old one stepped at each BCR or ECR and at the
  // reset. Returns the errors, with the keys and crossings of the new time
  // base that were checked.
  static function automatic int check_keys(string what, reset_edge_plan plan, ref int keys_new, ref int idle_new,
                                           ref int crossings_new);
    oq_rx_key      key;
    oq_rx_crossing record;
    int            crossing;
    int            named_old[int];
    int            restart_keys;
    int            errors;
    string         kind;

    restart_keys  = 0;
    keys_new      = 0;
    idle_new      = 0;
    crossings_new = 0;
    errors        = 0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = plan.key_from[l]; k < rx[l].keys.size(); k++) begin
        key      = rx[l].keys[k];
        kind     = key.idle ? "idle key" : key.is_event ? "event" : "crossing";
        crossing = model.crossing_of(key.epoch, key.label, 0);
        if (k >= plan.key_split[l]) begin
          keys_new++;
          if (key.idle) idle_new++;
        end
        if (key.idle && key.epoch == plan.new_epoch && key.label == LABEL_MOD - 1) begin
          restart_keys++;
          continue;
        end
        if (k >= plan.key_split[l]) begin
          if (crossing == NO_CROSSING || crossing < plan.reset_at) begin
            errors++;
            if (errors <= 10)
              harness_fail($sformatf("%s: lane %0d: %s epoch %0d label %0d in the new time base, expected epoch %0d",
                                     what, l, kind, key.epoch, key.label, expected_epoch(plan, key.label)));
          end
          continue;
        end
        if (crossing == NO_CROSSING) begin
          errors++;
          if (errors <= 10)
            harness_fail($sformatf("%s: lane %0d: %s epoch %0d label %0d after the bx reset names no crossing",
                                   what, l, kind, key.epoch, key.label));
        end else if (crossing < plan.reset_at && crossing >= plan.reset_crossing - 1) begin
          named_old[crossing] = named_old.exists(crossing) ? named_old[crossing] + 1 : 1;
        end
      end

      // Sorted crossings of the new time base, whose packets the scoreboard
      // checks against their crossing
      for (int i = plan.done_split[l]; i < rx[l].done.size(); i++) begin
        record = rx[l].done[i];
        if (record.late || record.gap || record.is_event) continue;
        crossings_new++;
        crossing = model.crossing_of(record.epoch, record.label, 0);
        if (crossing == NO_CROSSING || crossing < plan.reset_at) begin
          errors++;
          if (errors <= 10)
            harness_fail($sformatf("%s: lane %0d: CROSSING epoch %0d label %0d in the new time base, expected epoch %0d",
                                   what, l, record.epoch, record.label, expected_epoch(plan, record.label)));
        end
      end
    end

    $display("%s: epoch %0d before the command, %0d in the new time base; %0d restart idle keys of label %0d",
             what, plan.old_epoch, plan.new_epoch, restart_keys, LABEL_MOD - 1);
    for (int c = plan.reset_crossing - 1; c <= plan.reset_crossing; c++) begin
      $display("%s: crossing %0d (epoch %0d label %0d) of the old time base named by %0d lane keys", what, c,
               model.info[c].epoch, model.info[c].label, named_old.exists(c) ? named_old[c] : 0);
    end
    $display("%s: %0d lane keys (%0d idle) and %0d sorted crossings of the new time base checked, %0d keys or crossings wrong",
             what, keys_new, idle_new, crossings_new, errors);
    return errors;
  endfunction

  // Epoch of the crossing of the new time base with the given label. Labels
  // restart at crossing 0, and no BCR acts after the reset.
  static function automatic int expected_epoch(reset_edge_plan plan, int label);
    return model.info.exists(plan.reset_at + label) ? model.info[plan.reset_at + label].epoch : plan.new_epoch;
  endfunction
endclass

// TRIGGER in one of the last two crossings before a bx reset, three triggers
// still pending from before it. All four are dropped at the restart record,
// so the first event of the new time base reports four refused triggers.
task automatic trig_bx_reset_edge(string what);
  reset_edge_plan   plan;
  real              rate;
  int               first;
  int               keys_new;
  int               idle_new;
  int               crossings_new;
  longint           unexplained;
  trig_per_counts_t counts;
  oq_trig_expect    entry;

  plan = new();
  trig_start(6000 + TRIG_DRAIN_READS);
  scoreboard.check_epochs = 1;
  rate = reset_edge_tasks::rate_of(TRIG_DRAIN_LOAD);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);

  reset_edge_tasks::run_to_reset(what, plan, FC_TRIGGER, rate, 1);
  if (plan.command_at == NO_CROSSING) return;
  first = trig_board.by_crossing.exists(plan.triggers[0]) ? trig_board.by_crossing[plan.triggers[0]] : -1;
  if (first < 0 || !trig_board.by_crossing.exists(plan.command_at)) begin
    harness_fail($sformatf("%s: stimulus: the triggers before the reset are not in the model", what));
    return;
  end

  // The reset leaves MODE at 0 and drops every pending trigger
  trig_board.trigger_mode = 0;
  for (int i = first; i < trig_board.triggers.size(); i++) begin
    if (trig_board.triggers[i].crossing < plan.reset_at) trig_board.triggers[i].need = TRIG_MAY_REFUSE;
  end
  reset_edge_tasks::split_lanes(plan);
  wait_bx(`OQ_SORT_WINDOW + 200 - EDGE_NEW_KEYS);
  stop_tracks();
  wait_bx(TOT_MAX + 4 * N_STATIONS + 64);

  trigger_drain_tasks::read_periphery(what, counts);
  $display("%s: after the drain TRIGGERS_ACCEPTED %0d, TRIGGERS_REFUSED %0d", what, counts.accepted, counts.refused);
  if (counts.accepted != 4 || counts.refused != 4)
    harness_fail($sformatf("%s: TRIGGERS_ACCEPTED %0d and TRIGGERS_REFUSED %0d after the drain, expected 4 and 4", what,
                           counts.accepted, counts.refused));
  for (int i = first; i < first + 4; i++) begin
    if (trig_board.triggers[i].got)
      harness_fail($sformatf("%s: event for the trigger at crossing %0d, which the bx reset drops", what,
                             trig_board.triggers[i].crossing));
  end
  for (int l = 0; l < N_LANES; l++) scoreboard.keys_taken[l] = rx[l].keys.size();
  scoreboard.check_epochs = 1;

  // Two triggers of the new time base
  trig_set_mode(1);
  start_random_tracks(rate);
  wait_bx(EDGE_NEW_TRIGGER);
  fastcmd.send(FC_TRIGGER);
  fastcmd.send_idle(EDGE_NEW_PERIOD - 1);
  fastcmd.send(FC_TRIGGER);
  wait_bx(fastcmd.cycles_to_drain() + 4);
  trig_finish(what, unexplained, plan.reset_at);
  scoreboard.take_keys(rx);
  scoreboard.report_epochs(what);
  void'(reset_edge_tasks::check_keys(what, plan, keys_new, idle_new, crossings_new));
  if (unexplained != 0) harness_fail($sformatf("%s: %0d hits or events missing", what, unexplained));

  if (trig_board.triggers.size() != first + 6) begin
    harness_fail($sformatf("%s: %0d triggers in the model after the reset, 2 sent", what,
                           trig_board.triggers.size() - first - 4));
    return;
  end
  entry = trig_board.triggers[first + 4];
  if (!entry.got) begin
    harness_fail($sformatf("%s: no event for the first trigger of the new time base, at crossing %0d", what,
                           entry.crossing));
  end else begin
    $display("%s: first event of the new time base, trigger at crossing %0d, reports %0d refused triggers", what,
             entry.crossing, entry.refused_seen);
    if (entry.refused_seen != 4)
      harness_fail($sformatf("%s: first event of the new time base reports %0d refused triggers, expected 4 (three pending and the TRIGGER at crossing %0d, all dropped by the bx reset)",
                             what, entry.refused_seen, plan.command_at));
  end
  if (!trig_board.triggers[first + 5].got || trig_board.triggers[first + 5].refused_seen != 0)
    harness_fail($sformatf("%s: second event of the new time base %s", what,
                           trig_board.triggers[first + 5].got ?
                           $sformatf("reports %0d refused triggers, expected 0", trig_board.triggers[first + 5].refused_seen) :
                           "missing"));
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

  static task automatic bx_reset_drain();
    trig_bx_reset_drain();
  endtask

  static task automatic bx_reset_edge();
    trig_bx_reset_edge("trigger_bx_reset_edge");
  endtask

endclass

function automatic bit trig_test_known(string name);
  return name inside {"trigger_target", "trigger_empty", "trigger_latency_buffer",
                      "trigger_per_reset", "trigger_mode_change", "trigger_release_lag",
                      "trigger_bcr_ecr", "trigger_upset", "trigger_bx_reset_drain",
                      "trigger_bx_reset_edge"};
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
    "trigger_bx_reset_drain": trigger_tests::bx_reset_drain();
    "trigger_bx_reset_edge":  trigger_tests::bx_reset_edge();
    default:                  harness_fail($sformatf("unknown test %s", name));
  endcase
endtask
