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
Input delay, every data input   500 ps max, 30 ps min
Output delay, every data output 500 ps max, 30 ps min
Input drive                     ``BUFx2_ASAP7_75t_R``
Output load                     2 fF
``rst_n``                       false path
=============================== ==========================================

Each side of a port is given 30 % of the period for the logic outside it. A path that crosses one port keeps two thirds of the cycle, and a path between two neighbouring units, which crosses an output and an input, still has 40 % of the cycle for its own logic. The minimum delays are there for the router's hold analysis and do not change synthesis.

``rst_n`` reaches the flip-flops only through the reset synchronizer, whose first stage takes it asynchronously, so its paths are cut. Where a unit is the top, its ``rst_n`` port carries the synchronized reset. That net has no buffers before placement, so only data pins are timed at this stage and recovery is checked after the reset tree is built.

Reading the figures
-------------------

Two slacks are given for each top:

* WNS and TNS come from the timing report. They take the clock as ideal and estimate each wire from its fan-out alone, before the resizing and buffering that placement adds.
* The estimated slack after layout includes wires, the clock tree and the buffers at the ports. Synthesis aims at this figure and trades any spare time for area, so it is normally a few picoseconds above zero.

A negative WNS with a positive estimated slack points at paths that placement must repair. A negative estimated slack means the clock cannot be met and the RTL must change.

Results
-------

``tk_top`` is the whole block with its two cores. The clock is 1,667 ps (600 MHz) in every row. ``tk_core`` was synthesized on the RTL with the sorter's compare stage. ``tk_top`` was synthesized on the earlier RTL of the fast-node core, before that stage was added, and has not been run since. The three unit rows below them were measured by the same target on each unit's own last version before the units were put together, and the scheduler's list sequencer changed once more after its row (the swap hold now ends with the table walk). ``tk_llrbuf``, ``tk_rrec`` and ``tk_regs`` were not synthesized again, and their last figures belong to earlier RTL.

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
   * - ``tk_out``
     - ``make synth SYNTH_TOP=tk_out``
     - not recorded
     - not recorded
     - not recorded
     - 97.7
     - 0
     - not recorded
   * - ``tk_sched``
     - ``make synth SYNTH_TOP=tk_sched``
     - 29,649
     - not recorded
     - not recorded
     - 18.6
     - 0
     - 3
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - not recorded
     - not recorded
     - 6,188
     - 64
     - 0
     - 1

``tk_top`` misses the clock in both figures on its RTL, by 155.9 ps in the timing report and by 77 ps in the layout estimate. Its worst paths run inside each core's sort unit, from the flip state of the Rate-1 and SPC steps (``u_sort.flipped_q``) into the pairwise compares and candidate metrics (``u_sort.ahead_q``, ``u_sort.cand_metric_q``), at −155.9, −144.8 and −137.6 ps.

``tk_core`` now misses the timing report by 25.9 ps on 14 endpoints and meets the layout estimate by 18 ps, so its remaining paths are left to placement. They run through the sorter's compare stage, from the registered candidate metrics through the pairwise compares and the survivor count into ``u_sort.survive_q``, and through the order extraction of the fast-node operands, from ``u_llrpe.u_node.taken_q`` into ``rel0_q``, ``rel_q`` and ``order_q``. The paths that missed on the earlier RTL are gone. The sums and the compares now take a cycle each, the walk drives the next stage in one-hot form to the copy selects, and the sort metrics are cleared one cycle after the start handshake (Turku-SCL microarchitecture, sections "Operation stream" and "Leaf timing"). Each PE also forms both ``g`` sums before the partial sum picks one. No multicycle or false path was added. The fast-node operands, the node's CRC fold and the Rate-1 and SPC state grew one core from 41,941 µm² to about 65,400 µm². The worst paths of a top move by about 100 ps from one run to the next on small RTL changes.

``tk_out`` and ``tk_sched`` now meet the clock in both figures. The path of ``tk_out`` from ``cmd_s4`` into the stream's ``slot_due`` was removed by comparing release cycles against counters kept three and four cycles ahead of the cycle count, and the scheduler's push entry by splitting its deadline sum over two cycles.

What has not been run
---------------------

Only setup at the slow corner has been timed, on the netlist of synthesis, and ``tk_llrbuf``, ``tk_rrec`` and ``tk_regs`` have not been synthesized since their last changes. Placement and routing, hold analysis, the fast corner and the equivalence check of the netlist against the RTL have not been run, and no figure on this page comes from them.
