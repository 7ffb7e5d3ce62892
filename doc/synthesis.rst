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

Every top below is listed in ``rtl/tk_top.f`` and was synthesized with the default file list. ``tk_top`` is the whole block with its two cores. The clock is 1,667 ps (600 MHz) in every row.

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
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - 16,562
     - 3,183
     - 3,247
     - 93.0
     - 0
     - 23
   * - ``tk_llrbuf``
     - ``make synth SYNTH_TOP=tk_llrbuf``
     - 1,367
     - 164
     - 11,192
     - 180.2
     - 0
     - 320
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
     - 43,594
     - 11,601
     - 7,499
     - 1.8
     - 0
     - 11
   * - ``tk_out``
     - ``make synth SYNTH_TOP=tk_out``
     - 46,732
     - 11,491
     - 10,526
     - −73.7
     - −406
     - 20
   * - ``tk_sched``
     - ``make synth SYNTH_TOP=tk_sched``
     - 27,487
     - 6,300
     - 4,997
     - −13.4
     - −13
     - 21
   * - ``tk_core``
     - ``make synth SYNTH_TOP=tk_core``
     - 295,811
     - 54,032
     - 41,941
     - −49.8
     - −947
     - 29
   * - ``tk_top``
     - ``make synth SYNTH_TOP=tk_top``
     - 752,565
     - 145,061
     - 126,194
     - −65.6
     - −428
     - 37

Four tops miss the clock in the timing report: ``tk_top`` by 65.6 ps, ``tk_out`` by 73.7 ps, ``tk_core`` by 49.8 ps and ``tk_sched`` by 13.4 ps, each measured by the target in its row. For every one of them the estimated slack after layout is positive (21 to 37 ps), so these paths are left for placement to repair, and no figure on this page shows that the block meets 600 MHz until placement and routing have been run. Every other top meets the clock in both figures. The figures of one top move by tens of picoseconds between runs on small, equivalent RTL changes, because synthesis trades spare time for area against its own estimate.

Note that a unit that meets the clock on its own can still miss it inside ``tk_top``, so the timing of the block must be read from ``tk_top``. The worst paths of ``tk_top`` run from the slot assignment of ``tk_sort`` (``g_core[0].u_core.u_sort.pair_q[0]`` and ``free_q[2]``) into the partial sums of ``tk_psum`` (``u_psum.psum_q[5][2]``, ``psum_q[7][2]``), at −65.6, −50.6 and −47.7 ps (``make synth SYNTH_TOP=tk_top``).

The area of ``tk_llrbuf`` is almost all memory macros. In the netlist of ``make synth SYNTH_TOP=tk_core``, 32,704 of the 54,032 registers hold the LLR memory of ``tk_llrpe`` (``u_llrpe.mem_q``), and ``tk_top`` holds two copies of it. The worst path of each top was measured by the same targets as the table above:

.. list-table::
   :header-rows: 1
   :widths: 12 34 44 10

   * - Top
     - Start
     - End
     - Slack (ps)
   * - ``tk_fset``
     - ``u_walk.key_q[4]``
     - ``u_walk.prefreeze_q[8]``
     - 93.0
   * - ``tk_llrbuf``
     - ``llr_tuser[7]``
     - ``write_bank_q[0]``
     - 180.2
   * - ``tk_rrec``
     - ``data_entry_s1[4]``
     - ``window_b_q[42]``
     - 159.1
   * - ``tk_regs``
     - ``write_addr[6]``
     - ``overrun_count[31]``
     - 1.8
   * - ``tk_out``
     - ``cmd_s4[0]``
     - ``u_stream.slot_due[0]``
     - −73.7
   * - ``tk_sched``
     - ``u_list.arrive_offset_q[0]``
     - ``u_list.push_entry_q[75]``
     - −13.4
   * - ``tk_core``
     - ``u_sort.free_q[0]``
     - ``u_psum.other_hot_q[57]``
     - −49.8
   * - ``tk_top``
     - ``g_core[0].u_core.u_sort.pair_q[0]``
     - ``g_core[0].u_core.u_psum.psum_q[5][2]``
     - −65.6

What has not been run
---------------------

Only setup at the slow corner has been timed, on the netlist of synthesis. Placement and routing, hold analysis, the fast corner and the equivalence check of the netlist against the RTL have not been run, and no figure on this page comes from them.
