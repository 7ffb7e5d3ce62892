Turku-SCL synthesis
===================

The block is synthesized for one 600 MHz clock (1,667 ps) in ASAP7 at the slow corner. Synthesis maps the synthesis view of the RTL onto the slow-corner (SS, RVT) standard cells and keeps the three memory macros (``fakeram_256x64``, ``fakeram_256x128`` and ``fakeram7_256x256``) as instances, timed by their own Liberty views. Every register keeps the polarity of the RTL so that an equivalence check can pair it with its source. The tool and its options are listed in the Tools page, section "Which tool runs each step".

Running synthesis
-----------------

Run it from the repository root. You can synthesize the full block or any unit that is listed in the synthesis view::

  make synth                          # tk_top
  make synth SYNTH_TOP=tk_fset        # one unit
  make synth SYNTH_TOP=TOP SYNTH_FLIST=LIST   # another file list

``SYNTH_FLIST`` names the file list and defaults to ``rtl/tk_top.f``. Nested ``-f`` lines are followed, so a list that starts with ``-f rtl/tk_top.f`` and adds a few sources can synthesize a module that ``rtl/tk_top.f`` does not hold.

The netlist and the reports are written to ``build/synth/<top>/``:

================== ======================================================
File               Contents
================== ======================================================
``<top>.v``        Gate netlist
``summary.txt``    The figures below and the three worst paths
``results.rpt``    Cells, registers, area, worst and total negative slack
``timing.rpt``     The three worst paths in full
``endpoints.rpt``  Slack of the 100 worst endpoints, one line each
``estimate.rpt``   Latest paths by the estimate of the layout
``area.rpt``       Area and cell count by cell type
``gating.rpt``     Clock gates and the slack of every clock-gating check
``synth.log``      Output of the tool
================== ======================================================

``SYNTH_BUILD`` moves these folders from ``build/synth`` to another place, and ``PNR_BUILD``, ``EQCHECK_OUT`` and ``GLS_BUILD`` do the same for the layout, the equivalence check and the gate-level runs.

The target prints the worst negative slack (WNS), the total negative slack (TNS), the cell count and the area. It fails when the top is not found in the file list, a library or source is missing, the tool exits with an error, or any figure that it reads is missing from the reports. Negative slack does not fail the target, so read the figures.

Constraints
-----------

Synthesis reads ``syn/tk_top.sdc``. The same file serves every top, because each unit names its clock ``clk`` and its reset ``rst_n``.

=============================== ==========================================
Constraint                      Value
=============================== ==========================================
Clock ``clk``                   1,667 ps (600 MHz)
Setup uncertainty               50 ps
Input delay, every input        500 ps max, 30 ps min (``rst_n`` too)
Output delay, every output      500 ps max, 30 ps min
Input drive                     ``BUFx2_ASAP7_75t_R``
Output load                     2 fF
Paths from ``rst_n``            false path
Paths into asynchronous pins    false path until the clock tree stage
=============================== ==========================================

Each side of a port is given 30 % of the period for the logic outside it. A path that crosses one port keeps two thirds of the cycle, and a path between two neighbouring units, which crosses an output and an input, still has 40 % of the cycle for its own logic. The minimum delays are there for the router's hold analysis and do not change synthesis.

In ``tk_top`` and ``tk_subsys``, ``rst_n`` reaches the flip-flops only through the reset synchronizer, whose first stage takes it asynchronously, so its paths are cut. Where the core or a unit is the top, its ``rst_n`` port carries the synchronized reset. The reset net has no buffers before placement, so synthesis and placement time data pins only, and every path into an asynchronous set or reset pin is cut. The layout takes these cuts back at the clock tree stage, as described in section "Layout". The synchronizer sits in ``tk_subsys``, which passes the synchronized reset to the cores on its output ``rst_sync_n``, timed like any other output.

Clock gates
-----------

Every clock gate of the RTL is an instance of the ASAP7 integrated gate ``ICGx1_ASAP7_75t_R`` inside the wrapper ``tk_clock_gate``. The platform bars the ``ICG*`` cells from use, but synthesis and layout lift that bar, so a gate of the RTL stays that cell and the layout can size it. Synthesis adds no clock gate of its own and fails when the netlist holds a barred cell or a gate that its timing report does not hold. The wrapper is flattened in the netlist and in the reference of the equivalence check alike, so both hold the same cells.

The gated clocks need no constraint of their own. The clock ``clk`` reaches every register through the gates' clock-to-output arcs, and the timer checks the enable and the test enable of each gate against the rising edge at its clock pin (a clock-gating check). Synthesis takes the clock as ideal, so these checks get the whole period there. After the clock tree is built, a gate's clock arrives earlier than that of the registers that drive its enable, and the check loses that difference. The summary gives the number of gates and the worst clock-gating slack, and ``gating.rpt`` lists every check.

Reading the figures
-------------------

Two slacks are given for each top:

* WNS and TNS come from the timing report. They take the clock as ideal and estimate each wire from its fan-out alone, before the resizing and buffering that placement adds.
* The estimated slack after layout includes wires, the clock tree and the buffers at the ports. Synthesis aims at this figure and trades any spare time for area, so it is normally a few picoseconds above zero.

A negative WNS with a positive estimated slack points at paths that placement must repair. When the estimate misses, the clock cannot be met without a change to the RTL.

Results
-------

``tk_top`` is the whole block, ``tk_subsys`` is the block without its two cores (Turku-SCL microarchitecture, section "Block structure"), and the other rows are single units. The clock is 1,667 ps (600 MHz) in every row, and the area includes the memory macros (the soft-bit buffer's macros are most of the area of ``tk_llrbuf``). The rows of ``tk_top`` and ``tk_core`` were measured on the final RTL. The ``tk_sched`` row was measured after lists took their release window at the trigger check, and the ``tk_subsys`` row before that change, so it holds the earlier scheduler. Synthesized for the earlier layout with its units kept as levels without fixed ports (``make pnr PNR_BLOCK=tk_subsys``), the subsystem of the final RTL had an estimated slack of 27 ps. The netlists that the layout starts from are described in section "Layout". The ``tk_fset`` row comes from the unit's final RTL before it was put together with the core. ``tk_llrbuf``, ``tk_rrec``, ``tk_regs`` and ``tk_out`` were measured on the RTL with the subsystem module and before the last changes, of which only the attempt count of ``tk_regs`` touches them.

.. list-table::
   :header-rows: 1
   :widths: 11 33 9 9 9 9 9 11

   * - Top
     - Measured by
     - Cells
     - Registers
     - Area (µm²)
     - WNS (ps)
     - TNS (ps)
     - Estimated slack (ps)
   * - ``tk_top``
     - ``make synth SYNTH_TOP=tk_top``
     - 1,119,387
     - 193,771
     - 175,437
     - −152.9
     - −12,443
     - 51
   * - ``tk_core``
     - ``make synth SYNTH_TOP=tk_core``
     - 466,522
     - 75,747
     - 65,428
     - −54.3
     - −291
     - 33
   * - ``tk_subsys``
     - ``make synth SYNTH_TOP=tk_subsys``
     - 189,987
     - 43,942
     - 45,721
     - −134.3
     - −8,199
     - misses by 13
   * - ``tk_sched``
     - ``make synth SYNTH_TOP=tk_sched``
     - 30,441
     - 7,335
     - 5,557
     - −16.1
     - −28.6
     - 13
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - 35,669
     - 7,139
     - 6,267
     - 170.6
     - 0
     - 25
   * - ``tk_llrbuf``
     - ``make synth SYNTH_TOP=tk_llrbuf``
     - 3,133
     - 504
     - 11,454
     - 18.1
     - 0
     - 197
   * - ``tk_rrec``
     - ``make synth SYNTH_TOP=tk_rrec``
     - 22,212
     - 4,903
     - 3,190
     - 159.1
     - 0
     - 38
   * - ``tk_regs``
     - ``make synth SYNTH_TOP=tk_regs``
     - 43,761
     - 11,605
     - 7,510
     - 11.6
     - 0
     - 15
   * - ``tk_out``
     - ``make synth SYNTH_TOP=tk_out``
     - 46,786
     - 11,557
     - 10,556
     - 97.7
     - 0
     - 65

In the synthesis of ``tk_top`` on the final RTL (``make synth SYNTH_TOP=tk_top``, 2.9 min and 4.2 GB alone on the machine), the layout estimate passes with 51 ps of estimated slack, and the timing report misses by 152.9 ps (its WNS). The synthesis of the ``tk_subsys`` RTL before the fixes of design review rows RE-1, RE-2, RE-5 and RE-6 passed the estimate with 24 ps and missed the report by 92.8 ps. The worst paths of that run are not recorded here. In the synthesis of ``tk_top`` before lists took their window at the trigger check, with the same core RTL (``make synth SYNTH_TOP=tk_top``), the timing report missed by 257.2 ps with 32 ps of estimated slack, and its worst paths ran in core 0 from the walker's operation register into the RNTI masks of the CRC unit (``g_core[0].u_core.u_walk.op_q`` to ``u_crc.mask_q``). That path is not among the worst of ``tk_core`` synthesized alone, so it comes from the sizing of the larger netlist rather than from the core's logic. The block is laid out as its two parts (section "Layout").

Synthesized flat (``make synth SYNTH_TOP=tk_core``), the decoder core passes the layout estimate with 33 ps of estimated slack and misses the timing report by 54.3 ps, on paths that placement is expected to repair. They run through the sorter's compare stage, from the registered candidate metrics through the pairwise compares and the survivor count into ``u_sort.survive_q`` (−54.3 ps), and through the order extraction of the fast-node operands, from ``u_llrpe.u_node.taken_q`` into ``rel0_q`` and ``rel_q`` (−45.5 ps). The paths that missed on the earlier core are gone: the candidate sums and the compares now take a cycle each, the walk drives the next stage in one-hot form to the copy selects of ``tk_psum``, the sort metrics are cleared one cycle after the start handshake, the SPC sum is formed for both flip states, and each PE forms both ``g`` sums before the partial sum picks one (Turku-SCL microarchitecture, sections "Operation stream" and "Leaf timing"). No multicycle or false path was added.

Synthesized flat before lists took their window at the trigger check (``make synth SYNTH_TOP=tk_subsys``), the subsystem missed the layout estimate by 13 ps and the timing report by 134.3 ps, on paths of the scheduler:

* the list sequence's stage registers (``u_sched.u_list.stage_q``), −134.3 ps,
* the gap search of the window table (``u_sched.u_release.gap_valid_q`` to ``before_q``, ``gap_offset_q`` to ``gap_start_q``), −90.2 ps,
* the unpin request (``u_sched.u_expand.pinned_map_q`` to ``sched_fset_unpin_entry``), −86.8 ps,
* the dispatch head (``u_sched.u_plan.state_q`` to ``u_sched.u_dispatch.head_map_q``), −81.1 ps,
* the planner's free-cycle recurrence (``core_free_q`` to ``rrec_base_q``), −68.2 ps.

The scheduler of that RTL, synthesized alone (``make synth SYNTH_TOP=tk_sched``), met its timing report with 0.3 ps to spare, so the same RTL lost 100 ps or more on these paths inside the larger top, where its cells are sized against a larger netlist. Taking the window at the trigger check removed the gap search. The scheduler synthesized alone after that change (``make synth SYNTH_TOP=tk_sched``) misses the timing report by 16.1 ps and passes the layout estimate with 13 ps of estimated slack. Its worst paths run from the dispatch head (``u_dispatch.head_map_q``) into the address of the attempt memory, and the window table and the hand-over are not among its 100 worst endpoints. The frozen-set generator was retimed (its mark step, its pin count and the unpin path now register their inputs), and none of its endpoints is among the 100 worst of ``tk_subsys``. Synthesis figures vary by tens of picoseconds between runs on small RTL changes, and only placement and routing settle the paths that miss in the timing report (section "Layout").

Layout
------

Two blocks are placed and routed from their synthesis netlists: one decoder core (``tk_core``) and the subsystem of shared units (``tk_subsys``). ``tk_top`` is the subsystem and two cores. It is not laid out as a whole, but it is timed as a whole from the two routed blocks, with allowances for the wires and the clock between them. The layout runs the stock OpenROAD flow for ASAP7 with the router listed in the Tools page, section "Which tool runs each step", on one 600 MHz clock (1,667 ps) at two corners. Setup is signed off at WC (SS cells, 0.63 V, 100 °C) and hold at BC (FF cells, 0.77 V, 25 °C). ``make pnr`` runs outside CI.

Running the layout
~~~~~~~~~~~~~~~~~~

Run it from the repository root::

  make pnr                                  # tk_core, tk_subsys, then the timing of tk_top
  make pnr PNR_BLOCK=tk_core                # one block
  make pnr PNR_BLOCK=tk_subsys NUM_CORES=2  # on two threads
  make pnr-top                              # the timing of tk_top alone, from build/pnr/

Each block is first synthesized for its layout from the RTL in the tree. Its units are kept as modules with the ports of the RTL, no logic is moved across their borders, and synthesis also writes the inner stages that guide the equivalence checker (``SYNTH_KEEP`` and ``SYNTH_STAGES=1`` in the ``Makefile``):

============= ==================================================================
Block         Units kept as modules (``PNR_KEEP_<block>``)
============= ==================================================================
``tk_core``   ``tk_walk``, ``tk_llrpe``, ``tk_psum``, ``tk_sort``, ``tk_crc``
``tk_subsys`` ``tk_regs``, ``tk_llrbuf``, ``tk_rrec``, ``tk_fset``, ``tk_sched``,
              ``tk_out``
============= ==================================================================

The logic between the units, and in ``tk_subsys`` the reset synchronizer ``tk_rst_sync``, stays at the level of the block. The netlist and its stages are written to ``build/synth/<block>/``, where ``make eqcheck`` finds them, so the netlist that the layout starts from is the one that ``make eqcheck`` proves unit by unit (section "Equivalence check"). The flow copies it into its results as ``1_2_yosys.v``. Note that ``make synth SYNTH_TOP=<block>`` writes a flat netlist to the same folder and replaces it.

The flow then runs from floorplan to GDS in ``build/pnr/<block>/`` on ``NUM_CORES`` threads (4 unless set). The layout of ``tk_subsys`` keeps the units as levels of the routed netlist (``u_regs``, ``u_llrbuf``, ``u_rrec``, ``u_fset``, ``u_sched`` and ``u_out``), and the router may add ports to them for the nets that it buffers across a border. The layout of ``tk_core`` is flat. ``pnr/figures.py`` reads the flow's reports, prints the figures with the run time of every stage and judges the block. The target fails when the flow stops, when a log, metric or report that the script reads is missing or holds a line that it cannot parse, and when a block misses a pass criterion. The failing paths are printed with the figures.

=============================== ==============================================================
File                            Contents
=============================== ==============================================================
``pnr/<block>/config.mk``       Floorplan, corners, macros, hold margin and hooks of the block
``pnr/<block>/<block>.sdc``     Constraints of the block
``pnr/budgets.tcl``             Port budgets between the blocks and their insertion delays
``pnr/reset_timing.tcl``        Takes the reset cuts back at the clock tree stage
``pnr/final_figures.tcl``       Writes slack per corner, clock-gating checks, failing paths,
                                insertion delays and unrouted nets
``pnr/clock_gates.tcl``         Finds the clock gates and their worst clock-gating checks
``pnr/figures.py``              Reads the reports and judges the block
``pnr/top_timing.tcl``          Times ``tk_top`` from the routed blocks
``pnr/block_model.tcl``         Writes a timing model of a routed block at each corner
``pnr/corner_libs.tcl``         Reads the cell and macro libraries of both corners
``pnr/top_figures.py``          Reads the timing of ``tk_top`` and judges it
=============================== ==============================================================

The run of a block leaves these files in ``build/pnr/<block>/``:

=================================================== ==============================================
File                                                Contents
=================================================== ==============================================
``flow.log``                                        Output of the flow
``results/asap7/<block>/base/1_2_yosys.v``          Synthesis netlist that the layout started from
``results/asap7/<block>/base/6_final.gds``          Layout, macros left empty
``results/asap7/<block>/base/6_final.v``            Routed netlist
``reports/asap7/<block>/base/6_figures.rpt``        Slack per corner, clock-gating checks, failing
                                                    paths, insertion delays, unrouted nets
``reports/asap7/<block>/base/6_gating_*.rpt``       Worst clock-gating paths in full (blocks with gates)
``results/asap7/<block>/base/6_final.spef``         Parasitics of the routed block
``reports/asap7/<block>/base/6_finish.rpt``         Final timing report of the flow
``reports/asap7/<block>/base/5_route_drc.rpt``      Violations left by the router
``logs/asap7/<block>/base/``                        Log and metrics of every stage, with the
                                                    run time and peak memory of the stage in
                                                    each log
=================================================== ==============================================

Blocks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Block
     - Contents
     - Floorplan
   * - ``tk_core``
     - One decoder core at ``LIST_MAX`` 8 and ``CODE_MAX`` 512 (``tk_walk``, ``tk_llrpe``, ``tk_psum``, ``tk_sort``, ``tk_crc``). Its memories are flip-flops, and it has no macro.
     - Square, 55 % of the core area in cells, target density of placement 0.05 above the lowest that the placer allows
   * - ``tk_subsys``
     - The reset synchronizer, ``tk_regs``, ``tk_llrbuf``, ``tk_sched``, ``tk_fset``, ``tk_rrec`` and ``tk_out``, with the ports of both cores, and eleven macros: eight ``fakeram_256x128`` (the soft-bit banks of ``tk_llrbuf``, 128 by 224 bits each), one ``fakeram7_256x256`` (the result store of ``tk_out``, 256 by 192), and two ``fakeram_256x64`` (the attempt memory of ``tk_sched``, 64 by 192, and the set cache of ``tk_fset``, 64 by 256)
     - Square, 50 % of the core area in cells and macros, macros placed by the flow with a 2 µm halo

The macros have one Liberty view, which is used at both corners, and no GDS, so they are empty boxes in the final GDS.

``tk_subsys`` repairs hold to a margin of 40 ps (``HOLD_SLACK_MARGIN`` in ``pnr/tk_subsys/config.mk``), and ``tk_core`` keeps the flow's default. The crossings of the subsystem into the core see the late clock of the core at BC, and the write ports to the core lost up to 24 ps of hold between the repair after global routing and the final report (``make pnr PNR_BLOCK=tk_subsys``). With a smaller margin they missed hold (section "Layout results").

Constraints and resets
~~~~~~~~~~~~~~~~~~~~~~

Each block has its own constraints, ``pnr/<block>/<block>.sdc``. They read ``syn/tk_top.sdc`` first, so the clock, the setup uncertainty of 50 ps (kept after the clock tree is built), the drive and load of the ports and the reset cuts are those of synthesis. The ports of ``tk_top`` (LLR stream, AXI4-Lite, timebase, results stream, ``irq``) are all on ``tk_subsys`` and keep their 500 ps and 30 ps, taken from the ideal clock at the port. The ports between a core and the subsystem are then given the budgets of ``pnr/budgets.tcl``, described in the next section. Until the clock tree is built, each block expects its own measured insertion delay at WC as the clock's latency, so that its port paths are repaired against the clock that they will see.

Until the clock tree stage, every path into an asynchronous set or reset pin is cut, and so are the paths from ``rst_n``. At the start of the clock tree stage, ``pnr/reset_timing.tcl`` takes back the cut on the asynchronous pins, and the one on ``rst_n`` where the block holds no reset synchronizer (``tk_core``). By then the design repair of placement has buffered the reset net, and the clock tree is built in the same stage, so recovery and removal are timed and repaired from then on and count in every figure below. In ``tk_subsys`` the paths from ``rst_n`` stay cut, because only the synchronizer takes it, and the synchronized reset ``rst_sync_n`` is timed from the synchronizer's flip-flop to the cores' clear pins like any other crossing.

Port budgets between the blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A path from a register of one block to a register of the other is split into four parts:

* the driver's part, from the clock at the launching register to the port of the driving block,
* the top-level wire between the two blocks,
* the clock allowance, the difference in clock arrival at the clock pins of the two blocks, and
* the receiver's part, from the port of the receiving block to the capturing register, its setup time included.

Both parts of a crossing count from one clock point, the driving block's latest register clock at WC. The path must end by the receiver's earliest register clock in the next cycle, less the setup uncertainty. A crossing therefore fits when the driver's latest insertion delay at WC, the driver's part, the wire, the clock allowance and the receiver's part add up to no more than 1,667 − 50 = 1,617 ps plus the receiver's earliest insertion delay at WC. The receiver's part is the least time that the receiver needs, and whatever is left of the cycle beyond it also goes to the receiver, so the skew of each clock tree is counted once. At WC the core's last register sees the clock about 290 ps after the subsystem's, so the crossings into a core have that much more room and those out of it that much less.

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 8 9 9 10 9 9

   * - Crossing (port of ``tk_subsys``, port of ``tk_core``)
     - Driver's part (ps)
     - Receiver's part (ps)
     - Wire (ps)
     - Clock allowance (ps)
     - Driver's latest clock (ps)
     - Receiver's earliest clock (ps)
     - Sum (ps)
     - Limit (ps)
   * - Reset, subsystem to core (``rst_sync_n`` to ``rst_n``)
     - 520
     - 987
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Flush, subsystem to core (``regs_all_flush`` to ``flush``)
     - 440
     - 1,067
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Writes, subsystem to core (``rrec_core_wr_*``, ``fset_core_wr_*``)
     - 400
     - 1,107
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Start strobe, subsystem to core (``sched_core_start_valid``)
     - 570
     - 937
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Job, subsystem to core (``sched_core_job``)
     - 640
     - 867
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Attempt-pending flag and gate test bit, subsystem to core (``sched_core_pending``, ``regs_core_gate_test``)
     - 340
     - 1,167
     - 100
     - 50
     - 349
     - 536
     - 2,006
     - 2,153
   * - Core to subsystem (``core_sched_start_ready``, ``core_sched_busy``, ``core_out_done_valid``, ``core_out_result``)
     - 220
     - 900
     - 100
     - 50
     - 640
     - 311
     - 1,910
     - 1,928

The crossings into a core have 147 ps to spare and those out of it 18 ps.

The reset, the flush, the channel-buffer writes (``rrec_core_wr_*``), the set-image writes (``fset_core_wr_*``) and every output of the core leave a flip-flop. ``tk_rrec`` registers its write port, and ``tk_fset`` drives its own from its last write stage. The driver's part of these crossings holds little more than the clock-to-output delay and the wire to the port, and the receiver gets the larger share. The flush and the reset fan out to every register of the core, the writes reach the channel buffer and the set image through a row decode, and the core's outputs enter the scheduler's start decision and the result FIFO of ``tk_out``. The write ports of ``tk_subsys`` hold nothing but hold buffers after their flip-flops, while in the core the set-image data also feeds the CRC unit's set tables, so the writes give the core 40 ps more than the flush. The reset leaves the synchronizer at the root of the subsystem's own reset tree and reaches its port through that tree, so it gives the subsystem 120 ps more than the writes. The start strobe is formed from the scheduler's fill state and one compare with the cycle counter, and it loads every job register of the core, so it gives the core 70 ps of the 640 ps that the job word leaves its driver. The attempt-pending flag and the gate test bit each leave a flip-flop of their own and end at clock-gate enables. A gate's enable is checked at the gate's clock pin, which the clock reaches earlier than the registers below it, and the test bit fans out to every gate of the core, so the core's part of these two crossings is 60 ps larger than that of the writes.

Hold at BC is budgeted from the receiver's clock. The driving block must reach its port no earlier than the receiver's latest insertion delay at BC, less the receiver's least part, plus the clock allowance. The receiver takes that time, less the clock allowance again, as its least input delay, because the top-level wire may be short enough to count as none. The driver therefore carries the rest of the hold delay that the receiver's clock tree calls for. The core's clock tree is the later one at BC as well, so the core keeps part of that hold delay: 110 ps on the channel-buffer data (``rrec_core_wr_data``), whose setup paths in the core are short, 90 ps on the set-image data, 80 ps on the write strobes, row and address, and 65 ps on its other inputs. The subsystem keeps 25 ps. The attempt-pending flag and the gate test bit end at gate enables, which sit at the top of the core's clock tree, so they are held against the core's earliest insertion delay at BC instead.

A block turns these budgets into port delays, each counted from the ideal clock edge:

======================= =====================================================================
Port delay              Value
======================= =====================================================================
Output, maximum         The period, less the setup uncertainty, the block's own latest
                        insertion delay at WC and the driver's part
Output, minimum         The receiver's least part, less the clock allowance and the
                        receiver's insertion delay at BC
Input, maximum          The driver's latest insertion delay at WC, plus the driver's part,
                        the wire and the clock allowance
Input, minimum          The block's own insertion delay at BC, less its own least part
======================= =====================================================================

The insertion delay at BC in the minimum delays is the receiver's latest, or its earliest for the gate enables. For the channel-buffer write strobe and row, for example, ``tk_subsys`` gets output delays of 868 and −352 ps, and ``tk_core`` input delays of 899 and 302 ps.

The insertion delays are the first and last clock arrivals at a register in each routed block, which ``make pnr`` prints with the figures. ``pnr/budgets.tcl`` holds those of the layouts in section "Layouts with the clock gates" (``tk_core`` 536 to 640 ps at WC and 300 to 382 ps at BC, ``tk_subsys`` 311 to 349 ps at WC and 182 to 211 ps at BC). It refuses, with an error that names the port, any crossing whose sum exceeds its limit. The check runs whenever a block's constraints or the timing of ``tk_top`` read the file, and ``tclsh pnr/budgets.tcl`` runs it alone. When you take the insertion delays of a new layout into the file, run the check again before the next layout, and move the parts of a crossing that it refuses.

Pass criteria
~~~~~~~~~~~~~

A block passes when, at the clock of 1,667 ps:

* every net is routed,
* the router leaves no DRC violation,
* the worst setup slack at WC is zero or more, and
* the worst hold slack at BC is zero or more,
* the worst clock-gating check is met, setup at WC and hold at BC, and
* ``tk_core`` holds at least one clock gate.

Setup at BC and hold at WC are printed but not judged. The clock-gating checks are part of the worst slack of their corner too, but ``pnr/final_figures.tcl`` writes them apart (lines ``gating``, with the number of gates and the worst path), and ``pnr/figures.py`` fails when a corner or check has no such line. Both blocks bar the platform's list of cells less ``ICG*`` (``DONT_USE_CELLS`` in ``pnr/<block>/config.mk``), so that the layout can size the gates and build the clock tree through them, and ``make pnr`` refuses a configuration that still bars them. The worst gating paths of each block are written in full to ``6_gating_WC_setup.rpt`` and ``6_gating_BC_hold.rpt`` beside ``6_figures.rpt``.

Timing of ``tk_top``
~~~~~~~~~~~~~~~~~~~~

After both blocks, ``make pnr`` times ``tk_top`` as one design, and ``make pnr-top`` does the same alone from the layouts in ``build/pnr/``. A netlist of ``tk_top`` is written from its RTL with ``tk_core`` and ``tk_subsys`` as black boxes, and the timer links it with the routed netlists of the subsystem and of the core. The core's netlist serves both positions (``g_core[0].u_core`` and ``g_core[1].u_core``), and each instance takes the parasitics of its routed block. The libraries are those of the layout, SS cells at WC for setup and FF cells at BC for hold, with the macros' one view at both.

The ports of ``tk_top`` keep the constraints of ``syn/tk_top.sdc``. The clock of the port ``clk`` reaches the subsystem, and each core is given a clock of its own at its clock pin, with the same period and edges. Each clock is propagated through its own block's tree, so every register sees the insertion delay of its routed block. The paths between a core and the subsystem are the only paths between two of these clocks, and they alone carry the allowances, as inter-clock uncertainty:

* setup, 200 ps: the uncertainty of 50 ps, the top-level wire of 100 ps and the clock allowance of 50 ps,
* hold, 50 ps: the clock allowance, the wire counted as none.

An annotated delay on the crossing nets would replace the routed wires of both blocks on those nets, and a latency on one block's clock would help the paths in one direction by as much as it hurts the other, so neither is used. The top-level nets have no parasitics of their own, because the wire allowance stands for them.

The reset is timed from the synchronizer's flip-flop in ``u_subsys`` into the clear pins of each core, recovery at WC and removal at BC, like any other crossing. The raw ``rst_n`` keeps its cut.

``tk_top`` passes when no path has negative setup slack at WC and none has negative hold slack at BC. ``pnr/top_figures.py`` prints the slack of both corners and the five worst crossing paths of each direction at each judged corner, setup at WC and hold at BC. The directions are core 0 to the subsystem, the subsystem to core 0, the reset into core 0 (every path through the core's ``rst_n`` pin, so recovery and removal), the attempt-pending flag into core 0 (``sched_core_pending``), the gate test bit into core 0 (``regs_core_gate_test``), and the same five for core 1. The two gating inputs are listed apart for the same reason as the reset. The worst clock-gating check of each core is written as well, setup at WC and hold at BC, and counts in the judgement. With the timing models these checks are inside the models, so they are judged in each block's layout only. The reset is listed apart, because the data crossings would crowd it out of the five worst paths into the core. The script also prints the run time and the peak memory of the timer. It fails on a missing report, a report without a slack line, a line that it cannot parse, a direction without a path, and negative slack. The run leaves these files in ``build/pnr/tk_top/``:

=========================================== ==============================================
File                                        Contents
=========================================== ==============================================
``tk_top.v``                                Netlist of ``tk_top`` with the blocks as boxes
``timing.log``                              Output of the timer
``top_figures.rpt``                         Slack per corner, worst crossing paths, run
                                            time and peak memory of the timer
``<from>-<to>.<corner>.<check>.rpt``        Worst crossing path of a direction in full
                                            (``reset-core0.WC.setup.rpt`` for the reset)
``gating-<core>.<corner>.<check>.rpt``      Worst clock-gating checks of a core in full
``setup_WC.rpt``, ``hold_BC.rpt``           Worst paths of the whole design
``annotation.rpt``                          Drivers without parasitics
=========================================== ==============================================

Timing of ``tk_top`` from block models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing of ``tk_top`` as one design needs the run time and memory given in section "Timing of tk_top results". When the machine cannot give them, you time ``tk_top`` from timing models of the routed blocks instead::

  make pnr-top-models                       # the same as make pnr-top PNR_TOP_MODELS=1
  make pnr PNR_TOP_MODELS=1                 # both blocks, then tk_top from their models

``pnr/block_model.tcl`` reads each routed block (``6_final.v``, ``6_final.spef`` and the flow's final constraints ``6_final.sdc``, in which recovery and removal are timed) and has the timer write one Liberty model of the block at WC and one at BC. The same ``pnr/top_timing.tcl`` then links the netlist of ``tk_top`` with the two models of each corner in place of the routed netlists, and applies the same clocks, allowances, crossings, reports and pass criteria. The run leaves the files of the table above in ``build/pnr/tk_top_models/``, with the models in ``models/`` (``tk_core_WC.lib``, ``tk_core_BC.lib``, ``tk_subsys_WC.lib``, ``tk_subsys_BC.lib``) and the output of each extraction in ``model_<block>.log``, which ends with its run time and peak memory.

A model holds, for each port, the timing that a crossing needs: a setup and a hold time at each input against the block's clock pin, a delay from the clock pin to each output, and the delay of any path from an input to an output. The insertion delay of the block's clock tree and the routed wires inside the block are folded into these values. The models leave out or simplify the following:

* Paths between two registers of one block are not in the model. They are covered by the block's own timing (section "Pass criteria"), so the whole-design slacks of a run from models cover only the crossings and the ports of ``tk_top``.
* The setup and the hold time of an input are each one value, the worst over every register behind that input. Recovery and removal at the core's ``rst_n`` are folded into the setup and hold times of that pin. Neither depends on the slew at the input.
* The delay from the clock pin to an output is the latest path of the block at the model's corner, and the model at BC uses it for hold as well. A hold slack from the models can therefore be larger than the slack of the full timing, by up to the spread between the earliest and the latest path to that output. A negative hold slack from the models is a real miss, but a positive one does not sign off hold. Hold across a crossing then rests on the minimum port delays that each block met in its own layout (section "Port budgets between the blocks"), and the pass line of a run from models says so.
* A crossing path starts or ends at a pin of the model (for instance ``g_core[0].u_core/rst_n``), not at the register inside the block. The registers are named in the block's own reports.
* A path that a block's constraints cut, such as the raw ``rst_n`` into the subsystem's synchronizer, has no arc in the model.

The two cores share one model, as they share one routed netlist and its parasitics in the full timing.

Layout results
~~~~~~~~~~~~~~

Both blocks were laid out on the RTL of release 1.0 from their netlists with the units kept, with the port budgets of that release. The layouts with the clock gates follow the table. The clock is 1,667 ps (600 MHz) in every figure. A WNS of 0 means that every path meets, and the worst slack is given beside it.

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Figure
     - ``tk_core`` (``make pnr PNR_BLOCK=tk_core``)
     - ``tk_subsys`` (``make pnr PNR_BLOCK=tk_subsys``)
   * - Die area
     - 121,208 µm²
     - 92,501 µm²
   * - Cell area, macros included
     - 72,060 µm²
     - 48,224 µm²
   * - Utilization of the core area
     - 60.9 %
     - 53.6 %
   * - Standard cells (taps included, fillers not)
     - 556,458, no macro
     - 225,584 and 11 macros
   * - Setup at WC, WNS / TNS
     - 0 / 0 ps (worst slack 6.7 ps)
     - 0 / 0 ps (worst slack 7.1 ps)
   * - Hold at BC, WNS / TNS
     - 0 / 0 ps (worst slack 28.9 ps)
     - 0 / 0 ps (worst slack 3.6 ps)
   * - Setup at BC, WNS / TNS
     - 0 / 0 ps (worst slack 315.7 ps)
     - 0 / 0 ps (worst slack 367.7 ps)
   * - Hold at WC, WNS / TNS
     - 0 / 0 ps (worst slack 32.9 ps)
     - 0 / 0 ps (worst slack 69.2 ps)
   * - Clock insertion delay, first to last register
     - 401.4 to 449.4 ps at WC, 235.6 to 270.1 ps at BC
     - 374.4 to 410.6 ps at WC, 210.3 to 239.6 ps at BC
   * - Unrouted nets
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0
   * - Run time of the flow
     - 23.6 min (placement 4.6 min, clock tree 8.0 min, global routing 3.2 min, routing 2.9 min, final report 1.5 min, GDS merge 2.1 min)
     - 9.4 min (placement 2.9 min, clock tree 2.6 min, global routing 0.9 min, routing 0.9 min, final report 0.5 min, GDS merge 0.8 min)
   * - Run time and peak memory of the target, synthesis included
     - 26.7 min, 7.3 GB
     - 11.1 min, 3.5 GB
   * - Result
     - Pass
     - Pass

Both blocks ran on four router threads, the default of ``make pnr``. ``tk_core`` ran alone on the eight-core machine. ``tk_subsys``, whose peak stays under 4 GB, ran beside small test runs. The peak memory is that of the largest process of the target. ``tk_subsys`` was laid out first, with the insertion delays of the earlier ``tk_core`` layout (394 to 446 ps at WC, 226 to 268 ps at BC), and ``tk_core`` then took those of this ``tk_subsys`` layout. The new ``tk_core`` layout differs from the delays that ``tk_subsys`` took by at most 10 ps. Both sets are held in ``pnr/budgets.tcl``, and the timing of ``tk_top`` checks the crossings with the real clocks of both blocks (section "Timing of tk_top results").

The figures are from the last layout of each block. The layouts before them, on the ``tk_subsys`` RTL before the fixes of design review rows RE-1, RE-2, RE-5 and RE-6 and with the earlier insertion delays of ``tk_subsys``, each ran alone on eight threads and passed: ``tk_core`` with 12.0 ps of setup slack at WC and 28.2 ps of hold slack at BC in 24.8 min and 7.3 GB, ``tk_subsys`` with 44.0 ps and 1.5 ps in 7.6 min and 3.6 GB (``make pnr PNR_BLOCK=tk_core``, ``make pnr PNR_BLOCK=tk_subsys``). The layout of ``tk_core`` before those, with the start strobe on the split of 600 and 867 ps, missed setup at WC by 14.9 ps from ``sched_core_start_valid`` into the RNTI registers of ``u_crc`` (``make pnr PNR_BLOCK=tk_core``, 18.8 min, 7.3 GB). The strobe is formed in ``tk_sched_dispatch`` from one compare of the turnaround time with the cycle counter and loads every job register of the core, so it gives the core 50 ps of the subsystem's part. Two layouts of ``tk_subsys`` before the last one missed hold at BC on the write ports to the core, by 7.7 ps with no hold margin and by 4.2 ps with a margin of 20 ps (``make pnr PNR_BLOCK=tk_subsys``, each about 6 min and 3.6 GB).

Synthesized with its units kept, ``tk_core`` misses the timing report by about 1,032 ps and meets the layout estimate by 2 ps (the synthesis step of ``make pnr PNR_BLOCK=tk_core``). The worst paths run inside ``u_sort`` from ``free_before_q`` into ``norm_q`` through one AND4 gate that drives 144 loads without a buffer. Its output is a bit of the sorter's output ``sort_core_parent_hot``, so the loads lie on both sides of the unit's border. The flat netlist of the same RTL (``make synth SYNTH_TOP=tk_core``) misses the timing report by 54.3 ps (section "Results"). The layout buffers the net, and the routed core meets setup at WC.

Layouts with the clock gates
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The figures above are those of release 1.0, before the clock gates. Both blocks were then laid out again on the RTL with the gates, each from its netlist with the units kept, on four router threads. ``tk_subsys`` passes. ``tk_core`` misses setup at WC by 23.6 ps after two layouts, and every other criterion of both blocks is met, the clock-gating checks included.

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Figure
     - ``tk_core``, second layout (``make pnr PNR_BLOCK=tk_core``)
     - ``tk_subsys`` (``make pnr PNR_BLOCK=tk_subsys``)
   * - Die area, cell area, utilization
     - 122,920 µm², 74,188 µm², 61.8 %
     - 92,753 µm², 48,472 µm², 53.7 %
   * - Standard cells (taps included, fillers not)
     - 570,859, with 345 clock gates
     - 228,381 and 11 macros
   * - Setup at WC, WNS / TNS (worst slack)
     - −23.6 / −40.3 ps, on eight paths
     - 0 / 0 ps (71.9 ps)
   * - Hold at BC, WNS / TNS (worst slack)
     - 0 / 0 ps (27.2 ps)
     - 0 / 0 ps (3.6 ps)
   * - Setup at BC and hold at WC, worst slack
     - 309.7 ps and 30.5 ps
     - 350.3 ps and 77.1 ps
   * - Clock-gating checks, setup at WC and hold at BC, worst slack
     - 132.1 ps and 186.9 ps
     - no gate
   * - Clock insertion delay, first to last register
     - 536.1 to 639.8 ps at WC, 300.4 to 381.7 ps at BC
     - 310.6 to 348.8 ps at WC, 181.8 to 210.8 ps at BC
   * - Unrouted nets, router DRC violations
     - 0, 0
     - 0, 0
   * - Run time of the flow (clock tree)
     - 30.5 min (13.9 min)
     - 9.7 min (1.5 min)
   * - Run time and peak memory of the target, synthesis included
     - 33.6 min, 8.0 GB, alone on the machine
     - 19.0 min, 3.7 GB, beside lint, proofs and tests (load up to 50)
   * - Result
     - Fail
     - Pass

The gates put up to three gate levels into the clock of the core's registers, so its clock tree is much deeper than that of release 1.0 (401 to 449 ps at WC) and than that of ``tk_subsys``. The crossings between the blocks carry that difference. The first layout of ``tk_core`` took its least input delays from the subsystem's earliest clock, as release 1.0 did, and its hold repair put chains of buffers of up to 380 ps at WC on the inputs. It missed setup at WC by 28.9 ps (TNS −494.3 ps) on paths from ``sched_core_start_valid``, ``rrec_core_wr_valid`` and ``fset_core_wr_*``, and the clock-gating setup check at WC by 23.5 ps from ``fset_core_wr_addr`` into the enable of the CRC unit's set-header gate (31.4 min, 7.9 GB, beside small builds for its first quarter of an hour). Hold at the crossings was then budgeted from the receiver's clock. The second layout, with those budgets and the insertion delays of the first, misses setup at WC on one input path, from ``fset_core_wr_valid`` into the CRC unit's mark register (−23.6 ps), and on seven outputs of ``core_out_result`` from the CRC unit's relative metric (−7.0 to −0.1 ps), and its clock tree grew again. The core's outputs leave registers at the end of that deeper tree and are budgeted against the subsystem's earliest clock. The first layout of ``tk_subsys`` with the core's new insertion delays missed hold at BC by 28.4 ps on ``sched_core_pending`` and ``regs_core_gate_test``, whose driver was held to the core's latest clock, and setup at WC by 2.9 ps from ``core_out_done_valid`` into the result FIFO of ``tk_out`` (9.0 min, 3.7 GB, beside small builds). Those two crossings end at gate enables, which see the core's earliest clock, and the layout above holds them against it.

These layouts ran on the earlier port budgets, which credited the difference of the two clock trees to both blocks (design review row RE-11). The insertion delays of the table above are those that ``pnr/budgets.tcl`` now holds. Balancing the two clock trees, or fewer gate levels above the core's output and input registers, has not been tried.

Layouts on the corrected port budgets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both blocks were laid out again on the current RTL against the port budgets of section "Port budgets between the blocks", in which each skew is credited once. Neither block meets its budgets: ``tk_core`` misses setup at WC by 55.4 ps at best after two layouts, and ``tk_subsys`` misses hold at BC by 19.8 ps at best after five. Every net is routed and the router leaves no DRC violation in every run, and the clock-gating checks of ``tk_core`` are met. The budgets compose, but the two blocks do not both fit inside them, so the crossings are signed off only by the timing of ``tk_top`` from the routed blocks (section "Timing of tk_top results").

Each run is one ``make pnr PNR_BLOCK=...``, synthesis included. The runs of ``tk_core`` and runs 4 and 5 of ``tk_subsys`` ran alone on the machine, runs 1 to 3 of ``tk_subsys`` beside test runs. The budgets moved between runs as the table says, and the current ``pnr/budgets.tcl`` is that of the last run of each block.

.. list-table::
   :header-rows: 1
   :widths: 8 34 14 14 16 14

   * - Run
     - Budgets and settings
     - Setup at WC, WNS (TNS)
     - Hold at BC, WNS (TNS)
     - Clock insertion at WC
     - Run time, peak memory
   * - ``tk_subsys`` 1
     - Driver's part 440 ps on the reset, the flush and the writes, least hold part 65 ps in the core
     - −70.6 ps (−350.6 ps), ``rst_sync_n``
     - −16.9 ps (−812.9 ps)
     - 300.1 to 342.8 ps
     - 4.0 min, 3.4 GB
   * - ``tk_subsys`` 2
     - Reset 560 / 947 ps
     - 49.9 ps met
     - −29.3 ps (−2,961.6 ps), ``rrec_core_wr_data``
     - 304.9 to 341.9 ps
     - 5.4 min, 3.5 GB
   * - ``tk_subsys`` 3
     - Least hold part 110 ps on the write data
     - 17.8 ps met
     - −19.8 ps (−211.8 ps), write strobes and addresses
     - 304.4 to 341.5 ps
     - 4.4 min, 3.5 GB
   * - ``tk_core`` 1
     - As ``tk_subsys`` 3, eight router threads
     - −55.4 ps (−170.0 ps), ``fset_core_wr_data`` into the CRC unit's set tables, ``rst_n``, ``rrec_core_wr_row``
     - 24.2 ps met
     - 558.5 to 679.6 ps
     - 11.2 min, 7.7 GB
   * - ``tk_subsys`` 4
     - Current budgets: writes 400 / 1,107 ps, reset 520 / 987 ps, start strobe 570 / 937 ps, least hold parts 110, 90 and 80 ps
     - 45.9 ps met
     - −30.6 ps (−663.0 ps), write strobes and addresses
     - 265.4 to 328.4 ps
     - 5.8 min, 3.5 GB
   * - ``tk_core`` 2
     - Current budgets, eight router threads
     - −74.9 ps (−926.8 ps), ``fset_core_wr_data`` into the CRC unit's set tables, ``flush``, ``rst_n``, ``sched_core_start_valid``
     - 27.4 ps met
     - 485.2 to 578.3 ps
     - 9.8 min, 7.8 GB
   * - ``tk_subsys`` 5
     - Current budgets, utilization 45 % in place of 50 %
     - 12.8 ps met
     - −30.0 ps (−1,171.9 ps), write strobes, addresses, a job bit and the flush
     - 283.9 to 342.1 ps
     - 4.6 min, 3.7 GB

``tk_core`` 2 and ``tk_subsys`` 5 are the layouts that the timing of ``tk_top``, the proofs of the routed netlists and the table of figures below come from. The core's layout 2 has a die of 122,920 µm² with 75,668 µm² of cells (63.0 %), 586,126 standard cells with 345 clock gates, clock-gating checks with 52.9 ps of setup slack at WC and 157.8 ps of hold slack at BC, and its clock reaches its registers 70 ps earlier than in layout 1, which its input paths lose against budgets counted from the ideal clock. The subsystem's layout 5 has a die of 102,793 µm² with 48,563 µm² of cells (48.5 %) and 228,833 standard cells and 11 macros. In every ``tk_subsys`` run the hold repair stopped 20 to 30 ps short on ports into the core, reporting packed rows where its buffers were wanted, and the lower utilization of run 5 did not change that.

Earlier layouts
^^^^^^^^^^^^^^^

The table below is from the layouts made before the units were kept with the ports of the RTL, in a flow that no longer runs. ``tk_core`` was synthesized flat, ``tk_subsys`` kept its units as levels without fixed ports, the writes and the start strobe had the split of 600 and 867 ps, and ``tk_subsys`` repaired hold without a margin. The layouts ran side by side on the shared eight-core machine, ``tk_core`` on four threads and ``tk_subsys`` on two, while other jobs kept the load between 20 and 50, so the run times are several times those of an idle machine. Peak memory was not recorded. ``tk_core`` was laid out on the final RTL. ``tk_subsys`` was laid out first on the RTL before the scheduler's last rework and then on the final RTL, when the machine was less loaded.

Before either clock tree existed, each block's port delays were set from estimated insertion delays of the other block (``tk_core`` 300 to 400 ps at WC and 150 to 200 ps at BC, ``tk_subsys`` 250 to 350 ps and 125 to 175 ps). The layout of ``tk_subsys`` on the final RTL took the measured values of the first ``tk_subsys`` layout for its own clock and the estimates for ``tk_core``.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - ``tk_core``, final RTL, flat (``make pnr PNR_BLOCK=tk_core``)
     - ``tk_subsys``, final RTL, units as levels (``make pnr PNR_BLOCK=tk_subsys``)
     - ``tk_subsys``, RTL before the scheduler's rework, units as levels (``make pnr PNR_BLOCK=tk_subsys``)
   * - Die area
     - 121,633 µm²
     - 92,853 µm²
     - 94,766 µm²
   * - Cell area, macros included
     - 73,802 µm²
     - 48,006 µm²
     - 48,847 µm²
   * - Utilization of the core area
     - 62.1 %
     - 53.1 %
     - 53.0 %
   * - Standard cells (taps included, fillers not)
     - 571,519, no macro
     - 223,714 and 11 macros
     - 229,317 and 11 macros
   * - Setup at WC, WNS / TNS
     - −44.9 / −14,006.6 ps
     - 0 / 0 ps (worst slack 63.3 ps)
     - −8.6 / −39.2 ps
   * - Hold at BC, WNS / TNS
     - 0 / 0 ps (worst slack 23.3 ps)
     - 0 / 0 ps (worst slack 9.3 ps)
     - 0 / 0 ps (worst slack 11.3 ps)
   * - Setup at BC, WNS / TNS
     - 0 / 0 ps (worst slack 265.8 ps)
     - 0 / 0 ps (worst slack 408.4 ps)
     - 0 / 0 ps (worst slack 363.8 ps)
   * - Hold at WC, WNS / TNS
     - 0 / 0 ps (worst slack 61.2 ps)
     - 0 / 0 ps (worst slack 58.6 ps)
     - 0 / 0 ps (worst slack 65.7 ps)
   * - Clock insertion delay, first to last register
     - 347.6 to 409.4 ps at WC, 203.6 to 243.9 ps at BC
     - 253.9 to 320.0 ps at WC, 158.3 to 197.0 ps at BC
     - 280.6 to 342.3 ps at WC, 172.6 to 214.4 ps at BC
   * - Unrouted nets
     - 0
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Run time of the flow
     - 138.1 min (placement 56 min, clock tree 42 min, routing 20 min, final report 4 min, GDS merge 5 min)
     - 28.7 min (placement 11 min, clock tree 8 min, routing 4 min, final report 1 min, GDS merge 1 min)
     - 111.0 min (placement 38 min, clock tree 37 min, routing 17 min, final report 5 min, GDS merge 2 min)
   * - Result
     - Fail, setup at WC
     - Pass
     - Fail, setup at WC

``tk_core`` and the first ``tk_subsys`` missed setup at WC on paths from their ports. Every failing path of the first ``tk_subsys`` started at an input, and so did the ten worst of ``tk_core``. In ``tk_core`` they ran from the channel-buffer writes (``rrec_core_wr_row`` and ``rrec_core_wr_data``) into ``u_llrpe.chan_q`` and from the set-image writes (``fset_core_wr_data``) into ``u_crc.u_set.pow_index_q``, and the core needed up to 45 ps more than the receiver's part of 867 ps for the row decode that fans out to the channel buffer. This is why the writes now have the split of the reset and the flush. In the first ``tk_subsys`` the failing paths ran from ``core_out_done_valid[0]`` into the FIFO entries of ``tk_out`` (−8.6 ps) and from the external input ``llr_tuser[7]`` into the window and bank counters of ``tk_llrbuf`` (−4.3 ps). In both blocks placement repaired the paths that miss in the timing report of synthesis.

Layouts of the final RTL made before the port budgets, with port delays taken from the ideal clock at every port (500 and 30 ps), passed with 20.8 ps (``make pnr PNR_BLOCK=tk_core``) and 135.5 ps (``make pnr PNR_BLOCK=tk_subsys``) of setup slack at WC. Those port delays did not compose.

Timing of ``tk_top`` results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tk_top`` meets 600 MHz as assembled from the routed blocks of the final RTL, with no negative slack on any path at either corner (``make pnr-top``). The run took the two layouts of section "Layout results" and ran alone on the machine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - WC
     - BC
   * - Setup, WNS / TNS (worst slack)
     - 0 / 0 ps (63.7 ps)
     - 0 / 0 ps (654.5 ps)
   * - Hold, WNS / TNS (worst slack)
     - 0 / 0 ps (62.1 ps)
     - 0 / 0 ps (27.4 ps)
   * - Worst crossing, ``tk_subsys`` to a core, setup / hold
     - 150.4 ps, the scheduler's turnaround time into the RNTI registers of the core's CRC unit
     - 120.3 ps, set-image write (``write_word_c2`` of ``tk_fset``) into the walk's frozen-map registers
   * - Worst crossing, a core to ``tk_subsys``, setup / hold
     - 271.6 ps, the core's busy flag into the dispatch queue of the scheduler
     - 187.5 ps, the CRC unit's attempt index into the result FIFO of ``tk_out``
   * - Reset from the subsystem's synchronizer into each core, recovery / removal
     - 175.9 ps
     - 172.4 ps

The two cores give the same reset figures, and the table gives the lower crossing figure of the two cores. The timer left 4,586 drivers without parasitics, the top-level nets between the blocks, which the wire allowance of 100 ps covers. The timer ran 2,575 s, and the whole target 43.0 min with a peak of 15.9 GB. On the layouts before the fixes of design review rows RE-1, RE-2, RE-5 and RE-6 the same target passed with 33.3 ps of setup slack at WC and 26.8 ps of hold slack at BC in 40.7 min and 16.6 GB.

``tk_top`` with the clock gates, timed from the layouts of section "Layouts with the clock gates" (the second layout of ``tk_core``, which misses its own budget by 23.6 ps, and the passing layout of ``tk_subsys``), meets 600 MHz with no negative slack at either corner (``make pnr-top``). The timer reads the clock trees of both blocks as routed, so the crossings see the real difference of their insertion delays.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure, with the clock gates
     - WC
     - BC
   * - Setup, WNS / TNS (worst slack)
     - 0 / 0 ps (24.6 ps)
     - 0 / 0 ps (662.7 ps)
   * - Hold, WNS / TNS (worst slack)
     - 0 / 0 ps (73.2 ps)
     - 0 / 0 ps (28.1 ps)
   * - Worst crossing, ``tk_subsys`` to a core, setup / hold
     - 24.6 ps, set-image write valid (``write_valid_c2`` of ``tk_fset``) into the CRC unit's mark register
     - 142.7 ps, set-image write into the CRC unit's power index register
   * - Worst crossing, a core to ``tk_subsys``, setup / hold
     - 335.5 ps, the core's busy flag into the set-load state of dispatch
     - 189.4 ps, the CRC unit's carrier into the result FIFO of ``tk_out``
   * - Attempt-pending flag into the core and path gates, setup / hold
     - 554.6 ps
     - 235.7 ps
   * - Gate test bit into every gate, setup / hold
     - 202.3 ps
     - 176.5 ps
   * - Clock-gating checks of each core, setup / hold
     - 132.1 ps
     - 176.5 ps
   * - Reset into each core, recovery / removal
     - 162.2 ps
     - 212.8 ps

The table gives the lower figure of the two cores. The timer left 4,645 drivers without parasitics, the top-level nets between the blocks, which the wire allowance covers. It ran 2,618 s, and the whole target 43.7 min with a peak of 21.1 GB, alone on the machine.

``tk_top`` timed from the layouts of section "Layouts on the corrected port budgets" (``tk_core`` 2 and ``tk_subsys`` 5) misses setup at WC by 18.6 ps (TNS −63.2 ps), on two paths from the set-image write data of ``tk_fset`` into the power index register of each core's CRC unit (``make pnr-top``). Every other check is met. The path runs through the core's set-table logic after the port, so it is the path on which both layouts of ``tk_core`` missed their own budget.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure, on the corrected port budgets
     - WC
     - BC
   * - Setup, WNS / TNS (worst slack)
     - −18.6 / −63.2 ps
     - 0 / 0 ps (629.1 ps)
   * - Hold, WNS / TNS (worst slack)
     - 0 / 0 ps (61.5 ps)
     - 0 / 0 ps (26.5 ps)
   * - Worst crossing, ``tk_subsys`` to a core, setup / hold
     - −18.6 ps, set-image write data (``write_word_c2`` of ``tk_fset``) into the CRC unit's power index register
     - 115.6 ps, channel-buffer write data into the core's write register
   * - Worst crossing, a core to ``tk_subsys``, setup / hold
     - 296.2 ps, the CRC unit's done flag into the result FIFO of ``tk_out``
     - 210.7 ps, the CRC unit's carrier into the result FIFO of ``tk_out``
   * - Attempt-pending flag into the core and path gates, setup / hold
     - 510.8 ps
     - 298.2 ps
   * - Gate test bit into every gate, setup / hold
     - 266.4 ps
     - 178.9 ps
   * - Clock-gating checks of each core, setup / hold
     - 105.1 ps
     - 178.9 ps
   * - Reset into each core, recovery / removal
     - 83.8 ps
     - 267.2 ps

The table gives the lower figure of the two cores. The timer left 4,626 drivers without parasitics, the top-level nets between the blocks, which the wire allowance covers. It ran 1,339 s, and the whole target 22.4 min with a peak of 20.1 GB, alone on the machine.

Two earlier runs of ``make pnr-top`` gave no slack. The first, on the ``tk_subsys`` layout of the RTL before the scheduler's rework, was stopped before its reports. The second, on the earlier layouts of the final RTL, was ended by the kernel at 10.1 GB when the shared machine ran out of memory with the CI checks running beside it.

Equivalence and gate-level simulation
-------------------------------------

Two checks compare the netlists with the RTL. An equivalence proof shows that a netlist of synthesis or of the layout computes what its RTL computes on every cycle, and gate-level simulation runs the synthesized ``tk_top`` through a short test against the reference model. Both run outside CI. The tools are listed in the Tools page.

Equivalence check
~~~~~~~~~~~~~~~~~

You run the proofs from the repository root::

  make eqcheck                                  # tk_core and tk_subsys
  make eqcheck EQ_TOPS=tk_core                  # one block
  make eqcheck EQ_TOPS=tk_core EQ_SPLIT_UNITS=  # no unit of tk_core split
  make eqcheck EQ_TOPS="tk_regs tk_out"         # single units, each synthesized alone
  make eqcheck-routed ROUTED_AGAINST=synth ROUTED_CORE=PATH ROUTED_SUBSYS=PATH
  make eqcheck-routed ROUTED_CORE=PATH          # against the RTL
  make eqcheck-gates                            # tk_core, gates forced open against gates working

A routed block is tied to its RTL by a chain of proofs, each of which must pass on its own. The links meet at the synthesis netlist that the layout started from, ``build/synth/<block>/<block>.v``, which ``make pnr`` writes with the units kept as modules with the ports of the RTL (section "Running the layout").

The chain of ``tk_subsys`` has eight links:

1. Each of the six units (``tk_regs``, ``tk_llrbuf``, ``tk_rrec``, ``tk_fset``, ``tk_sched``, ``tk_out``) is proved as a module of the block netlist against its RTL module.
2. The block netlist is proved against the RTL with the six units as black boxes on both sides, compared at their pins like the macros. This link covers the wiring between the units and the reset synchronizer ``tk_rst_sync``.
3. The routed netlist (the flow's ``6_final.v``) is proved against the ``1_2_yosys.v`` beside it with ``make eqcheck-routed ROUTED_AGAINST=synth``, register by register, with every register paired to its namesake.

The chain of ``tk_core`` has the same form, but two of its units take two links each, so it has nine links:

1. ``tk_walk``, ``tk_psum`` and ``tk_sort`` are proved as modules of the block netlist against their RTL modules.
2. ``tk_llrpe`` and ``tk_crc`` (the units in ``EQ_SPLIT_UNITS``) are each synthesized alone with the same script and constraints and with their own stages, into ``build/synth/<unit>/``. The link ``tk_core.<unit>.rtl`` proves that unit netlist against the RTL module, guided by those stages.
3. The link ``tk_core.<unit>.net`` proves the module of the block netlist against the unit netlist, register by register, with every register paired to its namesake.
4. The block netlist is proved against the RTL with the five units as black boxes.
5. The routed netlist is proved against its ``1_2_yosys.v`` as for ``tk_subsys``.

The split is needed because the checker is guided by the inner stages of synthesis, and the stages of a block have the whole block as their top. The checker cannot use them for one unit of the block, so it leaves them out and searches the unit without guidance. That was enough for the three smaller units of ``tk_core``, but not for ``tk_llrpe`` (255,728 cells) or ``tk_crc`` (116,669 cells), which gave no answer (section "Earlier results"). A unit synthesized alone has stages with the unit as their top, which guide the proof of its own netlist. The netlist-to-netlist link then needs no stages, because it compares the logic between paired registers. The two links add up to a proof of the block's module against the RTL, because the second one is strict. Every state of the module is a state of the unit netlist with the same value in each register, and the first link shows that every power-up state of the unit netlist acts like some power-up state of the RTL.

The second link can pass only when both syntheses named the registers alike and made the same choices where the RTL leaves a value open. Note that a proof against another netlist, unlike a proof against the RTL, does not let such a value pass, because it tries register states that the design never reaches. ``tk_crc`` reads past the end of two arrays (the 12-entry flip-flop memory of ``tk_crc_set``, read with a 4-bit address, and ``win_decided_q`` at an index above 163). ``tk_walk`` reads past the end of four arrays, and its split chain passed as a check of the flow, with all 5,283 registers paired under the same names. If the second link fails on a unit, name the unit in ``EQ_HINTED_UNITS``. The block's module is then proved directly against the RTL in one link (``tk_core.<unit>.hints``), with the stages of the unit's own synthesis as hints, which does not depend on those choices::

  make eqcheck EQ_TOPS=tk_core EQ_HINTED_UNITS=tk_crc

On ``tk_walk`` the checker followed the unit's stages to the block's module. The checker believes nothing in the hints, so this proof is as strong as one without them.

``make eqcheck`` synthesizes a block again when its netlist is missing, has no stages folder beside it, or kept other modules than the target expects (``keep.txt``), so after ``make pnr`` it proves the netlist of the layout as it stands. It synthesizes a unit of ``EQ_SPLIT_UNITS`` alone under the same rule. Delete ``build/synth/<top>`` and ``build/synth/<unit>`` after an RTL change, because a netlist that is present is proved as it stands. A unit named alone in ``EQ_TOPS`` is synthesized flat and proved whole. The proof script reads only the named module, and the modules below it, from a netlist that holds more, so a unit is proved without the rest of the block.

Without ``ROUTED_AGAINST=synth``, ``make eqcheck-routed`` proves a routed netlist against the RTL, with the stages as hints. Units of ``tk_subsys`` that it holds as modules are then proved alone and boxed in the proof of the subsystem, and the checker refuses a unit whose ports the layout has changed. You can name one block or both. A block whose netlist is not named is listed as not run and counted as skipped, a named netlist that is missing fails, and the target fails when no netlist is named. The work folder of each proof is ``build/eqcheck/<name>/``. Every result line gives the run time and the checker's peak memory, and a proof that was given stages says whether the checker used them. A pass whose report cannot be read fails. ``make eqcheck`` counts every link and ends with a line ``N passed, N failed``, and ``make eqcheck-routed`` ends with ``N passed, N failed, N skipped``. A link that cannot run, because its synthesis failed, counts as failed.

A routed netlist holds more cells than the synthesized one. Tie cells, clock-tree buffers, hold buffers and resized gates are library cells with a function, so they stay in the proof like any other gate. Tap, fill and decap cells have no logic pins and no Liberty view and cannot change a value. The flow writes ``6_final.v`` without them, and the job drops them by name in case a netlist still holds some. The result line names the cells dropped and counts the instances.

A proof passes only when the checker finds the two designs equal. A difference, no answer within the budget (``EQCHECK_BUDGET_S``, 3,600 s by default), or a refused input fails it. What a pass states:

* Every power-up state of the netlist behaves, at every output and on every cycle, like some power-up state of the RTL. Against the RTL, registers are matched freely, so moved or merged registers are allowed. Against a netlist, every register is paired by name, and the result line counts the registers paired and left unpaired.
* The memory macros are black boxes in both designs and are compared at their pins.
* Where the RTL gives x (a read past the end of an array, or a value that it leaves open), any value of the netlist is accepted, and the pass line says so. The RTL of ``tk_core``, ``tk_subsys``, ``tk_walk``, ``tk_sort``, ``tk_crc``, ``tk_fset``, ``tk_sched``, ``tk_regs`` and ``tk_out`` holds such x, and the target prints each finding with the result. A proof against a netlist has no x to judge. Seven of these findings are reads past the end of an array, and none of them reaches a result. In ``tk_walk`` the child and parent lookups stay in range because an ``F`` or ``G`` step never runs at stage 0 and no node is left from the root. In ``tk_regs`` the old candidate is read for the blind count only when the written word lies inside the candidate table. In ``tk_crc`` the column banks are read at a row clamped to the last row of the slot, and the result bits of message indices from ``K`` upward read stale inverted marks that the ``m < K`` term forces to 0. The other x of the reference are defaults of branches that hold their register, and reads behind a range test in the RTL (``tk_fset_marks``, ``tk_sched_dispatch``). The bound checkers assert each of these conditions where the value is used, so a simulation fails if a change to the RTL lets such a value reach a register.
* Glitches and clock crossings are not judged. The block has one clock.
* The clock gates of the RTL are library cells in the reference as in the netlist, and the checker pairs them like any other cell. The inputs of paired gates must agree.
* A unit of ``tk_core`` takes the gated clocks of the core (``clk_core`` and every bit of ``clk_path``) at its ports beside ``clk``. The proof lists each of them as a clock, and because the checker cannot relate clocks that enter at separate ports, the check for pulses on clocks and clears is off in the proof of such a unit against the RTL, and the pass line says so. Those gates are in the block's own netlist, which is proved with the units boxed and the check on.
* The check for pulses on clocks and clears is on in every proof of the chains above. It is off only when ``tk_subsys`` is proved whole against the RTL, because the subsystem clears its registers from its own reset synchronizer, and with the check on the checker found no partner in the RTL for the synchronizer's flip-flop and gave no answer.

``make eqcheck-gates`` proves that the clock gates of ``tk_core`` only remove edges in which every flip-flop behind them holds its value (design review row CG-1). It runs on the synthesis netlist of ``tk_core`` that the layout starts from, in two kinds of link:

1. Each unit that holds gates of its own (``tk_walk``, ``tk_llrpe``, ``tk_psum``, ``tk_sort``, ``tk_crc``) is proved with ``core_gate_test`` tied to 1 against the same module with it tied to 0 (``tk_core.<unit>.gates``). The unit's gated clock inputs (``clk_core``, ``clk_path``) are driven from ``clk`` in both designs, as if the core and path gates were open, so this link covers the write-group gates of the unit.
2. The whole core is proved with ``regs_core_gate_test`` tied to 1 against the same netlist with it tied to 0 (``tk_core.gates``). This link covers every gate, the core and path gates included.

The checker reads each gate as the enable of its flip-flops. Both designs start from two cycles of reset, because a gate may close on a state that only an unreset design can hold, and every register that the reset leaves unset powers up alike in both, since the two designs stand for one chip with the test bit set either way. A pass therefore covers every state that the reset reaches. A unit without a gate, or a netlist in which the units are not modules (a routed one), leaves out the first kind of link and prints why. ``GATES_NETLIST`` names another netlist of ``tk_core``. The target ends with ``N passed, N failed``.

The block is proved as its two parts. ``tk_top`` (1.1 M cells) is ``tk_subsys`` and two instances of ``tk_core`` with no logic of its own. The flat proof of ``tk_core`` alone took 2,569 s on the earlier RTL and gave no answer on the final RTL (section "Earlier results"), so ``tk_top`` was not tried as one netlist. The wires between the parts inside ``tk_top`` are covered by the gate-level runs only.

The links of both chains on the layouts of the final RTL with the units kept are listed below. The synthesis of a split unit is listed too, because ``make eqcheck`` runs it. ``make eqcheck EQ_TOPS=tk_core EQCHECK_MEM_GB=18`` ran every link of ``tk_core`` in 8.3 minutes alone on the machine, the two unit syntheses included, and ended with 8 passed, 0 failed.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 12 12

   * - Link
     - Command
     - Result
     - Run time
     - Peak memory
   * - ``tk_walk`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, x as don't care
     - 47 s
     - 0.6 GB
   * - ``tk_llrpe`` synthesized alone with its stages
     - ``make eqcheck EQ_TOPS=tk_core``
     - 259,222 cells (255,728 in the ``tk_core`` netlist), 47,086 registers
     - in the run
     - not measured
   * - ``tk_core.tk_llrpe.rtl``: the ``tk_llrpe`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, the stages used
     - 179 s
     - 4.2 GB
   * - ``tk_core.tk_llrpe.net``: ``tk_llrpe`` in the ``tk_core`` netlist against the ``tk_llrpe`` netlist
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, 47,086 registers paired, none renamed or unpaired
     - 17 s
     - 1.3 GB
   * - ``tk_psum`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal
     - 31 s
     - 0.9 GB
   * - ``tk_sort`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, x as don't care
     - 8 s
     - 0.5 GB
   * - ``tk_crc`` synthesized alone with its stages
     - ``make eqcheck EQ_TOPS=tk_core``
     - 117,900 cells (116,669 in the ``tk_core`` netlist), 15,874 registers
     - in the run
     - not measured
   * - ``tk_core.tk_crc.rtl``: the ``tk_crc`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, x as don't care, the stages used
     - 73 s
     - 4.0 GB
   * - ``tk_core.tk_crc.net``: ``tk_crc`` in the ``tk_core`` netlist against the ``tk_crc`` netlist
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal, 15,874 registers paired, none renamed or unpaired
     - 19 s
     - 0.8 GB
   * - ``tk_core`` with the five units boxed against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - equal
     - 1 s
     - 0.1 GB
   * - Routed ``tk_core`` against its ``1_2_yosys.v``, which is the netlist of the rows above
     - ``make eqcheck-routed ROUTED_AGAINST=synth``
     - equal, 75,675 registers paired by name, 81 of the synthesis netlist absent from the routed one
     - 24 s
     - 1.8 GB
   * - ``tk_regs`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 33 s
     - 0.8 GB
   * - ``tk_llrbuf`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 4 s
     - 0.6 GB
   * - ``tk_rrec`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 19 s
     - 0.7 GB
   * - ``tk_fset`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 51 s
     - 0.7 GB
   * - ``tk_sched`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 22 s
     - 0.7 GB
   * - ``tk_out`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 27 s
     - 0.8 GB
   * - ``tk_subsys`` with the six units boxed against the RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 3 s
     - 0.6 GB
   * - Routed ``tk_subsys`` against its ``1_2_yosys.v``, which is the netlist of the rows above
     - ``make eqcheck-routed ROUTED_AGAINST=synth``
     - equal, 42,995 registers paired by name, 215 of the synthesis netlist absent from the routed one, the 11 macros compared at their pins
     - 15 s
     - 0.9 GB

Registers that the routed netlist no longer holds are ones that drive no output, and the proof shows that the outputs do not depend on them. The proofs of ``tk_subsys`` come from one run of ``make eqcheck EQ_TOPS=tk_subsys``, which ended with 7 passed in 2.9 minutes, and its routed netlist from one run of ``make eqcheck-routed ROUTED_AGAINST=synth ROUTED_SUBSYS=PATH`` (1 passed). Both ran beside small test runs, each proof under 1 GB. Both routed netlists were then proved again in one run of ``make eqcheck-routed ROUTED_AGAINST=synth ROUTED_CORE=PATH ROUTED_SUBSYS=PATH``, alone on the machine after the layout of ``tk_core``, which ended with 2 passed in 51 s. The memory of a synthesis is that of the whole run, and that of a proof is the checker's own figure.

Every link of both chains has passed on the final RTL, so each routed block is tied to its RTL. Both syntheses of each split unit named every register alike, and those of ``tk_crc`` made the same choices at its reads past the end of an array. The links of ``tk_llrpe`` and ``tk_crc`` to the RTL need the most memory of the chain. A run of ``tk_core.tk_crc.rtl`` on one checker thread with a memory budget of 3 GB (a job of ``make eqcheck EQ_TOPS=tk_core``) gave no answer after 73 s, because the part of the search that follows the stages ran out of its share of that memory. Give these two links a memory cap (``EQCHECK_MEM_GB``) well above their peaks in the table, and run them with nothing large beside them.

``make eqcheck-routed`` without ``ROUTED_AGAINST=synth``, which proves a routed netlist directly against the RTL, was not run on these layouts, because the chain ties them to the RTL.

The layouts of section "Layouts on the corrected port budgets" were proved in the same chains, alone on the machine. ``make eqcheck EQ_TOPS=tk_subsys`` proved the six units and the wiring of the subsystem's synthesis netlist against the RTL with the corrected register unit, 7 passed in 1.5 min, each proof under 1 GB. ``make eqcheck EQ_TOPS=tk_core EQCHECK_MEM_GB=18`` passed ``tk_llrpe`` (122 s and 4.4 GB against a synthesis of the unit alone from the RTL with the split copy lookup, then 67 s and 1.6 GB into the block's netlist), ``tk_psum``, ``tk_sort``, ``tk_crc`` and the core's wiring, and gave no answer on ``tk_walk`` after 102 s: 7 passed, 1 failed in 6.8 min with a peak of 4.0 GB. ``make eqcheck-routed ROUTED_AGAINST=synth`` proved each routed netlist equal to the netlist its layout started from, which is the one that ``make eqcheck`` proves: ``tk_core`` with 76,222 registers paired in 17 s and 1.8 GB, ``tk_subsys`` with 43,003 paired in 9 s and 0.9 GB.

Earlier results
^^^^^^^^^^^^^^^

The split chain was first tried on ``tk_walk``, as the jobs that ``make eqcheck EQ_TOPS=tk_core`` runs for that unit with the variable in the second column, one at a time. The unit was synthesized on two threads, and each proof ran on one checker thread with a memory budget of 3 GB.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 12 12

   * - Link
     - Command
     - Result
     - Run time
     - Peak memory
   * - ``tk_walk`` synthesized alone with its stages
     - ``make eqcheck EQ_TOPS=tk_core EQ_SPLIT_UNITS=tk_walk``
     - 19,856 cells (19,983 in the ``tk_core`` netlist), the same 5,283 registers
     - 6 s
     - 0.17 GB
   * - ``tk_core.tk_walk.rtl``: the ``tk_walk`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core EQ_SPLIT_UNITS=tk_walk``
     - equal, x as don't care, the stages used
     - 20 s
     - 0.8 GB
   * - ``tk_core.tk_walk.net``: ``tk_walk`` in the ``tk_core`` netlist against the ``tk_walk`` netlist
     - ``make eqcheck EQ_TOPS=tk_core EQ_SPLIT_UNITS=tk_walk``
     - equal, 5,283 registers paired, none renamed or unpaired
     - 11 s
     - 0.4 GB
   * - ``tk_core.tk_walk.hints``: ``tk_walk`` in the ``tk_core`` netlist against the RTL, the unit's stages as hints
     - ``make eqcheck EQ_TOPS=tk_core EQ_HINTED_UNITS=tk_walk``
     - equal, x as don't care, the stages used
     - 54 s
     - 0.7 GB

Before the split, ``tk_llrpe`` and ``tk_crc`` were proved like the other units of ``tk_core``, as modules of the block netlist against the RTL, with the block's stages given as hints and left out by the checker.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 12 12

   * - Link
     - Command
     - Result
     - Run time
     - Peak memory
   * - ``tk_llrpe`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - no answer within the budget, 104 compare points undecided
     - 3,594 s
     - 2.8 GB
   * - ``tk_crc`` in the ``tk_core`` netlist against the RTL, one thread, 6 GB budget
     - ``make eqcheck EQ_TOPS=tk_core``
     - no answer, the memory budget ran out
     - 216 s
     - 5.6 GB
   * - ``tk_crc`` in the ``tk_core`` netlist against the RTL, six threads, 18 GB budget, alone on the machine
     - ``make eqcheck EQ_TOPS=tk_core``
     - no answer, the memory budget ran out
     - 196 s
     - 16.8 GB

The proof of ``tk_llrpe`` ran beside the CI checks, and the first proof of ``tk_crc`` ran beside the other jobs of the target.

The table below comes from the earlier flow, in which ``make eqcheck`` proved ``tk_core`` flat and ``tk_subsys`` unit by unit, and the layouts started from other netlists (section "Layout results"). The run times were measured with three checker threads on a shared machine. Peak memory was not recorded, except where the kernel killed the checker.

.. list-table::
   :header-rows: 1
   :widths: 20 30 20 16 14

   * - Netlist
     - Measured by
     - Result
     - Run time
     - Peak memory
   * - ``tk_core``, synthesized flat, final RTL
     - ``make eqcheck EQ_TOPS=tk_core``
     - not proved, no answer (killed when the machine ran out of memory)
     - killed after 792 s and 1,339 s
     - 13.5 GB and 8.4 GB in use when killed
   * - ``tk_core``, synthesized flat, earlier RTL
     - ``make eqcheck``
     - equal, x as don't care
     - 2,569 s
     - not recorded
   * - ``tk_regs`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 436 s
     - not recorded
   * - ``tk_llrbuf`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 37 s
     - not recorded
   * - ``tk_rrec`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 209 s
     - not recorded
   * - ``tk_fset`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 468 s
     - not recorded
   * - ``tk_sched`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 220 s
     - not recorded
   * - ``tk_out`` in the ``tk_subsys`` netlist, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal, x as don't care
     - 190 s
     - not recorded
   * - ``tk_subsys`` with the six units boxed, final RTL
     - ``make eqcheck EQ_TOPS=tk_subsys``
     - equal
     - 16 s
     - not recorded
   * - ``tk_core``, routed from the flat netlist, final RTL, against that netlist
     - ``make eqcheck-routed ROUTED_CORE=PATH ROUTED_AGAINST=synth``
     - equal, register by register
     - 56 s
     - not recorded
   * - ``tk_subsys``, routed with its units as levels, final RTL, its six units and the units boxed against the RTL
     - ``make eqcheck-routed ROUTED_SUBSYS=PATH``
     - not proved, all seven refused
     - 22 s
     - not recorded

The final RTL of ``tk_core`` is that of commit ``f1b8ad4``, and that of ``tk_subsys`` that of commit ``aef7054``, which holds the region's slot latch, the release of a disabled carrier's open bank, the counter clearing rule and the count of list rejections dropped by a soft reset (design review rows RE-1, RE-2, RE-5 and RE-6). The results above are on that RTL. The paragraphs below are on the ``tk_subsys`` RTL of commit ``523b125``, which differs only in those four fixes. The flat proof of ``tk_core`` gave no answer on the final RTL in three runs, each on the netlist that the earlier layout of ``tk_core`` started from. In the first two the kernel killed the checker when the machine ran out of memory, while simulations, proofs and layouts of other work ran beside it at a load of 30 to 55 on the eight cores. In the first run the part of the search that follows the synthesis stages was killed after about 530 s, and the run that started again without the stages was killed at 792 s. The second run had the checker's memory capped at 10 GB. Its stage-guided part ran out of its share of the time after 960 s, and the run without the stages was killed at 1,339 s. Neither run reached a comparison. A third run, with the memory capped at 12 GB on a quieter machine, ran out of that budget after 465 s. The proof of ``tk_core`` that passed (2,569 s) was made on the earlier RTL.

The routed ``tk_core`` of the earlier flow (``make pnr PNR_BLOCK=tk_core``) held 560,660 cells against 466,522 after synthesis, the difference being tie cells and the buffers of the clock tree, of hold fixing and of timing repair, and the job dropped no cell. Every register was paired to the register of the same name. 72 registers of the PE node (bit 12 of ``order_q`` and the ``rel_q`` and ``rel0_q`` words) are absent from the routed netlist, and the proof shows that no output depends on them. Because its flat synthesis netlist had no proof on the final RTL, the routed core of that flow was not proved equal to the RTL, and the direct proof against the RTL was not run.

``make eqcheck EQ_TOPS=tk_subsys`` passed all seven proofs on the final RTL in 31.5 minutes, of which 4.8 were synthesis, with the machine loaded about four times over its eight cores. On the RTL before the scheduler change the same seven proofs passed in 532 s. Two proofs of ``tk_subsys`` as one flat netlist gave no answer (``make eqcheck``). The first stopped on the pulse check after 1,192 s, and the second, with the check off, was ended from outside after 784 s to free memory for gate-level simulation. The reset synchronizer ``tk_rst_sync`` has no proof of its own, because its synthesis stops on the reset name of the script (it has no ``rst_n`` port), and is covered by the boxed proof of ``tk_subsys``.

The routed ``tk_subsys`` of the earlier flow held the six units as levels whose borders had moved. Its synthesis kept the units without fixed ports, so constants and unread ports were folded across them, and the layout added ports for the nets that it buffered across them (from 101 extra ports in ``tk_rrec`` to 688 in ``tk_sched``). The checker therefore refused every unit against its RTL module, and the boxed proof of the subsystem, before comparing any logic. The layout of the RTL before the scheduler change gave the same result. This led to the present chain, in which the layout starts from the netlist that ``make eqcheck`` proves and the routed netlist is proved against that netlist.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

You run the two simulations one at a time::

  make gls
  make gls-reset

Both run ``build/synth/tk_top/tk_top.v`` (``GLS_NETLIST`` names another netlist) and synthesize ``tk_top`` first when it is missing. The simulator runs the standard cells from the kit's behavioural models with their timing left out, so every cell switches at once, and every value has four states. The clock gates run from the kit's model of the gate cell, whose latch starts at x like every flip-flop, and the project's model of the cell is left out. The memory macros run from the project's models in ``rtl/macros``.

Both runs watch every clock gate. From the fourth rising edge of ``clk`` after ``rst_n`` rises, the latch of each gate and its gated clock must be 0 or 1 on every rising edge of ``clk``, or the simulator reports an error, and the run fails with the count of such reports and the first one. The watch is bound to the gate cells by the run script, so the test modules are unchanged. Each watcher counts itself when it is bound and again at its first check, and eight edges after the reset the run prints how many of the bound gates are checked. The run fails when the netlist holds no gate cell or when a bound gate was never checked. Both runs keep the gates working, and each ends by reading ``CTRL``, whose ``GATES_OPEN`` must be 0. A small design of three gates and a copy with one gate enabled from a flip-flop that the reset never clears showed the watch at work, the first passing with 3 of 3 gates checked and the second failing on the unknown state of that gate. No checker of the RTL is compiled, and the tests read nothing but the ports of ``tk_top``. Results are written to ``build/gls/search/`` and ``build/gls/reset/``.

``make gls`` runs one short blind search and compares every record with the reference model, as the RTL tests do:

1. Carrier 1 is programmed and committed before the first slot start, and one CCE is written with ``llr_tlast``. The list is rejected with ``NO_SLOT`` at its check, and its record must leave on the first free gap ``REJECT_LATENCY`` cycles after the check.
2. In the first slot a region of two CCEs starts a list of two attempts at AL 1 (``N`` = 128, ``L`` = 2, payloads of 36 and 20 bits), each on a noiseless DCI block. Both records must equal the model's (``DETECTED``, payload, RNTI index, metric and decode cycles) and leave on ``D`` and ``D + 5``. ``DEADLINE`` is the model's plan plus 20 cycles.
3. ``RECORD_COUNT``, ``DETECT_COUNT``, ``DECODE_COUNT`` and ``REJECT_COUNT`` are read, and ``irq`` is raised and cleared through ``IRQ_ENABLE`` and ``IRQ_STATUS``.

``make gls-reset`` starts the netlist with every flip-flop and memory word at x. It holds ``rst_n`` low for six cycles with the clock running, every valid low and every ready high, releases it and runs 300 cycles more. On every rising edge after time 0 the outputs ``llr_tready``, ``res_tvalid``, ``res_tlast``, ``irq``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` must be 0 or 1, and all of them must be 0 up to the second cycle after the release (Turku-SCL interface specification, section "Clock and resets"). ``llr_tready`` must be high at the end. The data outputs are logged when they hold x but do not fail the test.

Both runs took the ``tk_top`` netlist that ``make synth SYNTH_TOP=tk_top`` writes from the final RTL (section "Results"), one after the other, alone on the machine. On the ``tk_subsys`` RTL before the fixes of design review rows RE-1, RE-2, RE-5 and RE-6 both had passed too, ``make gls`` in 1,225 s with 16.9 GB and ``make gls-reset`` in 273 s with 14.9 GB. The figures of the table are from ``make gls`` and ``make gls-reset``, and the peak memory is that of the simulator.

.. list-table::
   :header-rows: 1
   :widths: 18 18 30 17 17

   * - Target
     - Cycles
     - Result
     - Run time
     - Peak memory
   * - ``make gls``
     - 1,186
     - pass, the rejection and both records equal to the model, on their cycles
     - 1,394 s, of which 911 s after the reset
     - 17.3 GB
   * - ``make gls-reset``
     - 305 edges
     - pass, no control output x on any edge
     - 250 s, of which 227 s simulating
     - 15.9 GB

These figures are from the RTL of release 1.0. On the current RTL with the clock gates, whose synthesized ``tk_top`` holds 1,117,731 cells, 194,178 registers and 690 gates (``make synth SYNTH_TOP=tk_top``, 2.6 min, 4.6 GB), both runs pass again, alone on the machine, with all 690 gates watched. ``make gls`` ran 1,191 cycles in 672 s with a peak of 17.8 GB, and ``make gls-reset`` checked 305 edges in 75 s with a peak of 15.7 GB and read ``CTRL`` as 0.

On the current RTL, with the split copy lookup of ``tk_llrpe`` and the corrected register unit, the synthesized ``tk_top`` holds 1,120,423 cells, 194,183 registers and 690 gates (``make synth SYNTH_TOP=tk_top``, 1.5 min, 4.4 GB), and both runs pass, alone on the machine, with all 690 gates watched: ``make gls`` ran 1,191 cycles in 349 s with a peak of 17.5 GB, and ``make gls-reset`` checked 305 edges in 41 s with a peak of 15.1 GB and read ``CTRL`` as 0.

The simulator runs the netlist at about 1.3 cycles per second after the reset (``make gls``), and each run needs the memory of the table, so run one simulation at a time with nothing large beside it.

Power
-----

``make power`` reports the power of the routed ``tk_core`` at WC (SS cells, 0.63 V, 100 C) in six runs: an idle core, and decoding at ``L`` = 2 and at ``L`` = 8, each with the gates working and with every gate forced open (``CTRL.GATES_OPEN``). It reads ``6_final.v``, ``6_final.sdc`` and ``6_final.spef`` from the layout of ``tk_core`` in ``build/pnr/`` and runs in ``build/power/`` (``POWER_BUILD``). The router reads the netlist with the WC libraries alone and the parasitics, and reports power with the clock of the constraints (600 MHz). The table in ``build/power/reports/power.txt`` gives, for each run, the dynamic power (internal and switching), the leakage, the total and the share of the nets whose activity comes from the simulation. ``POWER_NETLIST``, ``POWER_SDC`` and ``POWER_SPEF`` name other files, for example a synthesis netlist without parasitics. The constraints and parasitics default to the files beside the netlist, the run fails on a netlist without gate cells, and every report begins with the names of the netlist, constraints and parasitics that it used.

The activity comes from RTL simulations of ``tk_core`` driven by the core testbench's driver (``dv/power/test_power_activity.py``). In the idle run the core stays idle for 2,000 cycles after reset, with no attempt pending and no write. Each decoding run decodes three attempts of the largest code (``N`` = 512, ``K`` = 109, ``E`` = 326, blind mode, no noise) back to back, with each set and channel fill written while the attempt before decodes, and checks every result against the model. Its window runs from the first start handshake to the last done. The simulator dumps every signal, and ``dv/power/vcd_activity.py`` counts, for each bit in the window, its transitions per cycle and the share of time it is 1. The testbench clock is 10 ns, so the counts are taken per cycle and applied at the clock of the constraints.

The netlist is annotated by name. A flip-flop takes the activity of its register bit (its instance name less the cell suffix, with ``/`` read as ``.``), with the duty inverted on a ``QN`` output. Each clock gate's output takes that of the gate model's ``GCLK``, and each input port its own. The router propagates these through the cell functions to the other nets and through the clock tree below each gate. A run fails when its simulation fails or leaves no activity, when under 98% of the flip-flops or not every clock gate and input port find their signal, or when under 10% of the nets are annotated. The flip-flops, gates and ports together make about 16% of the nets of ``tk_core``.

The estimate leaves out these effects:

* Glitches. The RTL has no delays, and the propagated activities treat the inputs of each cell as independent, so neither glitches nor correlations between signals are seen.
* The cost of the subsystem's writes into an idle core. The idle run writes nothing, while in operation an idle core takes the fills of its next attempt.
* Other codes and channels. Smaller codes use fewer stages and shorter walks, and noise changes the selections.
* ``tk_subsys`` and the wires to it.

No routed ``tk_core`` with gates exists yet, so the figures below are those of its synthesis netlist, with its units kept as the layout takes it and without parasitics or clock tree (``make power POWER_NETLIST=<that netlist> POWER_SDC=pnr/tk_core/tk_core.sdc POWER_SPEF=``, 157 s and 1.8 GB peak). The clock power of the tree that the layout adds, which the gates also save, is therefore missing from both columns.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 16 16 14

   * - Run
     - Gates
     - Dynamic (mW)
     - Leakage (mW)
     - Total (mW)
     - Nets annotated
   * - Idle
     - working
     - 0.151
     - 0.929
     - 1.080
     - 15.8 %
   * - Idle
     - held open
     - 52.477
     - 0.915
     - 53.391
     - 15.8 %
   * - Decoding, ``L`` = 2
     - working
     - 11.762
     - 0.900
     - 12.663
     - 15.8 %
   * - Decoding, ``L`` = 2
     - held open
     - 59.305
     - 0.886
     - 60.192
     - 15.8 %
   * - Decoding, ``L`` = 8
     - working
     - 21.339
     - 0.852
     - 22.191
     - 15.8 %
   * - Decoding, ``L`` = 8
     - held open
     - 63.062
     - 0.837
     - 63.899
     - 15.8 %

What has not been run
---------------------

These checks have not been run:

* ``tk_top`` has not been laid out as one design. It is laid out as its two blocks and timed as one design from them (section "Timing of tk_top results").
* No DRC or LVS run beyond the router's own check has been made on the routed blocks.
* The routed netlists have not been simulated at gate level. ``make gls`` and ``make gls-reset`` run the synthesized ``tk_top``.
* On the current RTL with the clock gates and the corrected port budgets, neither block meets its budgets (``tk_core`` misses setup at WC by 55.4 ps at best after two layouts, ``tk_subsys`` hold at BC by 19.8 ps at best after five), ``tk_top`` timed from the routed blocks misses setup at WC by 18.6 ps (section "Layouts on the corrected port budgets"), the proof of the synthesis netlist's ``tk_walk`` against the RTL gives no answer, and ``make power`` has not been run on the routed ``tk_core``. The gate-level runs and the other proofs of the chains pass.
* The proof of the whole ``tk_core`` with its gates forced open (``tk_core.gates``) gave no answer: on the final RTL it ended undecided after 29 s, and on an intermediate state it ran out its budget after up to 1,606 s, so the core and path gates are not proved by equivalence. On the netlist of the final RTL the write-group gates of ``tk_walk`` (32 s), ``tk_llrpe`` (566 s, 3.8 GB), ``tk_psum`` (31 s) and ``tk_crc`` (121 s) were proved (``make eqcheck-gates GATES_NETLIST=...``, 13.3 min in all). ``tk_sort`` holds no gate of its own.
* ``tk_top`` has no equivalence proof as one netlist. The wires between the blocks inside ``tk_top`` are covered by the gate-level runs only.
