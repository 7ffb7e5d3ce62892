Turku-SCL interface specification
=================================

Turku-SCL decodes the downlink control channel of up to four 5G NR carriers. You write the descrambled soft bits of a carrier's control region into the block, one control channel element (CCE) at a time. The last beat of the region starts that carrier's job list: every candidate of the carrier's table is tried at every enabled payload size on two CRC-aided successive-cancellation list (SCL) polar decoder cores, and one fixed-length record per attempt leaves the results stream on a cycle that you program. This document gives everything that is seen at the ports and registers, and the decoding rules as far as results show them.

All numbers in this document are decimal unless written with a ``0x`` prefix. Cycle counts are cycles of ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - Single clock, 600 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Deassertion is synchronized inside the block.
   * - ``llr_tvalid``, ``llr_tready``
     - in, out
     - 1
     - LLR stream handshake (AXI4-Stream).
   * - ``llr_tdata``
     - in
     - 128
     - Sixteen lanes of 8-bit two's-complement LLRs, lane ``i`` in bits ``[8i+7:8i]``.
   * - ``llr_tuser``
     - in
     - 9
     - ``{carrier[1:0], cce[6:0]}``.
   * - ``llr_tlast``
     - in
     - 1
     - Last beat of the carrier's control region for the slot.
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite slave (AW, W, B, AR, R channels, ``PROT`` ignored, ``WSTRB`` must be all ones).
   * - ``res_tvalid``, ``res_tready``
     - out, in
     - 1
     - Results stream handshake (AXI4-Stream).
   * - ``res_tdata``
     - out
     - 64
     - Record beats.
   * - ``res_tlast``
     - out
     - 1
     - Asserted on the fifth beat of every record.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered.
   * - ``tb_strobe``
     - in
     - 1
     - One-cycle pulse at each symbol start.
   * - ``tb_count``
     - in
     - 32
     - Slot number in ``[31:4]`` and symbol in ``[3:0]``, sampled with ``tb_strobe``.

Clock and resets
----------------

There is one clock domain. The block has two resets.

``rst_n`` resets every flop. While ``rst_n`` is low and for the two cycles of the internal synchronizer after it rises, ``llr_tready`` is low, ``res_tvalid``, ``res_tlast`` and ``irq`` are low, and the AXI4-Lite ready signals (``awready``, ``wready``, ``arready``) are low with ``bvalid`` and ``rvalid`` low. The first AXI4-Lite access after that sees the reset values of the register map, and the first LLR beat is accepted into write bank 0 of its carrier.

The soft reset is started by writing 1 to ``CTRL.SOFT_RESET``. It flushes the datapath and keeps every register and table, the counters, the cycle counter and the latched slot start. Its sequence is:

1. ``llr_tready`` goes low in the cycle after the one in which ``BVALID`` of that write first rises, whether or not ``BREADY`` is high.
2. If a record is on the results stream (its first beat presented and its fifth not yet accepted), its remaining beats are sent unchanged, at whatever pace the sink accepts them. A record whose first beat is presented in the cycle of step 1 is sent whole, and no record starts after that cycle.
3. On the cycle after the last beat of that record is accepted (or on the cycle after step 1 when no record is in flight), every job list, list context, window, rejection entry, result-store entry, core, the rate-recovery unit and the frozen-set cache are cleared. Every bank of every carrier becomes FREE and every carrier's write bank becomes bank 0. ``res_tvalid`` is low from this cycle.
4. One cycle later ``CTRL.SOFT_RESET`` reads 0 and ``llr_tready`` returns high.

Step 3 also clears the busy flag of every stored plan time (``core_free``, ``core_started``, ``rrec_free`` and ``set_free``, see `Planning and admission`_) and the turnaround of both cores. The first list planned after the soft reset therefore finds both cores, rate recovery and the set loader free at its ``now``, however far ahead the plans of the discarded lists reached. The frozen-set cache starts empty, so a set costs ``SET_GEN + SET_LOAD`` until a prediction after the soft reset has stored it.

After the soft reset, each carrier discards its beats up to and including its next beat with ``llr_tlast``, so writing restarts at a region boundary. Discarded beats are not counted as errors and their ``llr_tlast`` triggers nothing. AXI4-Lite stays available during the soft reset. A second write of 1 while the soft reset is busy has no further effect.

Timebase and cycle counter
--------------------------

A free-running 32-bit cycle counter reads 0 in the first cycle after the two synchronizer cycles, the first cycle in which ``llr_tready`` can be high after ``rst_n``, and wraps at 2^32. At every ``tb_strobe`` whose ``tb_count[3:0]`` is 0, the block latches the counter value as the slot start and ``tb_count`` as the slot count. A ``tb_strobe`` while ``rst_n`` is low or in the two synchronizer cycles after it rises is ignored. A carrier's deadline ``D`` is the slot start latched for its region (see `Bank ownership`_) plus the carrier's ``DEADLINE`` offset, taken in the cycle of the trigger. Every comparison of two cycle values is done modulo 2^32 on their signed 32-bit difference, so a time is "before" another when the difference is negative. Offsets, plans and any time for which the sink holds ``res_tready`` low must stay below 2^31 cycles, because a release cycle 2^31 cycles or more in the past compares as ahead of the counter.

The counter value at the slot start of the triggering slot is not needed anywhere else. Records carry the slot count (``tb_count`` of that slot start), not the cycle.

LLR input
---------

A CCE is 108 LLRs and arrives as seven consecutive beats with the same ``llr_tuser``. Beats 0 to 5 carry LLRs ``16b`` to ``16b+15`` in lanes 0 to 15. Beat 6 carries LLRs 96 to 107 in lanes 0 to 11, and its lanes 12 to 15 are ignored. Each lane is saturated to [-31, +31] on entry (so -128 becomes -31). A positive LLR favours bit 0 everywhere in the block. ``llr_tready`` is high at all times outside reset, so the writer never stalls the demodulator.

Each carrier owns a window of whole quarters of 32 CCEs in each of the two banks, given by ``WINDOW.BASE`` and ``WINDOW.COUNT`` of its active settings. The CCE index addresses the window, so a carrier with ``COUNT`` = 2 accepts CCE indices 0 to 63. CCE ``c`` of a carrier lies in quarter ``BASE + c / 32``, words ``7 (c mod 32)`` to ``7 (c mod 32) + 6``. Windows of enabled carriers never overlap. A register write that would enable a carrier with a window sharing a quarter with the window of another enabled carrier is refused (see `Registers`_).

The window that the LLR sink uses for a carrier (its effective window) follows the active ``WINDOW`` only at a region boundary. It is taken over when the carrier's write bank is not in WRITE and no quarter that the change moves (a quarter in the old or the new window but not in both) belongs to a bank in WRITE or SEARCH of any carrier. A bank's quarters are those of the effective window in force at its first beat. In addition, a carrier takes over no quarter that is still in another carrier's effective window, and a disabled carrier gives up its effective window (it becomes empty, and its open region no longer holds its swap). Until then the old window stays in effect, for input checks and for the trigger. Each trigger copies the effective window into the list context, and the list's validity checks and soft-bit reads use that copy.

A beat position counter counts the beats of the current CCE. It advances on every accepted beat and returns to 0 after the seventh beat or when ``llr_tuser`` changes. A beat whose tag differs from the previous beat's while the counter is not 0 ends the earlier CCE early. That CCE keeps the beats that were written, an input error is counted for the carrier of the earlier CCE, and the new beat is beat 0 of its own CCE. The input error is counted also when the beats of the earlier CCE were dropped (disabled carrier, outside the window or overrun), and not when they were discarded after a soft reset.

Bank ownership
~~~~~~~~~~~~~~

Each carrier has two banks, each FREE, WRITE or SEARCH, and a write bank pointer. A beat is handled as follows, in this order:

1. A beat of a carrier that is discarding after a soft reset is dropped (a ``llr_tlast`` beat ends the discarding).
2. A beat of a disabled carrier (``MODE.ENABLE`` = 0), or with a CCE index outside the window, is dropped and counts an input error. Its ``llr_tlast`` triggers nothing.
3. A beat for a carrier whose write bank is in SEARCH is dropped and counts an overrun. Its ``llr_tlast`` triggers nothing.
4. Otherwise the beat is written and the write bank becomes WRITE. A beat with ``llr_tlast`` moves the write bank to SEARCH, flips the write bank pointer and triggers the carrier's job list.

A bank returns to FREE at the list-done event of the list that it triggered. A bank in WRITE of a carrier that a copy of its settings disables never triggers, because every later beat of the carrier is dropped. It returns to FREE without a trigger, its complete flags are cleared, and its quarters are released, all at the end of cycle ``K + 2`` for a copy in cycle ``K``, so the bank is FREE from cycle ``K + 3``. Its region's beats are lost, and the carrier's next region after it is enabled again starts in a FREE bank with a slot latched at its own first beat.

Each bank keeps a complete flag for each of its 128 CCE slots (quarter ``q``, CCE ``c mod 32``). A written beat with beat position 0 clears the flag of its CCE, and a written seventh beat sets it when all seven beats of that CCE were written. Every flag of a bank is cleared when the bank returns to FREE and by the soft reset. A CCE that lost beats to an overrun, a tag change or a later partial rewrite in the same region therefore has its flag clear when the list is searched.

The first written beat of a region (the beat that moves the write bank from FREE to WRITE) fixes the slot that the region belongs to. The block latches for the carrier, in that cycle, whether a slot start has been seen, the latched slot start and the slot count. The trigger checks and the list context use these values, not the ones current at ``llr_tlast``. From that beat until the list's expansion has ended, or its trigger has been rejected, the carrier's table swap is held (see `Registers`_). An open region holds no swap that leaves the carrier disabled (a ``COMMIT`` whose settings have ``MODE.ENABLE`` = 0), except in the cycle after its ``llr_tlast`` beat, from which its trigger holds the swap. A ``llr_tlast`` beat accepted in the cycle of such a copy is still written and triggers, and its list is checked and expanded with the copied settings.

Job lists
---------

Trigger checks
~~~~~~~~~~~~~~

A trigger is checked exactly ``TRIGGER_CHECK`` (8) cycles after its ``llr_tlast`` beat is accepted. The check reads the active settings and tables of that cycle, which cannot change while the carrier's swap is held. It takes the first rule that applies, in this order:

1. No slot start had been latched when the region's first beat was written. The list is rejected with reason ``NO_SLOT``.
2. The carrier already has a list in flight. The list is rejected with reason ``IN_FLIGHT``. The running list's context, attempts and records are not touched.
3. The check cycle is at or past ``D - ADMIT_LEAD`` (see `Admission lead`_). The list is rejected with reason ``LATE_TRIGGER``.
4. The attempt count of the active candidate table is 0. The list is rejected with reason ``EMPTY``.
5. The attempt count is over 48. The list is rejected with reason ``TOO_MANY``.
6. The list's release window ``[D, D + 5n)``, with ``n`` the attempt count, overlaps a window in the window table (see `Release`_). The list is rejected with reason ``WINDOW``.

The attempt count is the number of attempts that the expansion below would make, counted from the candidate table and the size masks alone: in blind mode the number of enabled sizes summed over the candidates with ``VALID`` = 1, in known-candidate and broadcast modes 1 when candidate 0 has ``VALID`` = 1 and at least one enabled size, and 0 otherwise. It waits for no prediction, so every one of these rejections is decided in the check cycle. A list that passes every rule takes its release window in the table in the check cycle and owns it from then on. At most one trigger is checked per cycle, because triggers come from one stream, and a check sees every window taken by the checks before it, including one in the previous cycle. A list rejected here is not expanded, takes no window and has its list-done event at once. Its record is kept in the carrier's rejection entry (see `Release`_).

Expansion
~~~~~~~~~

Otherwise the active candidate table is expanded into attempts. Lists are expanded and planned one at a time in the order of their checks. The expansion makes one attempt in two cycles and passes a candidate in one cycle. Every candidate walked is passed once, after its last enabled size or at once when it is not valid or has no enabled size. The expansion stalls while seven predictions of the list are outstanding, so its length depends on the frozen-set cache and is not part of any rule that you must meet. In blind mode every candidate with ``VALID`` = 1 is taken in table order (index 0 to 47), and each of its enabled sizes (``SIZE_MASK`` bit ``s``) in size order 0 to 3 gives one attempt. The attempt's RNTI mask is the candidate's ``RNTI_MASK`` ANDed with the RNTI enables. In known-candidate mode only candidate 0 is expanded, only at its lowest enabled size, and its RNTI mask is reduced to the lowest set bit of that AND. In broadcast mode only candidate 0 at its lowest enabled size is expanded, and no RNTI is used. Attempts are numbered 0 upward in the order of expansion.

The expansion copies the job settings into the carrier's list context: mode, list size, early termination, ``D``, the screening threshold, the eight RNTIs with their enables, the slot count latched for the region and the window copied at the trigger. Every later step reads the context, never the live tables, so a table swap after the expansion cannot change the list. A table swap that the region holds (see `Bank ownership`_) waits until the expansion has ended.


Attempt validity
~~~~~~~~~~~~~~~~

Each attempt has an aggregation level ``AL = 2^AL_CODE``, a payload size ``A`` from the size table, ``E = 108 AL`` and ``K = max(A, 12) + 24`` in blind and known-candidate modes or ``K = A + 24`` in broadcast mode. The first rule that applies makes an attempt invalid, with the reason shown. An invalid attempt is not decoded and yields a record with status ``INVALID``.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Rule
     - Reason
   * - ``A`` = 0 or ``A`` > 140
     - ``SIZE``
   * - ``AL_CODE`` > 4
     - ``AL``
   * - ``FIRST_CCE + AL`` > ``32 COUNT`` of the window in the list's settings
     - ``CCE_RANGE``
   * - ``K`` > ``E``
     - ``K_OVER_E``
   * - A CCE of ``[FIRST_CCE, FIRST_CCE + AL)`` has its complete flag clear in the list's bank
     - ``INCOMPLETE``

A list whose attempts are all invalid is admitted when its window fits, and its list-done event follows at once.

Planning and admission
~~~~~~~~~~~~~~~~~~~~~~

Each valid attempt's decode length ``C`` is predicted from its frozen set (see `Cycle costs`_). The list is then planned on both cores. The plan keeps these times, each with a busy flag: ``core_free[0]``, ``core_free[1]``, ``rrec_free`` and ``set_free``. When the cycle counter reaches a stored time, its flag clears, and a resource whose flag is clear counts as free now. The soft reset clears every flag (see `Clock and resets`_). Write ``t(x)`` for the stored time when the flag is set and for the current cycle ``now`` when it is clear. For each valid attempt in attempt order:

* The core is the one with the earlier ``t(core_free)``, core 0 on a tie.
* ``rrec_end = max(t(rrec_free), t(core_started))`` plus ``RREC(AL, N) = 7 AL + N / 16 + 4``, where ``core_started`` is the planned start of the previous admitted attempt on the same core, of this list or an earlier one, kept with a busy flag like the other times. The channel buffer that the new attempt fills is free only once that attempt has started.
* ``set_end = max(t(set_free), t(core_started))`` plus the set cost, which is ``SET_LOAD`` (64) when the attempt's set was in the frozen-set cache and pinned at admission and ``SET_GEN + SET_LOAD`` (256 + 64) otherwise.
* ``start = max(t(core_free), rrec_end, set_end)`` and ``end = start + C``.
* ``core_free = end + TURNAROUND`` (4), ``rrec_free = rrec_end`` and ``set_free = set_end`` for the next attempt.

The frozen-set cache holds four sets. A prediction that misses stores its set in place of the least recently used entry that no attempt pins, and stores nothing when every entry is pinned. A prediction that hits, and a stored set, become the most recently used entry, and loads change no order.

The list is admitted when the latest ``end`` plus ``RESULT_LATENCY`` (16) is not after ``D``. A list with no valid attempt is always admitted. If the plan misses ``D`` the list is rejected with reason ``DEADLINE``. The plan decides only the deadline: the list's window was taken at its check, and a commit takes no window. A rejected list leaves every stored time as it was. Planning takes at most four cycles per attempt, and the stored times are committed only on admission (see `Admission lead`_ for a list that is not decided in time). Because planning takes time, ``now`` in the rules above is not the cycle in which planning starts but the commit cycle plus ``DISPATCH_LEAD`` (4), the earliest cycle in which dispatch can act on the plan. The commit cycle is the cycle in which the list's context is handed to the output unit. The plan is done in the cycle before the commit cycle.

Admission lead
~~~~~~~~~~~~~~

A list is decided when it is admitted or rejected. A list that has passed its trigger checks and is still undecided in the first cycle in which the cycle counter is at or past ``D - ADMIT_LEAD`` is rejected with reason ``UNDECIDED`` in that cycle, whether it is waiting for its expansion, expanding or being planned. Its expansion and planning stop, its predictions are dropped and its pinned cache entries are released. A list that is admitted in that same cycle stays admitted, and a list rejected by its plan in that cycle keeps the reason of its plan, so the lead rejects only lists that are still undecided.

Three rules bound ``ADMIT_LEAD`` (144):

* ``REJECT_LATENCY`` (64) is the longest time from a rejection decision to its record being ready for the output queue, in the list's first result-store entry or in the carrier's rejection entry. ``REJECT_LATENCY`` is at most ``ADMIT_LEAD``, so the record of a list rejected by its plan or by the lead, which is decided at or before ``D - ADMIT_LEAD``, is ready by ``D - OUT_PREP`` and leaves on ``D``.
* The shortest possible planned span from a commit to ``D`` is ``DISPATCH_LEAD + SET_LOAD + C_min + RESULT_LATENCY`` = 4 + 64 + 60 + 16 = 144 cycles, where ``C_min`` = 60 is the shortest decode length of any valid attempt (broadcast mode, ``A`` = 84, AL 1, ``L`` = 1, ``N`` = 128). ``ADMIT_LEAD`` is at most this span, so a list that commits after ``D - ADMIT_LEAD`` would miss ``D`` anyway and no list that could have been admitted is lost.
* ``OUT_PREP`` (8) plus one record (5) is at most ``ADMIT_LEAD``. A check rejection's record is handed to the output queue ``OUT_PREP`` cycles before its release cycle ``G``, and a list checked after that hand-over has ``D`` at least ``ADMIT_LEAD`` cycles after its check, beyond ``G + 5``, so it can never meet that record.

A one-attempt list of that shortest kind, with its set in the cache and both cores idle, that commits exactly at ``D - ADMIT_LEAD`` plans its end at ``D - RESULT_LATENCY`` and is admitted, and its record leaves on ``D``.

A list whose sets are all in the frozen-set cache, and that meets no other list, set load or prediction walk, commits or is rejected by its plan (``DEADLINE``) exactly ``12 + W + 2n + 4v`` cycles after its check cycle. Here ``n`` is its attempt count, ``v`` the number of its valid attempts and ``W`` the number of candidates walked, 48 in blind mode and 1 in known-candidate and broadcast modes.

Dispatch
~~~~~~~~

Admitted attempts are dispatched in attempt order. Rate recovery fills the planned core's idle channel buffer, the frozen-set generator loads the set into the core's idle set slot, and the core starts as soon as its current attempt has ended, the turnaround has passed and both loads are complete. Every attempt starts no later than its planned start and runs exactly ``C`` cycles. Later lists never delay an admitted attempt, because the sets that admitted attempts need stay pinned in the cache until loaded, dispatch loads pre-empt prediction walks, and a prediction that misses while every cache entry is pinned is computed without being stored.

List done
~~~~~~~~~

Every trigger ends in exactly one list-done event, which frees the bank that the trigger moved to SEARCH. The event comes after the last rate-recovery read of the list, or at once when no attempt of the list needs one (a rejected list, or one with no valid attempt). A trigger rejected at its check in cycle ``t`` frees its bank for beats accepted from cycle ``t + 2``, and a list with no valid attempt committed in cycle ``c`` frees it from cycle ``c + 1``, when no other list-done event meets it. An admitted list stays in flight from its trigger until the last beat of its last record has been accepted. A list rejected after its check (``DEADLINE`` or ``UNDECIDED``) stays in flight until its rejection record has left, because that record is held in the list's own result-store entry. A trigger rejected at its check never puts a list in flight and does not touch a list that is already in flight.

Release
~~~~~~~

Every list that passes its trigger check owns the window ``[D, D + 5n)`` of its ``n`` attempts in a window table shared by all carriers, from its check on. Record ``j`` of an admitted list (attempt ``j``) is presented on the results stream with its first beat on cycle ``D + 5j``. With ``res_tready`` high, the five beats of every record are accepted on consecutive cycles and the list's records leave back to back. ``res_tvalid`` is low on every cycle that belongs to no record being sent.

A list rejected after its check (``DEADLINE`` or ``UNDECIDED``) keeps ``[D, D + 5)`` of its window and gives the rest back. A window given back in a cycle is free for checks from the next cycle on. Its rejection record is held in the list's first result-store entry and leaves on ``D``. It has ``REJECT_COUNT`` = 0, because no other rejection is ever counted into it.

A trigger rejected at its check (``NO_SLOT``, ``IN_FLIGHT``, ``LATE_TRIGGER``, ``EMPTY``, ``TOO_MANY`` or ``WINDOW``) takes no window while its record waits. The record is kept in the carrier's rejection entry, outside the result store, with an earliest release cycle ``max(D, t + REJECT_LATENCY)``, or ``t + REJECT_LATENCY`` when the region has no slot start, where ``t`` is the check cycle. In every cycle ``c`` in which ``c + OUT_PREP`` is at or after that earliest cycle, the entry is handed to the output queue when ``[c + OUT_PREP, c + OUT_PREP + 5)`` overlaps no window in the table, and from then on that window is taken. Its record therefore leaves on the first cycle ``G`` at or after the earliest cycle for which ``[G, G + 5)`` is free in the table at ``G - OUT_PREP``. At most one entry is handed over per cycle, the lowest carrier first, and an entry that is not handed over tries again in the next cycle, so it sees every window taken before it. A check and a hand-over in one cycle never meet, because the checked list's ``D`` is at least ``ADMIT_LEAD`` cycles away (see `Admission lead`_). The window rule of a check sees the table of its own cycle, so it includes a window taken by the check of the previous cycle and not the part of a window given back in the previous cycle.

While a carrier's rejection entry waits, a further check rejection of that carrier gets no record of its own. It only increments the waiting record's ``REJECT_COUNT`` (saturating at 255), which counts the check rejections after the first. The register ``REJECT_COUNT[c]`` counts each of them at its check (see `Registers`_). A check rejection in the cycle of the hand-over or later opens a new entry. A list's own rejection record and the carrier's rejection entry are never counted into each other. With ``res_tready`` high, every record leaves on its window and never late. The hand-over of a rejection entry also waits in a cycle in which the output queue is full or a late record of a list is still to be queued. Its window then starts ``OUT_PREP`` cycles after the cycle in which it is handed over, and the record leaves late only when the sink stalls.

If the sink holds ``res_tready`` low past a release cycle, the waiting records leave in release order as soon as the stream is free. ``STATUS.LATE`` and ``IRQ_STATUS.LATE`` are set, and ``LATE_COUNT`` counts, when a record's first beat is accepted after its release cycle. A record that a soft reset discards sets neither bit and is not counted. A record is never dropped or reordered because it is late.

Records
-------

Every record is five 64-bit beats. Unused fields and bits are 0.

.. list-table:: Beat 0
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``STATUS``
     - See the status table.
   * - 7:4
     - ``REASON``
     - Rejection or invalid reason, 0 otherwise.
   * - 9:8
     - ``CARRIER``
     - Carrier index.
   * - 15:10
     - ``ATTEMPT``
     - Attempt index in the list, 0 in a rejection record.
   * - 21:16
     - ``CANDIDATE``
     - Candidate table index.
   * - 23:22
     - ``SIZE_INDEX``
     - Size table index.
   * - 30:24
     - ``FIRST_CCE``
     - First CCE of the candidate.
   * - 31
     - ``LAST``
     - 1 on the last record of a list and on every rejection record.
   * - 34:32
     - ``AL_CODE``
     - Aggregation level code, ``AL = 2^AL_CODE``.
   * - 42:35
     - ``SIZE``
     - Payload size ``A`` in bits.
   * - 45:43
     - ``RNTI_INDEX``
     - Index of the matching RNTI, 0 unless detected, screened or duplicate.
   * - 52:47
     - ``DUPLICATE_OF``
     - Attempt index of the kept detection, for a duplicate.
   * - 55:53
     - ``LIST_LOG``
     - List size code of the job, ``L = 2^LIST_LOG``.
   * - 63:56
     - ``REJECT_COUNT``
     - Further rejections counted while this rejection record waited.

.. list-table:: Beats 1 to 4
   :header-rows: 1
   :widths: 12 12 22 54

   * - Beat
     - Bits
     - Field
     - Meaning
   * - 1
     - 31:0
     - ``TIMESTAMP``
     - Slot count latched at the slot start of the job.
   * - 1
     - 47:32
     - ``METRIC``
     - Reliability metric of the winner, 0 when there is no winner.
   * - 1
     - 63:48
     - ``PREDICTED``
     - Predicted decode cycles ``C``, 0 when not decoded.
   * - 2
     - 15:0
     - ``MEASURED``
     - Measured decode cycles from start to done, 0 when not decoded.
   * - 2
     - 63:16
     - ``PAYLOAD[47:0]``
     - Payload bits ``a_0`` to ``a_47``, ``a_i`` in bit ``16 + i``.
   * - 3
     - 63:0
     - ``PAYLOAD[111:48]``
     - ``a_i`` in bit ``i - 48``.
   * - 4
     - 27:0
     - ``PAYLOAD[139:112]``
     - ``a_i`` in bit ``i - 112``.

The payload is given for detected, screened and duplicate records, and payload bits at and above ``A`` are 0.

.. list-table:: Status
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Status
     - Meaning
   * - 0
     - ``DETECTED``
     - A path passed the CRC and RNTI check and the metric is within the threshold.
   * - 1
     - ``NOT_FOUND``
     - Decoded, and every path failed.
   * - 2
     - ``SCREENED``
     - A path passed, but its reliability metric is above the threshold.
   * - 3
     - ``DUPLICATE``
     - The same detection as an earlier kept one of the list (duplicate rule below).
   * - 4
     - ``INVALID``
     - Not decoded, reason 8 to 12.
   * - 5
     - ``REJECTED``
     - The whole list was rejected, reason 1 to 7 or 13.

.. list-table:: Reason
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Reason
     - Meaning
   * - 1
     - ``NO_SLOT``
     - Trigger before the first slot start after reset.
   * - 2
     - ``LATE_TRIGGER``
     - Trigger checked at or after ``D - ADMIT_LEAD``.
   * - 3
     - ``DEADLINE``
     - The plan ends after ``D - RESULT_LATENCY``.
   * - 4
     - ``IN_FLIGHT``
     - The carrier had a list in flight.
   * - 5
     - ``WINDOW``
     - The release window overlaps another window.
   * - 6
     - ``EMPTY``
     - No attempt.
   * - 7
     - ``TOO_MANY``
     - More than 48 attempts.
   * - 13
     - ``UNDECIDED``
     - The list was neither admitted nor rejected at ``D - ADMIT_LEAD``.
   * - 8
     - ``K_OVER_E``
     - ``K`` > ``E``.
   * - 9
     - ``CCE_RANGE``
     - Candidate outside the window.
   * - 10
     - ``AL``
     - ``AL_CODE`` > 4.
   * - 11
     - ``SIZE``
     - ``A`` = 0 or ``A`` > 140.
   * - 12
     - ``INCOMPLETE``
     - A CCE of the candidate was not written completely in the region.

A rejection record has ``STATUS`` 5, its reason, the carrier, ``LAST`` = 1, the slot count latched for its region (0 when no slot start had been latched at the region's first beat), the list size code of the active settings and ``REJECT_COUNT``. Every other field is 0.

An ``INVALID`` record has ``STATUS`` 4, its reason, the carrier and its attempt's ``CANDIDATE``, ``SIZE_INDEX``, ``FIRST_CCE``, ``AL_CODE``, ``SIZE``, ``LIST_LOG``, ``TIMESTAMP``, ``ATTEMPT`` and ``LAST``. Every other field is 0.

Duplicate rule
~~~~~~~~~~~~~~

Records are checked at release, in attempt order. A detected record is a duplicate when an earlier kept detection of the same list has the same RNTI index, the same payload size, the same payload and a CCE range ``[FIRST_CCE, FIRST_CCE + AL)`` that overlaps its own. ``DUPLICATE_OF`` then gives the lowest such attempt index. A kept detection is a record whose final status is ``DETECTED``. Screened records are neither kept nor checked.

Decoding rules
--------------

Code construction
~~~~~~~~~~~~~~~~~

The code length, rate matching, frozen set and input bit interleaving follow TS 38.212 sections 5.3.1, 5.4.1 and 7.3 with ``nmax`` = 9, ``nmin`` = 5 and no parity-check bits. ``N = 2^n`` with ``n = max(min(n1, n2, 9), 5)``, where ``n2 = ceil(log2(8K))`` and ``n1 = ceil(log2 E) - 1`` when ``E <= (9/8) 2^(ceil(log2 E) - 1)`` and ``K/E < 9/16``, else ``n1 = ceil(log2 E)``. The rate-matching mode is repetition when ``E >= N``, puncturing when ``E < N`` and ``K/E <= 7/16``, and shortening otherwise.

The sub-block interleaver maps position ``m`` to ``J(m) = P(i) N/32 + (m mod N/32)`` with ``i = floor(32 m / N)`` and ``P`` the 32-entry pattern. The frozen set is built from the reliability sequence restricted to entries below ``N``. Under puncturing, ``J(m)`` for ``m < N - E`` is frozen, and so are the positions ``0`` to ``ceil(3N/4 - E/2) - 1`` when ``E >= 3N/4``, or ``0`` to ``ceil(9N/16 - E/4) - 1`` otherwise. Under shortening, ``J(m)`` for ``m >= E`` is frozen. The ``K`` most reliable remaining positions carry information, and the rest are frozen to 0.

The message ``c`` of ``K`` bits is the payload ``a'`` followed by 24 CRC bits. In blind and known-candidate modes ``a'`` is the payload ``a`` of ``A`` bits with zeros appended up to ``A' = max(A, 12)`` bits, and the CRC24C parity is computed over 24 ones followed by ``a'``, with the last 16 parity bits XORed with the RNTI, its most significant bit first. In broadcast mode ``A' = A``, the parity is computed over ``a`` alone and no RNTI is applied. ``c`` is interleaved into ``c'`` with ``c'_k = c_(Pi(k))``, where ``Pi`` takes the 164-entry interleaver pattern's entries not below ``164 - K`` in order and subtracts ``164 - K``. Broadcast mode does not interleave (``Pi(k) = k``). The information positions in ascending order carry ``c'_0`` to ``c'_(K-1)``.

The codeword is ``d = u G`` with ``G`` the ``n``-fold Kronecker power of ``[[1, 0], [1, 1]]``, and the transmitted sequence is ``e_k = y_(k mod N)`` for repetition, ``y_(k + N - E)`` for puncturing and ``y_k`` for shortening, with ``y_m = d_(J(m))``.

Rate recovery
~~~~~~~~~~~~~

The received ``E`` LLRs are the candidate's CCEs in order, 108 LLRs each. They are combined into an accumulator of ``N`` signed 8-bit entries, all 0 at the start. LLR ``k`` is added to entry ``(k + N - E) mod N`` under puncturing and ``k mod N`` otherwise, saturating to [-127, +127] after each addition. Under shortening, entries ``E`` to ``N - 1`` are then set to +127. Punctured entries stay 0. The channel LLR of codeword bit ``J(m)`` is accumulator entry ``m``.

Successive-cancellation list decoding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All LLRs inside the decoder are 8-bit signed values in [-127, +127]. A node at stage ``s`` holds ``2^s`` LLRs ``alpha`` and, once decoded, ``2^s`` partial sums ``beta``. The root at stage ``n`` holds the channel LLRs in codeword order, and stage 0 holds the leaves ``u_0`` to ``u_(N-1)``, left to right. For ``i < 2^(s-1)``:

* the left child gets ``f(alpha_i, alpha_(i+h))`` with ``h = 2^(s-1)`` and ``f(a, b) = sign(a) sign(b) min(|a|, |b|)``,
* the right child gets ``g(alpha_i, alpha_(i+h), beta_left,i)``, which is ``b + a`` when the partial sum is 0 and ``b - a`` when it is 1, saturated to [-127, +127],
* the node's partial sums are ``beta_i = beta_left,i XOR beta_right,i`` and ``beta_(i+h) = beta_right,i``.

The decoder walks the tree depth first, left before right, and takes some nodes whole (see `Fast nodes`_). Every path holds its own ``alpha``, ``beta``, path metric, decided bits and CRC state. At the start only path slot 0 is live, with metric 0.

The information bit of decoding order ``k`` carries message bit ``c_m`` with ``m = Pi(k)``. It is a payload bit when ``m < A'`` and a CRC bit otherwise.

A leaf with LLR ``alpha`` and decision ``u`` costs the penalty ``|alpha|`` when ``u`` disagrees with the hard decision (``u = 1`` for ``alpha >= 0`` or ``u = 0`` for ``alpha < 0``), and 0 otherwise. Path metrics are 12-bit unsigned and every addition saturates at 4095.

At a frozen leaf every live path decides 0 and adds its penalty.

At a CRC leaf every live path takes the hard decision of its own LLR (``u = 1`` when ``alpha < 0``), adds no penalty and is checked at once (see `CRC check and pruning`_). An LLR of exactly 0 at a CRC leaf is an erasure: the path decides 0, the check of that bit is skipped and no RNTI is cleared. A CRC bit never splits a path.

At a payload leaf, live path slot ``l`` gives candidates ``2l`` (``u = 0``) and ``2l + 1`` (``u = 1``), each with its parent's metric plus its penalty. If there are at most ``L`` candidates, all survive. Otherwise the ``L`` candidates that come first in the order of (metric, candidate index) survive, so ties go to the lower candidate index. A candidate's metric is saturated before it is compared, so two candidates whose sums both reach 4095 tie (for example 4000 + 127 and 4095 + 0), and the lower index survives. Survivors are assigned to slots as follows:

1. A slot whose parent has at least one surviving candidate keeps the surviving candidate with the lower index.
2. Slots whose parents have no surviving candidate, and slots that were not live, are free. They are taken in ascending slot order by the second survivors (``u = 1``) of parents that kept both candidates, in ascending parent slot order.

A survivor inherits its parent's decided bits, partial sums, metric and CRC state and then applies its own bit.

After every leaf, after every step of a fast node and at the end of every fast node, once the paths that failed there are pruned, if at least one path is live and every live path's metric is at least 2048, 2048 is subtracted from each live metric and the core's normalization count is incremented. The reliability metric of a path is its metric plus 2048 times the normalization count, saturated at 65535.

Fast nodes
~~~~~~~~~~

A node at stage ``s`` with ``1 <= s < n`` covers the leaves ``u_f`` to ``u_(f+S-1)`` with ``S = 2^s``. It is classified from the frozen set and the CRC positions:

* Rate-0, at any stage, when every leaf is frozen.
* Otherwise, when ``S <= 32`` and its information bits are not a mix of payload and CRC bits: repetition (REP) when only the last leaf is an information bit, Rate-1 when every leaf is, and single-parity-check (SPC) when ``S >= 4``, only the first leaf is frozen and no information bit is a CRC bit.
* Otherwise the node is split.

The root is always split. The walk takes the first node on its way down that is not split as a whole and never visits its children. Write ``alpha_i`` (``i < S``) for the node's LLRs of a path, ``h_i = 1`` when ``alpha_i < 0`` and 0 otherwise, ``P0`` for the sum of ``|alpha_i|`` over ``alpha_i < 0`` and ``P1`` for the sum over ``alpha_i >= 0``, both saturated at 4095. The reliability order ``r_0, r_1, ...`` lists the positions by increasing ``|alpha_i|``, the lower position first on a tie. A node's ``beta`` is its codeword ``x``, and its leaves are ``u = x G`` with ``G`` the ``s``-fold Kronecker power of ``[[1, 0], [1, 1]]`` (its own inverse).

Rate-0
   Every live path adds ``P0`` to its metric. ``x`` is all zeros.
REP, payload bit
   Live slot ``l`` gives candidates ``2l`` (``u = 0``, cost ``P0``) and ``2l + 1`` (``u = 1``, cost ``P1``), selected and assigned to slots as at a payload leaf. ``x`` repeats ``u``.
REP, CRC bit
   Every live path decides ``u = 1`` when ``P1 < P0`` and ``u = 0`` otherwise, adds the smaller of the two and is checked. There is no erasure.
Rate-1, payload bits
   Every live path starts from ``x = h``. Steps ``t = 0`` to ``T - 1`` with ``T = min(L - 1, S)`` follow. In step ``t`` live slot ``l`` gives candidates ``2l`` (``x`` unchanged, its metric) and ``2l + 1`` (``x`` with bit ``r_t`` flipped, its metric plus ``|alpha_(r_t)|``), selected and assigned as at a payload leaf. A survivor inherits its parent's ``x``. After the last step each path's leaves ``u`` are its information bits ``k`` to ``k + S - 1``.
Rate-1, CRC bits
   Every live path takes ``x = h`` with no penalty and no step, and every CRC bit of ``u`` is checked. There is no erasure.
SPC
   Every live path starts from ``x = h`` with parity ``p``, the XOR of ``h``. Step 0 splits nothing: every live path adds ``p |alpha_(r_0)|`` and flips bit ``r_0`` of ``x`` when ``p = 1``. Steps ``t = 1`` to ``T - 1`` with ``T = min(L, S)`` follow. In step ``t`` live slot ``l`` gives candidates ``2l`` (``x`` unchanged) and ``2l + 1`` (bits ``r_t`` and ``r_0`` of ``x`` flipped), whose cost adds ``|alpha_(r_t)| + |alpha_(r_0)|`` when bit ``r_0`` of the path's ``x`` equals ``h_(r_0)`` and ``|alpha_(r_t)| - |alpha_(r_0)|`` otherwise, selected and assigned as at a payload leaf. Leaves ``u_1`` to ``u_(S-1)`` are the information bits, and ``u_0`` is 0.

Costs are added to the metric saturating at 4095, and the difference of the SPC cost is formed before the addition. The information bits of a node are decoded in the order of their leaves.

CRC check and pruning
~~~~~~~~~~~~~~~~~~~~~

Each path keeps a 24-bit syndrome ``S`` (bit 23 first) and an RNTI mask ``M``. ``S`` starts as the CRC register contribution of 24 ones in front of an ``A'``-bit message (0 in broadcast mode), and ``M`` as the attempt's RNTI mask. The information bit of decoding order ``k`` is ``c_m`` with ``m = Pi(k)``. When a path decides ``c_m = 1`` with ``m < A'`` (a payload bit), ``S`` is XORed with ``x^(24 + A' - 1 - m) mod g(x)``, where ``g`` is the CRC24C polynomial. When it decides CRC bit ``j = m - A'``, bit ``q = 23 - j`` of ``S`` is XORed with the decided bit and then, unless the bit is an erasure, checked:

* for ``j < 8`` and for every ``j`` in broadcast mode, the path fails when ``S[q]`` is 1,
* otherwise every RNTI ``r`` whose bit ``q`` differs from ``S[q]`` is cleared from ``M``, and the path fails when ``M`` is empty after the clearing. An attempt whose mask starts empty therefore fails at its first masked CRC bit.

The interleaver places every CRC bit after all the payload bits that it depends on, so ``S[q]`` is final when it is checked. A failed path is pruned at once: it leaves the list and gives no candidates at later leaves. Its slot becomes free.

At the end the winner is the live path with the smallest metric, the lower slot on a tie. If no path is live the result is ``NOT_FOUND``. Otherwise ``RNTI_INDEX`` is the lowest set bit of the winner's ``M`` (0 in broadcast mode), the payload is ``c_0`` to ``c_(A-1)`` of the winner, and the status is ``SCREENED`` when the reliability metric is greater than the list's ``THRESHOLD`` and ``DETECTED`` otherwise.

With early termination on, the core stops its datapath once every path has failed (no LLR, partial-sum, metric or CRC state is written and the selection is idle), while the walk runs to its end, so the record and every cycle count are the same with early termination off.

Cycle costs
-----------

The walk issues one operation at a time, and every operation has a fixed length that depends only on its type, its stage and the list size. The same table gives the frozen-set generator's prediction, the walk and the reference model's timing. In the walk, a split node at stage ``s >= 1`` issues ``F(s)``, walks its left child, issues ``G(s)``, walks its right child and, for ``s < n``, issues ``COMBINE(s)``. A leaf issues ``LEAF_FROZEN`` or ``LEAF_INFO`` (payload and CRC leaves alike), and a node taken whole issues one fast-node operation.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Operation
     - Stage
     - Cycles
   * - ``F``, ``G``
     - 1 to 6
     - 1
   * - ``F``, ``G``
     - 7 to 9
     - ``2^(s-6)`` (2, 4, 8)
   * - ``COMBINE``
     - 1 to ``n - 1``
     - 1
   * - ``LEAF_FROZEN``
     - 0
     - 1
   * - ``LEAF_INFO``
     - 0
     - 4
   * - ``RATE0``
     - 1 to ``n - 1``
     - ``R + 1`` with ``R = max(1, 2^(s-5))``
   * - ``REP``
     - 1 to 5
     - 5
   * - ``RATE1``
     - 1 to 5
     - ``3 + 4T``, ``T = min(L - 1, 2^s)`` for payload bits and 0 for CRC bits
   * - ``SPC``
     - 2 to 5
     - ``3 + 4T``, ``T = min(L, 2^s)``

The decode length is ``C = 4 + sum of the operation lengths``. The core's done comes ``C`` cycles after its start, and its next start can come ``TURNAROUND`` (4) cycles after done. For ``N = 512``, ``K = 164`` and ``L = 8`` the walk takes 956 cycles at ``E = 432`` and 969 at ``E = 864`` and 1,728.

Rate recovery of an attempt takes ``RREC(AL, N) = 7 AL + N / 16 + 4`` cycles from its start to the last channel-buffer write, and a set load takes 64 cycles.

Registers
---------

The register map is 32 bits wide and word aligned. An access to an unmapped address, and a write to a read-only register, gets ``SLVERR`` and has no effect. A read of an unmapped address returns 0. Counters are 32 bits, wrap, are cleared by ``rst_n`` and by any write, and keep their values over a soft reset.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x544B0100.
   * - 0x0004
     - ``CTRL``
     - RW
     - ``[0]`` ``SOFT_RESET``: write 1 to start, reads 1 while busy. ``[7:4]`` ``COMMIT``: write 1 to bit ``4 + c`` to swap carrier ``c``'s settings at the next slot start, reads 1 until the swap has been taken. Writing 0 to these bits has no effect. ``[8]`` ``GATES_OPEN``: 1 holds every clock gate of both cores open, 0 (the reset value) lets the gates work. Every write of ``CTRL`` sets it from bit 8, so keep bit 8 in writes that start a soft reset or a commit. It can be changed at any time, because the gates change no result and no cycle.
   * - 0x0008
     - ``STATUS``
     - RO
     - ``[0]`` soft reset busy, ``[1]`` ``LATE`` (sticky, cleared by writing 1 to ``IRQ_STATUS.LATE``), ``[2]`` slot start latched, ``[7:4]`` list in flight per carrier (also set between a trigger's ``llr_tlast`` beat and its check, whatever the check then decides), ``[11:8]`` write bank per carrier.
   * - 0x000C
     - ``IRQ_STATUS``
     - RW1C
     - ``[0]`` ``LIST_DONE`` (a list is no longer in flight, see below), ``[1]`` ``REJECT`` (a rejection was decided, see below), ``[2]`` ``OVERRUN``, ``[3]`` ``INPUT_ERROR``, ``[4]`` ``LATE``, ``[5]`` ``DETECTION`` (a detected record left).
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - ``[5:0]``, one enable per ``IRQ_STATUS`` bit.
   * - 0x0014
     - ``CYCLE``
     - RO
     - Cycle counter.
   * - 0x0018
     - ``SLOT_START``
     - RO
     - Cycle of the last slot start.
   * - 0x001C
     - ``SLOT_COUNT``
     - RO
     - ``tb_count`` of the last slot start.
   * - 0x0020
     - ``RECORD_COUNT``
     - RW
     - Records sent.
   * - 0x0024
     - ``DETECT_COUNT``
     - RW
     - Detected records sent.
   * - 0x0028
     - ``LATE_COUNT``
     - RW
     - Records sent after their release cycle.
   * - 0x002C
     - ``DECODE_COUNT``
     - RW
     - Attempts decoded.
   * - 0x0040 + 4c
     - ``OVERRUN_COUNT[c]``
     - RW
     - Beats dropped for overrun on carrier ``c``.
   * - 0x0050 + 4c
     - ``INPUT_ERROR_COUNT[c]``
     - RW
     - Input errors on carrier ``c``.
   * - 0x0060 + 4c
     - ``REJECT_COUNT[c]``
     - RW
     - Rejected lists of carrier ``c``, including those only counted in a waiting record (see below).

``ID`` gives the release of the block: the letters TK (0x544B) in bits 31 to 16, the major release (1) in bits 15 to 8 and the minor release (0) in bits 7 to 0.

A read of a global register returns the value that the register holds in the cycle after its read address is accepted. A register write acts in the cycle after both its AW and W handshakes have completed, and the same-cycle rules of `Where requests meet`_ mean that cycle.

Each counter holds its new count from the second cycle after its event, and each ``IRQ_STATUS`` bit is set from the cycle after its event. The event is the acceptance of a record's last beat for ``RECORD_COUNT``, ``DETECT_COUNT`` and ``DETECTION``, the acceptance of a late record's first beat for ``LATE_COUNT`` and ``LATE``, the cycle after a beat's acceptance for ``OVERRUN_COUNT[c]``, ``INPUT_ERROR_COUNT[c]``, ``OVERRUN`` and ``INPUT_ERROR``, and the cycle after an attempt's start for ``DECODE_COUNT``.

``IRQ_STATUS.REJECT`` and ``REJECT_COUNT[c]`` follow the rejection decision, not its record. When a trigger of carrier ``c`` is rejected at its check in cycle ``t``, ``REJECT`` is set from cycle ``t + 2`` and ``REJECT_COUNT[c]`` holds the new count from cycle ``t + 3``. A read of ``IRQ_STATUS`` whose address is accepted in cycle ``t + 1`` or later therefore sees the bit, and a read of ``REJECT_COUNT[c]`` accepted in cycle ``t + 2`` or later sees the count. The timing is the same whether the rejection opens the carrier's rejection entry or is only counted into a waiting one. When a list is rejected after its check (``DEADLINE`` or ``UNDECIDED``) in cycle ``r``, both come one cycle later, in cycles ``r + 3`` and ``r + 4``, provided that no other list was rejected after its check in cycle ``r`` or in the ``REJECT_LATENCY`` cycles before it and no trigger of the same carrier is checked in cycle ``r + 1``. Otherwise they can come later, because these rejections are taken one at a time, but never more than ``REJECT_LATENCY`` cycles after ``r``. Every rejection is therefore counted before its record leaves, and ``REJECT_COUNT[c]`` can be ahead of the records on the stream. The register counts every rejection and wraps like the other counters, while the record's ``REJECT_COUNT`` field saturates at 255. A rejection decided before step 3 of a soft reset is counted and sets ``REJECT``, although its record is discarded.

``IRQ_STATUS.LIST_DONE`` follows the records. When the last beat of a list's last record is accepted in cycle ``L``, ``LIST_DONE`` is set from cycle ``L + 1``, the first cycle in which the list is no longer in flight. The rejection record of a list rejected after its check is that list's last record. The record of a trigger rejected at its check sets no ``LIST_DONE`` when it leaves, because such a trigger never puts a list in flight, and its rejection has already set ``REJECT`` at the check.

Each carrier ``c`` has its settings at ``0x1000 + 0x400 c``. Writes and reads at these offsets reach the shadow copy. The active copy, which the block uses, is readable at the same offset plus 0x200 and cannot be written. At a slot start, every carrier whose ``COMMIT`` bit is set copies its whole shadow to its active copy in one cycle and clears the bit. If the carrier's swap is held in that cycle, the copy and the clearing wait for the first cycle in which the hold has ended. The swap is held from the first beat of the carrier's region to the end of the region's expansion (see `Bank ownership`_), but a swap that disables the carrier passes an open region whose ``llr_tlast`` beat has not been accepted before the copy cycle. While a carrier's ``COMMIT`` bit is set, every write to its shadow settings is refused with ``SLVERR`` and not applied, so a held swap takes exactly the settings that were committed. A shadow write in the cycle of the copy is refused in the same way, because the bit is still set. Until the first slot start after ``rst_n`` has been latched, a ``COMMIT`` copies in the cycle after the write instead, so a carrier can be set up and enabled before the timebase runs. Its triggers are then rejected with reason ``NO_SLOT``. While the carrier's swap is held, such an early copy also waits for the first cycle without the hold.

The copy at a slot start is made in the cycle after the ``tb_strobe`` cycle (cycle ``S + 1`` for a strobe in cycle ``S``), and a copy that waited for its hold is made in the first cycle without the hold. The LLR sink checks a beat accepted in cycle ``c`` against ``ENABLE`` as the active copy held it at the start of cycle ``c``, so a copy in cycle ``K`` governs ``ENABLE`` for beats from cycle ``K + 1``. The effective window (see `LLR input`_) can follow the new ``WINDOW`` from cycle ``K + 2``. Beats accepted in the strobe cycle and the next are therefore still checked against the settings before the swap, also for a region whose first beat falls on the strobe, and firmware that enables a carrier at a slot start must send that carrier's first beat no earlier than cycle ``S + 3``.

.. list-table:: Per-carrier settings (offset from 0x1000 + 0x400 c)
   :header-rows: 1
   :widths: 12 14 74

   * - Offset
     - Name
     - Fields
   * - 0x000
     - ``MODE``
     - ``[0]`` ``ENABLE``, ``[2:1]`` ``MODE`` (0 blind, 1 known candidate, 2 broadcast, 3 reserved and treated as blind), ``[5:4]`` ``LIST_LOG`` (``L = 2^LIST_LOG``), ``[6]`` ``EARLY_TERM``.
   * - 0x004
     - ``WINDOW``
     - ``[1:0]`` ``BASE`` quarter, ``[4:2]`` ``COUNT`` of quarters (0 to 4). A write with ``COUNT`` > 4 or ``BASE + COUNT`` > 4 gets ``SLVERR`` and has no effect. A write to ``WINDOW`` or ``MODE`` that leaves the carrier's shadow enabled with a window that shares a quarter with the shadow or active window of another carrier enabled in that copy also gets ``SLVERR`` and has no effect.
   * - 0x008
     - ``DEADLINE``
     - Deadline offset in cycles after the slot start.
   * - 0x00C
     - ``THRESHOLD``
     - ``[15:0]`` screening threshold.
   * - 0x010
     - ``SIZES``
     - ``[8s+7:8s]`` payload size ``s``, for ``s`` = 0 to 3.
   * - 0x020 + 4r
     - ``RNTI[r]``
     - ``[15:0]`` RNTI ``r``, ``[16]`` enable, for ``r`` = 0 to 7.
   * - 0x100 + 4i
     - ``CAND[i]``
     - ``[6:0]`` ``FIRST_CCE``, ``[9:7]`` ``AL_CODE``, ``[15:12]`` ``SIZE_MASK``, ``[23:16]`` ``RNTI_MASK``, ``[31]`` ``VALID``, for ``i`` = 0 to 47.

Every field not listed reads as 0, and writes to it are ignored.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Beat for a carrier whose write bank is in SEARCH
     - Dropped, ``OVERRUN_COUNT`` and ``IRQ_STATUS.OVERRUN``.
   * - Beat outside the carrier's window, beat of a disabled carrier, or tag change inside a CCE
     - Dropped or partial CCE, ``INPUT_ERROR_COUNT`` and ``IRQ_STATUS.INPUT_ERROR``.
   * - Trigger with no slot start, too late, with a list in flight, with a window conflict, or with an empty or oversized list
     - Rejection record with its reason in the first free gap at its hand-over, bank freed, ``REJECT_COUNT`` and ``IRQ_STATUS.REJECT``. A running list of the carrier keeps its window.
   * - Plan that misses ``D``, or list still undecided at ``D - ADMIT_LEAD``
     - Rejection record with its reason on ``D``, in the first record of the list's own window, bank freed, ``REJECT_COUNT`` and ``IRQ_STATUS.REJECT``.
   * - Attempt with ``K > E``, a CCE range outside the window, an unsupported AL or a bad size
     - ``INVALID`` record, not decoded.
   * - Table swap due between a region's first beat and the end of its expansion
     - The swap waits for the expansion to end, unless it disables the carrier and the region's ``llr_tlast`` beat has not been accepted before the copy cycle.
   * - Shadow write to a carrier whose ``COMMIT`` bit is set
     - ``SLVERR``, not applied.
   * - ``WINDOW`` or ``MODE`` write that makes two enabled windows overlap
     - ``SLVERR``, not applied.
   * - Attempt over a CCE whose complete flag is clear
     - ``INVALID`` record with reason ``INCOMPLETE``, not decoded.
   * - Sink stall past a release cycle
     - Records wait, ``STATUS.LATE``, ``LATE_COUNT`` and ``IRQ_STATUS.LATE``.
   * - AXI4-Lite access to an unmapped address or write to a read-only register
     - ``SLVERR``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - AXI4-Lite read and write accepted in the same cycle to the same address
     - The read returns the value before the write.
   * - Counter increment and a write that clears the counter in the same cycle
     - The counter is cleared and the increment is lost.
   * - An ``IRQ_STATUS`` event and a write of 1 to the same bit in the same cycle
     - The bit stays set.
   * - Shadow write and slot-start copy in the same cycle
     - The write is refused with ``SLVERR`` (the ``COMMIT`` bit is set), and the active copy takes the committed shadow.
   * - ``COMMIT`` write and slot start in the same cycle
     - A ``COMMIT`` that acts in the strobe cycle ``S`` or in the copy cycle ``S + 1`` is taken by that copy.
   * - Triggers of two carriers in the same cycle, or a trigger while another carrier's list is expanded or planned
     - Lists are expanded and planned one at a time, in trigger order, lower carrier first within a cycle. The order is free for the user but the plan of the earlier list is committed first.
   * - A commit and the admission lead of the same list in one cycle
     - The list is admitted.
   * - A commit and rejections of other carriers decided in one cycle, or rejections of several carriers in one cycle
     - They do not meet: a commit takes no window, a rejection after the check only gives back part of its own list's window, and a check rejection takes a window only at its hand-over.
   * - Rejection entries of several carriers ready for hand-over in one cycle
     - The lowest carrier is handed over and takes its window, and the others try again in the next cycle.
   * - Two triggers checked in consecutive cycles whose windows overlap
     - The second is rejected with reason ``WINDOW``.
   * - A trigger checked in the cycle in which its carrier's list is rejected after its check
     - The list is still in flight, so the trigger is rejected with reason ``IN_FLIGHT``.
   * - A list rejection and a check rejection of one carrier in one cycle, while the carrier's waiting rejection entry is handed over in the next cycle
     - The list's record stays in its own result-store entry and leaves on ``D``. The check rejection counts into the waiting entry, which is handed over in the next cycle with its count.
   * - A check rejection of a carrier in the cycle in which the carrier's waiting rejection entry is handed over
     - The entry leaves with the count it had before that cycle, and the rejection opens a new entry.
   * - A check rejection decided in the cycle in which another list's plan is done
     - The plan is not affected and the list commits on the cycle given in `Admission lead`_.
   * - A lead rejection (``UNDECIDED``) of a list waiting for its expansion, in the cycle in which another list's plan is done or in that list's commit cycle
     - The waiting list is rejected with reason ``UNDECIDED`` in that cycle, and the other list commits on the cycle given in `Admission lead`_.
   * - LLR write and rate-recovery read of the same macro
     - Cannot happen, because a carrier's write bank and search bank differ, windows are whole quarters, and a window moves only when none of its moved quarters is in WRITE or SEARCH.
   * - Region's first beat and a slot start in the same cycle
     - The region belongs to the new slot, and a swap due at that slot start is taken before the hold begins. The beats accepted in the strobe cycle and the next are checked against the settings before the swap (see `Registers`_).
   * - Region's first beat one cycle before a slot start
     - The region belongs to the slot before, and a swap due at that slot start is held until the end of the region's expansion, unless it disables the carrier and the region's ``llr_tlast`` beat has not been accepted before the copy cycle.
   * - Release read and core write of the result store in the same cycle
     - The release read goes first and the core write waits, so release timing is exact.
   * - Dispatch set load and prediction walk in the frozen-set generator
     - The set load goes first and the walk pauses.
   * - Soft reset and any trigger, beat or core result in the same cycle
     - The soft reset wins. The beat is not accepted and the trigger and result are discarded.
   * - Two windows that would touch
     - Windows are half-open, so ``[a, b)`` and ``[b, c)`` do not overlap.
