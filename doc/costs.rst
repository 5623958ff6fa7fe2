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
   * - Override by the L1 BTB or TAGE in P2
     - P1 of the corrected successor
     - t+2 (1 bubble)
   * - Override by the corrector, the loop predictor or ITTAGE in P3
     - P1 of the corrected successor
     - t+3 (2 bubbles)
   * - Return predicted from the return stack in P1
     - P1 of the target block
     - t+1 (0 bubbles)
   * - Override by the L2 BTB in P4
     - P1 of the corrected successor
     - t+4 (3 bubbles)
   * - Predecode redirect raised in the F3 cycle ``f`` of a block
     - P1 of the corrected successor
     - f+2
   * - Back-end redirect, micro-op cache hit
     - First micro-op of the target on the bus
     - t+3
   * - Back-end redirect, ITLB and instruction cache hit
     - First micro-op of the target on the bus
     - t+6

A cycle in which the measured block waits in P1, for FTQ space or because
every entry of the return stack's in-flight buffer is in flight, adds one
cycle to its cost. Waits of other blocks do not.

A back-end redirect counts as a micro-op cache hit when the first block
after it hits in its first F2 cycle by the rule of :doc:`fetch` (Lookup),
whatever the instruction cache holds. Its micro-ops reach the bus in its
F3 cycle, ``t+3``, also when the hit does not cover the block's final end
or its prediction needs a correction, because delivery then corrects the
block from its lines (see :doc:`deliver`, Early hits). The rows below apply
to a redirect whose first block misses in the micro-op cache.

Misses and faults
-----------------

Under an ITLB miss or a cache miss, the first micro-op after a back-end
redirect comes later by the miss's wait. A block needs every line and page
that its 32 bytes touch, whether or not its final end reaches them, because
the fetch side does not know the final end in F2. ``r`` is the cycle of the
TLB response for the last page the block needs, and ``d`` the cycle of the
last beat of the last line it needs. The formulas hold when the TLB port and
the AR channel take each request at once.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - First micro-op on the bus
   * - ITLB miss, cache hit
     - r+6
   * - ITLB hit, cache miss
     - d+6
   * - Both
     - d+6
   * - A needed line whose last beat has arrived but which is not yet
       installed
     - max(t+6, d+6), because the line is read from its fill buffer
   * - First part faults without a fill (address not canonical, Bare
       address with bits 63 to 48 set, permission fault on an ITLB hit)
     - t+6
   * - TLB response with a fault
     - r+6
   * - AXI error response
     - d+6

The TLB request of the first page is accepted in t+2, and that of a
second page in the cycle after the first response. A fill's address is
accepted in t+3, or in r+3 when the translation missed. A line that is
never installed, such as an error line, is fetched again by the next block
that needs it once its buffer is freed, and that fill belongs to that
block.
