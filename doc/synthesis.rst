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
``synth.log``      Output of the tool
================== ======================================================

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

Reading the figures
-------------------

Two slacks are given for each top:

* WNS and TNS come from the timing report. They take the clock as ideal and estimate each wire from its fan-out alone, before the resizing and buffering that placement adds.
* The estimated slack after layout includes wires, the clock tree and the buffers at the ports. Synthesis aims at this figure and trades any spare time for area, so it is normally a few picoseconds above zero.

A negative WNS with a positive estimated slack points at paths that placement must repair. A negative estimated slack means the clock cannot be met and the RTL must change.

Results
-------

``tk_top`` is the whole block, and ``tk_subsys`` is the block without its two cores (Turku-SCL microarchitecture, section "Block structure"). The other rows are single units. The clock is 1,667 ps (600 MHz) in every row, and the area includes the memory macros (the soft-bit buffer's macros are most of the area of ``tk_llrbuf``). Every row except ``tk_core`` was measured on the RTL that has ``tk_subsys``. ``tk_core`` was measured on the core RTL with the sorter's compare stage, and ``tk_top`` on the core RTL before that stage was added. ``tk_top`` gave exactly the figures that it gave before the shared units were moved into ``tk_subsys``.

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
     - 1,105,664
     - 193,126
     - 175,339
     - −155.9
     - −23,111
     - −77
   * - ``tk_core``
     - ``make synth SYNTH_TOP=tk_core``
     - 466,460
     - 75,656
     - 65,379
     - −25.9
     - −153
     - 18
   * - ``tk_subsys``
     - ``make synth SYNTH_TOP=tk_subsys``
     - 180,397
     - 42,214
     - 44,212
     - −62.9
     - −5,781
     - 0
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
   * - ``tk_sched``
     - ``make synth SYNTH_TOP=tk_sched``
     - 37,111
     - 8,175
     - 6,515
     - 0.3
     - 0
     - 23
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - 35,669
     - 7,139
     - 6,267
     - 170.6
     - 0
     - 25

``tk_top`` misses the clock in both figures on its core RTL, by 155.9 ps in the timing report and by 77 ps in the layout estimate, so the RTL of the core must change before placement. The worst paths of its timing report run inside each core's sort unit, from the flip state of the Rate-1 and SPC steps (``u_sort.flipped_q``) into the pairwise compares and candidate metrics (``u_sort.ahead_q``, ``u_sort.cand_metric_q``), at −155.9, −144.8 and −137.6 ps. The path that misses the layout estimate runs in core 1 from the node operands (``u_llrpe.node_shadow_q``) into the ``P1`` sum (``u_llrpe.u_node.pen1_q``). The only path of the shared units among the 100 worst endpoints of ``tk_top`` is the frozen-set generator's mark step (``u_fset.u_walk.u_marks.row_q`` to ``value_m1``) at −85.3 ps.

``tk_core`` now misses the timing report by 25.9 ps on 14 endpoints and meets the layout estimate by 18 ps, so its remaining paths are left to placement. They run through the sorter's compare stage, from the registered candidate metrics through the pairwise compares and the survivor count into ``u_sort.survive_q``, and through the order extraction of the fast-node operands, from ``u_llrpe.u_node.taken_q`` into ``rel0_q``, ``rel_q`` and ``order_q``. The ``P1`` sum (``u_llrpe.node_shadow_q`` to ``u_llrpe.u_node.pen1_q``) is at −4.5 ps in this report and was not changed. The paths that missed on the earlier RTL are gone. The sums and the compares now take a cycle each, the walk drives the next stage in one-hot form to the copy selects, and the sort metrics are cleared one cycle after the start handshake (Turku-SCL microarchitecture, sections "Operation stream" and "Leaf timing"). Each PE also forms both ``g`` sums before the partial sum picks one. No multicycle or false path was added. The fast-node operands, the node's CRC fold and the Rate-1 and SPC state grew one core from 41,941 µm² to about 65,400 µm².

``tk_subsys`` meets the layout estimate with no time to spare and misses by 62.9 ps in the timing report. Each of the 100 worst endpoints in its report is in the scheduler, apart from one path from the scheduler into the frozen-set generator:

* ``u_sched.u_dispatch.list_rd_q`` to ``u_sched.u_dispatch.list_mem_q``, −62.9 ps and 95 more endpoints down to −49.7 ps. The path reads the head of the admitted-list queue, finds its first valid attempt and clears that attempt's bit.
* ``u_sched.u_plan.start_q`` to ``u_sched.u_plan.end_q``, −24.4 ps.
* ``u_sched.u_expand.pinned_map_q`` to ``u_fset.pin_count_q``, −22.7 ps, an unpin from the scheduler counted in the same cycle by the set cache.
* ``u_sched.u_plan.core_free_q`` to ``u_sched.u_plan.rrec_base_q``, −11.5 ps.

The scheduler meets the clock on its own (2.8 ps), and its list-queue path has more than 89 ps of slack there, so the same RTL loses about 150 ps on that path when it is synthesized inside the larger top. The four units without these paths, ``tk_llrbuf``, ``tk_rrec``, ``tk_regs`` and ``tk_out``, meet the clock in both figures. None of their endpoints is among the 100 worst of ``tk_subsys``.

File                            Contents
=============================== ==============================================================
``pnr/<block>/config.mk``       Floorplan, corners, macros and hooks of the block
``pnr/reset_timing.tcl``        Takes the reset cuts back at the clock tree stage
``pnr/final_figures.tcl``       Writes slack per corner, failing paths and unrouted nets
``pnr/figures.py``              Reads the reports and judges the block
=============================== ==============================================================

The run of a block leaves these files in ``build/pnr/<block>/``:

=================================================== ==============================================
File                                                Contents
=================================================== ==============================================
``flow.log``                                        Output of the flow
``results/asap7/<block>/base/6_final.gds``          Layout, macros left empty
``results/asap7/<block>/base/6_final.v``            Routed netlist
``reports/asap7/<block>/base/6_figures.rpt``        Slack per corner, failing paths, unrouted nets
``reports/asap7/<block>/base/6_finish.rpt``         Final timing report of the flow
``reports/asap7/<block>/base/5_route_drc.rpt``      Violations left by the router
``logs/asap7/<block>/base/``                        Log and metrics of every stage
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

Constraints and resets
~~~~~~~~~~~~~~~~~~~~~~

The layout reads ``syn/tk_top.sdc``, as synthesis does, and keeps the setup uncertainty of 50 ps after the clock tree is built. Every input and output has its own maximum and minimum delay (500 and 30 ps), taken from the ideal clock at the port, so a port path gains the clock tree's latency at a register that captures it and loses it at a register that launches it.

Until the clock tree stage, every path into an asynchronous set or reset pin is cut, and so are the paths from ``rst_n``. At the start of the clock tree stage, ``pnr/reset_timing.tcl`` takes back the cut on the asynchronous pins, and the one on ``rst_n`` where the block holds no reset synchronizer (``tk_core``). By then the design repair of placement has buffered the reset net, and the clock tree is built in the same stage, so recovery and removal are timed and repaired from then on and count in every figure below. In ``tk_subsys`` the paths from ``rst_n`` stay cut, because only the synchronizer takes it, and the synchronized reset is timed from the synchronizer's output.

Pass criteria
~~~~~~~~~~~~~

A block passes when, at the clock of 1,667 ps:

* every net is routed,
* the router leaves no DRC violation,
* the worst setup slack at WC is zero or more, and
* the worst hold slack at BC is zero or more.

Setup at BC and hold at WC are printed but not judged.

Layout results
~~~~~~~~~~~~~~

``tk_subsys`` was laid out on the RTL of the merged subsystem, whose core is the same as the one below. ``tk_core`` was laid out on the final RTL of the fast-node core. Both were synthesized by ``make synth`` first. The clock is 1,667 ps (600 MHz) in every figure. A WNS of 0 means that every path meets, and the worst slack beside it gives the margin.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``tk_core`` (``make pnr PNR_BLOCK=tk_core``)
     - ``tk_subsys`` (``make pnr PNR_BLOCK=tk_subsys``)
   * - Die area
     - 121,696 µm²
     - 91,831 µm²
   * - Cell area, macros included
     - 73,828 µm²
     - 47,522 µm²
   * - Utilization of the core area
     - 62.2 %
     - 53.2 %
   * - Standard cells (taps included, fillers not)
     - 571,524, no macro
     - 220,034 and 11 macros
   * - Setup at WC, WNS / TNS
     - 0 / 0 ps (worst slack 66.3 ps)
     - 0 / 0 ps (worst slack 177.4 ps)
   * - Hold at BC, WNS / TNS
     - 0 / 0 ps (worst slack 23.9 ps)
     - 0 / 0 ps (worst slack 9.4 ps)
   * - Setup at BC, WNS / TNS
     - 0 / 0 ps (worst slack 620.8 ps)
     - 0 / 0 ps (worst slack 678.8 ps)
   * - Hold at WC, WNS / TNS
     - 0 / 0 ps (worst slack 64.0 ps)
     - 0 / 0 ps (worst slack 59.9 ps)
   * - Unrouted nets
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0
   * - Run time of the flow
     - about 122 min without the GDS (placement 31 min on 4 threads, clock tree 43 min, global routing 23 min and detailed routing about 21 min on 2 threads, final report 1 min on 4)
     - 62 min on 2 threads (clock tree 15 min, global route 7 min, detailed route 7 min, GDS 7 min)
   * - Result
     - Pass, GDS not written
     - Pass

The core's run was not one call of ``make pnr``. It was started as ``make pnr PNR_BLOCK=tk_core`` starts it, on four threads, and resumed once at the clock tree stage from its own placement on two threads, after the repository path in its config had been fixed. During detailed routing its work folder was deleted by a dry run of the target (``make -n pnr``, which now runs nothing). The router ran on to the end and wrote its database, and the fill and final report stages were then run on it alone, without the GDS merge. The stage logs up to global routing were lost with the folder, so ``pnr/figures.py`` cannot judge this run, and the figures above were read from the router's metrics, the final report's metrics and ``6_figures.rpt``, with the stage times read from the logs before they were lost. Its placement used the constraints from before the cut on the asynchronous pins was added, and in ``tk_core`` that cut covers the same paths as the cut on ``rst_n``. A clean run of ``make pnr PNR_BLOCK=tk_core`` has not been made.

The clock tree stage of the core took 43 minutes, most of them in the repair of hold on 16,784 endpoints at up to −364 ps. These are the paths from the inputs. Their minimum delay of 30 ps is taken from the ideal clock at the port, while the tree's latency at the registers is about 415 ps at WC, so each such path needs about 400 ps of delay buffers at WC. The same latency adds to the setup slack of every input path and takes from that of every output path. Port delays taken from a clock that follows the tree's latency would describe the neighbouring block better and save most of these buffers, and they have not been tried.

The run times were measured on a shared machine whose load was about twice its core count, and the flow's steps got about half a core each. They are an upper bound for a machine of your own.
=======
The ``tk_sched`` row was measured again on the scheduler with the admission lead and the one-port window table. It meets the clock in both figures, by 0.3 ps in the timing report and by 23 ps in the layout estimate. Its worst paths run from the list sequence's state into the rejection notice (0.3 ps), from the gap offset into the gap start of the allocation port (14.3 ps) and from the dispatch head's attempt map into the attempt memory's address (15.5 ps). The rejection unit, the gap search and the registers of the trigger check added about 1,200 µm². The dispatch head's path, the unpin request and the gap search were shortened for the larger top, but ``tk_subsys`` has not been synthesized with them, so its row above does not show their effect.

The rows of ``tk_sched``, ``tk_subsys`` and ``tk_top`` predate the last changes of the scheduler, the frozen-set generator and the core. The worst paths of a top move by about 100 ps from one run to the next on small RTL changes.

Frozen-set generator
~~~~~~~~~~~~~~~~~~~~

The ``tk_fset`` row was measured on the retimed frozen-set generator, whose ports keep every latency. Before the retiming, ``make synth SYNTH_TOP=tk_fset`` gave 64.1 ps of slack in the timing report and 1 ps in the layout estimate. The retiming made these changes:

* The set cache registers each unpin request before it reaches the pin count, and its victim choice counts an unpin that is still pending, so the cache answers exactly as before. The pin count selects one of three precomputed values, and the index of the image word comes from registers.
* The mark step reads the interleaver pattern of the next row into registers. Each row writes the open mark word and the word behind it, so the word enables no longer wait for the fill count. The marks start from a register.
* The node pass decodes its map write strobes and the costs of stages 4 and 5 one stage early, and it clears its maps from a register of its own in the cycle after its start.
* The walk computes the code size in its second setup step.

The worst path of the timing report now runs from the code size into the puncturing bound (``u_walk.code_size_q`` to ``u_walk.prefreeze_q``). The layout estimate is limited by the mark-word enables (``u_walk.u_marks.word_q`` to ``u_walk.u_marks.marks``), because synthesis trades the remaining time for area.

Inside ``tk_subsys``, ``make synth SYNTH_TOP=tk_subsys`` on the same RTL put no endpoint of the frozen-set generator among the 100 worst of its report. A run of the same target with the endpoint report widened to 5,000 paths gave 22.8 ps of slack for the worst endpoint of the frozen-set generator, the stage 4 and 5 cost sum of the node pass (``u_fset.u_walk.u_nodes.high_split_f`` to ``slice_cost_q``). In that run neither the mark step nor the pin count was among the 5,000 worst endpoints. That run gave −183.6 ps of WNS and 7 ps of estimated slack for ``tk_subsys``, on paths of the register file, the soft-bit buffer and the scheduler. ``tk_top`` was not synthesized again.

Layout
------

Two blocks are placed and routed from their synthesis netlists: one decoder core (``tk_core``) and the subsystem of shared units (``tk_subsys``). ``tk_top`` is the subsystem and two cores, and it has not been laid out as a whole. The layout runs the stock OpenROAD flow for ASAP7 with the router listed in the Tools page, section "Which tool runs each step", on one 600 MHz clock (1,667 ps) at two corners. Setup is signed off at WC (SS cells, 0.63 V, 100 °C) and hold at BC (FF cells, 0.77 V, 25 °C). ``make pnr`` runs outside CI.

Running the layout
~~~~~~~~~~~~~~~~~~

Run it from the repository root::

  make pnr                                  # tk_core, then tk_subsys
  make pnr PNR_BLOCK=tk_core                # one block
  make pnr PNR_BLOCK=tk_subsys NUM_CORES=2  # on two threads

Each block is first synthesized by ``make synth SYNTH_TOP=<block>``, so the layout always starts from the RTL in the tree. The flow then runs from floorplan to GDS in ``build/pnr/<block>/`` on ``NUM_CORES`` threads (4 unless set), and ``pnr/figures.py`` reads its reports, prints the figures and judges the block. The target fails when the flow stops, when a log, metric or report that the script reads is missing or holds a line that it cannot parse, and when a block misses a pass criterion. The failing paths are printed with the figures.

=============================== =======================================================
What has not been run
---------------------

``tk_top`` has been neither laid out as a whole nor timed with its blocks in place, so the paths between the subsystem and the cores are timed only against the port delays of each block. The routed netlists have not been checked for equivalence with the RTL, and neither gate-level simulation nor a DRC or LVS run beyond the router's own check has been made on them.
