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

``tk_top`` is the whole block, ``tk_subsys`` is the block without its two cores (Turku-SCL microarchitecture, section "Block structure"), and the other rows are single units. The clock is 1,667 ps (600 MHz) in every row, and the area includes the memory macros (the soft-bit buffer's macros are most of the area of ``tk_llrbuf``). The rows of ``tk_top``, ``tk_core`` and ``tk_subsys`` were measured on the final RTL. The ``tk_sched`` row was measured after lists took their release window at the trigger check, and the rows of ``tk_top`` and ``tk_subsys`` before that change. The ``tk_fset`` row comes from the unit's final RTL before it was put together with the core. ``tk_llrbuf``, ``tk_rrec``, ``tk_regs`` and ``tk_out`` were measured on the RTL with the subsystem module and before the last changes, of which only the attempt count of ``tk_regs`` touches them.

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
     - 1,124,704
     - 194,624
     - 176,332
     - −257.2
     - −35,896
     - 32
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
     - −13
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

``tk_top`` meets the layout estimate by 32 ps and misses the timing report by 257.2 ps. Its worst paths run in core 0 from the walker's operation register into the RNTI masks of the CRC unit (``g_core[0].u_core.u_walk.op_q`` to ``u_crc.mask_q``), a path that is not among the worst of ``tk_core`` synthesized alone, so it comes from the sizing of the larger netlist rather than from the core's logic. The block is laid out as its two parts (section "Layout").

The decoder core meets the layout estimate by 33 ps and misses the timing report by 54.3 ps on paths that placement is expected to repair. They run through the sorter's compare stage, from the registered candidate metrics through the pairwise compares and the survivor count into ``u_sort.survive_q`` (−54.3 ps), and through the order extraction of the fast-node operands, from ``u_llrpe.u_node.taken_q`` into ``rel0_q`` and ``rel_q`` (−45.5 ps). The paths that missed on the earlier core are gone: the candidate sums and the compares now take a cycle each, the walk drives the next stage in one-hot form to the copy selects of ``tk_psum``, the sort metrics are cleared one cycle after the start handshake, the SPC sum is formed for both flip states, and each PE forms both ``g`` sums before the partial sum picks one (Turku-SCL microarchitecture, sections "Operation stream" and "Leaf timing"). No multicycle or false path was added.

The subsystem misses the layout estimate by 13 ps and the timing report by 134.3 ps, on paths of the scheduler that meet when the scheduler is synthesized alone:

* the list sequence's stage registers (``u_sched.u_list.stage_q``), −134.3 ps,
* the gap search of the window table (``u_sched.u_release.gap_valid_q`` to ``before_q``, ``gap_offset_q`` to ``gap_start_q``), −90.2 ps,
* the unpin request (``u_sched.u_expand.pinned_map_q`` to ``sched_fset_unpin_entry``), −86.8 ps,
* the dispatch head (``u_sched.u_plan.state_q`` to ``u_sched.u_dispatch.head_map_q``), −81.1 ps,
* the planner's free-cycle recurrence (``core_free_q`` to ``rrec_base_q``), −68.2 ps.

These paths were measured before lists took their window at the trigger check, which removed the gap search. The scheduler synthesized alone after that change misses the timing report by 16.1 ps and meets the layout estimate by 13 ps. Its worst paths run from the dispatch head (``u_dispatch.head_map_q``) into the address of the attempt memory, and the window table and the hand-over are not among its 100 worst endpoints. The same scheduler RTL loses 100 ps or more on these paths inside the larger top, where its cells are sized against a larger netlist. The frozen-set generator was retimed (its mark step, its pin count and the unpin path now register their inputs), and none of its endpoints is among the 100 worst of ``tk_subsys``. Synthesis figures vary by tens of picoseconds between runs on small RTL changes, and only placement and routing settle the paths that miss in the timing report (section "Layout").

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

=============================== ==============================================================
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

Both blocks were laid out on the final RTL, each by one call of ``make pnr`` from its own synthesis, ``tk_core`` on six threads and ``tk_subsys`` on three, with CI's tests running on the same eight-core machine. The clock is 1,667 ps (600 MHz) in every figure. A WNS of 0 means that every path meets, and the worst slack is given beside it.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``tk_core`` (``make pnr PNR_BLOCK=tk_core``)
     - ``tk_subsys`` (``make pnr PNR_BLOCK=tk_subsys``)
   * - Die area
     - 121,633 µm²
     - 94,481 µm²
   * - Cell area, macros included
     - 73,859 µm²
     - 48,962 µm²
   * - Utilization of the core area
     - 62.2 %
     - 53.2 %
   * - Standard cells (taps included, fillers not)
     - 579,593, no macro
     - 229,235 and 11 macros
   * - Setup at WC, WNS / TNS
     - 0 / 0 ps (worst slack 20.8 ps)
     - 0 / 0 ps (worst slack 135.5 ps)
   * - Hold at BC, WNS / TNS
     - 0 / 0 ps (worst slack 20.2 ps)
     - 0 / 0 ps (worst slack 14.3 ps)
   * - Setup at BC, WNS / TNS
     - 0 / 0 ps (worst slack 635.8 ps)
     - 0 / 0 ps (worst slack 675.2 ps)
   * - Hold at WC, WNS / TNS
     - 0 / 0 ps (worst slack 41.8 ps)
     - 0 / 0 ps (worst slack 52.1 ps)
   * - Unrouted nets
     - 0
     - 0
   * - Router DRC violations
     - 0
     - 0
   * - Run time of the flow
     - 22.6 min (placement 5 min, clock tree 6 min, routing 3 min, final report 2 min, GDS merge 6 min)
     - 16.7 min (placement 5 min, clock tree 2 min, routing 2 min, final report 3 min, GDS merge 2 min)
   * - Result
     - Pass
     - Pass

The paths that miss in the timing report of synthesis (section "Results") are repaired by placement in both blocks: the sorter's compare stage of the core and the scheduler's paths inside the subsystem meet at WC after layout. An earlier layout of both blocks, on the RTL before the sort's compare stage and the admission rework, also passed, with 66.3 ps and 177.4 ps of setup slack at WC.

Each block's port delays are taken from the ideal clock at the port, while the clock tree's latency at the registers is several hundred picoseconds at WC. Every input path therefore gets hold buffers and gains setup slack that the neighbouring block may not give, and every output path loses as much. Port delays that follow the tree have not been tried, and ``tk_top`` has not been laid out as a whole, so the paths between a core and the subsystem are timed only against these port delays.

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

1. Carrier 1 is programmed and committed before the first slot start, and one CCE is written with ``llr_tlast``. The list is rejected with ``NO_SLOT`` at its check, and its record must leave on the first free gap ``REJECT_LATENCY`` cycles after the check.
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

Both ran on the ``tk_top`` netlist of the RTL that first had ``tk_subsys``. ``make gls-reset`` was run again on the netlist of the final RTL (``make synth SYNTH_TOP=tk_top``) and passed, with no output x on any of 305 edges, in 360 s, of which 247 s simulating. ``make gls`` was not run again on the final RTL.

The simulator took 10 GB for the ``tk_top`` netlist on a machine short of memory and 15 GB on one with memory to spare, so run one simulation at a time. It ran the netlist at 0.5 to 1.6 cycles per second on a shared machine, against 60 to 200 for the RTL, and the slower figure is from a run that was short of memory.

What has not been run
---------------------

``tk_top`` has been neither laid out as a whole nor timed with its blocks in place, so the paths between the subsystem and the cores are timed only against the port delays of each block. The routed netlists have not been checked for equivalence with the RTL, and no DRC or LVS run beyond the router's own check has been made on them. The equivalence proofs and ``make gls`` were made on the RTL that first had the subsystem module, before the sort's compare stage, the admission lead and the retiming of the frozen-set generator, and were not repeated on the final RTL. Only ``make gls-reset`` was repeated on it.
