=====================
Design review results
=====================

.. sectnum::

Review of the plan
==================

The plan was reviewed against the requirements by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
that they could show with a failing case. The plan was then changed. The
table below gives each case, its severity, the change made, and the test or
run that covers it. Test names are those of ``make test``, and formal runs are
those of ``make formal``. Where the covering test does not pass yet, the
known-issues list says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - Appending at a list tail costs two store writes per packet, so two
       single-port banks cannot take one packet in and one out per cycle at
       peak, and delivery drops to about 97%.
     - serious
     - Insertion at the list head with one write, two lists per crossing
       released alternately, four banks with their own free pools, writes
       steered away from the bank being read, and a slot table in flops with
       forwarding.
     - ``sorter_full_rate`` (stall cycles reported), ``sorter`` (back-to-back
       packets of one crossing while the release reads the same bank),
       ``top_peak`` (delivered fraction)
   * - 2
     - An unaligned fast-command word holds the tail of one symbol and the
       head of the next, so decoding one rotated word misreads an isolated
       command at seven of eight offsets.
     - serious
     - Decoding from the 15-bit window of two words at a fixed latency, with a
       SYNC codeword that equals none of its rotations.
     - ``fastcmd``, ``top_fastcmd_align`` (every offset, isolated TRIGGER,
       BCR, ECR and CAL)
   * - 3
     - Crossings without hits send nothing, so a trigger matcher cannot close
       its events, and closing them on the current time ends them too early
       while the release lags.
     - serious
     - The sorter publishes a released-through crossing that advances over
       every crossing in order with the records.
     - ``sorter`` (side-band never ahead of its records), ``trigger_empty``,
       ``trigger_lag``, ``top_trigger_empty`` (every event sent, empty),
       ``top_trigger_release_lag`` (one lane, a burst under overlapping
       windows, no hit of a window lost)
   * - 4
     - After a BCR to 0, a crossing labelled 0 on an idle lane overtakes
       crossing 3,563 still queued on a busy lane, and a receiver merging by
       label reorders them.
     - moderate
     - A 2-bit epoch in crossing start and idle blocks, stepped at every BCR
       and ECR, with receivers merging on epoch and label.
     - ``framer_bcr``, ``top_bcr_in_flight``, ``top_ecr_in_flight``
   * - 5
     - The three synchronized copies of a Gray pointer disagree for a cycle in
       normal operation, so upset counters grow with traffic.
     - moderate
     - Mismatches are counted on source-side copies only, and voters after
       synchronizers mask without counting.
     - ``eoc`` (peak-rate run ends with no upset reported),
       ``top_peak_counters`` (every upset counter reads 0 after a peak-load
       run, seeds 1 to 3)
   * - 6
     - With a 64-crossing sort window and latency 500, the latency buffer must
       hold about 3,100 records against 2,048.
     - moderate
     - The latency buffer depth is derived from the sort window (8,192 entries
       for a window of 64).
     - ``trigger_latency500``, ``trigger_full``,
       ``top_trigger_latency_buffer`` (window-64 build, latency 500 at peak
       load over 2,000 crossings)
   * - 7
     - A one-cycle periphery reset restarts the read pointer while the bx side
       never sees it, so delivered entries are read again and the full flag is
       corrupted.
     - serious
     - A sticky reset request with a four-phase acknowledge in every
       dual-clock FIFO and in the register bridge, with both ports closed
       until both sides have restarted.
     - ``cdc_fifo``, ``eoc``, ``bridge``, ``top_bx_reset_alone``,
       ``top_per_reset_alone`` (resets from one cycle up with an access in
       the first cycle after)
   * - 8
     - A newly enabled lane is given a crossing before the receiver has block
       lock, and a disabled lane drops its queued blocks.
     - serious
     - Lane states off, training, active and draining, with 128 idle blocks
       of training.
     - ``framer_lanes12``, ``framer_lanes41``, ``top_lane_change``
   * - 9
     - A flipped next address in the sorter store cross-links two lists, leaks
       entries and hands out entries still in use.
     - serious
     - SECDED on the slot table, the links and the pool words, and a discard
       of the whole store with every loss counted after an uncorrectable
       error.
     - ``sorter_link_single``, ``sorter_link_double``,
       ``sorter_pool_single``, ``sorter_pool_double``
   * - 10
     - After its own reset the periphery runs on register defaults until the
       registers are sent again, so a trigger meets the wrong mode.
     - moderate
     - The periphery stays in an internal reset with its ports closed until a
       complete register image has arrived.
     - ``bridge``, ``top_per_reset_alone``, ``trigger_per_reset``,
       ``trigger_per_reset_one``, ``top_trigger_per_reset`` (trigger mode at
       latency 100 with triggers through the recovery)
   * - 11
     - Writing a gap record and a due packet in one bx cycle moves the Gray
       write pointer by two steps, and the reader can replay stale entries.
     - serious
     - At most one write per bx cycle, with the gap written in the first
       crossing that has a free entry and no packet due, and an assertion on
       the pointer step.
     - ``eoc`` (overflow draining while packets are due), ``cdc_fifo``
       (pointer step assertion)

The budget review also found that clusters split by super-pixel borders can
raise the packet rate from about 280 to about 320 million per second. The
budgets of the architecture cover both figures, and ``top_peak`` measures the
delivered fraction and lane utilization at the peak load.

Second review
=============

A second reading of the plan and the requirements raised four further cases.
Nothing was run for that reading. Each case was then checked against the
design as below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - A group lost while another group waits leaves its pixels busy, because
       they are never copied into a slot. They stay dead until reset.
     - serious
     - The waiting register keeps the hitmap with the crossing, and the pixels
       of a lost group are released at once.
     - ``superpixel``, ``top_busy_full``
   * - 2
     - After a periphery reset alone the queue of BCR boundaries is empty, so
       every label is wrong until the next BCR.
     - moderate
     - Every crossing record carries the label and event number of its
       crossing, and the periphery takes them from the first record after its
       reset.
     - ``fastcmd``, ``top_per_reset_after_bcr``
   * - 3
     - Synthesis merges the three equivalent copies of a triplicated register,
       and every sign-off check still passes.
     - serious
     - The copies carry keep attributes, and the synthesis script keeps them.
       Unit synthesis runs were checked for the three copies.
     - ``make synth-unit``, ``make synth`` and ``make pnr-synth-oq_top``
       (each fails when a register has lost a copy), ``make netlist-upset``
       (an upset in one copy of three registers of the 32 x 64 netlist)
   * - 4
     - A bx reset restarts the time without a new epoch, so a receiver merges
       a new crossing 5 ahead of an old crossing 299 on another lane.
     - moderate
     - The periphery steps the epoch between the last old crossing it sends
       and the first new one.
     - ``sorter_restart``, ``sorter_restart_twice``, ``framer_restart``,
       ``top_bx_reset_alone``, ``top_bx_reset_in_flight``

Review of the landed periphery
==============================

A reading of the periphery as first landed found the cases below. Each was
fixed in the RTL, and the table names the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 1
     - When the release falls more than four BCR or ECR boundaries behind the
       crossing records, the boundary queue drops one and later crossings
       leave with a wrong label and epoch.
     - serious
     - A history of the 16 newest boundaries, with a pseudo-boundary every
       1,024 crossings. A record older than the history is dropped and
       counted.
     - ``framer_bcr_overload_lane1``, ``framer_overload_loss_lane1``
   * - 2
     - A late or gap record older than the boundary before the current one is
       labelled by extrapolation, which is wrong across a BCR, an ECR or a bx
       reset.
     - serious
     - Labels are taken from the boundaries actually crossed, within a horizon
       that the specification states.
     - ``framer_late_far``, ``framer_late_far_lane1``, ``framer_late_long``
   * - 3
     - A crossing larger than a lane queue can run dry inside the crossing when
       its records come slowly, and the lane format has no filler.
     - serious
     - A FILL control block that receivers skip, and the underrun assertion
       kept.
     - ``framer_big_slow``, ``framer_big_slow_lane1``
   * - 4
     - The lane choice counts queued blocks but not the blocks still being
       packed.
     - moderate
     - The count per lane includes the blocks in the packer and is
       registered ahead of the choice.
     - ``framer_random``, ``framer_lanes12``, ``framer_lanes41``
   * - 5
     - An aged record of the short branch of the 72-column tree waits up to 75
       cycles, and no bound is specified.
     - moderate
     - A merge channel is marked aged while an aged record waits at its
       inputs, and the bound of each build is specified.
     - ``merge_uneven`` (40 seeds, the specified bound checked on each)
   * - 6
     - After a bx reset the sorter takes no input for about 700 cycles while
       it steps over the empty slots of the window, so the ends of column
       overflow at high rates.
     - moderate
     - The sorter takes packets of the new time base during the drain.
     - ``sorter_drain_sparse``, ``sorter_drain_full``,
       ``top_bx_reset_in_flight`` (every missing hit inside a gap count),
       ``top_bx_reset_peak_m32``, ``top_bx_reset_peak``
   * - 7
     - The register image crosses into the periphery without a timing
       constraint on its data path.
     - moderate
     - A data-path-only maximum delay in the constraints.
     - ``make synth``
   * - 8
     - Two bx resets so close that no crossing record of the middle time base
       reaches the periphery step the epoch once, and packets of the middle
       time base are labelled in the later one.
     - serious
     - A 2-bit time-base number travels with crossing records, periphery
       records and event heads. The epoch steps once per bx reset, and a
       packet of another time base is sent late and labelled only from
       boundaries of its own time base.
     - ``sorter_restart_skip``, ``framer_restart_skip``,
       ``framer_restart_skip_lane1``, ``top_bx_reset_twice``,
       ``top_bx_reset_twice_apart``, ``top_bx_reset_late_twice``
   * - 9
     - A record of the old time base that reaches the framer after the restart
       release is labelled in the new time base.
     - moderate
     - The record is labelled from boundaries of its own time base, or
       dropped and counted when the history holds none.
     - ``framer_restart_skip``, ``top_bx_reset_late``,
       ``top_bx_reset_late_twice``
   * - 10
     - At a peak-load bx reset on the default build, a packet that arrives
       before the end-of-column buffer reopens is sent to a gap crossing.
     - moderate
     - A four-entry start queue at the end of column holds such packets and
       writes them first.
     - ``eoc`` (start-queue case), ``top_bx_reset_peak``,
       ``top_bx_reset_peak_m32``
   * - 11
     - Records that the framer drops because it cannot label them are missing
       from the loss balance.
     - serious
     - The framer's losses are added to the sorter's in the periphery loss
       counters, in the same cycle when both occur.
     - ``seu``, ``seu_access``, ``top_framer_loss_counted``,
       ``top_framer_loss_bcr``, ``top_peak_counters``
   * - 12
     - Upsets in the merge, the trigger matcher, the framer and the register
       bridge are corrected but not counted.
     - moderate
     - An upset output per unit (one per clock domain for the bridge) into
       the periphery and bx upset counters.
     - ``merge``, ``trigger_upset``, ``framer_upset_random``,
       ``framer_upset_events``, ``bridge``, ``top_upset``
   * - 13
     - The fast-command corrected and dropped counts are kept twice, in the
       decoder and in the counter bank, with different rules.
     - minor
     - The decoder gives increment strobes, and the register file's
       CORRECTED and DROPPED addresses are served as aliases of the counter
       bank's counters.
     - ``fastcmd``, ``slowctrl``, ``top_registers_100k``,
       ``top_fastcmd_lock``, ``top_counter_atomic``
   * - 14
     - Nothing showed that a hit is neither lost nor duplicated between the
       super-pixel and the merge output.
     - moderate
     - Proofs from the discriminators of a column: unbounded to the column
       bus, bounded to the merge output. The same properties run as
       concurrent assertions in simulation.
     - ``make formal-chain_sp_column``, ``formal-chain``, ``chain``, and
       outside CI ``formal-chain_sp`` and ``formal-chain_drop_reach``
       (``make formal-all``), whose last runs stopped before their depth
   * - 15
     - Under Verilator, assertions read the random ``$past`` history and the
       random first value of the periphery's internal reset at the first
       clock edge, so the testbenches failed at start-up.
     - moderate
     - Each affected assertion section is held off at the first clock edge
       only.
     - ``cdc_fifo``, ``eoc``, ``tmr_upset`` and the 32 x 32 ``top_*`` tests
       under Verilator (``make test SIM=verilator``)
   * - 16
     - The framer's packer missed the periphery clock in synthesis of the
       default build, through the room check's adder chain, the shifter's
       fan-out of the fill and the serial lane choice.
     - serious
     - Room judged on the registered fill, a copy of the fill for the
       shifter, the released count taken against the registered fill, and
       a parallel lane choice with a registered one-hot result.
     - ``make synth-top`` (no packer endpoint fails), ``framer_random`` and
       the framer unit tests
   * - 17
     - The 512 x 512 build was never simulated, because the simulator did not
       load it within the time CI gives a test.
     - moderate
     - The default and 512 x 512 builds run their top-level tests from one
       Verilator model each, built from a library of one column.
     - ``top_smoke_m512``

   * - 18
     - The label queue's pick function read the queue entries directly and
       was called from continuous assignments, so simulation did not follow
       a change of the entries that the netlist follows.
     - serious
     - The entries are passed to the function as an argument.
     - framer unit tests in the simulator and Verilator
   * - 19
     - The first-edge guard of the assertion sections, a flop with an
       initial value, was written out again in 18 files.
     - minor
     - One verification-only module, ``oq_assert_start``, instanced in each
       assertion section.
     - unit tests of the 18 modules in both simulators, ``top_smoke_m32``,
       ``make lint-m32``, ``make elab-m32``
   * - 20
     - After the packer's changes the periphery still missed 384 MHz, on the
       label queue's boundary lookup into the framer, the lane control into
       the framer's second stage, the trigger queue's loss ages, the trigger
       reader's prefetch and the counter bank's statistics counters.
     - serious
     - Registered queue masks with one-hot picks, both loss ages formed
       before the discard decision, prefetch reads written as they return,
       decoded lane flags held in the lane state, the counters' clear applied
       after the adder. No latency changed.
     - ``make synth-top``, ``make synth-unit`` of ``oq_framer``,
       ``oq_trigger`` and ``oq_seu_per_bank``, the framer, trigger and
       counter unit tests
   * - 21
     - The super-pixel's and pixel's assertions gave every station its own
       copy of the super-pixel code in the Verilator model, which ran the
       default build at about 36 bx cycles per second.
     - moderate
     - Each property is written once per column over vectors of all
       stations (``oq_station_checks``), and the column library is verilated
       with the passes that kept per-station names switched off.
     - ``superpixel``, ``column``, ``column8``, ``chain`` in both
       simulators, and the run times of ``top_peak`` and
       ``top_matrix_config_sample`` in ``make test``
   * - 22
     - Verilator inlined every task of the top-level testbench into one
       function of 400,000 lines, which gcc took minutes to compile for every
       model.
     - moderate
     - The shared tasks and each test are class methods, which Verilator
       emits as functions of their own.
     - every 32 x 32 top-level test in both simulators, ``top_smoke_default``
   * - 23
     - The late-record tests did not make a late record certain, so a seed
       could leave the check with nothing to check.
     - moderate
     - Two holds of full packets on one lane. The first makes late records
       before the bx reset, and the second keeps the sorter input stalled up to
       it. The test requires both kinds.
     - ``top_bx_reset_late``, ``top_bx_reset_late_twice``, seeds 1 to 3 in
       both simulators
   * - 24
     - ``top_upset`` failed under Verilator, because a hierarchical block
       keeps its own copy of the upset package and the probes inside it
       registered there.
     - minor
     - The models of the tests that carry the upset probes have no
       hierarchical block.
     - ``top_upset``, ``top_counter_resets`` under Verilator

Review of the reset changes
===========================

The read-out of the end-of-column buffer at a bx reset, the drop of records
before the first crossing record after a periphery reset, the matcher's
truncation against that record and the registered bx reset were reviewed by
a reviewer who had no part in them. The review read the code, the changes
and the interface, and ran nothing. It worked through a second bx reset
during the read-out, a bx reset with the periphery stalled and a periphery
reset after it, the Gray pointers during the drain, an acknowledge cut by a
periphery reset, the flush walk, the matcher's first-record flag and a
one-copy upset of the reset register, and found no fault there. The faults
it found and the changes made for them are given below. Each named unit case
failed on the design before its change and passes after it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 25
     - A bx reset is followed by a periphery reset alone before the end of
       column reopens. The periphery reset clears the time-base number,
       while the start queue, the pending gap and the flushed entries keep
       the number of the time base before the bx reset. A kept record whose
       crossing falls after the periphery's first crossing record then
       carries the current number and leaves with a label of the current
       time base, uncounted.
     - serious
     - The time-base number is kept through a periphery reset alone and is
       cleared only after both resets have overlapped for three cycles as
       the bx domain sees them, which takes five bx cycles at the ports. An
       end of column clears its kept state after one cycle, so the number is
       never cleared without it. A kept record of the old time base then
       carries a number of which the periphery holds no boundary, and the
       framer drops and counts it.
     - ``fastcmd`` (periphery reset alone while records flow and after a bx
       reset, and a one-cycle overlap, with the number checked every cycle),
       ``top_bx_then_per_reset`` (kept records of the old time base dropped
       and counted exactly, seeds 1 to 3)
   * - 26
     - The three copies of the time-base number take their reset from one
       synchronizer of the periphery reset, so a single upset in it clears
       the number without a counted mismatch.
     - moderate
     - The periphery reset passes three synchronizers and a voter
       (``oq_tmr_reset_sync``). A disagreement that leaves the voted value
       as it was is counted with the decoder's other upsets, and one that
       comes with a change of the reset, as at a metastable edge, is not.
       The synchronizers of the end of column and of its buffer that guard
       the kept state are voted in the same way.
     - ``fastcmd`` (upset case with the last stage of one synchronizer copy
       forced), ``eoc`` (one copy of either synchronizer forced inside a bx
       reset with the start queue and the gap holding packets, and outside
       it)
   * - 27
     - A packet that finds the start queue full is dropped into the pending
       gap even in the cycle in which the queue writes its head and frees a
       slot.
     - minor
     - The push takes the slot freed by the head write of the same cycle.
       The buffer's ready reaches the push through the head write alone, at
       the depth at which it reaches the packet write.
     - ``eoc`` (start queue full at the reopening under a packet in every
       crossing, no drop while the buffer is open)

Review of the release changes
=============================

The RTL changes made since the review of the reset changes were reviewed by
a reviewer who had no part in them. They are the split of the sorter into
``oq_sorter`` and ``oq_sorter_slots`` with the staging update of its free
pools, the chip-wide totals of the counter bank, the time base, restart flag
and voted CAL of the fast-command decoder, the voted write data of the
configuration window, the registered bx reset, and the changes to
``oq_top`` and ``oq_periphery``. The changes to the pulse sequencer, the
register file, slow control, the I2C target, the bridge, the column and the
token ring only move the reset term of their assertions, and were read as
well.

The diffs of these files were read in full, and so were ``oq_seu_sum``,
``oq_seu_bx_bank``, ``oq_sorter_slots``, ``oq_bx_reset``, the counter access
path of ``oq_seu_access`` and the internal reset and time base of
``oq_periphery``. The code moved out of the sorter was compared with the
code before the split and differs only in port names. The state machine of
the sorter, the label queue and the merge were read only where a case led
into them. The framer, the end of column outside its start queue and
reset, and the trigger matcher outside its queue and loss counts were not
read for this review. The review worked through the totals at a clear,
at saturation and at a bx reset, the read of a total in the cycle of an
increment, the restart flag while the crossing FIFO is closed, the
time-base number at resets of each domain alone and together, a single
upset in each voted register that the changes added, and a jump of the
14-bit crossing time, and found no fault there.

The changes that followed were read in full as they were made: the changes
for cases 25 to 27 (the time-base number kept through a periphery reset
alone, the voted periphery-reset synchronizers and the start-queue push),
the trigger queue's lost flag written a cycle after its entry, the aged
flags of the merge taken without their valid, and the matcher's loss queue.
Only the loss queue gave a fault (case 32).

The faults found are given below. Cases 28 to 31 lie in registers that a
single upset reaches without a vote. No test of the project was run. The
effect at the sorter of cases 29 and 30 was confirmed with a scratch
testbench of the sorter alone in Verilator, which is not part of the
project and applies the upset as a jump of the sorter's time or a restart
flag at its input. It sends one crossing record every ten periphery cycles
and one packet per record from 100 crossings before it, 3,000 records in
all. The upsets themselves were not injected. Case 32 was confirmed with a scratch
testbench of the loss queue alone. Every case has since been fixed and
tested as its row gives. The tests of the fixes of cases 28, 29 and 31 fail
when a scratch copy of their testbenches flips all three copies of the
register rather than one (seed 1 of ``seu``, ``top_upset`` and
``top_trigger_upset``).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 28
     - The internal reset of the periphery (``run_rst_n_r`` in
       ``oq_periphery``) is one flop. A single upset that clears it while
       the register image is valid resets the merge, the sorter, the
       trigger matcher and the framer for one periphery cycle. Every record
       they hold is lost without a count, the lanes drop to zero and
       retrain, and no upset is counted. During a bx reset, while the bridge
       holds its valid flag low, the periphery stays in reset until the
       register image is sent again, and the old time base that it was
       draining is lost.
     - serious
     - The internal reset is held in a voted register that reloads its
       voted value in every cycle. A second voted register of the same
       value gates the inputs, so that the buffer tree of the reset stays
       off the paths from the ports. A disagreement in either sets the
       periphery's own upset output in the next cycle, which ``PER_UPSETS``
       counts as one unit with the time base of case 29.
     - ``top_upset`` (one copy of each register flipped under traffic,
       every hit delivered, no lane receiver losing lock and one count each
       in ``PER_UPSETS``, seeds 1 and 2)
   * - 29
     - The time base of the periphery (``now_r``, ``now_valid_r``,
       ``restart_r``, ``xing_valid_r`` and ``xing_r`` in ``oq_periphery``)
       is held in single flops. In trigger mode, an upset of bit 12 of
       ``now_r`` for one crossing moves the sorter's open window 4,096
       crossings ahead, and the window never moves back. The sorter releases
       every crossing up to it and discards the packets of about the next
       3,600 crossings as late, counted only in ``LATE_PACKETS``. The
       matcher completes every event in that time on the advanced
       released-through crossing, without the records still on their way,
       and does not mark it truncated. In the scratch testbench a jump of
       4,096 at record 1,000 made 2,000 of 3,000 packets late, against none
       without it. An upset that sets ``xing_valid_r`` between two records
       gives the last record again, and a TRIGGER in it gives a second event
       with the same event number.
     - serious
     - The time with its valid flag, the whole crossing record and its
       valid and restart flags are held in three voted registers that
       reload their voted value in every cycle. The merge, the sorter, the
       matcher and the framer take the voted values, and a disagreement is
       counted as in case 28.
     - ``top_trigger_upset`` (trigger mode, one copy each of the time, the
       record's crossing, its trigger flag and its valid flag flipped under
       traffic, the time and the crossing moved ahead by 512 to 4,096
       crossings, every event and every hit in its window delivered, and
       ``PER_UPSETS`` up by four, seed 1), ``top_upset``
       (one copy of each of the three registers flipped at a random bit,
       seeds 1 and 2)
   * - 30
     - The fast-command decoder votes its restart flag up to the crossing
       record, but the record register (``record_r`` in ``oq_fastcmd``), its
       valid flag and the entries of the crossing FIFO are single copies. An
       upset that sets the restart bit in a running time base writes a
       restart record. The sorter then drains and reopens 16 crossings back,
       so the packets of older crossings still on their way are late, in
       trigger mode the matcher drops every pending trigger whose event has
       not started, and the epoch steps, with no upset counted. In the scratch testbench, in
       triggerless mode, such a record at record 1,000 made 84 of 3,000
       packets late. An upset that clears the valid flag in the crossing of
       a BCR loses the record. The next record's label then jumps without a
       step, so the epoch does not step at the BCR, the crossings after it
       share the epoch of older crossings with higher labels, and
       ``FAST_BCRS`` misses the command.
     - moderate
     - The whole record, its valid flag included, is a self-correcting
       triplicated register of the decoder, counted in ``BX_UPSETS``. The
       crossing FIFO (``oq_xing_fifo``) carries each record with an extended
       Hamming code over all of its fields, which takes seven bits where
       three copies of the four flags would take eight. An entry with one
       flipped bit is corrected at the read side, and every entry with a
       code error is counted once in ``PER_UPSETS`` as it is read.
     - ``fastcmd`` (the restart flag set in each copy in a running time
       base, the valid and BCR flags cleared in one copy of a BCR record,
       and a random bit of one copy in every run with upsets), ``xing_fifo``
       (one or two flipped bits of waiting entries, under traffic and with
       the FIFO full), ``top_upset``
   * - 31
     - The clear of the bx counters reaches the bank through single flops,
       ``bx_clear_r`` in ``oq_seu_access`` and the new ``total_clear_r`` in
       ``oq_seu_bx_bank``, although the access control ahead of them is
       voted. An upset that sets ``bx_clear_r`` for one cycle clears every
       bx counter. One that sets ``total_clear_r`` clears the four totals
       alone, which then no longer equal the sums of their column counters.
       The losses counted until then drop out of the balance that
       ``top_peak`` checks, and no upset is counted.
     - moderate
     - Both flags are held in voted registers that reload in every cycle.
       A disagreement of the bx clear joins the upset output of the access
       path, and one of the totals' clear is a source of its own in the
       bank, both counted in ``BX_UPSETS``.
     - ``seu`` (one copy of each flag set for one cycle with every counter
       holding a count, each counted once in ``BX_UPSETS`` and every
       counter read back unchanged, seeds 1 to 3)
   * - 32
     - This case concerns the loss queue of the trigger matcher
       (``oq_trigger_defer``), which holds the count of a record freed
       before no later trigger can select it. A held record of crossing c
       is counted in the cycle after the matcher takes the crossing record
       of c + 500. With TRIGGER_LATENCY at 500, a TRIGGER in that record has
       a window that starts at c, but the window reaches the queue's
       crossing map one cycle after the count, so the record is counted in
       ``UNMATCHED_PACKETS`` rather than ``TRUNCATED_PACKETS``. A scratch
       testbench of ``oq_trigger_defer`` alone showed it. The record of
       crossing 2,000, held from crossing 2,150, was counted as unmatched at
       crossing 2,500 with a latency of 500, and as truncated with a latency
       of 499, whose trigger at crossing 2,499 holds it as well.
     - minor
     - The queue holds every count in the cycle after a trigger is
       accepted, while that trigger's window is written into the map. A
       count therefore sees the window of every crossing record that the
       matcher has taken, at any latency and at any spacing of the crossing
       records, and a count waits at most one cycle per trigger.
     - ``trigger_latency_max_raise`` (seeds 1 and 2) raises the latency from
       300 to 500 after records were freed, and checks both counts against
       the model. On the queue without the change it fails with 18 and 20
       truncation losses counted as unmatched.

Review of the periphery before release
======================================

The periphery was read for data corruption, hangs, uncounted losses and
paths not pipelined for the periphery clock. The files read in full were
``oq_xing_fifo``, ``oq_fastcmd``, ``oq_periphery``, ``oq_trigger_defer``,
``oq_trigger_queue``, ``oq_trigger_reader``, ``oq_trigger``, ``oq_merge``,
``oq_merge_node``, ``oq_eoc`` and ``oq_sorter_release``. The framer and the
label queue were not read. Each case below was shown by a unit test that
fails on the RTL before the change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 33
     - An event whose start has left when a bx reset arrives is finished
       with the records of its window. While its output is held back, the
       sorter can deliver records of the new time base, which the matcher
       writes into its buffer behind the event's records. The event reader
       placed them by crossing against the old window, so a record of the
       new time base whose crossing lay before the window start was sent
       inside the old event with a wrong offset. When the event then ended,
       the reader also took the crossing of its mark, which belongs to the
       old time base, as the last freed crossing of the new one, so a later
       event of the new time base was marked truncated with nothing lost.
     - serious
     - The reader ends an event at the first entry whose time-base number
       differs from that of the event, and an event of an older time base
       leaves the freed crossing alone.
     - ``trigger_restart_stall`` (seeds 1 and 2) holds the output from an
       event start, takes a bx reset inside that event and releases the
       output after records of the new time base have been written. Before
       the change seed 1 failed with records of crossing 3 sent at offset 1
       of the old event, and seed 2 with the first event of the new time
       base marked truncated.
   * - 34
     - After a bx reset the matcher counts the entries of the old time base
       left in its buffer that no event has sent as unmatched. An event
       that ended in the cycle of the restart flag rewound its read to the
       mark of the next window, whose trigger the restart then dropped, so
       the records that the event had sent from that mark on were read
       again and counted as unmatched as well. The same held for an event
       left running by the reset whose mark had stopped before it, and the
       end of the last event, which tells such records apart, was forgotten
       at once when the new time base made its crossing look old.
     - minor
     - An event ending with the restart flag or after it frees every record
       it read, and the end of the last event keeps its time-base number,
       is compared only with records of that time base and is aged only
       within it.
     - The trigger tests check, where resets keep the counts from balancing
       exactly, that no more packets are counted as lost than were left
       unsent. Before the change ``trigger_refused_restart`` failed on seeds
       1, 2, 3, 5 and 6 with three to seven packets both sent and counted,
       and ``trigger_restart_stall`` on seed 3 with 17.
   * - 35
     - After a bx reset the write side of the crossing FIFO opens only at the
       end of its reset handshake, at crossing 7 with the periphery out of
       reset. With ``LOCK_COUNT`` of 1 to 3 the fast-command decoder locked
       before that and acted on a TRIGGER, BCR or ECR whose crossing record
       the closed FIFO then dropped without a count. A lost trigger gave no
       event and no refused count, and a lost BCR or ECR gave no epoch step.
     - serious
     - The decoder counts itself locked only once the FIFO has been ready
       since the bx reset and the FIFO's own write reset, in a voted flag of
       its own, so that a command before then is counted in
       ``FAST_DROPPED``. The write side of the FIFO is reset only while both
       resets are asserted, so a bx reset alone leaves it open, and the
       interface gives the opening at crossing 0 after a bx reset alone.
     - ``fastcmd_reset_commands`` sends each command after 1 to 8 SYNC
       symbols at several alignment offsets after a bx reset alone, after
       both resets, with the periphery reset held past the bx reset, and
       with a bx reset during the FIFO's restart. Before the change it lost
       6 of 12 commands. The top-level decoder model of the testbench opens
       the path at crossing 0 after a bx reset alone, and
       ``top_bx_reset_alone`` and ``top_fastcmd_lock`` check the lock time
       against it.

Review of the fine-time change
==============================

The change that adds the fine time and, later, the per-pixel packet mode was
reviewed against the requirements by a reviewer who had no part in it. The
cases found are given below in the order of the review. The per-pixel packet
mode is not built yet, so its case is open.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - 36
     - With the per-pixel mode on, a change of FINE_TIME takes effect at a
       crossing that the receiver cannot know, so a receiver reading pixel
       tokens without fine time takes the fine-time nibble of the next token
       as its tag, and a fine time equal to the END or GAP tag ends the
       crossing early.
     - serious
     - Pixel tokens get two tags, one without and one with fine time, as
       PACKET and PACKET_FT do.
     - Open, because the per-pixel mode is not built yet. Its toggle test
       under traffic will cover it.
   * - 37
     - The pixel took the fine time at the edge that detects the hit. A TDC
       finishes only after the edge that it measures, so for a rising edge
       late in the crossing (bin 15) it cannot present the value at that same
       edge, and the pixel took a stale value.
     - serious
     - The TDC presents the value during crossing T+1, and the pixel takes
       the value sampled at that crossing, at the edge that accepts the hit.
       The super-pixel copies it no earlier, which costs no latency.
     - ``superpixel`` and ``superpixel_sp2x4`` (capture cases with bins 0
       and 15 and wrong values in every other crossing), ``chain``, and every
       top-level test, whose TDC model presents each value only in the
       crossing after its hit and random values at every other crossing
       (``top_peak_ft``, ``top_ft_toggle`` among them)
   * - 38
     - A hit made by the test pulse alone has no edge at the TDC, so the value
       presented is stale and the model cannot predict it.
     - moderate
     - Such a hit takes fine time 0, and a real edge that meets the pulse
       keeps the TDC value. The interface states both cases.
     - ``top_ft_pulse`` (pulses with and without an edge, with a nonzero
       value forced onto the port), ``superpixel`` (test-pulse cases)
   * - 39
     - A pixel hit at crossing 100, done at 102 and held busy by full slots
       takes a second rising edge at 110 as a lost hit, and the rule "take the
       port in the crossing of a hit" replaced its fine time with that of the
       lost edge, which was then delivered with crossing 100.
     - moderate
     - The pixel takes the fine time only for a hit that it accepts, under
       the condition that starts its ToT, and an assertion
       (``a_fine_holds``) checks that the value holds while the pixel is
       busy.
     - ``top_ft_busy`` (a pixel in a held slot and one of the waiting group
       hit again with other TDC values, lost edges counted exactly),
       ``superpixel`` (busy-hold cases)
   * - 40
     - An undriven fine-time port put unknown values into the hit data of
       every record of the tests written before it.
     - low
     - Every testbench drives the port from a TDC model, and the interface's
       port table lists it.
     - Every test of ``make test`` drives the port. With FINE_TIME clear the
       release 1.0 tests pass unchanged, and the framer's blocks on every
       lane were compared with those of release 1.0 (see the README).
