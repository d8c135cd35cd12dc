// =============================================================================
// oq_top_reset_repair_tests.svh : bx resets that end a loaded drain
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Loads of these tests are given in clusters per super-pixel column per
// crossing, and the track generator takes hits
function automatic real rr_hits_of(real clusters);
  return clusters * tracks.mean_cluster_size();
endfunction

function automatic void rr_report_lanes(string what, longint earlier[]);
  foreach (rx[lane]) begin
    $display("%s: lane %0d sent %0d crossings before the bx reset and %0d after, %0d restart marks, %0d idle keys placed",
             what, lane, earlier[lane], rx[lane].done.size() - earlier[lane], rx[lane].restarts,
             rx[lane].idle_placed_keys);
  end
endfunction

// The periphery counters count on across a bx reset, so records of the old
// time base that the framer drops after it add to PER_LOST_HITS. Without
// such a loss the time base after the reset is balanced exactly, as in the
// other bx-reset tests. With one, every hit missing after the reset must be
// counted, and the bx counters may count no more than those. PER_LOST_HITS
// is bounded by the hits missing on both sides of the reset plus
// TOTAL_OVERFLOW_HITS, because a gap record of the old time base also
// counts the packets its column dropped after the reset, which the bx
// counters count as well.
task automatic rr_balance(string what);
  test_totals_t totals;
  longint       per_lost_packets;
  longint       per_lost_hits;
  longint       sent;
  longint       delivered;
  longint       old_sent;
  longint       old_delivered;
  longint       excused;
  longint       unexcused;
  longint       reset_excused;
  longint       missing;
  longint       old_missing;
  longint       bx_counted;
  int           first;

  first = model.bx_reset_crossing;
  tb_take_periphery_losses(what, per_lost_packets);
  per_lost_hits = scoreboard.uncovered_hits;
  if (per_lost_hits == 0) begin
    test_balance(what, first, 1);
    return;
  end

  test_balanced = 1;
  if (watchdog_bx < bx_cycles + TEST_BALANCE_CYCLES) watchdog_bx = bx_cycles + TEST_BALANCE_CYCLES;
  scoreboard.hit_balance(first, model.next_crossing, sent, delivered, excused, unexcused, reset_excused);
  scoreboard.hit_balance(0, first - 1, old_sent, old_delivered, excused, unexcused, reset_excused);
  test_read_totals(0, totals);
  missing     = sent - delivered;
  old_missing = old_sent - old_delivered;
  bx_counted  = totals.lost_hits + totals.overflow_hits;
  $display("%s: loss balance from crossing %0d, with losses of the old time base in PER_LOST_HITS", what, first);
  $display("  hits sent after the reset        %9d", sent);
  $display("  delivered                        %9d", delivered);
  $display("  TOTAL_LOST_HITS                  %9d", totals.lost_hits);
  $display("  TOTAL_OVERFLOW_HITS              %9d  in %0d packets", totals.overflow_hits, totals.overflow_packets);
  $display("  PER_LOST_HITS                    %9d  in %0d packets", totals.per_lost_hits, totals.per_lost_packets);
  $display("  missing after the reset          %9d", missing);
  $display("  missing before the reset         %9d  of %0d sent", old_missing, old_sent);

  if (totals.truncated_packets != 0)
    test_fail($sformatf("%s: TRUNCATED_PACKETS %0d in triggerless mode", what, totals.truncated_packets));
  if (bx_counted > missing)
    test_fail($sformatf("%s: %0d hits counted by the bx counters, %0d missing after the reset", what, bx_counted,
                        missing));
  if (bx_counted + totals.per_lost_hits < missing)
    test_fail($sformatf("%s: %0d hits missing after the reset, %0d counted as lost", what, missing,
                        bx_counted + totals.per_lost_hits));
  if (totals.per_lost_hits > missing - bx_counted + old_missing + totals.overflow_hits)
    test_fail($sformatf("%s: PER_LOST_HITS %0d, %0d hits missing without a bx count and %0d in OVERFLOW_HITS", what,
                        totals.per_lost_hits, missing - bx_counted + old_missing, totals.overflow_hits));
endtask

// =============================================================================
// Lane count restored by a bx reset during the drain
// =============================================================================

// LANES is written below the build's lane count after power-up, and random
// traffic runs throughout. The bx reset returns LANES to the build's count
// while the periphery still drains the old time base, so the lanes that
// start meet the last old crossings on the others. Every idle key with the
// released valid bit must be at or after the key its lane sent last, which
// the lane receivers check, and the time base after the reset is balanced
// exactly.
task automatic rr_bx_reset_lanes_drain(string what);
  int     lanes;
  real    clusters;
  int     reset_at;
  int     reset_cycles;
  int     after;
  longint earlier[];
  lanes        = 3;
  clusters     = 0.08;
  reset_at     = 2250;
  reset_cycles = 4;
  after        = TEST_WINDOW + 400;
  void'($value$plusargs("DRAIN_LANES=%d", lanes));
  void'($value$plusargs("DRAIN_CLUSTERS=%f", clusters));
  void'($value$plusargs("DRAIN_RESET_AT=%d", reset_at));
  void'($value$plusargs("DRAIN_RESET_CYCLES=%d", reset_cycles));
  $display("%s: LANES %0d of %0d, %.3f clusters per super-pixel column per crossing, bx reset of %0d cycles at crossing %0d",
           what, lanes, TEST_LANES, clusters, reset_cycles, reset_at);

  test_start();
  scoreboard.strict_gaps = 1;
  test_write(TEST_ADDR_LANES, 16'(lanes));
  start_random_tracks(rr_hits_of(clusters));
  if (model.next_internal >= reset_at)
    test_fail($sformatf("stimulus: set-up ended at crossing %0d, after the bx reset is due", model.next_internal));
  wait_bx(reset_at - model.next_internal);

  earlier = new[TEST_LANES];
  foreach (rx[lane]) earlier[lane] = rx[lane].done.size();
  fastcmd.send_sync(8);
  bx_reset(reset_cycles);
  wait_bx(after);
  stop_tracks();
  test_finish(what);
  rr_report_lanes(what, earlier);

  for (int lane = lanes; lane < TEST_LANES; lane++) begin
    if (earlier[lane] != 0)
      test_fail($sformatf("stimulus: lane %0d sent %0d crossings with LANES %0d", lane, earlier[lane], lanes));
  end
  if (!rx[TEST_LANES-1].locked)
    test_fail($sformatf("stimulus: lane %0d not locked after the bx reset restored LANES", TEST_LANES - 1));
  if (scoreboard.delivered_hits == 0) test_fail($sformatf("%s: no hit delivered", what));
  rr_balance(what);
endtask

// =============================================================================
// Bx reset behind crossings of several packets each
// =============================================================================

// Dense random traffic fills the sort window with crossings of several
// packets each, and a short bx reset follows. Its start and length are drawn
// from the seed within the given ranges, and traffic runs on at the same
// load after it. The sorter must take the new time base into the slots the
// drain frees, which its assertions check, and the time base after the reset
// is balanced exactly.
task automatic rr_bx_reset_dense(string what);
  int     lanes;
  real    clusters;
  int     first;
  int     last;
  int     reset_max;
  int     start;
  int     reset_cycles;
  int     after;
  longint earlier[];
  longint packets_before;
  longint crossings_before;
  lanes     = TEST_LANES;
  clusters  = 0.35;
  first     = 512;
  last      = 812;
  reset_max = 3;
  after     = 400;
  void'($value$plusargs("DENSE_LANES=%d", lanes));
  void'($value$plusargs("DENSE_CLUSTERS=%f", clusters));
  void'($value$plusargs("DENSE_FIRST=%d", first));
  void'($value$plusargs("DENSE_LAST=%d", last));
  void'($value$plusargs("DENSE_RESET_MAX=%d", reset_max));
  void'($value$plusargs("DENSE_AFTER=%d", after));
  start        = $urandom_range(last, first);
  reset_cycles = $urandom_range(reset_max, 1);
  $display("%s: LANES %0d of %0d, %.3f clusters per super-pixel column per crossing for %0d crossings, then a bx reset of %0d cycles",
           what, lanes, TEST_LANES, clusters, start, reset_cycles);

  test_start();
  scoreboard.strict_gaps = 1;
  if (lanes != TEST_LANES) test_write(TEST_ADDR_LANES, 16'(lanes));
  start_random_tracks(rr_hits_of(clusters));
  wait_bx(start);

  earlier = new[TEST_LANES];
  foreach (rx[lane]) earlier[lane] = rx[lane].done.size();
  packets_before   = scoreboard.delivered_packets;
  crossings_before = scoreboard.normal_crossings;
  fastcmd.send_sync(8);
  bx_reset(reset_cycles);
  wait_bx(after);
  stop_tracks();
  test_finish(what);
  rr_report_lanes(what, earlier);
  $display("%s: %0d packets in %0d crossings delivered before the bx reset", what, packets_before,
           crossings_before);

  if (scoreboard.delivered_hits == 0) test_fail($sformatf("%s: no hit delivered", what));
  rr_balance(what);
endtask

// =============================================================================
// Bx resets that follow one another within a drain
// =============================================================================

// Latest model crossing at which a lane delivered a crossing of the time
// base, or NO_CROSSING
function automatic int rr_last_received(int time_base);
  int last;
  last = NO_CROSSING;
  foreach (scoreboard.received_at[crossing]) begin
    if (model.info[crossing].time_base != time_base) continue;
    if (scoreboard.received_at[crossing] > last) last = scoreboard.received_at[crossing];
  end
  return last;
endfunction

// LANES is written below the build's count after power-up, and random
// traffic runs until the first bx reset. No pixel is hit from there until
// the last of the resets, and traffic resumes in the time base it opens.
// With the lanes short of the load, the periphery is still sending the first
// time base when the later resets come, so each of them steps the epoch
// once more. The lane count, the length of the traffic, the gaps between
// the resets and their lengths are drawn from the seed. Every idle key with
// the released valid bit must name a crossing at or after its lane's last
// key in the model's order, which the lane receivers check, and every reset
// after the first must fall before the last crossing of the first time
// base reaches the lanes.
task automatic rr_bx_reset_drain_resets(string what, int resets);
  int     lanes_min;
  int     lanes_max;
  int     lanes;
  real    clusters;
  int     traffic_min;
  int     traffic_max;
  int     traffic;
  int     gap_min;
  int     gap_max;
  int     length_max;
  int     after;
  int     gaps[$];
  int     lengths[$];
  int     reset_at[$];
  int     first_base;
  int     drained;
  longint earlier[];

  lanes_min   = 1;
  lanes_max   = 4;
  clusters    = 0.15;
  traffic_min = 200;
  traffic_max = 500;
  gap_min     = 8;
  gap_max     = 67;
  length_max  = 3;
  after       = TEST_WINDOW + 400;
  void'($value$plusargs("RESETS_LANES_MIN=%d", lanes_min));
  void'($value$plusargs("RESETS_LANES_MAX=%d", lanes_max));
  void'($value$plusargs("RESETS_CLUSTERS=%f", clusters));
  void'($value$plusargs("RESETS_TRAFFIC_MIN=%d", traffic_min));
  void'($value$plusargs("RESETS_TRAFFIC_MAX=%d", traffic_max));
  void'($value$plusargs("RESETS_GAP_MIN=%d", gap_min));
  void'($value$plusargs("RESETS_GAP_MAX=%d", gap_max));
  void'($value$plusargs("RESETS_LENGTH_MAX=%d", length_max));
  void'($value$plusargs("RESETS_AFTER=%d", after));
  if (lanes_max > TEST_LANES) lanes_max = TEST_LANES;

  // Draws
  lanes   = $urandom_range(lanes_max, lanes_min);
  traffic = $urandom_range(traffic_max, traffic_min);
  for (int i = 0; i < resets; i++) begin
    lengths.push_back($urandom_range(length_max, 1));
    if (i > 0) gaps.push_back($urandom_range(gap_max, gap_min));
  end
  $display("%s: LANES %0d of %0d, %.3f clusters per super-pixel column per crossing for %0d crossings, %0d bx resets",
           what, lanes, TEST_LANES, clusters, traffic, resets);
  foreach (lengths[i]) begin
    $display("%s: bx reset %0d of %0d cycles%s", what, i + 1, lengths[i],
             (i == 0) ? "" : $sformatf(", %0d crossings after the one before", gaps[i-1]));
  end

  test_start();
  scoreboard.strict_gaps = 1;
  test_write(TEST_ADDR_LANES, 16'(lanes));
  start_random_tracks(rr_hits_of(clusters));
  wait_bx(traffic);

  // Resets
  earlier    = new[TEST_LANES];
  foreach (rx[lane]) earlier[lane] = rx[lane].done.size();
  first_base = model.time_base;
  for (int i = 0; i < resets; i++) begin
    if (i == 0) begin
      stop_tracks();
    end else begin
      wait_bx(gaps[i-1]);
    end
    fastcmd.send_sync(8);
    reset_at.push_back(model.next_crossing);
    bx_reset(lengths[i]);
  end
  start_random_tracks(rr_hits_of(clusters));
  wait_bx(after);
  stop_tracks();
  test_finish(what);
  rr_report_lanes(what, earlier);

  // Stimulus
  drained = rr_last_received(first_base);
  $display("%s: last crossing of the first time base received at crossing %0d, resets at %0d to %0d", what,
           drained, reset_at[0], reset_at[resets-1]);
  for (int lane = lanes; lane < TEST_LANES; lane++) begin
    if (earlier[lane] != 0)
      test_fail($sformatf("stimulus: lane %0d sent %0d crossings with LANES %0d", lane, earlier[lane], lanes));
  end
  if (drained == NO_CROSSING || drained <= reset_at[resets-1])
    test_fail($sformatf("stimulus: the first time base had drained by crossing %0d, before bx reset %0d at crossing %0d",
                        drained, resets, reset_at[resets-1]));
  if (scoreboard.delivered_hits == 0) test_fail($sformatf("%s: no hit delivered", what));
  rr_balance(what);
endtask

// =============================================================================
// Dispatch
// =============================================================================

// One static method per test, as in the other test files
class reset_repair_tests;

  static task automatic bx_reset_lanes_drain(string what);
    rr_bx_reset_lanes_drain(what);
  endtask

  static task automatic bx_reset_dense(string what);
    rr_bx_reset_dense(what);
  endtask

  static task automatic bx_reset_drain_resets(string what, int resets);
    rr_bx_reset_drain_resets(what, resets);
  endtask

endclass

function automatic bit rr_test_known(string name);
  return name inside {"bx_reset_lanes_drain", "bx_reset_dense", "bx_reset_drain_twice", "bx_reset_drain_thrice"};
endfunction

task automatic run_rr_test(string name);
  case (name)
    "bx_reset_lanes_drain":  reset_repair_tests::bx_reset_lanes_drain(name);
    "bx_reset_dense":        reset_repair_tests::bx_reset_dense(name);
    "bx_reset_drain_twice":  reset_repair_tests::bx_reset_drain_resets(name, 2);
    "bx_reset_drain_thrice": reset_repair_tests::bx_reset_drain_resets(name, 3);
    default:                 harness_fail($sformatf("unknown test %s", name));
  endcase
endtask
