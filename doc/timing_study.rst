Turku-SCL decode-length study
=============================

The present decoder core walks the code tree node by node. Before fast nodes are designed, the reference model computes how long the same attempts would take with them, using the operation latencies that the present pipeline really has: one cycle for ``F`` and ``G`` at stages 1 to 6 and ``2^(s-6)`` cycles above, one cycle for ``COMBINE``, three cycles for an information leaf, and the planned fast-node costs of the Turku-SCL interface specification, section "Cycle costs". Rate-0 nodes of any size are taken whole, and Rate-1, repetition and single-parity-check nodes of at most 32 bits. Where a node qualifies for two fast types, the cheaper is taken.

Run it from the repository root::

  make timing-study

The figures are start to next start, that is the decode length ``C`` plus the turnaround of four cycles, for ``N`` = 512, ``K`` = 164 and ``L`` = 8 (``make timing-study``).

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 22 24

   * - ``E``
     - Rate matching
     - Node by node
     - With fast nodes
     - Target
   * - 432
     - puncturing
     - 2,414
     - 489
     - at most 1,200
   * - 864
     - repetition
     - 2,414
     - 500
     - at most 1,200
   * - 1,728
     - repetition
     - 2,414
     - 500
     - at most 1,200

With fast nodes every case meets the 1,200-cycle target with more than half of it to spare, so the pipeline needs no change before the fast nodes are added. The present node-by-node walk misses the target. The study counts cycles only and does not model the decoding itself, so the fast nodes still need the bit-exact model's agreement when they are designed.
