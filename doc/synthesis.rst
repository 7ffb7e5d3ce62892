Turku-SCL synthesis
===================

The block is synthesized for one 600 MHz clock (1,667 ps) in ASAP7 at the slow corner. Synthesis maps the synthesis view of the RTL onto the slow-corner (SS, RVT) standard cells and keeps the three memory macros (``fakeram_256x64``, ``fakeram_256x128`` and ``fakeram7_256x256``) as instances, timed by their own Liberty views. Every register keeps the polarity of the RTL so that an equivalence check can pair it with its source. The tool and its options are listed in the Tools page, section "Which tool runs each step".

Running synthesis
-----------------

Run it from the repository root. You can synthesize the full block or any unit that is listed in the synthesis view::

  make synth                          # tk_top
  make synth SYNTH_TOP=tk_fset        # one unit
  make synth SYNTH_TOP=tk_core SYNTH_FLIST=LIST

``SYNTH_FLIST`` names the file list and defaults to ``rtl/tk_top.f``. Nested ``-f`` lines are followed, so a list that starts with ``-f rtl/tk_top.f`` and adds a few sources can synthesize a unit that is not yet listed there.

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

These figures were measured on the RTL of the units that existed when this page was written. ``tk_top`` does not exist yet. ``tk_sched`` and ``tk_core`` are not yet listed in ``rtl/tk_top.f``, so they were synthesized with a list that adds their sources after it (``LIST`` below).

.. list-table::
   :header-rows: 1
   :widths: 12 36 10 10 10 12 10

   * - Top
     - Measured by
     - Cells
     - Area (µm²)
     - WNS (ps)
     - TNS (ps)
     - Estimated slack (ps)
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - 16,567
     - 3,251
     - −155.5
     - −3,251
     - 3
   * - ``tk_llrbuf``
     - ``make synth SYNTH_TOP=tk_llrbuf``
     - 1,343
     - 11,189
     - 155.0
     - 0
     - 172
   * - ``tk_rrec``
     - ``make synth SYNTH_TOP=tk_rrec``
     - 23,203
     - 3,314
     - −66.4
     - −1,770
     - 5
   * - ``tk_regs``
     - ``make synth SYNTH_TOP=tk_regs``
     - 44,126
     - 7,549
     - −166.6
     - −1,408
     - 20
   * - ``tk_out``
     - ``make synth SYNTH_TOP=tk_out``
     - 46,607
     - 10,502
     - −122.0
     - −28,104
     - 7
   * - ``tk_sched``
     - ``make synth SYNTH_TOP=tk_sched SYNTH_FLIST=LIST``
     - 26,777
     - 4,791
     - −210.4
     - −9,267
     - 3
   * - ``tk_core``
     - ``make synth SYNTH_TOP=tk_core SYNTH_FLIST=LIST``
     - 292,186
     - 41,279
     - −272.6
     - −5,720,013
     - 8

The area of ``tk_llrbuf`` is almost all memory macros. ``make synth SYNTH_TOP=tk_core SYNTH_FLIST=LIST`` reports 53,786 registers in ``tk_core``, of which 32,704 hold the LLR memory of ``tk_llrpe``. The worst path of each top was measured by the same targets as the table above:

.. list-table::
   :header-rows: 1
   :widths: 12 34 44 10

   * - Top
     - Start
     - End
     - Slack (ps)
   * - ``tk_fset``
     - ``sched_fset_load_valid``
     - ``u_walk.low_cut_q[4]``
     - −155.5
   * - ``tk_llrbuf``
     - ``llr_tuser[8]``
     - ``own_q[7]``
     - 155.0
   * - ``tk_rrec``
     - ``job_code_log_q[2]``
     - ``gather_force_c1[12]``
     - −66.4
   * - ``tk_regs``
     - ``out_regs_detect``
     - ``counters[63]``
     - −166.6
   * - ``tk_out``
     - ``res_tready``
     - ``res_tdata[40]``
     - −122.0
   * - ``tk_sched``
     - ``fset_sched_load_done``
     - ``u_dispatch.turn_time_q[51]``
     - −210.4
   * - ``tk_core``
     - ``u_walk.op_q[25]``
     - ``u_llrpe.mem_q[7][3][6]``
     - −272.6

What has not been run
---------------------

Only setup at the slow corner has been timed, on the netlist of synthesis. Placement and routing, hold analysis, the fast corner and the equivalence check of the netlist against the RTL have not been run, and no figure on this page comes from them.
