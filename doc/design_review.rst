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
     - ``sorter`` (side-band never ahead of its records). The trigger matcher
       is not built yet, so the event cases are in the test plan only.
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
     - ``eoc`` (peak-rate run ends with no upset reported)
   * - 6
     - With a 64-crossing sort window and latency 500, the latency buffer must
       hold about 3,100 records against 2,048.
     - moderate
     - The latency buffer depth is derived from the sort window (8,192 entries
       for a window of 64).
     - Not built yet. The window-64 trigger test is in the test plan.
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
     - ``bridge``, ``top_per_reset_alone``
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
     - ``make synth-unit``. An upset forced into a single copy of the netlist
       is not run yet.
   * - 4
     - A bx reset restarts the time without a new epoch, so a receiver merges
       a new crossing 5 ahead of an old crossing 299 on another lane.
     - moderate
     - The periphery steps the epoch between the last old crossing it sends
       and the first new one.
     - ``sorter_restart``, ``sorter_restart_twice``, ``framer_restart``,
       ``top_bx_reset_alone``, ``top_bx_reset_in_flight``
