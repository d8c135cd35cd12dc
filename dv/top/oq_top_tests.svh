// =============================================================================
// oq_top_tests.svh : directed top-level tests
// =============================================================================

`include "oq_config.svh"

// =============================================================================
// Sizes and register map
// =============================================================================

localparam int TEST_COLS       = `OQ_N_COLS;
localparam int TEST_ROWS       = `OQ_N_ROWS;
localparam int TEST_SP_COLS    = `OQ_SP_COLS;
localparam int TEST_LANES      = `OQ_N_LANES;
localparam int TEST_WINDOW     = `OQ_SORT_WINDOW;
localparam int TEST_SP_COLUMNS = TEST_COLS / TEST_SP_COLS;
localparam int TEST_STATIONS   = TEST_ROWS / 4;
localparam int TEST_HITMAP_W   = 4 * TEST_SP_COLS;
localparam int TEST_LABEL_MOD  = 16384;

localparam logic [15:0] TEST_ADDR_CHIP_INFO       = 16'h0000;
localparam logic [15:0] TEST_ADDR_MODE            = 16'h0001;
localparam logic [15:0] TEST_ADDR_LANES           = 16'h0002;
localparam logic [15:0] TEST_ADDR_BCR_VALUE       = 16'h0003;
localparam logic [15:0] TEST_ADDR_AGE_LIMIT       = 16'h0004;
localparam logic [15:0] TEST_ADDR_LOCK_COUNT      = 16'h0005;
localparam logic [15:0] TEST_ADDR_UNLOCK_COUNT    = 16'h0006;
localparam logic [15:0] TEST_ADDR_TRIGGER_LATENCY = 16'h0007;
localparam logic [15:0] TEST_ADDR_TRIGGER_WINDOW  = 16'h0008;
localparam logic [15:0] TEST_ADDR_STATUS          = 16'h0010;
localparam logic [15:0] TEST_ADDR_CORRECTED_LO    = 16'h0020;
localparam logic [15:0] TEST_ADDR_CORRECTED_HI    = 16'h0021;
localparam logic [15:0] TEST_ADDR_DROPPED_LO      = 16'h0022;
localparam logic [15:0] TEST_ADDR_DROPPED_HI      = 16'h0023;

// Counters of the loss balance, low halves. TOTAL_HITS, TOTAL_LOST_HITS,
// TOTAL_OVERFLOW_PACKETS and TOTAL_OVERFLOW_HITS follow one another.
localparam logic [15:0] TEST_ADDR_COLUMN_COUNTERS   = 16'h2000;
localparam logic [15:0] TEST_ADDR_TOTAL_HITS        = 16'h3010;
localparam logic [15:0] TEST_ADDR_PER_LOST_PACKETS  = 16'h3102;
localparam logic [15:0] TEST_ADDR_TRUNCATED_PACKETS = 16'h310E;
localparam int          TEST_TOTAL_COUNTERS         = 4;
localparam int          TEST_PER_LOSS_COUNTERS      = 2;

// Bx cycles of one balance at 1 MHz: the totals, the periphery losses and
// the truncation losses in three transfers, with margin
localparam int TEST_BALANCE_CYCLES = 17000;

// Crossings from a COUNTER_CLEAR seen on the bus to the first hit that the
// cleared counters are sure to cover
localparam int TEST_CLEAR_MARGIN = 16;

// Crossings from a packet's crossing to its delivery, with margin: sort
// window, column service, lane training and receiver lock.
localparam int TEST_DRAIN = TEST_WINDOW + TEST_STATIONS + 200;

// Bx cycles allowed for o_fastcmd_locked to fall after the unlocking symbol.
// Only the rise is bounded by the interface, so this bound is a choice.
localparam int TEST_UNLOCK_SLACK = 8;


// =============================================================================
// Monitor state
// =============================================================================

typedef struct {
  int label;
  int epoch;
} test_time_t;

typedef struct {
  int row;
  int col;
  int generation;
  int crossing;
  int tot;
  bit must;
  int seen;
} test_hit_t;

// Chip-wide counts of the loss balance
typedef struct {
  longint hits;
  longint lost_hits;
  longint overflow_packets;
  longint overflow_hits;
  longint per_lost_packets;
  longint per_lost_hits;
  longint truncated_packets;
} test_totals_t;

oq_fastcmd_model test_decoder = new();

bit         test_exclusive;
bit         test_balanced;
int         test_errors;
int         test_generation;
int         test_crossing;
bit         test_bx_running;
int         test_label;
int         test_epoch;
bit         test_epoch_step_due;
bit         test_epoch_restart_due;
int         test_bcr_value;
int         test_acted[$];
int         test_acted_at[$];
int         test_locked_at = -1;
int         test_unlocked_at = -1;
bit         test_locked_seen;
test_time_t test_times[longint];
test_hit_t  test_hits[$];

// Lane crossings before these indexes are left to earlier checks. Labels
// repeat every 16,384 crossings, so a long test checks its hits in spans.
int         test_rx_first[int];

function automatic longint test_key(int generation, int crossing);
  return (longint'(generation) << 32) | longint'(crossing);
endfunction

// Internal time, decoder model, labels and epochs, kept apart from the
// harness model.
always @(posedge dut.i_bx_clk) begin
  int acted;
  if (bx_units_rst_n !== 1'b1) begin
    if (test_bx_running) begin
      test_generation++;
      test_epoch_step_due = 1;
    end
    test_bx_running = 0;
    test_crossing   = -1;
    test_bcr_value  = 0;
    test_decoder.reset();
  end else begin
    if (!test_bx_running) begin
      test_bx_running = 1;
      test_crossing   = 0;
      test_label      = 0;
      if (test_epoch_step_due) test_epoch = (test_epoch + 1) % 4;
      test_epoch_step_due = 0;
    end else begin
      test_crossing++;
      test_label = (test_label + 1) % TEST_LABEL_MOD;
    end
    if (test_epoch_restart_due) test_epoch = 0;
    test_epoch_restart_due = 0;
    acted = test_decoder.sample(dut.i_fastcmd);
    if (acted == int'(FC_BCR)) begin
      test_label = test_bcr_value;
      test_epoch = (test_epoch + 1) % 4;
    end
    if (acted == int'(FC_ECR)) test_epoch = (test_epoch + 1) % 4;
    if (acted != FC_NONE) begin
      test_acted.push_back(acted);
      test_acted_at.push_back(test_crossing);
    end
    test_times[test_key(test_generation, test_crossing)] = '{label: test_label, epoch: test_epoch};
  end
end

// Lock output seen half a cycle after each edge, named by that edge's crossing
always @(negedge dut.i_bx_clk) begin
  if (test_bx_running) begin
    if (dut.o_fastcmd_locked === 1'b1 && !test_locked_seen) test_locked_at = test_crossing;
    if (dut.o_fastcmd_locked !== 1'b1 && test_locked_seen) test_unlocked_at = test_crossing;
    test_locked_seen = (dut.o_fastcmd_locked === 1'b1);
  end else begin
    test_locked_seen = 0;
  end
end

// =============================================================================
// Helpers
// =============================================================================

function automatic void test_pixel_of(int column, int station, int p, output int row, output int col);
  row = station * 4 + p / TEST_SP_COLS;
  col = column * TEST_SP_COLS + p % TEST_SP_COLS;
endfunction

// Bodies of the shared tasks, compiled once as static methods
class directed_tasks;

  static function automatic void test_fail(string message);
    test_errors++;
    harness_fail($sformatf("directed: %s", message));
  endfunction

  static task automatic test_start(int khz = 1000);
    test_errors = 0;
    test_hits.delete();
    power_up();
    i2c.set_rate(khz);
  endtask

  // Hit a number of crossings ahead in the present time base
  static task automatic test_hit(int row, int col, int ahead, int tot, bit must = 1);
    test_hit_t hit;
    bit        reset_pending;

    // Called at the edge that samples a one-cycle reset, the monitor above may
    // not have run yet. The harness has already moved to the new time base, so
    // the hit is named in it too.
    reset_pending  = (bx_units_rst_n !== 1'b1) && test_bx_running;
    hit.row        = row;
    hit.col        = col;
    hit.generation = reset_pending ? test_generation + 1 : test_generation;
    hit.crossing   = (reset_pending ? -1 : test_crossing) + ahead;
    hit.tot        = tot;
    hit.must       = must;
    hit.seen       = 0;
    test_hits.push_back(hit);
    add_hit(row, col, hit.crossing, tot);
  endtask

  // MODE as last written, so that a write that clears bit 0 restarts the
  // merge of crossings as the receiver does
  static bit test_mode_on;

  static task automatic test_write(logic [15:0] address, logic [15:0] data);
    if (address == TEST_ADDR_MODE) begin
      if (test_mode_on && !data[0]) merge.mode_return(rx);
      test_mode_on = data[0];
    end
    i2c_write(address, data);
    if (!i2c_ok) test_fail($sformatf("write of %h to register %h not acknowledged", data, address));
    if (address == TEST_ADDR_BCR_VALUE) test_bcr_value = int'(data[13:0]);
    if (address == TEST_ADDR_LOCK_COUNT) test_decoder.lock_count = int'(data[7:0]);
    if (address == TEST_ADDR_UNLOCK_COUNT) test_decoder.unlock_count = int'(data[7:0]);
  endtask

  static task automatic test_read(logic [15:0] address, output logic [15:0] data);
    i2c_read(address, data);
    if (!i2c_ok) test_fail($sformatf("read of register %h not acknowledged", address));
  endtask

  static task automatic test_expect_reg(logic [15:0] address, logic [15:0] expected, string what);
    logic [15:0] data;
    test_read(address, data);
    if (data !== expected)
      test_fail($sformatf("%s: register %h reads %h, expected %h", what, address, data, expected));
  endtask

  // Both halves in one transfer, low half first
  static task automatic test_read_counter(logic [15:0] low_address, output longint value);
    logic [15:0] words[$];
    bit          ok;
    i2c.read_words(i2c.chip_address(chip_id), low_address, 2, words, ok);
    if (!ok || words.size() != 2) begin
      test_fail($sformatf("counter read at %h not acknowledged", low_address));
      value = -1;
    end else begin
      value = longint'({words[1], words[0]});
    end
  endtask

  static task automatic test_check_counters(string what);
    longint corrected;
    longint dropped;
    test_read_counter(TEST_ADDR_CORRECTED_LO, corrected);
    test_read_counter(TEST_ADDR_DROPPED_LO, dropped);
    if (corrected != test_decoder.corrected)
      test_fail($sformatf("%s: CORRECTED %0d, expected %0d", what, corrected, test_decoder.corrected));
    if (dropped < test_decoder.dropped_min || dropped > test_decoder.dropped_max)
      test_fail($sformatf("%s: DROPPED %0d, expected %0d to %0d", what, dropped,
                          test_decoder.dropped_min, test_decoder.dropped_max));
  endtask

  static task automatic test_wait_drained();
    wait_bx(fastcmd.cycles_to_drain() + 4);
  endtask

  // +BALANCE_FROM_COLUMNS sums the columns' counters in place of the
  // chip-wide totals, at about 7,000 bx cycles per column
  static function automatic bit test_totals_from_columns();
    return $test$plusargs("BALANCE_FROM_COLUMNS");
  endfunction

  // Totals of HITS, LOST_HITS, OVERFLOW_PACKETS and OVERFLOW_HITS, from the
  // chip-wide counters or summed over the columns, and the periphery and
  // truncation losses
  static task automatic test_read_totals(bit from_columns, output test_totals_t totals);
    logic [15:0] words[$];
    longint      values[TEST_TOTAL_COUNTERS];
    bit          ok;

    totals = '{default: 0};
    if (from_columns) begin
      for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
        i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_COLUMN_COUNTERS + 16'(16 * c),
                       2 * TEST_TOTAL_COUNTERS, words, ok);
        if (!ok || words.size() != 2 * TEST_TOTAL_COUNTERS) begin
          test_fail($sformatf("counters of column %0d not read", c));
          totals = '{default: -1};
          return;
        end
        foreach (values[k]) values[k] = longint'({words[2*k+1], words[2*k]});
        totals.hits             += values[0];
        totals.lost_hits        += values[1];
        totals.overflow_packets += values[2];
        totals.overflow_hits    += values[3];
      end
    end else begin
      i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_TOTAL_HITS, 2 * TEST_TOTAL_COUNTERS, words, ok);
      if (!ok || words.size() != 2 * TEST_TOTAL_COUNTERS) begin
        test_fail("chip-wide hit and loss totals not read");
        totals = '{default: -1};
        return;
      end
      foreach (values[k]) values[k] = longint'({words[2*k+1], words[2*k]});
      totals.hits             = values[0];
      totals.lost_hits        = values[1];
      totals.overflow_packets = values[2];
      totals.overflow_hits    = values[3];
    end

    i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_PER_LOST_PACKETS, 2 * TEST_PER_LOSS_COUNTERS, words, ok);
    if (!ok || words.size() != 2 * TEST_PER_LOSS_COUNTERS) begin
      test_fail("PER_LOST_PACKETS and PER_LOST_HITS not read");
      totals = '{default: -1};
      return;
    end
    totals.per_lost_packets = longint'({words[1], words[0]});
    totals.per_lost_hits    = longint'({words[3], words[2]});

    i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_TRUNCATED_PACKETS, 2, words, ok);
    if (!ok || words.size() != 2) begin
      test_fail("TRUNCATED_PACKETS not read");
      totals = '{default: -1};
      return;
    end
    totals.truncated_packets = longint'({words[1], words[0]});
  endtask

  // Whole-matrix balance of the hits of crossings from first on, once they
  // have drained: delivered hits plus counted losses against hits sent. An
  // exact balance needs no reset of either domain inside the range. A bound
  // allows the hits that a reset excuses to be missing without a count,
  // because the periphery drops what it holds uncounted.
  static task automatic test_balance(string what, int first, bit exact, bit check_columns = 0);
    test_totals_t totals;
    test_totals_t columns;
    longint       sent;
    longint       delivered;
    longint       excused;
    longint       unexcused;
    longint       reset_excused;
    longint       counted;
    longint       missing;
    longint       gap_total;
    string        kind;
    string        source;
    longint       start_queue_hits;

    test_balanced    = 1;
    start_queue_hits = (first > 0) ? longint'(TEST_SP_COLUMNS) * 4 * (4 * TEST_SP_COLS) : 0;
    scoreboard.hit_balance(first, model.next_crossing, sent, delivered, excused, unexcused, reset_excused);
    test_read_totals(test_totals_from_columns(), totals);
    counted   = totals.lost_hits + totals.overflow_hits + totals.per_lost_hits;
    missing   = sent - delivered;
    gap_total = 0;
    foreach (scoreboard.gap_hits[c]) gap_total += scoreboard.gap_hits[c];

    kind   = exact ? "exact" : "bound";
    source = test_totals_from_columns() ? "sums of the column counters" : "chip-wide totals";
    $display("%s: loss balance of the whole matrix from crossing %0d (%s, %s)", what, first, kind, source);
    $display("  hits sent                        %9d", sent);
    $display("  delivered                        %9d", delivered);
    $display("  TOTAL_LOST_HITS                  %9d", totals.lost_hits);
    $display("  TOTAL_OVERFLOW_HITS              %9d  in %0d packets, gap crossings report %0d",
             totals.overflow_hits, totals.overflow_packets, gap_total);
    $display("  PER_LOST_HITS                    %9d  in %0d packets", totals.per_lost_hits,
             totals.per_lost_packets);
    $display("  TRUNCATED_PACKETS                %9d  packets", totals.truncated_packets);
    $display("  delivered + counted losses       %9d  of %0d sent, difference %0d", delivered + counted, sent,
             delivered + counted - sent);
    $display("  missing                          %9d  (%0d excused by a busy rule or a reset, %0d of them by a reset, %0d not)",
             missing, excused, reset_excused, unexcused);
    $display("  TOTAL_HITS                       %9d  delivered + PER_LOST_HITS %0d", totals.hits,
             delivered + totals.per_lost_hits);

    // The trigger matcher truncates nothing in triggerless mode
    if (totals.truncated_packets != 0)
      test_fail($sformatf("%s: TRUNCATED_PACKETS %0d in triggerless mode", what, totals.truncated_packets));

    if (exact) begin
      if (delivered + counted != sent)
        test_fail($sformatf("%s: %0d hits missing, %0d counted as lost", what, missing, counted));
      // After a bx reset TOTAL_HITS also counts the packets that waited in
      // the start queue of their end of column, at most four a column, whose
      // hits belong to crossings before the reset
      if (totals.hits < delivered + totals.per_lost_hits ||
          totals.hits > delivered + totals.per_lost_hits + start_queue_hits)
        test_fail($sformatf("%s: TOTAL_HITS %0d, %0d hits delivered and %0d lost in the periphery", what, totals.hits,
                            delivered, totals.per_lost_hits));
    end else begin
      if (counted > missing)
        test_fail($sformatf("%s: %0d hits counted as lost, %0d missing", what, counted, missing));
      if (missing - counted > reset_excused)
        test_fail($sformatf("%s: %0d missing hits not counted, %0d excused by a reset", what,
                            missing - counted, reset_excused));
    end

    if (check_columns) begin
      test_read_totals(1, columns);
      if (columns.hits != totals.hits || columns.lost_hits != totals.lost_hits ||
          columns.overflow_packets != totals.overflow_packets || columns.overflow_hits != totals.overflow_hits)
        test_fail($sformatf("%s: totals %0d %0d %0d %0d, sums of the columns %0d %0d %0d %0d", what, totals.hits,
                            totals.lost_hits, totals.overflow_packets, totals.overflow_hits, columns.hits,
                            columns.lost_hits, columns.overflow_packets, columns.overflow_hits));
      else
        $display("  totals equal the sums of the %0d columns' counters", TEST_SP_COLUMNS);
    end
  endtask

  // Balance at the end of every test that excused a missing hit and did
  // not call test_balance. It is exact when the counters have counted every
  // hit of the run and nothing else, that is with no reset of either domain
  // and no clear after the first hit. Otherwise it starts at the last bx
  // reset or clear and is a bound: the missing hits that no reset excuses,
  // whether a busy rule excused them or not, must not exceed the counted
  // losses.
  static task automatic test_close_balance(string what);
    test_totals_t totals;
    longint       sent;
    longint       delivered;
    longint       excused;
    longint       unexcused;
    longint       reset_excused;
    longint       counted;
    longint       missing;
    int           first;
    bit           exact;

    if (test_balanced) return;
    scoreboard.hit_balance(0, model.next_crossing, sent, delivered, excused, unexcused, reset_excused);
    if (excused == 0) begin
      $display("%s: no missing hit excused, no closing balance", what);
      return;
    end

    first = 0;
    if (model.bx_reset_crossing != NO_CROSSING) first = model.bx_reset_crossing;
    if (model.bx_clear_crossing != NO_CROSSING && model.bx_clear_crossing + TEST_CLEAR_MARGIN > first)
      first = model.bx_clear_crossing + TEST_CLEAR_MARGIN;
    if (model.periphery_clear_crossing != NO_CROSSING && model.periphery_clear_crossing + TEST_CLEAR_MARGIN > first)
      first = model.periphery_clear_crossing + TEST_CLEAR_MARGIN;
    exact = (model.bx_reset_crossing == NO_CROSSING && model.periphery_reset_crossing == NO_CROSSING);
    foreach (model.hits[i]) begin
      if (!model.hits[i].withdrawn && model.hits[i].crossing < first) exact = 0;
    end

    // The test's own budget ends with its checks
    i2c.set_rate(1000);
    if (watchdog_bx < bx_cycles + TEST_BALANCE_CYCLES) watchdog_bx = bx_cycles + TEST_BALANCE_CYCLES;
    $display("%s: closing balance, %0d missing hits excused in the run", what, excused);
    if (exact) begin
      test_balance(what, 0, 1);
      return;
    end

    scoreboard.hit_balance(first, model.next_crossing, sent, delivered, excused, unexcused, reset_excused);
    test_read_totals(0, totals);
    counted = totals.lost_hits + totals.overflow_hits + totals.per_lost_hits;
    missing = sent - delivered;
    $display("%s: loss balance of the whole matrix from crossing %0d (bound, chip-wide totals)", what, first);
    $display("  hits sent                        %9d", sent);
    $display("  delivered                        %9d", delivered);
    $display("  TOTAL_LOST_HITS                  %9d", totals.lost_hits);
    $display("  TOTAL_OVERFLOW_HITS              %9d  in %0d packets", totals.overflow_hits,
             totals.overflow_packets);
    $display("  PER_LOST_HITS                    %9d  in %0d packets", totals.per_lost_hits,
             totals.per_lost_packets);
    $display("  missing                          %9d  (%0d excused by a busy rule alone, %0d by a reset, %0d not excused)",
             missing, excused - reset_excused, reset_excused, unexcused);
    $display("  missing without a reset excuse   %9d  against %0d counted, difference %0d", missing - reset_excused,
             counted, counted - (missing - reset_excused));
    if (totals.truncated_packets != 0)
      test_fail($sformatf("%s: TRUNCATED_PACKETS %0d in triggerless mode", what, totals.truncated_packets));
    if (missing - reset_excused > counted)
      test_fail($sformatf("%s: %0d missing hits without a reset excuse, %0d counted as lost", what,
                          missing - reset_excused, counted));
  endtask

  // The output must rise no earlier than the edge of the last SYNC, and at
  // most three bx cycles after it.
  static task automatic test_check_lock_time(string what);
    if (test_decoder.lock_late < 0) begin
      test_fail($sformatf("%s: decoder model did not lock", what));
    end else if (test_locked_at < test_decoder.lock_early ||
                 test_locked_at > test_decoder.lock_late + 3) begin
      test_fail($sformatf("%s: o_fastcmd_locked rose at crossing %0d, expected %0d to %0d", what,
                          test_locked_at, test_decoder.lock_early, test_decoder.lock_late + 3));
    end else if (test_decoder.lock_waited && test_locked_at != FC_PATH_OPEN) begin
      test_fail($sformatf("%s: o_fastcmd_locked rose at crossing %0d, expected %0d where the crossing path opens",
                          what, test_locked_at, FC_PATH_OPEN));
    end
  endtask

  static task automatic test_lock(int offset, int syncs = 8);
    test_decoder.clear_lock_marks();
    test_locked_at = -1;
    fastcmd.set_offset(offset);
    fastcmd.send_sync(syncs);
    fastcmd.send_idle(4);
    test_wait_drained();
    test_check_lock_time($sformatf("lock at offset %0d", offset));
  endtask

  // Symbol acting about ahead crossings from now; returns the crossing at
  // which the decoder model saw it act, or -1.
  static task automatic test_command(logic [3:0] value, int ahead, output int crossing,
                                     input logic [7:0] flip = 8'h00);
    int first;
    int pad;
    pad = ahead - fastcmd.cycles_to_drain() - 2;
    fastcmd.send_idle(pad > 0 ? pad : 0);
    first = test_acted.size();
    fastcmd.send(value, flip);
    fastcmd.send_idle(2);
    test_wait_drained();
    crossing = -1;
    for (int i = first; i < test_acted.size(); i++) begin
      if (test_acted[i] == int'(value)) crossing = test_acted_at[i];
    end
  endtask

  // Every directed hit must arrive once with the label and epoch of its
  // crossing. Random traffic can also hit a directed pixel, so only exclusive
  // tests treat an unmatched delivery of a directed pixel as wrong. Where a
  // test lets full ends of column drop hits, a missing hit passes if the gap
  // crossings of its column and time base account for it.
  static function automatic void test_check_hits(string what, bit gaps_allowed = 0);
    int         row;
    int         col;
    int         tot_index;
    bit         matched;
    longint     key;
    test_time_t time_of;
    oq_rx_crossing crossing;
    foreach (rx[lane]) begin
      foreach (rx[lane].done[i]) begin
        crossing = rx[lane].done[i];
        if (crossing.gap) continue;
        if (test_rx_first.exists(lane) && i < test_rx_first[lane]) continue;
        foreach (crossing.packets[j]) begin
          tot_index = 0;
          for (int p = 0; p < TEST_HITMAP_W; p++) begin
            if (!crossing.packets[j].hitmap[p]) continue;
            test_pixel_of(crossing.packets[j].column, crossing.packets[j].station, p, row, col);
            matched = 0;
            foreach (test_hits[h]) begin
              if (test_hits[h].row != row || test_hits[h].col != col) continue;
              key = test_key(test_hits[h].generation, test_hits[h].crossing);
              if (!test_times.exists(key)) continue;
              time_of = test_times[key];
              if (time_of.label != crossing.label || time_of.epoch != crossing.epoch) continue;
              matched = 1;
              test_hits[h].seen++;
              if (test_hits[h].seen > 1)
                test_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d delivered again on lane %0d",
                                    what, row, col, test_hits[h].crossing, lane));
              if (tot_index < crossing.packets[j].tot.size() &&
                  crossing.packets[j].tot[tot_index] != test_hits[h].tot)
                test_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d has ToT %0d, expected %0d",
                                    what, row, col, test_hits[h].crossing,
                                    crossing.packets[j].tot[tot_index], test_hits[h].tot));
              break;
            end
            if (!matched && test_exclusive)
              test_fail($sformatf("%s: pixel (%0d,%0d) on lane %0d with epoch %0d label %0d matches no hit",
                                  what, row, col, lane, crossing.epoch, crossing.label));
            tot_index++;
          end
        end
      end
    end
    if (gaps_allowed) begin
      test_check_gaps(what);
      return;
    end
    foreach (test_hits[h]) begin
      if (!test_hits[h].must || test_hits[h].seen != 0) continue;
      key = test_key(test_hits[h].generation, test_hits[h].crossing);
      time_of = test_times.exists(key) ? test_times[key] : '{label: -1, epoch: -1};
      test_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d (epoch %0d label %0d) not delivered",
                          what, test_hits[h].row, test_hits[h].col, test_hits[h].crossing,
                          time_of.epoch, time_of.label));
    end
  endfunction

  // Time base and crossing named by a label and epoch seen on a lane, newest
  // first; false if none
  static function automatic bit test_crossing_of(int epoch, int label, output int generation,
                                                 output int crossing);
    bit found;
    found = 0;
    foreach (test_times[key]) begin
      if (test_times[key].label != label || test_times[key].epoch != epoch) continue;
      generation = int'(key >> 32);
      crossing   = int'(key & 64'hFFFF_FFFF);
      found      = 1;
    end
    return found;
  endfunction

  // Gap accounting per column and time base: the gaps report at least the
  // missing hits and packets that had to arrive, at most every missing one,
  // and no missing hit is older than the first loss a gap names.
  static function automatic void test_check_gaps(string what);
    longint gap_hits[longint];
    longint gap_packets[longint];
    int     gap_first[longint];
    longint must_hits[longint];
    longint all_hits[longint];
    int     must_groups[longint];
    int     all_groups[longint];
    int     must_first[longint];
    bit     group_seen[string];
    bit     group_must[string];
    longint slot;
    string  group;
    int     generation;
    int     crossing;
    oq_rx_crossing rx_crossing;

    foreach (rx[lane]) begin
      foreach (rx[lane].done[i]) begin
        rx_crossing = rx[lane].done[i];
        if (!rx_crossing.gap) continue;
        if (!test_crossing_of(rx_crossing.epoch, rx_crossing.label, generation, crossing)) begin
          test_fail($sformatf("%s: gap crossing epoch %0d label %0d on lane %0d names no crossing", what,
                              rx_crossing.epoch, rx_crossing.label, lane));
          continue;
        end
        slot = test_key(generation, rx_crossing.gap_column);
        if (!gap_hits.exists(slot)) begin
          gap_hits[slot]    = 0;
          gap_packets[slot] = 0;
          gap_first[slot]   = crossing;
        end
        gap_hits[slot]    += rx_crossing.gap_hits;
        gap_packets[slot] += rx_crossing.gap_packets;
        if (crossing < gap_first[slot]) gap_first[slot] = crossing;
      end
    end

    foreach (test_hits[h]) begin
      if (test_hits[h].seen != 0) continue;
      slot  = test_key(test_hits[h].generation, test_hits[h].col / TEST_SP_COLS);
      group = $sformatf("%0d/%0d/%0d/%0d", test_hits[h].generation, test_hits[h].col / TEST_SP_COLS,
                        test_hits[h].row / 4, test_hits[h].crossing);
      if (!all_hits.exists(slot)) begin
        all_hits[slot]    = 0;
        must_hits[slot]   = 0;
        all_groups[slot]  = 0;
        must_groups[slot] = 0;
        must_first[slot]  = -1;
      end
      all_hits[slot]++;
      if (!group_seen.exists(group)) all_groups[slot]++;
      group_seen[group] = 1;
      if (!test_hits[h].must) continue;
      must_hits[slot]++;
      if (!group_must.exists(group)) must_groups[slot]++;
      group_must[group] = 1;
      if (must_first[slot] < 0 || test_hits[h].crossing < must_first[slot])
        must_first[slot] = test_hits[h].crossing;
    end

    foreach (gap_hits[slot]) begin
      if (!all_hits.exists(slot) || gap_hits[slot] > all_hits[slot] || gap_packets[slot] > all_groups[slot])
        test_fail($sformatf("%s: time base %0d column %0d: gaps report %0d hits in %0d packets, %0d hits in %0d packets missing",
                            what, int'(slot >> 32), int'(slot & 64'hFFFF_FFFF), gap_hits[slot], gap_packets[slot],
                            all_hits.exists(slot) ? all_hits[slot] : 0, all_hits.exists(slot) ? all_groups[slot] : 0));
    end
    foreach (must_hits[slot]) begin
      if (must_hits[slot] == 0) continue;
      if (!gap_hits.exists(slot)) begin
        test_fail($sformatf("%s: time base %0d column %0d: %0d hits of %0d packets missing, first at crossing %0d, and no gap",
                            what, int'(slot >> 32), int'(slot & 64'hFFFF_FFFF), must_hits[slot],
                            must_groups[slot], must_first[slot]));
      end else if (must_hits[slot] > gap_hits[slot] || must_groups[slot] > gap_packets[slot] ||
                   must_first[slot] < gap_first[slot]) begin
        test_fail($sformatf("%s: time base %0d column %0d: %0d hits of %0d packets missing from crossing %0d, gaps report %0d hits of %0d packets from crossing %0d",
                            what, int'(slot >> 32), int'(slot & 64'hFFFF_FFFF), must_hits[slot],
                            must_groups[slot], must_first[slot], gap_hits[slot], gap_packets[slot],
                            gap_first[slot]));
      end
    end
    foreach (gap_hits[slot]) begin
      $display("%s: time base %0d column %0d: gaps report %0d hits in %0d packets from crossing %0d",
               what, int'(slot >> 32), int'(slot & 64'hFFFF_FFFF), gap_hits[slot], gap_packets[slot],
               gap_first[slot]);
    end
  endfunction

  static function automatic int test_lanes_used();
    int used;
    used = 0;
    foreach (rx[lane]) if (rx[lane].done.size() != 0) used++;
    return used;
  endfunction

  // The harness runs the scoreboard check and gives the verdict afterwards.
  static task automatic test_finish(string what, bit gaps_allowed = 0);
    drain();
    test_check_hits(what, gaps_allowed);
    $display("directed %s: %0d directed hits, %0d own check errors", what, test_hits.size(), test_errors);
  endtask

  // A burst of exclusive hits on half the super-pixel columns per crossing,
  // four pixels each, so that crossings are large enough to spread over lanes.
  static task automatic test_burst(int first_ahead, int crossings, bit must = 1);
    int station;
    int row;
    for (int i = 0; i < crossings; i++) begin
      station = (i / 2) % TEST_STATIONS;
      row     = 4 * station + (i / (2 * TEST_STATIONS)) % 4;
      for (int column = i % 2; column < TEST_SP_COLUMNS; column += 2) begin
        for (int k = 0; k < TEST_SP_COLS; k++) begin
          test_hit(row, column * TEST_SP_COLS + k, first_ahead + i, 1 + (i + k) % 3, must);
        end
      end
    end
  endtask
endclass

function automatic void test_fail(string message);
  directed_tasks::test_fail(message);
endfunction

task automatic test_start(int khz = 1000);
  directed_tasks::test_start(khz);
endtask

task automatic test_hit(int row, int col, int ahead, int tot, bit must = 1);
  directed_tasks::test_hit(row, col, ahead, tot, must);
endtask

task automatic test_write(logic [15:0] address, logic [15:0] data);
  directed_tasks::test_write(address, data);
endtask

task automatic test_read(logic [15:0] address, output logic [15:0] data);
  directed_tasks::test_read(address, data);
endtask

task automatic test_expect_reg(logic [15:0] address, logic [15:0] expected, string what);
  directed_tasks::test_expect_reg(address, expected, what);
endtask

task automatic test_read_counter(logic [15:0] low_address, output longint value);
  directed_tasks::test_read_counter(low_address, value);
endtask

task automatic test_check_counters(string what);
  directed_tasks::test_check_counters(what);
endtask

task automatic test_wait_drained();
  directed_tasks::test_wait_drained();
endtask

task automatic test_read_totals(bit from_columns, output test_totals_t totals);
  directed_tasks::test_read_totals(from_columns, totals);
endtask

task automatic test_balance(string what, int first, bit exact, bit check_columns = 0);
  directed_tasks::test_balance(what, first, exact, check_columns);
endtask

task automatic test_close_balance(string what);
  directed_tasks::test_close_balance(what);
endtask

task automatic test_check_lock_time(string what);
  directed_tasks::test_check_lock_time(what);
endtask

task automatic test_lock(int offset, int syncs = 8);
  directed_tasks::test_lock(offset, syncs);
endtask

task automatic test_command(logic [3:0] value, int ahead, output int crossing,
                            input logic [7:0] flip = 8'h00);
  directed_tasks::test_command(value, ahead, crossing, flip);
endtask

function automatic void test_check_hits(string what, bit gaps_allowed = 0);
  directed_tasks::test_check_hits(what, gaps_allowed);
endfunction

function automatic bit test_crossing_of(int epoch, int label, output int generation,
                                        output int crossing);
  return directed_tasks::test_crossing_of(epoch, label, generation, crossing);
endfunction

function automatic void test_check_gaps(string what);
  directed_tasks::test_check_gaps(what);
endfunction

function automatic int test_lanes_used();
  return directed_tasks::test_lanes_used();
endfunction

task automatic test_finish(string what, bit gaps_allowed = 0);
  directed_tasks::test_finish(what, gaps_allowed);
endtask

task automatic test_burst(int first_ahead, int crossings, bit must = 1);
  directed_tasks::test_burst(first_ahead, crossings, must);
endtask

// =============================================================================
// Fast-command alignment and lock
// =============================================================================

// Every offset: isolated TRIGGER, BCR, ECR and CAL between IDLEs, clean and
// with one flipped bit, then a BCR with two flipped bits.
task automatic test_fastcmd_align();
  int         crossing;
  logic [3:0] commands[4];
  commands = '{FC_TRIGGER, FC_BCR, FC_ECR, FC_CAL};
  test_start();
  test_exclusive = 1;

  for (int offset = 0; offset < 8; offset++) begin
    bx_reset(4);
    wait_bx(8);
    test_write(TEST_ADDR_BCR_VALUE, 16'(1000 + 100 * offset));
    test_lock(offset);

    // Clean commands with hits on both sides
    foreach (commands[c]) begin
      test_hit(4 * offset, c, 10, 3);
      test_hit(4 * offset + 1, c, 12, 3);
      test_hit(4 * offset + 2, c, 14, 3);
      test_command(commands[c], 12, crossing);
      if (crossing < 0)
        test_fail($sformatf("offset %0d: %s did not act in the model", offset, fc_name(int'(commands[c]))));
    end

    // One flipped bit, at a different position each time
    foreach (commands[c]) begin
      test_hit(4 * offset + 3, c + 4, 10, 2);
      test_hit(4 * offset + 3, c + 8, 14, 2);
      test_command(commands[c], 12, crossing, 8'h01 << ((offset + c) % 8));
      if (crossing < 0)
        test_fail($sformatf("offset %0d: corrected %s did not act in the model", offset,
                            fc_name(int'(commands[c]))));
    end

    // Two flipped bits: dropped without action, lock kept
    test_hit(4 * offset + 3, 12, 5, 2);
    test_hit(4 * offset + 3, 13, 8, 2);
    test_command(FC_BCR, 6, crossing, 8'h03 << (offset % 7));
    if (crossing >= 0) test_fail($sformatf("offset %0d: model acted on an uncorrectable BCR", offset));
    if (dut.o_fastcmd_locked !== 1'b1) test_fail($sformatf("offset %0d: lock lost after one bad symbol", offset));
    if (test_decoder.corrected != 4 || test_decoder.dropped_max != 1)
      test_fail($sformatf("offset %0d: model counted %0d corrected and %0d dropped", offset,
                          test_decoder.corrected, test_decoder.dropped_max));
    test_check_counters($sformatf("offset %0d", offset));
    wait_bx(TEST_DRAIN);
  end
  test_finish("fastcmd_align");
  test_balance("fastcmd_align", model.bx_reset_crossing, 1);
endtask

// Unlock after UNLOCK_COUNT uncorrectable symbols in a row, commands while
// unlocked, relock at another offset with other counts.
task automatic test_fastcmd_lock();
  int          crossing;
  logic [15:0] status;
  logic [3:0]  commands[4];
  longint      dropped_mark;
  commands = '{FC_TRIGGER, FC_BCR, FC_ECR, FC_CAL};
  test_start();
  test_exclusive = 1;
  test_write(TEST_ADDR_BCR_VALUE, 16'h0200);
  test_write(TEST_ADDR_UNLOCK_COUNT, 16'd3);

  // Runs of two broken by a good symbol keep the lock
  repeat (3) begin
    fastcmd.send(FC_IDLE, 8'h03);
    fastcmd.send(FC_TRIGGER, 8'h81);
    fastcmd.send(FC_IDLE, 8'h04);
  end
  test_wait_drained();
  if (test_unlocked_at >= 0 || dut.o_fastcmd_locked !== 1'b1)
    test_fail("lock lost on runs shorter than UNLOCK_COUNT");
  test_check_counters("short bad runs");

  // Three in a row unlock
  fastcmd.send_idle(2);
  repeat (3) fastcmd.send(FC_CAL, 8'h30);
  fastcmd.send_idle(8);
  test_wait_drained();
  if (test_decoder.locked || test_decoder.unlock_crossing < 0) test_fail("decoder model did not unlock");
  else if (test_unlocked_at < test_decoder.unlock_crossing ||
           test_unlocked_at > test_decoder.unlock_crossing + TEST_UNLOCK_SLACK)
    test_fail($sformatf("o_fastcmd_locked fell at crossing %0d, expected %0d to %0d", test_unlocked_at,
                        test_decoder.unlock_crossing, test_decoder.unlock_crossing + TEST_UNLOCK_SLACK));
  test_read(TEST_ADDR_STATUS, status);
  if (status[0] !== 1'b0) test_fail($sformatf("STATUS %h shows lock while unlocked", status));

  // Commands while unlocked are dropped and counted, a BCR changes no label
  dropped_mark = test_decoder.dropped_min;
  test_hit(5, 5, 8, 2);
  test_hit(6, 5, 12, 2);
  foreach (commands[c]) begin
    fastcmd.send(commands[c]);
    fastcmd.send_idle(1);
  end
  fastcmd.send(FC_BCR, 8'h40);
  fastcmd.send_idle(4);
  test_wait_drained();
  test_check_counters("commands while unlocked");
  if (test_decoder.dropped_min - dropped_mark != 5)
    test_fail($sformatf("model counted %0d of five commands while unlocked", test_decoder.dropped_min - dropped_mark));

  // Short train at another offset does not lock with LOCK_COUNT 6
  test_write(TEST_ADDR_LOCK_COUNT, 16'd6);
  test_decoder.clear_lock_marks();
  test_locked_at = -1;
  fastcmd.set_offset(5);
  fastcmd.send_sync(5);
  fastcmd.send_idle(6);
  test_wait_drained();
  if (test_locked_at >= 0 || test_decoder.locked) test_fail("locked on five SYNCs with LOCK_COUNT 6");
  test_lock(5, 6);

  // Commands act again at the new offset
  test_hit(9, 9, 8, 2);
  test_hit(10, 9, 12, 2);
  test_command(FC_BCR, 10, crossing);
  if (crossing < 0) test_fail("BCR did not act in the model after the relock");
  test_read(TEST_ADDR_STATUS, status);
  if (status[0] !== 1'b1) test_fail($sformatf("STATUS %h shows no lock while locked", status));

  // Counts of zero act as one
  test_write(TEST_ADDR_UNLOCK_COUNT, 16'd0);
  test_write(TEST_ADDR_LOCK_COUNT, 16'd0);
  test_unlocked_at = -1;
  fastcmd.send(FC_ECR, 8'h0C);
  fastcmd.send_idle(6);
  test_wait_drained();
  if (test_decoder.locked) test_fail("decoder model kept the lock with UNLOCK_COUNT 0");
  if (test_unlocked_at < 0) test_fail("one uncorrectable symbol did not unlock with UNLOCK_COUNT 0");
  test_lock(2, 2);
  test_check_counters("after relock");
  test_finish("fastcmd_lock");
  test_balance("fastcmd_lock", model.bx_reset_crossing, 1);
endtask

// DROPPED runs past 16 bits while it is read: the high half must be the
// one latched by the low half read.
task automatic test_counter_atomic();
  logic [15:0] low;
  logic [15:0] high;
  longint      start_count;
  longint      end_count;
  longint      value;
  longint      boundary;
  test_start();

  // Unlocked: a TRIGGER in every symbol counts once per crossing
  test_write(TEST_ADDR_UNLOCK_COUNT, 16'd1);
  fastcmd.send(FC_IDLE, 8'h03);
  test_wait_drained();
  if (test_decoder.locked) test_fail("decoder model still locked");
  for (int round = 0; round < 2; round++) begin
    boundary = 65536 * (round + 1);
    while (test_decoder.dropped_max < boundary - 2500) begin
      while (fastcmd.cycles_to_drain() < 64) fastcmd.send(FC_TRIGGER);
      wait_bx(32);
    end
    while (fastcmd.cycles_to_drain() < 6000) fastcmd.send(FC_TRIGGER);
    start_count = test_decoder.dropped_min;
    test_read(TEST_ADDR_DROPPED_LO, low);
    end_count = test_decoder.dropped_max;
    test_read(TEST_ADDR_DROPPED_HI, high);
    value = longint'({high, low});
    if (value < start_count || value > end_count)
      test_fail($sformatf("DROPPED read %h while the count ran from %h to %h", value, start_count, end_count));
    if (end_count >= boundary || test_decoder.dropped_min <= boundary)
      test_fail($sformatf("count %h after the low half and %h after the high half do not straddle %h",
                          end_count, test_decoder.dropped_min, boundary));
  end
  fastcmd.send_idle(4);
  test_finish("counter_atomic");
endtask

// =============================================================================
// Registers
// =============================================================================

task automatic test_registers(int khz);
  logic [15:0] words[$];
  logic [15:0] data;
  logic [15:0] expected[10];
  logic [15:0] masks[10];
  logic [15:0] patterns[3];
  logic [7:0]  bytes[$];
  bit          ok;
  int          acked;
  logic [6:0]  own;
  logic [15:0] unmapped[6];
  logic [6:0]  others[3];
  unmapped = '{16'h000A, 16'h000F, 16'h0011, 16'h0024, 16'h4000, 16'hFFFF};
  others   = '{7'h01, 7'h08, 7'h40};
  test_start(khz);
  own = i2c.chip_address(chip_id);

  // Reset values through one auto-incrementing read
  expected = '{{8'h01, 4'h0, chip_id}, 16'd0, 16'(TEST_LANES), 16'd0, 16'd128, 16'd4, 16'd4, 16'd400, 16'd3,
               16'(fine_time_on)};
  masks    = '{16'h0000, 16'h0001, 16'h0007, 16'h3FFF, 16'h03FF, 16'h00FF, 16'h00FF, 16'h01FF, 16'h000F,
               16'h0001};
  i2c.read_words(own, TEST_ADDR_CHIP_INFO, 10, words, ok);
  if (!ok || words.size() != 10) test_fail("ten-word read not acknowledged");
  foreach (words[i])
    if (words[i] !== expected[i])
      test_fail($sformatf("register %h resets to %h, expected %h", i, words[i], expected[i]));
  test_expect_reg(TEST_ADDR_STATUS, 16'h0003, "status after power-up");
  i2c.read_words(own, TEST_ADDR_CORRECTED_LO, 4, words, ok);
  if (!ok || words.size() != 4 || words[0] !== 16'(test_decoder.corrected) || words[1] !== 16'h0000 ||
      words[2] !== 16'(test_decoder.dropped_min) || words[3] !== 16'h0000)
    test_fail($sformatf("counters after power-up read %p, expected %0d and %0d", words,
                        test_decoder.corrected, test_decoder.dropped_min));

  // Write and read back, then restore. The slower rates take two registers
  // with one pattern to keep the run short.
  patterns = '{16'hFFFF, 16'h0000, 16'hA5A5};
  for (int address = 1; address <= 9; address++) begin
    if (khz != 1000 && address != int'(TEST_ADDR_BCR_VALUE) && address != int'(TEST_ADDR_AGE_LIMIT)) continue;
    foreach (patterns[p]) begin
      if (khz != 1000 && p != 2) continue;
      test_write(16'(address), patterns[p]);
      test_read(16'(address), data);
      // LANES may read back as written or as the count in use
      if (address == int'(TEST_ADDR_LANES)) begin
        if (data !== (patterns[p] & masks[address]) &&
            data !== 16'((patterns[p][2:0] == 0) ? 1 : (patterns[p][2:0] > TEST_LANES) ? TEST_LANES : patterns[p][2:0]))
          test_fail($sformatf("LANES reads %h after writing %h", data, patterns[p]));
      end else if (data !== (patterns[p] & masks[address])) begin
        test_fail($sformatf("register %h reads %h after writing %h", address, data, patterns[p]));
      end
    end
    test_write(16'(address), expected[address]);
  end

  // Auto-increment on write, and a read that continues from the address
  words = '{16'h1234, 16'h0055, 16'h0007};
  i2c.write_words(own, TEST_ADDR_BCR_VALUE, words, ok);
  if (!ok) test_fail("three-word write not acknowledged");
  test_expect_reg(TEST_ADDR_BCR_VALUE, 16'h1234, "first of three written words");
  i2c.read_words_current(own, 2, words, ok);
  if (!ok || words.size() != 2 || words[0] !== 16'h0055 || words[1] !== 16'h0007)
    test_fail($sformatf("read from the current address gave %p, expected 0055 0007", words));
  test_write(TEST_ADDR_BCR_VALUE, 16'h0000);
  test_write(TEST_ADDR_AGE_LIMIT, 16'd128);
  test_write(TEST_ADDR_LOCK_COUNT, 16'd4);

  // Read-only and unmapped addresses
  test_write(TEST_ADDR_CHIP_INFO, 16'hFFFF);
  test_write(16'h000A, 16'hFFFF);
  test_expect_reg(TEST_ADDR_CHIP_INFO, expected[0], "read-only after a write");
  if (khz == 1000) begin
    test_write(TEST_ADDR_STATUS, 16'hFFFF);
    test_write(TEST_ADDR_CORRECTED_LO, 16'h1234);
    test_write(TEST_ADDR_DROPPED_HI, 16'h1234);
    test_expect_reg(TEST_ADDR_STATUS, 16'h0003, "read-only after a write");
    test_expect_reg(TEST_ADDR_CORRECTED_LO, 16'(test_decoder.corrected), "read-only after a write");
    test_expect_reg(TEST_ADDR_DROPPED_HI, 16'h0000, "read-only after a write");
    foreach (unmapped[i]) test_expect_reg(unmapped[i], 16'h0000, "unmapped");
  end else begin
    test_expect_reg(unmapped[0], 16'h0000, "unmapped");
  end

  // Other chip addresses get no answer and change nothing
  words = '{16'h0ABC};
  foreach (others[i]) begin
    if (khz != 1000 && i != 0) continue;
    i2c.write_words(own ^ others[i], TEST_ADDR_BCR_VALUE, words, ok);
    if (ok) test_fail($sformatf("write to chip address %h acknowledged", own ^ others[i]));
  end
  bytes = '{{own, 1'b0}, 8'h00, 8'h03, 8'h0D, 8'hEF};
  i2c.raw_write(own ^ 7'h02, bytes, acked);
  if (acked != 0) test_fail($sformatf("%0d bytes of a transfer to another address acknowledged", acked));
  test_expect_reg(TEST_ADDR_BCR_VALUE, 16'h0000, "after transfers to other addresses");
  test_finish($sformatf("registers_%0dk", khz));
endtask

// =============================================================================
// Label changes with crossings in flight
// =============================================================================

// BCR to 0 from above label 3,563, or an ECR, in the middle of a burst that
// keeps several lanes busy. Every label and epoch must change exactly at the
// crossing where the command acts.
task automatic test_command_in_flight(logic [3:0] value, string what);
  int crossing;
  test_start();
  test_exclusive = 1;
  test_write(TEST_ADDR_BCR_VALUE, 16'h0000);
  while (test_crossing < 3564 - 40) wait_bx(50);

  test_burst(4, 90);
  test_command(value, 45, crossing);
  if (crossing < 0) test_fail($sformatf("%s did not act in the decoder model", what));

  // A second command in a second burst
  wait_bx(50);
  test_burst(4, 40);
  test_command(value, 20, crossing);
  if (crossing < 0) test_fail($sformatf("second %s did not act in the decoder model", what));
  test_finish(what);
  if (test_lanes_used() < 2)
    test_fail($sformatf("%s: crossings used %0d lane, the case needs several", what, test_lanes_used()));
  test_balance(what, 0, 1);
endtask

// =============================================================================
// Time wrap, column load and busy pixels
// =============================================================================

// Traffic across crossing 16,383; the exclusive probe hits straddle the wrap
// with random traffic paused around them.
task automatic test_wrap();
  test_start();
  start_random_tracks(0.05);
  while (test_crossing < 16384 - 100) wait_bx(10);
  stop_tracks();
  wait_bx(40);
  for (int i = 0; i < 60; i++) test_hit(i % TEST_ROWS, (7 * i) % TEST_COLS, 10 + i, 1 + i % 4);
  wait_bx(75);
  start_random_tracks(0.05);
  while (test_crossing < 16384 + 2 * TEST_WINDOW) wait_bx(100);
  test_finish("wrap");
  if (test_hits[0].crossing >= 16384 || test_hits[test_hits.size() - 1].crossing < 16384)
    test_fail("probe hits do not straddle the wrap");
  test_balance("wrap", 0, 1);
endtask

// Every station of one super-pixel column, and of a second column with two
// pixels each, hit in the same crossing.
task automatic test_all_stations();
  test_start();
  test_exclusive = 1;
  for (int station = 0; station < TEST_STATIONS; station++) begin
    test_hit(4 * station + station % 4, 5 * TEST_SP_COLS + station % TEST_SP_COLS, 6, 1 + station % 15);
    test_hit(4 * station, (TEST_SP_COLUMNS - 1) * TEST_SP_COLS, 6, 2);
    test_hit(4 * station + 3, TEST_COLS - 1, 6, 3);
  end
  test_finish("all_stations");
  test_balance("all_stations", 0, 1);
endtask

// Two packets held by every super-pixel of a column, a third group waiting,
// then a fourth group and a pixel of the waiting group hit again. Stations
// served early may free a slot in time, so the losses are required of half
// of them.
task automatic test_busy_full();
  int lost;
  int first;
  test_start();
  test_exclusive = 1;
  first = test_hits.size();
  for (int station = 0; station < TEST_STATIONS; station++) begin
    test_hit(4 * station, 0, 6, 1);
    test_hit(4 * station, 1, 7, 1);
    test_hit(4 * station + 1, 0, 8, 1);
    test_hit(4 * station + 2, 0, 9, 1, 0);
    test_hit(4 * station + 1, 0, 10, 1, 0);
  end
  test_finish("busy_full");
  lost = 0;
  for (int h = first; h < test_hits.size(); h++) if (!test_hits[h].must && test_hits[h].seen == 0) lost++;
  if (lost < TEST_STATIONS)
    test_fail($sformatf("busy_full: %0d of %0d later hits lost, at least %0d expected", lost,
                        2 * TEST_STATIONS, TEST_STATIONS));
  test_balance("busy_full", 0, 1);
endtask

// =============================================================================
// Resets of one domain
// =============================================================================

localparam int TEST_RESET_LENGTHS[5] = '{1, 2, 3, 7, 50};

localparam logic [15:0] TEST_ADDR_TOTAL_OVERFLOW = 16'h3014;
localparam logic [15:0] TEST_ADDR_PER_LOST       = 16'h3102;

// Crossings without random traffic before a periphery reset, after which
// every earlier packet is in the periphery or on the lanes. The
// specification bounds no latency from a hit to the end of column, so the
// margin is generous.
localparam int TEST_PER_QUIET = TOT_MAX + 4 * TEST_STATIONS + 64;

// Crossings from periphery ready to its first crossing record, with margin
localparam int TEST_PER_READY_LAG = 32;

// Two adjacent counters in one transfer, low halves first
task automatic test_read_counter_pair(logic [15:0] low_address, output longint first, output longint second);
  logic [15:0] words[$];
  bit          ok;
  i2c.read_words(i2c.chip_address(chip_id), low_address, 4, words, ok);
  if (!ok || words.size() != 4) begin
    test_fail($sformatf("counter read at %h not acknowledged", low_address));
    first  = -1;
    second = -1;
    return;
  end
  first  = longint'({words[1], words[0]});
  second = longint'({words[3], words[2]});
endtask

task automatic test_wait_periphery_ready(string what);
  logic [15:0] status;
  int          polls;
  polls  = 0;
  status = '0;
  while (status[1] !== 1'b1 && polls < 8) begin
    test_read(TEST_ADDR_STATUS, status);
    polls++;
  end
  if (status[1] !== 1'b1) test_fail($sformatf("%s: periphery not ready after %0d reads of STATUS", what, polls));
  wait_bx(TEST_PER_READY_LAG);
endtask

// One to three pixels of a super-pixel at an internal crossing, each with a
// ToT from tot_min to tot_max
task automatic test_group(int column, int station, int crossing, int tot_min, int tot_max);
  logic [TEST_HITMAP_W-1:0] hitmap;
  int                       count;
  int                       row;
  int                       col;
  hitmap = '0;
  count  = $urandom_range(3, 1);
  while ($countones(hitmap) < count) hitmap[$urandom_range(TEST_HITMAP_W - 1)] = 1'b1;
  for (int p = 0; p < TEST_HITMAP_W; p++) begin
    if (!hitmap[p]) continue;
    test_pixel_of(column, station, p, row, col);
    test_hit(row, col, crossing - test_crossing, $urandom_range(tot_max, tot_min), 0);
  end
endtask

// Groups around a periphery reset at an internal crossing, each in a
// super-pixel of its own. Per column, one is still high at the reset, one
// rises just after it and one a little later, so the periphery's first
// crossing record falls among them.
task automatic test_per_reset_groups(int reset_at);
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    test_group(column, column % TEST_STATIONS, reset_at - 12 + column, TOT_MAX, TOT_MAX);
    test_group(column, (column + 3) % TEST_STATIONS, reset_at + 2 + 2 * column, 1, 4);
    test_group(column, (column + 6) % TEST_STATIONS, reset_at + 16 + column % 6, 10, TOT_MAX);
  end
endtask

// Lane crossings from here on are checked against the next directed hits
function automatic void test_start_span();
  foreach (rx[lane]) test_rx_first[lane] = rx[lane].done.size();
endfunction

// Directed hits of the span, checked and then dropped
function automatic void test_check_span(string what);
  test_check_hits(what);
  $display("%s: %0d directed hits checked", what, test_hits.size());
  test_hits.delete();
endfunction

// Balance of the groups around one periphery reset, model hits first to
// last - 1, once they are due. Each hit arrives, or its record is dropped and
// counted in PER_LOST_*, because the periphery held none of them at the
// reset. Those that met a closed end of column are counted again in
// OVERFLOW_*, read as totals against the previous read. Random traffic makes
// no gap, so any gap crossing seen meanwhile is taken off the overflow.
task automatic test_per_reset_balance(string what, int first, int last, ref longint overflow[2],
                                      ref longint gaps[2], output longint per_lost[2]);
  bit     counted[longint];
  longint key;
  longint sent;
  longint delivered;
  longint groups;
  longint groups_missing;
  longint overflow_now[2];
  longint gaps_now[2];
  longint closed[2];

  test_read_counter_pair(TEST_ADDR_PER_LOST, per_lost[0], per_lost[1]);
  test_read_counter_pair(TEST_ADDR_TOTAL_OVERFLOW, overflow_now[0], overflow_now[1]);
  gaps_now = '{0, 0};
  foreach (scoreboard.gap_packets[c]) begin
    gaps_now[0] += scoreboard.gap_packets[c];
    gaps_now[1] += scoreboard.gap_hits[c];
  end

  sent           = 0;
  delivered      = 0;
  groups         = 0;
  groups_missing = 0;
  for (int i = first; i < last; i++) begin
    sent++;
    if (model.hits[i].delivered) delivered++;
    key = model.group_key(model.hits[i].sp, model.hits[i].crossing);
    if (counted.exists(key)) continue;
    counted[key] = 1;
    groups++;
    if (model.groups[key].packets == 0) groups_missing++;
  end
  closed[0] = overflow_now[0] - overflow[0] - (gaps_now[0] - gaps[0]);
  closed[1] = overflow_now[1] - overflow[1] - (gaps_now[1] - gaps[1]);

  $display("%s: %0d groups of %0d hits around the periphery reset, %0d groups of %0d hits delivered", what,
           groups, sent, groups - groups_missing, delivered);
  $display("%s: PER_LOST_PACKETS %0d, PER_LOST_HITS %0d; %0d packets of %0d hits met a closed end of column", what,
           per_lost[0], per_lost[1], closed[0], closed[1]);
  if (per_lost[0] != groups_missing || per_lost[1] != sent - delivered)
    test_fail($sformatf("%s: PER_LOST_PACKETS %0d and PER_LOST_HITS %0d, %0d groups of %0d hits not delivered",
                        what, per_lost[0], per_lost[1], groups_missing, sent - delivered));
  if (sent == delivered) test_fail($sformatf("%s: every hit around the periphery reset was delivered", what));
  if (closed[0] < 0 || closed[1] < 0 || closed[0] > per_lost[0] || closed[1] > per_lost[1])
    test_fail($sformatf("%s: OVERFLOW_PACKETS rose by %0d and OVERFLOW_HITS by %0d besides gap crossings, PER_LOST_PACKETS %0d and PER_LOST_HITS %0d",
                        what, closed[0], closed[1], per_lost[0], per_lost[1]));
  overflow = overflow_now;
  gaps     = gaps_now;
  scoreboard.uncovered_packets += (per_lost[0] > 0) ? per_lost[0] : 0;
  scoreboard.uncovered_hits    += (per_lost[1] > 0) ? per_lost[1] : 0;
endtask

// Bx reset alone under traffic. Right after each one: a register write, a
// hit at crossing 1 (and a pulse high at crossing 0, which gives no hit), and
// a SYNC train from the first word.
task automatic test_bx_reset_alone();
  logic [15:0] words[$];
  logic [15:0] data;
  bit          ok;
  test_start();
  start_random_tracks(0.05);

  foreach (TEST_RESET_LENGTHS[i]) begin
    wait_bx(150);
    fastcmd.send_idle(TEST_RESET_LENGTHS[i] + 2 - fastcmd.cycles_to_drain() > 0 ?
                             TEST_RESET_LENGTHS[i] + 2 - fastcmd.cycles_to_drain() : 0);
    fastcmd.send_sync(8);
    test_decoder.clear_lock_marks();
    test_locked_at = -1;
    bx_reset(TEST_RESET_LENGTHS[i]);
    add_hit(2 * i, 30, 0, 3);
    test_hit(2 * i + 1, 31, 2, 2);
    @(posedge bx_units_rst_n);
    test_write(TEST_ADDR_BCR_VALUE, 16'(100 + i));
    test_expect_reg(TEST_ADDR_BCR_VALUE, 16'(100 + i), $sformatf("bx reset of %0d cycles", TEST_RESET_LENGTHS[i]));
    test_wait_drained();
    test_check_lock_time($sformatf("SYNC train from the first word after a bx reset of %0d cycles",
                                   TEST_RESET_LENGTHS[i]));
  end

  // Held long enough for a whole I2C byte: nothing acknowledged
  fork
    bx_reset(1500);
    begin
      wait_bx(3);
      words = '{16'h0777};
      i2c.write_words(i2c.chip_address(chip_id), TEST_ADDR_BCR_VALUE, words, ok);
      if (ok) test_fail("write acknowledged during the bx reset");
      i2c.read_words(i2c.chip_address(chip_id), TEST_ADDR_CHIP_INFO, 1, words, ok);
      if (ok) test_fail("read acknowledged during the bx reset");
    end
  join
  @(posedge bx_units_rst_n);
  test_read(TEST_ADDR_BCR_VALUE, data);
  if (data !== 16'h0000) test_fail($sformatf("BCR_VALUE %h after a write during the bx reset", data));
  test_lock(0);

  // Probe hits after the last recovery, with traffic paused. Two probes per
  // super-pixel at most, because a third group in consecutive crossings can
  // find both packet slots held and wait, and a fourth is then lost.
  wait_bx(100);
  stop_tracks();
  wait_bx(40);
  for (int i = 0; i < 20; i++) test_hit(4 + i, (2 * i) % TEST_COLS, 4 + i, 2);
  wait_bx(30);
  start_random_tracks(0.05);
  wait_bx(200);
  test_finish("bx_reset_alone");

  // Each bx reset clears the bx counters, and the hits it finds in the
  // matrix are lost without a count, so only the last time base balances
  test_balance("bx_reset_alone", model.bx_reset_crossing, 1);
endtask

// Periphery reset alone with the sorter full of traffic; the harness checks
// that the lanes are zero during it. Random traffic pauses around each reset,
// whose own groups must each arrive or be counted in PER_LOST_*. Probes after
// every recovery must arrive with epoch 0.
task automatic test_per_reset_alone(bit after_bcr);
  string  what;
  int     crossing;
  int     reset_at;
  int     first;
  int     last;
  longint overflow[2];
  longint gaps[2];
  longint per_lost[2];
  what = after_bcr ? "per_reset_after_bcr" : "per_reset_alone";
  test_start();
  if (after_bcr) begin
    test_write(TEST_ADDR_BCR_VALUE, 16'h2345);
    test_command(FC_BCR, 10, crossing);
    if (crossing < 0) test_fail("BCR did not act in the decoder model");
  end
  test_read_counter_pair(TEST_ADDR_TOTAL_OVERFLOW, overflow[0], overflow[1]);
  gaps = '{0, 0};
  start_random_tracks(0.05);

  foreach (TEST_RESET_LENGTHS[i]) begin
    wait_bx(100);
    stop_tracks();
    wait_bx(TEST_PER_QUIET);
    test_start_span();
    first    = model.hits.size();
    reset_at = test_crossing + 20;
    test_per_reset_groups(reset_at);
    wait_bx(reset_at - test_crossing);
    per_reset(TEST_RESET_LENGTHS[i]);
    test_epoch_restart_due = 1;
    test_wait_periphery_ready(what);
    last = model.hits.size();
    start_random_tracks(0.05);
    wait_bx(TEST_WINDOW / 2 + 250);
    stop_tracks();
    wait_bx(40);
    for (int k = 0; k < 8; k++) test_hit(4 * i + k % 4, 3 * k + i, 4 + 2 * k, 2);
    wait_bx(30);
    start_random_tracks(0.05);

    // The next reset drops what the periphery holds, so the probes must
    // have left the sorter first
    wait_bx(TEST_DRAIN);
    test_check_span($sformatf("%s, reset of %0d cycles", what, TEST_RESET_LENGTHS[i]));
    test_per_reset_balance($sformatf("%s, reset of %0d cycles", what, TEST_RESET_LENGTHS[i]), first,
                           last, overflow, gaps, per_lost);
  end
  wait_bx(200);
  test_finish(what);

  // The periphery drops the hits it holds at its reset without a count and
  // clears its own counters, so the balance is a bound
  test_balance(what, 0, 0);
endtask

// Bx reset in the middle of a burst on several lanes: older crossings are
// delivered first with the old epoch, and the new time base follows with the
// epoch stepped once. The new burst runs at five times the peak rate while
// the periphery still sends the old crossings, so the ends of column may
// drop part of it, and every such hit must be in a gap crossing's count.
task automatic test_bx_reset_in_flight();
  int first;
  test_start();
  test_exclusive = 1;
  first = test_hits.size();
  test_burst(4, 40);
  test_burst(44, 30, 0);
  wait_bx(70);
  bx_reset(5);
  @(posedge bx_units_rst_n);
  fastcmd.send_sync(8);
  test_burst(4, 60);
  test_finish("bx_reset_in_flight", 1);
  if (test_lanes_used() < 2)
    test_fail($sformatf("bx_reset_in_flight: crossings used %0d lane, the case needs several", test_lanes_used()));
  test_balance("bx_reset_in_flight", model.bx_reset_crossing, 1);
endtask

// Bx reset under peak traffic with a full sort window held. The drain of
// the old crossings must be short enough that no end of column fills, so
// nothing goes to a gap and every hit without a busy cause arrives.
task automatic test_bx_reset_peak();
  test_start();
  start_random_tracks(0.22);
  wait_bx(TEST_WINDOW + 200);
  fastcmd.send_sync(8);
  bx_reset(5);
  wait_bx(400);
  test_finish("bx_reset_peak");
  if (scoreboard.gap_crossings != 0)
    test_fail($sformatf("bx_reset_peak: %0d gap crossings, none expected", scoreboard.gap_crossings));
  if (scoreboard.delivered_hits == 0) test_fail("bx_reset_peak: no hit delivered");
  test_balance("bx_reset_peak", model.bx_reset_crossing, 1);
endtask

// =============================================================================
// Lane count changes
// =============================================================================

task automatic test_lane_change();
  int counts[5];
  counts = '{1, 2, 4, 1, 3};
  test_start();
  start_random_tracks(0.08);
  wait_bx(200);
  foreach (counts[i]) begin
    if (counts[i] > TEST_LANES) continue;
    test_write(TEST_ADDR_LANES, 16'(counts[i]));
    wait_bx(TEST_WINDOW + 300);
    for (int lane = counts[i]; lane < TEST_LANES; lane++) begin
      if (dut.o_lane_data[16*lane+:16] !== 16'h0000)
        test_fail($sformatf("lane %0d still drives %h with %0d lanes enabled", lane,
                            dut.o_lane_data[16*lane+:16], counts[i]));
    end
  end
  test_finish("lane_change");
  test_balance("lane_change", 0, 1);
endtask

// =============================================================================
// Dispatch
// =============================================================================

// One static method per test, so that Verilator compiles each test as a
// function of its own and not into the process that dispatches
class directed_tests;

  static task automatic fastcmd_align();
    test_fastcmd_align();
  endtask

  static task automatic fastcmd_lock();
    test_fastcmd_lock();
  endtask

  static task automatic counter_atomic();
    test_counter_atomic();
  endtask

  static task automatic registers(int khz);
    test_registers(khz);
  endtask

  static task automatic command_in_flight(logic [3:0] value, string what);
    test_command_in_flight(value, what);
  endtask

  static task automatic wrap();
    test_wrap();
  endtask

  static task automatic all_stations();
    test_all_stations();
  endtask

  static task automatic busy_full();
    test_busy_full();
  endtask

  static task automatic bx_reset_alone();
    test_bx_reset_alone();
  endtask

  static task automatic per_reset_alone(bit after_bcr);
    test_per_reset_alone(after_bcr);
  endtask

  static task automatic bx_reset_in_flight();
    test_bx_reset_in_flight();
  endtask

  static task automatic bx_reset_peak();
    test_bx_reset_peak();
  endtask

  static task automatic lane_change();
    test_lane_change();
  endtask

endclass

task automatic run_other_test(input string name);
  bit known;
  run_matrix_test(name, known);
  if (!known) run_timebase_test(name, known);
  if (!known) harness_fail($sformatf("unknown test %s", name));
endtask

task automatic run_named_test(input string name);
  case (name)
    "fastcmd_align":       directed_tests::fastcmd_align();
    "fastcmd_lock":        directed_tests::fastcmd_lock();
    "counter_atomic":      directed_tests::counter_atomic();
    "registers_100k":      directed_tests::registers(100);
    "registers_400k":      directed_tests::registers(400);
    "registers_1m":        directed_tests::registers(1000);
    "bcr_in_flight":       directed_tests::command_in_flight(FC_BCR, "bcr_in_flight");
    "ecr_in_flight":       directed_tests::command_in_flight(FC_ECR, "ecr_in_flight");
    "wrap":                directed_tests::wrap();
    "all_stations":        directed_tests::all_stations();
    "busy_full":           directed_tests::busy_full();
    "bx_reset_alone":      directed_tests::bx_reset_alone();
    "per_reset_alone":     directed_tests::per_reset_alone(0);
    "per_reset_after_bcr": directed_tests::per_reset_alone(1);
    "bx_reset_in_flight":  directed_tests::bx_reset_in_flight();
    "bx_reset_peak":       directed_tests::bx_reset_peak();
    "bx_reset_peak_m32":   directed_tests::bx_reset_peak();
    "lane_change":         directed_tests::lane_change();
    default:               run_other_test(name);
  endcase
endtask
