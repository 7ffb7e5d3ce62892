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

Synthesis results
-----------------

``tk_top`` is the whole block, the subsystem and two cores (Turku-SCL microarchitecture, section "Block structure"), and ``tk_core`` is one decoder core. Both were synthesized flat from the current RTL, each alone on the machine. The clock is 1,667 ps (600 MHz) in both rows, and the area of ``tk_top`` includes its memory macros.

.. list-table::
   :header-rows: 1
   :widths: 10 20 9 9 7 9 8 8 9 11

   * - Top
     - Measured by
     - Cells
     - Registers
     - Clock gates
     - Area (µm²)
     - WNS (ps)
     - TNS (ps)
     - Estimated slack (ps)
     - Run time, peak memory
   * - ``tk_top``
     - ``make synth``
     - 1,124,431
     - 194,025
     - 690
     - 176,161.6
     - −81.6
     - −5,717.9
     - 53
     - 2.4 min, 4.8 GB
   * - ``tk_core``
     - ``make synth SYNTH_TOP=tk_core``
     - 474,730
     - 75,936
     - 345
     - 66,061.8
     - −177.8
     - −100,875.4
     - 27
     - 1.0 min, 3.0 GB

The worst paths of the timing report are from the copy flags of the node unit of ``tk_llrpe`` into its copy-order registers (−81.6 ps) in ``tk_top``, and from the CRC unit's registered mark slot through its column lookup into its column banks (−177.8 ps) in ``tk_core``. Synthesis figures move by tens of picoseconds on small changes to the RTL, and only placement and routing settle the paths that miss in the timing report. The two blocks are laid out from netlists that keep their units, whose figures are given in section "Layout results".

Layout
------

Two blocks are placed and routed from their synthesis netlists: one decoder core (``tk_core``) and the subsystem of shared units (``tk_subsys``). ``tk_top`` is the subsystem and two cores. It is not laid out as a whole, but it is timed as a whole from the two routed blocks, with allowances for the wires and the clock between them. The layout runs the stock OpenROAD flow for ASAP7 with the router listed in the Tools page, section "Which tool runs each step", on one 600 MHz clock (1,667 ps) at two corners, WC (SS cells, 0.63 V, 100 °C) and BC (FF cells, 0.77 V, 25 °C). Setup and hold are signed off at both. ``make pnr`` runs outside CI.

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

The flow then runs from floorplan to GDS in ``build/pnr/<block>/`` on ``NUM_CORES`` threads (as many as the machine has cores unless set). The layout of ``tk_subsys`` keeps the units as levels of the routed netlist (``u_regs``, ``u_llrbuf``, ``u_rrec``, ``u_fset``, ``u_sched`` and ``u_out``), and the router may add ports to them for the nets that it buffers across a border. The layout of ``tk_core`` is flat. ``pnr/figures.py`` reads the flow's reports, prints the figures with the run time of every stage and judges the block. The target fails when the flow stops, when a log, metric or report that the script reads is missing or holds a line that it cannot parse, and when a block misses a pass criterion. The failing paths are printed with the figures.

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
``reports/asap7/<block>/base/6_drc.rpt``            Violations of the final layout, by the
                                                    router's check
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
     - Square, 45 % of the core area in cells and macros, macros placed by the flow with a 2 µm halo

The macros have one Liberty view, which is used at both corners, and no GDS, so they are empty boxes in the final GDS.

The flow repairs timing for the last time on the global routes, and the detailed routes then take up to 45 ps of the slack that this repair leaves on the paths through the ports between the blocks. Both blocks therefore repair once more after detailed routing, on the extracted wires of the routed block, with margins of 2 ps, and route the changed nets again (the Tools page, section "Place and route"). ``tk_subsys`` also repairs hold to a margin of 40 ps (``HOLD_SLACK_MARGIN`` in ``pnr/tk_subsys/config.mk``), because its ports into the core are held against the core's late clock at BC. ``tk_core`` repairs setup to a margin of 40 ps (``SETUP_SLACK_MARGIN`` in ``pnr/tk_core/config.mk``), because the hold buffers that its input ports need for their minimum delays can share a path with the late start and write strobes. The flow's hold repair keeps its default margin there.

Each block holds its units at full size. ``tk_top`` is the subsystem and two copies of the core, over a million cells in synthesis, so it is not laid out as one design, and the timing of ``tk_top`` (section "Timing of tk_top") takes the routed core for both copies. Every unit of the design is laid out in one of the two blocks.

Constraints and resets
~~~~~~~~~~~~~~~~~~~~~~

Each block has its own constraints, ``pnr/<block>/<block>.sdc``. They read ``syn/tk_top.sdc`` first, so the clock, the setup uncertainty of 50 ps (kept after the clock tree is built), the drive and load of the ports and the reset cuts are those of synthesis. The ports of ``tk_top`` (LLR stream, AXI4-Lite, timebase, results stream, ``irq``) are all on ``tk_subsys`` and keep their 500 ps and 30 ps, taken from the ideal clock at the port. The ports between a core and the subsystem are then given the budgets of ``pnr/budgets.tcl``, described in the next section. Until the clock tree is built, each block expects its own measured insertion delay at WC as the clock's latency, so that its port paths are repaired against the clock that they will see.

Until the clock tree stage, every path into an asynchronous set or reset pin is cut, and so are the paths from ``rst_n``. At the start of the clock tree stage, ``pnr/reset_timing.tcl`` takes back the cut on the asynchronous pins, and the one on ``rst_n`` where the block takes the synchronized reset (``tk_core``, whose ``rst_n`` ends at the clear pin of its retiming flip-flop). By then the design repair of placement has buffered the reset net, and the clock tree is built in the same stage, so recovery and removal are timed and repaired from then on and count in every figure below. In ``tk_subsys`` the paths from ``rst_n`` stay cut, because only the synchronizer takes it, and the synchronized reset ``rst_sync_n`` is timed from the synchronizer's flip-flop to the clear pin of each core's retiming flip-flop like any other crossing.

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

The channel-buffer writes (``rrec_core_wr_*``), the set-image writes (``fset_core_wr_*``) and every output of the core leave a flip-flop. The reset leaves the subsystem's reset synchronizer, and the flush is the AND of two flip-flops in two units of the subsystem (``hold_armed`` of ``tk_regs`` and the idle flag of ``tk_out``), so its driver's part also holds one gate and the wire between the two units. ``tk_rrec`` registers its write port, and ``tk_fset`` drives its own from its last write stage. The driver's part of these crossings holds little more than the clock-to-output delay and the wire to the port, and the receiver gets the larger share. The flush fans out to every register of the core, the reset only to the core's retiming flip-flop, and the core's outputs enter the scheduler's start decision and the result FIFO of ``tk_out``.

In the core, the channel-buffer row is decoded into the row enables of the channel buffers before their register. The set-image address is decoded into the enables of the set registers of the walk and the CRC unit and of their clock gates, and a gate's enable is checked at its clock pin, ahead of the registers' clock. The channel-buffer data goes straight into a register. The set-image data goes straight into the set registers of the walk and of the CRC unit, which looks up the CRC columns of a word in the cycle after its write, and it also feeds the walk's first-column lookup, which takes a word written in the cycle of a start. The writes give the core 40 ps more than the flush.

The reset leaves the synchronizer at the root of the subsystem's own reset tree and reaches its port through that tree, so it gives the subsystem 120 ps more than the writes. The start strobe is formed from the scheduler's fill state and one compare with the cycle counter, and it loads the attempt state and the next-operation decodes of every unit of the core, so it gives the core 70 ps of the 640 ps that the job word leaves its driver. The attempt-pending flag and the gate test bit each leave a flip-flop of their own and end at clock-gate enables. A gate's enable is checked at the gate's clock pin, which the clock reaches earlier than the registers below it, and the test bit fans out to every gate of the core, so the core's part of these two crossings is 60 ps larger than that of the writes.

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

The insertion delays are the first and last clock arrivals at a register in each routed block, which ``make pnr`` prints with the figures. ``pnr/budgets.tcl`` holds ``tk_core`` 536 to 640 ps at WC and 300 to 382 ps at BC, and ``tk_subsys`` 311 to 349 ps at WC and 182 to 211 ps at BC. These were measured on layouts of an earlier RTL with the clock gates, and the current layouts print their own (section "Layout results"). The file refuses, with an error that names the port, any crossing whose sum exceeds its limit. The check runs whenever a block's constraints or the timing of ``tk_top`` read the file, and ``tclsh pnr/budgets.tcl`` runs it alone. When you take the insertion delays of a new layout into the file, run the check again before the next layout, and move the parts of a crossing that it refuses. With the figures of the current layouts (562.6 to 664.2 ps at WC in the core, 283.9 ps the subsystem's earliest), each crossing out of a core sums to 1,934.2 ps against a limit of 1,900.9 ps, so the file would refuse those crossings by 33.3 ps, and every crossing into a core stays within its limit. The timing of ``tk_top`` from the routed blocks, which signs off the crossings, meets them with 221.4 ps of setup slack (section "Timing of tk_top results"). No layout has been run on budgets from the current figures.

Pass criteria
~~~~~~~~~~~~~

A block passes when, at the clock of 1,667 ps and with the port delays of its constraints:

* every net is routed,
* the router leaves no DRC violation, counted at the end of detailed routing and again by the router's check of the final layout, because the repair on the routed wires routes its changes after the first count,
* the worst setup slack and the worst hold slack are zero or more at WC and at BC,
* the worst clock-gating check is met for setup and for hold at WC and at BC, and
* ``tk_core`` holds at least one clock gate.

A slack is written to 0.1 ps, and one written as -0.0 counts as a miss. When a block misses, the failure line names every criterion that it misses, with the corner and the margin, and the worst path of a clock-gating miss. The clock-gating checks are part of the worst slack of their corner too, but ``pnr/final_figures.tcl`` writes them apart (lines ``gating``, with the number of gates and the worst path), and ``pnr/figures.py`` fails when a corner or check has no such line. Both blocks bar the platform's list of cells less ``ICG*`` (``DONT_USE_CELLS`` in ``pnr/<block>/config.mk``), so that the layout can size the gates and build the clock tree through them, and ``make pnr`` refuses a configuration that still bars them. The worst gating paths of each block are written in full to ``6_gating_WC_setup.rpt`` and ``6_gating_BC_hold.rpt`` beside ``6_figures.rpt``.

Timing of ``tk_top``
~~~~~~~~~~~~~~~~~~~~

After both blocks, ``make pnr`` times ``tk_top`` as one design, and ``make pnr-top`` does the same alone from the layouts in ``build/pnr/``. A netlist of ``tk_top`` is written from its RTL with ``tk_core`` and ``tk_subsys`` as black boxes, and the timer links it with the routed netlists of the subsystem and of the core. The core's netlist serves both positions (``g_core[0].u_core`` and ``g_core[1].u_core``), and each instance takes the parasitics of its routed block. The libraries are those of the layout, SS cells at WC and FF cells at BC, with the macros' one view at both.

The ports of ``tk_top`` keep the constraints of ``syn/tk_top.sdc``. The clock of the port ``clk`` reaches the subsystem, and each core is given a clock of its own at its clock pin, with the same period and edges. Each clock is propagated through its own block's tree, so every register sees the insertion delay of its routed block. The paths between a core and the subsystem are the only paths between two of these clocks, and they alone carry the allowances, as inter-clock uncertainty:

* setup, 200 ps: the uncertainty of 50 ps, the top-level wire of 100 ps and the clock allowance of 50 ps,
* hold, 50 ps: the clock allowance, the wire counted as none.

An annotated delay on the crossing nets would replace the routed wires of both blocks on those nets, and a latency on one block's clock would help the paths in one direction by as much as it hurts the other, so neither is used. The top-level nets have no parasitics of their own, because the wire allowance stands for them.

The reset is timed from the synchronizer's flip-flop in ``u_subsys`` into the clear pin of each core's retiming flip-flop, recovery and removal at both corners, like any other crossing. The raw ``rst_n`` keeps its cut.

``tk_top`` passes when no path has negative setup or hold slack at WC or at BC, and the worst clock-gating check of each core is met for setup and for hold at both corners. ``pnr/top_figures.py`` prints the slack of both corners, the clock-gating checks of each core and the five worst crossing paths of each direction, setup at WC and hold at BC. The directions are core 0 to the subsystem, the subsystem to core 0, the reset into core 0 (every path through the core's ``rst_n`` pin, so recovery and removal), the attempt-pending flag into core 0 (``sched_core_pending``), the gate test bit into core 0 (``regs_core_gate_test``), and the same five for core 1. The reset is listed apart, because the data crossings would crowd it out of the five worst paths into the core, and the two gating inputs are listed apart for the same reason. With the timing models the clock-gating checks are inside the models, so they are judged in each block's layout only. The script also prints the run time and the peak memory of the timer. It fails on a missing report, a report without a slack line, a line that it cannot parse, a corner or check without its slack or clock-gating line, a direction without a path, and negative slack. The failure line names every miss. The run leaves these files in ``build/pnr/tk_top/``:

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

Both blocks and the timing of ``tk_top`` were run by one plain ``make pnr`` from a clean checkout of the current RTL, each block from its netlist with the units kept and against the budgets of ``pnr/budgets.tcl``, alone on the machine on its eight cores. The RTL has not changed since, only the bound checkers, the tests and the documents, which synthesis does not read. The clock is 1,667 ps (600 MHz) in every figure. A WNS of 0 means that every path meets, and the worst slack is given beside it.

Both blocks meet every criterion. The closest paths of ``tk_core`` are its outputs to ``tk_subsys`` (31.7 ps, the CRC unit's done flag) for setup at WC and the channel write register into a channel row (26.7 ps) for hold at BC. Those of ``tk_subsys`` are its ports into the cores, a set-image address (2.9 ps, setup at WC) and a channel write strobe (2.2 ps, hold at BC), which the repair on the routed wires brings just above its margin. The reset tree of the core starts at its retiming flip-flop, with 354.4 ps of recovery slack at WC and 120.6 ps of removal slack at BC.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure (``make pnr``)
     - ``tk_core``
     - ``tk_subsys``
   * - Synthesis with the units kept, WNS / estimated slack
     - −251.8 ps / −4 ps
     - −402.9 ps / −65 ps
   * - Die area, cell area with macros, utilization
     - 122,862 µm², 76,702 µm², 64.0 %
     - 102,793 µm², 48,614 µm², 48.5 %
   * - Standard cells (taps included, fillers not)
     - 601,625, with 345 clock gates, no macro
     - 229,560 and 11 macros, no clock gate
   * - Setup at WC, WNS / TNS (worst slack)
     - 0 / 0 ps (31.7 ps)
     - 0 / 0 ps (2.9 ps)
   * - Hold at WC, WNS / TNS (worst slack)
     - 0 / 0 ps (65.5 ps)
     - 0 / 0 ps (77.9 ps)
   * - Setup at BC, WNS / TNS (worst slack)
     - 0 / 0 ps (369.8 ps)
     - 0 / 0 ps (331.6 ps)
   * - Hold at BC, WNS / TNS (worst slack)
     - 0 / 0 ps (26.7 ps)
     - 0 / 0 ps (2.2 ps)
   * - Clock-gating checks, worst slack of setup and hold at WC, and at BC
     - 162.5 and 194.4 ps, 476.1 and 189.9 ps
     - no gate
   * - Clock insertion delay, first to last register
     - 562.6 to 664.2 ps at WC, 317.9 to 390.4 ps at BC
     - 283.9 to 342.1 ps at WC, 170.8 to 209.0 ps at BC
   * - Unrouted nets, router DRC violations after routing and in the final layout
     - 0, 0 and 0
     - 0, 0 and 0
   * - Run time of the flow's stages (clock tree)
     - 26.6 min (16.6 min)
     - 4.5 min (1.3 min)
   * - Result
     - Pass
     - Pass

The whole ``make pnr`` ran 67.5 min, synthesis of both blocks and the timing of ``tk_top`` included, with a peak of 21.2 GB in use on the machine, set by the timing of ``tk_top``. ``make synth`` before it ran 2.4 min with a peak of 4.8 GB.

Timing of ``tk_top`` results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tk_top`` was timed from the two layouts of section "Layout results" by the same ``make pnr``. The table gives the lower figure of the two cores. Every check is met, so ``tk_top`` meets 600 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make pnr``)
     - WC
     - BC
   * - Setup, WNS / TNS (worst slack)
     - 0 / 0 ps (11.6 ps)
     - 0 / 0 ps (629.1 ps)
   * - Hold, WNS / TNS (worst slack)
     - 0 / 0 ps (65.4 ps)
     - 0 / 0 ps (26.9 ps)
   * - Worst crossing, ``tk_subsys`` to a core, setup / hold
     - 142.9 ps, a set-image word into the CRC unit's mark register
     - 145.8 ps, the settings hold flag of ``tk_regs`` into the CRC unit's relative-metric register
   * - Worst crossing, a core to ``tk_subsys``, setup / hold
     - 221.4 ps, the CRC unit's done flag into the result FIFO of ``tk_out``
     - 248.2 ps, the CRC unit's carrier into the result FIFO of ``tk_out``
   * - Attempt-pending flag into a core, setup / hold
     - 312.6 ps, into the CRC unit's early-termination bit
     - 166.8 ps, into the CRC unit's RNTIs
   * - Gate test bit into every gate, setup / hold
     - 148.6 ps
     - 258.9 ps
   * - Clock-gating checks of each core, setup / hold
     - 148.6 ps / 393.6 ps
     - 824.6 ps / 187.6 ps
   * - Reset into each core's retiming flip-flop, recovery / removal
     - 649.9 ps
     - 288.2 ps

The timer left 5,012 drivers without parasitics (``annotation.rpt``), the top-level nets that the wire allowance stands for. The timer ran 2,001 s with a peak of 20.15 GB by its own count, and its step of ``make pnr`` 2,003 s. The verdict of ``pnr/top_figures.py`` is a pass.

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
2. The block netlist is proved against the RTL with the six units as black boxes on both sides, compared at their pins like the macros. This link covers the wiring between the units and the reset synchronizer ``tk_rst_sync``, which has no proof of its own.
3. The routed netlist (the flow's ``6_final.v``) is proved against the ``1_2_yosys.v`` beside it with ``make eqcheck-routed ROUTED_AGAINST=synth``, register by register, with every register paired to its namesake.

The chain of ``tk_core`` has the same form, but two of its units take two links each, so it has nine links:

1. ``tk_psum`` and ``tk_sort`` are proved as modules of the block netlist against their RTL modules, and so is ``tk_walk`` (the unit in ``EQ_HINTED_UNITS``), with the stages of its own synthesis as hints (``tk_core.tk_walk.hints``).
2. ``tk_llrpe`` and ``tk_crc`` (the units in ``EQ_SPLIT_UNITS``) are each synthesized alone with the same script and constraints and with their own stages, into ``build/synth/<unit>/``. The link ``tk_core.<unit>.rtl`` proves that unit netlist against the RTL module, guided by those stages.
3. The link ``tk_core.<unit>.net`` proves the module of the block netlist against the unit netlist, register by register, with every register paired to its namesake.
4. The block netlist is proved against the RTL with the five units as black boxes.
5. The routed netlist is proved against its ``1_2_yosys.v`` as for ``tk_subsys``.

The split is needed because the checker is guided by the inner stages of synthesis, and the stages of a block have the whole block as their top. The checker cannot use them for one unit of the block, so it leaves them out and searches the unit without guidance, which gives no answer on units as large as ``tk_llrpe`` and ``tk_crc``. A unit synthesized alone has stages with the unit as their top, which guide the proof of its own netlist. The netlist-to-netlist link then needs no stages, because it compares the logic between paired registers. The two links add up to a proof of the block's module against the RTL, because the second one is strict. Every state of the module is a state of the unit netlist with the same value in each register, and the first link shows that every power-up state of the unit netlist acts like some power-up state of the RTL.

The second link can pass only when both syntheses named the registers alike and made the same choices where the RTL leaves a value open. Note that a proof against another netlist, unlike a proof against the RTL, does not let such a value pass, because it tries register states that the design never reaches. ``tk_crc`` reads past the end of two arrays (the 12-entry flip-flop memory of ``tk_crc_set``, read with a 4-bit address, and ``win_decided_q`` at an index above 163), and ``tk_walk`` past the end of four. If the second link fails on a unit, or a unit proved in one link gives no answer, name the unit in ``EQ_HINTED_UNITS``. The block's module is then proved directly against the RTL in one link (``tk_core.<unit>.hints``), with the stages of the unit's own synthesis as hints, which does not depend on those choices::

  make eqcheck EQ_TOPS=tk_core EQ_HINTED_UNITS=tk_crc

The checker believes nothing in the hints, so this proof is as strong as one without them.

``make eqcheck`` synthesizes a block again when its netlist is missing, has no stages folder beside it, or kept other modules than the target expects (``keep.txt``), so after ``make pnr`` it proves the netlist of the layout as it stands. It synthesizes a unit of ``EQ_SPLIT_UNITS`` alone under the same rule. Delete ``build/synth/<top>`` and ``build/synth/<unit>`` after an RTL change, because a netlist that is present is proved as it stands. A unit named alone in ``EQ_TOPS`` is synthesized flat and proved whole. The proof script reads only the named module, and the modules below it, from a netlist that holds more, so a unit is proved without the rest of the block.

Without ``ROUTED_AGAINST=synth``, ``make eqcheck-routed`` proves a routed netlist against the RTL, with the stages as hints. Units of ``tk_subsys`` that it holds as modules are then proved alone and boxed in the proof of the subsystem, and the checker refuses a unit whose ports the layout has changed. You can name one block or both. A block whose netlist is not named is listed as not run and counted as skipped, a named netlist that is missing fails, and the target fails when no netlist is named. The work folder of each proof is ``build/eqcheck/<name>/``. Every result line gives the run time and the checker's peak memory, and a proof that was given stages says whether the checker used them. A pass whose report cannot be read fails. ``make eqcheck`` counts every link and ends with a line ``N passed, N failed``, and ``make eqcheck-routed`` ends with ``N passed, N failed, N skipped``. A link that cannot run, because its synthesis failed, counts as failed.

A routed netlist holds more cells than the synthesized one. Tie cells, clock-tree buffers, hold buffers and resized gates are library cells with a function, so they stay in the proof like any other gate. Tap, fill and decap cells have no logic pins and no Liberty view and cannot change a value. The flow writes ``6_final.v`` without them, and the job drops them by name in case a netlist still holds some. The result line names the cells dropped and counts the instances. Registers of the synthesis netlist that the routed one no longer holds are ones that drive no output, and the proof shows that the outputs do not depend on them.

A proof passes only when the checker finds the two designs equal. A difference, no answer within the budget (``EQCHECK_BUDGET_S``, 3,600 s by default), or a refused input fails it. What a pass states:

* Every power-up state of the netlist behaves, at every output and on every cycle, like some power-up state of the RTL. Against the RTL, registers are matched freely, so moved or merged registers are allowed. Against a netlist, every register is paired by name, and the result line counts the registers paired and left unpaired.
* The memory macros are black boxes in both designs and are compared at their pins.
* Where the RTL gives x (a read past the end of an array, or a value that it leaves open), any value of the netlist is accepted, and the pass line says so. The RTL of ``tk_walk``, ``tk_sort``, ``tk_crc``, ``tk_fset``, ``tk_sched``, ``tk_regs`` and ``tk_out`` holds such x, and the target prints each finding with the result. A proof against a netlist has no x to judge. Seven of these findings are reads past the end of an array, and none of them reaches a result. In ``tk_walk`` the child and parent lookups stay in range because an ``F`` or ``G`` step never runs at stage 0 and no node is left from the root. In ``tk_regs`` the old candidate is read for the blind count only when the written word lies inside the candidate table. In ``tk_crc`` the column banks are read at a row clamped to the last row of the slot, and the result bits of message indices from ``K`` upward read stale inverted marks that the ``m < K`` term forces to 0. The other x of the reference are defaults of branches that hold their register, and reads behind a range test in the RTL (``tk_fset_marks``, ``tk_sched_dispatch``). The bound checkers assert each of these conditions where the value is used, so a simulation fails if a change to the RTL lets such a value reach a register.
* Glitches and clock crossings are not judged. The block has one clock.
* The clock gates of the RTL are library cells in the reference as in the netlist, and the checker pairs them like any other cell. The inputs of paired gates must agree.
* A unit of ``tk_core`` takes the gated clocks of the core (``clk_core`` and every bit of ``clk_path``) at its ports beside ``clk``. The proof lists each of them as a clock, and because the checker cannot relate clocks that enter at separate ports, the check for pulses on clocks and clears is off in the proof of such a unit against the RTL, and the pass line says so. Those gates are in the block's own netlist, which is proved with the units boxed, also with the check off (see below).
* The check for pulses on clocks and clears is on in every link of ``tk_subsys``, in the paired link of ``tk_crc`` and in the link of the routed subsystem, and off in every other link of ``tk_core``. Besides the unit links against the RTL above, the target keeps it off in every link of ``tk_core`` and ``tk_llrpe``. The core clears its registers from its retiming flip-flop, for which the checker finds no partner in the RTL with the check on, and the two syntheses of ``tk_llrpe`` gate the data of a path copy in the node unit differently, so the block's module shows pulses that the unit netlist lacks. A proof of ``tk_subsys`` whole against the RTL (``make eqcheck-routed`` against the RTL) also turns it off, because the subsystem's reset synchronizer has no partner there either. No proof therefore checks the clock gates of the core for pulses.

``make eqcheck-gates`` proves that the clock gates of ``tk_core`` only remove edges in which every flip-flop behind them holds its value (design review row CG-1). It runs on the synthesis netlist of ``tk_core`` that the layout starts from, in two kinds of link:

1. Each unit that holds gates of its own (``tk_walk``, ``tk_llrpe``, ``tk_psum``, ``tk_crc``) is proved with ``core_gate_test`` tied to 1 against the same module with it tied to 0 (``tk_core.<unit>.gates``). The unit's gated clock inputs (``clk_core``, ``clk_path``) are driven from ``clk`` in both designs, as if the core and path gates were open, so this link covers the write-group gates of the unit.
2. The whole core is proved with ``regs_core_gate_test`` tied to 1 against the same netlist with it tied to 0 (``tk_core.gates``). This link covers every gate, the core and path gates included.

The checker reads each gate as the enable of its flip-flops. Both designs start from two cycles of reset, because a gate may close on a state that only an unreset design can hold, and every register that the reset leaves unset powers up coupled in both, alike or opposite bit for bit, since the two designs stand for one chip with the test bit set either way. A pass therefore covers every state that the reset reaches. A unit without a gate, or a netlist in which the units are not modules (a routed one), leaves out the first kind of link and prints why. ``GATES_NETLIST`` names another netlist of ``tk_core``. The target ends with ``N passed, N failed``.

``make eqcheck-gates EQCHECK_MEM_GB=12`` was run once on the synthesis netlist of the layouts of section "Layout results", alone on the machine, and ended with 4 passed, 1 failed in 14.0 min with a peak of 4.7 GB. The unit links pass: ``tk_walk`` in 22 s (0.7 GB), ``tk_llrpe`` in 587 s (3.8 GB), ``tk_psum`` in 34 s (1.1 GB) and ``tk_crc`` in 127 s (0.9 GB). ``tk_sort`` holds no gate of its own. The whole-core link ``tk_core.gates`` ended after 45 s with no answer (exit 2), because the checker refused the certificate of its own prover at a loop entry, which says nothing of the designs. It counts as a failure and has not been run again.

The block is proved as its two parts. ``tk_top`` is ``tk_subsys`` and two instances of ``tk_core`` with no logic of its own, and it is not proved as one netlist. The wires between the parts inside ``tk_top`` are covered by the gate-level runs only.

Every link below was run on the current RTL and the layouts of section "Layout results", each target alone on the machine. The synthesis of a split or hinted unit is listed too, because ``make eqcheck`` runs it. The memory of a synthesis is that of the whole run, and that of a proof is the checker's own figure. The run time and memory of a unit synthesis are those that synthesis records for the run (``run.json``). ``make eqcheck EQCHECK_MEM_GB=12`` ended with 15 passed, 0 failed (8 links of ``tk_core`` and 7 of ``tk_subsys``), in 7.8 min with a peak of 5.7 GB on the machine, and ``make eqcheck-routed`` with both routed blocks named and ``ROUTED_AGAINST=synth`` with 2 passed, 0 failed, in 34 s with a peak of 2.3 GB. Each routed block's ``1_2_yosys.v`` is the netlist that ``make eqcheck`` proved. The registers of the synthesis netlist that the routed one does not hold (81 in the core, 215 in the subsystem) drive no output.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 12 12

   * - Link
     - Command
     - Result
     - Run time
     - Peak memory
   * - ``tk_walk`` synthesized alone with its stages
     - ``make eqcheck``
     - 20,390 cells, 5,283 registers
     - 4 s
     - 0.2 GB
   * - ``tk_core.tk_walk.hints``: ``tk_walk`` in the ``tk_core`` netlist against the RTL, its own stages as hints
     - ``make eqcheck``
     - pass
     - 14 s
     - 1.1 GB
   * - ``tk_llrpe`` synthesized alone with its stages
     - ``make eqcheck``
     - 262,036 cells, 47,343 registers
     - 39 s
     - 2.0 GB
   * - ``tk_core.tk_llrpe.rtl``: the ``tk_llrpe`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 149 s
     - 4.5 GB
   * - ``tk_core.tk_llrpe.net``: ``tk_llrpe`` in the ``tk_core`` netlist against the ``tk_llrpe`` netlist
     - ``make eqcheck``
     - pass, registers paired, control rule off
     - 17 s
     - 1.3 GB
   * - ``tk_psum`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 16 s
     - 0.9 GB
   * - ``tk_sort`` in the ``tk_core`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 7 s
     - 0.5 GB
   * - ``tk_crc`` synthesized alone with its stages
     - ``make eqcheck``
     - 118,923 cells, 15,794 registers
     - 20 s
     - 0.9 GB
   * - ``tk_core.tk_crc.rtl``: the ``tk_crc`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 54 s
     - 4.0 GB
   * - ``tk_core.tk_crc.net``: ``tk_crc`` in the ``tk_core`` netlist against the ``tk_crc`` netlist
     - ``make eqcheck``
     - pass, registers paired
     - 13 s
     - 0.8 GB
   * - ``tk_core`` with the five units boxed against the RTL
     - ``make eqcheck``
     - pass, 5 units boxed, control rule off
     - under 1 s
     - 0.1 GB
   * - ``tk_regs`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 20 s
     - 0.8 GB
   * - ``tk_llrbuf`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 2 s
     - 0.6 GB
   * - ``tk_rrec`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 12 s
     - 0.7 GB
   * - ``tk_fset`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 32 s
     - 0.8 GB
   * - ``tk_sched`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 15 s
     - 0.7 GB
   * - ``tk_out`` in the ``tk_subsys`` netlist against the RTL
     - ``make eqcheck``
     - pass
     - 17 s
     - 0.7 GB
   * - ``tk_subsys`` with the six units boxed against the RTL
     - ``make eqcheck``
     - pass
     - 2 s
     - 0.6 GB
   * - Routed ``tk_core`` against its ``1_2_yosys.v``
     - ``make eqcheck-routed ROUTED_AGAINST=synth``
     - pass, 76,207 registers paired
     - 16 s
     - 1.8 GB
   * - Routed ``tk_subsys`` against its ``1_2_yosys.v``
     - ``make eqcheck-routed ROUTED_AGAINST=synth``
     - pass, 43,003 registers paired
     - 10 s
     - 0.9 GB

The links of ``tk_llrpe`` and ``tk_crc`` to the RTL need the most memory of the chain. With too small a memory cap the part of the search that follows the stages runs out of its share and the checker gives no answer, so give these two links a cap (``EQCHECK_MEM_GB``) well above their peaks in the table, and run them with nothing large beside them.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

You run the two simulations one at a time::

  make gls
  make gls-reset

Both run ``build/synth/tk_top/tk_top.v`` (``GLS_NETLIST`` names another netlist) and synthesize ``tk_top`` first when it is missing. The simulator runs the standard cells from the kit's behavioural models with their timing left out, so every cell switches at once, and every value has four states. The clock gates run from the kit's model of the gate cell, whose latch starts at x like every flip-flop, and the project's model of the cell is left out. The memory macros run from the project's models in ``rtl/macros``.

Both runs watch every clock gate. From the fifth rising edge of ``clk`` after ``rst_n`` rises, the latch of each gate and its gated clock must be 0 or 1 on every rising edge of ``clk``, or the simulator reports an error, and the run fails with the count of such reports and the first one. The watch is bound to the gate cells by the run script, so the test modules are unchanged. Each watcher counts itself when it is bound and again at its first check, and eight edges after the reset the run prints how many of the bound gates are checked. The run fails when the netlist holds no gate cell or when a bound gate was never checked. Both runs keep the gates working, and each ends by reading ``CTRL``, whose ``GATES_OPEN`` must be 0. No checker of the RTL is compiled, and the tests read nothing but the ports of ``tk_top``. Results are written to ``build/gls/search/`` and ``build/gls/reset/``.

``make gls`` runs one short blind search and compares every record with the reference model, as the RTL tests do:

1. Carrier 1 is programmed and committed before the first slot start, and one CCE is written with ``llr_tlast``. The list is rejected with ``NO_SLOT`` at its check, and its record must leave on the first free gap ``REJECT_LATENCY`` cycles after the check.
2. In the first slot a region of two CCEs starts a list of two attempts at AL 1 (``N`` = 128, ``L`` = 2, payloads of 36 and 20 bits), each on a noiseless DCI block. Both records must equal the model's (``DETECTED``, payload, RNTI index, metric and decode cycles) and leave on ``D`` and ``D + 5``. ``DEADLINE`` is the model's plan plus 20 cycles.
3. ``RECORD_COUNT``, ``DETECT_COUNT``, ``DECODE_COUNT`` and ``REJECT_COUNT`` are read, and ``irq`` is raised and cleared through ``IRQ_ENABLE`` and ``IRQ_STATUS``.

``make gls-reset`` starts the netlist with every flip-flop and memory word at x. It holds ``rst_n`` low for six cycles with the clock running, every valid low and every ready high, releases it and runs 300 cycles more. On every rising edge after time 0 the outputs ``llr_tready``, ``res_tvalid``, ``res_tlast``, ``irq``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` must be 0 or 1, and all of them must be 0 up to the second cycle after the release (Turku-SCL interface specification, section "Clock and resets"). ``llr_tready`` must be high at the end. The data outputs are logged when they hold x but do not fail the test.

Both runs took the ``tk_top`` netlist that ``make synth`` wrote from the current RTL (section "Synthesis results"), one after the other, alone on the machine. The run time is that of the whole target, the build included, and the peak memory is the most memory in use on the machine while it ran. Run one simulation at a time with nothing large beside it, because each needs the memory of the table.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 24 16 16

   * - Target
     - Cycles
     - Gates watched
     - Result
     - Run time
     - Peak memory
   * - ``make gls``
     - 1,191
     - 690 of 690
     - passes
     - 558 s
     - 18.2 GB
   * - ``make gls-reset``
     - 305 edges
     - 690 of 690
     - passes
     - 72 s
     - 15.9 GB

Power
-----

``make power`` reports the power of the routed ``tk_core`` at WC (SS cells, 0.63 V, 100 C) in six runs: an idle core, and decoding at ``L`` = 2 and at ``L`` = 8, each with the gates working and with every gate forced open (``CTRL.GATES_OPEN``). It reads ``6_final.v``, ``6_final.sdc`` and ``6_final.spef`` from the layout of ``tk_core`` in ``build/pnr/`` and runs in ``build/power/`` (``POWER_BUILD``). The router reads the netlist with the WC libraries alone and the parasitics, and reports power with the clock of the constraints (600 MHz). The table in ``build/power/reports/power.txt`` gives, for each run, the dynamic power (internal and switching), the leakage, the total and the share of the nets whose activity comes from the simulation. ``POWER_NETLIST``, ``POWER_SDC`` and ``POWER_SPEF`` name other files, for example a synthesis netlist without parasitics. The constraints and parasitics default to the files beside the netlist, the run fails on a netlist without gate cells, and every report begins with the names of the netlist, constraints and parasitics that it used.

The activity comes from RTL simulations of ``tk_core`` driven by the core testbench's driver (``dv/power/test_power_activity.py``). In the idle run the core stays idle for 2,000 cycles after reset, with no attempt pending and no write. Each decoding run decodes three attempts of the largest code (``N`` = 512, ``K`` = 109, ``E`` = 326, blind mode, no noise) back to back, with each set and channel fill written while the attempt before decodes, and checks every result against the model. Its window runs from the first start handshake to the last done. The simulator dumps every signal, and ``dv/power/vcd_activity.py`` counts, for each bit in the window, its transitions per cycle and the share of time it is 1. The testbench clock is 10 ns, so the counts are taken per cycle and applied at the clock of the constraints.

The netlist is annotated by name. A flip-flop takes the activity of its register bit (its instance name less the cell suffix, with ``/`` read as ``.``), with the duty inverted on a ``QN`` output. Each clock gate's output takes that of the gate model's ``GCLK``, and each input port its own. The router propagates these through the cell functions to the other nets and through the clock tree below each gate. A run fails when its simulation fails or leaves no activity, when under 98% of the flip-flops or not every clock gate and input port find their signal, or when under 10% of the nets are annotated.

The estimate leaves out these effects:

* Glitches. The RTL has no delays, and the propagated activities treat the inputs of each cell as independent, so neither glitches nor correlations between signals are seen.
* The cost of the subsystem's writes into an idle core. The idle run writes nothing, while in operation an idle core takes the fills of its next attempt, and the channel write register of each core loads every channel write of either core.
* Other codes and channels. Smaller codes use fewer stages and shorter walks, and noise changes the selections.
* ``tk_subsys`` and the wires to it.

The figures below are of the routed ``tk_core`` of section "Layout results", with its parasitics and clock tree (``make power``, 195 s with a peak of 2.9 GB, alone on the machine). Every flip-flop but the reset retiming flip-flop ``u_rst_retime.sync_q``, whose activity is not in the dump because it holds 1 after reset, found its signal, and 12.8 % of the nets are annotated, the rest by propagation. The gates save 91.2 mW of the idle core's 93.4 mW, and 76.7 mW of 116.9 mW at ``L`` = 8.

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
     - 1.012
     - 1.199
     - 2.211
     - 12.8 %
   * - Idle
     - held open
     - 92.253
     - 1.140
     - 93.393
     - 12.8 %
   * - Decoding, ``L`` = 2
     - working
     - 21.622
     - 1.156
     - 22.778
     - 12.8 %
   * - Decoding, ``L`` = 2
     - held open
     - 106.563
     - 1.100
     - 107.662
     - 12.8 %
   * - Decoding, ``L`` = 8
     - working
     - 39.121
     - 1.099
     - 40.221
     - 12.8 %
   * - Decoding, ``L`` = 8
     - held open
     - 115.842
     - 1.046
     - 116.889
     - 12.8 %

What has not been run
---------------------

* ``tk_top`` has not been laid out as one design. It is laid out as its two blocks and timed as one design from them (section "Timing of tk_top results"), and ``make pnr-top-models`` has not been run on these layouts.
* No DRC or LVS run beyond the router's own check has been made on the routed blocks.
* The routed netlists have not been simulated at gate level. ``make gls`` and ``make gls-reset`` run the synthesized ``tk_top``.
* ``make eqcheck-routed`` has not been run against the RTL. Each routed block is tied to its RTL through its chain instead (section "Equivalence check").
* The whole-core link of ``make eqcheck-gates`` (``tk_core.gates``) gave no answer, so the core and path gates, which only that link covers, are not proved by equivalence. The runs with the gates forced open of design review row CG-1 cover them in simulation.
* ``tk_top`` has no equivalence proof as one netlist. The wires between the blocks inside it are covered by the gate-level runs only.
* ``tk_subsys`` synthesized flat and the single units synthesized alone (``make synth SYNTH_TOP=<unit>``) have no figures.
