Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through the plan and reported only faults that they could show. A second reading of the plan against the requirements added three cases (R2 rows). Each row gives the failing case, its severity, the fix that the specification and the design now carry, and the test or run that covers it. Test names are entries of ``dv/tests/manifest.py`` with their test cases in brackets, and every one of them passes with ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A worst-case list is admitted and dispatching. A second carrier triggers with four new sets, its prediction walks hold the frozen-set generator and its misses evict the first list's sets, so the first list's attempts start late and miss the deadline.
     - High
     - Sets that admitted attempts need are pinned until loaded. A miss with every entry pinned is not stored. Dispatch loads pre-empt prediction walks. The plan charges a full generation unless the set was pinned at admission.
     - ``fset`` (``pinning``, ``load_during_walk``), ``sched`` (``test_pinned_sets_not_delayed``, every start checked against the plan) and ``top_review`` (``dispatch_two_carriers``, every record on its release cycle).
   * - DR-2
     - A list with no attempt, or with only invalid attempts, makes no rate-recovery read, so its bank stays in SEARCH and every later beat of the carrier is dropped as an overrun.
     - High
     - Every trigger ends in one list-done event that frees the bank, at once when no attempt needs a read. An empty expansion is rejected with reason ``EMPTY``.
     - ``top_errors`` (``empty_and_invalid``).
   * - DR-3
     - A soft reset while the sink stalls mid-record drops ``res_tvalid`` and merges the cut record with the next. On the input, the rest of a region lands in the old bank and its ``TLAST`` decodes stale LLRs.
     - High
     - The record in flight is finished before the flush. Every bank becomes FREE, every write bank 0, and each carrier discards beats up to and including its next ``TLAST``.
     - ``top_reset`` (``soft_reset_mid_record``, ``soft_reset_mid_region``, each with an access on every port in the first cycle after the reset).
   * - DR-4
     - A table swap while a list still runs changes the RNTI set and threshold under the running attempts.
     - High
     - Expansion copies mode, list size, early termination, deadline, threshold, RNTIs and timestamp into a per-list context that the core and the output read.
     - ``top_review_swap`` (``table_swap_during_list``).
   * - DR-5
     - A rejection record lands on the first cycle of an admitted window, and with the store full further rejections have nowhere to go.
     - Medium
     - Every list owns a window in one table. A rejection gets a one-record window in the first free gap, and its record waits in a per-carrier entry that counts further rejections.
     - ``top_review_reject`` (``rejection_gaps``, ``rejections_sink_stalled``) and ``sched`` (``test_reject_waiting``).
   * - DR-6
     - The admission recurrence (core choice, maximum of three 32-bit times, two additions) does not close in one 1.667 ns cycle.
     - Medium
     - Planning takes up to four cycles per attempt and the budget counts it.
     - ``make synth SYNTH_TOP=tk_sched`` (the planner meets 1,667 ps). The worst-case carrier test that would measure the admission latency is not written yet.
   * - DR-7
     - Comparing a detection with up to 47 kept ones from a RAM needs 47 reads in one five-cycle record time.
     - Medium
     - The kept table is a CAM of flops compared in one cycle.
     - ``top_review_dup`` (``overlapping_levels``, ``many_detections``).
   * - R2-1
     - After seconds of idle time the stored free cycles of idle cores lie far in the past. A wrap-safe compare then sees them as 2^31 cycles ahead and rejects every list, and a plain compare fails at the wrap.
     - High
     - Every stored time has a busy flag that clears when the counter reaches it, and a resource with a clear flag counts as free now.
     - ``sched`` (``test_idle_gap``, two idle gaps of 300,000 cycles) and ``top_idle`` (``idle_gap``, 20,000 cycles). The wrap itself is not reached in simulation.
   * - R2-2
     - A trigger while the carrier's list is in flight is expanded into the carrier's only context before the in-flight check rejects it, so the running list's later records and attempts take the new slot's settings.
     - High
     - The in-flight check runs at the trigger, before expansion, and a list rejected there writes only its rejection entry.
     - ``top_errors`` (``trigger_in_flight``) and ``sched`` (``test_in_flight``, ``test_in_flight_records_waiting``).
   * - R2-3
     - A list triggered after its deadline gets a rejection window at or after ``D``, which has passed, so the record waits for the counter to wrap and the carrier is blocked for 7.16 s. A trigger before any slot start has no ``D``.
     - High
     - The gap search starts at the later of ``D`` and the current cycle plus ``RELEASE_LEAD``, or at the current cycle plus ``RELEASE_LEAD`` without a slot start. A trigger after ``D - RELEASE_LEAD`` is rejected with reason ``LATE_TRIGGER``.
     - ``top_errors`` (``late_trigger``, ``trigger_before_slot``), ``top_review_reject`` (``commit_before_slot``) and ``sched`` (``test_rejections``).

Open findings
-------------

One fault was found by the top-level tests after the design work and has no fix yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - The decoding rules let a CRC bit split a path like an information bit and then prune the child that fails. With two or more paths, one child of every path always passes, so the CRC can no longer reject a block: noise on a candidate with enabled RNTIs is reported as a detection (20 of 20 noise-only inputs at AL 4 in the model). Only the reliability-metric threshold screens such false alarms.
     - High
     - None yet. Deciding CRC bits from the hard decision without a split, and pruning a path whose decision fails, keeps the CRC's detection power at some cost in block error rate. The choice needs the accuracy run and a review of the specification's rules.
     - ``top_banks`` and ``top`` show detections on noise, as the model predicts.

Readings not taken
------------------

The budget reviewer read the 32,000-cycle figure as holding for each of four carriers at once, which would need about 313 cycles per attempt. The requirement sets 1,200 cycles per attempt on two cores, and 48 attempts at 1,200 cycles on two cores is 28,800 cycles, which fits 32,000 only for one carrier on otherwise idle cores. The figure is therefore read as a single worst-case carrier on idle cores, and overlapping carriers are handled by admission against each list's own deadline.

Two reviewers counted the ``N`` = 512, ``K`` = 164, ``L`` = 8 attempt at about 420 to 460 cycles with the plan's fast-node costs, and found the per-stage pointer scheme safe because all paths work on the same node in the same cycles. The node-by-node walk of the present core takes 2,410 cycles for that attempt, so the 1,200-cycle target waits for the fast nodes.
