Turku-SCL formal proofs
=======================

The formal proofs cover the properties that simulation reaches least often: the pointer invariant of the path memories in the decoder core and the conservation rules of the scheduler. These proofs run on the small build (``TK_LIST_MAX`` = 4, ``TK_CODE_MAX`` = 32) with SymbiYosys. Each wrapper in ``formal/`` instantiates the units under proof, drives their inputs freely within the assumptions listed below, and states each property as an immediate assertion inside ``ifdef FORMAL``. The pointer and scheduler properties are also written as concurrent assertions in bound checkers, which every simulation run of the full build checks (the induction helpers run in the scheduler testbench only), and the gate rules of ``formal/tk_gate.sby`` are partly restated in the checkers (see the README's known issues).

Running the proofs
------------------

Run them from the repository root::

  make formal

The target runs every ``formal/*.sby`` file and the planted-fault proofs of ``formal/mutants/`` (section "Equivalent planted faults") except the three of the full frozen-set walk (M14, M15 and M16), which take 20 minutes or more each and run only in ``make mutant-proofs``. It starts up to ``FORMAL_JOBS`` files at once (the number of cores unless you set it). It writes one work folder per task and one log per file to ``build/formal/``, prints a pass or fail line per task with its mode, depth and run time as each ends, and ends with a line ``N passed, N failed``. It fails when a proof fails, ends undecided (``UNKNOWN``), runs longer than ``FORMAL_TIMEOUT`` seconds (3,600 unless you set it) or cannot run, because an undecided proof is not a pass. A counterexample is written as a VCD trace into the task's ``engine_0`` folder, and the log names it. CI runs the target.

``make mutant-proofs`` runs the planted-fault proofs alone, and ``make formal FORMAL_PROOFS=formal/tk_ptr.sby MUTANT_PROOFS=`` runs a chosen file.

``make formal-induct`` runs the unbounded attempt at the scheduler's conservation rules (section "Unbounded attempt") through the same runner, with its work folders and logs in ``build/formal-induct/``. It stays outside ``make formal`` and CI until its proofs close.

Pointer invariant of the path memories
--------------------------------------

``formal/tk_ptr.sby`` proves the rule of the Turku-SCL microarchitecture, section "Memories and pointers": no memory stage is overwritten while another path's pointer refers to it. Its wrapper ``formal/tk_ptr_props.sv`` instantiates ``tk_llrpe`` and ``tk_psum`` as ``tk_core`` connects them. The tasks ``llr_ptr`` and ``sum_ptr`` prove the pointer rules of the LLR memory (pointers ``P``) and of the partial sums (pointers ``Q``). The memory data is then out of the model and the proofs are unbounded. The tasks ``llr_view`` and ``sum_view`` check the private views, which keep the data, so they are bounded. In ``llr_view`` the PE outputs are cut to free values, because the view holds for any value written. The pointer tasks check the first and the last property below, and the view tasks the two between.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Pointer after a write
     - After every write of stage ``s`` (an ``F`` or ``G`` for ``P``, a leaf, a fast node or ``COMBINE`` for ``Q``), no slot ``l`` has its pointer for stage ``s`` on a copy ``c`` other than ``l``. This is checked for every slot, live or not.
   * - Private view
     - Each slot has a private copy of every stage in the wrapper, written with the values that the unit writes and copied whole from the parent at a selection. For every slot and every stage written since the last start, the memory read through the slot's pointer equals its private copy, for the LLRs, for both halves of each ``B[s]``, and for the top stage's lower half.
   * - Reads
     - The PE operands of an ``F`` or ``G`` equal the slot's private copy of the stage read (the channel buffer at stage ``n``), the leaf LLR read from the own copy in the cycle after the ``F`` or ``G`` of stage 1 that wrote it equals its copy of stage 0, and the ``beta`` of a ``G`` equals the lower half of its copy of ``B[s]``.
   * - Registered decode
     - The operation decode that each unit registers from ``walk_*_op_s0`` matches the operation of the cycle, and the copy that each slot reads (``path_hot_q``, ``read_hot_q``, ``other_hot_q``) is the one its pointer names after the edge.

The inputs are free except for these assumptions:

* The design starts from reset. Reset, flush, start, halt, the channel writes and the parent map and decided bits of every selection are free on every cycle, and the one-hot parents are the binary parents decoded.
* The code length is 32, the only one of this build, so every ``F`` and ``G`` is one chunk.
* The operations follow the walk's form and order for any frozen set and node classes: ``LEAF_INFO`` runs chunks 0 to 3, ``RATE0`` two chunks, ``REP`` five, and ``RATE1`` and ``SPC`` their read and wait chunks, up to ``L`` steps of four chunks and the commit, each chunk with its phase and step. ``F``, ``G``, ``COMBINE`` and ``LEAF_FROZEN`` take one cycle. ``F(s)`` is followed by ``F(s-1)``, a leaf at ``s`` = 1 or a fast node at ``s - 1``, a leaf or fast node at stage ``t`` by ``G(t+1)`` or ``COMBINE(t+1)``, and ``COMBINE(s)`` by ``G(s+1)`` or ``COMBINE(s+1)``. A walk starts with ``F(n)`` on the start cycle, and ``walk_*_step_hot_s0`` is the stage of ``walk_*_op_s0`` in one-hot form outside it. The core checker asserts the same of the walk in simulation.
* The selections of fast-node steps are free like those of leaves.
* Every clock gate is open and every path is in use: the core and path clocks are ``clk``, and the gate enables, the gate test and ``core_path_used`` are tied to 1. The stepped operation (``walk_llrpe_step_op_s0``) equals the next operation outside a start cycle and is free in it, and the operation that a start would issue (``walk_llrpe_start_op_s0``) is the next operation.

Conservation in the scheduler
-----------------------------

``formal/tk_sched_conserve.sby`` checks the scheduler's conservation rules in three bounded tasks. The first two are described here and the task ``dispatch`` below. The task ``list`` takes ``tk_sched_base``, ``tk_sched_list``, ``tk_sched_reject`` and ``tk_sched_release`` together, as ``tk_sched`` connects them, in the wrapper ``formal/tk_sched_conserve_props.sv``. ``tk_sched_base`` holds the cycle counter, the slot-start and region latches and the list-done merge, so the proof covers that glue as the product has it. Expansion, planning and dispatch are replaced by free inputs. The task ``release`` takes ``tk_sched_release`` alone in ``formal/tk_sched_release_props.sv``, whose environment probes, takes, cuts and admits windows as the list controller does and raises the rejection entries' due flags freely. Both wrappers check the release rules through one shared checker, ``formal/tk_sched_release_rules.sv``, which follows every carrier's list window from its check and the window of every hand-over until it has passed. The first three properties below are checked in the task ``list`` only, and the others in ``list`` and ``release``.

Both tasks are bounded, ``release`` at 6 cycles and ``list`` at 11 cycles, with ``abc bmc3``. Since the window is taken at the check, the table and the release queue are busy within a few cycles of reset, and each further step took minutes. ``make formal-induct`` runs the same properties unbounded, by k-induction with the helper invariants below (section "Unbounded attempt").

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - List-done once
     - Every list-done names a bank that a trigger moved to SEARCH and that has had no list-done since.
   * - List-done kept
     - A list-done request of a rejected or empty list never lands on a request of the same bank still waiting for the merge.
   * - Admission lead
     - Every admitted list's deadline is at least ``ADMIT_LEAD`` cycles after its commit.
   * - Window taken
     - A list takes its window ``[D, D + 5n)``, with ``n`` from 1 to 48, only for a carrier with no list in flight, at least ``ADMIT_LEAD`` cycles ahead, and never over a window still held in the table. Only a window of an undecided list is cut or admitted, once, at least ``ADMIT_LEAD`` cycles before its start and before its first command.
   * - One command per attempt
     - The release commands of an admitted list of ``n`` attempts carry attempts 0 to ``n - 1`` in order, with ``last`` on attempt ``n - 1`` only. A cut window gives one command, attempt 0 with ``last``, flagged as the list's rejection record. No command comes for a window that is neither admitted nor cut, so nothing is released that was not admitted. Every hand-over gives one command, attempt 0 with ``last``, in its own cycle, and a carrier is handed over again only after its last hand-over's window has passed.
   * - Release cycle
     - Command ``j`` of a list is released for cycle ``D + 5j`` and the command of a hand-over in cycle ``c`` for ``c + OUT_PREP``. No command is presented more than ``OUT_PREP`` cycles before its cycle, and commands leave in increasing cycle order.
   * - Windows disjoint
     - No two list windows held in the table overlap, and the window ``[c + OUT_PREP, c + OUT_PREP + 5)`` of a hand-over overlaps no held list window and no other hand-over's window until it has passed.

The inputs are free except for these assumptions:

* Deadline offsets are below 2^24 cycles, and the counter starts at 0 at reset.
* A bank is triggered again only after its list-done.
* The planner answers once per start unless the list is aborted, no sooner than its fastest plan (four cycles).
* Dispatch reports list-done once for each admitted list with a valid attempt, in any cycle.
* The output unit ends a list only after its last release command, and no earlier than the cycle before the list's window ends.
* In the task ``release``, a list's window is probed in the cycle before its check, with 1 to 48 records, at least ``ADMIT_LEAD + 2`` cycles ahead and less than 2^24 cycles ahead, and taken only when the table reports no overlap and the carrier has no list in flight. A list is cut or admitted once, by the time its window is ``ADMIT_LEAD`` cycles ahead. A rejection entry is due only after its carrier's last hand-over window has passed. The attempt memory's grant and the output unit's ready are free.

Unbounded attempt
~~~~~~~~~~~~~~~~~

``formal/tk_sched_induct.sby`` holds the unbounded form of the three tasks and is run by ``make formal-induct`` only, outside ``make formal``. Each task is a k-induction (``smtbmc`` with bitwuzla), of depth 3 for ``release`` and 2 for the others, of the same wrapper, built with ``TK_INDUCT``, which adds the helper invariants below and three assumptions that only an unbounded proof needs: a trigger comes less than 2^24 cycles after the slot start of its region, the output unit takes every record less than 2^28 cycles after its release cycle, and the order of two commands is checked only while the earlier one is less than 2^30 cycles old. Cycle numbers wrap at 2^32, so times further apart cannot be compared. In the task ``release`` a list is also decided by the time its window is ``ADMIT_LEAD`` cycles ahead, as the list controller's lead makes sure. The target prints for each task what it reached: the base case, and whether the induction step was proved, failed on a named assertion, or was not decided within ``FORMAL_TIMEOUT``. It fails unless every task is proved.

Each helper invariant is asserted, so an induction that closes proves it together with the properties, and the induction step may assume it in the states before the one it checks. ``formal/tk_sched_release_inv.svh`` holds those of the window table and is included in both wrappers, and the list controller's are in ``formal/tk_sched_conserve_props.sv``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - Open triggers
     - Each bank with an open trigger is held in exactly one place: on its way to the check, as a checked list, with dispatch, waiting for the merge, or as the merged list-done. A bank without an open trigger is held nowhere.
   * - Check stages
     - The check cycle, deadline, lead, window end, first record end and earliest rejection release that each stage has formed equal their definitions from the trigger's own inputs.
   * - Checked lists
     - A checked list's deadline lies at least ``ADMIT_LEAD`` and less than 2^24 cycles ahead, its lead flag is set exactly in the last cycle of the lead, its carrier's window is open and undecided, and the list controller's current list is a checked one.
   * - Window table
     - A held or open window ends at ``D + 5n`` and its first record at ``D + 5``. A window held after its list has ended ends in this cycle. The table's windows, counts and cut flags match the followed windows, and the open flags match those with a command left or with their list not yet ended.
   * - Command queue
     - Each queued or prepared command is the next command of its window in attempt order, with its cycle, ``last`` and rejection flag, and the queue is in increasing cycle order after the last command given. The preparation cursor of each window equals its given commands plus its queued ones, the windows with a command left do not overlap, and the next command of each of them comes after the last command given. Nothing is prepared before a window is within ``ADMIT_LEAD - RESULT_LATENCY`` cycles of its start, and every such window has been marked, in start order.
   * - Hand-over
     - The registered overlap flag covers every held window that overlaps the next hand-over's window, the gap counter runs for the last hand-over's record, and a waiting rejection entry's earliest release lies at least 48 cycles after the window of its carrier's last hand-over.
   * - Registered times
     - ``now_prep_q``, the hand-over window bounds and the preparation edge equal the counter plus their constants.
   * - Core turnaround (``dispatch`` only)
     - A core that runs an attempt has its turnaround busy, ending after the attempt's remaining cycles and at most ``CORE_TURNAROUND + 1`` cycles later, and an offered start's precomputed turnaround end matches its fill slot.

Attempts through dispatch
~~~~~~~~~~~~~~~~~~~~~~~~~

The task ``dispatch`` of the same file takes the scheduler top ``tk_sched`` itself, so ``tk_sched_base``, ``tk_sched_list``, ``tk_sched_dispatch``, ``tk_sched_release`` and the arbiter of the attempt memory are connected exactly as in the product. ``tk_sched_expand``, ``tk_sched_plan`` and the attempt memory are read as black boxes whose outputs are cut to free inputs. The checker ``formal/tk_sched_dispatch_props.sv`` is bound into ``tk_sched`` and follows one attempt of one carrier. The carrier and the attempt index are registers that keep an arbitrary power-up value, so a pass holds for every attempt. The release rules are assumed here and checked to bounded depths in the tasks ``list`` and ``release``, because the shared checker also carries the output unit's assumptions. A list counts as admitted at its commit (``list_plan_commit``). This task is bounded at 20 cycles with ``abc bmc3``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Started once
     - An attempt is started only if it is a valid attempt of its carrier's admitted list, only on the core that the plan chose for it, and at most once per admission. No start is offered to a core that still runs an attempt.
   * - Held until started
     - While an admitted valid attempt has not started, dispatch holds it in its list queue, its fetch stage, its staging queue or a fill slot.
   * - Ended once
     - An attempt ends at most once, and only after its start.
   * - Read before list-done
     - The rate-recovery read of an attempt comes before its start and at most once. Dispatch sends one list-done per admitted list with a valid attempt, for that list's bank, no earlier than the cycle of the list's last read.
   * - Released once
     - A release command other than a rejection record names a carrier with an admitted list and an attempt below that list's attempt count, at most once per admission. The output unit ends only an admitted list or one whose window was cut. When it ends an admitted list, the command of every attempt of it has been given and dispatch has sent the list-done if the list had a valid attempt. A list is admitted, or its window cut, only for a carrier whose previous list has ended.
   * - List-done once
     - As in the task ``list``, every list-done names a bank with an open trigger.

The inputs are free except for these assumptions:

* The design starts from reset, and flush stays free. Deadline offsets are below 2^24 cycles, and a bank is triggered again only after its list-done.
* Expansion gives at most 48 attempts, a valid count equal to the number of set bits of its valid map and no valid attempt at or beyond the attempt count, in the cycle in which planning starts, and holds the counts and the map until the planner answers. When its walk and drain end and its pinned flag are free.
* The planner answers once per start, no sooner than four cycles after it, and admits only a deadline at least ``ADMIT_LEAD`` cycles ahead. Its choice of core for each attempt and its reads of the attempt memory are free.
* The data read from the attempt memory is free.
* Rate recovery and the frozen-set loads each take one job at a time, are ready only when idle or in the cycle of their done, and report one done per job no sooner than two cycles after its handshake. In the product they take at least 13 and 64 cycles.
* Each core runs its attempt for the predicted length and ends it in the cycle after. The core's start ready is free, so the turnaround in dispatch alone keeps starts apart.
* The output unit ends a list only after its last release command and no earlier than the cycle before the list's window ends, and only once as many of the list's attempts have ended as it has valid attempts. The last condition stands in for the plan, which is free here. In the product the plan makes every attempt end before its record's release cycle.

Clock gates
-----------

``formal/tk_gate.sby`` proves the gate rules of the Turku-SCL microarchitecture, section "Clock gating", on one core of the small build. Its wrapper ``formal/tk_gate_props.sv`` instantiates ``tk_core`` whole, with every unit and gate, so the gate enables are the product's. The test enable (``regs_core_gate_test``) is tied to 0, because a run with it set has every gate open and nothing to prove.

A gate is replaced by a formal view, ``formal/tk_clock_gate_view.sv``, which passes the clock through. The proof runs on one clock, not in multiclock mode. A gate only removes edges, so the gated design and the design with every gate open take the same state in every cycle as long as no flip-flop has its enable high while a gate above it is closed. Starting from reset and arguing cycle by cycle, the two designs stay equal exactly while that condition holds, so the condition is checked on the open design, whose states are then also those of the gated one. This is the property stated below. A multiclock model would carry the gate's latch and each gated clock as a signal of its own, double the steps and prove no more. That the enable is stable while the clock is high is a timing matter, which the clock-gating checks of the timer cover.

The gate rules are not written by hand. ``formal/tk_gate_enables.tcl`` runs in Yosys after the design is read with ``tk_clock_gate`` as a black box. It folds every flip-flop's hold into its enable (``opt_dff``) and gives each memory write port a cell of its own. For every flip-flop and write port whose clock comes from a gate, and for every gate on the way from that clock to ``clk``, it then adds the assertion that the enable implies the gate's enable. A write port counts as enabled when any bit of its enable is set, and a flip-flop's enable does not count while its own asynchronous reset is asserted. A flip-flop with no enable on a gated clock gets the assertion that its gates are always open, and the log lists it. The script fails when the design has no gate, no gated flip-flop, or a storage cell whose enable it cannot read (a latch, or a flip-flop with per-bit set and reset). It prints the gate tree and the number of rules, and the gates are then replaced by the formal view.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Gate enables
     - Every enable of a flip-flop or memory write port under a gate implies the enable of that gate and of every gate above it (write group, path and core). This covers every enable of each gate's group, whether or not a checker names it.
   * - Slots above the job
     - A slot at or above the job's ``L`` is never live, neither in ``sort_crc_live`` nor in the live set of a select, and is never the parent of another slot. ``core_path_used`` equals the wrapper's own record of the job's ``L``, taken at the start handshake.

The inputs are free except for these assumptions:

* The design starts from reset, and the test enable is 0.
* Every job has ``L`` = 1, 2 or 4, so the proof covers jobs of each size one after the other, an ``L`` = 4 job followed by a smaller one among them.
* A set header written has the code length of the build (``N`` = 32), channel rows are below ``N / 16`` and set words below ``SET_WORDS``.
* A start handshake comes only while its attempt is pending. The 19 cycles of lead are not assumed, because a gate only needs the flag in the start cycle.
* No start and no write comes in the cycle in which the core's retimed reset is still low, the first cycle after ``rst_n`` rises.

The LLR, partial-sum and node data that the units pass to each other (``llrpe_sort_alpha``, the node operands, ``psum_llrpe_beta`` and ``sort_core_node_x``) are cut to free values after the rules are added. Every enable keeps its logic, and the metrics, decisions and partial sums may take any value, which covers every channel input. The task ``rules`` is proved unbounded with ``abc pdr``. The task ``reach`` covers a start, a select at each ``L`` and a done within 16 cycles. Fast nodes make a walk at ``N`` = 32 short, so the first done comes at cycle 11. The earliest select of a smaller job after an ``L`` = 4 job has ended, the case of stale slots, comes at cycle 18.

Results
-------

A bounded proof covers every trace of that many cycles from reset, and the reset and start inputs stay free within them. Before the admission rework the first six tasks took 634 s with ``make formal``, every proof file started at once on eight cores. Before the window change the whole ``make formal``, with its 10 tasks and proofs (M07, M22 and M34 among them), passed in 893 s, the longest task being ``tk_ptr`` ``llr_view``, on eight cores that also ran ``make test``. With the window taken at the check, ``make formal FORMAL_PROOFS=formal/tk_sched_conserve.sby MUTANT_PROOFS=`` passed in 348 s on a shared machine under a load of about 20 on eight cores. Of its tasks, ``release`` took 80 s, ``list`` 65 s and ``dispatch`` 347 s. The other proofs of ``make formal`` read no scheduler file and were not run again. With the clock gates, ``make formal FORMAL_PROOFS=formal/tk_gate.sby MUTANT_PROOFS=`` passed in 231 s under a falling load of about 10 on eight cores, ``rules`` taking 230 s and ``reach`` 73 s, with a peak of 1.1 GB. About two minutes of ``rules`` go to writing the model for the solver. Under a load of about 26 the unbounded proof took 474 s. On the current RTL the whole ``make formal`` passed its 12 tasks and proofs in 892 s, every proof file started at once on eight cores under a load of up to about 29 and a peak of 7.9 GB in use, ``tk_gate`` ``rules`` taking 568 s and the longest task, ``tk_ptr`` ``sum_view``, 891 s.

.. list-table::
   :header-rows: 1
   :widths: 30 16 22 32

   * - Proof
     - Engine
     - Kind
     - Result
   * - ``tk_ptr`` ``llr_ptr``
     - abc pdr
     - unbounded
     - proved
   * - ``tk_ptr`` ``sum_ptr``
     - abc pdr
     - unbounded
     - proved
   * - ``tk_ptr`` ``llr_view``
     - abc bmc3
     - bounded, 20 cycles
     - passed
   * - ``tk_ptr`` ``sum_view``
     - abc bmc3
     - bounded, 60 cycles
     - passed
   * - ``tk_sched_conserve`` ``release``
     - abc bmc3
     - bounded, 6 cycles
     - passed
   * - ``tk_sched_conserve`` ``list``
     - abc bmc3
     - bounded, 11 cycles
     - passed
   * - ``tk_sched_conserve`` ``dispatch``
     - abc bmc3
     - bounded, 20 cycles
     - passed
   * - ``tk_gate`` ``rules``
     - abc pdr
     - unbounded
     - proved, 1,942 rules on 35 gates and 1,074 gated flip-flops and memories
   * - ``tk_gate`` ``reach``
     - smtbmc yices
     - cover, 16 cycles
     - every cover reached

The unbounded attempt of ``make formal-induct`` was run on the same RTL with each task under a limit of 30 minutes. The base case passed in every task.

.. list-table::
   :header-rows: 1
   :widths: 30 16 22 32

   * - Proof
     - Engine
     - Kind
     - Result
   * - ``tk_sched_induct`` ``release``
     - smtbmc bitwuzla
     - k-induction, depth 3
     - not decided, the step still running after 30 minutes
   * - ``tk_sched_induct`` ``list``
     - smtbmc bitwuzla
     - k-induction, depth 2
     - not decided, the step still running after 30 minutes
   * - ``tk_sched_induct`` ``dispatch``
     - smtbmc bitwuzla
     - k-induction, depth 2
     - step fails on "Released once"

Each earlier counterexample to the induction of ``release`` and ``list`` named a missing invariant, which was added, and the last ones before the step stopped returning were about the order of the prepared commands of two windows. The step of ``dispatch`` fails because the watched attempt's flags are not tied to the windows that the release rules follow, nor to the entries of dispatch's list queue, fetch stage, staging queue and fill slots. Only the core turnaround is tied to the core model.

What is not proved
------------------

* The task ``dispatch`` is bounded at 20 cycles, which does not cover a whole list's life. The shortest list, one attempt admitted 10 cycles after its trigger, has its deadline at least ``ADMIT_LEAD`` (144) cycles after the admission and its window ends 5 cycles after that, so the output unit can end it no earlier than 159 cycles after the trigger. In 20 cycles the proof follows such a list from the trigger through admission, fetch, both loads, the start, the end and the list-done of dispatch, and reaches the first release command, but not the end of the list. Beyond 20 steps the solver needed several minutes per step, and ``abc pdr`` had not closed after 10 minutes. No make target runs these deeper or unbounded trials. The rest of "Released once", and every longer counterexample, is checked in simulation only.
* With the planner free, the proof does not show that an attempt starts by its planned start or that its result is written before its record is released. The output unit's assumption above stands in for that, and simulation checks it with ``a_start_in_time`` in ``tk_sched_check`` and ``a_list_end_complete`` in ``tk_sched_dispatch_check``.
* The end of an attempt is the end of the core model. That each core runs exactly the predicted length is checked in simulation by ``a_core_busy`` and ``a_core_done`` in ``tk_sched_check``.
* Only the safety halves are stated. That every trigger ends and every admitted attempt is started and released in the end is not, because a safety proof cannot state it. The property "Held until started" is the part of it that a safety proof can state.
* The private views and the scheduler rules are bounded. A list's first release command is prepared ``ADMIT_LEAD - RESULT_LATENCY`` (128) cycles before its window starts, which is at least ``ADMIT_LEAD + 1`` cycles after its check, so no bounded task reaches a list's release command. In 6 cycles the task ``release`` reaches windows taken, cut and admitted and the first hand-overs, and in 11 cycles the task ``list`` reaches the first checks and their windows. The rules on list commands ("One command per attempt" for lists, "Release cycle" for lists, and "Released once") and every longer counterexample are checked in simulation only, until ``make formal-induct`` closes.
* The k-induction of ``make formal-induct`` has been attempted twice and has not closed. The first attempt had the list controller's helper invariants alone, at depth 2 in every task. The second added the window table's invariants, and its base case passed at depth 3 in ``release`` and depth 2 in ``list`` and ``dispatch``. In ``release`` and ``list`` the induction step was still undecided after 30 minutes, and its last counterexamples before that pointed to a missing invariant on the order of the prepared commands of two windows. In ``dispatch`` the step fails on "Released once", because the watched attempt is not tied to the entries of dispatch's queues.
* No time constant of the scheduler is shortened in the small build. ``ADMIT_LEAD``, ``REJECT_LATENCY``, ``OUT_PREP`` and the other constants are fixed in the package for every build, so a bounded proof would need about 150 cycles to reach a list's release command.
* The pointer proofs fix the code length at 32, so the F and G operations of several chunks in larger builds are covered only by simulation.
* The gate proof covers ``L`` up to 4 and ``N`` = 32, so the gates of stages and chunks that only larger builds have are covered by simulation alone. The data cut to free values also covers values that no channel gives, so a counterexample must be checked against a simulation before it counts as a fault.

Simulation mirrors
------------------

Each formal property has a concurrent assertion that simulation runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Concurrent assertion
   * - Pointer after a write
     - ``a_ptr_private`` in ``tk_llrpe_check`` and in ``tk_psum_check``
   * - Private view
     - ``a_llr_view`` in ``tk_llrpe_mirror_check``, ``a_sum_view_low`` and ``a_sum_view_high`` in ``tk_psum_mirror_check``
   * - Reads
     - ``a_sum_beta`` in ``tk_psum_mirror_check`` and ``a_path_copy`` in ``tk_llrpe_check``
   * - Registered decode
     - ``a_decode_fg``, ``a_decode_g``, ``a_decode_stage``, ``a_decode_select`` and ``a_path_copy`` in ``tk_llrpe_check``, and ``a_decode_leaf``, ``a_decode_fill``, ``a_decode_node``, ``a_decode_combine``, ``a_decode_stage``, ``a_decode_target``, ``a_decode_select``, ``a_read_copy`` and ``a_other_copy`` in ``tk_psum_check``
   * - List-done once
     - ``a_trigger_once`` and ``a_done_once`` in ``tk_sched_check``
   * - List-done kept
     - ``a_done_request_kept`` in ``tk_sched_base_mirror_check``
   * - Release queue
     - ``a_release_queue_bound`` in ``tk_sched_check``
   * - Window taken
     - ``a_check_window``, ``a_take_free``, ``a_window_taken``, ``a_window_cut`` and ``a_window_cut_end`` in ``tk_sched_check``
   * - One command per attempt
     - ``a_list_admit_closed``, ``a_release_of_open_list``, ``a_reject_last``, ``a_list_reject_record``, ``a_handover_command`` and ``a_handover_only`` in ``tk_sched_check``
   * - Release cycle
     - ``a_release_cycle`` in ``tk_sched_release_mirror_check``, ``a_release_not_early``, ``a_release_order`` and ``a_handover_cycle`` in ``tk_sched_check``
   * - Windows disjoint
     - ``a_window_disjoint``, ``a_reject_disjoint``, ``a_list_reject_disjoint`` and ``a_reject_window_free`` in ``tk_sched_check``
   * - Helper invariants
     - ``rtl/check/tk_sched_induct_check.sv``: ``a_stage_check``, ``a_stage_deadline``, ``a_stage_lead``, ``a_stage_lead_last``, ``a_slot_ahead``, ``a_slot_lead``, ``a_slot_window`` and ``a_current_slot`` in ``tk_sched_list_induct_check``, and ``a_times``, ``a_window_shape``, ``a_window_left``, ``a_handover_hit``, ``a_queue_entry`` and ``a_queue_order`` in ``tk_sched_release_induct_check``. The invariants that tie the RTL to the wrappers' own tracking (open triggers, followed windows, the last command given) have no mirror, because that tracking exists only in the proofs.
   * - Started once
     - ``a_start_once`` and ``a_start_idle_core`` in ``tk_sched_dispatch_check``, for every attempt of every carrier
   * - Held until started
     - ``a_dispatch_holds`` in ``tk_sched_dispatch_check``
   * - Ended once
     - ``a_end_once`` in ``tk_sched_dispatch_check``, with the end taken where the core's busy flag falls
   * - Read before list-done
     - ``a_read_once`` and ``a_done_after_reads`` in ``tk_sched_dispatch_check``
   * - Released once
     - ``a_release_once``, ``a_list_end_complete`` and ``a_admit_free`` in ``tk_sched_dispatch_check``. In simulation ``a_list_end_complete`` also checks that every valid attempt has ended, which the proof assumes.
   * - Gate enables
     - ``a_gate_on_flush``, ``a_gate_on_start``, ``a_gate_while_busy``, ``a_path_in_core``, ``a_path_pending`` and ``a_path_running`` in ``tk_core_check``, ``a_gate_core``, ``a_gate_start``, ``a_gate_path`` and ``a_gate_llr`` in ``tk_llrpe_check``, and ``a_core_gate``, ``a_path_gate`` and ``a_stage_gate`` in ``tk_psum_check``. These name the enables of each group, where the proof takes every enable from the netlist.
   * - Slots above the job
     - ``a_path_used`` in ``tk_core_check``, ``a_path_unused`` and ``a_parent_used`` in ``tk_llrpe_check``

The mirror checkers are in ``rtl/check/tk_formal_mirror_check.sv`` and ``rtl/check/tk_sched_dispatch_check.sv`` and are bound like the other checkers. ``rtl/check/tk_sched_induct_check.sv`` binds its two checkers into ``tk_sched_list`` and ``tk_sched_release``. It runs in the scheduler testbench (``dv/tests/tk_sched_tb.f``) and not in the top-level tests. In builds with F and G operations of several chunks, ``a_llr_view`` checks a stage only after the last chunk of its write, because the pointer names the own copy from the first chunk on.

Equivalent planted faults
-------------------------

The mutant run (``make mutants``) plants the faults of ``dv/mutants/mutants.tsv`` one at a time and runs each against its test. A fault that survives its test either gets a test that kills it, is proved equivalent here, or is waived with its written reason. Equivalent means that no input sequence allowed at the unit's ports tells the faulty unit from the original, so no test can kill it.

Each proof in ``formal/mutants/`` is named after its row (``M07.sby``, ``M22.eqy``). Before it runs, ``formal/mutants/apply.py`` applies the row's fault to a copy of the file in ``build/formal/mutants/<id>/`` and adds ``_mutant`` to the name of every module in the copy, so no faulty RTL is kept in the repository. When the proof also reads a parent of the faulty module from that folder (``tk_fset_walk_mutant.sv`` for a fault in ``tk_fset_marks``), the script copies the parent as well and points it at the faulty child. When edits above the row's line have moved it, the script finds the line by its text, provided that the text occurs once in the file. It fails when the line is gone or its text is no longer unique.

A fault in combinational logic is checked with eqy, which compares the original and the faulty unit partition by partition. A fault in a reset value or in a register update is checked with a miter in SymbiYosys. The wrapper instantiates the original and the faulty copy with the same inputs, asserts reset in the first cycle and asserts that every output of the two copies is equal in every cycle, during reset too. Reset, flush and every other input stay free afterwards. A memory without reset (``psum_q`` in ``tk_psum``) gets the same power-up content in both copies.

A unit with gated clocks (``tk_psum``, ``tk_crc_set``) is read with the formal view of the clock gate (section "Clock gates"), which passes the clock, and the miter of M07 drives the core and path clock ports of ``tk_psum`` with its one clock. The two copies are therefore compared with every gate open. Neither fault changes a flip-flop enable or a gate enable, so the gate rules hold in the faulty copy as they do in the original, and the copies also agree with their gates working.

Run the proofs from the repository root::

  make mutant-proofs

The target runs every file of ``formal/mutants/`` through the same runner as ``make formal``. ``make formal``, and so CI, runs all of them but the three proofs of the full frozen-set walk (M14, M15 and M16). It prints ``PASS formal mutant <id>`` or ``FAIL formal mutant <id>`` for each file and writes one log per proof and the work folders to ``build/formal/mutants/``. It fails on the same outcomes as ``make formal``, and also when a fault cannot be applied.

.. list-table::
   :header-rows: 1
   :widths: 8 34 14 14 30

   * - Fault
     - Change
     - Build
     - Engine
     - Result
   * - M07
     - ``tk_psum``, ``right_q`` reset to 1 instead of 0
     - small
     - abc pdr
     - equivalent, unbounded
   * - M14
     - ``tk_fset_marks``, ``done_q`` reset to 1 instead of 0
     - full
     - smtbmc bitwuzla
     - equivalent at the ports of ``tk_fset_walk``, by 2-induction
   * - M15
     - ``tk_fset_marks``, ``done_q`` cleared by ``flush && stop || start`` instead of ``flush || stop || start``
     - full
     - smtbmc bitwuzla
     - not decided on the final RTL (the induction step did not close), so the row is waived
   * - M16
     - ``tk_fset_walk``, ``rate_puncture_q`` reset to 1 instead of 0
     - full
     - smtbmc bitwuzla
     - equivalent, by 2-induction
   * - M22
     - ``tk_llrbuf``, lane saturation at ``<= LaneMin`` instead of ``< LaneMin``
     - full
     - eqy, sat
     - equivalent, combinational
   * - M34
     - ``tk_crc_set``, last-row clamp at ``>= ROWS - 1`` instead of ``> ROWS - 1``
     - full
     - eqy, sat
     - equivalent, combinational, with the inverse-mark update cut in both copies

Row M02 left the table with its line when the walker was rebuilt for fast nodes, and row M03 when the channel-buffer writes of ``tk_llrpe`` were rebuilt for clock gating. Each proof was run alone with ``make mutant-proofs MUTANT_PROOFS=<file>`` on a shared machine under a load of about 28 on eight cores. On the release 1.0 RTL M07 took 156 s, M22 164 s and M34 1,468 s. On the RTL with clock gating, run the same way under a load of about 10, M07 took 53 s and M34 164 s. After the retiming of the frozen-set generator, whose new registers the wrapper lists, M14 and M16 passed within a limit of 1,500 s each, M16 in about 23 minutes. M15 passed its base case, but its induction step had not closed after 54 minutes before the retiming nor after 25 minutes after it. M15 is therefore waived with its reason in ``dv/mutants/waivers.txt``, and its proof file is kept so that ``make mutant-proofs`` keeps trying it. The reasons below do not depend on the classifier, which starts only after the reliability walk.

M33, which changes the winner among paths that pass every CRC check, is caught by the core testbench's winner cases.

The reasons are short. ``right_q`` in M07 is read only together with the write target, which is reset to none, and it is loaded again at the first edge after reset. The marks-done flag of M14 and M15 is read only while the engine runs, and every run starts the marks in its first setup step, which clears the flag in both copies. A flush or a stop between that step and the run returns the engine to idle. ``rate_puncture_q`` in M16 is written in the first setup step and read in the third. In M22 an input of exactly -31 gives -31 in both branches. In M34 a bank row of exactly ``ROWS - 1`` reads row ``ROWS - 1`` in both branches, so the read addresses never differ.

The fault in M14 and M15 lies in ``tk_fset_marks``, but the proof compares the ports of ``tk_fset_walk``, its only parent, because the flag is visible at the ports of the marks unit itself. The wrapper ``formal/mutants/tk_fset_walk_miter.sv`` strengthens the induction with the equality of every other register of the two copies, and allows the two changed registers to differ only while the engine is idle or in its first setup step. The proofs of ``tk_fset_walk`` run on the full build, because its image holds frozen-map words only with ``CODE_MAX`` of 64 or more. A build with ``CODE_MAX`` = 64 was tried for M16. Its class words past the second are read out of range and return undefined values, so the wrapper must then limit the word index to the words that exist. With that limit the base case passed in about 4 minutes, but the induction step had not closed when it was stopped after 6 minutes with bitwuzla and 2 minutes with yices, and ``abc pdr`` does not accept the undefined values. No make target runs that build, and its proof file is not in the tree. M07 is proved on the small build, like the other proofs of the core.

M34 reads ``tk_crc_set`` with its column memories as black boxes, so their addresses and write data are compared as outputs. The update of ``inverse_q`` (the message-to-information index map) is removed from both copies and ``inverse_q`` is made an input of both, because the front end spends minutes on its 1,312-way update. The fault does not reach that update, and its text is the same in both copies. The update has one process per set slot, and the proof file checks that exactly two processes start on the update's line, so it fails if the line moves.

No proof takes an assumption beyond reset in the first cycle.
