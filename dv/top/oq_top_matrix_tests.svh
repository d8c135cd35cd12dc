// =============================================================================
// oq_top_matrix_tests.svh : configuration, test-pulse, counter and upset tests
// =============================================================================

// =============================================================================
// Register map
// =============================================================================

localparam logic [15:0] MTX_ADDR_PULSE_DELAY   = 16'h0200;
localparam logic [15:0] MTX_ADDR_PULSE_COUNT   = 16'h0201;
localparam logic [15:0] MTX_ADDR_PULSE_WIDTH   = 16'h0202;
localparam logic [15:0] MTX_ADDR_PULSE_PERIOD  = 16'h0203;
localparam logic [15:0] MTX_ADDR_PULSE_CONTROL = 16'h0204;
localparam logic [15:0] MTX_ADDR_PULSE_STATUS  = 16'h0205;
localparam logic [15:0] MTX_ADDR_COLUMN        = 16'h1000;
localparam logic [15:0] MTX_ADDR_STATION       = 16'h1001;
localparam logic [15:0] MTX_ADDR_MASK          = 16'h1002;
localparam logic [15:0] MTX_ADDR_TP_ENABLE     = 16'h1003;

localparam logic [15:0] MTX_ADDR_COUNTERS      = 16'h2000;
localparam logic [15:0] MTX_ADDR_BX_UPSETS     = 16'h3000;
localparam logic [15:0] MTX_ADDR_FAST_DROPPED  = 16'h3004;
localparam logic [15:0] MTX_ADDR_FAST_CALS     = 16'h300C;
localparam logic [15:0] MTX_ADDR_PER_UPSETS    = 16'h3100;
localparam logic [15:0] MTX_ADDR_PER_LOST_HITS = 16'h3104;
localparam logic [15:0] MTX_ADDR_CLEAR         = 16'h3F00;

// Counter index K of a column
localparam int MTX_HITS             = 0;
localparam int MTX_LOST_HITS        = 1;
localparam int MTX_OVERFLOW_PACKETS = 2;
localparam int MTX_OVERFLOW_HITS    = 3;
localparam int MTX_UPSETS           = 4;
localparam int MTX_LATE_PACKETS     = 5;
localparam int MTX_COLUMN_COUNTERS  = 6;

localparam int MTX_SP_PIXELS  = 4 * TEST_SP_COLS;
localparam int MTX_CFG_SETTLE = 16;

localparam logic [15:0] MTX_PIXEL_BITS = 16'((32'd1 << MTX_SP_PIXELS) - 1);

// =============================================================================
// Configuration image and helpers
// =============================================================================

logic [15:0] mtx_mask[int];
logic [15:0] mtx_tp[int];
int          mtx_cal_latency = -1000;
realtime     mtx_bit_fall_time;
int          mtx_reference_crossing;
longint      mtx_reference_edge;

function automatic int mtx_station_key(int column, int station);
  return column * 256 + station;
endfunction

function automatic int mtx_pixel(int column, int station, int p);
  int row;
  int col;
  test_pixel_of(column, station, p, row, col);
  return row * TEST_COLS + col;
endfunction

function automatic logic [15:0] mtx_mask_of(int column, int station);
  int key;
  key = mtx_station_key(column, station);
  return mtx_mask.exists(key) ? mtx_mask[key] : 16'h0000;
endfunction

function automatic logic [15:0] mtx_tp_of(int column, int station);
  int key;
  key = mtx_station_key(column, station);
  return mtx_tp.exists(key) ? mtx_tp[key] : 16'h0000;
endfunction

// The bx reset clears the configuration
function automatic void mtx_forget_configuration();
  mtx_mask.delete();
  mtx_tp.delete();
endfunction

// SCL fall that ends the eighth bit of a byte. A fall can coincide with a
// rising bx edge, so the edges after it are counted from the clock phase,
// with the crossing of the last rising edge sampled at the falling edge.
always @(negedge scl) begin
  if (snoop_count >= 0 && snoop_bits == 8) mtx_bit_fall_time = $realtime;
end

always @(negedge bx_clk) begin
  mtx_reference_crossing = test_crossing;
  mtx_reference_edge     = longint'(($realtime - BX_HALF) / (2.0 * BX_HALF) + 0.5);
end

// Crossing of the n-th rising bx edge at or after the last SCL fall
function automatic int mtx_edge_after_fall(int n);
  longint first;
  first = longint'($ceil((mtx_bit_fall_time - BX_HALF) / (2.0 * BX_HALF) - 1.0e-6));
  return mtx_reference_crossing + int'(first - mtx_reference_edge) + n - 1;
endfunction

// =============================================================================
// Counters
// =============================================================================

function automatic logic [15:0] mtx_column_address(int column, int index);
  return MTX_ADDR_COUNTERS + 16'(16 * column + 2 * index);
endfunction

// Hits per column that the model expects, and those delivered, from a
// crossing on
function automatic void mtx_model_hits(int from_crossing, ref longint expected[int],
                                       ref longint delivered[int]);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    expected[c]  = 0;
    delivered[c] = 0;
  end
  foreach (model.hits[i]) begin
    if (model.hits[i].crossing < from_crossing) continue;
    expected[model.hits[i].column]++;
    if (model.hits[i].delivered) delivered[model.hits[i].column]++;
  end
endfunction

// Late packets per column as the lanes carried them
function automatic void mtx_late_packets(ref longint late[int]);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) late[c] = 0;
  foreach (rx[lane]) begin
    foreach (rx[lane].done[i]) begin
      if (!rx[lane].done[i].late) continue;
      foreach (rx[lane].done[i].packets[j]) late[rx[lane].done[i].packets[j].column]++;
    end
  end
endfunction

// =============================================================================
// Shared tasks
// =============================================================================

// Bodies of the shared tasks, compiled once as static methods
class matrix_tasks;

  // Whole window in one transfer; the image and the model follow a write that
  // selects a station of the matrix
  static task automatic mtx_write_station(int column, int station, logic [15:0] mask, logic [15:0] tp);
    logic [15:0] words[$];
    bit          ok;
    int          key;
    int          pixel;
    words = '{16'(column), 16'(station), mask, tp};
    i2c.write_words(i2c.chip_address(chip_id), MTX_ADDR_COLUMN, words, ok);
    if (!ok) test_fail($sformatf("configuration write of column %0d station %0d not acknowledged", column, station));
    if (column >= TEST_SP_COLUMNS || station >= TEST_STATIONS) return;
    key           = mtx_station_key(column, station);
    mtx_mask[key] = mask & MTX_PIXEL_BITS;
    mtx_tp[key]   = tp & MTX_PIXEL_BITS;
    for (int p = 0; p < MTX_SP_PIXELS; p++) begin
      pixel = mtx_pixel(column, station, p);
      if (mask[p]) model.masked[pixel] = 1;
      else if (model.masked.exists(pixel)) model.masked.delete(pixel);
    end
  endtask

  static task automatic mtx_read_station(int column, int station, output logic [15:0] mask, output logic [15:0] tp);
    logic [15:0] words[$];
    bit          ok;
    words = '{16'(column), 16'(station)};
    i2c.write_words(i2c.chip_address(chip_id), MTX_ADDR_COLUMN, words, ok);
    if (!ok) test_fail($sformatf("selection of column %0d station %0d not acknowledged", column, station));
    i2c.read_words(i2c.chip_address(chip_id), MTX_ADDR_MASK, 2, words, ok);
    if (!ok || words.size() != 2) begin
      test_fail($sformatf("window read of column %0d station %0d not acknowledged", column, station));
      mask = 16'hxxxx;
      tp   = 16'hxxxx;
    end else begin
      mask = words[0];
      tp   = words[1];
    end
  endtask

  static task automatic mtx_check_station(int column, int station, string what);
    logic [15:0] mask;
    logic [15:0] tp;
    mtx_read_station(column, station, mask, tp);
    if (mask !== mtx_mask_of(column, station) || tp !== mtx_tp_of(column, station))
      test_fail($sformatf("%s: column %0d station %0d reads mask %h enable %h, expected %h and %h", what,
                          column, station, mask, tp, mtx_mask_of(column, station), mtx_tp_of(column, station)));
  endtask

  // The six counters of a column in one transfer, each low half before its
  // high half
  static task automatic mtx_read_column(int column, output longint values[MTX_COLUMN_COUNTERS]);
    logic [15:0] words[$];
    bit          ok;
    i2c.read_words(i2c.chip_address(chip_id), mtx_column_address(column, 0), 2 * MTX_COLUMN_COUNTERS, words,
                   ok);
    if (!ok || words.size() != 2 * MTX_COLUMN_COUNTERS) begin
      test_fail($sformatf("counters of column %0d not read", column));
      foreach (values[k]) values[k] = -1;
      return;
    end
    foreach (values[k]) values[k] = longint'({words[2*k+1], words[2*k]});
  endtask

  static task automatic mtx_clear_counters(logic [1:0] domains);
    test_write(MTX_ADDR_CLEAR, {14'h0, domains});
  endtask

  // After a drain: for every column, delivered hits plus LOST_HITS and
  // OVERFLOW_HITS equal the hits on unmasked pixels, HITS equals the delivered
  // hits and LATE_PACKETS the late packets on the lanes. With no upset
  // injected every upset counter reads 0. Reading a column takes about 10,000
  // bx cycles, so +RECONCILE_COLUMNS=N limits a large build to the first
  // column, the last and N - 2 columns drawn at random.
  static task automatic mtx_reconcile(string what, int from_crossing, bit no_upsets);
    int     sample;
    bit     chosen[int];
    longint expected[int];
    longint delivered[int];
    longint late[int];
    longint values[MTX_COLUMN_COUNTERS];
    longint total_expected;
    longint total_delivered;
    longint total_lost;
    longint total_overflow;
    longint bx_upsets;
    longint per_upsets;
    longint per_lost;
    int     unbalanced;

    mtx_model_hits(from_crossing, expected, delivered);
    mtx_late_packets(late);
    sample = TEST_SP_COLUMNS;
    void'($value$plusargs("RECONCILE_COLUMNS=%d", sample));
    if (sample >= TEST_SP_COLUMNS) begin
      for (int c = 0; c < TEST_SP_COLUMNS; c++) chosen[c] = 1;
    end else begin
      chosen[0] = 1;
      if (sample > 1) chosen[TEST_SP_COLUMNS - 1] = 1;
      while (chosen.num() < sample) chosen[$urandom_range(TEST_SP_COLUMNS - 1)] = 1;
    end
    total_expected  = 0;
    total_delivered = 0;
    total_lost      = 0;
    total_overflow  = 0;
    unbalanced      = 0;
    $display("%s: counters of %0d of %0d columns read over I2C at the end of the run", what, chosen.num(),
             TEST_SP_COLUMNS);
    $display("  column      hits  delivered       lost   overflow  late  upsets   balance");
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      if (!chosen.exists(c)) continue;
      mtx_read_column(c, values);
      total_expected  += expected[c];
      total_delivered += delivered[c];
      total_lost      += values[MTX_LOST_HITS];
      total_overflow  += values[MTX_OVERFLOW_HITS];
      $display("  %6d %9d  %9d  %9d  %9d  %4d  %6d  %8d", c, expected[c], delivered[c], values[MTX_LOST_HITS],
               values[MTX_OVERFLOW_HITS], values[MTX_LATE_PACKETS], values[MTX_UPSETS],
               delivered[c] + values[MTX_LOST_HITS] + values[MTX_OVERFLOW_HITS] - expected[c]);
      if (delivered[c] + values[MTX_LOST_HITS] + values[MTX_OVERFLOW_HITS] != expected[c]) begin
        unbalanced++;
        test_fail($sformatf("%s: column %0d delivered %0d, lost %0d and overflow %0d hits of %0d", what, c,
                            delivered[c], values[MTX_LOST_HITS], values[MTX_OVERFLOW_HITS], expected[c]));
      end
      if (values[MTX_HITS] != delivered[c])
        test_fail($sformatf("%s: column %0d HITS %0d, %0d hits delivered", what, c, values[MTX_HITS],
                            delivered[c]));
      if (values[MTX_LATE_PACKETS] != late[c])
        test_fail($sformatf("%s: column %0d LATE_PACKETS %0d, %0d late packets on the lanes", what, c,
                            values[MTX_LATE_PACKETS], late[c]));
      if (no_upsets && values[MTX_UPSETS] != 0)
        test_fail($sformatf("%s: column %0d UPSETS %0d with no upset injected", what, c, values[MTX_UPSETS]));
    end
    test_read_counter(MTX_ADDR_BX_UPSETS, bx_upsets);
    test_read_counter(MTX_ADDR_PER_UPSETS, per_upsets);
    test_read_counter(MTX_ADDR_PER_LOST_HITS, per_lost);
    if (no_upsets && (bx_upsets != 0 || per_upsets != 0))
      test_fail($sformatf("%s: BX_UPSETS %0d and PER_UPSETS %0d with no upset injected", what, bx_upsets,
                          per_upsets));
    if (per_lost != 0)
      test_fail($sformatf("%s: PER_LOST_HITS %0d, the sorter discarded its store or the framer dropped records", what,
                          per_lost));
    $display("  delivered hits + counted losses: %0d + %0d + %0d = %0d of %0d hits on unmasked pixels (%0.3f %% delivered), %0d columns unbalanced",
             total_delivered, total_lost, total_overflow, total_delivered + total_lost + total_overflow,
             total_expected, (total_expected == 0) ? 0.0 : 100.0 * real'(total_delivered) / real'(total_expected),
             unbalanced);
    $display("  BX_UPSETS %0d, PER_UPSETS %0d, PER_LOST_HITS %0d", bx_upsets, per_upsets, per_lost);
  endtask

  // CALs in consecutive crossings from the given internal crossing, or soon
  // for a negative one; the crossing at which the last of them acted is
  // returned. The latency from queueing to action is taken from the first CAL.
  static task automatic mtx_send_cal(int target, output int acted, input int count = 1);
    int pad;
    int first;
    int base;
    int seen[$];
    wait_bx(1);
    pad = 2;
    if (target >= 0) begin
      if (mtx_cal_latency == -1000) test_fail("a CAL aimed at a crossing before the latency was measured");
      pad = target - mtx_cal_latency - test_crossing - fastcmd.cycles_to_drain();
      if (pad < 0) begin
        test_fail($sformatf("CAL for crossing %0d asked too late", target));
        pad = 0;
      end
    end
    fastcmd.send_idle(pad);
    base  = test_crossing + fastcmd.cycles_to_drain();
    first = test_acted.size();
    repeat (count) fastcmd.send(FC_CAL);
    fastcmd.send_idle(2);
    test_wait_drained();
    for (int i = first; i < test_acted.size(); i++) if (test_acted[i] == int'(FC_CAL)) seen.push_back(test_acted_at[i]);
    acted = (seen.size() > 0) ? seen[seen.size() - 1] : -1;
    if (seen.size() != count) begin
      test_fail($sformatf("%0d of %0d CALs acted in the decoder model", seen.size(), count));
    end else if (mtx_cal_latency == -1000) begin
      mtx_cal_latency = seen[0] - base;
    end else if (target >= 0 && seen[0] != target) begin
      test_fail($sformatf("CAL aimed at crossing %0d acted at %0d", target, seen[0]));
    end
  endtask

  static task automatic mtx_pulse_registers(int delay, int count, int width, int period);
    logic [15:0] words[$];
    bit          ok;
    words = '{16'(delay), 16'(count), 16'(width), 16'(period)};
    i2c.write_words(i2c.chip_address(chip_id), MTX_ADDR_PULSE_DELAY, words, ok);
    if (!ok) test_fail("write of the pulse registers not acknowledged");
  endtask

  // Several registers in one auto-incrementing read
  static task automatic mtx_expect_words(logic [15:0] address, logic [15:0] expected[$], string what);
    logic [15:0] words[$];
    bit          ok;
    i2c.read_words(i2c.chip_address(chip_id), address, expected.size(), words, ok);
    if (!ok || words.size() != expected.size()) begin
      test_fail($sformatf("%s: read of %0d words at %h not acknowledged", what, expected.size(), address));
      return;
    end
    foreach (expected[i])
      if (words[i] !== expected[i])
        test_fail($sformatf("%s: register %h reads %h, expected %h", what, address + 16'(i), words[i],
                            expected[i]));
  endtask

  // Expected hits of a sequence whose first pulse is at internal crossing
  // first, on every unmasked pixel with its test-pulse enable set. A candidate
  // start is marked optional.
  static function automatic int mtx_expect_pulses(int first, int count, int width, int period, bit must);
    test_hit_t hit;
    int        base;
    int        added;
    int        pixel;
    base  = model.next_crossing - model.next_internal;
    added = 0;
    foreach (mtx_tp[key]) begin
      for (int p = 0; p < MTX_SP_PIXELS; p++) begin
        if (!mtx_tp[key][p] || mtx_mask[key][p]) continue;
        pixel = mtx_pixel(key / 256, key % 256, p);
        for (int k = 0; k < count; k++) begin
          hit.row        = pixel / TEST_COLS;
          hit.col        = pixel % TEST_COLS;
          hit.generation = test_generation;
          hit.crossing   = first + k * period;
          hit.tot        = (width > 15) ? 15 : width;
          hit.must       = must;
          hit.seen       = 0;
          test_hits.push_back(hit);
          model.add_internal_hit(pixel, base + hit.crossing, width, !must);
          added++;
        end
      end
    end
    return added;
  endfunction

  // Exactly one of two candidate sequences, one crossing apart, was delivered
  // whole, and nothing of the other. The hits of the other are then taken
  // out of the model's balance, because they were never sent.
  static function automatic void mtx_check_candidates(string what, int first_index, int per_candidate);
    int        seen[2];
    int        unsent;
    int        base;
    oq_hit     hit;
    test_hit_t candidate;
    seen = '{0, 0};
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < per_candidate; i++) seen[c] += test_hits[first_index + c * per_candidate + i].seen;
    end
    if (!((seen[0] == per_candidate && seen[1] == 0) || (seen[1] == per_candidate && seen[0] == 0))) begin
      test_fail($sformatf("%s: %0d and %0d of %0d hits of the two candidate starts delivered", what, seen[0],
                          seen[1], per_candidate));
      return;
    end
    $display("%s: START taken at the %s edge at or after the SCL fall", what, seen[0] != 0 ? "fifth" : "sixth");

    unsent = (seen[0] != 0) ? 1 : 0;
    base   = model.next_crossing - model.next_internal;
    for (int i = 0; i < per_candidate; i++) begin
      candidate = test_hits[first_index + unsent * per_candidate + i];
      hit       = model.find_hit(candidate.row * TEST_COLS + candidate.col, base + candidate.crossing);
      if (hit == null) test_fail($sformatf("%s: candidate hit of pixel (%0d,%0d) missing from the model", what,
                                           candidate.row, candidate.col));
      else hit.withdrawn = 1;
    end
  endfunction
endclass

task automatic mtx_write_station(int column, int station, logic [15:0] mask, logic [15:0] tp);
  matrix_tasks::mtx_write_station(column, station, mask, tp);
endtask

task automatic mtx_read_station(int column, int station, output logic [15:0] mask, output logic [15:0] tp);
  matrix_tasks::mtx_read_station(column, station, mask, tp);
endtask

task automatic mtx_check_station(int column, int station, string what);
  matrix_tasks::mtx_check_station(column, station, what);
endtask

task automatic mtx_read_column(int column, output longint values[MTX_COLUMN_COUNTERS]);
  matrix_tasks::mtx_read_column(column, values);
endtask

task automatic mtx_clear_counters(logic [1:0] domains);
  matrix_tasks::mtx_clear_counters(domains);
endtask

task automatic mtx_reconcile(string what, int from_crossing, bit no_upsets);
  matrix_tasks::mtx_reconcile(what, from_crossing, no_upsets);
endtask

task automatic mtx_send_cal(int target, output int acted, input int count = 1);
  matrix_tasks::mtx_send_cal(target, acted, count);
endtask

task automatic mtx_pulse_registers(int delay, int count, int width, int period);
  matrix_tasks::mtx_pulse_registers(delay, count, width, period);
endtask

task automatic mtx_expect_words(logic [15:0] address, logic [15:0] expected[$], string what);
  matrix_tasks::mtx_expect_words(address, expected, what);
endtask

function automatic int mtx_expect_pulses(int first, int count, int width, int period, bit must);
  return matrix_tasks::mtx_expect_pulses(first, count, width, period, must);
endfunction

function automatic void mtx_check_candidates(string what, int first_index, int per_candidate);
  matrix_tasks::mtx_check_candidates(what, first_index, per_candidate);
endfunction

// =============================================================================
// Configuration written and read back
// =============================================================================

// Select registers keep what is written, and a window outside the matrix
// reads 0 and changes nothing
task automatic mtx_outside_matrix();
  mtx_write_station(TEST_SP_COLUMNS, 0, 16'hFFFF, 16'hFFFF);
  mtx_write_station(0, TEST_STATIONS, 16'hFFFF, 16'hFFFF);
  mtx_write_station(255, 127, 16'hFFFF, 16'hFFFF);
  test_expect_reg(MTX_ADDR_COLUMN, 16'd255, "column select kept");
  test_expect_reg(MTX_ADDR_STATION, 16'd127, "station select kept");
  test_expect_reg(MTX_ADDR_MASK, 16'h0000, "window outside the matrix");
  test_expect_reg(MTX_ADDR_TP_ENABLE, 16'h0000, "window outside the matrix");
  mtx_check_station(TEST_SP_COLUMNS - 1, TEST_STATIONS - 1, "after writes outside the matrix");
  mtx_check_station(0, 0, "after writes outside the matrix");
endtask

// Every station written and read back at once through the window it
// selects, one column select per column
task automatic test_matrix_config(bit every_station);
  int          columns[$];
  int          stations[$];
  logic [15:0] words[$];
  logic [15:0] mask;
  logic [15:0] tp;
  bit          ok;
  int          key;
  test_start();
  test_exclusive = 1;
  mtx_check_station(0, 0, "after power-up");
  if (every_station) mtx_outside_matrix();

  // Every station, or two corners and one drawn at random, because a
  // transfer on the large builds takes minutes to simulate
  if (every_station) begin
    for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
      for (int s = 0; s < TEST_STATIONS; s++) begin
        columns.push_back(c);
        stations.push_back(s);
      end
    end
  end else begin
    columns  = '{0, TEST_SP_COLUMNS - 1, $urandom_range(TEST_SP_COLUMNS - 1)};
    stations = '{0, TEST_STATIONS - 1, $urandom_range(TEST_STATIONS - 1)};
  end
  $display("matrix_config: %0d of %0d stations", columns.size(), TEST_SP_COLUMNS * TEST_STATIONS);

  // Unused bits written as ones must read 0
  foreach (columns[i]) begin
    mask = 16'($urandom) | ((i % 3 == 0) ? 16'hFFFF : 16'h0000);
    tp   = 16'($urandom);
    if (i == 0 || columns[i] != columns[i-1]) begin
      mtx_write_station(columns[i], stations[i], mask, tp);
    end else begin
      words = '{16'(stations[i]), mask, tp};
      i2c.write_words(i2c.chip_address(chip_id), MTX_ADDR_STATION, words, ok);
      if (!ok) test_fail($sformatf("write of station %0d not acknowledged", stations[i]));
      key           = mtx_station_key(columns[i], stations[i]);
      mtx_mask[key] = mask & MTX_PIXEL_BITS;
      mtx_tp[key]   = tp & MTX_PIXEL_BITS;
    end
    mtx_expect_words(MTX_ADDR_MASK, '{mtx_mask_of(columns[i], stations[i]), mtx_tp_of(columns[i], stations[i])},
                     $sformatf("column %0d station %0d read back", columns[i], stations[i]));
  end

  // One half written alone leaves the other, and the image stays while the
  // scrubber walks
  if (every_station) begin
    test_write(MTX_ADDR_MASK, 16'h5A5A);
    mtx_mask[mtx_station_key(columns[columns.size() - 1], stations[stations.size() - 1])] = 16'h5A5A & MTX_PIXEL_BITS;
    mtx_check_station(columns[columns.size() - 1], stations[stations.size() - 1], "mask written alone");
    test_write(MTX_ADDR_TP_ENABLE, 16'hA5A5);
    mtx_tp[mtx_station_key(columns[columns.size() - 1], stations[stations.size() - 1])] = 16'hA5A5 & MTX_PIXEL_BITS;
    mtx_check_station(columns[columns.size() - 1], stations[stations.size() - 1], "enable written alone");
    mtx_check_station(columns[0], stations[0], "after scrubbing");
    mtx_check_station(columns[columns.size() / 2], stations[stations.size() / 2], "after scrubbing");
  end

  // The bx reset clears the configuration
  bx_reset(3);
  mtx_forget_configuration();
  @(posedge bx_units_rst_n);
  fastcmd.send_sync(8);
  mtx_check_station(columns[0], stations[0], "after the bx reset");
  mtx_check_station(columns[columns.size() - 1], stations[stations.size() - 1], "after the bx reset");
  test_finish(every_station ? "matrix_config" : "matrix_config_sample");
endtask

// =============================================================================
// Masked pixels
// =============================================================================

// Masked pixels are driven like any others, with pile-up, and must give no
// hit and no loss. The counters balance every other hit.
task automatic test_mask();
  int     pixel;
  int     masked_pixels;
  longint columns[MTX_COLUMN_COUNTERS];
  test_start();

  // About a third of the pixels masked, every pixel of one station
  masked_pixels = 0;
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    for (int s = 0; s < TEST_STATIONS; s++) begin
      if ((c + s) % 3 != 0 && !(c == 1 && s == 2)) continue;
      mtx_write_station(c, s, (c == 1 && s == 2) ? MTX_PIXEL_BITS : 16'($urandom), 16'h0000);
      masked_pixels += $countones(mtx_mask_of(c, s));
    end
  end
  wait_bx(MTX_CFG_SETTLE);
  $display("mask: %0d of %0d pixels masked", masked_pixels, TEST_COLS * TEST_ROWS);

  // Pile-up on masked pixels alone: no hit, no loss
  for (int i = 0; i < 40; i++) begin
    pixel = mtx_pixel(1, 2, i % 4);
    add_hit(pixel / TEST_COLS, pixel % TEST_COLS, test_crossing + 5 + 2 * i, 6);
  end
  wait_bx(120);
  mtx_read_column(1, columns);
  if (columns[MTX_HITS] != 0 || columns[MTX_LOST_HITS] != 0)
    test_fail($sformatf("mask: HITS %0d and LOST_HITS %0d from masked pixels", columns[MTX_HITS],
                        columns[MTX_LOST_HITS]));

  tracks.pileup_fraction = 0.2;
  start_random_tracks(0.22);
  wait_bx(3000);
  stop_tracks();
  test_finish("mask");
  mtx_reconcile("mask", 0, 1);
endtask

// =============================================================================
// Test pulses
// =============================================================================

task automatic test_test_pulse();
  int          acted;
  int          first;
  int          pulses;
  int          end_crossing;
  int          candidate_index;
  longint      cals;
  longint      cals_before;
  logic [15:0] words[$];
  bit          ok;
  test_start();
  test_exclusive = 1;

  // Register reset values, then read back, with PULSE_CONTROL reading 0
  mtx_expect_words(MTX_ADDR_PULSE_DELAY, '{16'd0, 16'd1, 16'd4, 16'd128, 16'd0, 16'd0}, "after power-up");
  mtx_pulse_registers(16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF);
  mtx_expect_words(MTX_ADDR_PULSE_DELAY, '{16'hFFFF, 16'hFFFF, 16'h00FF, 16'hFFFF, 16'd0}, "written");

  // Enabled pixels on one station of every column, some of them masked, and
  // a station with every pixel enabled and masked
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    mtx_write_station(c, (3 * c) % TEST_STATIONS, (c % 2 == 0) ? 16'($urandom) & 16'h00F0 : 16'h0000,
                      16'($urandom) | 16'h0001);
  end
  mtx_write_station(0, 1, 16'hFFFF, 16'hFFFF);
  wait_bx(MTX_CFG_SETTLE);
  test_read_counter(MTX_ADDR_FAST_CALS, cals_before);

  // Started by CAL: S = T + 3 + D
  mtx_pulse_registers(20, 3, 5, 40);
  mtx_send_cal(-1, acted);
  pulses = mtx_expect_pulses(acted + 3 + 20, 3, 5, 40, 1);
  $display("test_pulse: CAL at crossing %0d, %0d pulse hits expected", acted, pulses);
  wait_bx(200);

  // Saturating width, and a CAL in the middle ignored
  mtx_pulse_registers(7, 3, 17, 30);
  mtx_send_cal(-1, acted);
  first = acted + 3 + 7;
  void'(mtx_expect_pulses(first, 3, 17, 30, 1));
  mtx_send_cal(first + 35, acted);
  wait_bx(150);

  // A CAL at the last BUSY edge is ignored and one a crossing later starts
  // the next sequence
  mtx_pulse_registers(2, 2, 3, 30);
  mtx_send_cal(-1, acted);
  first        = acted + 3 + 2;
  end_crossing = first + 2 * 30 - 1;
  void'(mtx_expect_pulses(first, 2, 3, 30, 1));
  mtx_send_cal(end_crossing - 2, acted, 2);
  void'(mtx_expect_pulses(acted + 3 + 2, 2, 3, 30, 1));
  wait_bx(100);

  // Started by a register write, taken at the fifth or sixth edge at or
  // after the SCL fall, with BUSY seen during the delay. The registers and START go
  // in one transfer, because the lane merge of the testbench orders labels
  // only within half the label range.
  words = '{16'd2600, 16'd2, 16'd6, 16'd50, 16'h0001};
  i2c.write_words(i2c.chip_address(chip_id), MTX_ADDR_PULSE_DELAY, words, ok);
  if (!ok) test_fail("write of the pulse registers and START not acknowledged");
  candidate_index = test_hits.size();
  pulses = mtx_expect_pulses(mtx_edge_after_fall(5) + 1 + 2600, 2, 6, 50, 0);
  void'(mtx_expect_pulses(mtx_edge_after_fall(6) + 1 + 2600, 2, 6, 50, 0));
  test_expect_reg(MTX_ADDR_PULSE_STATUS, 16'h0001, "PULSE_STATUS during the delay");
  mtx_send_cal(-1, acted);
  while (test_crossing < mtx_edge_after_fall(6) + 2600 + 200) wait_bx(50);
  test_expect_reg(MTX_ADDR_PULSE_STATUS, 16'h0000, "PULSE_STATUS after the sequence");

  test_read_counter(MTX_ADDR_FAST_CALS, cals);
  if (cals - cals_before != 7) test_fail($sformatf("FAST_CALS counted %0d of 7 CALs", cals - cals_before));
  test_finish("test_pulse");
  mtx_check_candidates("test_pulse", candidate_index, pulses);
endtask

// =============================================================================
// Counter reads under traffic
// =============================================================================

// FAST_DROPPED crosses 16 bits while hits flow: a low half read first
// latches the high half that belongs to it, and one latch serves every
// counter.
task automatic test_counter_traffic();
  logic [15:0] low;
  logic [15:0] high;
  logic [15:0] other;
  longint      start_count;
  longint      end_count;
  longint      value;
  longint      cleared;
  longint      span;
  longint      columns[MTX_COLUMN_COUNTERS];
  test_start();
  start_random_tracks(0.22);

  test_write(TEST_ADDR_UNLOCK_COUNT, 16'd1);
  fastcmd.send(FC_IDLE, 8'h03);
  test_wait_drained();
  while (test_decoder.dropped_max < 65536 - 12000) begin
    while (fastcmd.cycles_to_drain() < 64) fastcmd.send(FC_TRIGGER);
    wait_bx(32);
  end

  // One read measured in dropped symbols
  while (fastcmd.cycles_to_drain() < 6000) fastcmd.send(FC_TRIGGER);
  span = test_decoder.dropped_max;
  test_read(MTX_ADDR_FAST_DROPPED, low);
  span = test_decoder.dropped_max - span;

  // Low half then high half across the carry, which falls half a read after
  // the low half ends
  while (test_decoder.dropped_max < 65536 - span - span / 2) begin
    while (fastcmd.cycles_to_drain() < 64) fastcmd.send(FC_TRIGGER);
    wait_bx(32);
  end
  while (fastcmd.cycles_to_drain() < 6000) fastcmd.send(FC_TRIGGER);
  start_count = test_decoder.dropped_min;
  test_read(MTX_ADDR_FAST_DROPPED, low);
  end_count = test_decoder.dropped_max;
  test_read(MTX_ADDR_FAST_DROPPED + 16'd1, high);
  value = longint'({high, low});
  if (value < start_count || value > end_count)
    test_fail($sformatf("FAST_DROPPED read %h while the count ran from %h to %h", value, start_count, end_count));
  if (end_count >= 65536 || test_decoder.dropped_min <= 65536)
    test_fail($sformatf("count %h after the low half and %h after the high half do not straddle the carry",
                        end_count, test_decoder.dropped_min));

  // Low half, another counter's low half, then the high half, which is the
  // other counter's
  test_read(MTX_ADDR_FAST_DROPPED, low);
  test_read(mtx_column_address(0, MTX_HITS), other);
  test_read(MTX_ADDR_FAST_DROPPED + 16'd1, high);
  if (high !== 16'h0000)
    test_fail($sformatf("high half %h after the low half of HITS below 65,536, expected 0", high));

  // The column counters under traffic, then a clear of the bx domain once
  // no dropped symbol is left to count
  mtx_read_column(0, columns);
  if (columns[MTX_HITS] <= 0) test_fail("HITS of column 0 did not count under traffic");
  test_wait_drained();
  mtx_clear_counters(2'b01);
  test_read_counter(MTX_ADDR_FAST_DROPPED, cleared);
  if (cleared != 0) test_fail($sformatf("FAST_DROPPED %0d after the clear, expected 0", cleared));
  stop_tracks();
  test_finish("counter_traffic");
endtask

// =============================================================================
// Peak load with the counters reconciled
// =============================================================================

task automatic test_peak_counters();
  test_start();
  start_random_tracks(0.22);
  wait_bx(3000);
  stop_tracks();
  test_finish("peak_counters");
  mtx_reconcile("peak_counters", 0, 1);
  test_balance("peak_counters", 0, 1, 1);
endtask

// =============================================================================
// Single upsets in one copy of a triplicated register
// =============================================================================

// Counter that must count the upsets of a kind of register
typedef enum int {
  MTX_TO_COLUMN,
  MTX_TO_BX,
  MTX_TO_PERIPHERY
} mtx_upset_counter_e;

function automatic int mtx_column_of_path(string path);
  int start;
  int value;
  start = -1;
  for (int i = 0; i + 9 <= path.len(); i++) begin
    if (path.substr(i, i + 8) == "g_column[") begin
      start = i + 9;
      break;
    end
  end
  if (start < 0) return -1;
  value = 0;
  for (int i = start; i < path.len() && path[i] >= "0" && path[i] <= "9"; i++) value = 10 * value + (path[i] - "0");
  return value;
endfunction

task automatic mtx_read_upsets(output longint columns[int], output longint bx, output longint periphery);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) test_read_counter(mtx_column_address(c, MTX_UPSETS), columns[c]);
  test_read_counter(MTX_ADDR_BX_UPSETS, bx);
  test_read_counter(MTX_ADDR_PER_UPSETS, periphery);
endtask

// One upset of each kind under traffic, each in its own column where the
// column counts it. The scoreboard sees every hit arrive unchanged, no lane
// loses lock, the upset copy agrees again within a scrub walk, and each
// upset is counted exactly once, where the specification puts it.
task automatic test_upset();
  string              names[$];
  string              first_parts[$];
  string              second_parts[$];
  mtx_upset_counter_e counters[$];
  string              fragments[$];
  int                 found[$];
  int                 pick;
  int                 column;
  int                 copy;
  int                 bit_index;
  bit                 used[int];
  bit                 done;
  longint             expected_columns[int];
  longint             expected_bx;
  longint             expected_periphery;
  longint             columns[int];
  longint             bx;
  longint             periphery;
  int                 lock_losses;
  oq_upset_pkg::oq_copy_t copies[3];

  // Kind, path fragments that find it, and its counter
  names        = '{"pixel configuration", "pixel state", "super-pixel control", "token position",
                   "end-of-column write pointer", "end-of-column read pointer", "register file",
                   "fast-command decoder", "fast-command CAL", "fast-command record",
                   "configuration write word", "configuration station value", "bx reset", "bridge, bx side",
                   "bridge, periphery side", "merge node", "trigger matcher", "framer",
                   "periphery internal reset", "periphery port gate", "periphery record flags",
                   "periphery crossing record", "periphery time"};
  first_parts  = '{".u_pixel.u_config.", ".u_pixel.u_state.", ".u_superpixel.u_control.",
                   ".u_token_ring.u_token.", ".u_eoc.", ".u_eoc.", ".u_regfile.", ".u_fastcmd.",
                   ".u_fastcmd.", ".u_fastcmd.", ".u_cfg_master.", ".u_cfg_master.", ".u_bx_reset.",
                   ".u_bridge.", ".u_bridge.", ".u_periphery.u_merge.", ".u_periphery.u_trigger.",
                   ".u_periphery.u_framer.", ".u_periphery.u_run_reset.", ".u_periphery.u_ports_open.",
                   ".u_periphery.u_flags.", ".u_periphery.u_xing.", ".u_periphery.u_now."};
  second_parts = '{"", "", "", "", ".u_write.u_ptr.", ".u_read.u_ptr.", "", "", ".u_cal.", ".u_record.",
                   ".u_write_data.", ".u_station_data.", "", ".u_bx_", ".u_per_", "", "", "", "", "", "",
                   "", ""};
  counters     = '{MTX_TO_COLUMN, MTX_TO_COLUMN, MTX_TO_COLUMN, MTX_TO_COLUMN, MTX_TO_COLUMN,
                   MTX_TO_PERIPHERY, MTX_TO_BX, MTX_TO_BX, MTX_TO_BX, MTX_TO_BX, MTX_TO_BX, MTX_TO_BX,
                   MTX_TO_BX, MTX_TO_BX, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY,
                   MTX_TO_PERIPHERY, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY, MTX_TO_PERIPHERY};

  test_start();
  start_random_tracks(0.1);
  wait_bx(200);
  mtx_clear_counters(2'b11);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) expected_columns[c] = 0;
  expected_bx        = 0;
  expected_periphery = 0;
  lock_losses        = 0;
  foreach (rx[l]) lock_losses -= rx[l].lock_losses;

  foreach (names[k]) begin
    fragments = '{first_parts[k], second_parts[k]};
    oq_upset_pkg::find(fragments, found);

    // Column kinds take a column of their own
    for (int i = found.size() - 1; i >= 0; i--) begin
      column = mtx_column_of_path(oq_upset_pkg::paths[found[i]]);
      if (counters[k] == MTX_TO_COLUMN && used.exists(column)) found.delete(i);
    end
    if (found.size() == 0) begin
      test_fail($sformatf("upset: no %s register found", names[k]));
      continue;
    end
    pick      = found[$urandom_range(found.size() - 1)];
    column    = mtx_column_of_path(oq_upset_pkg::paths[pick]);
    copy      = $urandom_range(2);
    bit_index = $urandom_range(oq_upset_pkg::widths[pick] - 1);

    // Periphery registers are flipped between two edges of their own clock
    if (counters[k] == MTX_TO_PERIPHERY) @(negedge per_clk);
    else @(negedge bx_clk);
    oq_upset_pkg::flip(pick, copy, bit_index, done);
    if (!done) test_fail($sformatf("upset: %s not flipped", oq_upset_pkg::paths[pick]));
    $display("upset: %s, copy %0d bit %0d of %s", names[k], copy, bit_index, oq_upset_pkg::paths[pick]);
    case (counters[k])
      MTX_TO_COLUMN: begin
        expected_columns[column]++;
        used[column] = 1;
      end
      MTX_TO_BX:     expected_bx++;
      default:       expected_periphery++;
    endcase

    // Scrubbed or reloaded within one walk of the stations
    wait_bx(TEST_STATIONS + 4);
    oq_upset_pkg::read(pick, copies);
    if (!oq_upset_pkg::agree(copies))
      test_fail($sformatf("upset: copies of %s still disagree after %0d cycles", oq_upset_pkg::paths[pick],
                          TEST_STATIONS + 4));
  end

  // No lane retrains, as it would after a reset of the framer
  foreach (rx[l]) lock_losses += rx[l].lock_losses;
  if (lock_losses != 0) test_fail($sformatf("upset: lane receivers lost lock %0d times", lock_losses));

  mtx_read_upsets(columns, bx, periphery);
  for (int c = 0; c < TEST_SP_COLUMNS; c++) begin
    if (columns[c] != expected_columns[c])
      test_fail($sformatf("upset: UPSETS of column %0d reads %0d, expected %0d", c, columns[c],
                          expected_columns[c]));
  end
  if (bx != expected_bx) test_fail($sformatf("upset: BX_UPSETS reads %0d, expected %0d", bx, expected_bx));
  if (periphery != expected_periphery)
    test_fail($sformatf("upset: PER_UPSETS reads %0d, expected %0d", periphery, expected_periphery));
  stop_tracks();
  test_finish("upset");
endtask

// One copy of each time-base register of the periphery upset in trigger
// mode: a high bit of the time and of the record's crossing, the record's
// trigger flag and its valid flag. The events are those of a run without
// upsets, and PER_UPSETS counts each flip once.
task automatic trig_upset();
  string                  names[$];
  string                  parts[$];
  int                     bits[$];
  string                  fragments[$];
  int                     found[$];
  int                     copy;
  int                     bit_index;
  bit                     done;
  longint                 unexplained;
  longint                 upsets_start;
  longint                 upsets_end;
  oq_upset_pkg::oq_copy_t copies[3];

  // Bit 12 of the time sits above now_valid, and bit 12 of the crossing
  // below its top bit
  names = '{"time", "crossing", "trigger flag", "record valid flag"};
  parts = '{".u_periphery.u_now.", ".u_periphery.u_xing.", ".u_periphery.u_xing.", ".u_periphery.u_flags."};
  bits  = '{13, oq_pkg::XING_W - 2, 2, 1};

  trig_start(3000);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  test_read_counter(MTX_ADDR_PER_UPSETS, upsets_start);
  start_random_tracks(0.1);
  trig_period = 25;
  wait_bx(600);

  foreach (names[k]) begin
    fragments = '{parts[k]};
    oq_upset_pkg::find(fragments, found);
    if (found.size() != 1) begin
      harness_fail($sformatf("trigger_upset: %0d registers found for %s, expected 1", found.size(), names[k]));
      continue;
    end
    copy = $urandom_range(2);
    @(negedge per_clk);

    // The time and the crossing are moved ahead, which is what makes the
    // sorter's window jump, by the highest of bits 12 to 9 that reads 0
    bit_index = bits[k];
    if (k < 2) begin
      oq_upset_pkg::read(found[0], copies);
      while (bit_index > bits[k] - 3 && copies[copy][bit_index]) bit_index--;
      if (copies[copy][bit_index]) harness_fail($sformatf("trigger_upset: bits 12 to 9 of the %s read 1", names[k]));
    end
    oq_upset_pkg::flip(found[0], copy, bit_index, done);
    if (!done) harness_fail($sformatf("trigger_upset: %s not flipped", names[k]));
    $display("trigger_upset: %s, copy %0d bit %0d of %s at crossing %0d", names[k], copy, bit_index,
             oq_upset_pkg::paths[found[0]], model.next_crossing);
    wait_bx(4);
    oq_upset_pkg::read(found[0], copies);
    if (!oq_upset_pkg::agree(copies))
      harness_fail($sformatf("trigger_upset: copies of %s still disagree", oq_upset_pkg::paths[found[0]]));
    wait_bx(400);
  end

  trig_finish("trigger_upset", unexplained);
  if (unexplained != 0) harness_fail($sformatf("trigger_upset: %0d hits or events missing", unexplained));
  if (trig_board.events_received < 60)
    harness_fail($sformatf("trigger_upset: only %0d events", trig_board.events_received));
  test_read_counter(MTX_ADDR_PER_UPSETS, upsets_end);
  if (upsets_end - upsets_start != names.size())
    harness_fail($sformatf("trigger_upset: PER_UPSETS rose by %0d, expected %0d", upsets_end - upsets_start, names.size()));
endtask

// =============================================================================
// Resets of one domain and the counters
// =============================================================================

// Hits of the packet records written into the end of column of column 0
// while the bx units are out of reset. The lanes do not show when a packet
// was written, and the packet kept in the start queue across a bx reset is
// written, and counted in HITS, after the reset has cleared the counters.
longint mtx_column0_written;
bit     mtx_column0_watching;

// Bx cycles from the end of a bx reset until the start queues are written
// and their late packets are on the lanes, with margin
localparam int MTX_BX_RESET_SETTLE = 400;

// The watch reads nets of the RTL hierarchy, which a gate netlist does not
// have, so a netlist build compiles it as a stop.
task automatic mtx_watch_column0_writes();
`ifdef OQ_GATE_NETLIST
  $fatal(1, "the watch of column 0's end-of-column writes needs the RTL hierarchy");
`else
  oq_pkg::oq_record_t record;
  mtx_column0_written = 0;
  while (mtx_column0_watching) begin
    @(negedge bx_clk);
    record = dut.g_column[0].u_eoc.fifo_wr_data;
    if (!dut.bx_rst_n) mtx_column0_written = 0;
    else if (dut.g_column[0].u_eoc.u_fifo.wr_en && record.kind == oq_pkg::REC_PACKET)
      mtx_column0_written += $countones(record.hitmap);
  end
`endif
endtask

// Counts in both domains, then each reset alone under traffic with the
// counters read in the first access after it. A periphery counter read
// while its access path restarts may return 0, so it is read again later.
// Random traffic pauses around the periphery reset, whose own groups must
// each arrive or be counted in PER_LOST_*.
task automatic test_counter_resets();
  int     pick;
  int     found[$];
  string  fragments[$];
  bit     done;
  longint value;
  longint hits_before;
  longint hits_after;
  longint columns[MTX_COLUMN_COUNTERS];
  int     reset_at;
  int     first;
  int     last;
  longint overflow[2];
  longint gaps[2];
  longint per_lost[2];
  longint late_from[int];
  longint late_before[int];
  longint late_after[int];
  longint written_before;
  longint expected;

  test_start();
  start_random_tracks(0.1);
  wait_bx(300);

  // One bx and one periphery upset
  fragments = '{".u_regfile."};
  oq_upset_pkg::find(fragments, found);
  @(negedge bx_clk);
  if (found.size() > 0) oq_upset_pkg::flip(found[0], 1, 0, done);
  fragments = '{".u_eoc.", ".u_read.u_ptr."};
  oq_upset_pkg::find(fragments, found);
  if (found.size() > 0) oq_upset_pkg::flip(found[0], 2, 0, done);
  if (found.size() == 0) test_fail("counter_resets: no register to upset");
  wait_bx(20);
  test_read_counter(MTX_ADDR_BX_UPSETS, value);
  if (value != 1) test_fail($sformatf("counter_resets: BX_UPSETS %0d before the resets, expected 1", value));
  test_read_counter(MTX_ADDR_PER_UPSETS, value);
  if (value != 1) test_fail($sformatf("counter_resets: PER_UPSETS %0d before the resets, expected 1", value));

  // Periphery reset alone
  test_read_counter(mtx_column_address(0, MTX_HITS), hits_before);
  test_read_counter_pair(TEST_ADDR_TOTAL_OVERFLOW, overflow[0], overflow[1]);
  gaps = '{0, 0};
  foreach (scoreboard.gap_packets[c]) begin
    gaps[0] += scoreboard.gap_packets[c];
    gaps[1] += scoreboard.gap_hits[c];
  end
  stop_tracks();
  wait_bx(TEST_PER_QUIET);
  test_start_span();
  first    = model.hits.size();
  reset_at = test_crossing + 20;
  test_per_reset_groups(reset_at);
  wait_bx(reset_at - test_crossing);
  mtx_late_packets(late_from);
  per_reset(3);
  test_epoch_restart_due = 1;
  test_read_counter(MTX_ADDR_PER_UPSETS, value);
  if (value != 0) test_fail($sformatf("counter_resets: PER_UPSETS %0d in the first access after the periphery reset", value));

  // Traffic resumes before the other reads, because the receivers' lane
  // merge orders labels only within half their range
  test_wait_periphery_ready("counter_resets");
  last = model.hits.size();
  start_random_tracks(0.1);
  test_read_counter(MTX_ADDR_BX_UPSETS, value);
  if (value != 1) test_fail($sformatf("counter_resets: BX_UPSETS %0d after the periphery reset, expected 1", value));
  test_read_counter(mtx_column_address(0, MTX_HITS), hits_after);
  if (hits_after < hits_before)
    test_fail($sformatf("counter_resets: HITS of column 0 fell from %0d to %0d across the periphery reset",
                        hits_before, hits_after));
  wait_bx(400);
  test_read_counter(MTX_ADDR_PER_UPSETS, value);
  if (value != 0) test_fail($sformatf("counter_resets: PER_UPSETS %0d after the periphery reset, expected 0", value));
  test_check_span("counter_resets");
  test_per_reset_balance("counter_resets", first, last, overflow, gaps, per_lost);

  // A new periphery upset, then the bx reset alone with hits in flight.
  // New hits wait until the first access has read the counters. The reset
  // clears the bx counters, and the packet of column 0 that reached its end
  // of column in the crossing before the reset waits in the start queue and
  // is counted in HITS when it is written after the reset. LATE_PACKETS is a
  // periphery counter and counts that packet too when it reaches the sorter
  // after the new time base. The first access waits until both have settled.
  oq_upset_pkg::find(fragments, found);
  @(negedge bx_clk);
  if (found.size() > 0) oq_upset_pkg::flip(found[0], 0, 1, done);
  wait_bx(20);
  mtx_column0_watching = 1;
  fork
    mtx_watch_column0_writes();
  join_none
  stop_tracks();
  bx_reset(4);
  mtx_forget_configuration();
  @(posedge bx_units_rst_n);
  wait_bx(MTX_BX_RESET_SETTLE);
  written_before = mtx_column0_written;
  mtx_late_packets(late_before);
  mtx_read_column(0, columns);
  mtx_late_packets(late_after);
  mtx_column0_watching = 0;
  if (mtx_column0_written != written_before || late_after[0] != late_before[0])
    test_fail($sformatf("counter_resets: column 0 still wrote %0d hits and sent %0d late packets during the first access",
                        mtx_column0_written - written_before, late_after[0] - late_before[0]));
  foreach (columns[k]) begin
    expected = (k == MTX_HITS) ? written_before : (k == MTX_LATE_PACKETS) ? late_before[0] - late_from[0] : 0;
    if (columns[k] != expected)
      test_fail($sformatf("counter_resets: column 0 counter %0d reads %0d in the first access after the bx reset, expected %0d",
                          k, columns[k], expected));
  end
  $display("counter_resets: column 0 wrote %0d hits after the bx reset, %0d late packets since the periphery reset",
           written_before, late_before[0] - late_from[0]);
  test_read_counter(MTX_ADDR_BX_UPSETS, value);
  if (value != 0) test_fail($sformatf("counter_resets: BX_UPSETS %0d after the bx reset", value));
  fastcmd.send_sync(8);
  start_random_tracks(0.1);
  wait_bx(400);
  test_read_counter(MTX_ADDR_PER_UPSETS, value);
  if (value != 1) test_fail($sformatf("counter_resets: PER_UPSETS %0d after the bx reset, expected 1 kept", value));
  stop_tracks();
  test_finish("counter_resets");
endtask

// =============================================================================
// Dispatch
// =============================================================================

// One static method per test, so that Verilator compiles each test as a
// function of its own and not into the process that dispatches
class matrix_tests;

  static task automatic matrix_config(bit every_station);
    test_matrix_config(every_station);
  endtask

  static task automatic mask();
    test_mask();
  endtask

  static task automatic test_pulse();
    test_test_pulse();
  endtask

  static task automatic counter_traffic();
    test_counter_traffic();
  endtask

  static task automatic peak_counters();
    test_peak_counters();
  endtask

  static task automatic upset();
    test_upset();
  endtask

  static task automatic counter_resets();
    test_counter_resets();
  endtask

endclass

task automatic run_matrix_test(input string name, output bit known);
  known = 1;
  case (name)
    "matrix_config":        matrix_tests::matrix_config(1);
    "matrix_config_sample": matrix_tests::matrix_config(0);
    "mask":                 matrix_tests::mask();
    "test_pulse":           matrix_tests::test_pulse();
    "counter_traffic":      matrix_tests::counter_traffic();
    "peak_counters":        matrix_tests::peak_counters();
    "upset":                matrix_tests::upset();
    "counter_resets":       matrix_tests::counter_resets();
    default:                known = 0;
  endcase
endtask
