Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through the plan and reported only faults that they could show. A second reading of the plan against the requirements added three cases (R2 rows). Each row gives the failing case, its severity, the fix that the specification and the design now carry, and the test or run that covers it. Test names are entries of ``dv/tests/manifest.py`` with their test cases in brackets, and ``make test`` runs every one of them.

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
     - Planning takes up to four cycles per attempt and the budget counts it. The worst-case carrier test has since been written as ``top_latency`` (``worst_case_carrier``), which checks that a 48-attempt list at ``K`` = 164 on idle cores, with ``D`` at most 32,000 cycles after ``TLAST``, is admitted, that its 48 decodes end within 32,000 cycles of ``TLAST`` and that every record leaves on its release cycle.
     - ``make pnr PNR_BLOCK=tk_subsys`` (the routed subsystem, planner included, meets setup at 1,667 ps at WC) and ``top_latency`` (``worst_case_carrier``). Synthesized alone (``make synth SYNTH_TOP=tk_sched``), the scheduler misses the timing report by 16.1 ps on dispatch paths and meets the layout estimate.
   * - DR-7
     - Comparing a detection with up to 47 kept ones from a RAM needs 47 reads in one five-cycle record time.
     - Medium
     - The kept table is a CAM of flops compared in one cycle.
     - ``top_review_dup`` (``overlapping_levels``, ``many_detections``).
   * - R2-1
     - After seconds of idle time the stored free cycles of idle cores lie far in the past. A wrap-safe compare then sees them as 2^31 cycles ahead and rejects every list, and a plain compare fails at the wrap.
     - High
     - Every stored time has a busy flag that clears when the counter reaches it, and a resource with a clear flag counts as free now.
     - ``sched`` (``test_idle_gap``, two idle gaps of 300,000 cycles), ``top_idle`` (``idle_gap``, 20,000 cycles), ``sched_wrap`` (``test_idle_resource_across_wrap``, the counter deposited before the wrap, the resources idle across it and later moved 2^31 cycles past their stored times) and ``top_wrap`` (``lists_across_the_wrap``).
   * - R2-2
     - A trigger while the carrier's list is in flight is expanded into the carrier's only context before the in-flight check rejects it, so the running list's later records and attempts take the new slot's settings.
     - High
     - The in-flight check runs at the trigger, before expansion, and a list rejected there writes only its rejection entry.
     - ``top_errors`` (``trigger_in_flight``) and ``sched`` (``test_in_flight``, ``test_in_flight_records_waiting``).
   * - R2-3
     - A list triggered after its deadline gets a rejection window at or after ``D``, which has passed, so the record waits for the counter to wrap and the carrier is blocked for 7.16 s. A trigger before any slot start has no ``D``.
     - High
     - The gap search starts at the later of ``D`` and the decision cycle plus ``REJECT_LATENCY``, or at the decision cycle plus ``REJECT_LATENCY`` without a slot start. A trigger checked at or after ``D - ADMIT_LEAD`` is rejected with reason ``LATE_TRIGGER``.
     - ``top_errors`` (``late_trigger``, ``trigger_before_slot``), ``top_review_reject`` (``commit_before_slot``) and ``sched`` (``test_rejections``).

Findings after the design work
------------------------------

The top-level tests found one fault after the design work (T row).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - A CRC bit split a path like a payload bit and the child that failed was pruned. With two or more paths one child of every path always passed, so noise on a candidate with enabled RNTIs was reported as a detection (20 of 20 noise-only inputs at AL 4 in the model). Found by the top-level tests of ``make test`` after the design work.
     - High
     - A CRC bit never splits a path. Every live path takes the hard decision of its own LLR with no penalty and is checked at once, and a failing path is pruned. An LLR of exactly 0 at a CRC leaf is an erasure.
     - ``core`` (``noise_only``, ``early_termination``), ``top_corner`` (``pruned_midway``) and the false-detection figures of ``make accuracy``.

A review of the CRC-bit rule, the complete flags and the latched tables added five rows (CR rows).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - A 2-bit Rate-1 node holds payload bit ``p`` and then CRC bit ``c`` with root LLRs (+5, -2) at ``L`` = 8. Leaf by leaf the ``p`` = 0 child costs 2 and its CRC bit follows its own LLR, but inside the node that codeword is a flip of ``x_1``, which changes ``c``. Node and leaf rules then give different paths and metrics.
     - High
     - A node holding both CRC and payload bits is never a fast node and is split. A REP or Rate-1 node whose information bits are all CRC bits stays fast with no split step, decided from its hard decisions, and ties at an LLR of 0 decide 0 with no erasure.
     - ``core`` (``crc_nodes``), ``fset`` (``random_images`` and ``boundary_predictions``, every image word and the four decode lengths against the model) and ``top_corner`` (``crc_fast_nodes``).
   * - CR-2
     - Carrier 2's swap is held behind carrier 0's expansion, and firmware writes carrier 2's shadow tables for the next slot right after the strobe. The held swap then makes a half-old, half-new table active with no error.
     - High
     - ``COMMIT`` stays set until the swap is taken, and a shadow write to a carrier whose ``COMMIT`` is set gets ``SLVERR`` and is not applied.
     - ``top_held_swap`` (``held_swap``).
   * - CR-3
     - At ``A`` = 40 and ``L`` = 8 a CRC bit decided early at a weak position has an LLR of -1 on the correct path, which dies although a CA-SCL that splits CRC bits would keep it. An LLR of exactly 0 kills a correct path with no evidence against it.
     - Medium
     - An LLR of exactly 0 at a CRC leaf is an erasure. The cost of the rule is measured against a floating CA-SCL of the same list size and reported with the false-detection rate. The 0.25 dB target is unchanged.
     - ``make accuracy`` (README, section "Measured figures").
   * - CR-4
     - A region that ends in the last symbols of slot ``n`` has its ``TLAST`` after the slot ``n+1`` strobe, so slot ``n``'s soft bits are searched with slot ``n+1``'s candidates and the deadline moves by a slot. A trigger waiting behind another carrier's expansion across the strobe does the same.
     - Medium
     - A region belongs to the slot of its first beat. The slot start and count are latched per carrier at that beat, and the carrier's swap is held from that beat to the end of its expansion.
     - ``top_slot_edge`` (``trigger_behind_expansion``, ``region_across_strobe``) and ``sched`` (``test_region_slot``, ``test_swap_hold``).
   * - CR-5
     - CCE 9 arrives complete, and later in the region tag 9 comes again for three beats, then tag 10. Words 0 to 2 hold the second copy while the CCE still looks complete, and an attempt decodes mixed soft bits. A CCE lost to a bad tag or an overrun leaves an older slot's soft bits that decode as a new detection.
     - Low
     - Each bank keeps a complete flag per CCE, cleared by the CCE's first beat, when the bank is freed and by the soft reset, and set by its seventh beat when all seven were written. An attempt over an incomplete CCE is ``INVALID`` with reason ``INCOMPLETE``.
     - ``top_lost_cce`` (``lost_cces``) and ``sched`` (``test_incomplete_and_window``).

Three weaknesses found in the design after that (T-2 to T-4) have fixes and tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-2
     - Firmware moves quarters between carriers while one carrier's list still reads its bank. Another carrier then writes into that bank, and the running list reads the new window.
     - High
     - Each trigger copies the carrier's window into its list context. A window change takes effect only at a region boundary, when no quarter it moves belongs to a bank in WRITE or SEARCH and no other carrier still holds it. A write that makes two enabled windows overlap gets ``SLVERR``.
     - ``top_window_move`` (``window_move_during_list``).
   * - T-3
     - A rejection window opened within about 13 cycles of the carrier's previous release command took over its table entry, so the old window left the table before its end and a later admission could overlap it.
     - Medium
     - A carrier's next rejection waits, before its gap search, until its previous rejection window has ended. Rows WO-1 to WO-4 replaced the gap search, because a list now takes its window at its trigger check and a check rejection takes one only at its hand-over to the output queue.
     - ``sched`` (``test_reject_window_kept``, and a window-table check in every scheduler test).
   * - T-4
     - The list-done merge relied on rate-recovery dones never coming on consecutive cycles. A release read of the result store had no check that the attempt had written its entry.
     - Medium
     - The merge keeps one pending request per bank. The output unit's checker asserts that every release read finds its entry written since the list was admitted, and a test admits a list at the smallest planning margin.
     - ``sched`` (``test_done_merge``) and ``top_margin`` (``smallest_margin``).

A review of the change that registers the sort's candidate metrics, moves the shared units into one subsystem module and decides admission at the trigger check or by a fixed lead added rows AD-1 to AD-4.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AD-1
     - The lead was only given an upper bound, so a short lead was allowed. A list still undecided at ``D - ADMIT_LEAD`` is rejected in that cycle, and its gap search starts at ``D``. When the record then needs more cycles to reach the output queue than the lead leaves, it misses its own window at ``D`` and leaves late.
     - High
     - ``REJECT_LATENCY`` (64) is a constant that bounds the time from any rejection decision to its record in the output queue, and ``ADMIT_LEAD`` is at least ``REJECT_LATENCY``. A rejection's gap search starts at the later of ``D`` and its decision cycle plus ``REJECT_LATENCY``. Rows WO-1 to WO-4 replaced the gap search at the decision, because a list now takes its window at its trigger check and a check rejection takes one only at its hand-over to the output queue.
     - ``top_admission`` (``boundaries``, ``undecided_held``) and ``sched`` (``test_rejections``, ``test_lead_rejections``).
   * - AD-2
     - A commit and the lead rejections of other carriers fall in one cycle. Each searched the window table as it stood at the start of the cycle and wrote its window, so two of them could take overlapping windows and two records were due on one cycle.
     - High
     - The window table has one allocation port. Allocations follow the decision cycles, and within a cycle the commit goes first and the rejections follow in ascending carrier order, each seeing every window allocated before it. Rows WO-1 to WO-4 replaced allocation in decision order, because a list now takes its window at its trigger check and a check rejection takes one only at its hand-over to the output queue, so a commit or a lead rejection takes no window.
     - ``top_admission`` (``four_at_the_lead``, ``window_taken``, ``commit_at_lead``) and ``sched_window`` (``test_lead_rejection_at_plan_end``, ``test_handover_at_commit``).
   * - AD-3
     - A list commits in the very cycle in which the counter reaches its ``D - ADMIT_LEAD``. The commit and the lead rejection then both act on the same list, which could be admitted and rejected at once.
     - Medium
     - The commit wins. The lead check sees only lists that are still undecided in that cycle, and it acts in the first cycle at or past ``D - ADMIT_LEAD``.
     - ``top_admission`` (``commit_at_lead``).
   * - AD-4
     - At a payload leaf with ``L`` = 8, candidate 2 (parent metric 4,000, penalty 127) and candidate 9 (parent metric 4,095, penalty 0) compete for the last place. With saturated sums registered before the compares both are 4,095 and tie, so candidate 2 survives. A carry-save compare of the unsaturated sums sees 4,127 against 4,095 and keeps candidate 9, and its pipeline gives the Rate-1 and SPC split steps another length. Until one pipeline is chosen ``tk_fset`` cannot predict a decode length that the core meets.
     - Medium
     - Candidate metrics are saturated and registered before the compares. Every selection takes one cycle more, and the cost table gives ``LEAF_INFO`` 4, ``REP`` 5 and 4 cycles per Rate-1 or SPC step (``3 + 4T``).
     - ``make test K=top_latency`` and ``core`` (``saturated_ties``: REP nodes, Rate-1 steps and SPC steps at ``L`` = 4 and 8). The tie at a payload leaf itself is not tested, because no input has been found that reaches it.

A review of the release windows, after the admission rework, added rows WO-1 to WO-4. They led to the present rules, in which a list takes its window at its trigger check and a check rejection takes one only when its record is handed to the output queue.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WO-1
     - A carrier's list is still being expanded or planned when a stray region of the same carrier ends. Its trigger is rejected ``IN_FLIGHT`` and, with windows given in decision order, its record takes the first free gap at ``D``. The running list then finds its own window taken when it is planned and is rejected ``WINDOW``, so a valid list is lost to a stray trigger.
     - High
     - A list that passes its trigger check takes ``[D, D + 5n)`` in that cycle, and the plan decides only the deadline. A check rejection takes no window while its record waits in the carrier's rejection entry. It takes the first free gap at or after ``max(D, t + REJECT_LATENCY)`` when it is handed to the output queue, ``OUT_PREP`` cycles before its release.
     - ``top_window_own_stray_in_flight`` (``stray_in_flight``, strays while the list expands, plans, dispatches and waits for its release) and ``top_lost_cce`` (``lost_cces``, ``cce_split_by_overrun``).
   * - WO-2
     - A list with ``D`` = 10,000 is checked at 9,999, inside the admission lead. It passes its trigger check, and nothing it does after that can leave its records on time.
     - High
     - The trigger check waits for no prediction. A check at or after ``D - ADMIT_LEAD`` is rejected ``LATE_TRIGGER``. A list that passes and is undecided at ``D - ADMIT_LEAD`` is rejected ``UNDECIDED`` in that cycle. A list rejected after its check (``DEADLINE`` or ``UNDECIDED``) keeps ``[D, D + 5)`` for its record, which leaves on ``D``, and gives the rest of its window back.
     - ``top_window_own_checks_at_the_lead`` (``checks_at_the_lead``, checks at ``D - 145``, ``D - 144`` and ``D - 1`` with ``D`` = 10,000 for the last), ``top_window_own_rejected_after_check`` (``rejected_after_check``), ``top_admission`` (``boundaries``) and ``sched_window`` (``test_checks_at_deadline_rejection``, the rest of the window free from the cycle after the ``DEADLINE`` decision).
   * - WO-3
     - Deadlines are packed back to back (``D1 = D0 + 240``, ``D2 = D1 + 240``) and carrier 0's 48-attempt list owns ``[D0, D0 + 240)``. A stray of carrier 0, a late trigger or a window conflict rejected before carrier 1's check takes the first free gap at ``D0 + 240``, which is ``D1``, and carrier 1's list is then rejected ``WINDOW``.
     - High
     - As for WO-1. A waiting check rejection only takes its window at its hand-over, which comes after every check whose list it could meet, because a list is checked at least ``ADMIT_LEAD`` cycles before its ``D``. Checks in consecutive cycles each see the windows taken by the checks before them.
     - ``top_window_own_packed_deadlines`` (``packed_deadlines``, with a stray, a late trigger and a ``WINDOW`` rejection) and ``top_window_own_consecutive_checks`` (``consecutive_checks``).
   * - WO-4
     - A one-attempt known-candidate list with its set cached plans its end on ``D``. It was admitted although its result reaches the result store ``RESULT_LATENCY`` cycles after the end, so its record could not leave on ``D``.
     - Medium
     - A list is admitted only when its last planned end plus ``RESULT_LATENCY`` (16) is not after ``D``. Otherwise it is rejected ``DEADLINE``, and its record leaves on ``D``.
     - ``top_window_own_result_latency`` (``result_latency``, the end plus ``RESULT_LATENCY`` exactly on ``D`` is admitted and detects on ``D``, one cycle later is rejected ``DEADLINE``).

Review of the cycle counter's wrap
----------------------------------

Every cycle comparison in the scheduler units, the output unit, the registers, the LLR buffer, rate recovery and the frozen-set generator was read for the wrap of the cycle counter. No rule of the design breaks at the wrap for spans below 2^31 cycles, but two bound checkers did (WR-1 and WR-2, false failures in simulation with no effect on the design), and a sink stall of 2^31 cycles was not bounded (WR-3). The tests reach the wrap by depositing the cycle counter and its per-cycle copies into the simulator's state from the testbench a few thousand cycles before 2^32, so the design needs no port or switch for it (``sched_wrap``, ``top_wrap``).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR-1
     - The scheduler checker kept the cycle of the last release command for ever and asserted that each new one is later. With the counter near 2^32 - 3,000 and the last release more than 2^31 cycles back, a correct release compared as earlier and the assertion fired.
     - Low
     - The checker forgets the last release cycle once it lies between 2^30 and 2^31 cycles back.
     - ``sched_wrap`` (``test_release_after_long_gap``, which counts through the age of 2^30 cycles instead of jumping over it and then releases a record whose cycle compares as earlier than the last release).
   * - WR-2
     - The simulation twin of the induction invariants required a checked list's ``D`` to lie less than 2^24 cycles ahead, which is what the proofs assume, while the interface allows deadline offsets below 2^31. A list with an offset of 2^24 + 5,000 fired it in every cycle before its admission.
     - Low
     - The twin checker takes the interface's limit, and the proofs keep their assumption of 2^24.
     - ``sched_limits`` (``test_deadline_far_ahead``).
   * - WR-3
     - A record waits in the release queue or a rejection entry while the sink holds ``res_tready`` low. After 2^31 cycles (3.6 s) its release cycle compares as ahead of the counter, so the record is held back for up to another 2^31 cycles.
     - Low
     - The interface specification bounds a sink stall below 2^31 cycles, the limit that its comparison rule already sets for every pair of cycle values. No logic is added.
     - Not simulated. A stall of 2^31 cycles cannot be run, and the testbenches deposit the counter only while no record waits.

A read-through of the input, register and output units before release, with a short top-level run for each case, added rows RE-1 to RE-4, the register tests written from the specification added rows RE-5 and RE-6, and a read-through of the decoder core added rows RE-7 and RE-8.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RE-1
     - The LLR sink reports a region's first beat to the scheduler one cycle after the beat, and the scheduler paired that report with the live strobe. A region whose first beat came one cycle before a slot start was given the new slot, so its records carried the next slot's count, left a slot late, and the carrier's next region was rejected ``IN_FLIGHT``. Before the first slot start such a region escaped ``NO_SLOT``.
     - High
     - The scheduler latches the registered slot start for the region, which already holds a strobe in the beat's own cycle. The interface specification gives the case in section "Where requests meet".
     - ``top_region_edge``
   * - RE-2
     - A swap that disables a carrier passes in the cycle in which its region opens when the region's first beat falls on the strobe. Two beats were then written, every later beat of the carrier was dropped, and the bank stayed in WRITE for ever. The carrier kept its quarters, so another carrier enabled there lost every beat as an input error until a soft reset, and the first carrier, enabled again, merged its next region into the stale bank and was rejected ``LATE_TRIGGER``.
     - High
     - A bank in WRITE of a disabled carrier returns to FREE two cycles after the copy, with its complete flags cleared and its quarters released (interface specification, section "Bank ownership").
     - ``top_region_edge``
   * - RE-3
     - A ``llr_tlast`` beat whose CCE index lies outside the window is dropped and triggers nothing, so the region stays open and the next slot's region merges into it. That list is rejected ``LATE_TRIGGER`` with the earlier slot's count.
     - Low
     - None. The interface specification drops such a beat (section "Bank ownership", step 2), and the modem must not send it. The input error count shows it.
     - Not tested as a fault, because the behaviour is the specified one.
   * - RE-4
     - A carrier enabled at a slot start lost its first beats when they came in the strobe cycle or the two after it, which the specification did not explain.
     - Low
     - The interface specification gives the cycle from which a copy governs ``ENABLE`` and the effective window (section "Registers"), so firmware sends a newly enabled carrier's first beat no earlier than three cycles after the strobe.
     - ``top_region_edge``
   * - RE-5
     - A write that clears a counter dropped the increment that the counter was about to add and also the event of the write's own cycle, which the counter would have added in the next cycle. Two counts were lost where the register map loses one.
     - Low
     - The clearing write drops only the increment of its own cycle, and the event of that cycle is counted.
     - ``top_counters``
   * - RE-6
     - A list rejected after its check waits as a note for the output unit before it is counted in ``REJECT_COUNT`` and sets ``IRQ_STATUS.REJECT``. A soft reset whose step 3 came in the cycle after the rejection dropped the note uncounted, although the rejection was decided before step 3.
     - Low
     - A note that the soft reset drops is counted in the cycle of step 3, on the same cycles as a note sent then.
     - ``top_reject_count`` (``count_before_soft_reset``)
   * - RE-7
     - The walk looks up the class of the first fast node in the start cycle, from the set slot as it stood before that cycle's write. The set generator finishes a load with the last word written in the cycle that dispatch may start the core. At ``N`` = 64 the root step takes one cycle, so the walk uses the slot's old class: a wrong decode length, a lost detection or a CRC column read past ``K``. From ``N`` = 128 up the root step takes two cycles or more and the class is read again before use.
     - Low
     - In the start cycle the walk takes the class from the set word being written, when that word holds it. No cycle changes at any code length, so the cost table, the prediction and the model stay as they were.
     - ``core_small_start`` (the last word and row written in the start cycle at ``N`` = 32 and 64) and ``core_start`` (the same at ``N`` = 128 to 512).
   * - RE-8
     - The core's start ready ignores the flush, so a start offered in the flush cycle completes its handshake and is dropped.
     - Low
     - None. The scheduler takes the same flush with the same priority and drops that start too, so no attempt is lost at the ports. Gating the ready with the flush would make the core's output depend on an input within the cycle, which the port budgets between the blocks do not allow.
     - Not tested at the core alone. The flush tests of ``top_reset`` cover the block.
   * - RE-9
     - In the block that looks up each path's LLR copy, slot ``l`` wrote its own lookup and read the lookups of the other slots, which the other instances of the block write. An ``always_comb`` is not woken by a variable that it writes, so a simulator that evaluates the eight instances once each in slot order gives a slot a higher slot's lookup from the evaluation before. After the selection of a REP right child at stage 1, the copy select of the following ``COMBINE`` then lagged the pointers and ``a_path_copy`` fired in Verilator at ``L`` = 4 and 8. No record changed.
     - Low
     - The lookup and the parents' OR are two ``always_comb`` blocks, with no change of logic. No other block of the RTL or of the bound checkers reads an element that it, or another instance of it, writes without assigning it first.
     - ``core_path_copy`` (the core between registers, noisy decodes at ``L`` = 8 and 4 on the Verilator build with assertions, where ``a_path_copy`` fires before the mend) and ``top_path_copy`` (the same decodes on ``tk_top``, whose records it checks).
   * - RE-10
     - A carrier's region is cut off without ``llr_tlast``, and firmware commits settings that disable the carrier. The open region held the swap that would disable the carrier for ever, so ``COMMIT`` stayed set, every shadow write of the carrier got ``SLVERR``, its bank stayed in WRITE and its quarter could not be given to another carrier, until another ``llr_tlast`` beat of the carrier or a soft reset.
     - Medium
     - An open region holds no swap that leaves its carrier disabled, except in the cycle after its ``llr_tlast`` beat, from which its trigger holds the swap. The bank in WRITE is then freed as the interface specification gives (section "Bank ownership").
     - ``top_cut_region``
   * - RE-11
     - The output delay of a driving block credited the receiver's earliest clock to the driver, while the receiver's input delay charged the driver's latest clock, so into a core, whose clock tree ends later, both blocks could meet their budgets and the joined path still run up to the difference of the trees past the cycle. The composition check added the four parts only.
     - Medium
     - Both parts of a crossing count from the driver's latest register clock, and ``pnr/budgets.tcl`` refuses a crossing whose parts, with the driver's latest and the receiver's earliest insertion delay, do not end by the receiver's clock. On the figures that it held before, it refuses the core's outputs by 182 ps.
     - The check in ``pnr/budgets.tcl``, run by every layout and by ``make pnr-top`` (Turku-SCL synthesis, section "Port budgets between the blocks").
   * - RE-12
     - ``tk_top``, timed from the routed blocks on the corrected port budgets, missed setup at WC by 18.6 ps on the set-image write data into the power index register of each core's CRC unit. The CRC unit formed the table index of each mark from the port, through an adder, before its first register.
     - Medium
     - The mark register holds the set-image word as it was sent, with the slot of its send cycle. The table index, the column lookup and the below-``K`` flag are formed from that register in the next cycle, and no cycle count changes.
     - ``make pnr-top``, in which every crossing into the cores meets, and ``core_start`` (``last_writes_at_start``, the last set word in the start cycle, and ``marks_last_at_start``, a mark word in the start cycle).
   * - RE-13
     - ``tk_core`` and ``tk_top`` missed setup at WC inside ``tk_llrpe``, on the paths from the one-hot channel row select (``chan_row_wr``) and part select (``chan_part_hot_q``) through the forwarding test of every PE lane and the channel operand mux into the PEs. Each select fed the test of every lane, which gives a lane the write data while its row is still in the write register.
     - Medium
     - The forwarding flags of each lane are registered a cycle ahead, from the row decode at the input of the write register and from the selects that the decode registers load. They are formed once for the stepped operation and once for the operation that a start would issue, and the start strobe only chooses between the two. The row select drives only the row gates and row enables, and no cycle count changes.
     - ``core_start`` (``last_writes_at_start``, the last set word and row in the start cycle, ``row_at_start_each_length``, the last row, row 0 or another row that the first ``F`` reads in the start cycle at ``N`` = 32 to 512, and ``row_at_start_after_done``, the same in the cycle after the previous attempt's done, with the fill written while that attempt ran), the checks ``a_chan_forward`` and ``a_chan_forward_off`` of ``tk_llrpe_check`` with the cover points ``chan_forward_a_c`` and ``chan_forward_b_c``, planted fault M46 (``make mutants``), and ``make pnr``, in which the layout of ``tk_core`` and the timing of ``tk_top`` meet (see RE-14).
   * - RE-14
     - ``tk_core`` missed setup at WC by 22.7 ps from its input ports, the start strobe into the RNTI settings of the CRC unit and the channel write strobe into the enables of the channel write register and into the forwarding flags. ``tk_subsys`` missed hold at BC by 30.0 ps on its ports into the cores. Each strobe was the enable of registers whose data came straight from a port, so the hold buffers that the port's minimum delay calls for sat behind the enable mux, on the strobe's path too. In both blocks the detailed routes took 30 to 45 ps of the port paths' slack after the flow's last repair on global routes.
     - Medium
     - The CRC unit loads the early-termination bit, the RNTI mask and the RNTIs in every cycle in which no attempt runs and the core clock is open, and holds them from the start to done. The channel write register has no enable, and the write strobe is ANDed last into the forwarding flags. No cycle count changes. Both blocks repair setup and hold once more on their extracted routed wires, and the core's repair aims at 40 ps of setup slack.
     - ``core_start`` (``job_word_churn``, a random job word in every cycle but the handshake), ``core_writes`` (random row and data in every cycle without this core's strobe, rows in the start cycle), the checks ``a_start_idle``, ``a_job_settings`` and ``a_job_read_running`` of ``tk_crc_check``, ``a_chan_forward_write`` of ``tk_llrpe_check`` and ``a_step_invalid_hot`` of ``tk_walk_check``, planted faults M47 and M48 (``make mutants``), and ``make pnr``, in which both blocks meet at WC and at BC, the core with 31.7 ps of setup slack at WC and the subsystem with 2.9 ps of setup at WC and 2.2 ps of hold at BC, and ``tk_top`` meets (Turku-SCL synthesis, sections "Layout results" and "Timing of tk_top results").

Review of clock gating
----------------------

The plan for clock gating of idle cores was reviewed against the requirements and the release 1.0 documents by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CG-1
     - At ``N`` = 512, F(9) writes stage 8 of copy ``l`` in eight chunks of 32 LLRs. With stage 8 gated as one group and its enable removed, every chunk loads all 256 LLRs and 224 of them are wrong. With the gates forced open, every channel-buffer row group loads the shared write data in every cycle and overwrites the buffer being decoded.
     - High
     - A gate never replaces an enable. Every flop behind a gate keeps an explicit enable, and the gate of a group opens when any enable of the group is high.
     - The entries ending in ``_gates_open``, each compared with its partner run beat by beat and cycle by cycle (``results_trace``): ``top_blind``, ``top_modes``, ``top_list_sizes``, ``top_early_term``, ``top_reset``, ``top_latency``, ``core``, ``core_start``, ``core_small_start``, ``core_gating`` and ``core_gating_random`` (100 random attempts with random gaps, flushes and pending leads). ``make eqcheck-gates`` (test enable tied to 1 against 0) proves the write-group gates of ``tk_walk``, ``tk_llrpe``, ``tk_psum`` and ``tk_crc``, and its link of the whole core, which covers the core and path gates, gave no answer (Turku-SCL synthesis, section "Equivalence check").
   * - CG-2
     - On an idle core with its gate closed, the job registers and the walk's first operation load at the end of the handshake cycle, and only the start input from the subsystem says so, too late for a gate at the root of the core's clock tree. Registering the start moves every decode by a cycle (``N`` = 512, ``K`` = 164, ``L`` = 8, ``E`` = 432 would take 957 cycles instead of 956).
     - High
     - The subsystem sends a registered attempt-pending flag from the cycle after the attempt's first load up to its start handshake, at least 19 cycles before the start. The core and path gates are open while it is high.
     - ``top_latency`` with unchanged figures, the exact-timing checks of every top-level and core test with the gates working, and the assertions that the flag is high for the lead before every start (``tk_sched_dispatch_check``, ``tk_core_check``). The flag's crossing is a port budget of both blocks.
   * - CG-3
     - The first attempt on an idle core at AL 16, ``N`` = 512, with its set pinned, is planned to start in the cycle of row 31's write. A write registered in the core lands a cycle later in the buffer that the select then names, the next attempt's, so the decode uses stale positions 496 to 511. The same holds for the last set-image word.
     - High
     - A write that is registered in the core carries the buffer or slot select of its send cycle.
     - ``core_gating`` (``last_write_at_start``: starts in the cycle of the last row write, of the last set word and of both, at AL 1, 2, 4, 8 and 16, from idle and back to back) and ``core_start``.
   * - CG-4
     - At ``L`` = 2, F and G write copy ``l`` of every slot and the sort clears all eight metrics at the start, so enables of slots 2 to 7 are high while their gates are closed. Slots 2 to 7 also keep stale pointers of an earlier ``L`` = 8 decode.
     - Medium
     - The enables of path state are qualified with ``l < L``, every slot's pointers are set to the slot itself at the start, and a slot at or above ``L`` is never live or a parent.
     - The proof of the gate enables in ``make formal`` (``tk_gate``, one core at ``L`` = 4, ``N`` = 32, jobs at ``L`` = 1, 2 and 4), ``top_gating_path_gates`` and ``core_gating`` (``narrow_after_wide``).
   * - CG-5
     - After an ``L`` = 8 decode the idle core's job registers still say ``L`` = 8, so all eight path gates stay open while idle. After an attempt that ends with every path pruned under early termination, slot 0's state loaded at the next handshake is lost (its RNTI mask, for example), and a present DCI is reported ``NOT_FOUND``.
     - Medium
     - A path gate opens only while the core gate is open and either an attempt is pending or the running job needs the path.
     - ``top_gating_idle`` and ``core_gating`` (``idle_core_gates``, ``detection_after_pruned``: a fully pruned attempt with early termination on, then a detection started in the cycle after its done, at ``L`` = 8, 4, 2 and 1).

Checked with no fault: the result registers that the output unit reads after done hold under a closed gate, and the soft reset and the flush open the gates of every state that they clear.

------------------

The budget reviewer read the 32,000-cycle figure as holding for each of four carriers at once, which would need about 313 cycles per attempt. The requirement sets 1,200 cycles per attempt on two cores, and 48 attempts at 1,200 cycles on two cores is 28,800 cycles, which fits 32,000 only for one carrier on otherwise idle cores. The figure is therefore read as a single worst-case carrier on idle cores, and overlapping carriers are handled by admission against each list's own deadline.

Two reviewers counted the ``N`` = 512, ``K`` = 164, ``L`` = 8 attempt at about 420 to 460 cycles with the plan's fast-node costs, and found the per-stage pointer scheme safe because all paths work on the same node in the same cycles. With the fast nodes, the CRC-bit rule and the registered sort metrics that attempt takes 956 cycles at ``E`` = 432 and 969 at 864 and 1,728 (``make timing-study``).
