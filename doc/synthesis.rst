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

``rst_n`` reaches the flip-flops only through the reset synchronizer, whose first stage takes it asynchronously, so its paths are cut. The synchronizer sits in ``tk_subsys``, so ``tk_top`` and ``tk_subsys`` take the raw reset, and ``tk_subsys`` passes the synchronized reset to the cores on its output ``rst_sync_n``, which is timed like any other output. Where a unit is the top, its ``rst_n`` port carries the synchronized reset. That net has no buffers before placement, so only data pins are timed at this stage and recovery is checked after the reset tree is built.

Reading the figures
-------------------

Two slacks are given for each top:

* WNS and TNS come from the timing report. They take the clock as ideal and estimate each wire from its fan-out alone, before the resizing and buffering that placement adds.
* The estimated slack after layout includes wires, the clock tree and the buffers at the ports. Synthesis aims at this figure and trades any spare time for area, so it is normally a few picoseconds above zero.

A negative WNS with a positive estimated slack points at paths that placement must repair. A negative estimated slack means the clock cannot be met and the RTL must change.

Results
-------

``tk_top`` is the whole block, and ``tk_subsys`` is the block without its two cores (Turku-SCL microarchitecture, section "Block structure"). The other rows are single units. The clock is 1,667 ps (600 MHz) in every row, and the area includes the memory macros (the soft-bit buffer's macros are most of the area of ``tk_llrbuf``). Every row except ``tk_core`` was measured on the RTL that has ``tk_subsys``. ``tk_core`` was not synthesized again, and its row comes from the same target on the same core RTL. ``tk_top`` gave exactly the figures that it gave before the shared units were moved into ``tk_subsys``.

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
     - 464,834
     - 75,863
     - 65,462
     - −149.1
     - −18,491
     - 20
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
     - 29,708
     - 6,820
     - 5,349
     - 2.8
     - 0
     - 3
   * - ``tk_fset``
     - ``make synth SYNTH_TOP=tk_fset``
     - 35,359
     - 7,002
     - 6,188
     - 64.1
     - 0
     - 1

``tk_top`` misses the clock in both figures, by 155.9 ps in the timing report and by 77 ps in the layout estimate, so the RTL of the core must change before placement. The worst paths of its timing report run inside each core's sort unit, from the flip state of the Rate-1 and SPC steps (``u_sort.flipped_q``) into the pairwise compares and candidate metrics (``u_sort.ahead_q``, ``u_sort.cand_metric_q``), at −155.9, −144.8 and −137.6 ps. The path that misses the layout estimate runs in core 1 from the node operands (``u_llrpe.node_shadow_q``) into the ``P1`` sum (``u_llrpe.u_node.pen1_q``). The only path of the shared units among the 100 worst endpoints of ``tk_top`` is the frozen-set generator's mark step (``u_fset.u_walk.u_marks.row_q`` to ``value_m1``) at −85.3 ps. ``tk_core`` alone misses in the timing report by 149.1 ps, on the walker's next-operation decode into the copy selects of ``tk_psum`` and on the start handshake into the sort unit's metrics, and meets the layout estimate by 20 ps.

``tk_subsys`` meets the layout estimate with no time to spare and misses by 62.9 ps in the timing report. Every violating endpoint of its report is in the scheduler, apart from one path from the scheduler into the frozen-set generator:

* ``u_sched.u_dispatch.list_rd_q`` to ``u_sched.u_dispatch.list_mem_q``, −62.9 ps and 95 more endpoints down to −49.7 ps. The path reads the head of the admitted-list queue, finds its first valid attempt and clears that attempt's bit.
* ``u_sched.u_plan.start_q`` to ``u_sched.u_plan.end_q``, −24.4 ps.
* ``u_sched.u_expand.pinned_map_q`` to ``u_fset.pin_count_q``, −22.7 ps, an unpin from the scheduler counted in the same cycle by the set cache.
* ``u_sched.u_plan.core_free_q`` to ``u_sched.u_plan.rrec_base_q``, −11.5 ps.

The scheduler meets the clock on its own (2.8 ps), and its list-queue path has more than 89 ps of slack there, so the same RTL loses about 150 ps on that path when it is synthesized inside the larger top. The four units without these paths, ``tk_llrbuf``, ``tk_rrec``, ``tk_regs`` and ``tk_out``, meet the clock in both figures. None of their endpoints is among the 100 worst of ``tk_subsys``.

The scheduler, the frozen-set generator and the core have changes in progress that these figures do not include. The rows of ``tk_sched``, ``tk_fset``, ``tk_core``, ``tk_subsys`` and ``tk_top`` must therefore be measured again once those changes are in. The worst paths of a top move by about 100 ps from one run to the next on small RTL changes.

Equivalence and gate-level simulation
-------------------------------------

Two checks compare the netlists of synthesis with the RTL. An equivalence proof shows that a netlist computes what its RTL computes on every cycle, and gate-level simulation runs the synthesized ``tk_top`` through a short test against the reference model. Both run outside CI. The tools are listed in the Tools page.

Equivalence check
~~~~~~~~~~~~~~~~~

You run the proofs from the repository root::

  make eqcheck                                  # tk_core and tk_subsys
  make eqcheck EQ_TOPS="tk_regs tk_out"         # chosen tops
  make eqcheck-routed ROUTED_CORE=PATH ROUTED_SUBSYS=PATH

``make eqcheck`` proves each netlist ``build/synth/<top>/<top>.v`` against its top in ``rtl/tk_top.f``. The checker is guided by the inner stages that synthesis writes on request, so a top whose netlist has no stages folder beside it is synthesized again first. ``make eqcheck-routed`` proves the routed netlists of place and route (for instance the flow's ``6_final.v``) against the same RTL. A netlist that is not named fails. The work folder of each proof is ``build/eqcheck/<name>/``, and each target ends with a line ``N passed, N failed``.

A proof passes only when the checker finds the two designs equal. A difference, no answer within the budget (``EQCHECK_BUDGET_S``, 3,600 s by default), or a refused input fails it. What a pass states:

* Every power-up state of the netlist behaves, at every output and on every cycle, like some power-up state of the RTL. Registers are matched freely, so moved or merged registers are allowed.
* The memory macros are black boxes in both designs and are compared at their pins.
* Where the RTL gives x (a read past the end of an array, or a value that it leaves open), any value of the netlist is accepted. The RTL of ``tk_core``, ``tk_subsys``, ``tk_fset``, ``tk_sched`` and ``tk_out`` holds such x, and the target prints each finding with the result.
* Glitches and clock crossings are not judged. The block has one clock.
* For ``tk_subsys`` the proof also leaves out its check for pulses on clocks and clears. The subsystem clears its registers from its own reset synchronizer, and with the check on the checker found no partner in the RTL for the synchronizer's flip-flop and gave no answer.

The block is proved as its two parts. ``tk_top`` (1.1 M cells) is ``tk_subsys`` and two instances of ``tk_core`` with no logic of its own, and the proof of ``tk_core`` took 43 minutes on its own, so ``tk_top`` as one netlist was not tried within the budget. The wires between the parts inside ``tk_top`` are not covered by a proof. The shared units were also proved one by one, before ``tk_subsys`` existed.

.. list-table::
   :header-rows: 1
   :widths: 20 38 20 22

   * - Netlist
     - Measured by
     - Result
     - Run time
   * - ``tk_core``, synthesized
     - ``make eqcheck``
     - equal, x as don't care
     - 2,569 s
   * - ``tk_subsys``, synthesized
     - ``make eqcheck``
     - not proved, no answer
     - stopped after 1,192 s and 784 s
   * - ``tk_regs``, synthesized
     - ``make eqcheck EQ_TOPS=tk_regs``
     - equal
     - 72 s
   * - ``tk_llrbuf``, synthesized
     - ``make eqcheck EQ_TOPS=tk_llrbuf``
     - equal
     - 9 s
   * - ``tk_rrec``, synthesized
     - ``make eqcheck EQ_TOPS=tk_rrec``
     - equal
     - 46 s
   * - ``tk_fset``, synthesized
     - ``make eqcheck EQ_TOPS=tk_fset``
     - equal, x as don't care
     - 461 s
   * - ``tk_sched``, synthesized
     - ``make eqcheck EQ_TOPS=tk_sched``
     - equal, x as don't care
     - 38 s
   * - ``tk_out``, synthesized
     - ``make eqcheck EQ_TOPS=tk_out``
     - equal, x as don't care
     - 34 s
   * - ``tk_core`` and ``tk_subsys``, routed
     - ``make eqcheck-routed``
     - not run
     - 

The run times were measured with three checker threads on a shared machine. The first proof of ``tk_subsys`` stopped on that check after 1,192 s. The second, with the check off, was ended from outside after 784 s to free memory for gate-level simulation, so ``tk_subsys`` rests on the proofs of its units. The reset synchronizer ``tk_rst_sync`` has no proof of its own, because its synthesis stops on the reset name of the script (it has no ``rst_n`` port). It is part of ``tk_subsys``.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

You run the two simulations one at a time::

  make gls
  make gls-reset

Both run ``build/synth/tk_top/tk_top.v`` (``GLS_NETLIST`` names another netlist) and synthesize ``tk_top`` first when it is missing. The simulator runs the standard cells from the kit's behavioural models with their timing left out, so every cell switches at once, and every value has four states. The memory macros run from the project's models in ``rtl/macros``. No checker module is compiled, and the tests read nothing but the ports of ``tk_top``. Results are written to ``build/gls/search/`` and ``build/gls/reset/``.

``make gls`` runs one short blind search and compares every record with the reference model, as the RTL tests do:

1. Carrier 1 is programmed and committed before the first slot start, and one CCE is written with ``llr_tlast``. The list is rejected with ``NO_SLOT``, and its record must leave 16 to 24 cycles after the trigger.
2. In the first slot a region of two CCEs starts a list of two attempts at AL 1 (``N`` = 128, ``L`` = 2, payloads of 36 and 20 bits), each on a noiseless DCI block. Both records must equal the model's (``DETECTED``, payload, RNTI index, metric and decode cycles) and leave on ``D`` and ``D + 5``. ``DEADLINE`` is the model's plan plus 20 cycles.
3. ``RECORD_COUNT``, ``DETECT_COUNT``, ``DECODE_COUNT`` and ``REJECT_COUNT`` are read, and ``irq`` is raised and cleared through ``IRQ_ENABLE`` and ``IRQ_STATUS``.

``make gls-reset`` starts the netlist with every flip-flop and memory word at x. It holds ``rst_n`` low for six cycles with the clock running, every valid low and every ready high, releases it and runs 300 cycles more. On every rising edge after time 0 the outputs ``llr_tready``, ``res_tvalid``, ``res_tlast``, ``irq``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` must be 0 or 1, and all of them must be 0 up to the second cycle after the release (Turku-SCL interface specification, section "Clock and resets"). ``llr_tready`` must be high at the end. The data outputs are logged when they hold x but do not fail the test.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Target
     - Cycles
     - Result
     - Run time
   * - ``make gls-reset``
     - 306 edges
     - pass, no output x on any edge
     - 214 s, of which 188 s simulating
   * - ``make gls``
     - 1,118
     - pass, the rejection and both records equal to the model
     - 2,982 s, of which 2,255 s after the reset

Both ran on the ``tk_top`` netlist of the RTL with ``tk_subsys``.

The simulator took 10 GB for the ``tk_top`` netlist on a machine short of memory and 15 GB on one with memory to spare, so run one simulation at a time. It ran the netlist at 0.5 to 1.6 cycles per second on a shared machine, against 60 to 200 for the RTL, and the slower figure is from a run that was short of memory.

What has not been run
---------------------

Only setup at the slow corner has been timed, on the netlist of synthesis. ``tk_core`` was not synthesized again on this RTL. Placement and routing, hold analysis and the fast corner have not been run, and no figure on this page comes from them. The routed netlists have not been proved equal to the RTL. Place and route of ``tk_core`` has not yet given a routed netlist, and the routed ``tk_subsys`` was not checked for lack of time and memory. ``tk_top`` and ``tk_subsys`` have no equivalence proof as one netlist, and no netlist has been simulated with delays.
