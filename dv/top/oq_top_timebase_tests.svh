// =============================================================================
// oq_top_timebase_tests.svh : time-base and framer-loss tests of the top
// =============================================================================

// =============================================================================
// Settings
// =============================================================================

localparam logic [15:0] TB_ADDR_PER_LOST_PACKETS = 16'h3102;
localparam logic [15:0] TB_ADDR_PER_LOST_HITS    = 16'h3104;

// Moderate load, in hits per super-pixel column per crossing
localparam real TB_LOAD = 0.10;

// Crossings from a crossing's release to the framer labelling it, and from
// a crossing record to the framer seeing it, both with margin. The
// specification bounds neither.
localparam int TB_LABEL_LAG  = 64;
localparam int TB_RECORD_LAG = 4;

// =============================================================================
// Helpers
// =============================================================================

int tb_base_first[int];

// Global crossing of the first crossing of the time base now running
task automatic tb_note_base();
  tb_base_first[model.time_base] = model.next_crossing;
endtask

// Probe hits with traffic paused around them, one pixel per super-pixel,
// on columns spread over the matrix
task automatic tb_probes(int first_ahead, int count, int row_offset);
  bit  paused;
  real rate;
  rate   = tracks.hits_per_col;
  paused = (rate > 0.0);
  if (paused) begin
    stop_tracks();
    wait_bx(40);
  end
  for (int i = 0; i < count; i++) begin
    test_hit((row_offset + 4 * i) % TEST_ROWS, (5 * i + row_offset) % TEST_COLS, first_ahead + i, 1 + i % 3);
  end
  if (paused) begin
    wait_bx(first_ahead + count + 30);
    start_random_tracks(rate);
  end
endtask

// Delivered crossings of each time base, late crossings, and hits
function automatic void tb_report_bases(string what);
  longint hits[int];
  longint delivered[int];
  longint at_risk[int];
  int     base;
  foreach (model.hits[i]) begin
    base = model.info[model.hits[i].crossing].time_base;
    if (!hits.exists(base)) begin
      hits[base]      = 0;
      delivered[base] = 0;
      at_risk[base]   = 0;
    end
    hits[base]++;
    if (model.hits[i].delivered) delivered[base]++;
    else if (model.hits[i].at_risk) at_risk[base]++;
  end
  foreach (hits[b]) begin
    $display("%s: time base %0d: %0d hits, %0d delivered, %0d missing at risk of a busy or reset loss", what, b,
             hits[b], delivered[b], at_risk[b]);
  end
  foreach (scoreboard.base_crossings[base]) begin
    $display("%s: time base %0d: %0d crossings, %0d late crossings", what, base,
             scoreboard.base_crossings[base],
             scoreboard.base_late.exists(base) ? scoreboard.base_late[base] : 0);
  end
  foreach (scoreboard.base_late[base]) begin
    if (!scoreboard.base_crossings.exists(base))
      $display("%s: time base %0d: no crossing, %0d late crossings", what, base, scoreboard.base_late[base]);
  end
endfunction

// LOST_HITS, OVERFLOW_PACKETS and OVERFLOW_HITS of a column in one transfer
task automatic tb_read_losses(int column, output longint lost, output longint overflow_packets,
                              output longint overflow_hits);
  logic [15:0] words[$];
  bit          ok;
  i2c.read_words(i2c.chip_address(chip_id), mtx_column_address(column, MTX_LOST_HITS), 6, words, ok);
  if (!ok || words.size() != 6) begin
    test_fail($sformatf("loss counters of column %0d not read", column));
    lost             = -1;
    overflow_packets = -1;
    overflow_hits    = -1;
    return;
  end
  lost             = longint'({words[1], words[0]});
  overflow_packets = longint'({words[3], words[2]});
  overflow_hits    = longint'({words[5], words[4]});
endtask

// Packets and hits that the periphery counted as lost, which the scoreboard
// then takes as accounted for. They cannot exceed the hits missing.
task automatic tb_take_periphery_losses(string what, output longint packets);
  longint hits;
  test_read_counter(TB_ADDR_PER_LOST_PACKETS, packets);
  test_read_counter(TB_ADDR_PER_LOST_HITS, hits);
  $display("%s: PER_LOST_PACKETS %0d, PER_LOST_HITS %0d", what, packets, hits);
  if (hits > tb_missing_hits())
    test_fail($sformatf("%s: PER_LOST_HITS %0d, only %0d hits missing", what, hits, tb_missing_hits()));
  if (packets > hits)
    test_fail($sformatf("%s: PER_LOST_PACKETS %0d above PER_LOST_HITS %0d", what, packets, hits));
  scoreboard.uncovered_hits    = (hits > 0) ? hits : 0;
  scoreboard.uncovered_packets = (packets > 0) ? packets : 0;
endtask

// Directed probes are checked on their own, and random traffic by the
// scoreboard with its gap accounting
task automatic tb_finish(string what);
  drain();
  test_check_hits(what, 0);
  $display("directed %s: %0d directed hits, %0d own check errors", what, test_hits.size(), test_errors);
endtask

function automatic longint tb_missing_hits();
  longint missing;
  missing = 0;
  foreach (model.hits[i]) if (!model.hits[i].delivered) missing++;
  return missing;
endfunction

function automatic longint tb_base_count(int base);
  return scoreboard.base_crossings.exists(base) ? scoreboard.base_crossings[base] : 0;
endfunction

function automatic longint tb_late_count(int base);
  return scoreboard.base_late.exists(base) ? scoreboard.base_late[base] : 0;
endfunction

// =============================================================================
// Two bx resets
// =============================================================================

// Two bx resets with a middle time base of the given number of crossings,
// under moderate load with a full sort window held. A middle time base of
// one crossing is shorter than a crossing record takes to reach the
// periphery. The
// scoreboard checks every packet's label and epoch by time base, and that
// every hit is delivered or inside a gap crossing's count.
task automatic tb_bx_reset_twice(int gap, string what);
  int     old_base;
  longint lost_packets;
  test_start();
  scoreboard.strict_gaps = 1;
  old_base = model.time_base;
  start_random_tracks(TB_LOAD);
  wait_bx(TEST_WINDOW + 200);
  tb_probes(4, 8, 0);
  wait_bx(60);

  // A middle time base long enough to carry packets holds only probes, so
  // that no random hit can make one of them busy
  if (gap > 1) stop_tracks();
  fastcmd.send_sync(24);
  bx_reset(3);
  tb_note_base();
  if (gap > 1) begin
    // The first probe can be cut by the second reset, or meet the end of
    // column still closed by the first. It may then go to a gap crossing,
    // which must carry the label of this time base, or be dropped by the
    // framer and counted.
    test_hit(1, 2, 2, 1, 0);
    if (gap >= 30) for (int i = 0; i < 4; i++) test_hit(8 * i + 2, (9 * i + 5) % TEST_COLS, 11 + i, 1);
    wait_bx(gap - 1);
    start_random_tracks(TB_LOAD);
  end
  fastcmd.send_sync(24);
  bx_reset(3);
  tb_note_base();
  $display("%s: time bases %0d to %0d, middle one of %0d crossings from crossing %0d", what, old_base,
           model.time_base, tb_base_first[model.time_base] - tb_base_first[old_base + 1],
           tb_base_first[old_base + 1]);

  wait_bx(40);
  tb_probes(4, 8, 2);
  wait_bx(TEST_WINDOW + 100);
  stop_tracks();
  drain();
  tb_take_periphery_losses(what, lost_packets);
  tb_finish(what);
  tb_report_bases(what);

  if (tb_base_count(old_base) == 0) test_fail($sformatf("%s: no crossing of the first time base", what));
  if (tb_base_count(model.time_base) == 0)
    test_fail($sformatf("%s: no crossing of the last time base", what));
  if (gap >= 30 && tb_base_count(old_base + 1) == 0)
    test_fail($sformatf("%s: no crossing of the middle time base", what));
  if (model.time_base != old_base + 2)
    test_fail($sformatf("%s: %0d bx resets seen by the model, 2 driven", what, model.time_base - old_base));
endtask

// =============================================================================
// Late records across a bx reset
// =============================================================================

// Blocks that one lane sends per crossing: 9.6 words of 16 bits, 66 bits each
localparam real TB_LANE_BLOCKS = 384.0 / 40.0 * 16.0 / 66.0;

// Nibbles of a packet token with every pixel hit: tag, column, station,
// hitmap and one ToT per pixel
localparam int TB_FULL_PACKET = 5 + TEST_SP_COLS + TEST_HITMAP_W;

// Blocks of a crossing in which every column sends a full packet. The
// CROSSING block carries the first nine nibbles, and END closes the tokens.
localparam int TB_HOLD_BLOCKS = 1 + (TEST_SP_COLUMNS * TB_FULL_PACKET + 1 - 9 + 15) / 16;

// Margins in crossings of the late records and in held crossings, and the
// crossings from the sorter stall to the bx reset
localparam int TB_LATE_MARGIN = 32;
localparam int TB_HOLD_MARGIN = 40;
localparam int TB_STALL       = 64;

// Late crossings of time bases before the given one whose crossing is after
// the given crossing
function automatic longint tb_late_after(int crossing, int base);
  longint count;
  int     late_crossing;
  count = 0;
  foreach (rx[lane]) begin
    foreach (rx[lane].done[i]) begin
      if (!rx[lane].done[i].late) continue;
      late_crossing = model.crossing_of(rx[lane].done[i].epoch, rx[lane].done[i].label, 0);
      if (late_crossing != NO_CROSSING && late_crossing > crossing && model.info[late_crossing].time_base < base)
        count++;
    end
  end
  return count;
endfunction

// A hold of the given number of crossings from the given offset, with one
// station of every column per crossing and every pixel hit. Column 0 is then
// fed every other crossing from just before a sort window after the hold
// began up to the given offset.
task automatic tb_hold(int first, int length, int feed_end);
  int station;
  for (int k = 0; k < length; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = (k + column) % TEST_STATIONS;
      for (int p = 0; p < TEST_HITMAP_W; p++) begin
        add_hit(4 * station + p / TEST_SP_COLS, column * TEST_SP_COLS + p % TEST_SP_COLS, first + k,
                1 + (k + p) % 3);
      end
    end
  end
  for (int k = TEST_WINDOW - 16; k < feed_end; k += 2) begin
    station = (k / 2) % TEST_STATIONS;
    add_hit(4 * station + (k / 16) % 4, (k / 64) % TEST_SP_COLS, first + k, 1);
  end
endtask

// Every column sends a full packet in every crossing of a hold, and a
// crossing is released no earlier than a sort window after it. One lane
// takes hold_rate crossings to send a crossing of the hold, so crossing k of
// a hold leaves no earlier than SORT_WINDOW + hold_rate * k crossings after
// the hold began. A packet that comes a sort window after the hold waits at
// the sorter input while the crossing whose place it takes is still held.
//
// The first hold makes late records before the bx reset: the packets of
// column 0 from late_offset on still wait when they reach the age of a sort
// window. It drains before the second hold, which stalls the sorter input
// from a sort window after it up to the bx reset, TB_STALL crossings later.
// The records of the old time base that then wait in the merge and the ends
// of column are younger than a sort window, so they are late only because
// they reach the sorter after the bx reset. Each must carry the label and
// epoch of its own time base, or be dropped and counted.
task automatic tb_bx_reset_late(string what);
  int     old_base;
  int     second_gap;
  real    load;
  real    hold_rate;
  int     late_offset;
  int     first;
  int     hold_end;
  int     waited;
  int     reset_crossing;
  longint late_before;
  longint late_across;
  longint per_lost_packets;
  test_start();
  scoreboard.strict_gaps = 1;
  old_base   = model.time_base;
  load       = TB_LOAD;
  second_gap = 0;
  void'($value$plusargs("LATE_LOAD=%f", load));
  void'($value$plusargs("SECOND_RESET=%d", second_gap));
  test_write(TEST_ADDR_LANES, 16'd1);
  start_random_tracks(load);
  wait_bx(TEST_WINDOW + 300);

  hold_rate   = real'(TB_HOLD_BLOCKS) / TB_LANE_BLOCKS;
  late_offset = int'($ceil(real'(TEST_WINDOW + TB_LATE_MARGIN) / (hold_rate - 1.0)));
  $display("%s: holds at %0d blocks per crossing (%.2f crossings of one lane), late from offset %0d", what,
           TB_HOLD_BLOCKS, hold_rate, TEST_WINDOW + late_offset);
  if (hold_rate < 2.0) test_fail($sformatf("%s: a hold does not outrun one lane", what));

  // First hold, drained up to its last fed crossing
  first = model.next_internal + 4;
  tb_hold(first, late_offset + TB_HOLD_MARGIN, TEST_WINDOW + late_offset + TB_LATE_MARGIN);
  hold_end = model.next_crossing - model.next_internal + first + TEST_WINDOW + late_offset + TB_LATE_MARGIN;
  wait_bx(first + TEST_WINDOW + late_offset + TB_LATE_MARGIN - model.next_internal);
  waited = 0;
  while (due_crossing() < hold_end && waited < drain_limit()) begin
    wait_bx(1);
    waited++;
  end
  if (waited >= drain_limit()) test_fail($sformatf("%s: the first hold did not drain", what));
  wait_bx(TB_LATE_MARGIN);
  late_before = tb_late_count(old_base);
  $display("%s: %0d late crossings before the bx reset", what, late_before);
  if (late_before == 0) test_fail($sformatf("%s: the first hold made no late record", what));

  // Second hold, up to the bx reset
  first = model.next_internal + 4;
  tb_hold(first, TB_STALL + TB_HOLD_MARGIN, TEST_WINDOW + TB_STALL - 4);
  wait_bx(first + TEST_WINDOW + TB_STALL - model.next_internal);
  fastcmd.send_sync(24);
  bx_reset(3);
  tb_note_base();
  reset_crossing = tb_base_first[model.time_base];
  if (second_gap > 0) begin
    wait_bx(second_gap);
    fastcmd.send_sync(24);
    bx_reset(3);
    tb_note_base();
  end
  start_random_tracks(TB_LOAD);
  wait_bx(TEST_WINDOW + 200);
  stop_tracks();

  drain();
  tb_take_periphery_losses(what, per_lost_packets);
  tb_finish(what);
  tb_report_bases(what);
  late_across = tb_late_after(reset_crossing - TEST_WINDOW, model.time_base);
  $display("%s: %0d late crossings of earlier time bases younger than a sort window at the bx reset", what,
           late_across);
  if (late_across == 0 && per_lost_packets <= 0)
    test_fail($sformatf("%s: no late record of an earlier time base after the bx reset, delivered or counted",
                        what));
endtask

// =============================================================================
// Framer losses
// =============================================================================

// Hits that the framer's label history may drop: by the rule of the
// specification, a crossing can be labelled when it is at or after the
// oldest boundary held once its release reaches the framer. The release is
// taken to fall between the sort window and the sort window plus
// TB_LABEL_LAG after the crossing.
function automatic void tb_classify(ref longint sure_dropped, ref longint may_drop, ref longint delivered_dropped);
  int crossing;
  sure_dropped      = 0;
  may_drop          = 0;
  delivered_dropped = 0;
  foreach (model.hits[i]) begin
    crossing = model.hits[i].crossing;
    if (!model.history.labelable(crossing, crossing + TEST_WINDOW - TB_RECORD_LAG)) begin
      if (model.hits[i].delivered) begin
        delivered_dropped++;
        if (delivered_dropped <= 5)
          test_fail($sformatf("%s delivered, although older than the label history",
                              model.hits[i].sprint(cfg)));
      end else if (!model.hits[i].at_risk) begin
        sure_dropped++;
      end
      may_drop++;
    end else if (!model.history.labelable(crossing, crossing + TEST_WINDOW + TB_LABEL_LAG)) begin
      may_drop++;
    end
  end
endfunction

// Twenty ECRs or BCRs 24 crossings apart, which puts 16 boundaries into less
// than a sort window, on one lane at moderate load. The framer drops the
// records of crossings older than its history and counts them. Over I2C,
// delivered hits plus the counted losses equal the hits on unmasked pixels.
// BCRs set the label 0x1000, clear of every label before them.
task automatic tb_framer_loss_counted(logic [3:0] command, string what);
  longint expected[int];
  longint delivered[int];
  longint lost;
  longint overflow_packets;
  longint overflow_hits;
  longint per_lost_hits;
  longint per_lost_packets;
  longint total_expected;
  longint total_delivered;
  longint total_lost;
  longint total_overflow;
  longint gap_hits;
  longint gap_packets;
  longint gap_dropped_hits;
  longint gap_dropped_packets;
  longint framer_hits;
  longint framer_packets;
  longint sure_dropped;
  longint may_drop;
  longint delivered_dropped;
  int     first_command;
  int     acted;

  test_start();
  epoch_alias_allowed = 1;
  foreach (rx[lane]) rx[lane].strict = 0;
  merge.strict = 0;
  test_write(TEST_ADDR_LANES, 16'd1);
  if (command == FC_BCR) test_write(TEST_ADDR_BCR_VALUE, 16'h1000);
  start_random_tracks(TB_LOAD);
  wait_bx(TEST_WINDOW + 200);

  first_command = test_acted.size();
  for (int i = 0; i < 20; i++) begin
    fastcmd.send(command);
    fastcmd.send_idle(23);
  end
  test_wait_drained();
  acted = 0;
  for (int i = first_command; i < test_acted.size(); i++) if (test_acted[i] == int'(command)) acted++;
  if (acted != 20)
    test_fail($sformatf("%s: %0d of 20 %s commands acted in the decoder model", what, acted, fc_name(command)));
  wait_bx(TEST_WINDOW + 200);
  stop_tracks();
  drain();

  // Counters after the drain
  mtx_model_hits(0, expected, delivered);
  total_expected   = 0;
  total_delivered  = 0;
  total_lost       = 0;
  total_overflow   = 0;
  gap_dropped_hits = 0;
  gap_dropped_packets = 0;
  $display("%s: counters read over I2C after the drain", what);
  $display("  column      hits  delivered       lost   overflow  gap hits");
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    tb_read_losses(c, lost, overflow_packets, overflow_hits);
    gap_hits    = scoreboard.gap_hits.exists(c) ? scoreboard.gap_hits[c] : 0;
    gap_packets = scoreboard.gap_packets.exists(c) ? scoreboard.gap_packets[c] : 0;
    $display("  %6d %9d  %9d  %9d  %9d  %8d", c, expected[c], delivered[c], lost, overflow_hits, gap_hits);
    total_expected  += expected[c];
    total_delivered += delivered[c];
    total_lost      += lost;
    total_overflow  += overflow_hits;
    // Overflows that no delivered gap crossing reported went in a gap
    // record that the framer dropped and counted
    if (overflow_hits > gap_hits) gap_dropped_hits += overflow_hits - gap_hits;
    if (overflow_packets > gap_packets) gap_dropped_packets += overflow_packets - gap_packets;
  end
  test_read_counter(TB_ADDR_PER_LOST_PACKETS, per_lost_packets);
  test_read_counter(TB_ADDR_PER_LOST_HITS, per_lost_hits);
  framer_hits    = per_lost_hits - gap_dropped_hits;
  framer_packets = per_lost_packets - gap_dropped_packets;
  tb_classify(sure_dropped, may_drop, delivered_dropped);

  $display("  PER_LOST_PACKETS %0d, PER_LOST_HITS %0d, of them in dropped gap records %0d packets and %0d hits",
           per_lost_packets, per_lost_hits, gap_dropped_packets, gap_dropped_hits);
  $display("  delivered hits + counted losses: %0d + %0d + %0d + %0d = %0d of %0d hits on unmasked pixels",
           total_delivered, total_lost, total_overflow, framer_hits,
           total_delivered + total_lost + total_overflow + framer_hits, total_expected);
  $display("  label history: %0d hits surely older than it, %0d hits possibly, %0d of them delivered",
           sure_dropped, may_drop, delivered_dropped);

  if (total_delivered + total_lost + total_overflow + framer_hits != total_expected)
    test_fail($sformatf("%s: %0d delivered and %0d counted hits of %0d", what, total_delivered,
                        total_lost + total_overflow + framer_hits, total_expected));
  if (sure_dropped == 0) test_fail($sformatf("%s: the stimulus left no hit older than the label history", what));
  if (framer_hits < sure_dropped || framer_hits > may_drop)
    test_fail($sformatf("%s: %0d hits counted as dropped by the framer, %0d to %0d expected",
                        what, framer_hits, sure_dropped, may_drop));
  if (framer_packets < 0 || framer_packets > framer_hits)
    test_fail($sformatf("%s: %0d packets counted for %0d hits", what, framer_packets, framer_hits));

  scoreboard.uncovered_hits    = (framer_hits > 0) ? framer_hits : 0;
  scoreboard.uncovered_packets = (framer_packets > 0) ? framer_packets : 0;
  test_check_hits(what, 0);
endtask

// =============================================================================
// Dispatch
// =============================================================================

// One static method per test, so that Verilator compiles each test as a
// function of its own and not into the process that dispatches
class timebase_tests;

  static task automatic bx_reset_twice(int gap, string what);
    tb_bx_reset_twice(gap, what);
  endtask

  static task automatic bx_reset_late(string what);
    tb_bx_reset_late(what);
  endtask

  static task automatic framer_loss_counted(logic [3:0] command, string what);
    tb_framer_loss_counted(command, what);
  endtask

endclass

task automatic run_timebase_test(input string name, output bit known);
  int gap;
  known = 1;
  case (name)
    "bx_reset_twice": begin
      gap = 1;
      void'($value$plusargs("RESET_GAP=%d", gap));
      timebase_tests::bx_reset_twice(gap, "bx_reset_twice");
    end
    "bx_reset_twice_apart": begin
      gap = 40;
      void'($value$plusargs("RESET_GAP=%d", gap));
      timebase_tests::bx_reset_twice(gap, "bx_reset_twice_apart");
    end
    "bx_reset_late":        timebase_tests::bx_reset_late("bx_reset_late");
    "bx_reset_late_twice":  timebase_tests::bx_reset_late("bx_reset_late_twice");
    "framer_loss_counted":  timebase_tests::framer_loss_counted(FC_ECR, "framer_loss_counted");
    "framer_loss_bcr":      timebase_tests::framer_loss_counted(FC_BCR, "framer_loss_bcr");
    default:                known = 0;
  endcase
endtask
