============
Known issues
============

.. sectnum::

Failing tests
=============

The tests below fail and stay in the suite. ``make test`` reports them as
known issues and does not fail on them.

- ``framer_bcr_overload_lane1`` The one-lane build is loaded with four lanes'
  traffic and BCRs. The release then falls more than four BCR or ECR
  boundaries behind the crossing records, the label queue drops a boundary,
  and later crossings carry a wrong label and epoch.
- ``top_bx_reset_in_flight`` While the periphery sends the crossings it held
  before a bx reset, the sorter takes no input for about 700 periphery cycles,
  because it steps over every slot of the window one per cycle. Under the
  test's burst of half a packet per column per crossing the ends of column
  fill, and the hits of crossings 36 to 62 are dropped into gap crossings. The
  specification allows that loss, and the test still demands delivery, so
  either the sorter drains faster (skipping empty slots) or the test accepts
  hits that gap crossings account for.
- ``merge_uneven:2`` An aged record from a column of the short branch of the
  72-column tree waits up to 75 cycles, and the testbench allows 40 (ten per
  tree level). The specification gives no bound on that wait, and 16 of 40
  seeds fail the same way, so the bound of the test or a bound in the
  specification is still to be settled.
- ``top_smoke_m512`` The simulator does not finish loading the 512 x 512
  build within the twenty minutes that CI gives the test (it was still loading
  at 6.4 GB after four minutes in an earlier run), so the test times out.

Missed targets
==============

- ``make ci`` takes far longer than its ten-minute aim (2,664 s on 8 cores in
  the last run of ``.ci/run``). The simulator loads a 256 x 256 build in about
  five minutes, ``top_peak`` takes about nine minutes, and the 512 x 512 smoke
  test runs to its twenty-minute limit.

Features not built yet
======================

- The trigger-matched mode (``oq_trigger``), the event start block and the
  crossing-offset token. The MODE, TRIGGER_LATENCY and TRIGGER_WINDOW
  registers are stored and copied into the periphery but act on nothing, and
  the trigger-mode target of the requirements is not measured.
- The test-pulse sequencer. CAL is decoded and counted, and the test-pulse
  input of the matrix is tied low.
- Matrix configuration loading and readback over I2C. The configuration bus
  of the columns is tied off, so every pixel runs with its reset configuration
  (unmasked, no test pulse).
- The counter bank (per-column hit, loss, overflow, late and upset counters,
  periphery loss and upset counters) and its registers. Losses are therefore
  reported only by gap crossings on the lanes, and the requirement that every
  missing hit appears in a loss counter cannot be checked yet.
- The RAM wrapper has no mapping to the ASAP7 macros in synthesis, so
  ``make synth-unit UNIT=oq_sorter`` only runs with the RAM as a black box
  (``BLACKBOX=oq_ram_sp``) or a small store.
- ``make pnr``, the equivalence check of routed netlists, ``make coverage``, the
  netlist test with single-copy upsets, and a run of ``make synth`` on the
  default build.
- The formal proofs of nothing lost or duplicated from super-pixel to merge
  output and of exact trigger matching.

Weaknesses found by reasoning
=============================

- A crossing larger than a lane queue starts on its lane once the queue is
  full. If its records then arrive slower than about one block every four
  cycles, the lane runs dry inside the crossing, because the lane format has
  no filler block. The framer's underrun assertion fires in that case.
- A late or gap record older than the BCR boundary before the current one is
  labelled by extrapolation, which is wrong if a BCR or ECR lies in between. A
  late record of the old time base that arrives after a bx reset is labelled
  in the new one.
- The lane choice counts the blocks in the lane queues but not the up to four
  blocks still being packed.
- The lane receivers of the testbench compare epochs modulo 4, so they cannot
  order a crossing held back across more than two epoch steps.
- State upsets in pixels and super-pixels, and in the read-side pointer copies
  of the end-of-column FIFO, are corrected but not reported, because those
  units have no port for them. Slot and waiting-group hitmaps are unprotected
  packet data, and an upset there can hold a slot or leave a pixel busy until
  reset.
- The register image crosses into the periphery held stable by the bridge
  handshake, and the constraints do not yet give that path a data-path-only
  maximum delay.
- At full size, with the RAM wrapper as a black box, synthesis of the sorter
  meets the 384 MHz clock (+263 ps), but its layout estimate misses it by
  25 ps (``make synth-unit UNIT=oq_sorter BLACKBOX=oq_ram_sp
  MEMORY_BITS=32768``). The path runs from store read data through the link
  correction to the store address.
- The sorter counts at most three corrections per cycle and saturates its loss
  counts at 16 bits, and the merge treats a record more than 8,192 crossings
  past the age limit as young. The sorter's store-full stall can start while
  free entries remain in one bank only.
- After a bx reset, packets of the new time base that wait at the sorter
  input while the periphery sends the old crossings can be sorted into the
  time base after a second bx reset, with its epoch and labels. Two bx resets
  so close that no crossing record of the time base between them reaches the
  periphery step the epoch once instead of twice. Both were seen in probes
  outside the suite.
- The faulty line of mutant M31 (a free pool taking a push and a pop in one
  cycle) cannot be reached from the sorter, whose store never reads and
  writes one bank in the same cycle, so only ``sorter_pool`` covers it.
- The sorted-order proof is bounded at depth 18 and leaves out the restart
  after a bx reset. The FIFO upset proof uses one clock for both sides, so
  clock ratios are covered by simulation only.
- Verilator lints ``oq_top`` whole on the 32 x 32 build only, because the
  larger builds exceed the machine's memory. On the others it lints every
  module that ``oq_top`` instantiates, and slang reads the whole design.
