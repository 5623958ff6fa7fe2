Verification
============

The block is verified at the top level by a class-based, constrained-random
testbench in ``dv/``, and the FTQ also has a testbench of its own. Both
run in the simulator and in Verilator with assertions on. Expected values
come from the reference models and the program oracle, which are written
from this specification and never from the RTL. Where a model and the RTL
disagree, the specification decides which one is fixed.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Job
   * - Program generator
     - Builds a code image from the seed, with the segment kinds that the
       test weights (straight code, conditional branches, loops, calls and
       returns, indirect jumps, split instructions, fences, faults,
       illegal encodings). Memory around the code holds legal filler for
       the wrong path.
   * - Program oracle
     - Gives the correct path as a sequence of address, encoding, length,
       next address, direction and branch kind.
   * - Back-end model
     - Walks the correct path and checks each micro-op that rename takes.
       It sends a mispredict redirect when a correct-path micro-op's
       ``pred_target`` is wrong, injects redirects of the other causes,
       commits one block per cycle at most and drives rename backpressure.
   * - AXI model
     - Returns fills with random latency, out of order by ID, with
       interleaved beats and injected SLVERR and DECERR. It checks the
       rules of the AXI4 read master.
   * - Page-table model
     - Answers TLB misses for Sv39 and Sv48 mappings of all page sizes,
       with chosen page and access faults and random latency. It checks
       that one request is outstanding at a time.
   * - Decode model
     - Gives the expected fields of any encoding. It is table-driven by
       mnemonic masks, unlike the decoder.
   * - Predictor model
     - Sees the trace port and the commits and predicts each block from
       the rules of :doc:`predictors`. It checks the P1 prediction, the
       final prediction (direction per slot, end offset, target, provider)
       and that an override happens exactly when a later stage differs.
   * - Cost checker
     - Measures each event of :doc:`costs` and fails a test on any
       difference. An event that it cannot classify is an error.
   * - Watchdog
     - Fails a test that makes no progress for 8,000 cycles (the
       default of the test configuration).

Each test prints its progress while it runs and ends with one line,
``TEST PASSED <name> seed <n>`` or ``TEST FAILED <name> seed <n> (<k>
errors)``. A failing test also exits non-zero. Each run starts from a
random state of the registers that reset does not reach.

Running tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Command
     - Runs
   * - ``make test``
     - Every line of ``dv/tests/ci_list.txt`` and the FTQ testbench, then
       prints ``N passed, N failed``.
   * - ``make test TEST=ftq_flush_storm SEED=17``
     - One test with one seed.
   * - ``make test SIM=verilator``
     - The same tests under Verilator.
   * - ``make run PROG=sw/interp_dispatch.c``
     - Compiles the program, takes its committed path from the ISA
       simulator and replays it. Prints MPKI by provider, bubbles by
       redirect cause and the micro-op cache hit rate.
   * - ``make run PROG=sw/rvc_split.S DUMP=ftq``
     - As above, and also logs each fetch block with its provider,
       altpred and allocation.

Common checks
-------------

* Each correct-path micro-op matches the oracle in ``pc``, ``raw``,
  ``rvc``, ``offset``, ``ftq_idx`` and ``block_last``, and the decode model
  in its decoded fields.
* ``pred_taken`` and ``pred_target`` follow the rules of the rename bus.
* No micro-op of a flushed block reaches the bus after its redirect.
* The predictor model agrees on each final block, on the wrong path too.
* The cost checker finds each redirect and override at its stated cost.
* The AXI and TLB models find no protocol error.
* All RTL assertions hold, including the FTQ's check that each entry is
  committed or flushed exactly once.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``smoke``
     - Short mixed program in M mode.
     - Reset from a random state, first fetch at the reset vector after the
       sweep.
   * - ``straight_line_rate``
     - 3,000 instructions without branches.
     - Reports instructions per cycle on the decode path. Target 6.
   * - ``loops``
     - Loops with fixed and varying trip counts, biased branches.
     - L0 hits, P2 overrides, training visibility at ``c + 3``.
   * - ``calls_returns``
     - Nested and recursive calls, a call and a return in one 32-byte
       window.
     - Predecode redirects for missed calls.
   * - ``indirect``
     - Indirect jumps with several targets, in Sv39.
     - Back-end mispredicts of indirect targets.
   * - ``rvc_split``
     - 60% compressed code, 32-bit instructions split across blocks,
       lines and pages, in Sv39.
     - Carry-in, two half lines and two pages per block.
   * - ``ftq_flush_storm``
     - Back-to-back redirects of all causes at random entries and
       offsets, commits between them.
     - Oldest-first arbitration, redirect and commit of one entry in one
       cycle.
   * - ``ftq_full_redirect``
     - Long commit stall that fills the FTQ, then a mispredict at the
       youngest block, then a second one.
     - ``redirect_ready_o`` and the cost of both redirects.
   * - ``fence_i``
     - Self-modifying code with FENCE.I while fills are open, long AXI
       latency.
     - No stale bytes after the fence, new buffer and ID for a new miss.
   * - ``sfence``
     - SFENCE.VMA of each operand form while a TLB response is in flight,
       Sv39 and Sv48.
     - Late responses serve the fetch and are not installed.
   * - ``satp_priv``
     - Changes of privilege and satp between M, Sv39 and Sv48.
     - Translation follows the new setting after the redirect.
   * - ``faults``
     - Page and access faults in U mode, cross-page instructions whose
       second half faults, AXI errors.
     - Exception micro-ops with cause and ``tval``, non-canonical targets
       through ``target_hi``.
   * - ``faults_bare``
     - Faults, illegal encodings and system instructions in M mode.
     - Access faults for addresses with bits 63 to 48 set,
       illegal-instruction ``tval``.
   * - ``backpressure``
     - Rename ready held low for long stretches and toggled every cycle.
     - Groups held while stalled and withdrawn by redirects.
   * - ``reset_mid_traffic``
     - Two resets in mid-traffic, a redirect in the first cycle after each
       reset ends and during the sweep.
     - Ports quiet during reset, the redirect replaces the reset vector.
   * - ``ftq_unit``
     - FTQ testbench: allocation, fetch, redirects of all causes and
       offsets, commits and full queue.
     - Exactly-once commit or flush, order, the two-free-entries rule,
       ``redirect_ready_o``, the bypass and prediction readback.

These tests are planned for units that are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and check
   * - ``history_repair``
     - Redirects and overrides of all sources after blocks that add 0, 1
       and 2 history bits. Each fold equals the fold of the true history.
   * - ``tage_alloc``
     - Correlated branches that need long histories. Provider, altpred and
       allocation agree with the model.
   * - ``tage_useful_reset``
     - Reset period lowered to 256. Allocation in the reset cycle, writes
       to one bank of a flagged row, blocks predicted before the reset and
       trained after it.
   * - ``late_predictors``
     - Corrector, loop and ITTAGE overrides, including on the first block
       after a back-end redirect.
   * - ``loop_repair``
     - Mispredicts whose wrong path passes an inner loop branch.
   * - ``ras_overflow``
     - Recursion deeper than 32 and a full in-flight buffer, returns that
       hit in the L0 BTB.
   * - ``call_return_block``
     - A call and a return in one 32-byte window followed by a mispredict.
       The repaired stack equals the stack at the checkpoint.
   * - ``l2_btb``
     - Working sets larger than the L1 BTB, training writes that take the
       L2 port.
   * - ``uop_cache_loop``
     - Loop kernels that fit. Eight micro-ops per cycle and branch
       information written to the FTQ on each hit.
   * - ``uop_cache_end``
     - A block that grows past the lines that it was decoded through.
   * - ``uop_cache_pages``
     - Carry-in blocks at a page start and blocks with fetch faults, which
       must not be cached.
   * - ``uop_cache_fence_i``
     - FENCE.I and SFENCE.VMA while the micro-op cache supplies the line.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - A mispredicted branch whose 32-bit encoding straddles a page, with
       an ITLB miss on the second page
     - ``rvc_split`` (cover point ``split_branch_itlb_miss``)
   * - FENCE.I while the micro-op cache supplies that line
     - ``uop_cache_fence_i``, not built yet
   * - Allocation in the same cycle as the periodic useful reset
     - ``tage_useful_reset``, not built yet
   * - A call and a return in one fetch block, followed by a mispredict
     - ``calls_returns`` for fetch and predecode. The return stack is not
       built yet (``call_return_block``).
   * - A redirect with the FTQ full
     - ``ftq_full_redirect``, ``ftq_unit``
   * - Redirect and commit of the same entry in one cycle
     - ``ftq_flush_storm``, ``ftq_unit``
   * - Back-end redirect, predecode redirect and override in one cycle
     - ``ftq_flush_storm``
   * - Fill write, prefetch probe and demand fetch on one array
     - ``loops``, ``fence_i``
   * - Two misses on one line
     - ``fence_i``, ``loops``
   * - FENCE.I with fills open, with and without their data
     - ``fence_i``
   * - SFENCE.VMA while a TLB response is in flight
     - ``sfence``
   * - Redirect during the post-reset sweep
     - ``reset_mid_traffic``
   * - Access in the first cycle after reset ends
     - ``reset_mid_traffic``

Cover points
------------

A test that should reach a cover point and does not fails the coverage
run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Event
     - Test
   * - ``redirect_cause_offset``
     - Each redirect cause at offset 0, a middle offset and 15
     - ``ftq_flush_storm``
   * - ``redirect_commit_same``
     - Redirect and commit of one entry in one cycle
     - ``ftq_flush_storm``
   * - ``arbitration_sources``
     - Two or more redirect sources in one cycle, each source winning
     - ``ftq_flush_storm``
   * - ``ftq_65_held``
     - All 65 entries held with ``redirect_ready_o`` low
     - ``ftq_full_redirect``
   * - ``predecode_kinds``
     - Each of the three predecode corrections
     - ``calls_returns``, ``loops``
   * - ``l0_taken_hit``, ``p2_override``
     - L0-hit taken branch, P2 override
     - ``loops``
   * - ``carry_in_block``, ``carry_in_line``, ``carry_in_page``
     - Carried instruction across a block, a line and a page
     - ``rvc_split``
   * - ``split_branch_itlb_miss``
     - Mispredicted split branch with an ITLB miss on its second page
     - ``rvc_split``
   * - ``fill_merge``
     - A second miss merged into an open fill
     - ``loops``
   * - ``axi_error_beat``
     - SLVERR or DECERR on the first and on the second beat
     - ``faults``
   * - ``fence_i_open_fill``
     - FENCE.I with a fill open, data arrived and not
     - ``fence_i``
   * - ``sfence_forms``
     - Each SFENCE.VMA operand form with a response in flight
     - ``sfence``
   * - ``exception_causes``
     - Each exception micro-op cause, and a second-page ``tval``
     - ``faults``, ``faults_bare``
   * - ``bus_withdrawn``
     - A stalled group withdrawn by a redirect
     - ``backpressure``
   * - ``reset_in_traffic``
     - Reset with blocks in flight and fills open
     - ``reset_mid_traffic``

Reset
-----

The block has one reset domain, so each reset test resets the whole block
together with its models. ``smoke`` covers a reset alone from a random
state. ``reset_mid_traffic`` asserts reset with blocks in flight, fills
open and a TLB miss outstanding, checks that no port accepts or offers a
transfer during it, and sends a redirect in the first cycle after it ends.

Formal proofs
-------------

Formal proofs are not built yet. They will run at small sizes, each
property also written as concurrent SVA and checked in all simulations.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Property
     - Planned depth
   * - Each fold equals the fold of the true history after any sequence
       of blocks, overrides and redirects
     - Unbounded, by induction
   * - Each FTQ entry is committed or flushed exactly once
     - Unbounded, by induction
   * - The repaired return stack equals the stack at the checkpoint
     - Bounded, 24 cycles

Coverage and mutants
--------------------

Line and branch coverage comes from Verilator and must reach 90%, with a reason
for each exclusion. The coverage run is not built yet.

Mutation testing applies 30 one-line faults, drawn across the units and
half of them in control logic, each to a copy of the RTL, and runs the test
that the table names. The table (``dv/mutants.tsv``) holds the old text,
the new text and that test, and is committed before any run. A build error
is not a kill. A surviving mutant gets a new test or a proof that it is
equivalent, and at most two are waived, each with a reason. ``make
mutants`` runs the table.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Target
     - Value
     - Measured by
   * - Micro-ops per cycle from the micro-op cache on loop kernels that fit
     - 8
     - ``make run`` on ``sw/loop_*.c``, not built yet
   * - Instructions per cycle from the decode path on straight-line code
     - 6
     - ``straight_line_rate``
   * - Redirect and override costs
     - :doc:`costs`
     - Cost checker, all events of all tests
   * - Micro-op cache hit rate on the loop kernels
     - at least 85%
     - ``make run``, not built yet
   * - Training absorbs one committed block per cycle without stalling
       prediction
     - 1 per cycle
     - Predictor model, all commits of all tests
