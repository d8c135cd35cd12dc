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
// Shaped stimulus
// =============================================================================

localparam logic [15:0] TB_ADDR_COUNTER_CLEAR = 16'h3F00;

// A group of a super-pixel follows the one before it by at least that one's
// largest ToT plus this, so that its packet has left (ToT + N_STATIONS + 2)
// and no pixel is busy. The tests below shape every hit so, and LOST_HITS
// must read 0.
localparam int TB_GROUP_SPACE = TEST_STATIONS + 4;

// Holds use a ToT of at most 2, so each station of a column takes a group
// every TB_HOLD_PERIOD crossings
localparam int TB_HOLD_TOT    = 2;
localparam int TB_HOLD_PERIOD = TB_HOLD_TOT + TB_GROUP_SPACE;

// Packets fed to each column after a hold. Fewer than an end of column holds,
// so none overflows before the reset.
localparam int TB_FEED = 10;

// Records of one column that the merge can hold: two in each of the two
// levels of the 32 x 32 build
localparam int TB_MERGE_HOLD = 4;

// Quiet crossings before a reset, long enough for every group to have left
// its super-pixel, and the margin of the sorter stall past the reset
localparam int TB_SETTLE       = TOT_MAX + 2 * TEST_STATIONS + 16;
localparam int TB_STALL_MARGIN = 64;

// Light traffic: one group per column every TB_LIGHT_EVERY crossings
localparam int TB_LIGHT_EVERY = 8;

// Periphery reset of 24 crossings, in periphery cycles, and the crossings
// after periphery ready before hits start again
localparam int TB_PER_RESET = 24 * 384 / 40;
localparam int TB_READY_LAG = 32;

// Crossings back from now that a record on the lanes can name
localparam int TB_LABEL_REACH = 6144;

// First crossing at which each super-pixel can take a new group
int tb_group_free[int];

function automatic int tb_global(int internal);
  return model.next_crossing - model.next_internal + internal;
endfunction

// One group at an internal crossing with a ToT from tot_min to tot_max per
// pixel; returns the model's group key
task automatic tb_group(int column, int station, int crossing, logic [15:0] hitmap, int tot_min, int tot_max,
                        output longint key);
  int sp;
  int global_crossing;
  int row;
  int col;
  sp              = station * TEST_SP_COLUMNS + column;
  global_crossing = tb_global(crossing);
  key             = model.group_key(sp, global_crossing);
  if (tb_group_free.exists(sp) && global_crossing < tb_group_free[sp])
    test_fail($sformatf("stimulus: column %0d station %0d has a group at crossing %0d, free from %0d", column,
                        station, global_crossing, tb_group_free[sp]));
  tb_group_free[sp] = global_crossing + tot_max + TB_GROUP_SPACE;
  for (int p = 0; p < TEST_HITMAP_W; p++) begin
    if (!hitmap[p]) continue;
    test_pixel_of(column, station, p, row, col);
    add_hit(row, col, crossing, $urandom_range(tot_max, tot_min));
  end
endtask

function automatic logic [15:0] tb_few_pixels();
  logic [15:0] hitmap;
  int          count;
  hitmap = '0;
  count  = $urandom_range(3, 1);
  while ($countones(hitmap) < count) hitmap[$urandom_range(TEST_HITMAP_W - 1)] = 1'b1;
  return hitmap;
endfunction

// Station of column c in crossing k of a hold, or -1
function automatic int tb_hold_station(int k, int column);
  int station;
  station = (k + 5 * column) % TB_HOLD_PERIOD;
  return (station < TEST_STATIONS) ? station : -1;
endfunction

// Lane crossings that one lane needs for one crossing of a hold, on average
function automatic real tb_hold_rate();
  int packets;
  int nibbles;
  int blocks;
  blocks = 0;
  for (int k = 0; k < TB_HOLD_PERIOD; k++) begin
    packets = 0;
    for (int column = 0; column < TEST_SP_COLUMNS; column++) if (tb_hold_station(k, column) >= 0) packets++;
    nibbles = packets * TB_FULL_PACKET + 1;
    blocks += 1 + ((nibbles > 9) ? (nibbles - 9 + 15) / 16 : 0);
  end
  return real'(blocks) / real'(TB_HOLD_PERIOD) / TB_LANE_BLOCKS;
endfunction

// Light traffic from an internal crossing: column c takes a group of one to
// three pixels with any ToT when k + c is a multiple of TB_LIGHT_EVERY, its
// stations in turn
task automatic tb_light(int first, int length, ref longint keys[$]);
  longint key;
  for (int k = 0; k < length; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      if ((k + column) % TB_LIGHT_EVERY != 0) continue;
      tb_group(column, ((k + column) / TB_LIGHT_EVERY + column) % TEST_STATIONS, first + k, tb_few_pixels(), 1,
               TOT_MAX, key);
      keys.push_back(key);
    end
  end
endtask

// Groups of the given keys with a hit not delivered
function automatic int tb_undelivered(ref longint keys[$], output int hits);
  int groups;
  bit missing;
  groups = 0;
  hits   = 0;
  foreach (keys[i]) begin
    if (!model.groups.exists(keys[i])) continue;
    missing = 0;
    foreach (model.groups[keys[i]].members[m]) begin
      if (model.groups[keys[i]].members[m].delivered) continue;
      missing = 1;
      hits++;
    end
    if (missing) groups++;
  end
  return groups;
endfunction

// =============================================================================
// Ends of column held at a reset
// =============================================================================

// A hold, then TB_FEED packets per column from a sort window and stall
// crossings after the hold began. The fed packets take the sorter places of
// hold crossings that one lane has not yet sent, so the first of them waits
// at the sorter input and the others stay in the merge and the ends of
// column. The stall outlasts the quiet crossings after the feed by
// TB_STALL_MARGIN. Returns when the reset is due, with the model keys of
// the fed groups.
task automatic tb_stall_eocs(string what, ref longint fed[$]);
  real    hold_rate;
  int     stall;
  int     first;
  int     feed_first;
  int     station;
  longint key;
  hold_rate = tb_hold_rate();
  stall     = int'($ceil(real'(2 * TB_FEED + TB_SETTLE + TB_STALL_MARGIN) / (hold_rate - 1.0)));
  $display("%s: hold at %.2f crossings of one lane per crossing, feed from %0d crossings after a sort window",
           what, hold_rate, stall);
  if (hold_rate < 2.0) test_fail($sformatf("%s: the hold does not outrun one lane", what));

  first = model.next_internal + 4;
  for (int k = 0; k < stall + 8; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = tb_hold_station(k, column);
      if (station >= 0) tb_group(column, station, first + k, MTX_PIXEL_BITS, 1, TB_HOLD_TOT, key);
    end
  end

  feed_first = first + TEST_WINDOW + stall;
  for (int i = 0; i < 2 * TB_FEED; i++) begin
    for (int column = i % 2; column < TEST_SP_COLUMNS; column += 2) begin
      tb_group(column, (i / 2 + column) % TEST_STATIONS, feed_first + i, tb_few_pixels(), 1, TB_HOLD_TOT, key);
      fed.push_back(key);
    end
  end
  wait_bx(feed_first + 2 * TB_FEED + TB_SETTLE - model.next_internal);
endtask

// Fed packets per column not yet on the lanes. More than the merge can hold
// means the column's end of column holds some, by the stall above.
function automatic void tb_count_held(string what, ref longint fed[$], ref int held[int]);
  string line;
  for (int c = 0; c < TEST_SP_COLUMNS; c++) held[c] = 0;
  foreach (fed[i]) begin
    if (model.groups.exists(fed[i]) && model.groups[fed[i]].packets == 0) held[model.groups[fed[i]].column]++;
  end
  line = "";
  for (int c = 0; c < TEST_SP_COLUMNS; c++) line = {line, $sformatf(" %0d", held[c])};
  $display("%s: fed packets off the lanes at the reset, per column:%s of %0d", what, line, TB_FEED);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    if (held[c] <= TB_MERGE_HOLD)
      test_fail($sformatf("%s: stimulus left only %0d fed packets of column %0d off the lanes, its end of column may be empty",
                          what, held[c], c));
  end
endfunction

// Bx reset with every end of column holding packets and the sorter input
// stalled. The ends of column must lose nothing: their packets reach the
// lanes with the old time base or are dropped and counted by the framer, and
// packets of the new time base that meet a closed buffer go to gap records.
// Every hit of the shaped stimulus is delivered, in a gap record, or counted.
// The bx reset clears LOST_HITS, so the stimulus is shaped to lose no hit in
// a pixel, and LOST_HITS read at the end covers the new time base only.
task automatic tb_bx_reset_eoc_held(string what);
  longint fed[$];
  longint light[$];
  int     held[int];
  int     old_base;
  longint sent[int];
  longint delivered[int];
  longint lost;
  longint overflow_packets;
  longint overflow_hits;
  longint gap_hits;
  longint per_lost_packets;
  longint per_lost_hits;
  longint total_sent;
  longint total_delivered;
  longint total_gap;
  longint total_lost;
  longint column_rest;
  longint difference;
  int     fed_missing_hits;
  int     fed_missing;
  int     old_gaps;
  int     old_gap_hits;
  int     crossing;

  test_start();
  scoreboard.strict_gaps = 1;
  old_base = model.time_base;
  test_write(TEST_ADDR_LANES, 16'd1);
  tb_stall_eocs(what, fed);
  tb_count_held(what, fed, held);

  fastcmd.send_sync(24);
  bx_reset(3);
  tb_note_base();

  // New time base from its first armed crossing
  tb_light(4, TEST_WINDOW + 200, light);
  wait_bx(TEST_WINDOW + 200 + TB_SETTLE);
  drain();

  // Counters after the drain
  test_read_counter(TB_ADDR_PER_LOST_PACKETS, per_lost_packets);
  test_read_counter(TB_ADDR_PER_LOST_HITS, per_lost_hits);
  mtx_model_hits(0, sent, delivered);
  total_sent      = 0;
  total_delivered = 0;
  total_gap       = 0;
  total_lost      = 0;
  $display("%s: balance of every hit; LOST_HITS and OVERFLOW_HITS read over I2C after the drain", what);
  $display("  column      sent  delivered  gap hits  LOST_HITS  OVERFLOW_HITS  rest");
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    tb_read_losses(c, lost, overflow_packets, overflow_hits);
    gap_hits    = scoreboard.gap_hits.exists(c) ? scoreboard.gap_hits[c] : 0;
    column_rest = sent[c] - delivered[c] - gap_hits - lost;
    $display("  %6d %9d  %9d  %8d  %9d  %13d  %4d", c, sent[c], delivered[c], gap_hits, lost, overflow_hits,
             column_rest);
    total_sent      += sent[c];
    total_delivered += delivered[c];
    total_gap       += gap_hits;
    total_lost      += lost;
    if (column_rest < 0)
      test_fail($sformatf("%s: column %0d accounts for %0d hits more than were sent", what, c, -column_rest));
    if (lost != 0) test_fail($sformatf("%s: column %0d LOST_HITS %0d, the stimulus loses no hit", what, c, lost));
  end
  difference = total_sent - total_delivered - total_gap - total_lost - per_lost_hits;
  $display("  sent %0d = delivered %0d + gap records %0d + LOST_HITS %0d + PER_LOST_HITS %0d (PER_LOST_PACKETS %0d), difference %0d",
           total_sent, total_delivered, total_gap, total_lost, per_lost_hits, per_lost_packets, difference);
  if (difference != 0)
    test_fail($sformatf("%s: %0d hits neither delivered nor counted", what, difference));

  // Where the held packets went
  fed_missing = tb_undelivered(fed, fed_missing_hits);
  $display("%s: %0d of %0d fed packets delivered, %0d (%0d hits) missing", what, fed.size() - fed_missing,
           fed.size(), fed_missing, fed_missing_hits);
  if (fed_missing_hits > per_lost_hits)
    test_fail($sformatf("%s: %0d hits of held packets missing, PER_LOST_HITS %0d", what, fed_missing_hits,
                        per_lost_hits));

  // Nothing of the old time base goes to a gap
  old_gaps     = 0;
  old_gap_hits = 0;
  foreach (rx[lane]) begin
    foreach (rx[lane].done[i]) begin
      if (!rx[lane].done[i].gap) continue;
      crossing = model.crossing_of(rx[lane].done[i].epoch, rx[lane].done[i].label, 0);
      if (crossing == NO_CROSSING || model.info[crossing].time_base != old_base) continue;
      old_gaps++;
      old_gap_hits += rx[lane].done[i].gap_hits;
    end
  end
  $display("%s: %0d gap records of the old time base (%0d hits), %0d gap crossings in all", what, old_gaps,
           old_gap_hits, scoreboard.gap_crossings);
  if (old_gaps != 0)
    test_fail($sformatf("%s: %0d gap records of %0d hits name the old time base, whose packets the ends of column keep",
                        what, old_gaps, old_gap_hits));

  scoreboard.uncovered_hits    = (per_lost_hits > 0) ? per_lost_hits : 0;
  scoreboard.uncovered_packets = (per_lost_packets > 0) ? per_lost_packets : 0;
endtask

// =============================================================================
// Labels after a periphery reset
// =============================================================================

// Label check of every record that leaves after a periphery reset. A record
// names the newest crossing of its label within TB_LABEL_REACH. Crossings
// before the reset's release precede the periphery's first crossing record
// and must not be sent. The epoch is 0 from that record on and steps at each
// command in tb_steps.
bit tb_watch_on;
int tb_watch_seen[int];
int tb_restart;
int tb_steps[$];
int tb_label_checked;
int tb_label_errors;

function automatic void tb_check_label(oq_rx_crossing record);
  int    now;
  int    crossing;
  int    expected;
  string kind;
  now      = model.next_crossing - 1;
  crossing = NO_CROSSING;
  for (int t = now; t >= 0 && t > now - TB_LABEL_REACH; t--) begin
    if (model.info.exists(t) && model.info[t].label == record.label) begin
      crossing = t;
      break;
    end
  end
  kind = record.gap ? "gap" : record.late ? "late" : "sorted";
  tb_label_checked++;
  if (crossing == NO_CROSSING) begin
    tb_label_errors++;
    if (tb_label_errors <= 40)
      test_fail($sformatf("lane %0d: %s record epoch %0d label %0d names no crossing of the last %0d", record.lane,
                          kind, record.epoch, record.label, TB_LABEL_REACH));
    return;
  end
  if (crossing < tb_restart) begin
    tb_label_errors++;
    if (tb_label_errors <= 40)
      test_fail($sformatf("lane %0d: %s record of crossing %0d (epoch %0d label %0d) sent, before the periphery's first crossing record at or after %0d",
                          record.lane, kind, crossing, record.epoch, record.label, tb_restart));
    return;
  end
  expected = 0;
  foreach (tb_steps[i]) if (tb_steps[i] <= crossing) expected++;
  if (record.epoch != expected % 4) begin
    tb_label_errors++;
    if (tb_label_errors <= 40)
      test_fail($sformatf("lane %0d: %s record of crossing %0d label %0d with epoch %0d, expected %0d", record.lane,
                          kind, crossing, record.label, record.epoch, expected % 4));
  end
endfunction

task automatic tb_watch_labels();
  while (tb_watch_on) begin
    @(posedge bx_clk);
    foreach (rx[lane]) begin
      if (!tb_watch_seen.exists(lane)) tb_watch_seen[lane] = rx[lane].done.size();
      while (tb_watch_seen[lane] < rx[lane].done.size()) begin
        if (tb_restart != NO_CROSSING) tb_check_label(rx[lane].done[tb_watch_seen[lane]]);
        tb_watch_seen[lane]++;
      end
    end
  end
endtask

// Periphery reset of TB_PER_RESET cycles with a BCR and an ECR acting inside
// it, then periphery ready polled over STATUS. Returns the global crossings
// of the assertion and the release.
task automatic tb_per_reset_commands(string what, output int asserted, output int released);
  int          first_command;
  int          acted;
  int          global_crossing;
  int          polls;
  logic [15:0] status;
  first_command = test_acted.size();
  fork
    per_reset(TB_PER_RESET);
    begin
      wait (per_rst_n === 1'b0);
      asserted = model.next_crossing;

      // The lanes retrain, so a receiver starts its merge afresh
      merge.merged_valid = '{1'b0, 1'b0};
      fastcmd.send(FC_BCR);
      fastcmd.send_idle(3);
      fastcmd.send(FC_ECR);
      wait_bx(fastcmd.cycles_to_drain() + 4);
      // The periphery takes no crossing record in its reset, so its epoch
      // is 0 from the first record after it, whatever acted meanwhile. The
      // harness model steps at every command and is set back here.
      model.epoch = 0;
    end
  join
  released   = model.next_crossing;
  tb_restart = released;
  tb_steps.delete();

  acted = 0;
  for (int i = first_command; i < test_acted.size(); i++) begin
    if (test_acted[i] != int'(FC_BCR) && test_acted[i] != int'(FC_ECR)) continue;
    acted++;
    global_crossing = tb_global(test_acted_at[i]);
    $display("%s: %s acted at crossing %0d, periphery reset from %0d to %0d", what, fc_name(test_acted[i]),
             global_crossing, asserted, released);
    if (global_crossing < asserted || global_crossing >= released - 1)
      test_fail($sformatf("%s: %s acted at crossing %0d, outside the periphery reset", what, fc_name(test_acted[i]),
                          global_crossing));
  end
  if (acted != 2) test_fail($sformatf("%s: %0d of the BCR and ECR acted", what, acted));

  polls = 0;
  status = '0;
  while (status[1] !== 1'b1 && polls < 8) begin
    test_read(TEST_ADDR_STATUS, status);
    polls++;
  end
  if (status[1] !== 1'b1) test_fail($sformatf("%s: periphery not ready after %0d reads of STATUS", what, polls));
  $display("%s: periphery ready by crossing %0d", what, model.next_crossing);
  wait_bx(TB_READY_LAG);
endtask

// Light traffic over a sort window and more after the periphery's first
// crossing record, with a BCR and an ECR in it. Every hit must arrive.
task automatic tb_after_reset(string what);
  longint light[$];
  int     crossing;
  int     missing_hits;
  int     missing;
  test_write(TEST_ADDR_BCR_VALUE, 16'((model.label + TEST_LABEL_MOD / 2) % TEST_LABEL_MOD));
  tb_light(model.next_internal + 4, TEST_WINDOW + 200, light);
  wait_bx(150);
  test_command(FC_BCR, 4, crossing);
  if (crossing < 0) test_fail($sformatf("%s: BCR after the reset did not act", what));
  else tb_steps.push_back(tb_global(crossing));
  wait_bx(150);
  test_command(FC_ECR, 4, crossing);
  if (crossing < 0) test_fail($sformatf("%s: ECR after the reset did not act", what));
  else tb_steps.push_back(tb_global(crossing));
  wait_bx(TEST_WINDOW + TB_SETTLE);
  drain();
  missing = tb_undelivered(light, missing_hits);
  $display("%s: %0d groups after the reset, %0d missing (%0d hits)", what, light.size(), missing, missing_hits);
  if (missing != 0)
    test_fail($sformatf("%s: %0d groups of %0d hits after the periphery's restart not delivered", what, missing,
                        missing_hits));
endtask

// Loss counters of every column
task automatic tb_read_columns(ref longint lost[int], ref longint overflow_packets[int], ref longint overflow_hits[int]);
  longint column_lost;
  longint column_packets;
  longint column_hits;
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    tb_read_losses(c, column_lost, column_packets, column_hits);
    lost[c]             = column_lost;
    overflow_packets[c] = column_packets;
    overflow_hits[c]    = column_hits;
  end
endtask

// A BCR and an ECR act while the periphery alone is in reset. No crossing
// before the periphery's first crossing record after the reset may leave,
// and every crossing after it leaves with its label and an epoch counted from
// 0. The framer drops and counts the records of the earlier crossings, so
// PER_LOST_HITS, which the periphery reset clears, counts exactly those.
//
// First reset: every end of column holds packets and the sorter input is
// stalled. The ends of column flush them into a gap, counted in OVERFLOW_*,
// and the framer drops the gap and counts it again. No hit is in flight in
// the matrix, so PER_LOST_* equal the rise of OVERFLOW_*.
//
// Second reset: the periphery is empty, and groups of crossings before the
// release are still in their super-pixels at the reset or rise during it.
// Each reaches the periphery in the gap or as a packet record after it, so
// PER_LOST_* equal those groups exactly.
task automatic tb_per_reset_labels(string what);
  longint fed[$];
  longint late_groups[$];
  int     held[int];
  int     asserted;
  int     released;
  int     reset_crossing;
  int     straddle_hits;
  int     straddle_end;
  longint key;
  longint lost[int];
  longint overflow_packets[int];
  longint overflow_hits[int];
  longint before_packets[int];
  longint before_hits[int];
  longint per_lost_packets[2];
  longint per_lost_hits[2];
  longint flushed_packets;
  longint flushed_hits;
  longint sent[int];
  longint delivered[int];
  longint pre_sent;
  longint pre_delivered;

  test_start();
  test_write(TEST_ADDR_LANES, 16'd1);
  test_write(TB_ADDR_COUNTER_CLEAR, 16'h0003);
  test_write(TEST_ADDR_BCR_VALUE, 16'((model.label + TEST_LABEL_MOD / 2) % TEST_LABEL_MOD));
  tb_restart  = NO_CROSSING;
  tb_watch_on = 1;
  fork
    tb_watch_labels();
  join_none

  // First reset, ends of column held
  tb_stall_eocs(what, fed);
  tb_count_held(what, fed, held);
  tb_per_reset_commands(what, asserted, released);
  mtx_model_hits(0, sent, delivered);
  pre_sent      = 0;
  pre_delivered = 0;
  foreach (sent[c]) begin
    pre_sent      += sent[c];
    pre_delivered += delivered[c];
  end
  tb_after_reset(what);

  test_read_counter(TB_ADDR_PER_LOST_PACKETS, per_lost_packets[0]);
  test_read_counter(TB_ADDR_PER_LOST_HITS, per_lost_hits[0]);
  tb_read_columns(lost, overflow_packets, overflow_hits);
  flushed_packets = 0;
  flushed_hits    = 0;
  $display("%s: first periphery reset, counters read over I2C after the drain", what);
  $display("  column  OVERFLOW_PACKETS  OVERFLOW_HITS  LOST_HITS");
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    $display("  %6d  %16d  %13d  %9d", c, overflow_packets[c], overflow_hits[c], lost[c]);
    flushed_packets += overflow_packets[c];
    flushed_hits    += overflow_hits[c];
    before_packets[c] = overflow_packets[c];
    before_hits[c]    = overflow_hits[c];
    if (lost[c] != 0) test_fail($sformatf("%s: column %0d LOST_HITS %0d, the stimulus loses no hit", what, c, lost[c]));
    if (overflow_packets[c] == 0)
      test_fail($sformatf("%s: column %0d flushed no packet at the first periphery reset", what, c));
  end
  $display("  hits before the reset %0d: delivered %0d, flushed %0d, dropped by the periphery without a count %0d",
           pre_sent, pre_delivered, flushed_hits, pre_sent - pre_delivered - per_lost_hits[0]);
  $display("  PER_LOST_PACKETS %0d, PER_LOST_HITS %0d, flushed %0d packets of %0d hits, difference %0d and %0d",
           per_lost_packets[0], per_lost_hits[0], flushed_packets, flushed_hits,
           per_lost_packets[0] - flushed_packets, per_lost_hits[0] - flushed_hits);
  if (per_lost_packets[0] != flushed_packets || per_lost_hits[0] != flushed_hits)
    test_fail($sformatf("%s: PER_LOST_PACKETS %0d and PER_LOST_HITS %0d after the first reset, flushed %0d and %0d",
                        what, per_lost_packets[0], per_lost_hits[0], flushed_packets, flushed_hits));
  if (pre_sent - pre_delivered < per_lost_hits[0])
    test_fail($sformatf("%s: PER_LOST_HITS %0d above the %0d hits missing before the first reset", what,
                        per_lost_hits[0], pre_sent - pre_delivered));

  // Second reset, groups in their super-pixels. Those before the reset stay
  // high through it, and the others rise during it. The BCR in it sets a
  // label far from every recent one.
  test_write(TEST_ADDR_BCR_VALUE, 16'((model.label + TEST_LABEL_MOD / 2) % TEST_LABEL_MOD));
  reset_crossing = model.next_internal + 40;
  straddle_hits  = model.hits.size();
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    tb_group(column, column % TEST_STATIONS, reset_crossing - 12 + column, tb_few_pixels(), TOT_MAX, TOT_MAX, key);
    late_groups.push_back(key);
    tb_group(column, (column + 3) % TEST_STATIONS, reset_crossing + 2 + 2 * column, tb_few_pixels(), 1, 4, key);
    late_groups.push_back(key);
    tb_group(column, (column + 6) % TEST_STATIONS, reset_crossing + 16 + column % 6, tb_few_pixels(), 10, TOT_MAX,
             key);
    late_groups.push_back(key);
  end
  straddle_end = tb_global(reset_crossing + 21);
  wait_bx(reset_crossing - model.next_internal);
  tb_per_reset_commands(what, asserted, released);
  straddle_hits = model.hits.size() - straddle_hits;
  if (tb_global(reset_crossing) + 2 < asserted || straddle_end >= released - 1)
    test_fail($sformatf("%s: second reset from %0d to %0d misses the groups of crossings %0d to %0d", what,
                        asserted, released, tb_global(reset_crossing) - 12, straddle_end));
  tb_after_reset(what);

  test_read_counter(TB_ADDR_PER_LOST_PACKETS, per_lost_packets[1]);
  test_read_counter(TB_ADDR_PER_LOST_HITS, per_lost_hits[1]);
  tb_read_columns(lost, overflow_packets, overflow_hits);
  flushed_packets = 0;
  flushed_hits    = 0;
  $display("%s: second periphery reset, counters read over I2C after the drain", what);
  $display("  column  OVERFLOW_PACKETS  OVERFLOW_HITS  LOST_HITS  (rise since the first read)");
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    $display("  %6d  %16d  %13d  %9d", c, overflow_packets[c] - before_packets[c], overflow_hits[c] - before_hits[c],
             lost[c]);
    flushed_packets += overflow_packets[c] - before_packets[c];
    flushed_hits    += overflow_hits[c] - before_hits[c];
    if (lost[c] != 0) test_fail($sformatf("%s: column %0d LOST_HITS %0d, the stimulus loses no hit", what, c, lost[c]));
  end
  $display("  groups before the release %0d of %0d hits, %0d of them in closed ends of column (%0d hits)",
           late_groups.size(), straddle_hits, flushed_packets, flushed_hits);
  $display("  PER_LOST_PACKETS %0d, PER_LOST_HITS %0d, difference %0d and %0d", per_lost_packets[1],
           per_lost_hits[1], per_lost_packets[1] - late_groups.size(), per_lost_hits[1] - straddle_hits);
  if (per_lost_packets[1] != late_groups.size() || per_lost_hits[1] != straddle_hits)
    test_fail($sformatf("%s: PER_LOST_PACKETS %0d and PER_LOST_HITS %0d after the second reset, %0d groups of %0d hits before its release",
                        what, per_lost_packets[1], per_lost_hits[1], late_groups.size(), straddle_hits));
  if (flushed_hits > per_lost_hits[1])
    test_fail($sformatf("%s: %0d hits met closed ends of column, PER_LOST_HITS %0d", what, flushed_hits,
                        per_lost_hits[1]));

  tb_watch_on = 0;
  wait_bx(2);
  $display("%s: %0d records checked after the resets, %0d with a wrong label or epoch", what, tb_label_checked,
           tb_label_errors);
  if (tb_label_checked == 0) test_fail($sformatf("%s: no record left after the resets", what));
  scoreboard.uncovered_hits    = per_lost_hits[0] + per_lost_hits[1];
  scoreboard.uncovered_packets = per_lost_packets[0] + per_lost_packets[1];
endtask

// =============================================================================
// Periphery reset alone before the ends of column reopen after a bx reset
// =============================================================================

// Groups of the new time base per column that reach the closed ends of
// column before the periphery reset, fewer than a start queue holds
localparam int TB_QUEUED = 3;

// Crossings of the new time base from the bx reset to the periphery reset
localparam int TB_PER_AFTER_BX = 30;

// Feed of the held ends of column: column c takes a packet every other
// crossing from TB_FEED_STEP * c crossings after the first fed crossing
localparam int TB_FEED_STEP = 3;
localparam int TB_FEED_SPAN = TB_FEED_STEP * (TEST_SP_COLUMNS - 1) + 2 * TB_FEED;

// Crossing value, in the new time base, aimed at by the oldest packets that
// the ends of column still hold at the periphery reset, and the fed packets
// per column that the merge and the sorter input are taken to hold by then
localparam int TB_KEPT_AIM    = 48;
localparam int TB_KEPT_MERGED = 3;

// A hold and a feed whose column c starts TB_FEED_STEP * c crossings late,
// so that the oldest packet each end of column holds has a crossing of its
// own. Returns when the bx reset is due, with the keys of the fed groups.
task automatic tb_stall_staggered(int first, int stall, ref longint fed[$]);
  int     feed_first;
  int     station;
  longint key;
  for (int k = 0; k < stall + 8; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = tb_hold_station(k, column);
      if (station >= 0) tb_group(column, station, first + k, MTX_PIXEL_BITS, 1, TB_HOLD_TOT, key);
    end
  end

  feed_first = first + TEST_WINDOW + stall;
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    for (int i = 0; i < TB_FEED; i++) begin
      tb_group(column, (i + column) % TEST_STATIONS, feed_first + TB_FEED_STEP * column + 2 * i, tb_few_pixels(),
               1, TB_HOLD_TOT, key);
      fed.push_back(key);
    end
  end
  wait_bx(feed_first + TB_FEED_SPAN + TB_SETTLE - model.next_internal);
endtask

// Every end of column holds packets of the old time base in its buffer and
// the sorter input is stalled when the bx reset comes. Groups of the new time
// base then wait in the start queues, and a periphery reset alone follows
// before the buffers reopen. The old time base runs past the wrap of its
// 14-bit time first, so that the held packets carry crossing values that the
// new time base reaches just after the periphery reset. A kept record that
// took the number of the running time base would then be labelled as one
// of its crossings.
//
// The shaped stimulus loses no hit in a pixel. The bx reset clears the bx
// counters, so OVERFLOW_* count the flushed packets alone, and the periphery
// reset clears PER_LOST_*, which must count the flushed packets again and
// the queued groups of the new time base, all of crossings before the first
// crossing record after the periphery reset. Every later group must arrive
// with its label.
task automatic tb_bx_then_per_reset(string what);
  longint fed[$];
  longint queued[$];
  longint light[$];
  longint key;
  int     old_base;
  int     stall;
  int     first;
  int     aim;
  int     released;
  int     crossing;
  int     held[int];
  int     kept_first[int];
  int     fed_missing;
  int     fed_missing_hits;
  int     queued_missing;
  int     queued_hits;
  int     queued_missing_hits;
  int     light_missing;
  int     light_missing_hits;
  longint lost;
  longint overflow_packets;
  longint overflow_hits;
  longint total_lost;
  longint total_overflow_packets;
  longint total_overflow_hits;
  longint per_lost_packets;
  longint per_lost_hits;
  longint old_gaps;
  longint sent[int];
  longint delivered[int];
  longint total_sent;
  longint total_delivered;
  longint uncounted;
  longint old_missing;

  test_start();
  scoreboard.strict_gaps = 1;
  old_base = model.time_base;
  test_write(TEST_ADDR_LANES, 16'd1);

  // Old time base up to the wrap
  stall = int'($ceil(real'(TB_FEED_SPAN + TB_SETTLE + TB_STALL_MARGIN) / (tb_hold_rate() - 1.0)));
  aim   = TB_KEPT_AIM;
  void'($value$plusargs("KEPT_AIM=%d", aim));
  first = TEST_LABEL_MOD + aim - (TEST_WINDOW + stall + 2 * TB_KEPT_MERGED);
  while (first < model.next_internal + 4) first += TEST_LABEL_MOD;
  $display("%s: hold from crossing %0d of the old time base, feed from %0d, held packets aimed at crossing value %0d",
           what, first, first + TEST_WINDOW + stall, aim);
  wait_bx(first - 4 - model.next_internal);
  first = model.next_internal + 4;
  tb_stall_staggered(first, stall, fed);
  tb_count_held(what, fed, held);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) kept_first[c] = -1;
  foreach (fed[i]) begin
    if (model.groups[fed[i]].packets != 0) continue;
    crossing = model.info.exists(model.groups[fed[i]].crossing) ?
               model.info[model.groups[fed[i]].crossing].internal % TEST_LABEL_MOD : -1;
    if (kept_first[model.groups[fed[i]].column] < 0) kept_first[model.groups[fed[i]].column] = crossing;
  end

  // Bx reset, then groups of the new time base into the start queues
  fastcmd.send_sync(24);
  bx_reset(3);
  tb_note_base();
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    for (int i = 0; i < TB_QUEUED; i++) begin
      tb_group(column, (column + 2 * i) % TEST_STATIONS, 4 + 3 * i + column % 2, tb_few_pixels(), 1, TB_HOLD_TOT,
               key);
      queued.push_back(key);
    end
  end
  queued_hits = 0;
  wait_bx(TB_PER_AFTER_BX - model.next_internal);
  foreach (queued[i]) queued_hits += model.groups[queued[i]].members.size();

  // Periphery reset alone, ends of column still closed
  per_reset(TB_PER_RESET);
  test_epoch_restart_due = 1;
  released = model.next_internal;
  test_wait_periphery_ready(what);
  $display("%s: periphery reset released at crossing %0d of the new time base, ready by %0d", what, released,
           model.next_internal);
  for (int c = 0; c < TEST_SP_COLUMNS; c++)
    $display("%s: column %0d: oldest fed packet off the lanes at the bx reset has crossing value %0d", what, c,
             kept_first[c]);

  // New time base after the periphery's restart
  tb_light(model.next_internal + 4, TEST_WINDOW + 200, light);
  wait_bx(TEST_WINDOW + 200 + TB_SETTLE);
  drain();

  // Counters after the drain
  test_read_counter(TB_ADDR_PER_LOST_PACKETS, per_lost_packets);
  test_read_counter(TB_ADDR_PER_LOST_HITS, per_lost_hits);
  total_lost             = 0;
  total_overflow_packets = 0;
  total_overflow_hits    = 0;
  $display("%s: loss counters read over I2C after the drain", what);
  $display("  column  LOST_HITS  OVERFLOW_PACKETS  OVERFLOW_HITS");
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    tb_read_losses(c, lost, overflow_packets, overflow_hits);
    $display("  %6d  %9d  %16d  %13d", c, lost, overflow_packets, overflow_hits);
    total_lost             += lost;
    total_overflow_packets += overflow_packets;
    total_overflow_hits    += overflow_hits;
    if (lost != 0) test_fail($sformatf("%s: column %0d LOST_HITS %0d, the stimulus loses no hit", what, c, lost));
    if (overflow_packets == 0)
      test_fail($sformatf("%s: column %0d flushed no packet, its end of column had reopened", what, c));
  end

  // Kept hits: flushed ones counted twice, queued ones once
  fed_missing    = tb_undelivered(fed, fed_missing_hits);
  queued_missing = tb_undelivered(queued, queued_missing_hits);
  light_missing  = tb_undelivered(light, light_missing_hits);
  mtx_model_hits(0, sent, delivered);
  total_sent      = 0;
  total_delivered = 0;
  foreach (sent[c]) begin
    total_sent      += sent[c];
    total_delivered += delivered[c];
  end
  uncounted   = total_sent - total_delivered - per_lost_hits - total_lost;
  old_missing = 0;
  foreach (model.hits[i])
    if (model.hits[i].crossing < model.bx_reset_crossing && !model.hits[i].delivered) old_missing++;
  $display("%s: balance of every hit", what);
  $display("  hits sent                        %9d", total_sent);
  $display("  delivered                        %9d", total_delivered);
  $display("  LOST_HITS, all columns           %9d", total_lost);
  $display("  OVERFLOW_HITS, flushed           %9d  in %0d packets", total_overflow_hits, total_overflow_packets);
  $display("  PER_LOST_HITS                    %9d  in %0d packets", per_lost_hits, per_lost_packets);
  $display("  queued groups of the new base    %9d  hits in %0d groups, %0d hits delivered", queued_hits,
           queued.size(), queued_hits - queued_missing_hits);
  $display("  fed hits of the old base missing %9d  in %0d groups", fed_missing_hits, fed_missing);
  $display("  later groups of the new base     %9d  groups, %0d missing (%0d hits)", light.size(), light_missing,
           light_missing_hits);
  $display("  PER_LOST_HITS - flushed - queued %9d  (difference, 0 expected)",
           per_lost_hits - total_overflow_hits - queued_hits);
  $display("  PER_LOST_PACKETS - flushed - queued %6d  (difference, 0 expected)",
           per_lost_packets - total_overflow_packets - queued.size());
  $display("  missing and uncounted            %9d  (%0d hits of the old base missing and not flushed, which the periphery held at its reset)",
           uncounted, old_missing - total_overflow_hits);

  if (per_lost_hits != total_overflow_hits + queued_hits || per_lost_packets != total_overflow_packets + queued.size())
    test_fail($sformatf("%s: PER_LOST_PACKETS %0d and PER_LOST_HITS %0d, flushed %0d packets of %0d hits and %0d queued groups of %0d hits",
                        what, per_lost_packets, per_lost_hits, total_overflow_packets, total_overflow_hits,
                        queued.size(), queued_hits));
  if (queued_missing_hits != queued_hits)
    test_fail($sformatf("%s: %0d of %0d queued hits of crossings before the periphery's restart delivered", what,
                        queued_hits - queued_missing_hits, queued_hits));
  if (total_overflow_hits > fed_missing_hits)
    test_fail($sformatf("%s: %0d hits flushed, only %0d fed hits missing", what, total_overflow_hits,
                        fed_missing_hits));
  if (uncounted != old_missing - total_overflow_hits)
    test_fail($sformatf("%s: %0d hits missing without a count, %0d hits of the old base neither delivered nor flushed",
                        what, uncounted, old_missing - total_overflow_hits));
  if (light_missing != 0)
    test_fail($sformatf("%s: %0d groups of %0d hits after the periphery's restart not delivered", what,
                        light_missing, light_missing_hits));

  // No gap record of the old time base reaches a lane after the periphery
  // reset, because each one holds kept packets
  old_gaps = 0;
  foreach (rx[lane]) begin
    foreach (rx[lane].done[i]) begin
      if (!rx[lane].done[i].gap) continue;
      old_gaps++;
      $display("%s: gap crossing on lane %0d, epoch %0d label %0d, column %0d, %0d packets of %0d hits", what, lane,
               rx[lane].done[i].epoch, rx[lane].done[i].label, rx[lane].done[i].gap_column,
               rx[lane].done[i].gap_packets, rx[lane].done[i].gap_hits);
    end
  end
  if (old_gaps != 0)
    test_fail($sformatf("%s: %0d gap crossings sent, every gap holds packets of crossings before the periphery's restart",
                        what, old_gaps));
  if (model.time_base != old_base + 1)
    test_fail($sformatf("%s: %0d bx resets seen by the model, 1 driven", what, model.time_base - old_base));

  scoreboard.uncovered_hits    = (per_lost_hits > 0) ? per_lost_hits : 0;
  scoreboard.uncovered_packets = (per_lost_packets > 0) ? per_lost_packets : 0;
endtask

// =============================================================================
// Epoch steps on the lanes
// =============================================================================

// ECRs as close as the interface allows: at most three epoch steps in any
// sort window
localparam int TB_ECR_EVERY = TEST_WINDOW / 3 + 1;

// Light traffic before a hold, and quiet crossings between stimulus phases
// long enough for every group of the first to have left its super-pixel
localparam int TB_WARM_UP   = TEST_WINDOW + 200;
localparam int TB_PHASE_GAP = TOT_MAX + TB_GROUP_SPACE + 4;

bit tb_ecr_running;
int tb_ecrs_sent;
int tb_ecr_first;

task automatic tb_ecr_loop();
  while (tb_ecr_running) begin
    fastcmd.send(FC_ECR);
    tb_ecrs_sent++;
    wait_bx(TB_ECR_EVERY);
  end
endtask

// Starts the ECRs and returns the internal crossing at which the first acts
task automatic tb_ecrs_start(output int first_act);
  tb_ecr_first   = test_acted.size();
  tb_ecrs_sent   = 0;
  tb_ecr_running = 1;
  fork
    tb_ecr_loop();
  join_none
  first_act = -1;
  for (int waited = 0; waited < 64 && first_act < 0; waited++) begin
    wait_bx(1);
    for (int i = tb_ecr_first; i < test_acted.size(); i++) begin
      if (test_acted[i] == int'(FC_ECR)) first_act = test_acted_at[i];
    end
  end
  if (first_act < 0) test_fail("the first ECR did not act in the decoder model");
endtask

// Stops the ECRs and checks that each acted, and that no four of them fell
// within one sort window
task automatic tb_ecrs_stop(string what);
  int acted[$];
  tb_ecr_running = 0;
  wait_bx(TB_ECR_EVERY + 8);
  for (int i = tb_ecr_first; i < test_acted.size(); i++) begin
    if (test_acted[i] == int'(FC_ECR)) acted.push_back(test_acted_at[i]);
  end
  $display("%s: %0d ECRs sent %0d crossings apart, %0d acted", what, tb_ecrs_sent, TB_ECR_EVERY, acted.size());
  if (acted.size() != tb_ecrs_sent)
    test_fail($sformatf("%s: %0d ECRs acted in the decoder model, %0d sent", what, acted.size(), tb_ecrs_sent));
  for (int i = 1; i < acted.size(); i++) begin
    if (acted[i] - acted[i-1] != TB_ECR_EVERY)
      test_fail($sformatf("%s: ECRs acted at crossings %0d and %0d, sent %0d apart", what, acted[i-1], acted[i],
                          TB_ECR_EVERY));
  end
  for (int i = 3; i < acted.size(); i++) begin
    if (acted[i] - acted[i-3] < TEST_WINDOW)
      test_fail($sformatf("stimulus: four ECRs within %0d crossings, a sort window is %0d", acted[i] - acted[i-3],
                          TEST_WINDOW));
  end
endtask

// A hold on one lane stalls the sorter stream until the released-through
// crossing is about a sort window behind now. The hold ends one crossing
// before an ECR, and a single group follows one crossing after the fourth
// ECR from there, so the lane must put a key between the last crossing of
// the hold and the single group, four epoch steps apart. More single groups
// follow, whose epoch a slipped count would also get wrong. The balance is
// exact, since the stimulus has no reset.
task automatic tb_lane_epoch_stall(string what);
  longint keys[$];
  longint key;
  int     lanes;
  int     hold;
  int     singles;
  int     single_every;
  int     ecr_act;
  int     first;
  int     hold_last;
  int     single_first;
  int     last;
  int     station;
  int     single_global;
  int     previous;
  int     steps;
  int     lag;
  lanes        = 1;
  hold         = 400;
  singles      = 12;
  single_every = TB_ECR_EVERY / 3;
  void'($value$plusargs("STALL_LANES=%d", lanes));
  void'($value$plusargs("STALL_HOLD=%d", hold));
  test_start();
  scoreboard.check_epochs = 1;
  test_write(TEST_ADDR_LANES, 16'(lanes));
  tb_ecrs_start(ecr_act);

  first        = model.next_internal + 8;
  hold_last    = first + TB_WARM_UP + TB_PHASE_GAP + hold;
  hold_last    = ecr_act + ((hold_last - ecr_act) / TB_ECR_EVERY + 1) * TB_ECR_EVERY - 1;
  single_first = hold_last + 3 * TB_ECR_EVERY + 1;
  last         = single_first + (singles - 1) * single_every;
  $display("%s: %0d lanes, hold of %0d crossings up to %0d (%.2f crossings of one lane each), single groups from %0d, %0d apart",
           what, lanes, hold, hold_last, tb_hold_rate(), single_first, single_every);

  tb_light(first, TB_WARM_UP, keys);
  for (int k = hold_last - hold + 1; k <= hold_last; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = tb_hold_station(k, column);
      if (station >= 0) tb_group(column, station, k, MTX_PIXEL_BITS, 1, TB_HOLD_TOT, key);
    end
  end
  for (int i = 0; i < singles; i++) begin
    tb_group(i % TEST_SP_COLUMNS, (i / TEST_SP_COLUMNS) % TEST_STATIONS, single_first + i * single_every,
             tb_few_pixels(), 1, TB_HOLD_TOT, key);
  end
  single_global = tb_global(single_first);
  wait_bx(last + TB_SETTLE - model.next_internal);
  tb_ecrs_stop(what);
  test_finish(what);
  test_balance(what, 0, 1);

  // The stall must have held the last crossing of the hold that was sent
  // back across at least two ECRs, four epoch steps before the first single
  // group
  previous = single_global - 1;
  while (previous > 0 && !scoreboard.seen_crossing.exists(previous)) previous--;
  if (!scoreboard.seen_crossing.exists(single_global) || !scoreboard.seen_crossing.exists(previous)) begin
    test_fail("stimulus: the first single group or the hold was not sent");
    return;
  end
  steps = model.info[single_global].epoch_count - model.info[previous].epoch_count;
  lag   = scoreboard.received_at[previous] - previous - TEST_WINDOW;
  $display("%s: crossing %0d, the last of the hold sent, left lane %0d %0d crossings past a sort window; single group %0d, %0d epoch steps later",
           what, previous, scoreboard.seen_crossing[previous], lag, single_global, steps);
  if (steps != EPOCH_MOD)
    test_fail($sformatf("stimulus: %0d epoch steps from the last crossing of the hold sent to the single group, %0d intended",
                        steps, EPOCH_MOD));
  if (lag < 2 * TB_ECR_EVERY)
    test_fail($sformatf("stimulus: the last crossing of the hold sent left %0d crossings past a sort window, fewer than two ECRs apart (%0d)",
                        lag, 2 * TB_ECR_EVERY));
endtask

// Lane counts changed under light traffic with ECRs as close as allowed,
// then the other lanes enabled while one lane still carries a hold that put
// the sorter stream about a sort window behind. A lane that starts is
// compared with the newest key of the other lanes, and the merge must count
// every crossing to its own epoch.
task automatic tb_lane_epoch_start(string what);
  longint keys[$];
  longint key;
  int     counts[5];
  int     ecr_act;
  int     hold_first;
  int     hold_last;
  int     station;
  int     write_start;
  int     write_time;
  int     starts_before;
  counts = '{1, 2, 4, 1, 3};
  test_start();
  scoreboard.check_epochs = 1;
  tb_ecrs_start(ecr_act);
  start_random_tracks(0.08);
  wait_bx(200);
  foreach (counts[i]) begin
    if (counts[i] > TEST_LANES) continue;
    test_write(TEST_ADDR_LANES, 16'(counts[i]));
    wait_bx(TEST_WINDOW + 300 + 37 * i);
  end
  stop_tracks();
  wait_bx(TEST_DRAIN);

  // Hold on one lane, the others enabled once the crossings of its end have
  // waited about a sort window. The write of LANES takes effect as it ends.
  write_start = model.next_crossing;
  test_write(TEST_ADDR_LANES, 16'd1);
  write_time = model.next_crossing - write_start;
  hold_first = model.next_internal + TB_PHASE_GAP + write_time;
  hold_last  = hold_first + 400 - 1;
  for (int k = hold_first; k <= hold_last; k++) begin
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = tb_hold_station(k, column);
      if (station >= 0) tb_group(column, station, k, MTX_PIXEL_BITS, 1, TB_HOLD_TOT, key);
    end
  end
  tb_light(hold_last + TB_PHASE_GAP, TEST_WINDOW, keys);
  wait_bx(hold_last + TEST_WINDOW + TEST_WINDOW / 2 - write_time - model.next_internal);
  starts_before = scoreboard.starts_checked;
  write_start   = model.next_crossing;
  test_write(TEST_ADDR_LANES, 16'(TEST_LANES));
  $display("%s: all lanes enabled by a write from crossing %0d to %0d, the hold ended at crossing %0d", what,
           write_start, model.next_crossing, tb_global(hold_last));
  wait_bx(hold_last + 2 * TB_PHASE_GAP + TEST_WINDOW - model.next_internal + 200);

  tb_ecrs_stop(what);
  test_finish(what);
  if (scoreboard.starts_checked == 0)
    test_fail($sformatf("%s: no lane started beside another lane with a key", what));
  if (scoreboard.starts_checked - starts_before < TEST_LANES - 1)
    test_fail($sformatf("%s: %0d lanes started after the hold, %0d enabled", what,
                        scoreboard.starts_checked - starts_before, TEST_LANES - 1));
  test_balance(what, 0, 1);
endtask

// =============================================================================
// Lanes far behind on epoch steps
// =============================================================================

// Epoch steps come in threes on consecutive crossings, each three a sort
// window and one crossing after the one before, as dense as the interface
// allows. The middle step of every fifth three is a BCR. A key then comes
// back only 20 threes later, farther than any lag of the test, and the BCR
// labels stay clear of the labels before the first BCR.
localparam int          TB_FAR_EVERY     = TEST_WINDOW + 1;
localparam logic [15:0] TB_FAR_BCR_VALUE = 16'd10240;

// Hold of one sort window with a ToT of 1, so that each super-pixel takes a
// group every TB_FAR_PERIOD crossings
localparam int TB_FAR_HOLD   = TEST_WINDOW;
localparam int TB_FAR_TOT    = 1;
localparam int TB_FAR_PERIOD = TB_FAR_TOT + TB_GROUP_SPACE;

// Boundaries that the framer's label history holds, and the newest of them
// that it takes as safe to bridge from
localparam int TB_FAR_HISTORY = 16;
localparam int TB_FAR_SAFE    = 12;

// Reach of the stimulus on the 32 x 32 build: epoch steps from the large
// crossing to the lane's next keys, and the boundaries between them that
// these steps imply. Other builds give theirs by plusargs.
localparam int TB_FAR_STEPS      = 6;
localparam int TB_FAR_BOUNDARIES = 9;

// Crossings after the lane's next key in which its catch-up is counted, and
// the limit of the wait for that key
localparam int TB_FAR_CATCH_UP = 16;
localparam int TB_FAR_WAIT     = 20000;

bit tb_far_running;
int tb_far_threes;
int tb_far_first;
int tb_far_key_time[$];
int tb_far_key_crossing[$];
bit tb_far_key_idle[$];

// Threes of epoch steps, the first sent at the given internal crossing
task automatic tb_far_commands(int first_send);
  wait_bx(first_send - model.next_internal);
  while (tb_far_running) begin
    for (int i = 0; i < 3; i++) fastcmd.send((i == 1 && tb_far_threes % 5 == 2) ? FC_BCR : FC_ECR);
    tb_far_threes++;
    wait_bx(TB_FAR_EVERY);
  end
endtask

// Crossing at which each key of the lane arrived, and the crossing it names
// at that time
task automatic tb_far_watch(int lane);
  oq_rx_key key;
  while (tb_far_running) begin
    wait_bx(1);
    while (tb_far_key_time.size() < rx[lane].keys.size()) begin
      key = rx[lane].keys[tb_far_key_time.size()];
      tb_far_key_time.push_back(model.next_crossing);
      tb_far_key_crossing.push_back(model.crossing_of(key.epoch, key.label, 0));
      tb_far_key_idle.push_back(key.idle);
    end
  end
endtask

// Stops the commands and checks that each acted where it was due
task automatic tb_far_stop(string what);
  int acted[$];
  int due;
  tb_far_running = 0;
  wait_bx(TB_FAR_EVERY + 8);
  for (int i = tb_far_first; i < test_acted.size(); i++) begin
    if (test_acted[i] == int'(FC_ECR) || test_acted[i] == int'(FC_BCR)) acted.push_back(test_acted_at[i]);
  end
  $display("%s: %0d threes of epoch steps sent %0d crossings apart, %0d steps acted", what, tb_far_threes,
           TB_FAR_EVERY, acted.size());
  if (acted.size() != 3 * tb_far_threes)
    test_fail($sformatf("%s: %0d epoch steps acted in the decoder model, %0d sent", what, acted.size(),
                        3 * tb_far_threes));
  for (int i = 1; i < acted.size(); i++) begin
    due = acted[0] + (i / 3) * TB_FAR_EVERY + i % 3;
    if (acted[i] != due)
      test_fail($sformatf("%s: epoch step %0d acted at crossing %0d, due at %0d", what, i, acted[i], due));
  end
  for (int i = 3; i < acted.size(); i++) begin
    if (acted[i] - acted[i-3] < TEST_WINDOW)
      test_fail($sformatf("stimulus: four epoch steps within %0d crossings, a sort window is %0d",
                          acted[i] - acted[i-3] + 1, TEST_WINDOW));
  end
endtask

// Lane crossings that one lane needs for one crossing of the hold on the
// given columns, on average
function automatic real tb_far_rate(int columns);
  int packets;
  int nibbles;
  int blocks;
  blocks = 0;
  for (int k = 0; k < TB_FAR_PERIOD; k++) begin
    packets = 0;
    for (int column = 0; column < columns; column++) begin
      if ((k + 5 * column) % TB_FAR_PERIOD < TEST_STATIONS) packets++;
    end
    nibbles = packets * TB_FULL_PACKET + 1;
    blocks += 1 + ((nibbles > 9) ? (nibbles - 9 + 15) / 16 : 0);
  end
  return real'(blocks) / real'(TB_FAR_PERIOD) / TB_LANE_BLOCKS;
endfunction

// One lane, with epoch steps as dense as allowed. A hold puts the sorter
// stream far behind now, and a large crossing with a full packet from many
// super-pixels follows it. Only empty crossings come after that one, so the
// released-through crossing runs ahead of the lane's last key while the
// lane sends it. The large crossing lies 6 crossings before a multiple of
// 1,024, and a three of steps starts right after it. The lane must bridge
// with boundaries from its label history, and every key must follow the one
// before it by fewer than four steps. Single groups follow once the lane
// has caught up, and the balance is exact.
//
// On the 32 x 32 build the hold lasts one sort window on every column, and
// the released-through crossing passes two threes (six epoch steps) and
// about 11 boundaries pass before the lane's next key. Plusargs give the
// columns of the light traffic and of the hold, the first column and the
// stations of the large crossing, and the intended reach, so that a larger
// build can put more boundaries between the two keys than the history holds.
task automatic tb_lane_epoch_far(string what);
  longint key;
  int     hold;
  int     threes;
  int     first_three;
  int     last_large;
  int     hold_first;
  int     light_first;
  int     station;
  int     last_global;
  int     count_last;
  int     index_last;
  int     next_time;
  int     scanned;
  int     light_columns;
  int     hold_columns;
  int     large_first;
  int     large_stations;
  int     reach_steps;
  int     reach_boundaries;
  int     waited;
  int     boundaries;
  int     steps;
  int     step;
  int     bridges;
  int     caught_up;
  int     single_first;
  int     restarts;
  string  line;

  hold = TB_FAR_HOLD;
  void'($value$plusargs("FAR_HOLD=%d", hold));
  light_columns  = TEST_SP_COLUMNS;
  hold_columns   = TEST_SP_COLUMNS;
  large_first    = 0;
  large_stations = TEST_STATIONS;
  void'($value$plusargs("FAR_LIGHT_COLUMNS=%d", light_columns));
  void'($value$plusargs("FAR_HOLD_COLUMNS=%d", hold_columns));
  void'($value$plusargs("FAR_LARGE_FIRST=%d", large_first));
  void'($value$plusargs("FAR_LARGE_STATIONS=%d", large_stations));
  reach_steps      = TB_FAR_STEPS;
  reach_boundaries = TB_FAR_BOUNDARIES;
  void'($value$plusargs("FAR_STEPS=%d", reach_steps));
  void'($value$plusargs("FAR_BOUNDARIES=%d", reach_boundaries));
  test_start();
  scoreboard.check_epochs = 1;
  test_write(TEST_ADDR_LANES, 16'd1);
  test_write(TEST_ADDR_BCR_VALUE, TB_FAR_BCR_VALUE);

  // A command acts two crossings after its send, which puts the large
  // crossing 6 crossings before a multiple of 1,024. The hold is placed from
  // the crossing at which the first three acted.
  last_large = model.next_internal + 2 * TB_FAR_EVERY + TB_WARM_UP + TB_PHASE_GAP + hold + TB_FAR_PERIOD;
  last_large = (last_large / 1024 + 1) * 1024 - 8;
  threes     = (last_large + 1 - model.next_internal - 16) / TB_FAR_EVERY;
  tb_far_first   = test_acted.size();
  tb_far_running = 1;
  tb_far_threes  = 0;
  fork
    tb_far_commands(last_large + 1 - threes * TB_FAR_EVERY);
    tb_far_watch(0);
  join_none
  first_three = -1;
  for (int waited_bx = 0; waited_bx < TB_FAR_EVERY && first_three < 0; waited_bx++) begin
    wait_bx(1);
    if (test_acted.size() > tb_far_first) first_three = test_acted_at[tb_far_first];
  end
  if (first_three < 0) begin
    test_fail("stimulus: the first ECR did not act in the decoder model");
    return;
  end
  last_large  = first_three + threes * TB_FAR_EVERY - 1;
  hold_first  = last_large - TB_FAR_PERIOD - hold;
  light_first = hold_first - TB_PHASE_GAP - TB_WARM_UP;
  last_global = tb_global(last_large);
  $display("%s: 1 lane, hold of %0d crossings from %0d (%.2f crossings of one lane each), large crossing %0d, threes of epoch steps from %0d",
           what, hold, tb_global(hold_first), tb_far_rate(hold_columns), last_global, tb_global(first_three));

  // Light traffic, hold and large crossing
  for (int k = 0; k < TB_WARM_UP; k++) begin
    for (int column = 0; column < light_columns; column++) begin
      if ((k + column) % TB_LIGHT_EVERY != 0) continue;
      tb_group(column, ((k + column) / TB_LIGHT_EVERY + column) % TEST_STATIONS, light_first + k, tb_few_pixels(), 1,
               TOT_MAX, key);
    end
  end
  for (int k = 0; k < hold; k++) begin
    for (int column = 0; column < hold_columns; column++) begin
      station = (k + 5 * column) % TB_FAR_PERIOD;
      if (station < TEST_STATIONS) tb_group(column, station, hold_first + k, MTX_PIXEL_BITS, 1, TB_FAR_TOT, key);
    end
  end
  for (int column = large_first; column < TEST_SP_COLUMNS; column++) begin
    for (station = 0; station < large_stations; station++) begin
      tb_group(column, station, last_large, MTX_PIXEL_BITS, 1, TB_FAR_TOT, key);
    end
  end

  // Lane's first key after the large crossing
  index_last = -1;
  scanned    = 0;
  waited     = 0;
  while (waited < TB_FAR_WAIT) begin
    for (; index_last < 0 && scanned < tb_far_key_time.size(); scanned++) begin
      if (!tb_far_key_idle[scanned] && tb_far_key_crossing[scanned] == last_global) index_last = scanned;
    end
    if (index_last >= 0 && tb_far_key_time.size() > index_last + 1) break;
    wait_bx(1);
    waited++;
  end
  wait_bx(TB_FAR_CATCH_UP);

  // Single groups
  single_first = model.next_internal + TB_PHASE_GAP;
  for (int i = 0; i < 12; i++) begin
    tb_group(i % TEST_SP_COLUMNS, (i / TEST_SP_COLUMNS) % TEST_STATIONS, single_first + i * (TB_FAR_EVERY / 3),
             tb_few_pixels(), 1, TB_HOLD_TOT, key);
  end
  wait_bx(single_first + 11 * (TB_FAR_EVERY / 3) + TB_SETTLE - model.next_internal);
  tb_far_stop(what);
  test_finish(what);
  test_balance(what, 0, 1);

  restarts = 0;
  foreach (rx[lane]) restarts += rx[lane].restarts;
  if (index_last < 0 || tb_far_key_time.size() <= index_last + 1) begin
    test_fail($sformatf("stimulus: the large crossing %0d, or a key after it, did not reach lane 0", last_global));
    return;
  end

  // Reach
  next_time  = tb_far_key_time[index_last + 1];
  count_last = model.info[last_global].epoch_count;
  boundaries = 0;
  foreach (model.history.boundaries[i]) begin
    if (model.history.boundaries[i] > last_global && model.history.boundaries[i] <= next_time) boundaries++;
  end
  steps     = 0;
  bridges   = 0;
  caught_up = 0;
  line      = "";
  for (int i = index_last + 1;
       i < tb_far_key_time.size() && tb_far_key_time[i] <= next_time + TB_FAR_CATCH_UP;
       i++) begin
    if (tb_far_key_crossing[i] == NO_CROSSING) continue;
    step = model.info[tb_far_key_crossing[i]].epoch_count - count_last;
    if (step > steps) steps = step;
    if (step < EPOCH_MOD && caught_up == 0) bridges++;
    else caught_up++;
    if (bridges + caught_up <= 8) line = {line, $sformatf(" %0d (+%0d)", tb_far_key_crossing[i], step)};
  end
  $display("%s: large crossing %0d left lane 0 at crossing %0d, %0d crossings past a sort window",
           what, last_global, scoreboard.received_at[last_global],
           scoreboard.received_at[last_global] - last_global - TEST_WINDOW);
  $display("%s: the lane's next key came at crossing %0d, %0d boundaries after the large crossing, with a history of %0d",
           what, next_time, boundaries, TB_FAR_HISTORY);
  $display("%s: lane keys from then, with their epoch steps after the large crossing:%s ...", what, line);
  $display("%s: the lane caught up %0d epoch steps; keys fewer than %0d steps ahead before that: %0d", what, steps,
           EPOCH_MOD, bridges);
  // The first boundary after the lane's key stays among the newest of the
  // history that the framer takes as safe until that many more follow it.
  // Past that the lane is behind the history, and the framer must mark one
  // restart, with nothing dropped. Short of it no restart may come.
  $display("%s: %0d restart marks", what, restarts);
  if (boundaries > TB_FAR_SAFE && restarts != 1)
    test_fail($sformatf("%s: %0d restart marks with the lane %0d boundaries behind, one expected", what, restarts,
                        boundaries));
  if (boundaries <= TB_FAR_SAFE && restarts != 0)
    test_fail($sformatf("%s: %0d restart marks with the lane only %0d boundaries behind", what, restarts,
                        boundaries));
  if (steps < reach_steps)
    test_fail($sformatf("stimulus: the lane caught up %0d epoch steps after the large crossing, %0d intended",
                        steps, reach_steps));
  if (boundaries < reach_boundaries)
    test_fail($sformatf("stimulus: %0d boundaries between the large crossing and the lane's next key, %0d intended",
                        boundaries, reach_boundaries));
endtask

// =============================================================================
// BCR or ECR in the last crossings before a bx reset
// =============================================================================

// Crossings of the new time base by which the sorter releases its crossings
localparam int TB_EDGE_RELEASED = TEST_WINDOW + 100;

// A BCR or an ECR acts at crossing R - 1 or R of the old time base, where R
// is sampled at the first edge that samples the bx reset low, after the
// stimulus of trigger_bx_reset_edge with MODE and BCR_VALUE at 0. The epoch
// steps once at the command and once at the reset, so every crossing and
// every released idle key of the new time base carries the old epoch plus
// two, and the old crossings R - 1 and R keep their labels wherever a lane
// names them. The new time base then balances exactly.
task automatic tb_bx_reset_command_edge(logic [3:0] command, string what);
  reset_edge_plan plan;
  int             keys_new;
  int             idle_new;
  int             crossings_new;

  plan = new();
  test_start();
  scoreboard.check_epochs = 1;
  reset_edge_tasks::run_to_reset(what, plan, command, reset_edge_tasks::rate_of(TRIG_DRAIN_LOAD), 0);
  if (plan.command_at == NO_CROSSING) return;
  reset_edge_tasks::split_lanes(plan);

  // The scoreboard checks the keys again once the sorter releases crossings
  // of the new time base, and the traffic runs a sort window past that
  wait_bx(plan.reset_at + TB_EDGE_RELEASED - model.next_crossing);
  for (int l = 0; l < N_LANES; l++) scoreboard.keys_taken[l] = rx[l].keys.size();
  scoreboard.check_epochs = 1;
  wait_bx(TEST_WINDOW + 100);
  stop_tracks();
  test_finish(what);
  void'(reset_edge_tasks::check_keys(what, plan, keys_new, idle_new, crossings_new));
  if (keys_new == 0 || idle_new == 0 || crossings_new == 0)
    test_fail($sformatf("stimulus: %0d lane keys (%0d idle) and %0d sorted crossings of the new time base reached the lanes",
                        keys_new, idle_new, crossings_new));
  test_balance(what, model.bx_reset_crossing, 1);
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

  static task automatic bx_reset_eoc_held(string what);
    tb_bx_reset_eoc_held(what);
  endtask

  static task automatic lane_epoch_stall(string what);
    tb_lane_epoch_stall(what);
  endtask

  static task automatic lane_epoch_start(string what);
    tb_lane_epoch_start(what);
  endtask

  static task automatic lane_epoch_far(string what);
    tb_lane_epoch_far(what);
  endtask

  static task automatic per_reset_labels(string what);
    tb_per_reset_labels(what);
  endtask

  static task automatic bx_then_per_reset(string what);
    tb_bx_then_per_reset(what);
  endtask

  static task automatic bx_reset_command_edge(logic [3:0] command, string what);
    tb_bx_reset_command_edge(command, what);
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
    "bx_reset_eoc_held":    timebase_tests::bx_reset_eoc_held("bx_reset_eoc_held");
    "lane_epoch_stall":     timebase_tests::lane_epoch_stall("lane_epoch_stall");
    "lane_epoch_start":     timebase_tests::lane_epoch_start("lane_epoch_start");
    "lane_epoch_far":       timebase_tests::lane_epoch_far("lane_epoch_far");
    "per_reset_labels":     timebase_tests::per_reset_labels("per_reset_labels");
    "bx_then_per_reset":    timebase_tests::bx_then_per_reset("bx_then_per_reset");
    "bx_reset_bcr_edge":    timebase_tests::bx_reset_command_edge(FC_BCR, "bx_reset_bcr_edge");
    "bx_reset_ecr_edge":    timebase_tests::bx_reset_command_edge(FC_ECR, "bx_reset_ecr_edge");
    default:                known = 0;
  endcase
endtask
