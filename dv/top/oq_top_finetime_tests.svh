// =============================================================================
// oq_top_finetime_tests.svh : directed fine-time tests of the top level
// =============================================================================

localparam logic [15:0] FT_ADDR_FORMAT = 16'h0009;

localparam int FT_RATE        = 10;
localparam int FT_CHANGES     = 6;
localparam int FT_PERIOD_MIN  = 700;
localparam int FT_PERIOD_MAX  = 1200;
localparam int FT_PRINTS      = 20;

// The bridge copy has no latency in the specification, and the framer takes
// a new FINE_TIME at the next crossing boundary after it. Both are taken to
// end within TRIG_SETTLE crossings of the end of the write, which is a
// generous choice and not a figure of the specification.
localparam int FT_SETTLE = TRIG_SETTLE;

// =============================================================================
// State
// =============================================================================

// A change of FINE_TIME as the framer must take it. The framer can give the
// new value to no crossing or event that it took before crossing first, and
// gives it to every one that it takes from crossing settled on.
typedef struct {
  int    value;
  int    first;
  int    settled;
  string cause;
} ft_change_t;

// A crossing or event with packets, named by its crossing or its trigger
// crossing, with the crossing at which it was seen complete and the
// earliest crossing at which the framer can have taken it
typedef struct {
  int crossing;
  int format;
  int received;
  int earliest;
  int lane;
} ft_item_t;

int         ft_initial;
int         ft_value_now;
ft_change_t ft_changes[$];
int         ft_bx_resets[$];
int         ft_seen[int];
int         ft_received[int][$];
int         ft_crossing[int][$];
int         ft_prints;

// Expected fine time of a directed hit, by its index in test_hits
int         ft_fine_of[int];

// TDC values that a test puts on a pixel's port, kept by the crossing before
// the one that shows them
int         ft_present_pixel[int][$];
int         ft_present_value[int][$];

// The harness queues the TDC value of each rise of the crossing just driven
// for the next one. A value that a test gives replaces the drawn one of a
// rise, in the model as well, or is queued for a pixel without a rise.
always @(posedge bx_clk) begin
  int  pixel;
  bit  found;
  if (env_ready && ft_present_pixel.exists(driven_crossing)) begin
    for (int i = 0; i < ft_present_pixel[driven_crossing].size(); i++) begin
      pixel = ft_present_pixel[driven_crossing][i];
      found = 0;
      foreach (tdc_pixels[k]) begin
        if (tdc_pixels[k] != pixel) continue;
        tdc_values[k] = ft_present_value[driven_crossing][i];
        found         = 1;
      end
      if (found) begin
        model.rise_fine[model.edge_key(pixel, driven_crossing)] = ft_present_value[driven_crossing][i];
      end else begin
        tdc_pixels.push_back(pixel);
        tdc_values.push_back(ft_present_value[driven_crossing][i]);
      end
    end
    ft_present_pixel.delete(driven_crossing);
    ft_present_value.delete(driven_crossing);
  end
end

// The target takes a data word at the fifth or sixth bx edge after the SCL
// fall that ends its last bit, about one SCL period before the harness sees
// the acknowledge and tells the model. These tests give the model the new
// FINE_TIME at that fall, so that a crossing that the framer starts in
// between is not taken for an early change.
bit ft_take_early;
int ft_format_fall;

always @(negedge scl) begin
  if (ft_take_early && snoop_count >= 4 && snoop_count % 2 == 0 && snoop_bits == 8 && snoop_ours && snoop_write &&
      snoop_addr == FT_ADDR_FORMAT) begin
    ft_format_fall = model.next_crossing;
    model.set_format(snoop_byte[0]);
  end
end

// Crossing of the model at which each lane crossing or event was seen whole,
// and the crossing that it names. Labels repeat every 16,384 crossings, and
// the newest crossing with its key is the one named when it arrives.
always @(posedge bx_clk) begin
  int key;
  if (env_ready) begin
    foreach (rx[lane]) begin
      if (!ft_seen.exists(lane)) ft_seen[lane] = 0;
      while (ft_seen[lane] < rx[lane].done.size()) begin
        key = rx[lane].done[ft_seen[lane]].epoch * LABEL_MOD + rx[lane].done[ft_seen[lane]].label;
        ft_received[lane].push_back(model.next_crossing);
        ft_crossing[lane].push_back(model.crossings_of_key.exists(key) ? model.crossings_of_key[key][$] :
                                                                          NO_CROSSING);
        ft_seen[lane]++;
      end
    end
  end
end

// =============================================================================
// Shared tasks
// =============================================================================

class finetime_tasks;

  static function automatic void ft_fail(string message);
    if (ft_prints < FT_PRINTS) test_fail(message);
    else test_errors++;
    if (ft_prints == FT_PRINTS) $display("finetime: further failures counted, not printed");
    ft_prints++;
  endfunction

  // Crossing of the model of an internal crossing of the running time base
  static function automatic int ft_global(int internal);
    return model.next_crossing - model.next_internal + internal;
  endfunction

  static function automatic void ft_begin(int initial_value);
    ft_initial   = initial_value;
    ft_value_now = initial_value;
    ft_changes.delete();
    ft_bx_resets.delete();
    ft_fine_of.delete();
    ft_prints     = 0;
    ft_take_early = 1;
  endfunction

  // A write of the same value changes nothing and is not listed
  static function automatic void ft_note_change(int value, int first, int settled, string cause);
    ft_change_t change;
    if (value == ft_value_now) return;
    change.value    = value;
    change.first    = first;
    change.settled  = settled;
    change.cause    = cause;
    ft_changes.push_back(change);
    ft_value_now = value;
    $display("finetime: FINE_TIME %0d by %s, not before crossing %0d, in force by crossing %0d", value, cause,
             first, settled);
  endfunction

  static task automatic ft_write_format(int value);
    ft_format_fall = NO_CROSSING;
    test_write(FT_ADDR_FORMAT, 16'(value));
    if (ft_format_fall == NO_CROSSING) test_fail("no SCL fall seen at the end of the FORMAT data word");
    ft_note_change(value, ft_format_fall, model.next_crossing + FT_SETTLE, "a write");
  endtask

  // Value on the TDC port of a pixel during a crossing of the model
  static function automatic void ft_present(int pixel, int crossing, int value);
    if (crossing - 1 <= driven_crossing) begin
      test_fail($sformatf("TDC value for pixel %0d at crossing %0d asked too late", pixel, crossing));
      return;
    end
    ft_present_pixel[crossing - 1].push_back(pixel);
    ft_present_value[crossing - 1].push_back(value);
  endfunction

  static function automatic int ft_value(int index);
    return (index < 0) ? ft_initial : ft_changes[index].value;
  endfunction

  // Newest change that a crossing taken at the given crossing must show,
  // and newest one that it may show
  static function automatic int ft_settled_index(int taken);
    int index;
    index = -1;
    foreach (ft_changes[k]) if (ft_changes[k].settled <= taken) index = k;
    return index;
  endfunction

  static function automatic int ft_started_index(int taken);
    int index;
    index = -1;
    foreach (ft_changes[k]) if (ft_changes[k].first <= taken) index = k;
    return index;
  endfunction

  // A crossing leaves the sorter no earlier than a sort window after it,
  // unless a bx reset drains it sooner
  static function automatic int ft_earliest(int crossing);
    foreach (ft_bx_resets[i]) begin
      if (ft_bx_resets[i] > crossing && ft_bx_resets[i] <= crossing + TEST_WINDOW) return crossing;
    end
    return crossing + TEST_WINDOW;
  endfunction

  // Crossings or events with packets, in ascending crossing, and the late
  // crossings apart. An event is complete no earlier than the release of the
  // last crossing of its window.
  static function automatic void ft_collect(bit events, ref ft_item_t items[$], ref ft_item_t late[$]);
    oq_rx_crossing unit;
    ft_item_t      item;
    int            index;
    items.delete();
    late.delete();
    foreach (rx[lane]) begin
      foreach (rx[lane].done[i]) begin
        unit = rx[lane].done[i];
        if (unit.gap || unit.format < 0 || unit.is_event != events) continue;
        if (i >= ft_received[lane].size()) continue;
        item.crossing = ft_crossing[lane][i];
        if (item.crossing == NO_CROSSING) continue;
        item.format   = unit.format;
        item.received = ft_received[lane][i];
        item.lane     = lane;
        if (events) begin
          if (trig_board == null || !trig_board.by_crossing.exists(item.crossing)) continue;
          index         = trig_board.by_crossing[item.crossing];
          item.earliest = trig_board.triggers[index].first + trig_board.triggers[index].width - 1 + TEST_WINDOW;
        end else begin
          item.earliest = unit.late ? item.crossing : ft_earliest(item.crossing);
        end
        if (unit.late) late.push_back(item);
        else items.push_back(item);
      end
    end
    items.sort(entry) with (entry.crossing);
  endfunction

  // Walks the crossings or events in the receivers' merged order. The
  // format may change only to the value of the next change, which counts
  // as that change being seen. Each crossing must show a change that had
  // started when the crossing was received, and every change in force by
  // the earliest crossing at which the framer can have taken it.
  static function automatic void ft_check_formats(string what, bit events, bit every_change);
    ft_item_t items[$];
    ft_item_t late[$];
    int       step;
    int       low;
    int       high;
    int       seen;
    int       counts[2];
    string    kind;

    kind = events ? "event" : "crossing";
    ft_collect(events, items, late);
    step   = -1;
    seen   = 0;
    counts = '{0, 0};
    foreach (items[i]) begin
      counts[items[i].format]++;
      if (items[i].format != ft_value(step)) begin
        if (step + 1 < ft_changes.size() && items[i].format == ft_value(step + 1)) begin
          step++;
          seen++;
          $display("%s: FINE_TIME %0d by %s seen from the %s of crossing %0d on lane %0d, received at crossing %0d%s",
                   what, ft_value(step), ft_changes[step].cause, kind, items[i].crossing, items[i].lane,
                   items[i].received,
                   (i > 0) ? $sformatf(", after crossing %0d", items[i-1].crossing) : "");
        end else begin
          ft_fail($sformatf("%s: %s of crossing %0d on lane %0d has FINE_TIME %0d, after change %0d of %0d to %0d",
                            what, kind, items[i].crossing, items[i].lane, items[i].format, step + 1,
                            ft_changes.size(), ft_value(step)));
          continue;
        end
      end
      low  = ft_settled_index(items[i].earliest);
      high = ft_started_index(items[i].received);
      if (step < low)
        ft_fail($sformatf("%s: %s of crossing %0d on lane %0d, taken at crossing %0d or later, has FINE_TIME %0d, but %s set %0d in force by crossing %0d",
                          what, kind, items[i].crossing, items[i].lane, items[i].earliest, items[i].format,
                          ft_changes[low].cause, ft_value(low), ft_changes[low].settled));
      if (step > high)
        ft_fail($sformatf("%s: %s of crossing %0d on lane %0d, received at crossing %0d, has FINE_TIME %0d of %s, which acts from crossing %0d",
                          what, kind, items[i].crossing, items[i].lane, items[i].received, items[i].format,
                          ft_changes[step].cause, ft_changes[step].first));
    end
    $display("%s: %0d %ss with packets in merged order, %0d with PACKET and %0d with PACKET_FT tokens, %0d of %0d changes seen",
             what, items.size(), kind, counts[0], counts[1], seen, ft_changes.size());
    if (every_change && seen != ft_changes.size())
      ft_fail($sformatf("%s: %0d of %0d changes of FINE_TIME seen in the %ss", what, seen, ft_changes.size(), kind));

    // A late crossing takes the value in use when it reaches the framer
    foreach (late[i]) begin
      low  = ft_settled_index(late[i].earliest);
      high = ft_started_index(late[i].received);
      if (!ft_allowed(late[i].format, low, high))
        ft_fail($sformatf("%s: late crossing %0d on lane %0d, received at crossing %0d, has FINE_TIME %0d", what,
                          late[i].crossing, late[i].lane, late[i].received, late[i].format));
    end
  endfunction

  static function automatic bit ft_allowed(int value, int low, int high);
    for (int k = low; k <= high; k++) if (ft_value(k) == value) return 1;
    return 0;
  endfunction

  static function automatic longint ft_packets(bit with_fine);
    longint count;
    count = 0;
    foreach (rx[lane]) count += with_fine ? rx[lane].packets_ft : rx[lane].packets_received - rx[lane].packets_ft;
    return count;
  endfunction

  // Every directed hit with an expected fine time arrives once in a
  // PACKET_FT token with that value
  static function automatic void ft_check_fine(string what);
    int            row;
    int            col;
    int            slot;
    int            checked[int];
    longint        key;
    oq_rx_crossing unit;
    oq_rx_packet   packet;

    foreach (rx[lane]) begin
      foreach (rx[lane].done[i]) begin
        unit = rx[lane].done[i];
        if (unit.gap) continue;
        foreach (unit.packets[j]) begin
          packet = unit.packets[j];
          slot   = 0;
          for (int p = 0; p < TEST_HITMAP_W; p++) begin
            if (!packet.hitmap[p]) continue;
            test_pixel_of(packet.column, packet.station, p, row, col);
            foreach (ft_fine_of[h]) begin
              if (test_hits[h].row != row || test_hits[h].col != col) continue;
              key = test_key(test_hits[h].generation, test_hits[h].crossing);
              if (!test_times.exists(key)) continue;
              if (test_times[key].label != unit.label || test_times[key].epoch != unit.epoch) continue;
              checked[h] = checked.exists(h) ? checked[h] + 1 : 1;
              if (!packet.has_fine)
                ft_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d sent in a PACKET token", what, row, col,
                                  test_hits[h].crossing));
              else if (slot >= packet.fine.size() || packet.fine[slot] != ft_fine_of[h])
                ft_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d has fine time %0d, expected %0d", what, row,
                                  col, test_hits[h].crossing,
                                  (slot < packet.fine.size()) ? packet.fine[slot] : -1, ft_fine_of[h]));
            end
            slot++;
          end
        end
      end
    end
    foreach (ft_fine_of[h]) begin
      if (test_hits[h].must && !checked.exists(h))
        ft_fail($sformatf("%s: pixel (%0d,%0d) of crossing %0d, fine time %0d expected, not delivered", what,
                          test_hits[h].row, test_hits[h].col, test_hits[h].crossing, ft_fine_of[h]));
    end
    $display("%s: fine time of %0d directed hits compared", what, checked.num());
  endfunction

  // A directed hit and the fine time that the TDC presents in the crossing
  // after its edge. The expected fine time is the one given, which differs
  // from the presented value for a hit that must not take it.
  static task automatic ft_hit(int row, int col, int ahead, int tot, bit must, int presented, int expected);
    int pixel;
    pixel = row * TEST_COLS + col;
    ft_present(pixel, ft_global(test_crossing + ahead + 1), presented);
    test_hit(row, col, ahead, tot, must);
    if (expected >= 0) ft_fine_of[test_hits.size() - 1] = expected;
  endtask

  // Whole-matrix balance across periphery resets with traffic running. The
  // hits that a reset excuses may be missing without a count, and a hit
  // flushed from an end of column is counted both in OVERFLOW_HITS and in
  // PER_LOST_HITS, so the counted losses may exceed the missing hits by at
  // most the overflow.
  static task automatic ft_reset_balance(string what);
    test_totals_t totals;
    longint       sent;
    longint       delivered;
    longint       excused;
    longint       unexcused;
    longint       reset_excused;
    longint       counted;
    longint       missing;
    test_balanced = 1;
    scoreboard.hit_balance(0, model.next_crossing, sent, delivered, excused, unexcused, reset_excused);
    test_read_totals(0, totals);
    counted = totals.lost_hits + totals.overflow_hits + totals.per_lost_hits;
    missing = sent - delivered;
    $display("%s: loss balance of the whole matrix (bound, chip-wide totals)", what);
    $display("  hits sent %0d, delivered %0d, missing %0d (%0d excused by a reset)", sent, delivered, missing,
             reset_excused);
    $display("  TOTAL_LOST_HITS %0d, TOTAL_OVERFLOW_HITS %0d, PER_LOST_HITS %0d, counted %0d", totals.lost_hits,
             totals.overflow_hits, totals.per_lost_hits, counted);
    if (totals.truncated_packets != 0)
      test_fail($sformatf("%s: TRUNCATED_PACKETS %0d in triggerless mode", what, totals.truncated_packets));
    if (missing - reset_excused > counted)
      test_fail($sformatf("%s: %0d missing hits without a reset excuse, %0d counted as lost", what,
                          missing - reset_excused, counted));
    if (counted > missing + totals.overflow_hits)
      test_fail($sformatf("%s: %0d hits counted as lost, %0d missing and %0d overflow", what, counted, missing,
                          totals.overflow_hits));
  endtask
endclass

// =============================================================================
// Toggles under traffic
// =============================================================================

// FINE_TIME set and cleared under random traffic, with one write that
// repeats the value in use
task automatic ft_toggle();
  string what;
  what = "ft_toggle";
  test_start();
  finetime_tasks::ft_begin(0);
  tracks.pileup_fraction = 0.05;
  start_random_tracks(real'(FT_RATE) / 100.0);
  wait_bx(TEST_WINDOW + 100);
  for (int i = 0; i < FT_CHANGES; i++) begin
    finetime_tasks::ft_write_format((i + 1) % 2);
    if (i == 2) begin
      wait_bx(100);
      finetime_tasks::ft_write_format((i + 1) % 2);
    end
    wait_bx($urandom_range(FT_PERIOD_MAX, FT_PERIOD_MIN));
  end
  wait_bx(TEST_WINDOW);
  test_finish(what);
  finetime_tasks::ft_check_formats(what, 0, 1);
  if (finetime_tasks::ft_packets(0) == 0 || finetime_tasks::ft_packets(1) == 0)
    test_fail($sformatf("%s: %0d PACKET and %0d PACKET_FT tokens, both kinds expected", what,
                        finetime_tasks::ft_packets(0), finetime_tasks::ft_packets(1)));
  test_balance(what, 0, 1);
endtask

// The same in trigger-matched mode, where the format holds for whole events
task automatic ft_toggle_trigger();
  string  what;
  longint unexplained;
  what = "ft_toggle_trigger";
  trig_start(FT_CHANGES * FT_PERIOD_MAX + 6000);
  finetime_tasks::ft_begin(0);
  trig_set_latency(100, 4);
  trig_set_mode(1);
  wait_bx(TRIG_SETTLE);
  start_random_tracks(real'(FT_RATE) / 100.0);
  trig_period = 30;
  wait_bx(TEST_WINDOW + 100);
  for (int i = 0; i < FT_CHANGES; i++) begin
    finetime_tasks::ft_write_format((i + 1) % 2);
    wait_bx($urandom_range(FT_PERIOD_MAX, FT_PERIOD_MIN));
  end
  wait_bx(TEST_WINDOW);
  trig_finish(what, unexplained);
  if (unexplained != 0) harness_fail($sformatf("%s: %0d hits or events missing", what, unexplained));
  finetime_tasks::ft_check_formats(what, 1, 1);
  finetime_tasks::ft_check_formats(what, 0, 0);
  if (finetime_tasks::ft_packets(0) == 0 || finetime_tasks::ft_packets(1) == 0)
    harness_fail($sformatf("%s: %0d PACKET and %0d PACKET_FT tokens, both kinds expected", what,
                           finetime_tasks::ft_packets(0), finetime_tasks::ft_packets(1)));

  // trig_finish has balanced the hits against the counters
  test_balanced = 1;
endtask

// =============================================================================
// Busy pixels
// =============================================================================

// In each super-pixel two groups with a ToT of 15 hold both packet slots,
// and a third group waits. A pixel of the first slot and the pixel of the
// waiting group rise again while busy, with another value on their TDC in
// the crossing after. Each must keep the fine time of its first hit, and
// each lost edge must be counted in LOST_HITS of its column.
task automatic ft_busy_round(int round, ref int lost[int]);
  int row;
  int col;
  int station;
  int start;
  int first_fine;
  int second_fine;
  int pixels[4];
  pixels = '{0, TEST_HITMAP_W / 2 - 1, TEST_HITMAP_W / 2, TEST_HITMAP_W - 1};
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    station = (2 * column + round) % TEST_STATIONS;
    start   = 10 + 2 * column;

    test_pixel_of(column, station, pixels[0], row, col);
    finetime_tasks::ft_hit(row, col, start, TOT_MAX, 1, $urandom_range(15), -1);
    test_pixel_of(column, station, pixels[2], row, col);
    finetime_tasks::ft_hit(row, col, start + 1, TOT_MAX, 1, $urandom_range(15), -1);

    // Pixel of the first slot, and its second edge while the slot fills
    test_pixel_of(column, station, pixels[1], row, col);
    first_fine  = $urandom_range(15);
    second_fine = (first_fine + $urandom_range(15, 1)) % 16;
    finetime_tasks::ft_hit(row, col, start, 2, 1, first_fine, first_fine);
    finetime_tasks::ft_hit(row, col, start + 4, 3, 0, second_fine, -1);

    // Pixel of the waiting group, and its second edge while it waits
    test_pixel_of(column, station, pixels[3], row, col);
    first_fine  = $urandom_range(15);
    second_fine = (first_fine + $urandom_range(15, 1)) % 16;
    finetime_tasks::ft_hit(row, col, start + 2, 2, 1, first_fine, first_fine);
    finetime_tasks::ft_hit(row, col, start + 6, 3, 0, second_fine, -1);

    lost[column] = lost.exists(column) ? lost[column] + 2 : 2;
  end
  wait_bx(TEST_DRAIN);
endtask

task automatic ft_busy();
  string  what;
  int     lost[int];
  int     first;
  int     missing;
  longint counted;
  what = "ft_busy";
  test_start();
  test_exclusive = 1;
  finetime_tasks::ft_begin(0);
  finetime_tasks::ft_write_format(1);
  wait_bx(FT_SETTLE);
  first = test_hits.size();
  for (int round = 0; round < 2; round++) ft_busy_round(round, lost);
  test_finish(what);
  finetime_tasks::ft_check_fine(what);

  // The second edges must be lost, and counted in their columns
  missing = 0;
  for (int h = first; h < test_hits.size(); h++) begin
    if (test_hits[h].must) continue;
    if (test_hits[h].seen != 0)
      test_fail($sformatf("%s: second edge of pixel (%0d,%0d) at crossing %0d delivered", what, test_hits[h].row,
                          test_hits[h].col, test_hits[h].crossing));
    else missing++;
  end
  foreach (lost[column]) begin
    test_read_counter(mtx_column_address(column, MTX_LOST_HITS), counted);
    if (counted != lost[column])
      test_fail($sformatf("%s: LOST_HITS of column %0d reads %0d, %0d edges on busy pixels", what, column, counted,
                          lost[column]));
  end
  $display("%s: %0d second edges on busy pixels missing from the lanes", what, missing);
  finetime_tasks::ft_check_formats(what, 0, 1);
  test_balance(what, 0, 1);
endtask

// =============================================================================
// Test pulses
// =============================================================================

// One station per column with test pulses enabled on six pixels and one of
// them masked. The pulse alone hits four of them, and a discriminator edge
// meets the pulse on two. A pixel without the enable gets an edge of its
// own in the same crossing. Every pixel presents a nonzero TDC value in the
// crossing after the pulse starts.
task automatic ft_pulse_sequence(int delay, int count, int width, int period);
  int          acted;
  int          first;
  int          crossing;
  int          station;
  int          pixel;
  int          row;
  int          col;
  int          fine;
  int          role;
  test_hit_t   hit;
  mtx_pulse_registers(delay, count, width, period);
  mtx_send_cal(-1, acted);
  first = acted + 3 + delay;
  $display("ft_pulse: CAL at crossing %0d, pulses from crossing %0d, %0d of width %0d every %0d", acted, first,
           count, width, period);
  if (first - test_crossing < 4) test_fail($sformatf("ft_pulse: first pulse at crossing %0d is too close", first));

  for (int k = 0; k < count; k++) begin
    crossing = first + k * period;
    for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
      station = (3 * column) % TEST_STATIONS;
      for (int p = 0; p < 8; p++) begin
        role = (p + column) % 8;
        test_pixel_of(column, station, p, row, col);
        pixel = row * TEST_COLS + col;
        fine  = $urandom_range(15, 1);
        if (role < 4) begin
          finetime_tasks::ft_present(pixel, finetime_tasks::ft_global(crossing + 1), fine);
          hit.row        = row;
          hit.col        = col;
          hit.generation = test_generation;
          hit.crossing   = crossing;
          hit.tot        = (width > TOT_MAX) ? TOT_MAX : width;
          hit.must       = 1;
          hit.seen       = 0;
          test_hits.push_back(hit);
          ft_fine_of[test_hits.size() - 1] = 0;
          model.add_internal_hit(pixel, finetime_tasks::ft_global(crossing), width, 0);
        end else if (role < 7) begin
          // Edges that meet the pulse, and one on a pixel without the enable
          finetime_tasks::ft_hit(row, col, crossing - test_crossing, width + role - 4, 1, fine, fine);
        end else begin
          finetime_tasks::ft_present(pixel, finetime_tasks::ft_global(crossing + 1), fine);
        end
      end
    end
  end
  wait_bx(first + count * period + TEST_DRAIN - test_crossing);
endtask

task automatic ft_pulse();
  string       what;
  logic [15:0] enable;
  logic [15:0] mask;
  int          role;
  what = "ft_pulse";
  test_start();
  test_exclusive = 1;
  finetime_tasks::ft_begin(0);
  finetime_tasks::ft_write_format(1);

  // Roles 0 to 3 pulse alone, 4 and 5 meet an edge, 6 has no enable and 7
  // is masked
  for (int column = 0; column < TEST_SP_COLUMNS; column++) begin
    enable = '0;
    mask   = '0;
    for (int p = 0; p < 8; p++) begin
      role = (p + column) % 8;
      if (role != 6) enable[p] = 1'b1;
      if (role == 7) mask[p] = 1'b1;
    end
    mtx_write_station(column, (3 * column) % TEST_STATIONS, mask, enable);
  end
  wait_bx(MTX_CFG_SETTLE);

  ft_pulse_sequence(40, 3, 4, 40);
  ft_pulse_sequence(30, 2, 2, 30);
  test_finish(what);
  finetime_tasks::ft_check_fine(what);
  finetime_tasks::ft_check_formats(what, 0, 1);
  test_balance(what, 0, 1);
endtask

// =============================================================================
// Resets of one domain
// =============================================================================

localparam int FT_PER_RESETS[2] = '{3, 40};

// Periphery resets under traffic with FINE_TIME set. The first access after
// the first reset reads FORMAT and after the second writes it again. The
// periphery copies the image again, and every crossing must keep PACKET_FT.
task automatic ft_per_reset();
  string what;
  int    reset_at;
  what = "ft_per_reset";
  test_start();
  finetime_tasks::ft_begin(0);
  finetime_tasks::ft_write_format(1);
  wait_bx(FT_SETTLE);
  start_random_tracks(real'(FT_RATE) / 100.0);
  wait_bx(TEST_WINDOW + 300);

  foreach (FT_PER_RESETS[i]) begin
    reset_at = model.next_crossing;
    per_reset(FT_PER_RESETS[i]);
    test_epoch_restart_due = 1;
    if (i == 0) test_expect_reg(FT_ADDR_FORMAT, 16'h0001, $sformatf("%s, first access after the reset", what));
    else finetime_tasks::ft_write_format(1);
    test_wait_periphery_ready(what);
    test_expect_reg(FT_ADDR_FORMAT, 16'h0001, $sformatf("%s, after periphery ready", what));

    // Records of crossings before the periphery's first crossing record are
    // dropped and counted in PER_LOST_*
    model.mark_recent_at_risk(model.next_crossing - reset_at);
    wait_bx(TEST_WINDOW + 600);
  end
  test_finish(what);
  finetime_tasks::ft_check_formats(what, 0, 1);
  if (finetime_tasks::ft_packets(0) != 0)
    test_fail($sformatf("%s: %0d PACKET tokens with FINE_TIME set", what, finetime_tasks::ft_packets(0)));
  finetime_tasks::ft_reset_balance(what);
endtask

// A bx reset under traffic with FINE_TIME set. FORMAT reads 0 in the first
// access after it, the lanes carry PACKET tokens from the new image on, and
// PACKET_FT again once FORMAT is written.
task automatic ft_bx_reset();
  string what;
  int    reset_at;
  what = "ft_bx_reset";
  test_start();
  finetime_tasks::ft_begin(0);
  finetime_tasks::ft_write_format(1);
  wait_bx(FT_SETTLE);
  start_random_tracks(real'(FT_RATE) / 100.0);
  wait_bx(TEST_WINDOW + 300);

  fastcmd.send_sync(8);
  reset_at = model.next_crossing;
  bx_reset(5);
  finetime_tasks::ft_note_change(0, reset_at, model.next_crossing + FT_SETTLE, "the bx reset");
  ft_bx_resets.push_back(reset_at);
  @(posedge bx_units_rst_n);
  test_expect_reg(FT_ADDR_FORMAT, 16'h0000, $sformatf("%s, first access after the reset", what));

  wait_bx(TEST_WINDOW + 800);
  finetime_tasks::ft_write_format(1);
  wait_bx(TEST_WINDOW + 600);
  test_finish(what);
  finetime_tasks::ft_check_formats(what, 0, 1);
  test_balance(what, model.bx_reset_crossing, 1);
endtask

// =============================================================================
// Dispatch
// =============================================================================

class finetime_tests;

  static task automatic toggle();
    ft_toggle();
  endtask

  static task automatic toggle_trigger();
    ft_toggle_trigger();
  endtask

  static task automatic busy();
    ft_busy();
  endtask

  static task automatic pulse();
    ft_pulse();
  endtask

  static task automatic per_reset();
    ft_per_reset();
  endtask

  static task automatic bx_reset();
    ft_bx_reset();
  endtask

endclass

function automatic bit ft_test_known(string name);
  return name inside {"ft_toggle", "ft_toggle_trigger", "ft_busy", "ft_pulse", "ft_per_reset", "ft_bx_reset"};
endfunction

task automatic run_ft_test(string name);
  case (name)
    "ft_toggle":         finetime_tests::toggle();
    "ft_toggle_trigger": finetime_tests::toggle_trigger();
    "ft_busy":           finetime_tests::busy();
    "ft_pulse":          finetime_tests::pulse();
    "ft_per_reset":      finetime_tests::per_reset();
    "ft_bx_reset":       finetime_tests::bx_reset();
    default:             harness_fail($sformatf("unknown test %s", name));
  endcase
endtask
