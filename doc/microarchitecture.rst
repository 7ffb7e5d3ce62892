Turku-SCL microarchitecture
===========================

Turku-SCL is built from two decoder cores and the shared units that feed, schedule and collect them. The ports of the block are given in the Turku-SCL interface specification, and every rule there binds the units. Types named here are in ``tk_pkg``.

Conventions
-----------

Signals between units are named ``source_destination_meaning`` with a stage suffix (``_s0`` for the cycle in which a value is produced, ``_s1`` one register later). Every unit takes ``clk``, the synchronized active-low ``rst_n`` and a synchronous ``flush`` pulse from the soft reset, which returns its control state to the reset state. Pulses are one cycle wide.

Block structure
---------------

``tk_top`` contains ``tk_subsys`` and the two decoder cores (``g_core[0].u_core`` and ``g_core[1].u_core``) and only the nets between them, so that layout can place each core and the subsystem as blocks of their own. ``tk_subsys`` contains the shared units below, the reset synchronizer and every port of the block. Its ports toward the cores are those of ``tk_core`` with one bit or bus per core, where ``k`` is the core:

.. list-table::
   :header-rows: 1
   :widths: 42 8 50

   * - Signal
     - Dir
     - Use
   * - ``rst_sync_n``, ``regs_all_flush``
     - out
     - Synchronized reset and soft-reset flush of both cores.
   * - ``sched_core_start_valid[k]``, ``core_sched_start_ready[k]``, ``sched_core_job[k]``, ``core_sched_busy[k]``
     - out, in, out, in
     - Start handshake, job and busy flag of core ``k``.
   * - ``rrec_core_wr_valid[k]``, ``rrec_core_wr_row``, ``rrec_core_wr_data``
     - out
     - Channel-buffer writes. Row and data are shared by both cores.
   * - ``fset_core_wr_valid[k]``, ``fset_core_wr_addr``, ``fset_core_wr_data``
     - out
     - Set-image writes. Address and data are shared by both cores.
   * - ``core_out_done_valid[k]``, ``core_out_result[k]``
     - in
     - Done pulse and outcome of core ``k``.
   * - ``sched_core_pending[k]``, ``regs_core_gate_test``
     - out
     - Attempt-pending flag of core ``k`` and the test enable of every clock gate, both flop outputs.

Every signal of this table is named as in the tables of the core and of the shared units, and none passes through logic in ``tk_top``.

Decoder core
------------

``tk_core`` is a structural wrapper of ``tk_walk``, ``tk_llrpe``, ``tk_psum``, ``tk_sort`` and ``tk_crc``. All paths of a core work on the same tree node in the same cycles, so the walk depends only on the set.

External ports of tk_core
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 8 54

   * - Signal
     - Dir
     - Use
   * - ``sched_core_start_valid``, ``core_sched_start_ready``
     - in, out
     - Start handshake. Ready is high whenever no attempt runs, from the cycle after done.
   * - ``sched_core_job`` (``tk_core_job_t``)
     - in
     - Attempt settings, sampled at the start handshake (see `Job and result`_).
   * - ``rrec_core_wr_valid``, ``rrec_core_wr_row[4:0]``, ``rrec_core_wr_data[15:0][7:0]``
     - in
     - Channel-buffer write, 16 LLRs of codeword positions ``16 row`` to ``16 row + 15``, into the fill buffer.
   * - ``fset_core_wr_valid``, ``fset_core_wr_addr[5:0]``, ``fset_core_wr_data[63:0]``
     - in
     - Set-image write into the fill set slot (see `Set image`_).
   * - ``core_out_done_valid``, ``core_out_result`` (``tk_core_result_t``)
     - out
     - One-cycle done pulse, ``C`` cycles after the start handshake, with the outcome (see `Job and result`_).
   * - ``core_sched_busy``
     - out
     - High from the start handshake to done.
   * - ``sched_core_pending``
     - in
     - Attempt pending, from the cycle after the attempt's first load is issued up to and including its start handshake (see `Clock gating`_).
   * - ``regs_core_gate_test``
     - in
     - Forces every clock gate of the core open (``CTRL.GATES_OPEN``).

Each core passes ``rst_n`` through one retiming flip-flop (``u_rst_retime``, a one-stage ``tk_rst_sync``) and clears every flop of its units that has a reset from that register, so that its reset tree starts at a flip-flop with a whole cycle to reach the clear pins. A core therefore leaves reset one cycle after the subsystem, which sends it no start and no write in that cycle.

Each core has two channel buffers and two set slots. The fill select starts at 0 and toggles at every start handshake. Fill writes go to the buffer and slot that the fill select names, and a started attempt uses the other pair. The scheduler starts no fill for a core's next attempt before its current attempt has started.

Job and result
~~~~~~~~~~~~~~

``tk_core_job_t`` is 163 bits wide:

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Contents
   * - 162:161
     - ``carrier``
     - Carrier, returned in the result.
   * - 160:155
     - ``attempt``
     - Attempt index, returned in the result.
   * - 154:153
     - ``mode``
     - ``tk_mode_e``: 0 blind, 1 known candidate, 2 broadcast.
   * - 152:151
     - ``list_log``
     - ``L = 2^list_log``, at most ``LIST_MAX``.
   * - 150
     - ``early_term``
     - Early termination on.
   * - 149:142
     - ``rnti_mask``
     - RNTI mask of the attempt, bit ``r`` for ``rnti[r]``.
   * - 141:14
     - ``rnti``
     - The carrier's eight RNTIs, ``rnti[r]`` in bits ``16r + 29`` to ``16r + 14``.
   * - 13:0
     - ``predicted``
     - ``C`` at the job's ``L``.

The core does not use ``mode`` and takes broadcast mode from the set header instead. ``tk_crc`` loads ``early_term``, ``rnti_mask`` and ``rnti`` in every cycle in which no attempt runs and the core clock is open, the start cycle included, and holds them from the start handshake to done. The start strobe thus enables only the registers of ``carrier``, ``attempt`` and the attempt's own state, because it arrives late from the subsystem and an enable from it would sit behind the hold buffers of the job word. Inside the core ``predicted`` is read only by the core checker, which asserts that done comes exactly that many cycles after the start handshake.

``tk_core_result_t`` is 206 bits wide and is valid in the done cycle:

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Contents
   * - 205:204
     - ``carrier``
     - ``carrier`` of the job.
   * - 203:198
     - ``attempt``
     - ``attempt`` of the job.
   * - 197
     - ``found``
     - A path is live at the end.
   * - 196:194
     - ``rnti_index``
     - Lowest set bit of the winner's RNTI mask, 0 in broadcast mode.
   * - 193:178
     - ``metric``
     - Reliability metric of the winner, saturated at 65535.
   * - 177:164
     - ``measured``
     - Cycles from the start handshake to done, saturated at 16383.
   * - 163:0
     - ``bits``
     - Bit ``m`` is ``c_m`` of the winner for ``m < K`` and 0 above.

``rnti_index``, ``metric`` and ``bits`` are 0 when ``found`` is 0.

Set image
~~~~~~~~~

A set is 62 words of 64 bits (``SET_WORDS``), which the generator loads in word order. The core takes the header first and the other words in any order, the last of them as late as the cycle of the start handshake, each into the slot selected in its send cycle. Bit ``b`` of a map word ``w`` of a section is map bit ``64 w + b``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Words
     - Contents
   * - 0
     - Set header (``tk_set_header_t``).
   * - 1 to 8
     - Frozen map: bit ``i`` set when ``u_i`` is frozen (bits at and above ``N`` are 1).
   * - 9 to 29
     - Marks: bits ``[8i+7:8i]`` of word ``9 + w`` hold ``Pi(8w + i)``, the message index of information bit ``8w + i`` in decoding order (0 above ``K - 1``).
   * - 30 to 37
     - CRC map: bit ``i`` set when ``u_i`` is an information bit that carries a CRC bit.
   * - 38 to 45
     - Rate-0 map: bit ``o(s) + j`` set when node ``j`` of stage ``s`` is Rate-0, for ``1 <= s < n`` and ``j < N / 2^s``, with ``o(s) = CODE_MAX - 2 CODE_MAX / 2^s`` (``512 - 2^(10-s)`` in the default build, stage 1 at 0, stage 2 at 256, up to stage 8 at 508).
   * - 46 to 61
     - Fast classes (``tk_fast_e``, two bits): field ``o(s) + j`` for node ``j`` of stage ``s``, ``1 <= s <= 5`` and ``s < n``, in bits ``[2f+1:2f]`` of word ``46 + F / 32`` with ``f = F mod 32``. A Rate-0 or split node has ``FAST_NONE``. A REP or Rate-1 node whose information bits are CRC bits has its ordinary class, and the walk finds the CRC case in the CRC map. A build with a smaller ``CODE_MAX`` holds the first ``CODE_MAX`` bits of each map (``2 CODE_MAX`` bits of the classes) in the first words of its section.

The set header is laid out as follows:

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Contents
   * - 63:48
     - ``reserved``
     - Always 0.
   * - 47:34
     - ``predicted``
     - ``C`` at ``L = 8``.
   * - 33
     - ``bcast``
     - Broadcast set.
   * - 32:31
     - ``rm_mode``
     - ``tk_rm_e``: 0 repetition, 1 puncturing, 2 shortening.
   * - 30:27
     - ``code_log``
     - ``n``.
   * - 26:19
     - ``k``
     - ``K``.
   * - 18:11
     - ``a_prime``
     - ``A'``.
   * - 10:0
     - ``e``
     - ``E``.

The core uses ``code_log``, ``k``, ``a_prime`` and ``bcast`` and ignores the other fields.

The fast classes are coded as ``tk_fast_e``:

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Code
     - Name
     - Node
   * - 0
     - ``FAST_NONE``
     - Split node, or Rate-0.
   * - 1
     - ``FAST_RATE1``
     - Rate-1.
   * - 2
     - ``FAST_REP``
     - Repetition.
   * - 3
     - ``FAST_SPC``
     - Single parity check.

The frozen-set generator also returns one decode length per list size (``fset_sched_pred_cycles[list_log]``).

Operation stream
~~~~~~~~~~~~~~~~

``tk_walk`` drives one registered ``tk_op_t`` per cycle (``walk_core_op_s1``) to ``tk_sort`` and ``tk_crc``. It also drives the next operation (``walk_core_op_s0``) to ``tk_llrpe``, ``tk_psum`` and ``tk_sort`` and the stage of the next operation without the start as a one-hot word (``walk_core_step_hot_s0[n_max:0]``), so that ``tk_llrpe``, ``tk_psum`` and ``tk_sort`` can register their stage decodes and per-path copy selects a cycle early. The next operation is the walk's root ``F`` in the cycle of a start handshake and the stepped operation in every other cycle. Both are driven in every cycle as well, the stepped operation as ``walk_core_step_op_s0`` and the operation that a start would issue as ``walk_core_start_op_s0``, and ``tk_llrpe`` forms its channel forwarding flags from each of them (see `Clock gating`_). The start operation is always valid, and an invalid stepped operation has stage 0 and the one-hot stage of stage 0, which match no channel part, because ``tk_llrpe`` decodes its channel selects and flags from the stepped operation whether or not it is valid. ``tk_walk_check`` asserts these rules at the walk's ports. The one-hot stage is formed from a registered one-hot copy of the current stage, which the walk shifts down after the last chunk of an ``F`` or ``G``, up when it leaves a node, and resets to stage 0 at the end of the walk. It does not wait for the node classification, so the copy selects stay off that lookup. ``tk_sort`` gives the parent map in one-hot form as well (``sort_core_parent_hot``) for the same purpose. An operation of ``c`` cycles has ``valid`` on each of them, ``chunk`` counting 0 to ``c - 1``, ``first`` on chunk 0 and ``last`` on the last chunk. ``stage`` is the node's stage ``s``, ``right`` tells whether the node is its parent's right child (for a leaf, whether the leaf index is odd), ``leaf`` is the index of the node's first leaf, ``info`` the decoding-order index of its first information bit, and ``crc`` marks a CRC leaf and a REP or Rate-1 node whose information bits are CRC bits. ``phase`` and ``step`` name what each chunk does, so that no unit divides the chunk count. The walk starts the cycle after the start handshake and ends with its last operation. ``walk_core_end`` pulses on the cycle after it. ``tk_walk`` takes the list size of the job (``core_walk_list_log``) for the step counts.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Phases by chunk
   * - ``F``, ``G``, ``COMBINE``, ``LEAF_FROZEN``
     - ``PH_PLAIN`` in every chunk.
   * - ``LEAF_INFO``
     - ``PH_CAND``, ``PH_CMP``, ``PH_RANK``, ``PH_SEL``, step 0.
   * - ``RATE0``
     - ``PH_READ`` in chunks 0 to ``R - 1`` (chunk ``c`` reads LLRs ``32c`` to ``32c + 31`` of the node), then ``PH_COMMIT``.
   * - ``REP``
     - ``PH_READ``, ``PH_CAND``, ``PH_CMP``, ``PH_RANK``, ``PH_SEL``, step 0.
   * - ``RATE1``, ``SPC``
     - ``PH_READ``, ``PH_WAIT``, then for each step ``t`` = 0 to ``T - 1`` ``PH_CAND``, ``PH_CMP``, ``PH_RANK`` and ``PH_SEL`` with ``step = t``, then ``PH_COMMIT``.

The walk's order and costs are those of the cycle-cost table. ``F(s)`` and ``G(s)`` chunk ``c`` compute outputs ``32c`` to ``32c + 31`` of stage ``s - 1``.

Memories and pointers
~~~~~~~~~~~~~~~~~~~~~

The channel buffer is stage ``n``. Stages 0 to ``n - 1`` of the LLR memory have ``LIST_MAX`` copies. Path slot ``l`` always writes copy ``l`` and reads stage ``s`` through its pointer ``P[l][s]``. ``F(s)`` and ``G(s)`` set ``P[l][s-1] = l`` for every slot as they write. The partial sums ``B[s]`` (``2^s`` bits for ``s = 1`` to ``n``) hold the children's ``beta`` of the current node at stage ``s``, the left child's in the lower half. They use pointers ``Q[l][s]`` in the same way. A leaf writes its decided bit into ``B[1]`` at the half given by ``right``, and a fast node at stage ``s`` writes its whole ``beta`` (``2^s`` bits) into ``B[s+1]`` at the half given by ``right`` in one write: ``REP`` at its ``PH_SEL`` chunk (``bit_value`` repeated), ``RATE0`` at its ``PH_COMMIT`` chunk (zeros), and ``RATE1`` and ``SPC`` at their ``PH_COMMIT`` chunk (``sort_core_node_x``). Like ``COMBINE(s-1)``, such a write takes the other half from copy ``Q[l][s+1]`` and sets ``Q[l][s+1] = l``. ``COMBINE(s)`` writes ``[B[s].low XOR B[s].high, B[s].high]`` into half ``right`` of ``B[s+1]`` copy ``l``. ``G(s)`` reads the lower half of ``B[s]``. No operation of a fast node writes the LLR memory, so its node LLRs at stage ``s`` stay unchanged while it runs.

Leaf timing
~~~~~~~~~~~

``LEAF_FROZEN`` reads the stage-0 LLR of every live path in its one cycle and updates the metrics at its end. ``LEAF_INFO`` and every other selection run through the four stages of ``tk_sort``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Phase
     - Work of ``tk_sort`` and the registers written at the end of the cycle
   * - ``PH_CAND``
     - Forms the 16 candidate sums from the metrics and the costs, saturates them at 4095 and registers them (``cand_metric_q``) with their valid bits and the node decisions.
   * - ``PH_CMP``
     - Compares every pair of registered metrics, the lower index ahead on a tie, counts the candidates ahead of each and registers the survivors (``survive_q``), the first ``L`` or all.
   * - ``PH_RANK``
     - Pairs the survivors by parent slot and registers the kept, free and second-survivor slots, their orders and the new live set.
   * - ``PH_SEL``
     - Matches free slots with second survivors of the same order into the slot assignment and writes the new metrics.

Because the sums are saturated before they are registered, two candidates whose sums both reach 4095 compare equal and the lower index goes first. ``tk_sort`` drives ``sort_core_select`` (``tk_select_t``) in ``PH_SEL`` from the ``PH_RANK`` registers through a shallow match. Every unit applies it at the end of that cycle: slot ``l`` takes the state of slot ``parent[l]`` with ``bit_value[l]`` as its decision, and ``live`` becomes the new live set. The next operation sees the new state without bypass. At a CRC leaf (``crc`` set) the select is the identity (``parent[l] = l``, ``live`` unchanged, metrics unchanged), ``bit_value[l]`` is the hard decision of slot ``l`` and ``erase[l]`` is set when its LLR is 0. ``erase`` is 0 everywhere else.

``tk_crc`` moves each path's syndrome, mask and decided bits at the select edge, folds the new bits and drives ``crc_sort_fail`` in the next cycle, from registers. ``tk_sort`` writes the new path metrics at the end of ``PH_SEL``. It sets the live set at the start handshake but clears the metrics and the normalization count one cycle later, to keep the handshake off the metric enables. The walk's first operation is an ``F`` at the root, which reads and writes no metric. After a step of a fast node, which cannot fail a path, it normalizes in the same write. After a leaf, a ``REP``, a ``RATE0`` or the commit of a node it clears the failed live bits and normalizes the metrics of the paths that remain live in the next cycle, when the fail arrives. Because every leaf and fast node is followed by at least one other operation before the next candidates are formed, a pruned path never reaches them. ``sort_core_select.valid`` is high in exactly the ``PH_SEL`` cycles while the core is not halted, and the other units apply the select on that condition.

Fast-node operations
~~~~~~~~~~~~~~~~~~~~

The node operands are per-path state. A fast node's LLRs at stage ``s`` are always in the slot's own copy, because the ``F`` or ``G`` just before wrote them, so ``tk_llrpe`` forms the operands from a register copy of those ``F`` and ``G`` outputs (``P0`` and ``P1`` are summed in the cycle after each chunk) instead of reading through the pointers, and its checker asserts that both reads agree. On every applied select it moves slot ``parent[l]``'s operands into slot ``l`` like every other path state. They are driven from registers:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Contents and timing
   * - ``llrpe_core_node_hard[l][31:0]``
     - ``h`` of slot ``l`` (bits at and above ``2^s`` are 0), from the chunk after ``PH_READ`` to the end of ``REP``, ``RATE1`` and ``SPC``.
   * - ``llrpe_sort_node_pen0[l]``, ``llrpe_sort_node_pen1[l]`` (``PM_W`` bits)
     - ``P0`` and ``P1`` of slot ``l``, from the chunk after ``PH_READ`` to the end of ``REP``. For ``RATE0``, ``P0`` summed over every ``PH_READ`` chunk and saturated at 4095, in its ``PH_COMMIT`` chunk.
   * - ``llrpe_sort_rel_mag[l]`` (7 bits), ``llrpe_sort_rel_pos[l]`` (5 bits)
     - ``|alpha_(r_t)|`` and ``r_t`` of slot ``l`` in the ``PH_CAND`` chunk of step ``t`` of ``RATE1`` and ``SPC``.
   * - ``llrpe_sort_rel0_mag[l]``, ``llrpe_sort_rel0_pos[l]``
     - ``|alpha_(r_0)|`` and ``r_0`` of slot ``l``, from the ``PH_CAND`` chunk of step 0 to the end of ``RATE1`` and ``SPC``.

``tk_sort`` forms the candidates of ``REP`` and of every step of ``RATE1`` and ``SPC`` in ``PH_CAND`` and selects through the same stages as a leaf. The flip state of a step (whether bit ``r_0`` of a path's ``x`` still equals ``h_(r_0)``) enters only the ``PH_CAND`` sum, where the SPC cost difference is formed before it is added. It keeps each slot's ``x`` as path state and drives ``sort_core_node_x[l][31:0]`` (``x`` of slot ``l``) in the ``PH_COMMIT`` chunk of ``RATE1`` and ``SPC``. Steps that split nothing (``SPC`` step 0, ``REP`` on a CRC bit) drive an identity select. In a ``RATE1`` or ``SPC`` step ``bit_value[l]`` tells whether slot ``l`` took the flip, and ``tk_crc`` and ``tk_psum`` only move path state on it. ``RATE0`` adds ``P0`` in its ``PH_COMMIT`` chunk.

``tk_crc`` folds the information bits of a node after its last selection: at the ``PH_SEL`` chunk of ``REP`` from ``bit_value``, and at the ``PH_COMMIT`` chunk of ``RATE1`` and ``SPC`` from ``u = x G`` of ``sort_core_node_x``, taking information bits ``info`` onward (``u_0`` to ``u_(S-1)`` for ``RATE1``, ``u_1`` to ``u_(S-1)`` for ``SPC``). It checks every CRC bit of a ``REP`` or ``RATE1`` node with ``crc`` set, with no erasure, and its fails reach ``tk_sort`` with the timing of a leaf's.

Winner and done
~~~~~~~~~~~~~~~

One cycle after ``walk_core_end``, when the last prune has been applied, ``tk_crc`` picks the winner from the live set and metrics of ``tk_sort``. It keeps the decided bits in decoding order and converts the winner's bits to message order in the next cycle, and pulses done ``C`` cycles after the start handshake. ``crc_core_halt`` is high while early termination is on and no path is live. It stops every datapath write in ``tk_llrpe``, ``tk_psum``, ``tk_sort`` and ``tk_crc``, including the node operands, and holds the selection idle.

Two reads in ``tk_crc`` have indices wider than their arrays. Result bit ``m`` reads the winner's decided bits at ``set_crc_inverse[m]``, which holds an information index only for ``m < K``. The entries from ``K`` to 163 keep values of an earlier set, or none after reset, and the ``m < K`` term forces their bits to 0. The column banks of ``tk_crc_set`` have 12 rows, six per slot, and each read row is clamped to the last row of its slot, so no address passes the end. The clamp changes only rows that the node does not use, because a node never reaches past information bit ``K - 1``. The core checker asserts both conditions where the values are used.

Clock gating
~~~~~~~~~~~~

Each core stops the clock of state that holds no work. Every gate is a ``tk_clock_gate`` (``clk``, ``enable``, ``test_enable``, ``clk_gated``), which is the ASAP7 integrated clock-gating cell, a latch that is transparent while the clock is low followed by an AND. Nothing else sits on a clock net. A gate never replaces an enable. Every flop behind a gate keeps an explicit enable, and the gate in front of a group opens when any enable of the group is high, so a gate only removes edges in which every flop of its group holds. The test enable of every gate is ``regs_core_gate_test`` (``CTRL.GATES_OPEN``), so a run with the bit set is the same design with every gate open.

The gates form three levels, each gated clock feeding the level below:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Level
     - State
     - Enable
   * - Core (``clk_core``)
     - Walk, PE pipeline, selection and CRC pipelines, job registers, result registers.
     - ``core_gate_en``: attempt pending, busy, done, or flush.
   * - Path ``l`` (``clk_path[l]``)
     - LLR copy ``l``, partial-sum copy ``l``, path ``l``'s metric, CRC state and decided bits, PE lanes of path ``l``.
     - ``core_path_gate_en[l]``: ``core_gate_en`` and either flush, an attempt pending while none runs, or ``l < L`` for the running job while some path is live.
   * - Write group
     - Each stage, or chunk of a stage written alone, of an LLR or partial-sum copy; each row group of a channel buffer; each set-image word group. A group holds at least ``GATE_GROUP_MIN`` (32) flops, and smaller state stays on its parent clock.
     - Any flop enable of the group.

Channel-buffer and set-image groups are written by the subsystem while the core may be idle, so their gates take the free-running ``clk``. The CRC column banks of ``tk_crc_set`` are set-image groups whose read registers share their clock, so their gates also open for the decoder's column reads. A write from the subsystem that is registered in the core before it reaches its group carries the buffer or slot select of its send cycle, so it lands in the buffer or slot that was selected when it was sent, also when the start handshake toggles the select in that cycle. The CRC unit holds every set-image word in such a register (``mark_q``) with the slot of its send cycle. In the next cycle it forms each mark's table index, syndrome column and below-``K`` flag from that register and the header of that slot, and writes the slot's column banks and inverse table. The start handshake, the busy flag and the gate control stay on ``clk``, except the register of the paths in use (``core_path_used``), which the start loads on ``clk_core``.

``tk_llrpe`` holds the channel write in such a register (``chan_wr_data_q``), with the row decoded against the fill buffer of its send cycle into a one-hot row select (``chan_row_wr``) that drives the enables of the row gates. A row sent in the cycle of a start handshake is still in that register when the attempt's first ``F`` reads it. A PE lane whose operand row is being written therefore takes the write data in place of the stored row. The test is made a cycle ahead. The lane flags (``forward_a_q`` and ``forward_b_q``, one per lane, on ``clk_core``) are loaded from the row decode at the input of the write register (``chan_row_d``) and from the chunk and part selects that the decode registers will hold after the same edge. The flags are formed twice, once from the stepped operation and once from the operation that a start would issue, and the start strobe only chooses between the two results, because it arrives late from the subsystem. The row select then drives only the row gates and the row enables, and no select reaches the operands through the forwarding test. An operation reads the channel only after a core edge that loaded its decode, and a flag is set only by a write of this core in the cycle of that load, so the flags always match the selects and the write register. The write strobe is ANDed last into each flag, after the row compare and the OR over the selects. The write register itself has no enable and takes the write data bus in every cycle, because an enable from the late strobe would sit behind the hold buffers of the data. It also takes the other core's writes, which are never read, because the row registers load it only in the cycle after a write of this core and no flag is set in any other cycle.

Path state of slots at or above the job's ``L`` is never enabled. The PE, memory, metric and CRC enables of slot ``l`` are qualified with ``core_path_used[l]`` (``l < L`` of the running job, set at the start handshake), the pointers of every slot are set to the slot itself at the start, and a slot at or above ``L`` is never live or a parent.

The subsystem raises ``sched_core_pending[k]`` one cycle after dispatch issues the first load (rate recovery or set load) of an attempt of core ``k``, and holds it up to and including the cycle of that attempt's start handshake. It is a flop output. The flag is high at least ``GATE_WAKE_LEAD`` (19) cycles before the start, which the dispatch checker asserts. The gates themselves need it only in the start cycle, in which it opens the core and path gates, so the start moves by no cycle. A flush clears it. While an attempt runs, a pending next attempt opens no path gate of a slot that the running job does not use, so the path gates follow the running job until its done.

Every gate instance is named ``u_gate_*``. The gates of the groups written from the subsystem are ``u_gate_chan_*`` and ``u_gate_set_*``. An idle core with no attempt pending opens no gate but those while they are written.

Signals of the core units for gating:

.. list-table::
   :header-rows: 1
   :widths: 38 10 52

   * - Signal
     - Units
     - Use
   * - ``clk_core``
     - all
     - Core-level gated clock.
   * - ``clk_path[LIST_MAX-1:0]``
     - llrpe, psum, sort, crc
     - Path-level gated clocks.
   * - ``core_gate_en``, ``core_path_gate_en[LIST_MAX-1:0]``
     - all
     - Enables of the core and path gates, for the unit's checkers.
   * - ``core_path_used[LIST_MAX-1:0]``
     - llrpe, psum, sort, crc
     - ``l < L`` of the running job, registered at the start handshake.
   * - ``core_gate_test``
     - all
     - Test enable of the unit's own write-group gates.

Shared units
------------

These units are instantiated in ``tk_subsys``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Job
   * - ``tk_regs``
     - AXI4-Lite slave, registers, counters, interrupt, shadow and active settings of every carrier, soft-reset sequencing.
   * - ``tk_llrbuf``
     - LLR sink, lane saturation, windows, bank ownership, input errors, overruns, trigger, read port for ``tk_rrec``, list-done handling.
   * - ``tk_sched``
     - Cycle counter, slot start and region latches, and the list-done merge (in ``tk_sched_base``, which the formal proof instantiates too), trigger checks and admission lead, expansion into the attempt memory and list contexts, prediction requests, planning and admission, dispatch, rejection entries, window table, hand-overs, release timing, list-done.
   * - ``tk_fset``
     - Code length and rate-matching mode, reliability walk, marks, cycle prediction, four-set cache with pinning, set loads into the cores.
   * - ``tk_rrec``
     - Rate recovery of one attempt at a time into a core's fill buffer.
   * - ``tk_out``
     - Result store (with the records of lists rejected after their check), screening, duplicate suppression, record formatting, rejection entries, results stream, output events.

Scheduler
---------

``tk_sched`` is a structural wrapper of seven parts:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Job
   * - ``tk_sched_base``
     - Cycle counter, slot start, region latches, list-done merge.
   * - ``tk_sched_list``
     - Trigger checks, list slots, admission lead, list sequence.
   * - ``tk_sched_expand``
     - Table walk, validity rules, prediction requests, attempt memory writes, unpinning.
   * - ``tk_sched_plan``
     - Planning and the stored resource times.
   * - ``tk_sched_dispatch``
     - Rate recovery, set loads and core starts of admitted attempts.
   * - ``tk_sched_reject``
     - Rejection entries and their earliest release cycles, notices to ``tk_out``.
   * - ``tk_sched_release``
     - Window table, its compares for the check and the hand-over, release commands.

Trigger check
~~~~~~~~~~~~~

A trigger arrives two cycles after its ``llr_tlast`` beat and passes six register stages, so it is checked exactly ``TRIGGER_CHECK`` cycles after the beat. The stages form ``D`` (in two 16-bit halves), ``D - ADMIT_LEAD``, the late flag, the window end ``D + 5n``, the end of its first record ``D + 5`` and the earliest release cycle of a rejection record, ``max(D, t + REJECT_LATENCY)`` with ``t`` the check cycle, one 32-bit sum or compare per path and stage. The attempt count ``n`` is read from ``regs_sched_attempt_count`` in the first stage, and the last stage registers the ``EMPTY`` and ``TOO_MANY`` flags from it. In the check cycle the rules read these registers, the carrier's in-flight state of that cycle and the window flag.

The window flag is formed a cycle ahead. In the cycle before the check, ``tk_sched_release`` compares ``[D, D + 5n)`` with every list window of the table, both whole and cut to its first record, and with the window of the trigger being checked in that cycle. In the check cycle it takes the cut result for a window that was cut in the cycle before, and the result against the other trigger only when that trigger passed. The flag therefore sees exactly the table of the check cycle, with a window taken or given back in the cycle before, and the check cycle holds only a few gates after registers.

``tk_regs`` keeps that attempt count for every carrier. A shadow count follows each applied candidate write, adding the enabled sizes of the new entry (when ``VALID``) and subtracting those of the old one, and the swap copies it with the table. Outside blind mode the count is 1 when candidate 0 is valid with an enabled size. The count read a cycle before the check is that of the table that the check and the walk see, because the swap is held from the region's first beat.

A list that passes takes its carrier's list slot and its carrier's entry of the window table in the check cycle. A carrier has at most one of each, because a second trigger is rejected with ``IN_FLIGHT``, and the slots are served in check order through an age matrix. The carrier is in flight from the check until ``tk_out`` reports the last beat of the list's last record, whether the list is admitted or rejected by its plan or the lead.

Admission lead
~~~~~~~~~~~~~~

Each slot keeps ``D - ADMIT_LEAD - 1`` and compares it with the counter in every cycle into a flag, which is high from cycle ``D - ADMIT_LEAD`` on. A list whose flag is high and that is not decided in that cycle is rejected with ``UNDECIDED``, whether it waits in its slot or is in the sequence. The sequence then stops the walk and the planner, drops the prediction requests not yet presented (one that is presented is held until taken), takes the answers still due and unpins every pinned entry before it starts the next list.

A plan's outcome is decided in the cycle after the planner's done, which is the commit cycle of an admitted list. A commit or plan rejection in the lead cycle therefore comes from a done in the cycle before, which the flag lets through.

List sequence
~~~~~~~~~~~~~

The walk makes one attempt in two cycles and passes each walked candidate in one. The idle cycle after an attempt spaces the prediction requests two cycles apart, which is the rate at which ``tk_fset`` answers a cache hit, so a list whose sets are cached never stalls. After the walk the sequence waits four cycles, long enough for the hit of an attempt made two steps before the end to be written, before it starts the planner. A list of ``n`` attempts, ``v`` of them valid, with ``W`` candidates walked therefore commits ``12 + W + 2n + 4v`` cycles after its check when it meets no other work:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Cycles
   * - Check to the first walk step (slot, take, load)
     - 3
   * - First to last walk step
     - ``2n + W - 1``
   * - Last walk step to the planner start
     - 5
   * - Planner start to the commit cycle
     - ``4v + 5``

Window table
~~~~~~~~~~~~

``tk_sched_release`` holds one list window per carrier with its start, end, first-record end and record count. A window is written at its check and held until the counter reaches its end. A list rejected by its plan or by the lead cuts its window to the first record in the cycle of its rejection (``list_release_cut``), and the window's only command then releases the list's rejection record from its store entry.

Rejection records need no entries in the table. Their windows lie within ``OUT_PREP + 5`` cycles of their hand-over, and a list window starts at least ``ADMIT_LEAD`` cycles after its check, so the two kinds meet only at a hand-over. A hand-over in cycle ``c`` wants ``[c + OUT_PREP, c + OUT_PREP + 5)``, which is compared with the list windows in the cycle before, using a registered ``c + OUT_PREP``. A window taken, cut or ended in that cycle cannot reach the hand-over's window, so the registered result is exact. A hand-over blocks the next four cycles through a down-counter, which stands for the rejection windows themselves.

``tk_sched_reject`` keeps each carrier's entry flag and its earliest release cycle, and registers a due flag a cycle ahead (``c + OUT_PREP`` at or after the earliest cycle). In each cycle the lowest carrier with a due flag is handed over when the window is free, the port carries no list command and ``tk_out`` is ready. The hand-over drives the release port directly with release cycle ``c + OUT_PREP``. It also waits while a list window that starts before the end of its window still has a record that ``tk_out`` has not taken. That happens only after a stall of the sink, because without one such a window overlaps the hand-over's window, and it keeps the commands in release order.

Release commands
~~~~~~~~~~~~~~~~

A window is marked near once its start is within ``ADMIT_LEAD - RESULT_LATENCY`` (128) cycles. Every list is decided at least ``ADMIT_LEAD`` cycles before its start, so the count and kind of a near window are final and none of its commands has been prepared when it is cut. Starts differ, so the marks rise in start order, at most one per cycle, and an age matrix set when a mark rises gives the order of the near windows without a compare. Commands of the oldest near window are prepared one per cycle into a queue of four, reading the attempt's fields from the attempt memory, and each is presented at its release cycle less ``OUT_PREP``. A new window starts past every near window, so a prepared command is never overtaken.

The bound ``REJECT_LATENCY <= ADMIT_LEAD <= span`` holds with these figures for the record of a list rejected by its plan or by the lead. It is decided at least ``ADMIT_LEAD`` cycles before its release cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Term
     - Cycles
   * - Wait in ``tk_sched_reject`` behind the notes of three other carriers and the carrier's own check notice
     - 4 x 1 + 1 = 5
   * - Wait in ``tk_out`` for each of those notes to be written, behind release reads and core results
     - 4 x 8 = 32
   * - Sum, the latest a list rejection is in its store entry after its decision
     - 37
   * - ``REJECT_LATENCY``
     - 64
   * - ``ADMIT_LEAD``
     - 144
   * - Shortest span from a commit to ``D``
     - 144

A check rejection's notice reaches ``tk_out`` in the cycle after the check and is in the carrier's entry a cycle later, long before its earliest release cycle ``t + REJECT_LATENCY`` less ``OUT_PREP``. A count decided up to the cycle before the hand-over reaches the entry before the record reads it, and one decided in the hand-over cycle opens a new entry.

Shared-unit signals
-------------------

The scheduler owns the cycle counter and drives ``sched_all_now`` (current cycle) to every unit that needs time. The table lists every signal between shared units. Valid-only signals are pulses, and ``_valid``/``_ready`` pairs are handshakes.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Signal (source to destination)
     - Use
   * - ``regs_all_cfg[c]`` (``tk_carrier_cfg_t``)
     - Active settings of each carrier, regs to all.
   * - ``sched_regs_cand_carrier``, ``sched_regs_cand_index``, ``regs_sched_cand`` (``tk_cand_t``)
     - Active candidate read, combinational, regs to sched.
   * - ``regs_sched_attempt_count[c][7:0]``
     - Attempt count of carrier ``c``'s active table, registered, changed only by a swap.
   * - ``sched_regs_expanding[c]``
     - Carrier ``c``'s trigger has arrived and the walk of its candidate table has not ended (predictions and planning that follow do not hold it), or the list has not been rejected, so its swap waits.
   * - ``sched_regs_slot_start``, ``sched_regs_slot_count``, ``sched_regs_slot_cycle``, ``sched_regs_slot_seen``
     - Slot start pulse, latched count and cycle, and whether a slot start was seen.
   * - ``regs_all_hold``
     - Soft reset busy. The LLR sink holds ``tready`` low and ``tk_out`` starts no new record.
   * - ``out_regs_idle``
     - No record is on the results stream.
   * - ``regs_all_flush``
     - One-cycle flush, issued while ``regs_all_hold`` is high and ``out_regs_idle`` is high.
   * - ``llrbuf_sched_trigger_valid``, ``llrbuf_sched_trigger_carrier``, ``llrbuf_sched_trigger_bank``
     - Trigger of a carrier's list on the bank that went to SEARCH, two cycles after its ``llr_tlast`` beat. The scheduler queues triggers, so at most one per cycle arrives.
   * - ``llrbuf_sched_trigger_window_base``, ``llrbuf_sched_trigger_window_count``
     - Effective window of the carrier at its trigger, copied into the list context.
   * - ``llrbuf_sched_region_valid``, ``llrbuf_sched_region_carrier``
     - One cycle after the first written beat of a region, in step with the scheduler's own slot-start pulse for a strobe in the same port cycle. The scheduler latches the slot start, slot count and slot-seen flag for the carrier (a slot start pulse in the same cycle counts).
   * - ``llrbuf_regs_region_open[c]``
     - From the cycle after a region's first beat up to the cycle in which its trigger is presented. With ``sched_regs_expanding[c]``, which is high from the trigger's arrival at the scheduler to the end of its table walk or its rejection, it holds carrier ``c``'s swap without a gap. A swap due at a slot start in the cycle of the region pulse is still taken, because the region belongs to the new slot.
   * - ``llrbuf_sched_complete[b]``
     - Complete flags of bank ``b``, one per CCE slot (``32 quarter + cce mod 32``), registered.
   * - ``sched_llrbuf_done_valid``, ``sched_llrbuf_done_carrier``, ``sched_llrbuf_done_bank``
     - List-done, frees the bank.
   * - ``llrbuf_regs_overrun[c]``, ``llrbuf_regs_input_error[c]``, ``llrbuf_regs_write_bank[c]``
     - Error events and write bank per carrier. The input-error count is two bits, because a cut CCE and a bad beat can fall in the same cycle. Counters show an event one cycle after it.
   * - ``rrec_llrbuf_rd_valid``, ``rrec_llrbuf_rd_bank``, ``rrec_llrbuf_rd_quarter[1:0]``, ``rrec_llrbuf_rd_addr[7:0]``, ``llrbuf_rrec_rd_data[15:0][7:0]``
     - Soft-bit read. Data comes one cycle after the request, already saturated to [-31, +31] and with lanes 12 to 15 of a CCE's seventh word as stored.
   * - ``sched_rrec_valid``, ``rrec_sched_ready``, ``sched_rrec_job`` (``tk_rrec_job_t``)
     - Rate-recovery request for one attempt.
   * - ``rrec_core_wr_valid[k]``, ``rrec_core_wr_row``, ``rrec_core_wr_data``
     - Channel-buffer writes into core ``k``.
   * - ``rrec_sched_done``
     - Last channel-buffer write of the request, ``RREC(AL, N)`` cycles after the request handshake.
   * - ``sched_fset_pred_valid``, ``fset_sched_pred_ready``, ``sched_fset_pred_key`` (``tk_set_key_t``)
     - Prediction request for one attempt.
   * - ``fset_sched_pred_valid``, ``fset_sched_pred_code_log``, ``fset_sched_pred_rm``, ``fset_sched_pred_cycles[list_log]``, ``fset_sched_pred_entry``, ``fset_sched_pred_pinned``
     - Prediction result, with one decode length per list size. ``pinned`` means the set is in cache entry ``entry`` and its pin count was incremented for this attempt.
   * - ``sched_fset_unpin_valid``, ``sched_fset_unpin_entry``
     - Drops one pin, for each pinned attempt of a rejected list.
   * - ``sched_fset_load_valid``, ``fset_sched_load_ready``, ``sched_fset_load_core``, ``sched_fset_load_key``, ``sched_fset_load_entry``, ``sched_fset_load_pinned``
     - Set load into a core's fill slot. A pinned load copies the entry and drops its pin, and any other load generates the set first.
   * - ``fset_core_wr_valid[k]``, ``fset_core_wr_addr``, ``fset_core_wr_data``
     - Set-image writes into core ``k``.
   * - ``fset_sched_load_done``
     - Last set-image word written, at most ``SET_LOAD`` (64) cycles after a pinned load's handshake and ``SET_GEN + SET_LOAD`` after any other. ``fset_sched_load_ready`` is high again in the done cycle.
   * - ``sched_core_start_valid[k]``, ``core_sched_start_ready[k]``, ``sched_core_job[k]``
     - Core start, one job bus per core so that both cores can start in the same cycle.
   * - ``core_out_done_valid[k]``, ``core_out_result[k]``
     - Core outcome, captured by ``tk_out`` into the result store at entry ``48 carrier + attempt``. Both cores can finish in the same cycle.
   * - ``sched_out_ctx_valid``, ``sched_out_ctx_carrier``, ``sched_out_ctx`` (``tk_list_ctx_t``)
     - List context of an admitted list.
   * - ``sched_out_reject_valid``, ``sched_out_reject_carrier``, ``sched_out_reject_reason``, ``sched_out_reject_timestamp``, ``sched_out_reject_list_log``
     - A check rejection, in the cycle after its check. ``tk_out`` fills the carrier's rejection entry, or increments its count when one waits and its record has not been read.
   * - ``sched_out_list_reject_valid``, ``out_sched_list_reject_ready``, ``sched_out_list_reject_carrier``, ``sched_out_list_reject_reason``, ``sched_out_list_reject_timestamp``, ``sched_out_list_reject_list_log``
     - A list rejected by its plan or by the lead, lowest carrier first. ``tk_out`` holds one and writes it into the list's first store entry in a cycle without a release read or core result.
   * - ``sched_out_release_valid``, ``out_sched_release_ready``, ``sched_out_release_carrier``, ``sched_out_release_attempt``, ``sched_out_release_fields`` (``tk_attempt_t``), ``sched_out_release_last``, ``sched_out_release_reject``, ``sched_out_release_list_reject``, ``sched_out_release_cycle``
     - Release command with the attempt's static fields from the attempt memory and its release cycle ``T``. The scheduler issues a list's command at ``T - OUT_PREP`` (8) when ``tk_out`` is ready, or as soon after as it is ready, and a hand-over only when ``tk_out`` is ready. ``reject`` marks a record from the carrier's rejection entry and ``list_reject`` the record of a list rejected after its check, read from its store entry. ``tk_out`` presents the first beat at ``T`` when the stream is free, and otherwise as soon as it is.
   * - ``out_sched_list_done_valid``, ``out_sched_list_done_carrier``
     - Last beat of a list's last record accepted, the record of a list rejected after its check included, so the list is no longer in flight.
   * - ``out_regs_record``, ``out_regs_detect``, ``out_regs_late``, ``out_regs_list_done``
     - Output events for counters and interrupts.
   * - ``sched_regs_reject[c]``, ``sched_regs_decode``
     - Rejection events, one with each notice of either kind (a carrier's list rejection note waits a cycle behind its own check notice), and decode events.
