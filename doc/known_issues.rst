============
Known issues
============

.. sectnum::

Failing tests
=============

The tests below fail and stay in the suite. ``make test`` reports them as
known issues and does not fail on them.

- ``top_smoke_m512`` The simulator does not finish loading the 512 x 512
  build within the twenty minutes that CI gives the test. It cannot keep a
  compiled model while the DUT starts from a state drawn from the seed, and
  Verilator was not tried on this build, because its first pass elaborates
  the whole design (5.2 GB at 256 x 256) when the parameterized column cannot
  be a hierarchical block.
- ``top_bx_reset_peak`` On the default build at peak load, a bx reset still
  sends one packet (one hit) to a gap crossing while the sorter drains the old
  time base. The same test passes on the 32 x 32 build
  (``top_bx_reset_peak_m32``, seeds 1 to 8).

Missed targets
==============

- The CI run (``make ci``) takes far longer than its ten-minute aim and the
  twenty minutes asked of it. The last run of ``.ci/run`` took 4,232 s on 8
  cores. The simulator loads each full-size build once per test (five to
  seven minutes each), ``top_peak`` and ``top_trigger_target`` ran for 914 s
  and 670 s, and the 512 x 512 smoke test runs to its twenty-minute limit.
- Synthesis of the default build (``make synth``) misses the 384 MHz
  periphery clock by 112 ps (285 ps in the layout estimate) on 17 endpoints
  in the framer's packer (``waiting_known_r``, ``waiting_epoch_r``), through
  a wide fan-out and an adder chain. ``make synth-unit UNIT=oq_framer`` meets the clock by
  1.5 ps on its own. The trigger matcher meets it by 38 ps (3 ps in the
  layout estimate).

Features not built yet
======================

- The layout run (``make pnr``), the equivalence check of routed netlists, ``make coverage``
  and the netlist test with single-copy upsets.
- The proof that nothing is lost or duplicated covers the end of column and
  the merge only, bounded at depth 26 with both sides of the end of column on
  one clock, and leaves out the super-pixel. The overflow properties and
  "every written packet leaves" are checked in simulation only (``chain``).
- The trigger-matching proofs are bounded at 16 cycles (general case) and 20
  cycles (overlapping windows), on a buffer of 4 entries and 2 pending
  triggers, without mode changes or bx resets.
- The mutant table holds no row of the trigger matcher or of the counter
  bank yet. Their units are in the table and join the run once rows are
  drawn for them.
- Upsets in the merge, the trigger matcher, the framer and the register
  bridge are corrected but not counted, because those units have no upset
  output.
- Under Verilator, ``cdc_fifo``, ``eoc`` (seed 1), ``tmr_upset`` and every
  ``tb_top`` test fail at start-up: Verilator starts the history that
  ``$past`` keeps from random values, so ``a_clear_to_zero`` of the FIFO
  side fails at the first clock edge, and periphery, framer and sorter
  assertions fire while the first reset is asserted. Every other testbench
  passes under Verilator (``make test SIM=verilator``), as listed in
  ``tools/README.rst``.

Weaknesses found by reasoning
=============================

- Two bx resets so close that no crossing record of the middle time base
  reaches the periphery step the epoch once instead of twice, and packets of
  the middle time base can be labelled in the later one. Neither the sorter
  nor the framer can see the second reset. A packet of the middle time base
  still held at the sorter input is sent as late.
- A record of the old time base that reaches the framer after the restart
  release is labelled in the new time base, because records carry no
  time-base tag.
- Crossings before the first crossing record after a periphery reset are
  labelled by counting back from it. A BCR or ECR that acted while the
  periphery discarded crossing records makes those labels wrong.
- Records that the framer drops because they are older than its label
  history are counted on its loss outputs, which are not yet connected to the
  periphery loss counters.
- A gap record whose first loss is newer than the periphery's latest
  crossing record would be dropped and counted by the framer. It was not seen
  in the tests.
- After a run of dropped crossings the 2-bit epoch can alias, so receivers
  cannot order across it. The testbench's lane merge orders labels within
  half the label range only.
- The trigger matcher's 2-bit time-base tag can mistake an old entry for a
  current one after more than three bx resets while the sorter still drains.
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
