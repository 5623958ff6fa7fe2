Redirect costs
==============

Every change of the fetch stream has a fixed cost. The testbench measures
each event of every test against this table, and any difference fails the
test. Cycle ``t`` is the P1 cycle of the block whose prediction changes,
or the cycle a back-end redirect is accepted.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Event
     - Measured
     - Cycles
   * - Taken branch that hits in the L0 BTB
     - P1 of the target block
     - t+1 (0 bubbles)
   * - Override by the L1 BTB or T0 in P2
     - P1 of the corrected successor
     - t+2 (1 bubble)
   * - Override by the corrector, loop predictor or ITTAGE in P3
     - P1 of the corrected successor
     - t+3 (2 bubbles), not built yet
   * - Override by the L2 BTB in P4
     - P1 of the corrected successor
     - t+4 (3 bubbles), not built yet
   * - Predecode redirect raised in the F3 cycle ``f`` of a block
     - P1 of the corrected successor
     - f+2
   * - Back-end redirect, micro-op cache hit
     - First micro-op of the target on the bus
     - t+3, not built yet
   * - Back-end redirect, ITLB and instruction cache hit
     - First micro-op of the target on the bus
     - t+6

Misses
------

Under an ITLB miss or a cache miss, the first micro-op after a back-end
redirect comes later by the miss's wait, as given below. ``q`` is the cycle
the TLB request is accepted and ``r`` the cycle of its response. ``a`` is
the cycle the fill's address is accepted and ``d`` the cycle of the fill's
last beat.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - First micro-op on the bus
   * - ITLB miss, cache hit
     - r + 6
   * - ITLB hit, cache miss
     - d + 6
   * - Both
     - d + 6

The fetch side states the exact cycles of ``q`` and ``a`` after ``t``.
