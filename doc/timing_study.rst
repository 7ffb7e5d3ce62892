Turku-SCL decode-length study
=============================

Each attempt's decode length ``C`` follows from its frozen set and list size through the cycle-cost table of the Turku-SCL interface specification, section "Cycle costs". The reference model walks the code tree with the same node classes as the core and adds up the operation lengths. Run the study from the repository root::

  make timing-study

The script exits with 1 when a figure misses its budget. The decode lengths, the cycles per operation and the worst-carrier estimate below are those that ``make timing-study`` prints.

Largest attempt
---------------

The figures are for ``N`` = 512 and ``K`` = 164, the longest attempt that the block decodes. Start to next start is ``C`` plus the turnaround of four cycles, and the target is at most 1,200 cycles at ``L`` = 8.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 12 12 12 24

   * - ``E``
     - Rate matching
     - ``L`` = 1
     - ``L`` = 2
     - ``L`` = 4
     - ``L`` = 8
     - Start to next start at ``L`` = 8
   * - 432
     - puncturing
     - 520
     - 624
     - 804
     - 956
     - 960
   * - 864
     - repetition
     - 537
     - 641
     - 821
     - 969
     - 973
   * - 1,728
     - repetition
     - 537
     - 641
     - 821
     - 969
     - 973

Only the Rate-1 and SPC nodes depend on the list size, so ``L`` = 1 sets the floor. Every selection registers its candidate metrics before the compares, so a payload or CRC leaf takes 4 cycles, a REP node 5 and each Rate-1 or SPC step 4. At ``L`` = 8 the Rate-1 and SPC steps take close to 60% of the walk (557 of 956 cycles at ``E`` = 432), and the 16 information leaves that stay in stage-1 nodes mixing payload and CRC bits take 64 cycles.

Worst carrier
-------------

A carrier with 48 attempts of this size at aggregation level 16, none of whose sets is cached, is planned on two idle cores. The estimate adds the trigger check (8 cycles), one expansion cycle and four planning cycles per attempt and the dispatch lead before the first start. Every attempt then waits for its set to be generated and loaded (320 cycles) and for rate recovery (148 cycles), and the last result is ready 16 cycles after its decode ends.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Cycles
     - Budget
   * - Trigger to the start of dispatch
     - 252
     -
   * - Trigger to the last result
     - 24,256
     - 32,000

The two cores alternate, so the set loads (640 cycles for two attempts) stay shorter than a decode and never hold a core idle after the first pair.
