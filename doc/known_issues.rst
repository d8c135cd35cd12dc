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

- The CI run (``make ci``) takes longer than its ten-minute aim. The last
  run of ``.ci/run`` took 901 s on 8 cores with no other work on the
  machine, and the one before it 1,117 s beside other work, within the
  twenty minutes asked of it. In the latter run the longest chains were the
  default build's model (column library and model ready after about 280 s)
  followed by ``top_matrix_config_sample`` (498 s) and ``top_peak``
  (417 s), and the models of the builds that run short tests only, which
  are built at a lower priority and were ready after 631 to 728 s.
- The layout estimate of ``make synth-top`` misses the 384 MHz periphery
  clock by 309 ps, so the target fails, although every path meets the
  clock in the synthesis timing (+48 ps at 384 MHz, +1,584 ps at 40 MHz).
  Every missing path of the estimate starts at the bx reset input
  ``i_bx_rst_n`` (input delay 7,500 ps on the 40 MHz clock), which the
  estimate needs at about 7,367 ps at the reset pin of the column black
  boxes and at the first stages of the end-of-column synchronizers. The
  cause was not traced, and neither the RTL nor the constraints were
  changed for it. A registered bx reset in the top is the candidate fix.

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

- ``make coverage`` and the netlist test with single-copy upsets (a FIFO
  pointer, the token position and a configuration bit forced in one copy).
- The proof that nothing is lost or duplicated is unbounded from the
  discriminators to the column bus (``make formal-chain_sp_column``, by
  induction) and bounded beyond it: at depth 26 from the discriminators to the
  merge output (``formal-chain_sp``) and at depth 34 from the column bus
  (``formal-chain``), where a drop at a full end-of-column buffer can be
  reached. With the two clocks of the end of column apart
  (``formal-chain_split``) it is bounded at 24 steps, which ends before a
  packet can leave the merge. The proofs use two active stations of an
  eight-station 2 x 4 column, without configuration writes, test pulses or
  upsets. A bounded time to the bus (48 crossings) and "every written packet
  leaves" are checked in simulation only (``chain``). Two induction helpers
  of the harness (every station stamps the same crossing, the followed
  crossing is stamped once) are not written again as concurrent assertions.
- The trigger-matching proofs are bounded at 16 cycles (general case) and 20
  cycles (overlapping windows), on a buffer of 4 entries and 2 pending
  triggers, without mode changes or bx resets.
- A Verilator model of ``oq_top`` on the 32 x 32 build that has a
  hierarchical block cannot be built again in its folder: Verilator 5.052
  calls itself through the folder's makefile until it stops with "re-entered
  17 levels deep", and the runs become build errors. CI builds into an empty
  folder. Removing the model's folder under ``build/model`` first avoids it.

Weaknesses found by reasoning
=============================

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
  buffer reopens after a bx reset (for example while the periphery is also in
  reset) overflow the start queue and go to a gap crossing, where they are
  counted.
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
- At a bx reset with the sorter input stalled, packets held in the
  end-of-column buffers were seen not to reach the lanes and not to be
  reported by a gap record or a counter. It was seen through the lanes only,
  in a probe copy of ``top_bx_reset_late`` (seed 1: 22 groups of column 0 in
  the 50 crossings before the reset, 3 delivered, all as late records), and
  the end of column was not traced. The interface does not state whether a
  bx reset empties that buffer.
- Crossings before the first crossing record after a periphery reset are
  labelled by counting back from it. A BCR or ECR that acted while the
  periphery discarded crossing records makes those labels wrong.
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
  Records lost to truncation after TRIGGER_LATENCY was raised can be counted
  as unmatched.
- The sorter's loss counts and its discard gap record saturate at 16 bits,
  because the lane GAP token and the counter port are 16 bits wide. The merge
  treats a record more than 8,192 crossings past the age limit as young,
  because crossing times compare modulo 2^14.
- An upset of several registers of one station in one crossing counts once.
  A hitmap upset can lose hits (counted) or move them into another packet
  (not counted).
- A periphery reset drops the packets the periphery held without a count, as
  the specification states.
- The configuration data of a window write and the CAL output of the
  fast-command decoder are single flops. An upset in the cycle between merge
  and write can write a wrong station value, which the scrubber then keeps,
  and an upset of CAL starts a test-pulse sequence.
- In slow control, the branch that drives the first bit of a read word after
  the SCL fall cannot be reached at legal I2C timing with the counter bank's
  8-cycle answer, so a fault there is not caught by the tests.
- The faulty line of mutant M31 (a free pool taking a push and a pop in one
  cycle) cannot be reached from the sorter, so only ``sorter_pool`` covers
  it.
- The sorted-order proof is bounded at depth 18 and leaves out the restart
  after a bx reset. The FIFO upset proof uses one clock for both sides, so
  clock ratios are covered by simulation only.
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
- The peak test of the default build reconciles column 0 only over I2C,
  because each column's read costs about 10,000 bx cycles of simulation.
  Every column is reconciled on the 32 x 32 build by ``top_peak_counters``.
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
