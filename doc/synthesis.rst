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
=============================== =======================================================
The run of a block leaves these files in ``build/pnr/<block>/``:

=================================================== =======================================