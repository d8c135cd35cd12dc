============
Known issues
============

.. sectnum::

Failing tests
=============

No test of ``make test`` fails. A failing test stays in the suite and is
listed here, and ``make test`` reports it as a known issue without failing
on it.

- ``make netlist-reset`` fails. The synthesized netlist of the 32 x 64 build,
  started from unknown values, gives every output a known value within 64 bx
  cycles of the reset release (1,920 periphery cycles checked, none with an
  unknown output), but the models of all twelve RAM macros (four sorter
  banks, eight latency-buffer macros) report an unknown enable, write enable
  or address at the first two periphery edges of the reset (1,302 ps and
  3,906 ps), 24 errors in all, so the simulator exits with code 1. The
  registers that drive the macro controls are reset synchronously and hold
  unknown values until the first reset edge. Holding the enables low during
  reset is the candidate fix in the RTL.

Missed targets
==============

- ``make ci`` takes longer than its aim of half an hour. The last run of
  ``.ci/run``, on a fresh clone with no other work on the machine, took
  2,085 s on 8 cores with the proofs included. The test step set the time
  (2,084 s). The proofs took 471 s, lint 320 s, the mutants 725 s and the
  elaboration check 187 s beside it, in that order. The models of the
  builds that run short tests only were ready after 671 to 1,062 s (the
  2 x 4 build last), and the longest runs were ``top_peak`` (549 s),
  ``top_matrix_config_sample`` (540 s) and ``top_trigger_latency_buffer``
  (479 s, after the window-64 model at 671 s). That run was taken before
  the schedule changes below, and ``make ci`` has not been run since, so
  its time after them is not measured.

  On this machine the kernel gives every session a scheduling group of its
  own (autogroups). Each simulator run had its own session, so each of up to
  sixteen runs of the tests and the mutants took as large a share of the
  CPU as the whole of ``make ci``, whose models, proofs, lint and
  elaboration shared one group, and nice values only counted inside a
  group. The runs now stay in the session of make. The models of the
  full-size builds start first, at nice 0, in two lanes that hold memory
  slots, the code that runs once is compiled without optimization, and the
  steps beside the tests start at once in two lanes.

  Single runs, each timed alone at 2 or 3 jobs on the shared machine, took
  these CPU times: 2,409 s for the 352 simulator runs (the longest,
  ``top_counter_resets``, 211 s of wall time), 727 s for the default model
  (88 s of verilation and 640 s of C++ at -O1), 89 s, 185 s and 85 s for
  the three column libraries, 2,024 s for the six runs of the default model
  (``top_peak`` 612 s, ``top_matrix_config_sample`` 515 s), 218 s for lint
  of the 512 x 512, default and 32 x 32 builds, and 905 s for the tests of
  the 47 mutant rows with their clean runs. The models of the 512 x 512,
  2 x 4, one-lane and two window builds and their runs were not timed in
  the time available, nor was the elaboration check. The proofs are counted
  at the run times that the README gives. From these figures the
  default model should be ready about 260 s into the test step and
  ``top_peak`` should end near 900 s. All steps together take about
  13,000 CPU-seconds, of which about 4,000 are estimates for the runs not
  timed, against the 14,400 that 8 cores give in half an hour. CPU time
  rather than the schedule therefore sets the length of ``make ci``, and
  ``make coverage`` fits beside it only if it costs about 1,500
  CPU-seconds or less, or if CPU time is cut elsewhere. Its runs repeat the
  stimulus of the unit and 32 x 32 runs of ``make test``, as the clean runs
  of the mutants do. ``make coverage`` is not yet a step of ``make ci``.
- ``make synth-top`` fails. With the bx reset registered in the top, the
  layout estimate meets 384 MHz with 1 ps to spare, and no path starts at
  the bx reset input any more, but the synthesis timing misses that clock by
  144.6 ps (total negative slack 2,566 ps, 40 MHz met with 1,565 ps to
  spare). Of the 43 failing endpoints, the worst are the head and entry
  registers of the trigger queue, reached from bit 83 of the matcher's input
  register (-144.6 ps to the head, about -75 ps to each entry), and three
  entry bits of the last merge level, reached from an end-of-column read
  pointer (-4.1 ps). The run was taken before the last change to the trigger
  matcher, whose unit synthesis moved its worst slack from +62.7 ps to
  +39.1 ps (``make synth-unit UNIT=oq_trigger``). The earlier miss on the
  sorter's free pools is gone after the change to their staging update.
- ``make coverage`` has not completed a full run, so it has no figure, fails,
  and is not a step of ``make ci``. On the shared machine, at load averages of 20 to 86, the unit models
  took 30 to 453 s of CPU each (2,133 s for 22 of the 28) but up to an hour
  of wall time, and the run was stopped before the 32 x 32 model of
  ``oq_top`` was built. Every seed of the unit tests of those 22 models (257
  runs, started by hand from the models rather than by ``make coverage``,
  all passed) gave 99.85 % of lines (2,024 of 2,027) and 98.79 % of
  branches (1,147 of 1,161) over the files they reach. ``slowctrl``,
  ``slowctrl_sp2x4``, ``superpixel``, ``sorter_win64``, ``sorter_win1024``,
  ``sorter_store_full`` and the top-level tests were not run, so ``oq_top``,
  ``oq_periphery`` and the slow-control files (``oq_slowctrl``,
  ``oq_i2c_target``, ``oq_regfile``, ``oq_cfg_master``) have no figure yet,
  nor do the cover groups ``cg_cfg`` and ``cg_i2c``. The bin ``cg_lanes.lanes.three`` was
  not hit by the unit tests, and only ``top_lane_change`` selects three
  lanes. Every other bin was hit.
- The holes left by those unit runs were not yet closed by tests: register
  values out of range, which the matcher and the framer clamp (a latency or
  window of 0 or above its maximum in ``oq_trigger``, a lane count of 0 or
  above the build's lanes in ``oq_framer``), a lane enabled again after it
  was disabled during training (``oq_framer_lane``), the dropped time base
  of the label queue (``oq_label_queue``, ``drop_base``), a restart with no
  crossing record in that cycle and the saturation of the upset backlog
  (``oq_sorter``), the saturation of the refused count and the entry read in
  the cycle it is accepted (``oq_trigger_queue``), one ``else`` of a spill
  in ``oq_sorter_pool``, and the padding columns of the counter multiplexer
  (``oq_seu_per_bank``), which depend on the column count alone.

- ``make pnr`` fails on ``oq_top`` (columns as macros), which misses hold at
  the fast corner (``BC``) by 30.7 ps on ``bx_clk`` and by 15.5 ps on
  ``per_clk``. Every one of its 566,261 nets is routed, the router reports
  no DRC violation, and setup is met at both corners. The worst paths,
  listed in ``6_failing_hold_BC.rpt`` of the run, are cases for the
  designers:

  ================================================================= ======================================= ========= ======= ======
  Start point                                                       End point                               Slack     Clock   Levels
  ================================================================= ======================================= ========= ======= ======
  ``u_seu.u_access.u_control.copy0_r[0]``                           ``u_seu.u_access.u_control.copy1_r[0]`` -30.7 ps  bx      3
  ``u_periphery.u_merge.g_level[1].g_node[0].u_node.entry_r[1][2]`` the same register                       -15.5 ps  per     1
  ================================================================= ======================================= ========= ======= ======

  On the first path the capture clock arrives 39 ps after the launch clock,
  and the bx clock's uncertainty of 100 ps applies to hold as well. The
  flow's hold repair on the global routes added 99,582 buffers (+3.1 % of
  cell area) and left 217 endpoints whose hold it could only mend with
  setup slack. The routed netlist of ``oq_top`` was not run through
  ``make equivalence-oq_top`` in the time available. A check of its
  synthesized netlist by hand, with the same job and a budget of 2,400 s,
  ended without an answer (exit code 2).
- The synthesis of ``oq_top`` on the 32 x 64 build meets both clocks in its
  own timing (+141 ps at 384 MHz, +1,604 ps at 40 MHz), but its layout
  estimate misses 384 MHz by 153 ps, so the synthesis checks of that run
  fail. The netlist was made by ``make synth-top`` with the defines of the
  layout build, the command of ``make pnr-synth-oq_top``, and it is laid out
  all the same.
- ``make netlist-smoke`` (the top-level smoke test, 200 crossings at 0.10
  hits per super-pixel column per crossing, on the synthesized netlist of
  the 32 x 64 build) gave no verdict. Its run had started the test and was
  stopped by hand after 1,950 s, at 5.5 GB and still growing, to leave the
  machine's memory to the layout run of ``oq_top``, so the target recorded
  it as failed (exit code 143).

Features not built yet
======================

- The netlist test with single-copy upsets (a FIFO pointer, the token
  position and a configuration bit forced in one copy).
- The proof that nothing is lost or duplicated is unbounded from the
  discriminators to the column bus (``make formal-chain_sp_column``, by
  induction) and bounded beyond it. From the column bus to the merge output
  it is bounded at 26 cycles in CI (``formal-chain``), where a followed
  packet first leaves the merge at step 19, and at 34 cycles outside CI
  (``formal-chain_deep``), where a drop at a full end-of-column buffer can
  be reached. The last attempt of that run was stopped at frame 27 of 34,
  where its solver time (156 s) roughly doubled with each frame. A PDR run
  on a copy of that harness with free crossing times was stopped after 35
  minutes at frame 12 without a result. From the discriminators to the merge
  output (``formal-chain_sp``) it is bounded at 26 cycles and left out of CI
  for its time, and its last run was stopped at frame 24 of 26 after 32
  minutes beside other work, as was a run of ``formal-chain_drop_reach`` at
  frame 31 of 34. With the two clocks of the end of column apart
  (``formal-chain_split``) it is bounded at 24 steps, which ends before a
  packet can leave the merge. The proofs use two active stations of an
  eight-station 2 x 4 column, without configuration writes, test pulses or
  upsets. A bounded time to the bus (48 crossings) and "every written packet
  leaves" are checked in simulation only (``chain``).
- Exact trigger matching is proved on a buffer of 4 entries and 2 pending
  triggers, without mode changes or bx resets, at 14 cycles in CI
  (``formal-trigger``) and at 16 cycles outside it (``formal-trigger_deep``).
  A record copied into two overlapping events is first reached at step 18,
  so only the 20-cycle run outside CI (``formal-trigger_overlap``, 1,323 s
  beside other work) covers it.
- A Verilator model of ``oq_top`` on the 32 x 32 build that has a
  hierarchical block cannot be built again in its folder: Verilator 5.052
  calls itself through the folder's makefile until it stops with "re-entered
  17 levels deep", and the runs become build errors. CI builds into an empty
  folder. Removing the model's folder under ``build/model`` first avoids it.

Coverage limits
===============

- ``make coverage`` measures the unit tests and the 32 x 32 top-level tests.
  The full-size builds are not run for it, and neither are
  ``top_registers_100k`` and ``top_matrix_config`` (run time) or
  ``top_upset`` and ``top_counter_resets`` (a second model of ``oq_top``),
  so code that only these reach counts as a hole.
- Verilator places line points on procedural statements and branch points
  on ``if``, ``case`` and the conditional operator. A continuous assignment
  without a conditional operator has no point, so it is not measured.

Weaknesses found by reasoning
=============================

- A bx reset followed by a periphery reset alone before the end of column
  reopens can send a kept record of the older time base with a label of the
  current one, without a count. The periphery reset clears the time-base
  number, while the start queue, the pending gap and the entries flushed
  from the buffer keep the number of the time base before the bx reset, so
  the two can alias. Found by review (design review, case 25) and not yet
  fixed or tested.
- The three copies of the time-base number take their reset from one
  synchronizer of the periphery reset, so a single upset in it clears the
  number without a counted mismatch (design review, case 26).
- A packet that finds the start queue full is dropped into the pending gap
  even in the cycle in which the queue frees a slot. The loss is counted
  (design review, case 27).
- The router warns, when it reads the fast-corner models of the RAM macros
  and of the column abstract in ``make pnr-oq_top``, that a library of the
  same name was read before, since each macro's library has one name at both
  corners. Whether the fast corner of the ``oq_top`` layout times the column
  pins with the column's fast model was not checked.
- Synthesis warns that the read of ``g_macros.row_data`` in ``oq_ram_sp``
  can pass the end of its one-entry array, so the reference of ``oq_top``
  for the equivalence check holds an x there, and that check runs with
  ``golden_x: dont_care``, which lets any value of the netlist pass at it.

- The time-base number is 2 bits wide, so four or more bx resets within the
  life of a record in the periphery, or between two crossing records that
  reach it, make it wrap. The specification bounds this to no four bx resets
  within 4,096 bx cycles.
- More than four packets of one column that arrive before its end-of-column
  buffer reopens after a bx reset overflow the start queue and go to a gap
  crossing, where they are counted. The buffer reopens only after the
  periphery has read out what it held at the reset, so this happens whenever
  the sorter input stays stalled for a few crossings after a bx reset, and
  also while the periphery is in reset.
- A gap record whose losses span a bx reset is labelled with a crossing of
  the older time base. When a periphery reset flushes packets of an older time
  base into a gap that holds losses of a newer one, crossings of the two time
  bases are compared, so the label is that of one of the losses but not
  always the first. The counts are exact.
- The end of column keeps its start queue, pending gap and flush walk through
  a bx reset and clears them only when both resets are asserted together for
  at least four bx cycles. The chain proofs hold both resets for two cycles,
  so their harnesses assume that the periphery-reset synchronizers of the end
  of column start in reset, as after the longer power-up reset. An upset in
  one of these synchronizers while the bx reset is asserted clears that state
  without a count, because they are single flops.
- A packet that reaches the sorter ahead of the first crossing record of its
  time base is sent as late. It is labelled if the framer holds a boundary of
  that time base by then, and otherwise dropped and counted. This was found
  by reasoning and not seen in the tests.
- The bx reset clears the bx-domain counters, so ``top_bx_reset_late``
  bounds ``PER_LOST_HITS`` by the missing hits rather than balancing it
  exactly. Its holds hit every super-pixel every eight crossings, so the
  testbench's busy rules put those hits at risk, and the test checks every
  delivered hit and the labels and epochs of the late records but not that
  every hit of a hold arrives or is counted.
- A gap record whose first loss is newer than the periphery's latest
  crossing record would be dropped and counted by the framer. It was not seen
  in the tests.
- After a run of dropped crossings the 2-bit epoch can alias, so receivers
  cannot order across it. The testbench's lane merge orders labels within
  half the label range only.
- The trigger matcher keeps its own count of restart records rather than the
  records' time-base number, so after four or more bx resets while the sorter
  still drains (beyond the specified horizon) it can take an old entry for a
  current one.
- After a raised TRIGGER_LATENCY, a record that the matcher freed before the
  trigger whose window holds it was taken is counted in
  ``UNMATCHED_PACKETS`` rather than ``TRUNCATED_PACKETS``, because the
  matcher classifies a record by the triggers pending when it frees it. It
  needs records that reach the matcher before they are final, so it cannot
  occur with the default sort window. In ``trigger_latency_change`` (records
  64 crossings behind, latency raised from 150 to 480) seed 1 gave 89 such
  packets in the simulator and 71 in Verilator, and that case checks only the
  sum of the two counts.
- The sorter's loss counts and its discard gap record saturate at 16 bits,
  because the lane GAP token and the counter port are 16 bits wide. The merge
  treats a record more than 8,192 crossings past the age limit as young,
  because crossing times compare modulo 2^14.
- An upset of several registers of one station in one crossing counts once.
  A hitmap upset can lose hits (counted) or move them into another packet
  (not counted).
- A periphery reset drops the packets the periphery held without a count, as
  the specification states.
- Random traffic in ``top_per_reset_alone``, ``top_per_reset_after_bcr`` and
  ``top_counter_resets`` pauses from 111 crossings before each periphery
  reset (32 x 32 build) until the periphery is ready again, so that the groups
  around the reset balance exactly against ``PER_LOST_PACKETS`` and
  ``PER_LOST_HITS``. Random hits that meet a periphery reset are therefore
  not balanced, and of the top-level tests only ``top_per_reset_labels``
  fills the end-of-column buffers before a periphery reset.
- In slow control, the branch that drives the first bit of a read word after
  the SCL fall cannot be reached at legal I2C timing with the counter bank's
  8-cycle answer, so a fault there is not caught by the tests.
- The faulty line of mutant M31 (a free pool taking a push and a pop in one
  cycle) cannot be reached from the sorter, so only ``sorter_pool`` covers
  it.
- The sorted-order proof is bounded at 17 cycles in CI (``formal-sorter``)
  and 18 outside it (``formal-sorter_deep``), and leaves out the restart
  after a bx reset. A PDR run on its harness was stopped after 9 minutes at
  frame 12 without a result. The FIFO upset proof uses one clock for both
  sides, so clock ratios are covered by simulation only.
- The column library of the Verilator models is verilated with
  ``-fno-gate``, for which Verilator warns that ordering problems may
  follow. The column has one clock, and the library's outputs matched those
  without the flag on the same 1,500-bx stimulus.
- Verilator lints ``oq_top`` whole on the 32 x 32 build only, because the
  larger builds exceed the machine's memory. On the others it lints every
  module that ``oq_top`` instantiates, and slang reads the whole design.
- In ``top_trigger_target`` triggers in the last 400 crossings of a register
  write and 200 after it may give no event, and after a periphery reset
  triggers in the next 600 crossings may give no event, because the
  testbench cannot see when the register image or the internal reset takes
  effect. ``top_trigger_latency_buffer`` runs 2,000 crossings at peak rather
  than 10,000.
- The peak test of the default build balances the whole matrix against the
  chip-wide totals, but checks ``HITS``, ``LATE_PACKETS`` and ``UPSETS`` of
  column 0 alone, because each column's read costs about 10,000 bx cycles of
  simulation. Every column is checked on the 32 x 32 build by
  ``top_peak_counters``, which also compares the totals with the sums of the
  columns.
- A test balances the hits it sends against the delivered hits and the
  counted losses exactly only where no reset falls inside the balance. A bx
  reset clears the bx counters and the hits that it finds in the matrix, so
  ``top_bx_reset_alone``, ``top_bx_reset_in_flight``,
  ``top_bx_reset_peak``, ``top_bx_reset_peak_m32``, ``top_fastcmd_align`` and
  ``top_fastcmd_lock`` balance the time base after their last bx reset only.
  A periphery reset drops the hits that the periphery holds without a count,
  so ``top_per_reset_alone`` and ``top_per_reset_after_bcr`` only check that
  the counted losses do not exceed the missing hits, and that every missing
  hit beyond them was excused by the reset.
- In trigger mode the hits outside every window are counted in
  ``TOTAL_LOST_HITS`` like any other, and the events cannot show which of
  them were lost. The trigger tests balance ``TOTAL_HITS``,
  ``TOTAL_LOST_HITS`` and ``TOTAL_OVERFLOW_HITS`` exactly against the hits
  sent, but match the in-window hits that a busy pixel excuses against the
  counted losses as a bound: they must not exceed them, and the pixel losses
  must not exceed the hits with a busy cause that reached no event.
- The matrix tests other than ``top_peak_counters`` (configuration, masks,
  test pulses, counter traffic, resets and upsets) still excuse hits at risk
  of a busy loss without matching them against the counters.
- The matcher's unit test of mode changes (``trigger_mode_change``) runs
  without triggers, so events around a mode change are left to the top-level
  test ``top_trigger_mode_change``.
- The periphery's upset popcount takes at most 256 inputs. A build with 256
  super-pixel columns would need a third stage. No shipped build reaches it.
- The assertion sections that read ``$past`` or sit under the periphery's
  internal reset are held off at the first clock edge by one
  verification-only module, ``oq_assert_start``, whose flop starts from an
  initial value. It is outside synthesis, and the only place that relies on
  an initial value.
- The testbench's lane merge takes a lane's newest IDLE block when one has
  arrived since the lane's last crossing, and otherwise still compares with
  the lane's older released label. A lane that sends crossings back to back
  with no IDLE block for four epoch steps could clear a candidate wrongly. It
  needs a lane saturated for about a sort window, and no test produced it.
