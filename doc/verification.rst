Verification
============

The block is verified at the top level by a class-based, constrained-random
testbench in ``dv/``. The FTQ and the decoder also have testbenches of
their own. All three run in the simulator and in Verilator with assertions
on. Expected values come from the reference models and the program oracle,
which are written from this specification and never from the RTL. Where a
model and the RTL disagree, the specification decides which one is fixed.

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
       It forms the 64-bit ``pc`` and ``pred_target`` of every micro-op as
       described under Upper address bits below, and compares them with
       the 64-bit path. It sends a mispredict redirect when a correct-path
       micro-op's ``pred_target`` is wrong, injects redirects of the other causes,
       commits one block per cycle at most and drives rename backpressure.
       A test can pause commits now and then while fewer than 48 blocks
       are held, so that they come in bursts.
       A micro-op from the micro-op cache whose end disagrees with the
       final prediction is checked in the next cycle against the predecode
       redirect of its block, because a corrected early hit sends that
       redirect one cycle after its micro-ops. When a back-end redirect of
       that block or an older one wins that cycle, the correction is
       dropped, and the micro-op is only counted, because its target was
       compared with the program when rename took it.
   * - AXI model
     - Returns fills with random latency, out of order by ID, with
       interleaved beats and injected SLVERR and DECERR. A test can name
       error sites, whose demand fills get an error at a set rate. It
       tells a prefetch from a demand fill by the ``prefetch_issued``
       event of the same cycle, which is registered and so arrives a cycle
       late, and some prefetches of an error site therefore get an error
       too. It checks the rules of the AXI4 read master. A test can
       instead have it answer every burst whole and in the order of the
       addresses, with the first beat a set number of cycles after the
       address cycle at the earliest and the second beat in the next
       cycle. The model then fails the run unless the earliest first beat
       came exactly that many cycles after its address. A test whose code
       fits the cache and runs no FENCE.I can also have it fail a second
       burst for any line.
   * - Page-table model
     - Answers TLB misses for Sv39 and Sv48 mappings of all page sizes in
       both halves of the address space,
       with chosen page and access faults and random latency. It checks
       that one request is outstanding at a time.
   * - Decode model
     - Gives the expected fields of any encoding. It is table-driven by
       mnemonic masks, unlike the decoder.
   * - Predictor model
     - Sees the trace port and the commits and predicts each block from
       the rules of :doc:`predictors`. It checks the P1 prediction, the
       final prediction on ``final_*`` and ``final4_*`` (direction per
       slot, end offset, target, provider, altpred), the tracker
       checkpoint of every block, ``theta`` in every cycle, the read cycle,
       the write and the busy write cycle of every accepted L2 update,
       every lost read,
       and that an override happens exactly when a later stage differs. It
       holds every table of the corrector, loop predictor and L2 BTB with
       their training and forwarding, and decides each L2 update request
       and its way as the L2 BTB does. It also checks that every commit
       with a taken transfer ends at it. The model finds branches from the
       program image. It takes the first faulting parcel of each block
       from the test's memory and page tables when the block is allocated,
       because an earlier redirect of the block can withdraw the exception
       micro-op before rename takes it. A fault that the memory does not
       show, such as an injected L2 error, is taken from the exception
       micro-op that rename takes, and from the fetch response probe
       (see L2 errors below). Predecode
       treats a faulting part as zero, so the model leaves the branches
       from the fault on out of training and out of its predecode check,
       and counts every parcel from the fault to the corrected end as the
       end of an instruction.
   * - Cost checker
     - Measures each event of :doc:`costs` and fails a test on any
       difference. P3 overrides are classed by cause (ITTAGE, corrector,
       loop predictor) from the predictor model, and P4 overrides apart. An event that it cannot classify is an error. It also
       checks five bits of ``events_o`` against the trace in every cycle,
       as described below.
   * - Cover monitor
     - Counts the cover points of the table below from the ports and the
       trace, and prints them at the end of each run.
   * - Micro-op cache monitor
     - Places each ``uop_cache_access`` and ``uop_cache_hit`` on its block,
       counts the micro-ops of each path on the bus, checks
       ``block_committed`` and ``uop_cache_committed`` on every commit, gives
       each committed block that missed the cache its cause, and checks the
       rules of the cache that the ports show, as described under Micro-op
       cache tests.
   * - Fetch response probe
     - Sits beside ``dif_fetch`` and ``dif_deliver`` and passes to the
       predictor model each block that F1 takes (``fetch_req``) and each
       response that delivery takes (``fetch_resp``), with its FTQ index
       and the faults of its parts. A netlist build has no probe, so the
       model then takes L2 errors from the bus alone.
   * - Decode rate probe
     - Sits beside ``dif_deliver`` and reads its stage signals. Over the
       window of a rate test it counts the micro-ops that leave decode, the
       micro-ops from the micro-op cache on the bus, and every cycle with
       fewer than six from decode under one cause (see Decode path rate).
   * - Watchdog
     - Fails a test that makes no progress for 8,000 cycles (the
       default of the test configuration).

The event check runs in every cycle out of reset. ``redirect_backend``,
``redirect_predecode``, ``override_p2`` and ``override_p4`` must be set
exactly when ``trace_o`` reports a winner from that source,
``l2_read_lost`` exactly when the block on ``alloc_*`` lost its L2 read, ``bus_stall`` when a
micro-op is valid and ``uop_ready_i`` is low, and ``bus_empty`` when slot 0
is not valid. Every run first checks that each event sits at the bit of
``events_o`` that :doc:`interface` gives it. The micro-op cache monitor
checks ``block_committed`` and
``uop_cache_committed`` (see Micro-op cache tests). The other bits of
``events_o`` are only counted.

Each test prints its progress while it runs and ends with one line,
``TEST PASSED <name> seed <n>`` or ``TEST FAILED <name> seed <n> (<k>
errors)``. A failing test also exits non-zero. Each run starts from a
random state of the registers that reset does not reach.

Running tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Runs
   * - ``make test``
     - Every line of ``dv/tests/ci_list.txt``, the FTQ testbench with
       seeds 1 to 3, the decoder testbench with seeds 1 and 2, and any run
       of the known-failure list that the CI list does not hold. It prints
       each known failure apart and ends with ``N passed, N failed``.
   * - ``make test TEST=ftq_flush_storm SEED=17``
     - One test with one seed.
   * - ``make test SIM=verilator``
     - The same runs under Verilator.
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every shipped build.
   * - ``make elab``
     - Reads the whole design into synthesis and checks it for unintended
       latches, combinational loops and undriven or multiply driven nets.
   * - ``make formal``
     - The FTQ, history, return stack and loop tracker proofs described below.
   * - ``make mutants``
     - The mutant table against its tests.
   * - ``make coverage``
     - Line, branch and cover-point coverage of the ``make test`` runs in
       Verilator.
   * - ``make synth``
     - Synthesis of the whole design.
   * - ``make gate-test``
     - The netlist of ``make synth`` in the simulator, started from X,
       with one top-level test and the X-start bench (see Gate-level test).
   * - ``make equiv``
     - Equivalence of each laid-out unit's routed netlist to its RTL, on
       the results of ``make pnr``.
   * - ``make run PROG=sw/interp_dispatch.c``
     - Compiles the program, takes its committed path from the ISA
       simulator and replays it. Prints MPKI by provider, bubbles by
       redirect cause, the micro-op cache hit rate and the tables of
       micro-op cache miss causes (see Micro-op cache tests).
   * - ``make run PROG=sw/rvc_split.S DUMP=ftq``
     - As above, and also logs each fetch block with its provider,
       altpred and allocation.
   * - ``make kernels``
     - ``make run`` on every ``sw/loop_*`` program, then one line per
       kernel with its micro-ops per block, hit rate of committed blocks,
       tag hit rate and micro-ops per cycle from each path against the
       targets, then the miss cause
       tables of all kernels side by side. It fails when a kernel misses a
       target or prints no figures or tables.

Test builds set the ``U_RESET_PERIOD`` parameter of ``dif_ifu_top`` to
1,024 with the define ``DIF_U_RESET_PERIOD``, so that a run of a few
thousand TAGE updates meets several useful-counter resets. ``make test``
and ``make coverage`` use this build in the simulator and in Verilator.
``make run`` builds its own Verilator testbench in ``build/verilator/run``
with the shipped period of 262,144. The testbench top passes the period in
force to the environment in ``dif_env_pkg::u_reset_period``, which the
checks and the predictor model read.

CI runs ``.ci/run``, which calls ``make lint``, ``elab``, ``test``,
``coverage``, ``formal`` and ``mutants`` in that order and fails if any of
them fails. ``make synth``, ``make pnr``, ``make equiv``,
``make gate-test`` and ``make run`` are not part of CI.

Known failures
~~~~~~~~~~~~~~

``dv/tests/known_failures.txt`` lists runs that fail on an open design
problem, one line each with the test, the seed and the reason. ``make
test`` runs them, reports each one as ``known failure`` and leaves them
out of the failed count, so they do not fail the target. A listed run that
passes is reported as ``known failure now passes``, and you should then
remove its line.

Four runs are listed now: ``cold_pass_unaligned`` and
``cold_pass_unaligned_latency4`` at seeds 1 and 17, which give 5.99
instructions per cycle against six (see First pass at the ports).

Common checks
-------------

* Each correct-path micro-op matches the oracle in ``pc``, ``raw``,
  ``rvc``, ``offset``, ``ftq_idx`` and ``block_last``, and the decode model
  in its decoded fields.
* ``pred_taken`` and ``pred_target`` follow the rules of the rename bus.
* No micro-op of a flushed block reaches the bus after its redirect.
* No slot of the rename bus is valid while ``rst_ni`` is low or in the
  first cycle after it rises.
* The predictor model agrees on each final block, on the wrong path too.
* The cost checker finds each redirect and override at its stated cost,
  and the checked performance events agree with the trace.
* The AXI and TLB models find no protocol error.
* Each useful-counter reset on the trace (``u_reset``) falls in the cycle
  that reports a TAGE update (``train_tage_valid``) whose count since reset
  is a multiple of the period, and every such update has one.
* ``sweep_busy`` is high in the 4,096 cycles after each release of
  ``rst_ni``, counted from the first cycle sampled with ``rst_ni`` high,
  and low from then until the next reset. No block is allocated
  (``alloc_valid``) in those cycles. The last of them reports the reset
  winner (``RSRC_RESET``, index 0, target ``reset_vector_i``) unless a
  back-end redirect was accepted during the sweep, that cycle included.
  No other cycle reports one, in reset or out of it, and neither does the
  last cycle after such a redirect.
* All RTL assertions hold. The FTQ properties of the formal harness are
  bound into ``dif_ftq`` in the top-level testbench as well as in the FTQ
  testbench, so every run checks that each entry is committed or flushed
  exactly once.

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
     - 3,000 instructions without branches, run four times, so that the
       micro-op cache and decode alternate.
     - At least 6 instructions per cycle on the bus from the 4,000th
       instruction to the end, from both paths together. Prints the short
       cycles of decode by cause.
   * - ``decode_rate``
     - 12,000 instructions without branches, run once from a cold
       instruction cache and micro-op cache.
     - At least 6 instructions per cycle from decode between the 2,000th
       and the 11,000th instruction, and no micro-op from the micro-op
       cache in that window. Prints the short cycles of decode by cause.
   * - ``decode_rate_warm``
     - 8,000 instructions without branches and an SFENCE.VMA, run twice.
       The code fits the instruction cache but not the micro-op cache, and
       the SFENCE.VMA clears the micro-op cache before the second pass.
     - As ``decode_rate``, between the 9,000th and the 15,500th
       instruction, which lie in the second pass.
   * - ``cold_pass_rate``
     - 2,049 plain 32-bit instructions from a line-aligned top, then an
       SFENCE.VMA and a jump back to the top, from a cold instruction
       cache and micro-op cache in M mode. The L2 model answers whole
       bursts with the first beat 6 cycles after the address, the AR
       channel and rename are always ready.
     - At least 6 instructions per cycle at the ports over the first pass,
       from the top to the SFENCE.VMA (see First pass at the ports), at
       least 2,049 instructions in that window, no micro-op from the
       micro-op cache in it and no line fetched twice from the L2. Prints
       the short cycles at the ports and in decode by cause.
   * - ``cold_pass_latency4``, ``cold_pass_unaligned``,
       ``cold_pass_unaligned_latency4``, ``cold_pass_line_cross``,
       ``cold_pass_line_cross_latency4``, ``cold_pass_half_rvc``,
       ``cold_pass_half_rvc_latency4``, ``cold_pass_rvc``,
       ``cold_pass_rvc_latency4``
     - As ``cold_pass_rate``, with the first beat 4 cycles after the
       address (``latency4``), a top at a parcel from 1 to 15 of its
       64-byte line drawn from the seed (``unaligned``) or from 17 to 31,
       so that the first block crosses into the next line
       (``line_cross``), each instruction
       compressed at a chance of one half (``half_rvc``), or every
       instruction compressed (``rvc``).
     - As ``cold_pass_rate``. The four ``unaligned`` runs are listed known
       failures at 5.99 (see First pass at the ports).
   * - ``loops``
     - Loops with fixed and varying trip counts, biased branches.
     - L0 hits, P2 overrides, training visibility at ``c + 3``.
   * - ``calls_returns``
     - Nested and recursive calls, a call and a return in one 32-byte
       window.
     - Predecode redirects for missed calls.
   * - ``indirect``
     - Indirect jumps with several targets, in Sv39, and switch loops and
       virtual calls, 16 passes each, whose target follows one or two
       random branches before them, for 40,000 instructions.
     - Back-end mispredicts of indirect targets. ITTAGE gives final targets
       from its tagged tables, and at most 20% of the correlated jumps
       mispredict after their first half.
   * - ``rvc_split``
     - 60% compressed code in Sv39. Each split instruction is reached by
       straight code from a 32-byte aligned target one to three windows
       before its window, line or page boundary, so every block on the way
       falls through and the instruction in parcel 15 is carried. Some
       split instructions are conditional branches, and some are the
       target of a conditional branch, so a back-end redirect lands on a
       32-bit instruction in parcel 15.
     - Carry-in across a window, a line and a page, two half lines and two
       pages per block.
   * - ``ftq_flush_storm``
     - Back-to-back redirects of all causes at random entries and
       offsets, commits between them. FENCE.I and SFENCE.VMA segments
       sit at a random offset, are carried into offset 0 or end in parcel
       15.
     - Oldest-first arbitration, redirect and commit of one entry in one
       cycle.
   * - ``prefetch_ahead``
     - 3,000 instructions without branches, AXI latency of 40 to 80
       cycles.
     - At least one prefetch fill is sent while fetch waits on its own
       fills.
   * - ``ftq_full_redirect``
     - Long commit stall that fills the FTQ, then a mispredict at the
       youngest block, then a second one.
     - ``redirect_ready_o`` and the cost of both redirects.
   * - ``fence_i``
     - Self-modifying code with FENCE.I while fills are open, AXI latency
       of 20 to 80 cycles. A fence patches a plain instruction, or a JAL
       under a live BTB entry into a JAL to another target or into a plain
       instruction.
     - No stale bytes after the fence, new buffer and ID for a new miss,
       all three predecode corrections.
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
   * - ``fault_branches``
     - Loops of 12 passes into a block whose first part holds a branch of
       random outcome back to the loop, and whose second part is a page
       without execute permission, a page that the walker faults, a page
       with a walker access fault or an L2 error line. The second part
       holds branches that only the image shows. Most plain instructions
       are compressed, so the fault micro-op often comes in a later bus
       group than the branch. In U mode under Sv39, with random rename
       backpressure and 2% injected redirects, for 12,000 instructions.
     - At least 20 commits of such a block whose fault micro-op rename
       took, and 20 whose fault micro-op an earlier redirect of the block
       withdrew while its predecode reached the fault (cover points).
   * - ``l2_error_branches``
     - Loops of 12 passes into blocks as in ``fault_branches``, whose good
       part holds 10 to 15 parcels with a random branch in its first four,
       and whose second line holds good code with short forward branches.
       Demand fills of these lines get SLVERR or DECERR 90% of the time,
       and FENCE.I segments in the main loop make them miss again. In U
       mode under Sv39, with random rename backpressure and 6% injected
       redirects, for 60,000 instructions.
     - The predictor model on blocks whose predecode met an injected L2
       error. At least 20 commits of such a block with a branch behind the
       error whose fault micro-op rename took, and 20 whose fault micro-op
       an earlier redirect of the block withdrew while its predecode
       reached the error (cover points).
   * - ``backpressure``
     - Rename ready held low for long stretches and toggled every cycle.
     - Groups held while stalled and withdrawn by redirects.
   * - ``reset_mid_traffic``
     - Two resets in mid-traffic, each asserted while blocks are in flight
       and an AXI burst is open, with AXI latency of 20 to 80 cycles. A
       redirect is sent in the first cycle after each reset ends.
     - Ports quiet during reset and the rename bus empty in the first
       cycle after it. The redirect names the reset vector itself, so only
       ``sweep_redirects`` shows that a redirect replaces it.
   * - ``sweep_redirects``
     - A reset from a random state and six in mid-traffic, with straight
       code, conditional branches, loops and calls in S mode under Sv39,
       for 10,500 instructions. The first sweep gets no redirect. The six
       others get one case each, in an order drawn from the seed: no
       redirect, one in the first sweep cycle, one in a random middle
       cycle, two at random sweep cycles, one in the last sweep cycle and
       one in the cycle after the sweep.
     - Each redirect is accepted and wins in its own cycle. The first
       block is allocated in the cycle after the sweep, at the newest
       target of the sweep or else at the reset vector. A redirect in the
       cycle after the sweep wins as an ordinary back-end redirect, and the
       first block then follows one cycle later at its target. Every case
       is checked after a reset in mid-traffic (cover points), and the run
       fails if fewer than six such resets were made.
   * - ``history_repair``
     - Conditional branches alone and in pairs within one window, loops,
       calls, indirect jumps, FENCE.I and SFENCE.VMA. The back end injects
       exceptions, trap returns, replays and forced mispredicts with at
       most one cycle of delay, and sends 30% of its mispredict, FENCE.I
       and SFENCE.VMA redirects a second time, one or two cycles after the
       first is accepted, while the named block is still held.
     - The checkpoint of every block against the predictor model. Repairs
       of every cause and source, a winner right after a repair, and a
       winner that meets a P2 request (cover points).
   * - ``tage_useful_reset``
     - Conditional branches alone and in pairs, 80% of them with random
       outcomes, and a few loops, for 120,000 instructions at the test
       period of 1,024 updates.
     - At least four useful-counter resets. Allocation in a reset cycle,
       a write to one bank of a flagged row, and blocks predicted before a
       reset that train after it (cover points).
   * - ``tage_alloc``
     - A loop with one random branch and four copies of its outcome, run
       for 60 passes. Each copy lies 80, 170, 350 and 700 history bits
       after the branch before it, which is beyond the length of the table
       below T5, T6, T7 and T8 in turn. Between them run loops of a
       never-taken branch and a back edge, with more than five taken
       branches, so the path history keeps no trace of the random outcome.
       Every branch and loop has a 32-byte window of its own, so that each
       block holds at most two branches and adds the same history bits in
       every pass.
     - T5 to T8 each provide a final prediction and take an allocation.
       After the first half of its runs, each copy mispredicts at most 10%
       of its remaining runs.
   * - ``tage_decay``
     - A loop with two random branches, a copy of each 10 history bits
       after it, and a far copy of the second branch 600 bits after its
       near copy, run for 300 passes. The filler and windows are those of
       ``tage_alloc``.
     - Decays on ``train_decay`` (cover point), each one checked by the
       predictor model.
   * - ``tage_reset_alloc``
     - Two segments, each with two random branches, a copy of each 10
       history bits after it and a copy of the second 12 bits after that,
       so that the last copy's four contexts share one T3 row and bank
       (see below). Commits pause for 100 to 200 cycles at a rate of 2%
       per cycle, for 200,000 instructions at the test period.
     - At least 40 useful resets, 10 allocations whose table the epoch
       rule decided and 4 whose table the stale rule decided (cover
       points).
   * - ``call_return_mispredict``
     - A call and a return in one 32-byte window, in either address order,
       with a random branch before each of them in the window and one after
       it. In other windows the return, or an indirect call, is the third
       branch behind two random branches. Calls to nested functions and
       shallow recursion. 3% of the correct micro-ops get a forced
       mispredict, and 20% of the redirects are sent twice.
     - The return check below, over all returns after the first 30% of the
       run and over the first return after each winner.
   * - ``ras_overflow``
     - Recursion 33 to 60 deep and back, with a random branch on the way
       down and on the way up, 2% injected exceptions, trap returns and
       replays, 2% forced mispredicts, slow commits and rename bursts.
     - The return check below. At least one cycle waits on a full
       in-flight buffer (``ras_full``).
   * - ``ras_repair``
     - Calls, returns, recursion, virtual calls and switch loops mixed with
       FENCE.I and SFENCE.VMA, each followed by a call, injected redirects
       of every cause and forced mispredicts, 30% of them sent twice, with
       at most one cycle of delay and commits in the redirect's cycle.
     - The return check below on the wrong paths of every winner source,
       back to back and in one cycle with a P2 or P3 request. Each
       back-end cause, predecode, P2 and P3 repairs a block with a stack
       operation (cover point).
   * - ``indirect_history``
     - Switch loops and virtual calls, 16 passes each, whose target follows
       one or two random branches before them, each in a window of its own,
       behind a filler of 30 history bits.
     - ITTAGE gives final targets from its tagged tables, and at most 10%
       of the correlated jumps mispredict after their first half.
   * - ``ittage_alloc``
     - A loop with one random branch and six indirect jumps whose target
       follows it, run for 80 passes. The jumps lie 10, 40, 80, 170, 350
       and 700 history bits after the branch, which is beyond the length of
       the table below I1 to I6 in turn, with the filler of ``tage_alloc``.
     - I1 to I6 each provide a final target and take an allocation. After
       the first half of its runs, each jump mispredicts at most 10% of its
       remaining runs.
   * - ``ittage_regions``
     - Switch loops, virtual calls and short loops around a jump with
       random targets, in machine mode without translation. The cases are
       placed in 24 regions of 1 MiB from ``0x1_0000_0000`` on, each case in
       the next region, so that the targets wrap the 16-entry region table
       many times. A jump case comes back through a second
       indirect jump with one target. Commits lag by up to 12 cycles.
     - More than 16 regions are trained. ITTAGE sends at least one block
       to the right bits 19 to 1 in another region (a stale pointer). At
       least one ITTAGE target lies in a region written by the commit of
       cycle ``c`` for a block whose P1 is in ``c + 3`` or ``c + 4``, and
       none for a block whose P1 is earlier. The exception is a region
       that an entry rewritten less than 3 cycles before the block's P1
       still held, because the block reads that entry's old contents. The
       accuracy of the jumps is not bounded, because the replaced regions
       make them mispredict by design.
   * - ``loop_repair``
     - Loops nested two or three deep with fixed trip counts, 3 to 40 in
       the innermost loop, in M mode, for 80,000 instructions. FENCE.I and
       SFENCE.VMA take turns in half of the outer bodies, and each FENCE.I
       patches a jump. Other nests walk 40 blocks in their inner body,
       five in each of eight L1 BTB sets, so that every block overflows the
       L1 set and the L0 BTB and comes from the L2 BTB in P4 while the
       inner loop's tracker counts. Chains of jumps run between the nests.
       2% injected exceptions, trap returns and replays, 2% forced
       mispredicts, 20% of the redirects sent twice.
     - The loop check below, ``DIR_LOOP`` on ``final_*``, the final-cycle
       and L2 checks below.
   * - ``late_predictors``
     - Chains of jumps larger than the L1 BTB, 12% of the hops with a
       branch of random outcome in front of the jump, and 4% followed 32
       bytes on by a switch whose target follows a random branch, so that
       the hop's fall-through in P3 runs into the switch. Six blocks in one
       L1 set with alternating branches, nested loops, biased branches and
       FENCE.I, with 1% injected redirects and 2% forced mispredicts.
     - Final-cycle and L2 checks below, 500 P4 overrides at least. No P2 or
       P3 override wins over a due P4 override, no P2 override over a due
       P3 override, and an accepted back-end redirect always wins.
   * - ``l2_btb``
     - Three chains of 700 to 800 jumps, 10% of the hops with a conditional
       branch of a random rule in front of the jump, run about seven times.
     - At least 2,000 P4 overrides and 2,000 final predictions from the L2
       BTB, and a lost L2 read. The final-cycle and L2 checks below.
   * - ``l2_alias``
     - A loop of 16 passes through nine blocks 8 KiB apart in one L1 BTB
       set and one instruction cache set, each opened by an alternating
       branch and ended by an indirect jump to a partner block, whose start
       differs in bits 1, 11 and 27. The flips cancel in the L2 set and
       tag, so a block and its partner share one L2 entry, and the
       partner's indirect jump lies at another offset. In M mode, without
       compressed code, for 30,000 instructions.
     - At least 2,000 P4 overrides and 500 P4 overrides of a block whose
       P2 or P3 override won. The final-cycle and L2 checks below.
   * - ``l2_stale``
     - A loop of 16 passes through nine blocks 8 KiB apart in one L1 BTB
       set, each opened by an alternating branch over two instructions
       and ended by a jump to the next block. Nine FENCE.I in the main
       loop patch each branch in turn to skip one instruction or two.
       Commits wait up to 30 cycles, so they come in bursts. In M mode,
       without compressed code, for 6,000 instructions.
     - At least 20 P4 overrides of a block whose P2 or P3 override won,
       from an L2 entry that the block itself wrote. The final-cycle and
       L2 checks below.
   * - ``corrector``
     - Loops of 24 passes around 6 to 12 forward branches, for 150,000
       instructions. Three in four
       lean 80% to 92% one way by address, with outcomes that follow no
       history, and every fourth is even. Other loops run through pairs of
       branches with opposite biases, each opening a block reached by a
       jump, whose starts differ in bits 1 and 13. The pair then shares one
       T0 counter but not a C0 row.
     - The corrector check below.
   * - ``btb_alignment``
     - Four straight runs of 96 blocks, each entered at its own alignment,
       with one never-taken branch in every 32-byte window.
     - The BTB set check below. Reports the L1 and L2 sets that the runs
       use and their L1 BTB misses after warm-up.
   * - ``btb_stable_end``
     - Windows reached by a jump. Half hold two never-taken branches and a
       jump, and half an alternating branch that skips a never-taken one,
       with the jump in the next window.
     - After warm-up a three-branch block ends after its second branch and
       predecode never corrects it. A block whose alternating branch is
       predicted not taken lists its second slot in P1 and in its final
       prediction, and these blocks write the L2 BTB at most once each.
   * - ``ras_coroutine``
     - Calls into two coroutines that resume each other through JALR with
       rd and rs1 x1 and x5, a call through x1 into x1 on the way, 3%
       injected redirects and 3% forced mispredicts, 20% of them sent
       twice.
     - The return check of the return stack tests, and the swap check
       below, also on the first swap after each winner.
   * - ``l2_write_policy``
     - Loops around indirect jumps with four to eight targets in random
       order, and alternating windows as in ``btb_stable_end``.
     - After warm-up a block whose target ITTAGE gave, or an alternating
       window, writes the L2 BTB at most once.
   * - ``l2_coherence``
     - Loops through 12 blocks of one L2 set, each with an alternating
       branch before its jump, and chains of 500 to 700 jumps.
     - The final-cycle and L2 checks, the predictor model's L2 update
       checks, and the written-entry check below.
   * - ``swept_entries``
     - Never-taken branches and indirect jumps at the program start, run
       four times through an indirect jump so that the global history
       stays zero, then mixed code.
     - The swept-entry check below.
   * - ``ittage_training``
     - Switches whose four cases lie at one offset in successive 1 MiB
       regions, region spins and correlated switches.
     - The predictor model's ITTAGE training and allocation checks, and the
       swept-entry check.
   * - ``loop_second_slot``
     - One nest of three loops whose inner and middle back edges share a
       block, with inner trips of 6 to 12 and a random branch in the inner
       body.
     - The loop exit check below on the middle back edge.
   * - ``loop_aging``
     - A loop whose back edge shares its T0 counter with a never-taken
       branch that the body visits, so that an iteration mispredicts
       before any exit, inside an outer loop.
     - The loop exit check below on the inner back edge.
   * - ``l2_quiet_loop``
     - A loop through 28 blocks of one L1 BTB set, each of six plain
       instructions and a jump, at 16 alignments in one 8 KiB area and 12
       in the next, for 30,000 instructions.
     - The quiet-loop check of Training rule tests below, and the
       final-cycle and L2 checks.
   * - ``l2_window_replace``
     - Eight groups of nine blocks that share an L2 set, among them a
       function whose branch is taken on every fourth call, called four
       times a pass, with five resets in mid-traffic so that the sets are
       filled again from empty.
     - The window check of Training rule tests below.
   * - ``ittage_region_alias``
     - A loop of 16 indirect calls that alternate between two pools of 16
       regions, so that every pass writes each region entry once, and a
       call right behind one of them to its new region at another offset,
       for 20,000 instructions.
     - The region check of Training rule tests below, and the predictor
       model's ITTAGE checks.
   * - ``loop_train_gaps``
     - Two loops whose back edge is the third branch of its window, behind
       a never-taken branch and a random branch to it, with trips of 4 to
       8, for 80,000 instructions. The first walks nine blocks in each L1
       set of the window, of the back edge's block starts and of the loop
       top, and visits a partner of its window that shares its L2 entry
       and holds the two first branches only. The second floods two of
       these sets. Each loop enters its window through another random
       branch.
     - The trip check of Training rule tests below.
   * - ``hibits_bare_high``
     - The main loop, its functions and the targets of its indirect calls
       between 2^47 and 2^48 in M mode, with the reset vector there:
       straight code with 50% compressed instructions, split instructions,
       branches, loops, calls and returns, for 20,000 instructions. 2%
       injected exceptions, trap returns and replays, and two resets in
       mid-traffic.
     - The checks of Upper address bits below in that area: at least
       10,000 micro-ops, 100 carried instructions, 500 taken transfers
       predicted within the area, 50 first blocks after a back-end redirect
       and one after reset.
   * - ``hibits_bare_edge``
     - In M mode, with the code between 2^48 - 2^32 and 2^48, the main loop
       jumps four times in a loop to one of the last 32 windows below 2^48
       and runs straight into 2^48, where the fault resumes after the jump,
       for 20,000 instructions. With an odd seed the last instruction before 2^48 is
       32 bits wide and starts in the last parcel.
     - At least 20 access faults at 2^48 with ``exc_tval``
       0x0001_0000_0000_0000 in blocks that fall through from the block
       before, no fault before them, and 6,000 micro-ops between 2^47 and
       2^48.
   * - ``hibits_sv39``
     - In U mode under Sv39, the main loop calls code in the top page that
       runs straight across zero into page zero, with a 32-bit instruction
       split across zero. Two nested loops there branch back across zero,
       the inner one to a 32-byte aligned top and the outer one to an
       unaligned top, so that the split instruction is carried into the
       block at zero and split inside one block. The code then jumps back
       into the top page, forward into page zero, and indirectly to the
       top page and back before it returns. Other
       segments jump four times in a loop to the non-canonical address
       0x0000_8000_0000_1000 and resume after the jump. 60,000
       instructions.
     - At least 50 steps across zero, 50 split instructions across zero
       (20 of them carried and 10 in a block that holds both halves), 5,000
       micro-ops in the top page, and after two runs of each site 40 jumps
       across zero that never mispredict, 40 predicted taken back edges
       across zero, 40 predicted indirect jumps across zero with at most
       10% mispredicted, and 10 predicted jumps to the non-canonical
       address, whose fault has that ``exc_tval``.
   * - ``hibits_sv48``
     - As ``hibits_sv39`` in S mode under Sv48, with three more cases, for
       120,000 instructions. Calls to 0x0000_7fff_0000_0100 jump on to
       0xffff_8000_0000_0200, more than 2^47 away, and from there into the
       code before zero. Each such call is followed by a call to
       0xffff_c000_0000_0800 or a little above, which calls a return
       placed exactly 2^47 above the return address, which the rule counts
       as negative. Other segments run four times in a loop straight from
       the last 32 windows below 2^47 into 0x0000_8000_0000_0000, which is
       not canonical, while 0xffff_8000_0000_0000 is mapped, and resume
       after their jump.
     - The checks of ``hibits_sv39``, at least 10 jumps more than 2^47
       away, each of which the back end must redirect and which fetch then
       follows to the right target, 10 returns exactly 2^47 below their
       block's start predicted after two runs of their site with at most
       10% mispredicted, and 10 page faults at 0x0000_8000_0000_0000
       reached by sequential fetch.
   * - ``ftq_unit``
     - FTQ testbench: allocation, fetch, redirects of all causes and
       offsets, commits and full queue.
     - Exactly-once commit or flush, order, the two-free-entries rule,
       ``redirect_ready_o``, the bypass and prediction readback.
   * - ``decode_unit``
     - Decoder testbench (``dv/decode``): every 16-bit parcel that is not
       the start of a wider instruction, a sweep of the 32-bit major
       opcodes, ``funct3`` and bits 31 to 25 with random register fields,
       and 300,000 random words.
     - Expansion and decoded fields against the decode model, and every
       micro-op operation decoded at least once.
   * - ``ras_unit``
     - Return stack testbench (``dv/ras``): random P1 pushes, pops and
       swaps, repairs to stored checkpoints with random corrected
       operations, commits that replay each block's last operation, and a
       reset in traffic, in five traffic mixes.
     - ``top_valid_o``, ``top_addr_o``, ``ckpt_o`` and ``full_o`` every
       cycle against a list model of the stack, and 20 corner cases
       reached, among them a full buffer, a repair whose checkpoint top
       commits in that cycle, and swaps on an empty stack, in repairs and
       at commit.
   * - ``ittage_unit``
     - ITTAGE testbench (``dv/ittage``): lookups from a pool of repeating
       starts and histories, random region tables, random field writes,
       30% of them to the row read in the same cycle, and a reset with a
       second sweep. After the first sweep it looks up the starts
       ``0x800000b0`` and ``0x8000019a`` with path bits that cancel their
       row difference.
     - Every P2 output every cycle against a model of the tables, and each
       source, the yield rule, both same-cycle and next-cycle row
       collisions, and lookups whose tag hash is 0 on a swept entry
       reached. The two starts must share their row and differ in tag in
       every tagged table.
   * - ``itttrain_unit``, ``itttrain_commit``
     - ITTAGE training testbench (``dv/itttrain``) with random committed
       blocks and forwarding, and a testbench of the ITTAGE hand-off and
       stack step of BTB training.
     - Every write, ``alloc_o``, ``attempt_o`` and the region copy at
       ``c + 4``, and ``itt_train_o`` and the stack step at ``c + 2``. The
       runs must reach a pointer that names the committed region but gave
       another address at prediction, a pointer whose region was replaced
       after it gave the committed address, such a target rewritten at
       ``ctr`` 0, and an ``alt_differs`` that a forwarded target changes.
       These references are written with their units, so they are not
       independent of them. The top-level predictor model is.
   * - ``sc_unit``
     - Corrector testbench (``dv/sc``): P1 lookups and training streams
       with forwarding collisions, and ``theta`` driven up and down to its
       limits.
     - Partial sums, metadata, writes, ``theta_o`` and ``theta_now_o``
       against a reference of the specification.
   * - ``loop_unit``
     - Loop predictor testbench (``dv/loop``): P2 lookups, P3 decisions and
       updates, repairs from recorded checkpoints, and training on blocks
       around loop branches, some nested in pairs that share a block, with
       committed ends that no slot holds and committed ends at a loop key
       that are not branches.
     - Every output and the trackers after each repair, entry for entry.
       The runs must reach failed runs that age an entry and invalidate
       it, first learned runs that do not, blocks that train several
       entries, entries past the 32-byte boundary of the block, entries
       trained at an end without a slot and entries left alone at a
       committed end that is not a branch.
   * - ``l2btb_unit``, ``handoff_unit``
     - L2 BTB testbench (``dv/l2btb``): lookups, training with forwarding
       collisions, lost reads, pointer replacement and the sweep. A second
       testbench drives ``dif_bpu_train`` with retired blocks and checks
       its corrector, L2 and loop hand-off.
     - Every lookup, write and hand-off field against a reference of the
       specification, and a set of corner cases that each run must reach,
       among them a write whose tag hit in the pointer's way of a full set,
       a request that a replaced mark forces where the lookup agreed with
       the entry, and a mispredicted slot at a committed end that is not a
       branch.
       The references of these three benches are written with their units,
       as above.
   * - ``ucache_unit``
     - Micro-op cache testbench (``dv/ucache``). Each run begins with
       eight directed rounds, one per set, that fill one start twice and
       look it up after each pair: on two pages (two lines, then one), with
       two carry-ins, and decoded to two ends (two lines, then one). Random
       traffic follows: lookups, compares and fills over four hot sets of
       14 blocks, some of which share a signature or a start with another,
       fills for blocks that are never cached, held fill cycles, fences in
       three mixes and a reset in traffic with a lookup and a fill in the
       first cycle after it.
     - Every hit record, ``fill_go_o`` and every written row against a
       reference written from the micro-op cache rules of :doc:`fetch`, and
       14 cover points that each run must reach, among them hits of two
       lines, a missing second line, a block cleared by another's
       signature and a fill held by a flush. The reference is written with
       the unit, so it is not independent of it. In the directed rounds
       only the newest fill of the start may hit, on its own page and
       under the carry-in rule, and a hit must equal that fill's whole
       record. A fill that left an older line of the start valid would
       give a mixed record there. Every round must hit at least once.
   * - ``ucache_fetch``
     - ``dif_fetch`` with an AXI responder of fixed latency and no
       translation, driven through directed cases: a cold block, a hit
       after a back-end redirect, FENCE.I with a fill in its cycle and in
       the next, a hit offered before the instruction cache fill, a later
       block that waits for its bytes, a carry-in line against the first
       block after a redirect, a lookup of a later block lost to a fill
       write, a fill offered with a redirect whose first block is read two
       cycles later, hits in M mode under Sv39 and in S mode under Bare,
       hits on lines whose refill returns SLVERR in the first or the
       second part, a page-crossing block and SFENCE.VMA.
     - The response cycle, ``parcels_valid``, the parcels, the hit record,
       ``no_fill``, a response that stays unchanged while it waits, and
       the ``uop_cache_access`` and ``uop_cache_hit`` counts.
   * - ``uopq_unit``
     - Micro-op queue testbench (``dv/uopq``): decode groups with holes,
       cached blocks of 1 to 16 micro-ops, random rename backpressure with
       spells of 20 to 60 cycles of rename not ready, flushes, four resets
       in mid-traffic with a cached block offered in every reset cycle and
       a decode group in the first cycle after it,
       then the loops of cached blocks of the Throughput table of
       :doc:`deliver` and six loops drawn within its bound, one block per
       cycle with rename always ready.
     - Every micro-op that rename takes, in order and with its source,
       against a list model, both readies in every cycle against the
       queue's count by the rule of :doc:`deliver`, an empty bus and
       ``hit_ready_o`` low in reset and in the first cycle after it, the
       decode group taken in that cycle, a queue filled to both limits by
       the random traffic, exactly eight micro-ops per cycle over 1,200
       cycles after 600 of warm-up in each loop within the bound, and
       blocks that wait in the loop beyond it.
   * - ``uissue_unit``
     - ``dif_uop_issue`` driven through directed cases on three stored
       blocks, with and without their bytes: an aliased slot on an ADDI,
       a jump missed by a block predicted past the lines, stale jump and
       branch targets, an end inside an instruction, a block that runs
       past its lines, correct predictions, and a block that ends at a
       coroutine swap (JALR x1, 0(x5)) stored as ``BR_SWAP``, predicted
       with a swap slot or with an indirect call slot at the same parcel.
     - The path taken, the delivered micro-ops with ``block_last``,
       ``pred_taken``, ``pred_target``, ``br_kind``, ``rd`` and ``rs1``,
       and the correction on ``pd_redirect``, against outcomes worked out
       by hand from the rule in :doc:`deliver`.
   * - ``pdcorrect_unit``
     - ``dif_pd_correct`` driven through directed cases, among them
       aliased entries with both slots wrong, a conditional slot on a
       carried-in instruction and a kept taken branch with a stale target,
       then 20,000 random blocks with carry-ins, faults and well-formed
       predictions that often come from another block.
     - Whether a correction is raised, against a check written from the
       Corrections table of :doc:`deliver`. A corrected block must be
       marked, keep no slot that disagrees with its instruction, end taken
       only where a transfer of its slot's kind ends and with the decoded
       direct target, and end not taken only at parcel 15. Directed cases
       are also compared with outcomes worked out by hand. A run must
       reach blocks with both slots wrong.
   * - ``ram_unit``
     - RAM wrapper testbench (``dv/ram``): every shape of the table under
       RAM wrapper checks, each as its own instance with its own random
       stream, through cold traffic, a fill and read-back of every entry,
       mixed traffic and a second read-back.
     - The data output in every cycle against a reference of the
       wrappers' behaviour table in :doc:`design` (Physical design), and
       eight cover points that every instance must reach.
   * - ``ram_bounds``
     - The same testbench reads and then writes one address past the last
       entry of every instance whose depth is not a power of two (the
       seven of depth 65, 96x64, 200x64, 100x50 and 300x256), after 50
       cycles of legal traffic.
     - The wrappers' assertions must report exactly these 22 accesses and
       nothing else.
   * - ``uopq_spec``
     - Micro-op queue testbench written from the documents alone
       (``dv/uopq_spec``): the nine loops of the delivery chapter's Cached
       loops table and four more at its deficit bound of 65, one of them
       with its longest run across the end of the loop, offered one block
       per cycle with rename always ready, and decode groups of six. Then
       100,000 cycles of decode groups of one to
       six micro-ops that run across blocks and cached blocks of 1 to 16
       micro-ops, some delivered short of their count. Rename readiness,
       the share of cached blocks and the flush rate change in spells.
       Flushes name any block in flight or use ``all``, and reset is
       applied in traffic several times, with decode groups and cached
       blocks offered in reset and one of the two in the first cycle after
       it. A last phase of 20,000 cycles flushes in one cycle of five after
       an input, naming a block of that input, the block before it, or
       ``all``, and spreads one short decode group in three over the lanes
       with empty lanes between valid ones.
     - The bus in every cycle, and the two readies, against a reference
       of the bus register and the queue (see Micro-op queue and cache
       references). Exactly eight micro-ops taken from the bus per cycle
       over 1,200 cycles after 600 cycles of warm-up on each cached loop
       whose blocks average eight or more and whose deficit, worked out by
       the bench, is at most 65, and six on the decode groups. The loop
       beyond the bound is checked against the reference alone. 25 cover
       points with floors, nine of them on the cycle after an input, where
       a queue that writes its input one cycle late must still flush, read
       and count it.
   * - ``ucache_spec``
     - Micro-op cache testbench written from the documents alone
       (``dv/ucache_spec``): 60,000 cycles of lookups, compares and fills
       over four hot sets of 16 blocks, which include starts shared
       between two pages, blocks with the signature of another block of
       their set, a page-crossing block and a block at a page start. Fences,
       fills and reads come at rates that change in spells, compares meet
       page faults, ``cmp_first_i`` and wrong pages, and reset is applied
       in traffic.
     - ``hit_o`` and ``rec_o`` in every cycle after the first compare,
       held results included, and ``fill_go_o`` in every cycle, against a
       reference of the lines, valid bits, signatures, pointers and fill
       buffer. 19 cover points with floors.
   * - ``prefetch_spec``
     - Prefetcher testbench written from the documents alone
       (``dv/prefetch_spec``): 60,000 cycles of blocks offered ahead of
       fetch by a stand-in FTQ, demand accepts with a restart after every
       flush and reset, flushes (some in the cycle of a restart accept),
       free-buffer levels, probe grants withheld in a flush cycle and the
       cycle after it, and a translation and tag compare for every probe
       with hits, TLB misses and faults. Block starts recur on a small
       pool of lines, among them lines at the carry into bit 48, at the
       wrap of the address space and at page ends. Reset is applied in
       traffic several times.
     - ``req_ready_o``, ``check_ppn_o``, ``miss_valid_o`` and
       ``miss_line_o`` in every cycle, and ``probe_req_o``,
       ``probe_force_o`` and the probed line in every cycle without a
       flush, against a reference of the queue, the three lines queued
       last and the probe wait (see Prefetch reference). 16 cover points
       with floors.

A window with a third branch after slot 1 is avoided on purpose. A block
that ends at slot 1 trains an entry with end offset 15, because its
predecode information stops at slot 1, and the block that then runs past
slot 1 trains the end back to slot 1. The bits that such a block adds
change from pass to pass with the timing of training, and the copies were
never learned with that stimulus.

The bound of ``tage_alloc`` follows from its stimulus. Each copy equals a
random outcome, so a predictor without a table long enough to see the
branch before it mispredicts the copy half of the time. In a table that
sees it, a copy has two contexts, one per outcome. A mispredict allocates
in one of the three lowest candidates above its provider, so a context
reaches a table that sees the outcome after at most eight mispredicts, and
``USE_ALT`` can add one more while the new entry is weak. The first 30
passes give each context about 15 runs, enough for that climb. After them a
mispredict needs an aliased hit or an entry that another branch took over,
so the test allows 10% of the last 30 runs, which is 3 mispredicts per
copy.

In ``tage_decay`` the far copy sees the four random outcomes at history
bits 600, 610, 620 and 630, all beyond T7. The four bits are equal to 0
modulo 10, and each pair of equal bits cancels in the 10-bit row fold, so
every context of the far copy reads the same T8 row. In the 11-bit tag
fold the pairs land on bits 5 and 6 and on bits 3 and 4, so the four
contexts have four different tags. T8 can hold one of them in that row and
bank. T1 to T7 see the same history in all four and cannot tell the other
three apart, so those keep mispredicting with a provider of T7 or below. The
held entry gains ``u`` whenever its altpred disagrees with it. A mispredict
with T7 as provider then finds no candidate and decays it, unless a useful
reset came first. Each pass trains about 320 updates, so about three passes
fall between two resets at the test period.

With a single random branch and its copy, the far copy has two contexts.
T8 then holds one context, and T7 trains only in the other one because T8
provides in the first, so T7 learns it. A run of that form reached no
decay, and the second random branch is there to break it.

``tage_reset_alloc`` builds the same shape at the length of T3. In each
segment the last copy sees the two random outcomes and their near copies
at history bits 12, 13, 22 and 23, behind a fixed filler of 12 bits and
with a fixed filler of 4 bits before the first random branch. T2 sees none
of them, and in the 10-bit row fold of T3 each pair cancels, while its tag
folds keep the four contexts apart. T3 holds one context in that row and
bank and gains ``u`` whenever T2 is wrong about it. The other contexts
mispredict with T2 or below as provider and allocate above T3 while its
``u`` is set. The rules decide the table of such an allocation in two
ways:

* A block predicted before a useful reset and trained after it reads the
  old ``u`` of T3. When no forwarded write covers the row, the epoch rule
  clears it, T3 joins the front of the candidate list, and the LFSR's
  pick falls on another table.
* When the newest forwarded write of the row was made before the reset,
  the stale rule clears its ``u`` in the same way.

The predictor model counts an allocation as placed by a rule when the
table chosen with the rule differs from the one chosen with the cleared
``u`` put back, or when there would be no candidate without it. Commit
pauses hold many blocks across each reset, and two segments leave T3 few
enough other writes that the row is often still in the forwarding buffer
at the next visit, so that both cases occur. Seeds 1 and 17 in the
simulator count 34 and 36 allocations placed by the epoch rule and 14 and
18 by the stale rule. With either rule taken out of a copy of the
predictor model, seed 1 fails on its first allocation that the rule
placed, where the RTL reports on ``train_alloc`` the table below the one
that the copy expects (T3 against T4 without the epoch rule, T5 against T6
without the stale rule).

Upper address bits
~~~~~~~~~~~~~~~~~~

The bus carries bits 47 to 0 of ``pc`` and ``pred_target``, and the back-end
model forms bits 63 to 48 by the rule of :doc:`interface` (Upper address
bits). It takes each block's start from ``alloc_*`` on the trace. The first
block after reset takes zero upper bits, the first block after a back-end
winner on the trace takes those of the redirect that was accepted in that
cycle, and the first block after the sweep's ``RSRC_RESET`` winner takes
zero. Every other block takes the 64-bit address nearest to the start of
the block before it in FTQ order, which is the entry before it in the
ring. The 64-bit ``pc`` and ``pred_target`` of a micro-op are then the
addresses nearest to its block's 64-bit start. The back end compares the
64-bit ``pc`` with the path and redirects on a wrong 64-bit
``pred_target``, whose ``target_hi`` then comes from the path. Wrong upper
bits in fetch show as wrong or missing fetch faults, wrong ``exc_tval`` or
wrong bytes, which the common checks catch. The predictor model reads each
block's bytes and faults at the 64-bit start that the same rule gives.

The back end counts, on the correct path, the micro-ops of each area of the
address space (below 2^47, from 2^47 to 2^48, the upper half of Sv39 and
Sv48), with their carried instructions, predicted taken transfers within
the area and first blocks after a back-end redirect and after reset. It
also counts sequential steps and split instructions where bits 63 to 47
change, faults at the test's edge address in blocks that fall through from
the block before, and the transfers at the sites that the program marks. A
jump across zero may not mispredict after two runs of its site, because
predecode corrects every direct target before its micro-op reaches the bus.
An indirect jump across zero may mispredict in up to 10% of its runs after
two runs of its site, because a block that starts at a new alignment misses
the BTB. A return whose target lies exactly 2^47 below its block's start
takes the same bound. Its target comes from the return stack, because
ITTAGE can give an indirect jump the target of another one and miss for
reasons that have nothing to do with the upper bits. The block at the
return address begins with 32 bytes of plain code, because its start
differs from the return's block start in bit 47 alone, which no BTB tag
holds, and a branch there would take over the return's BTB entry. The call
of the return is itself more than 2^47 away. A jump more than 2^47 away
always mispredicts, and the first micro-op at its target must come from the
first block after the back end's redirect. Each test fails when a count
stays below the floor that its row in the table above gives.

L2 errors
~~~~~~~~~

An error line serves the parts that wait on its fill buffer, and those
belong to the block in F2. A later block that uses the same line
can wait in the FTQ behind an older block that holds F2. When the error
arrives first, no part waits on it, the buffer is freed, and the later
block misses again and fetches the line with a new burst. The AXI port
cannot tell these cases apart, so the predictor model takes the fault of
each part from the response that delivery takes, and checks it against
the port.

The model follows every burst from its address to its last beat. A burst
counts as a prefetch when ``prefetch_issued`` pulses in the cycle after its
address is accepted, because the event is registered. A burst that a
FENCE.I discarded counts for nothing. A part can meet an error line from
the cycle before F1 takes its block, because a lookup also takes a line
from a Full or Last buffer. The model therefore takes an access fault of a
part as an L2 error when an error burst on the part's line ended in that
window. It fails a run when a part comes back without a fault after a
demand burst with an error on its line ended in that window and no good
burst of the line followed, because the line is then in no buffer and not
in the cache.

The cost checker follows the same rule for the first block after a
back-end redirect. A part whose compare falls in the cycle after the last
beat of an error burst on its line, or in the next, takes the fault from
that Full or Last buffer and pays the cost of that burst, and a later
burst of the line is then another block's.

The model fails a run on a missing fault only after a demand burst, so
it does not check the fault that a lookup takes from a prefetch line
with an error in a Full or Last buffer (see :doc:`fetch`, Fills).

The AXI model sends no error to an error site in the 16 cycles after a
FENCE.I, because a buffer that the FENCE.I discarded can still send its
address then, and the port does not show that the buffer was discarded.

Seeds 1 and 17 of ``l2_error_branches`` in the simulator count 322 and 337
commits with a branch behind an L2 error whose fault micro-op rename took,
and 48 and 42 behind one that a redirect withdrew. A copy of the predictor
model that ignores the fetch response fails seed 1 in cycle 6,702, where
the next prediction of a site block still lists in the copy the branch
behind an L2 error that the RTL left out of its training. The earlier
model gave each error line to the oldest block in flight with a part in
the line, and failed seed 1 in cycle 107,205. There the error arrived
while an older block held F2, and the block that the model had faulted
later fetched its second line again without an error. With the faults of
the second parts cleared in a copy of the probe, seed 1 fails in cycle
4,311 on the check above. An earlier form of the test also showed that
predecode counts the zeroed parcels as instruction ends, since the RTL
then dropped an old second slot past the fault that a model without that
rule merged.

Decode path rate
~~~~~~~~~~~~~~~~

The rate tests open their window by the count of correct-path instructions
that the back-end model has checked, so the fill of the pipeline and the
predictor sweep after reset fall before it. The probe counts a cycle as
short when decode passes fewer than six micro-ops to the queue, and gives
it the first cause of the table that holds. A buffer that holds fewer than
six entries is traced back one stage per cycle: to the block that the
aligner wrote in the cycle before, or to why the aligner held none, and so
on to the fetch response. Each test prints the count of cycles and of
missing micro-ops for every cause.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cause
     - Cycle in which decode gives fewer than six
   * - Redirect
     - A flush is valid, or no instruction has been decoded since the last
       flush.
   * - Micro-op queue full
     - The queue does not take a decode group.
   * - Lanes dropped after an illegal instruction
     - Decode takes more entries than it passes on.
   * - Group cut at a waiting cached block
     - The buffer holds more entries than decode may take, because a
       cached block waits that is older than the rest.
   * - Fetch late with a request waiting
     - The buffer is short, and the stage gap goes back to a cycle without
       a fetch response while the FTQ offered a fetch request.
   * - No block predicted for fetch
     - As above, with no fetch request offered.
   * - Final prediction late in F3
     - The buffer is short because F3 held its block for the final
       prediction.
   * - Cached block in F3
     - The buffer is short because the block in F3 took the micro-op
       cache path.
   * - Block of fewer than six instructions
     - The buffer is short after the aligner wrote a block.
   * - Write held for free entries
     - The buffer is short while the aligner holds a block that the buffer
       did not accept.
   * - Other
     - None of the above.

Note that on the straight-line test the cycles that the micro-op cache
delivers count as short cycles of decode, under the cached block in F3 or
the group cut at a waiting cached block.

On this design ``decode_rate`` gives 6.00 instructions per cycle at seed 1
(9,000 micro-ops in 1,500 cycles) and ``decode_rate_warm`` gives 6.00 at
seeds 1 and 17 (6,498 in 1,083 cycles), all with no short cycle. On the
cold pass a block whose lines were installed before its lookup reads at
most one data bank and the tags at most once a line, so installs and
probes find free cycles and prefetch keeps ahead of fetch (see
:doc:`fetch`, Lookups and Array arbitration).

First pass at the ports
~~~~~~~~~~~~~~~~~~~~~~~

The ``cold_pass`` tests measure the first pass over their straight code at
the rename bus. The window opens in the cycle in which rename takes the
first instruction at the top of the code, and it closes in the cycle in which rename takes the
SFENCE.VMA at the end of the code. The rate is the count of instructions
from the opening one to the SFENCE.VMA over the cycles from the opening
cycle to the closing one, so six instructions in every cycle give at
least 6.00. No test uses a lower bar, because the specification gives no
figure of its own for a cold pass, unaligned blocks or compressed code,
and the target of straight-line code is six instructions per cycle.

The ``unaligned`` tests miss six per cycle from their top by one cycle,
because the fetch rules do not allow it there. The first block lies in the top line alone, and the
second block needs the top line and the next one. The top line is a
demand miss and the first address that fetch sends, and the L2 model
answers bursts in order with back-to-back beats, so the next line's last
beat comes at least two cycles after the top line's. A block whose line
is filled is offered in the second cycle after its last beat (see
:doc:`fetch`, Miss costs), so the second block is offered at least two
cycles after the first, while decode would need it in the next cycle.
With a line-aligned top the first two blocks both lie in the top line,
and a restart queues the three lines after its first block for prefetch
(see :doc:`fetch`, Prefetch), so the rules allow six per cycle from the
top.
In the ``line_cross`` tests the first block needs the top line and the
next, which are both demand misses, and each later block needs at most
one line more than the block before it. When the addresses leave in line
order, every line after the first two arrives two cycles after the one
before, one block per cycle reaches decode, and six per cycle are
possible from the top.
Each run also prints the rate and short cycles from the top to the
SFENCE.VMA, which are not checked, and the address and last beat cycles
of its first four bursts.

A cycle of the window is short when rename takes fewer than six
instructions in it. Each short cycle is counted once by what the ports
show at its end: rename not ready, a demand fill open on the L2 port, only
prefetch fills open, or no fill open. The L2 model tells a prefetch from
a demand fill by the ``prefetch_issued`` event of the cycle after the
address, so a demand miss that merged into a prefetch buffer counts as a
prefetch. The cycles with an empty bus are counted too, and the first 20
short cycles from the top are printed with their cycle. The decode rate
probe counts the short cycles of decode by cause (see Decode path rate)
over as many cycles as the window holds, one cycle behind the ports, so
its last cycles come after the SFENCE.VMA has left decode.

On this design every ``cold_pass`` run passes but the four ``unaligned``
runs, which are listed known failures. The runs from a line-aligned top
and the ``line_cross`` runs give 2,049 instructions in 341 cycles (6.01)
with no short cycle.
The ``unaligned`` runs give 2,049 in 342 cycles (5.99) with one short
cycle, the second of the window, in which rename takes 2 instructions,
and 2,041 in 340 cycles (6.00) from their ninth instruction on, which is
not checked. The
runs from a line-aligned top and the ``unaligned`` runs make one demand
fill, and the ``line_cross`` runs two. Every run fetches the other lines by a prefetch
and no line twice, its first addresses are accepted in consecutive
cycles, in line order, and the last beats of their lines come two cycles
apart.

.. list-table::
   :header-rows: 1
   :widths: 40 14 26 20

   * - Test
     - Seeds
     - Window
     - Short cycles
   * - ``cold_pass_rate``, ``cold_pass_latency4``
     - 1, 17
     - 6.01 (341 cycles)
     - 0
   * - ``cold_pass_unaligned``, ``cold_pass_unaligned_latency4``
     - 1, 17
     - 5.99 (342 cycles)
     - 1
   * - ``cold_pass_line_cross``, ``cold_pass_line_cross_latency4``
     - 1, 17
     - 6.01 (341 cycles)
     - 0
   * - ``cold_pass_half_rvc``, ``cold_pass_half_rvc_latency4``
     - 1, 17
     - 6.01 (341 cycles)
     - 0
   * - ``cold_pass_rvc``, ``cold_pass_rvc_latency4``
     - 1, 17
     - 6.01 (341 cycles)
     - 0

The top of both ``unaligned`` tests lies at parcel 4 for seed 1 and at
parcel 9 for seed 17, and that of both ``line_cross`` tests at parcel 20
and 25.

RAM wrapper checks
~~~~~~~~~~~~~~~~~~

The RAM wrapper testbench checks the behaviour table of the wrappers
without looking at how a wrapper maps its array, so it holds whether an
instance sits in a macro, shares macro words with other rows or keeps some
entries in flops. Each of the shapes below is an instance of its own.
The shapes 96x64, 200x64 and 300x256 do not fill a whole number of macro
rows, so their last rows sit in flops or in a partly used row of macros.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Wrapper
     - Shapes (DEPTH x WIDTH)
   * - ``dif_ram_1r1w``
     - 4096x4, 2048x8, 1024x12, 512x12, 512x26, 512x36, 512x38, 65x30,
       65x100, 65x118, 65x126, 65x179, 65x406, 65x806, 64x46, 128x64,
       512x64, 512x68, 1024x46, 256x9, 256x134, 32x44, 32x352, 4096x3,
       96x64, 200x64
   * - ``dif_ram_1rw``
     - 2048x78, 1024x40, 1024x136, 64x160, 64x256, 64x1280, 256x256,
       100x50, 300x256, 4096x2

Each instance runs 1,000 cycles of traffic on the cold array, writes every
entry in order while it reads at random, reads every entry back to back,
runs 100,000 cycles of mixed traffic and reads every entry again. The
mixed traffic comes in spells of random reads and writes, of a read in
every cycle, of a held word with writes to its own row and its neighbours
for up to 300 cycles, and of a write followed in the next cycle by a read
of that row or of a neighbour. ``dif_ram_1r1w`` also gets spells that read
and write one row, or two rows of one group of 64, in the same cycle.
Addresses favour the last eight entries, the first eight and a small hot
set. Writes to ``dif_ram_1r1w`` take random masks (all ones, none, one
bit, a field or random bits), and an idle port carries random addresses,
data and masks. ``dif_ram_1rw`` gets a random ``we_i`` while ``en_i`` is
low.

The reference keeps each entry, the bits that were ever written and the
word that the last read put on the output. From the first read on, the
data output is compared in every cycle on the written bits of that word,
so a fault that changes a held word on an idle cycle or under a write is
caught in the cycle it shows. The stimulus comes from a generator of the
testbench's own, so a seed gives the same traffic in the simulator and in
Verilator. A failure prints the wrapper, the shape, the seed, the cycle,
the address of the read and the expected and seen words, with an ``x``
for bits never written.

A run fails below half a check per instance and random cycle, which is
1,800,000 checks at the default length. You can change the length with
``+CYCLES``. An instance fails if it makes fewer checks than twice its
depth plus half its random cycles (a quarter for ``dif_ram_1rw``), reads
back fewer than twice its depth of whole words, or never reaches one of
the ``ram_`` cover points that apply to it. The testbench was also run
against a behavioural model of the wrappers with eight faults planted one
at a time (a write-first read, a lost mask, an output that follows the
array, a held word that drops, a write through to the output, a lost write
to the last entry and two writes to a neighbouring row), and every run
failed.

In Verilator, seeds 1 and 17 of ``ram_unit`` together reach every line and
branch of the two wrappers that coverage counts: 41 lines and 18 branches
of ``dif_ram_1r1w`` and 14 lines and 6 branches of ``dif_ram_1rw``, with
the functions that choose the macro excluded. Most of each wrapper is
continuous assignments and generate blocks, which Verilator does not
count, so these figures say little about the packing and flop paths.
Those are covered by the shapes and the checks above.

Micro-op queue and cache references
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``uopq_spec`` and ``ucache_spec`` were written from :doc:`deliver`,
:doc:`fetch`, :doc:`units` and the package, with no RTL body read, so
they check ``dif_uop_queue`` and ``dif_uop_cache`` independently of
``uopq_unit`` and ``ucache_unit``. Each draws its stimulus from a
generator of its own, so a seed gives the same traffic in the simulator
and in Verilator, and each prints its progress, its cover counts and one
``TEST PASSED`` or ``TEST FAILED`` line. A run fails on any mismatch, on a
cover point below its floor, or with fewer checks than the floor (two per
cycle for the queue and one per cycle for the cache). An error prints the
seed, the cycle, and the expected and seen values.

The queue reference holds the bus register and the queue as two lists of
micro-ops, each with its source. In a cycle where the bus register is
empty or rename takes it, the register is refilled with up to eight
micro-ops, first from the queue and then from the input of the cycle, and
the rest goes into the queue. A cached block that arrives while both are
empty is on the bus in its own cycle. The flush of the cycle then drops
every younger micro-op from both, and a flush with ``all`` empties both.
``dec_ready_o`` is expected while the queue holds at most 74 micro-ops,
and ``hit_ready_o`` while the queue and ``hit_count_i`` fit in 80, both
taken from the queue at the start of the cycle. The bench holds these
depths itself, as :doc:`deliver` gives them, rather than the package's. The
bench keeps the rules of the queue's input ports. A decode group is
offered only while the reference says ready and is contiguous from lane 0,
except in the last phase, where empty lanes can sit between valid ones and
the reference takes the valid lanes in lane order, as the port table of
:doc:`units` allows. A cached block is never offered with a group, is
held until taken and has ``hit_drop_i`` set exactly when the flush drops
it. While ``rst_ni`` is low, and in the first cycle after it rises, the
reference expects an empty bus and ``hit_ready_o`` low whatever is
offered, and it takes a decode group offered in that first cycle as in
any other cycle.

The cache reference keeps the lines, valid bits, signatures, pointers and
the one-entry fill buffer of the Micro-op cache section of :doc:`fetch`. A
lookup copies the set's lines and valid bits, and the compare of the next
cycle applies the hit rule to that copy. A fill enters the buffer, chooses
its ways in the next cycle and writes when it is not held, with the
signature clear and the way order of the Fills section. A fence clears
every valid bit at the end of the next cycle, drops the fills of that
cycle, and hides every line from the lookups of both cycles. The bench
drives the unit as the fetch side does. A lookup is made only in a cycle
without ``fill_go_o``, a compare follows the lookup that was not flushed,
and ``fill_hold_i`` is high from the cycle after each flush until a block
is read with no flush, from reset to the first read, and in the cycle
after a fence.

Each comparison was checked by planting one fault at a time into a copy
of a reference and running it against the unchanged RTL. Every fault
failed the run: in the queue a decode ready threshold of 73, a cached
block that must fit in 79, a ``hit_ready_o`` that allows eight more
micro-ops while rename is ready or one fewer during a flush, no straight
path to the bus, a flush with ``all`` that leaves the bus group, one lane
of a cached block reported as decoded, and a deficit bound of 112, which
requires eight per cycle from the loop beyond the bound and fails on its
8,219 micro-ops in 1,200 cycles; in the cache the full-set
victim at ``P+1``, a signature clear limited to the fill's own tag, a
lookup after a fence that still sees its lines, an end offset that is not
covered when a carry leaves, a write one cycle late, a pointer that
advances by one for two lines, and a carry-in check limited to two-line
blocks. Five more faults in the queue reference, each run at seed 1 in
the simulator, fail the run as well: a flush that spares the micro-ops
that the queue took at the edge before, one that drops all of them once
it drops any, a flush with ``all`` that spares them, a decode ready that
does not count them, and a group that loses its valid lanes after the
first empty one. Only the last phase catches the lost lanes. Rows m021,
m031 and m032 of the mutant table, run against ``uopq_spec`` and
``ucache_spec`` seed 1 in place of their own tests, are all killed.

On the queue of 80 entries, ``uopq_spec`` seeds 1 and 17 pass in the
simulator and in Verilator, every loop within the bound gives exactly
9,600 micro-ops in its window, and the loop beyond it gives 8,219.

Seeds 1 to 40 of both tests passed in the simulator, and seeds 1 and 17 in
Verilator, while the queue bench still kept cached blocks back in reset
and in the first cycle after it. The port tables of :doc:`units` give the
rules of the units' ports that the benches rely on, among them the queue
in reset, ``fill_hold_i`` in the cycle after a fence, the lookup in the
cycle of a fence and a fill across a page. The queue bench now offers
cached blocks in both. Against the queue that put such a block straight on
the bus, seed 1 failed at its first reset with a valid bus and
``hit_ready_o`` high, and the queue that refuses them passes seeds 1 and
17 in both simulators. Both ``uopq_spec`` and ``uopq_unit`` check the rule
of the queue in reset. One point is left open, and the cache bench does
not check it. The hit rule asks for a second line with the same tag, and
whether carry-in, end offset and count take part cannot be seen, because a
fill clears every line of its signature, so a set never holds two second
lines of one start.

Prefetch reference
~~~~~~~~~~~~~~~~~~

``prefetch_spec`` was written from the Prefetch, Fills and Array
arbitration sections of :doc:`fetch` and the package, with no RTL body
read. Like the queue and cache benches, it draws its stimulus from a
generator of its own, prints its progress, its cover counts and one
``TEST PASSED`` or ``TEST FAILED`` line, and fails on any mismatch, on a
cover point below its floor, with fewer than three checks per cycle, or
when its cycle watchdog expires. An error prints the seed, the cycle, and
the expected and seen values. Add ``+TRACE_FROM=N +TRACE_TO=M`` to print
the ports and the reference queue in each cycle of that range.

The reference holds the queue as a list of lines, each with its FTQ index
and a mark for the lines ahead of a restart, together with the three lines
queued last. At each edge without a flush, the probed line leaves the
queue. Otherwise the oldest line leaves when it is a line of a request and
fetch accepts its block or a later one in that cycle. A line behind the
oldest stays, and it is checked again only once it is the oldest, while
the lines ahead of a restart stay until they are probed. The candidate
lanes of the cycle are then written in order: the request's first line,
its second line, and the three lines after the last line of a restart
block that fetch accepts in the same cycle. A lane equal to one of the
three lines queued last before the cycle, or to an earlier lane of the
same cycle, is skipped, whether that earlier lane was queued or not. The
ports cannot tell the two readings of that rule apart, because a lane
that repeats a skipped or dropped lane is skipped or dropped for the same
reason.

The bench drives the unit as the fetch side does. A probe is granted only
while one is requested and never in a flush cycle or the cycle after it,
and a forced probe is granted in most cycles. The translation and the tag
compare of a probe come in the next cycle. ``fetch_valid_i`` and the other
accept fields are random in a flush cycle, and in half of the flush cycles
that fall where a restart is due they carry the restart block itself.
``room_i`` is driven to 00, 01 or 11 only, which give the same levels
whether its bits stand for more than two and more than three free buffers
or for a count of free buffers above two. Where the Prefetch section is
silent, the reference reads it as follows:

* A flush empties the queue in its own cycle and clears the three lines
  queued last. The request and the accept of that cycle add no line.
  ``probe_req_o``, ``probe_force_o`` and the probed line are not checked
  in a flush cycle, because fetch control grants no probe there.
* Lanes fit only into the entries that were free at the start of the
  cycle. A line that leaves in the same cycle frees its entry for the
  next cycle.
* The probe wait counts the cycles in a row in which a probe is requested
  and not granted. It restarts when a cycle has no request, when the
  probe is granted, and when the oldest line leaves because fetch accepts
  its block. ``probe_force_o`` is expected from a count of 8, and it is
  checked only in cycles with a request.
* The compare of a probe, with ``check_ppn_o`` and the miss, follows in
  the next cycle also when that cycle has a flush. ``check_ppn_o`` is
  checked only in that cycle.
* Ages are taken with ``ftq_age`` against ``ftq_head_i``, as for a flush.
  The stand-in FTQ retires a block eight cycles or more after fetch
  accepts it, so a line that waits behind the oldest can outlive its
  block, and it then reads as the youngest and is not dropped.
* While ``rst_ni`` is low, ``probe_req_o``, ``probe_force_o`` and
  ``miss_valid_o`` must be low and ``req_ready_o`` high, because the
  prefetch ready signal is not forced low in reset.

Seeds 1 and 17 pass in the simulator and in Verilator with the same
counts, 252,689 and 253,060 checks. Each comparison was checked by
planting one fault at a time into a copy of the reference, and every
fault failed seed 1: the lines ahead of a restart queued one cycle late,
placed before the request's lines, counted from the block's first line,
or two instead of three; every line of an accepted block dropped, lines
ahead of a restart dropped as stale, or the oldest line dropped only when
fetch accepts a later block; no wait restart when the oldest line leaves;
the repeat check made against the lines queued last as the cycle's lanes
leave them, made without the earlier lanes of the cycle, or made against
two lines; lanes that fit into entries freed in the same cycle; the lines
queued last kept over a flush; the lines of a restart accepted in a flush
cycle queued; a force one cycle late; the room rule without the cycle
after a probe; a request taken with two lines held; a miss on a TLB miss;
and a wrong set in the miss line.

Return stack and ITTAGE checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The program oracle keeps the depth that the return stack must have on the
correct path: a call adds one up to 32, and a return takes one away down to
0. The back-end model checks every correct-path return whose final
prediction ends at it. A return predicted from the stack (``TGT_RAS``)
must have the correct target and a depth above 0. In the three return
stack tests, a return at a depth above 0 must also come from the stack,
and one at depth 0 from the BTB. Every test checks the first rule, which
holds whether or not the stack is built.

The three tests also count the returns after the first 30% of the run
that lie at a depth above 0 and whose final prediction ends at them, which
means that the BTB knew them. Each of them must be predicted right, both
over the rest of the run and for the first return after each winner, which
is the return that a repair must get right. The rules of the stack leave
no other outcome, so the bound is 0. A return that the BTB did not know,
because its block start was new or its entry was evicted, is counted
apart, because the stack cannot serve it, and so is a return at depth 0.
The test fails unless it counts at least 200 returns and 20 first returns
after a winner.

A switch loop or virtual call takes its target from the last outcomes of
one or two random branches in front of it, so it has at most four contexts.
Each pass starts with a filler of 30 history bits, which is longer than the
history of I1, so I1 sees each context with the same older bits every
time. Each of the branches has a 32-byte window of its own, as in
``tage_alloc``. A second branch in its block would add a history bit only
while the BTB entry holds it, and the entry drops that branch whenever the
first one is taken, because training keeps the branches up to the last
committed instruction. The jump's block starts where both paths of the
last branch meet, so the BTB holds one target for it whatever the branches
did. A context costs the first mispredict that allocates its entry, one
more while the new entry's ``ctr`` is 0 and it yields, and a few more when
the allocation lands in I2 or I3 first. Only jumps that ran at least 32
times are counted, so that the first half of a jump's runs gives each
context several runs to learn in, and the later runs should then
mispredict only through aliasing, so ``indirect_history`` allows 10%. ``indirect`` also runs jumps with random targets, whose
allocations take entries with ``u`` 0 from the correlated ones, so it
allows 20%. A BTB that repeats the last target mispredicts these jumps at
least half the time, because every branch in front of them is taken with a
probability of one half. The bound of ``ittage_alloc`` follows
``tage_alloc``, with two contexts per jump.

In a run of ``make test`` in the simulator, with the return stack
and ITTAGE in place, all 68 runs passed, and the checks measured the
following. No return that the stack served was mispredicted.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 22 20

   * - Test
     - Seed
     - Returns counted after warm-up
     - First returns after a winner
     - Correlated jumps mispredicted after warm-up
   * - ``call_return_mispredict``
     - 1, 17
     - 2,960, 2,825
     - 1,319, 1,291
     -
   * - ``ras_overflow``
     - 1, 17
     - 1,554, 1,310
     - 1,201, 1,020
     -
   * - ``ras_repair``
     - 1, 17
     - 793, 774
     - 743, 645
     -
   * - ``indirect_history``
     - 1, 17
     -
     -
     - 5 of 554, 21 of 557
   * - ``indirect``
     - 1, 17
     -
     -
     - 21 of 367, 26 of 373
   * - ``ittage_alloc``
     - 1, 17
     -
     -
     - 0 of 245, 0 of 245

The run of ``make test`` that added ``ittage_regions`` passed all 70 runs.
Its seeds 1 and 17 measured the following, and the reference model
reported no error in either.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Seed
     - Regions trained
     - Region table writes
     - Stale-pointer targets
     - Targets in a region written 3 or 4 cycles before P1
   * - 1
     - 25
     - 349
     - 509
     - 9 and 11
   * - 17
     - 25
     - 409
     - 713
     - 6 and 11

No ITTAGE target fell in a region written 0 to 2 cycles before the block's
P1.

Every run also splits the final ITTAGE targets of the committed blocks
that end at their indirect jump by the training that their prediction
could see. A target counts as not yet seen when the last ITTAGE update of
the same block start belongs to a commit in cycle ``c`` and ``c + 3`` is
later than the block's P1 cycle, so that the update was hidden from it
(see :doc:`predictors`, Training). The predictor model also keeps the
block start that last wrote the target of each ITTAGE entry, and counts a
wrong target as aliased when another start wrote the entry that gave it.
The figures are printed under the MPKI by predictor and are not checked.
They show how many wrong targets are a cost of training at commit, and how
many come from entries that two block starts share.

Micro-op cache tests
~~~~~~~~~~~~~~~~~~~~

The micro-op cache tests draw a share of their segments (``uc_percent``)
from five kinds of their own: loop kernels whose body fills whole 32-byte
blocks, a called loop of one block with an exit block that returns, a loop
whose first block holds an early branch that runs in long taken and
not-taken stretches, a loop around a FENCE.I or SFENCE.VMA and the code it
patches, and short loops at a page boundary.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``uop_cache_rate``
     - One loop of three blocks of eight 32-bit instructions, run without
       an exit.
     - From the first third of the run to its end, at least 8 micro-ops
       per cycle from the micro-op cache and a hit rate of at least 85%.
   * - ``uop_cache_loop_shapes``
     - Eleven loops in M mode, run one after another, each from a reset
       with the reset vector at its first block. Their blocks hold 16,
       16, 16, 1, 1 and 1 micro-ops, 16, 16, 1 and 1, 16, 16, 16, 2, 2, 2
       and 2, seven of 16 and then eight of 1, 16 and 1, 12 and 5, 8 and
       8, and 16, 16, 3 and 3, and three loops at the deficit bound of
       :doc:`deliver`: eight of 16, 9, nine of 1 and 6, nine of 16, nine
       of 1 and 6, and eight of 16, 9, 2, 1, 3, 1, 1, 2, 1, 1, 1 and 2.
       Each block has a 32-byte window of its own.
       A block of eight micro-ops or more that is not the last fills its
       window exactly with compressed and 32-bit instructions in random
       order and falls through. Every other block holds compressed
       instructions and ends with a C.J to the next block, the last one
       to the first. Rename is always ready, commits follow at once and
       the L2 answers in 4 cycles.
     - Exactly 9,600 micro-ops taken by rename in the 1,200 cycles that
       follow 600 cycles of warm-up, which start when rename takes the
       loop's first micro-op. In that window every micro-op must come from
       the micro-op cache by ``bus_cached``, every lookup must hit, every
       commit must set ``uop_cache_committed``, and every block must have
       the start, micro-op count and loop position of its block in the
       shape. Prints the rate and the cycles below eight of each shape.
   * - ``uop_cache_loop``
     - Called loops whose back edge ends in parcel 15, so that the first
       trip decodes the exit block on the wrong path before the loop exit
       reaches it, with kernels and calls.
     - A block first met on the correct path hits. Every exit-block return
       after its second run is predicted right, which needs the branch
       information of a hit in the FTQ, and at least 20 are counted.
   * - ``uop_cache_reset``
     - The called loops and kernels of ``uop_cache_loop``, with four
       resets in mid-traffic.
     - At least one reset asserted while micro-ops from the micro-op cache
       are on the bus (cover point), and the bus empty in reset and in the
       first cycle after it. Seed 1 also passes with the micro-op queue and
       issue stage from before the queue's reset rule, because the issue
       stage offers nothing in reset and the sweep keeps fetch idle after
       it, so only the queue benches see that rule.
   * - ``uop_cache_end``
     - Loops whose first block ends at an early branch or runs to parcel
       15, in stretches of 3 to 16 passes, under Sv39, with FENCE.I
       segments that clear the lines once a pass.
     - A block with a hit grows past the end that its start was last
       delivered with from the cache.
   * - ``uop_cache_fence_i``
     - Loops around a FENCE.I, or an SFENCE.VMA of a random form in 30% of
       them, each followed by a patched instruction, under Sv39, with
       fills of 10 to 60 cycles.
     - A fence comes from the micro-op cache, and the patched code is
       delivered after it.
   * - ``uop_cache_fence_jumps``
     - As ``uop_cache_fence_i`` in M mode, with a patched jump after every
       fence.
     - As ``uop_cache_fence_i``.
   * - ``uop_cache_pages``
     - Opens with six trips of a loop around a carry-in block at a page
       start and a satp write that switches the ASID. Then short loops at
       page boundaries: a carry-in block at a page start, whose page before
       is mapped to another copy for each of two ASIDs, a block across the
       boundary, and a jump to a faulting address. Split instructions,
       faults, L2 errors, SFENCE.VMA of every form and satp writes that
       switch the ASID.
     - The carried instruction of each ASID is delivered, at least five
       carry-in blocks at a page start come under another ASID than the
       last time, and no fault micro-op comes from the cache.
   * - ``uop_cache_fault_cost``
     - As ``uop_cache_pages`` without any of its loops, and with no hit
       needed.
     - None beyond the common ones.
   * - ``uop_cache_random``
     - Kernels, called loops, growing blocks and fences mixed with loops,
       calls, indirect jumps, split instructions, fences, injected
       redirects of every cause, same-cycle commits and mixed rename
       backpressure, under Sv48.
     - Hits, and every micro-op against the golden path.

Each of these tests needs a number of hits (``uc_min_hits``), 100 to
1,000, so it fails on a design whose cache never hits.

The monitor takes the source of every micro-op from ``bus_cached`` on
``trace_o``, so the micro-ops per cycle of each path, and every check of
what came from the cache, hold exactly. It places the events by the rules
of :doc:`interface`. A ``uop_cache_access`` belongs to the next block in
FTQ order that has not been looked up, and a ``uop_cache_hit`` to the
block whose lookup was in the cycle before. A back-end redirect empties
the fetch side, so the first lookup from ``t+2`` on is that of the first
block after it, and these first blocks are placed exactly. A lookup lost
to a fill write gives no event, so later blocks of the same interval can
be placed on the wrong lookup. The monitor counts such an interval when a
block reaches the bus ahead of the lookups counted since the redirect
(cover point ``uc_lookup_lost``).

These rules are checked in every run:

* no block whose bytes cross a page, and no carry-in block that starts on
  a page boundary, comes from the cache;
* no fetch-fault micro-op comes from the cache;
* a block takes all of its micro-ops from one path;
* a first block after a back-end redirect that comes from the cache has
  a reported hit;
* ``block_committed`` is set exactly in the cycles in which the back-end
  model commits, and ``uop_cache_committed`` exactly when the committed
  block's micro-ops came from the cache by ``bus_cached``.

The hit rate that a run prints, and that ``uop_cache_rate`` and
``make kernels`` compare with the 85% target, is ``uop_cache_committed``
over ``block_committed`` (see :doc:`interface`, Micro-op cache hit rate).
``uop_cache_rate`` takes it over the commits of its measuring window. The
tag hit rate of ``uop_cache_hit`` over ``uop_cache_access`` is printed
beside it.

Miss causes
~~~~~~~~~~~

Every run ends with two tables. The first gives each committed block that
did not come from the cache exactly one cause, and the run fails unless
the causes add up to ``block_committed`` less ``uop_cache_committed``.
The monitor keeps a reference of the cache contents, built by the fill
rules of :doc:`fetch` from the fills offered (``uc_fill_*`` on the trace)
and the fill writes (``uc_fill_go``), with every line keyed by block start
and physical page. It records for each start and page what last happened
to it: filled, written, dropped by a busy fill buffer, skipped by busy
collectors (``uc_busy_skip``), or taken out by another fill's way, by
another fill's signature, by a fence or by reset. It also keeps the last
decode of each start and page that left no fill, with the reason where
the ports show one. When delivery takes a block (``resp_*`` on the
trace), the lookup result and the reference give the cause, checked in
this order:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cause
     - When
   * - Never filled: page crossing
     - ``no_fill`` is set and the block crosses a page.
   * - Lookup lost to a fill write
     - ``no_fill`` is set and the block does not cross a page.
   * - Hit not used: illegal instruction, carry-in, end not covered,
       correction
     - ``hit`` is set and the block went through decode. It holds an
       illegal instruction, else its carry-in differs from the lines', else
       ``covered`` lacks its final end, else the final prediction needed a
       correction.
   * - Withdrawn
     - The reference holds the block and the block's bytes fault by the
       withdraw rule of :doc:`fetch`.
   * - Never filled: fetch fault
     - The block holds a fetch-fault micro-op.
   * - Never filled: fill not yet written
     - The reference holds the block, and its lines were written in or
       after the cycle of the block's lookup (the cycle before the
       ``uop_cache_access`` placed on it, or where none was placed, the
       cycle before its response).
   * - Hit not used: carry-in
     - The reference holds the block with its carry-in flag set, and the
       block is the first after a back-end redirect or reset, which may not
       hit such lines.
   * - Other
     - The reference holds the block and the lookup missed for none of
       these reasons.
   * - Filled and lost: replacement, signature clear, fence, reset
     - What last took the block's lines out of the reference.
   * - Never filled: fill buffer busy, both collectors busy, fill not yet
       written
     - The last fill of the block was dropped by a full buffer, or the
       block passed while both collectors were busy, or its fill still
       waits in the buffer.
   * - Never filled: page crossing, carry-in at a page start, fetch fault,
       illegal instruction, flushed before its fill
     - The last decode of the block left no fill for that reason. A decode
       that left no fill for a reason that the ports do not show counts as
       flushed before its fill.
   * - Never filled: first decode of the block
     - The block start and page were never decoded before.

The second table takes each cycle in which rename took one to seven
micro-ops from the cache. A cycle that also carried decode-path
micro-ops is shared with decode. Any other such cycle is given the cause
of the next micro-op that rename takes: its block is the first after a
back-end redirect, a predecode redirect, an override or reset, or it came
from decode, or it came from the cache in the next cycle (blocks below
eight micro-ops arrive one a cycle), or later (next cached block late),
or no micro-op followed (end of the run). The run fails unless the causes
add up to the cycles counted. ``make kernels`` prints both tables for all
kernels side by side.

The cost checker takes a first block after a back-end redirect whose
first micro-op has ``bus_cached`` set as a micro-op cache hit. Its lookup
must fall in ``t+2``, its hit must be reported, its page must hit in the
ITLB without a fault, and the micro-op must be on the bus in ``t+3``. Any
other first block must meet the costs of the instruction cache path. Note
that :doc:`costs` states ``t+3`` for every first block that hits, also
when its lines do not cover its final end, while :doc:`deliver` sends
such a block through decode when its parcels are valid. The checker
follows the architecture, in which only a hit that covers the block
comes from the cache. The monitor counts the first blocks that hit and
went through decode, and those among them whose start was last decoded,
since the last fence, to the same end or beyond, which suggests that the
lines covered them.

In ``uop_cache_fence_i``, the back end replays a fence at its own address
when its block did not come from the cache, at most twice. The replay
restarts fetch at the fence, the block that starts there is filled, and
the next replay finds it in the cache. In ``uop_cache_pages``, the page
before each carry-in block is copied when the test first enters S mode,
and every satp write maps the copy of the new ASID. The copies differ in
the first half of the carried instruction. A page that something else
remaps keeps that mapping from then on.

``make kernels`` in the simulator gave these figures on this design. The
hit rate is that of committed blocks, and the 85% target is judged on it.
The tag hit rate is ``uop_cache_hit`` over ``uop_cache_access``, which
the kernel figures were taken from before, and ``make kernels`` prints it
with its counts beside the hit rate. The rate target applies to the
kernels whose committed blocks average eight micro-ops or more.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 12 20 22

   * - Kernel
     - Micro-ops per block
     - Hit rate
     - Tag hit rate
     - Micro-ops per cycle from the cache
     - Outcome
   * - ``loop_crc32.c``
     - 7.48
     - 99.5%
     - 81.0%
     - 6.24
     - Met
   * - ``loop_dot.c``
     - 6.87
     - 98.9%
     - 91.1%
     - 6.72
     - Met
   * - ``loop_fir.c``
     - 10.18
     - 99.4%
     - 98.5%
     - 7.92
     - Rate missed
   * - ``loop_sort.c``
     - 5.71
     - 99.1%
     - 78.1%
     - 5.50
     - Met
   * - ``loop_wide.S``
     - 9.00
     - 99.7%
     - 98.9%
     - 8.00
     - Met

The rate of ``loop_fir.c`` is taken over the whole program, whose short
blocks between the calls of the filter bring it below 8. No assertion
fails in these runs. In the test list, ``uop_cache_rate`` measured 8.00
micro-ops per cycle from the cache with a hit rate of 100% of the
committed blocks of its window.

``uop_cache_loop_shapes`` gives each cycle of its window that carries
fewer than eight micro-ops one cause, from what the bus carries in that
cycle and in the next: a part-full bus followed by the next cached block,
by the rest of the same block or by an empty bus, an empty bus, a next
micro-op from decode, or a redirect or override in the eight cycles
before. It also prints the cycles of the window in which delivery took no
block (``resp_valid`` low on the trace) and in which P1 allocated none.
The reset before each shape clears the micro-op cache, so each shape
starts cold. Seeds 1 and 17 in the simulator gave these figures on this
design.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Micro-ops per block, in loop order
     - Average per block
     - Deficit
     - Micro-ops per cycle
     - Cycles below eight
   * - 16, 16, 16, 1, 1, 1
     - 8.50
     - 21
     - 8.00
     - 0
   * - 16, 16, 1, 1
     - 8.50
     - 14
     - 8.00
     - 0
   * - 16, 16, 16, 2, 2, 2, 2
     - 8.00
     - 24
     - 8.00
     - 0
   * - Seven of 16, then eight of 1
     - 8.00
     - 56
     - 8.00
     - 0
   * - 16, 1
     - 8.50
     - 7
     - 8.00
     - 0
   * - 12, 5
     - 8.50
     - 3
     - 8.00
     - 0
   * - 8, 8
     - 8.00
     - 0
     - 8.00
     - 0
   * - 16, 16, 3, 3
     - 9.50
     - 10
     - 8.00
     - 0
   * - Eight of 16, 9, nine of 1, 6
     - 8.00
     - 65
     - 8.00
     - 0
   * - Nine of 16, nine of 1, 6
     - 8.37
     - 65
     - 8.00
     - 0
   * - Eight of 16, 9, 2, 1, 3, 1, 1, 2, 1, 1, 1, 2
     - 8.00
     - 65
     - 8.00
     - 0

In every shape each block of the window came from the micro-op cache,
each lookup hit and each commit set ``uop_cache_committed``. On the loops
that average exactly eight, delivery took a block in every cycle of the
window. On the others it took none in 52 to 190 cycles of the window,
which is where blocks wait for room in the micro-op queue, and the bus
stayed full. With fourteen of 16 and then sixteen of 1 added as a twelfth
loop, beyond the bound, a run by hand gave 6.86 micro-ops per cycle and
failed, and that loop is not in the test.

The lookup that selects lines by tag alone was once withdrawn because
``loop_repair`` seed 1 failed with it in Verilator at cycle 151,244. The
fault was in the back-end model, whose deferred end check accepted only a
predecode redirect in a cycle where a back-end redirect of the same block
had dropped the correction of an early hit's stale target.

Later predictor checks
~~~~~~~~~~~~~~~~~~~~~~

The four tests of the corrector, the loop predictor and the L2 BTB check
the stage and cycle of every final prediction. A block on ``final_*``
must be there two cycles after its ``alloc_*`` and must not have source
``SRC_L2``. A block on ``final4_*`` must be there three cycles after its
``alloc_*`` with source ``SRC_L2``, must have kept its L2 read, and must
not be the first block after a back-end win (the next block on
``alloc_*``, at the redirect's target, with no other winner in between).
When both groups report, the ``final4_*`` block must be the older. In
every cycle that reports a block on ``alloc_*``, ``alloc_l2_lost`` must
equal ``l2_busy``, and over the run the ``l2_read_lost`` events must
equal the blocks reported with a lost read. The timing of that event is
not given, so only the totals are compared.

The loop check follows each back edge of the nested loops on the correct
path. The trackers count a run exactly when every instance of the branch
in it, and the exit before it, was a conditional slot of its block's final
prediction, because an instance without a slot adds no history bit and no
tracker sees it. In such a run, a slot with ``DIR_LOOP`` has a confident
entry whose trip count the fixed loop has set, and a tracker that the
repairs kept equal to the correct path. The bound after warm-up (the first
30% of the run) is therefore 0 mispredicts, and each one fails the test.
The test also needs 100 loop exits decided that way. All other exits are
counted and printed but not bounded, because a cold entry or a replaced
tracker leaves them to TAGE.

The corrector check counts the conditional slots on ``final_*`` with
``DIR_SC`` and needs 200 of them. After warm-up, at most 35% of the biased
branches that the corrector decided may mispredict, and at least 100 must
be decided. C0 sees the address alone, and C1 to C3 see histories that
rarely repeat, so all four tables lean the way of the branch's bias, 80%
to 92%. The corrector overrides TAGE when a tagged entry, or a T0 counter
after two minority outcomes, points the other way, so its overrides
should be right about as often as the bias.

The cover point ``p4_after_override`` needs a block that misses the L1
BTB and hits the L0 BTB, because only a block with an entry can be
overridden in P2 or P3, and whose L2 hit predicts otherwise than that L0
entry. Every commit that writes a BTB entry writes the L0 and L1 and asks
for an L2 update wherever the L2 could predict differently (see
:doc:`predictors`, L2 BTB), so the L2 copy of a block lags its L0 entry
only after a dropped update request, or when another block shares its L2
entry. The P4 prediction must also pass predecode's check of the block,
because a predecode redirect of the same block in the P4 override cycle
wins over the override. The set flood of ``late_predictors`` was written
when the L1 set was taken from the low bits of the start. Its six blocks
no longer share a set under the hashed index, and with merged slots their
entries no longer change, so that test stopped reaching the point.

Two tests reach it by construction. In ``l2_alias`` a block and its
partner share one L2 entry, so each often finds the other's entry in the
L2, and the nine blocks overflow one instruction cache set, which delays
each block's predecode past its P4 override cycle. In ``l2_stale`` every
block finds its own entry. A block's update request is dropped when the
block committed in the cycle before had its request accepted, and the
block then keeps its old L2 copy while its L0 entry holds the new branch
target. The test patches the branch of slot 0 and not the jump of slot 1,
because a commit that ends at a taken branch merges slot 1 from the entry
that the block used, which is the stale L2 copy itself. The predictor model
keeps the start that wrote each L2 entry, and the monitor counts a P4
override of a block whose P2 or P3 override won as
``p4_stale_after_override`` when the entry that hit was written by the
block's own start. The others came from an aliased entry and are printed
on a ``stats:`` line.

In a run of ``make test`` in the simulator with the corrector, the loop
predictor and the L2 BTB in place, all 82 runs passed, and the four tests
measured the following. No check of the final cycle, of lost L2 reads or
of the winner rules failed, and the ``l2_read_lost`` events equalled the
lost reads in every run.

.. list-table::
   :header-rows: 1
   :widths: 18 7 25 25 25

   * - Test
     - Seed
     - Loop predictor after warm-up
     - Corrector after warm-up
     - L2 BTB and P4
   * - ``loop_repair``
     - 1
     - 0 of 4,565 decided slots in whole runs wrong, 207 exits among
       them. 295 of 675 exits wrong in all.
     -
     - 2,075 P4 overrides, 97 of them while a tracker counted
   * - ``loop_repair``
     - 17
     - 0 of 3,418 wrong, 136 exits. 182 of 436 exits wrong in all.
     -
     - 2,774 P4 overrides, 487 while a tracker counted
   * - ``late_predictors``
     - 1
     -
     -
     - 1,492 P4 overrides. A due P4 override met the back end 169 times,
       predecode 40, a due P3 override 12 and a due P2 override 175.
   * - ``late_predictors``
     - 17
     -
     -
     - 13,113 P4 overrides, 20 after a P2 or P3 override of the same
       block. Met the back end 553 times, predecode 257, P3 once, P2 84.
   * - ``l2_btb``
     - 1, 17
     -
     -
     - 16,142 and 16,206 P4 overrides, 16,454 and 16,491 final from the
       L2 BTB, 2,614 and 2,625 lost reads
   * - ``l2_alias``
     - 1, 17
     -
     -
     - 8,453 and 9,544 P4 overrides, 2,167 and 2,410 of them of a block
       whose P2 or P3 override won
   * - ``corrector``
     - 1
     -
     - 1,134 slots from the corrector, 114 of 814 biased branches that it
       decided wrong (14%)
     -
   * - ``corrector``
     - 17
     -
     - 2,124 slots, 193 of 1,493 wrong (13%)
     -

The rows of ``l2_alias`` and ``corrector`` come from later runs, with
the corrector test at 150,000 instructions. Every winner source, all six
back-end causes included, won at least once while a tracker counted in
both seeds of ``loop_repair``. The runs are
short enough to fit the test list. Four at a time on a shared machine,
each took 12 to 29 s in the simulator.

``fault_branches`` and ``l2_stale`` were added later. Both seeds of each
pass in the simulator and in Verilator, and with them the whole list of
138 runs passed in Verilator. They run for about 30,000 and
63,000 cycles, where ``l2_alias`` runs for 104,000. Three at a time on a
machine with a load average near 90, each run took 68 to 104 s in the
simulator, the build of the simulation included in one of them. In the
simulator they measured the following.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seeds
     - Measured
   * - ``fault_branches``
     - 1, 17
     - 693 and 718 commits of a block with a branch behind its fetch fault
       whose fault micro-op rename took, 46 and 33 whose fault micro-op an
       earlier redirect of the block withdrew, and 417 and 410 that ended
       before the fault
   * - ``l2_stale``
     - 1, 17
     - 133 and 130 P4 overrides, 133 and 128 of them of a block whose P2
       or P3 override won, all from the block's own L2 entry. ``l2_alias``
       seed 1 gave 2,312 such overrides, all from an aliased entry.

In Verilator the same seeds gave 58 and 53 withdrawn faults in
``fault_branches``, and 135 and 117 P4 overrides from the block's own
entry in ``l2_stale``.

Before the predictor model took fetch faults from the memory,
``fault_branches`` failed at seed 1 in cycle 4,492. A block at
``0x90cfec``, whose second part lies in a page that the walker faults,
had committed with its fault micro-op withdrawn, and the model had
trained a branch of that page as slot 1. It expected the block to end
taken at offset 12, while the design ended it at 15 not taken, as the
rule that predecode treats a faulting part as zero requires. The same
test then showed that the model missed early-hit corrections made while
rename stalled, or before the hit's last micro-op was on the bus.


Predictor rule checks
~~~~~~~~~~~~~~~~~~~~~

A rule monitor follows the trace and the correct path for the nine tests
above. It matches each ``l2_write`` to the commit four cycles before it,
and each TAGE or ITTAGE allocation to the commit two cycles before it, and
fails a test when a training output has no commit at that distance. Every
check counts only blocks after warm-up (the first 30% of the run) unless
it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule and bound
   * - BTB sets
     - Each block start with a BTB entry is counted in the L1 set that the
       hashed index gives. A block of an aligned run whose set holds at
       most four such starts must hit the L1 BTB (``SRC_L1``). Bound 0.
   * - Swept entry
     - The monitor keeps the row and bank of every TAGE allocation and the
       row of every ITTAGE allocation since reset. A final direction or
       altpred from table ``Tk``, or a target from ``Ik``, must come from a
       written entry. Bound 0, over the whole run.
   * - Swap
     - A swap that the BTB knows (its block's final prediction ends taken
       at it) at a stack depth above 0 must be predicted from the stack
       with the right target. The test needs 100 such swaps and 20 first
       swaps after a winner, and 100 swaps that rename takes from the
       micro-op cache, whose ``br_kind`` the back-end model checks as it
       does for every micro-op.
   * - Stable L2 copy
     - Only commits of a block predicted from its L1 or L2 entry count. A
       block may write the L2 BTB once after warm-up, because a dropped
       request or a replaced copy leaves its L2 copy behind, and a second
       write while its entry stays the same fails the test.
   * - Written entry
     - A block that committed a BTB entry 8 times must have written the L2
       BTB at least once, whatever its lost reads.
   * - Loop exit
     - An exit of the tested back edge in a run that the trackers saw
       whole, and whose block's tracker checkpoint holds a begun tracker
       for it, must be decided by the loop predictor. A back edge with 10
       or more such exits must have at least one decided, and at least one
       back edge must reach 10.

The tests were run once against the design before these rules were
fixed, seed 1 each, and all but ``l2_coherence`` and ``ittage_training``
failed there: every aligned block missed the L1 BTB, three-branch blocks
went through predecode, alternating blocks lost their second slot and
wrote the L2 BTB, ITTAGE targets rewrote the L2 BTB, swept entries gave
directions, swaps took their targets from ITTAGE, the middle back edge
never had a whole run, and the aliased loop was never decided. The other
two need the predictor model of the new rules, which is their check.

With the fixed rules, both seeds of all nine tests pass in the simulator
and in Verilator, and the predictor model reports no disagreement. In the
simulator they measured the following.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seeds
     - Measured after warm-up
   * - ``btb_alignment``
     - 1, 17
     - The 384 aligned blocks use 224 L1 sets (64 by bits 8 to 1), none
       holding more than four entries. 0 of 2,748 and 0 of 2,757
       predictions missed the L1 BTB, against 2,743 of 2,743 before.
   * - ``btb_stable_end``
     - 1, 17
     - 1,127 and 1,312 three-branch blocks ended after their second
       branch, with no predecode redirect. 754 and 655 alternating blocks
       listed their second slot. None of 2,619 and 2,624 window commits
       wrote the L2 BTB.
   * - ``ras_coroutine``
     - 1, 17
     - 2,548 and 2,700 swaps known to the BTB, all predicted from the stack,
       2,430 and 2,595 of them first after a winner. No return at a depth
       above 0 mispredicted (1,305 and 1,340 counted).
   * - ``l2_write_policy``
     - 1, 17
     - None of 2,224 and 2,928 commits with an ITTAGE target, and none of
       1,256 and 648 window commits, wrote the L2 BTB. 265 and 190 L2
       writes and 439 and 298 lost reads over the run with the L2 update
       timing of the compare cycle (267 and 191 writes and 442 and 312
       lost reads before it).
   * - ``l2_coherence``
     - 1, 17
     - 7,247 and 6,757 L2 writes and 12,089 and 11,393 lost reads over the
       run with the L2 update timing of the compare cycle (9,176 and 8,348
       writes and 17,547 and 16,219 lost reads before it). 6,269 of 6,299
       and 5,982 of 6,008 blocks with an entry wrote the L2 BTB, and none
       of the others committed 8 times.
   * - ``swept_entries``
     - 1, 17
     - 1,660 and 1,354 TAGE sources and 231 and 307 ITTAGE sources
       checked over the run, none from an unwritten entry.
   * - ``ittage_training``
     - 1, 17
     - 1,396 and 1,050 ITTAGE updates, 1,058 and 762 allocations and 234
       and 214 region writes, all agreeing with the predictor model. The
       jumps are not bounded, because replaced regions make them
       mispredict by design.
   * - ``loop_second_slot``
     - 1, 17
     - 44 and 108 exits of the middle back edge in whole runs, all decided
       by the loop predictor.
   * - ``loop_aging``
     - 1, 17
     - 123 and 75 exits of the aliased loop in whole runs, all decided.

The P1 part of the alternating-block check was never reached, because the
windows and the other blocks of these tests overflow the 32 entries of the
L0 BTB, so no window block was predicted from the L0 BTB. The L1 and
final predictions carry that check.

Training rule tests
~~~~~~~~~~~~~~~~~~~

Four tests follow the L2 update rules, ITTAGE's full-address training and
the loop training of every committed branch end (see :doc:`predictors`,
L2 BTB, ITTAGE and Loop training). Each needs the predictor model of those
rules, which fails a run at the first cycle where the design differs in
``l2_busy``, ``l2_write``, a lost read, an ITTAGE allocation, a tracker
checkpoint or a final prediction. A training monitor adds the checks
below, with floors and ceilings that the test's settings give. Every check
counts only blocks after warm-up (the first 30% of the run) unless it says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule and bound
   * - Quiet loop
     - No block of the loop changes its entry, so no commit requests an L2
       update, and without updates no read is lost. After warm-up the test
       allows 0 L2 writes and 0 lost reads. Every committed loop block that
       is not the first block after a back-end redirect must be final from
       the L2 (``final4_*`` with ``SRC_L2``), because it misses the L1, and
       at least 1,000 must be.
   * - Window
     - The predictor model counts the requests whose newest update in the
       window a replacement has marked (cover point
       ``l2_window_replaced``), and the blocks among them that then hit in
       the L2 (``l2_rewritten_hit``). Each must reach 4 over the run. With
       the design's ``l2_busy`` and ``l2_write`` checked against the model
       in every cycle, each such block is written again.
   * - Region
     - The model counts the ITTAGE updates whose provider's full address
       and its pointer through the region table left by earlier updates
       give different verdicts (``ittage_region_alias``). The run must reach
       10.
   * - Trip
     - Every trip that loop training makes confident for a loop branch
       with a fixed trip count must be its number of taken outcomes in one
       run, with the taken direction. Ceiling 0 wrong trips, over the
       whole run. The run must confirm at least one trip, and train at
       least 10 not-taken instances of a branch that no slot of the held
       prediction holds (``loop_not_taken_no_slot``) and 10 taken ones
       behind a trained conditional slot 1 (``loop_taken_after_slot1``).

In ``l2_quiet_loop`` the 28 blocks and the loop's two other blocks fit
the 32 entries of the L0 BTB, so fetch follows the loop without a bubble,
while round-robin replacement in the L1 set keeps none of 28 blocks that
take its four ways in turn. Every block therefore misses the L1 and goes
to P4. An earlier form with nine blocks in each of 16 sets, all 8 KiB
apart, let the L1 hit, because the nine blocks of a set also shared an
instruction cache set and slowed commit so far behind prediction that
the L1 kept its entries.

In ``l2_window_replace`` the groups fill their sets from empty after
reset. Function A takes way 0, seven blocks take the other ways, the
second call rewrites way 0 in place and block C replaces it, which marks
A's updates in the window. Helper blocks between C and the third call
keep that call's check after C's compare and within the window of A's
second update. Five resets in mid-traffic repeat the case in every
group.

In ``loop_train_gaps`` the flooded loop brings the instances without a
slot. A mispredict of a random branch restarts fetch at a block start
that misses the L0 and L1 BTBs, and the first block after a back-end
redirect takes no L2 prediction, so an exit there lies in no slot. A
block whose window holds a third branch keeps its end after slot 1 once
it has seen that branch, so the window's own entry never lists the back
edge behind two slots. Its partner starts at the window with bits 1, 11
and 27 flipped, which cancel in the L2 set and tag, and holds the two
first branches at the same offsets with no third one, so its entry ends
at parcel 15. The window misses the L1 and finds the partner's entry in
the L2, runs past its second slot, and the back edge taken there lies in
no slot behind a trained slot 1. The window's exit jump lies in the next
32 bytes, so predecode adds no jump to that prediction. The flooded
loop's blocks come from the L2 in P4, which looks up no loop entry, so
what training does to its entries does not show at the ports. The second
loop hits the L0 BTB on most blocks, so its loop entries drive the
trackers and the decisions, and the first learned run of each of its
entries, which no longer ages the entry, shows in the trackers.

In ``ittage_region_alias`` each call writes its region entry in a fixed
order, so the call behind call ``j`` always names entry ``j``. Its
provider reads the other pool's region there and gives a wrong address,
and when its prediction comes before call ``j`` trains, the region table
holds the committed region at training. Whether it comes before depends
on how soon call ``j`` commits after its own mispredict, so only a part
of the passes reach the case.

Each test was also run at seed 1 against the design before the rule
changes: the two L2 tests with the old L2 BTB and the new ITTAGE and loop
training, the other two with the new L2 BTB and the old ITTAGE and loop
training. These runs used the predictor model before the window marks,
the pointer check of ITTAGE's counter step and the branch-end filter of
loop training were added. All four fail there on the predictor model:

* ``l2_quiet_loop`` in cycle 4,147 and ``l2_window_replace`` in cycle
  4,141 with ``l2_busy`` set where the model expects the port free,
  because the old update writes in ``c + 3`` and holds the port in a write
  cycle whether or not it writes.
* ``ittage_region_alias`` in cycle 82,610, where the block at
  ``0x580022`` takes its target from the base table and the model, whose
  I1 entry kept its counter, expects I1.
* ``loop_train_gaps`` in cycle 13,174, where the model has made the
  first loop's back edge confident and allocates it a tracker at the
  block at ``0x4f01a0``, and the design does not.

The quiet-loop ceilings themselves do not tell the two L2 designs apart.
With the error limit lifted, the old L2 BTB also made no L2 write and lost
no read after warm-up in that loop, because its chain of updates from
lost reads died out in the warm-up. With the replaced marks of the window
left out of a copy of the predictor model, ``l2_window_replace`` seed 1
fails against the new design in cycle 80,349, where the design holds the
port for a request that the copy does not make. With the training of
the taken back edge behind a trained slot 1, or of the not-taken
instances in no slot, left out of a copy of the model,
``loop_train_gaps`` seed 1 fails against the new design in the same
cycle 13,174, where the design allocates the tracker that the copy
does not.

With the new L2 update, ITTAGE and loop training rules, both seeds of the
four tests pass in the simulator and in Verilator, and the predictor
model reports no disagreement. In the simulator they measured the
following.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seeds
     - Measured
   * - ``l2_quiet_loop``
     - 1, 17
     - After warm-up 0 L2 writes and 0 lost reads, and 2,956 loop blocks
       committed in each run, all final from the L2. Over the run 31 L2
       writes and 62 lost reads, all in the warm-up.
   * - ``l2_window_replace``
     - 1, 17
     - 46 and 44 requests found their newest update marked, and 42 and 40
       of those blocks then hit in the L2. 3,534 and 3,505 L2 writes and
       6,699 and 6,540 lost reads over the run.
   * - ``ittage_region_alias``
     - 1, 17
     - 52 and 31 of 8,121 and 7,535 ITTAGE updates judged otherwise by
       full address, with 7,643 and 7,092 region writes.
   * - ``loop_train_gaps``
     - 1, 17
     - 158 and 128 trips of the two back edges confirmed, none wrong. 91
       and 120 not-taken instances of a branch in no slot and 69 and 78
       taken ones behind a trained slot 1 trained, and 949 and 1,083 loop
       predictor decisions.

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
     - ``uop_cache_fence_i`` (cover point ``uc_fence_from_cache``)
   * - Allocation in the same cycle as the periodic useful reset
     - ``tage_useful_reset`` (cover points ``alloc_on_u_reset`` and
       ``tage_alloc_on_reset``)
   * - A call and a return in one fetch block, followed by a mispredict
     - ``call_return_mispredict``, and ``calls_returns`` for fetch and
       predecode
   * - A redirect with the FTQ full
     - ``ftq_full_redirect``, ``ftq_unit``
   * - Redirect and commit of the same entry in one cycle
     - ``ftq_flush_storm``, ``ftq_unit``
   * - Back-end redirect, predecode redirect and override in one cycle
     - ``ftq_flush_storm`` (cover point ``arb_three_sources``)
   * - Back-end redirect to a 32-bit instruction in parcel 15
     - ``rvc_split``, ``ftq_flush_storm``
   * - Fill write, prefetch probe and demand fetch on one array
     - ``loops``, ``fence_i``, ``prefetch_ahead``
   * - Two misses on one line
     - ``loops``, ``fence_i``
   * - FENCE.I with fills open, with and without their data
     - ``fence_i``
   * - SFENCE.VMA while a TLB response is in flight
     - ``sfence``
   * - Redirect during the post-reset sweep
     - ``reset_mid_traffic``, ``sweep_redirects`` (cover points
       ``sweep_redirect_first``, ``sweep_redirect_middle``,
       ``sweep_redirect_twice`` and ``sweep_redirect_last``)
   * - Access in the first cycle after reset ends
     - ``reset_mid_traffic``, ``sweep_redirects``

Cover points
------------

``dv/tests/cover_points.txt`` lists each cover point with the tests that
must reach it, and the monitor in ``dv/env/dif_cover.svh`` counts them. A
test reaches a point when one of its passing runs prints ``cover: <name>
<count>`` with a count above zero, or hits a cover property with that label
(``DIF_COVER``). A point that its tests do not reach fails ``make
coverage``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Event
     - Test
   * - ``redirect_cause_offset``
     - Each of the six redirect causes at offset 0, a middle offset and
       15, all in one run
     - ``ftq_flush_storm``
   * - ``redirect_commit_same``
     - Redirect and commit of one entry in one cycle
     - ``ftq_flush_storm``
   * - ``arbitration_sources``
     - Number of redirect sources that won at least once
     - ``ftq_flush_storm``
   * - ``arb_three_sources``
     - Cycles in which three or more of the accepted back-end redirect, a
       predecode redirect and the registered P2, P3 and P4 overrides
       request at once, whether or not they win. Counted by a module bound
       into ``dif_bpu``, because the trace shows only the winner
     - ``ftq_flush_storm``
   * - ``ftq_65_held``
     - All 65 entries held
     - ``ftq_full_redirect``
   * - ``predecode_kinds``
     - Each of the three predecode corrections (the count of the rarest)
     - ``fence_i``
   * - ``l0_taken_hit``, ``p2_override``
     - L0-hit taken branch, P2 override
     - ``loops``
   * - ``carry_in_block``, ``carry_in_line``, ``carry_in_page``
     - Carried instruction across a window, a line and a page
     - ``rvc_split``
   * - ``split_branch_itlb_miss``
     - Mispredicted split branch with an ITLB miss on its second page
     - ``rvc_split``
   * - ``fill_merge``
     - A second miss merged into an open fill
     - ``loops``
   * - ``axi_error_beat``
     - SLVERR or DECERR on the first or the second beat
     - ``faults``
   * - ``fence_i_open_fill``
     - FENCE.I with a fill open
     - ``fence_i``
   * - ``sfence_forms``
     - Each SFENCE.VMA operand form
     - ``sfence``
   * - ``exception_causes``
     - Each exception micro-op cause
     - ``faults``, ``faults_bare``
   * - ``fault_branch_seen``, ``fault_branch_withdrawn``
     - A commit of a block whose image holds a branch at or after its
       first fetch fault, whose fault micro-op rename took, and one whose
       fault micro-op an earlier redirect of the block withdrew while its
       predecode reached the fault
     - ``fault_branches``
   * - ``l2_fault_branch_seen``, ``l2_fault_branch_withdrawn``
     - The same two commits for a block whose fault came from an injected
       L2 error, as the predictor model placed it from the AXI port
     - ``l2_error_branches``
   * - ``bus_withdrawn``
     - A stalled group withdrawn by a redirect
     - ``backpressure``
   * - ``reset_in_traffic``
     - Reset with blocks in flight and an AXI burst open
     - ``reset_mid_traffic``
   * - ``reset_on_cached_bus``
     - Reset asserted while micro-ops from the micro-op cache are on the
       bus
     - ``uop_cache_reset``
   * - ``sweep_no_redirect``
     - A sweep after a reset with blocks in flight, with no redirect
       accepted in it or in the cycle after it
     - ``sweep_redirects``
   * - ``sweep_redirect_first``, ``sweep_redirect_middle``,
       ``sweep_redirect_last``
     - A sweep with one accepted redirect, in its first cycle, in a cycle
       between its first and last, and in its last cycle
     - ``sweep_redirects``
   * - ``sweep_redirect_twice``
     - A sweep with two or more accepted redirects
     - ``sweep_redirects``
   * - ``sweep_redirect_after``
     - A redirect accepted in the cycle after a sweep that had none
     - ``sweep_redirects``
   * - ``redirect_last_parcel``
     - First micro-op after a back-end redirect to a 32-bit instruction in
       parcel 15 of its aligned window
     - ``ftq_flush_storm``, ``rvc_split``
   * - ``repair_mispredict``, ``repair_exception``,
       ``repair_trap_return``, ``repair_replay``, ``repair_fence_i``,
       ``repair_sfence_vma``
     - History repair after a back-end redirect of each cause, which wins
       with the named block held and outside the sweep
     - ``history_repair``
   * - ``repair_predecode``, ``repair_p2``
     - History repair after a predecode redirect and after a P2 override
     - ``history_repair``
   * - ``repair_bits_0``, ``repair_bits_1``, ``repair_bits_2``
     - A repaired block that adds 0, 1 and 2 history bits, taken from the
       head pointer of the checkpoint of the block allocated in the repair
       cycle
     - ``history_repair``
   * - ``repair_back_to_back``
     - A winner in the cycle after a repair. The repair is made in the
       cycle after a back-end or predecode win, and in the override cycle
       of a P2 win.
     - ``history_repair``
   * - ``repair_sources_meet``
     - A back-end or predecode winner in a cycle in which a P2 request was
       due, as described below
     - ``history_repair``
   * - ``alloc_on_u_reset``
     - ``train_alloc`` not zero in a cycle with ``u_reset``
     - ``tage_useful_reset``
   * - ``u_reset_in_flight``
     - A block allocated in or before a ``u_reset`` cycle whose TAGE
       training is reported after it
     - ``tage_useful_reset``
   * - ``tage_alloc_on_reset``, ``tage_flagged_one_bank``
     - Cover properties of the TAGE unit: allocation in the reset cycle,
       and a write to one bank of a flagged row
     - ``tage_useful_reset``
   * - ``alloc_long_tables``
     - Allocations in each of T5 to T8 (the count of the rarest)
     - ``tage_alloc``
   * - ``tage_decay``
     - Slots reported with ``train_decay``, when a mispredicting slot finds
       every table above its provider useful
     - ``tage_decay``
   * - ``tage_alloc_by_epoch``, ``tage_alloc_by_stale``
     - TAGE allocations whose table the epoch rule, and the stale rule,
       decided, as the predictor model counts them
     - ``tage_reset_alloc``
   * - ``p3_override``
     - A P3 override wins
     - ``indirect_history``
   * - ``p3_after_p2``
     - A P3 override of a block whose P2 override won in the cycle before
     - ``indirect_history``
   * - ``p3_lost``
     - A back-end or predecode redirect wins in the cycle of a due P3
       override. The override is due when a final target from ITTAGE
       differs from the block's P2 target, which is its P1 target unless a
       P2 override replaced it.
     - ``ras_repair``, ``indirect_history``
   * - ``ras_full_wait``
     - A cycle with ``ras_full`` in ``events_o``
     - ``ras_overflow``
   * - ``ras_pop_empty``
     - A block on ``alloc_*`` that ends at a return with a checkpoint depth
       of 0
     - ``ras_overflow``
   * - ``ras_l0_return``
     - A block on ``alloc_*`` that hits in the L0 BTB and ends at a return
       predicted from the stack
     - ``call_return_mispredict``, ``ras_overflow``
   * - ``ras_commit_push``, ``ras_commit_pop``
     - ``ras_commit`` with each operation
     - ``call_return_mispredict``, ``ras_overflow``
   * - ``ittage_base``
     - A final target from the base entry (``final_it_provider`` 0)
     - ``indirect_history``
   * - ``ittage_i1`` to ``ittage_i6``
     - A final target from each tagged table
     - ``ittage_alloc``
   * - ``ittage_alloc``
     - ``train_it_valid`` with an allocation
     - ``indirect_history``
   * - ``ittage_regions_trained``
     - Distinct ``target[47:20]`` of the commits reported on
       ``train_it_valid``, reported only when there are more than 16
     - ``ittage_regions``
   * - ``ittage_stale_region``
     - A commit whose final target came from ITTAGE and matches the
       committed target in bits 19 to 1 but not in bits 47 to 20
     - ``ittage_regions``
   * - ``ittage_region_fresh``
     - A final target from ITTAGE in a region that the commit of cycle
       ``c`` wrote, for a block on ``alloc_*`` in ``c + 3`` or ``c + 4``.
       The monitor keeps its own copy of the region table from the
       committed targets, with the round-robin pointer of the
       specification.
     - ``ittage_regions``
   * - ``ras_repair_sources``
     - Repairs of a block with a stack operation by all six back-end
       causes, predecode, P2 and P3, which is reported only when all nine
       occur. A repair applies an operation when the successor's
       checkpoint on ``alloc_ras`` differs from the named block's in
       position, depth or next sequence number, and it drops one when the
       successor's checkpoint differs from that of the block that followed
       the named one before the winner.
     - ``ras_repair``

   * - ``p4_override``
     - A P4 override wins
     - ``l2_btb``, ``late_predictors``
   * - ``p4_after_override``
     - A P4 override of a block whose P2 or P3 override also won
     - ``l2_alias``
   * - ``p4_stale_after_override``
     - Such a P4 override from an L2 entry that the block's own start
       wrote, not from an aliased one
     - ``l2_stale``
   * - ``p4_lost``
     - A back-end or predecode redirect wins in the cycle of a due P4
       override
     - ``late_predictors``
   * - ``p4_meets``
     - A due P4 override meets an accepted back-end redirect, a predecode
       redirect, a due P3 or P2 override or another winner in its cycle.
       A P4 override is due in the cycle after a block on ``final4_*``
       whose prediction differs from the predictor model's P3 prediction,
       and a P3 override in the cycle after the block's P3 cycle when the
       model's P3 and P2 predictions differ and no other winner took that
       cycle. The monitor fails the run when a P2 or P3 override wins over
       a due P4 override, when a P2 override wins over a due P3 override,
       or when an accepted back-end redirect does not win.
     - ``late_predictors``
   * - ``sc_override``, ``loop_override``
     - A conditional slot on ``final_*`` with ``DIR_SC``, and one with
       ``DIR_LOOP``
     - ``corrector``, ``loop_repair``
   * - ``sc_theta_up``, ``sc_theta_down``
     - ``sc_theta`` rises, and falls, from one cycle to the next
     - ``corrector``
   * - ``l2_final``
     - A block on ``final_*`` with ``SRC_L2``
     - ``l2_btb``
   * - ``l2_read_lost``
     - A block on ``alloc_*`` with ``alloc_l2_lost``
     - ``l2_btb``
   * - ``first_after_backend_l2``
     - The first block after a back-end win, final two cycles after its P1
       with a source other than the L1 or L2 BTB, at a start that an
       earlier block took from the L2 BTB
     - ``late_predictors``
   * - ``loop_repair_sources``
     - Winners of all six back-end causes, predecode, P2, P3 and P4 while
       the tracker checkpoint of the newest final block holds a tracker
       inside a run (``begun`` set, count above 0), reported only when all
       ten occur
     - ``loop_repair``

   * - ``uc_hit``, ``uc_miss``
     - A block with a hit, and a lookup without one
     - ``uop_cache_rate``, ``uop_cache_random``
   * - ``uc_two_line_hit``
     - A block with a hit and more than eight micro-ops
     - ``uop_cache_random``
   * - ``uc_end_grows``
     - A block with a hit whose end lies past the end that its start was
       last delivered with, from the cache and since the last fence
     - ``uop_cache_end``
   * - ``uc_lookup_lost``
     - An interval after a back-end redirect in which a block reaches the
       bus ahead of the lookups, so a fill write took one
     - ``uop_cache_random``
   * - ``uc_fence_after_miss``
     - FENCE.I or SFENCE.VMA accepted within 4 cycles after a block without
       a hit left the bus, while its fill can still wait
     - ``uop_cache_fence_i``
   * - ``uc_backend_hit_3``
     - First block after a back-end redirect with a hit, on the bus in
       ``t+3``
     - ``uop_cache_loop``
   * - ``uc_hit_behind_decode``
     - A block with a hit that waits for the block before it, which had none
     - ``uop_cache_random``
   * - ``uc_carry_to_miss``
     - A carry-in block without a hit behind a block with one
     - ``uop_cache_random``
   * - ``uc_hit_after_wrong_path``
     - A block with a hit whose start was never on the correct path before
     - ``uop_cache_loop``
   * - ``uc_carry_page_asid``
     - The carried instruction of a carry-in block at a page start taken
       on the correct path under another ASID than its last correct-path
       delivery. A run also prints the count over every block that rename
       takes, the wrong path included
     - ``uop_cache_pages``
   * - ``uc_page_cross_again``, ``uc_fault_again``
     - A block across a page, and one with a fetch fault, delivered again
       with no fence since the last time
     - ``uop_cache_pages``
   * - ``uc_fence_from_cache``
     - A FENCE.I in a block with a hit
     - ``uop_cache_fence_i``
   * - ``uc_sfence_forms``
     - All four SFENCE.VMA operand forms, each after a hit since the last
       fence
     - ``uop_cache_fence_i``, ``uop_cache_pages``
   * - ``ram_same_address``
     - A read and a write of one row of ``dif_ram_1r1w`` in one cycle
     - ``ram_unit``
   * - ``ram_neighbour_rows``
     - A read and a write of two rows of one group of 64 in one cycle,
       or a read of such a row after a write to the other
     - ``ram_unit``
   * - ``ram_read_after_write``
     - A read of the row written in the cycle before
     - ``ram_unit``
   * - ``ram_write_held``
     - A write to the row whose word is held on the output
     - ``ram_unit``
   * - ``ram_long_hold``
     - A word held for 100 cycles or more before the next read
     - ``ram_unit``
   * - ``ram_back_to_back``
     - Reads in two cycles in a row
     - ``ram_unit``
   * - ``ram_fill_readback``
     - A fill of every entry followed by a read of every entry
     - ``ram_unit``
   * - ``ram_last_entry``
     - An access of the last entry
     - ``ram_unit``
   * - ``uq_bus_straight``, ``uq_bus_straight_stalled``
     - A cached block on the bus in its own cycle, and one that rename
       does not take in that cycle
     - ``uopq_spec``
   * - ``uq_hit_wait``, ``uq_decode_wait``, ``uq_queue_full``
     - A cached block that does not fit, a cycle with more than 74
       micro-ops queued, and a queue of 80
     - ``uopq_spec``
   * - ``uq_mixed_group``, ``uq_three_blocks``
     - A bus group with micro-ops of both paths, and one with three blocks
     - ``uopq_spec``
   * - ``uq_withdraw``, ``uq_flush_bus_part``
     - A flush with ``all`` while rename holds the group, and a flush by
       index that keeps part of the group
     - ``uopq_spec``
   * - ``uq_hit_drop``, ``uq_hit_cut``
     - A cached block that the flush drops, and one delivered short of its
       count
     - ``uopq_spec``
   * - ``uq_reset_traffic``, ``uq_first_cycle_access``, ``uq_rate``
     - A reset with micro-ops queued, a decode group in the first cycle
       after reset, and each of the 13 rate cases with a required rate
       passed
     - ``uopq_spec``
   * - ``uq_reset_hit_offered``, ``uq_first_cycle_hit``
     - A cached block offered while ``rst_ni`` is low, and one offered in
       the first cycle after it
     - ``uopq_spec``
   * - ``uq_flush_group_part``, ``uq_flush_block_part``
     - A flush in the cycle after an input that drops some of its
       micro-ops while others stay queued or reach rename, for a decode
       group and for a cached block of more than eight
     - ``uopq_spec``
   * - ``uq_flush_input_older``, ``uq_flush_all_input``,
       ``uq_flush_holes``
     - A flush by index in the cycle after an input that drops all of it
       and keeps older micro-ops behind the bus register, a flush with
       ``all`` that drops some of it, and a flush that drops micro-ops of
       a decode group with empty lanes between valid ones
     - ``uopq_spec``
   * - ``uq_refill_input``, ``uq_filling_run``, ``uq_input_after_flush``
     - The bus register refilled with micro-ops of the input of the cycle
       before, an input taken behind a held bus register in two cycles in
       a row, and an input in the cycle after a flush
     - ``uopq_spec``
   * - ``uq_full_refused``
     - In the cycle after an input, a cached block refused with the queue
       one micro-op past its limit, or a decode group held with 75
       micro-ops queued
     - ``uopq_spec``
   * - ``ucs_hit_one_line``, ``ucs_hit_two_lines``
     - Hits of one and of two lines
     - ``ucache_spec``
   * - ``ucs_miss_page``, ``ucs_miss_second_line``, ``ucs_first_carry_in``,
       ``ucs_fault``
     - A miss on a line with the tag of another page, a missing second
       line, a carry-in line against ``cmp_first_i``, and a compare without
       a page
     - ``ucache_spec``
   * - ``ucs_replace_full``, ``ucs_refill_clear``, ``ucs_page_replace``,
       ``ucs_twin_clear``
     - A fill into a set with no invalid way, one that clears the old
       lines of its block, one that clears the lines of its start on
       another page, and one that clears another block of the same
       signature
     - ``ucache_spec``
   * - ``ucs_fill_drop_busy``, ``ucs_fill_drop_fence``, ``ucs_fill_held``,
       ``ucs_fill_ignored``
     - A fill that meets a full buffer, one dropped by a fence, a chosen
       fill that waits on ``fill_hold_i``, and a fill that the unit
       ignores
     - ``ucache_spec``
   * - ``ucs_fence_lookup``, ``ucs_result_held``, ``ucs_read_after_write``
     - A lookup in the cycle after a fence of a set that holds its line, a
       lookup without a compare after one, and a lookup of the set written
       in the cycle before
     - ``ucache_spec``
   * - ``ucs_reset_traffic``, ``ucs_first_cycle_access``
     - A reset after fills, and a lookup and a fill in the first cycle
       after reset
     - ``ucache_spec``
   * - ``pf_restart_lines_queued``, ``pf_ahead_with_request``
     - A line ahead of a restart queued, and a cycle with lines of both a
       request and a restart
     - ``prefetch_spec``
   * - ``pf_recent_repeat``, ``pf_same_cycle_repeat``, ``pf_full_drop``
     - A line skipped as one of the three queued last, one skipped as an
       earlier line of its cycle, and one dropped for want of a free entry
     - ``prefetch_spec``
   * - ``pf_stale_drop``, ``pf_passed_line_probed``
     - The oldest line dropped because fetch accepts its block or a later
       one, and a line probed whose block fetch accepted while it was
       behind the oldest
     - ``prefetch_spec``
   * - ``pf_restart_accept_flush``, ``pf_compare_in_flush``
     - A flush in the cycle of a restart accept, which drops its lines,
       and a probe compare in a flush cycle
     - ``prefetch_spec``
   * - ``pf_forced_probe``, ``pf_back_to_back_probe``
     - A probe granted after eight cycles of waiting, and probes in two
       cycles in a row
     - ``prefetch_spec``
   * - ``pf_probe_tlb_miss``, ``pf_probe_fault``, ``pf_prefetch_miss``
     - A probe that misses the ITLB, one that faults, and one that misses
       the tags and goes to the fill unit
     - ``prefetch_spec``
   * - ``pf_reset_traffic``, ``pf_first_cycle_access``
     - A reset with lines queued or a compare due, and a request and a
       restart accept in the first cycle after reset
     - ``prefetch_spec``

Note that ``arbitration_sources`` does not show two sources competing in
one cycle. The trace reports only the winner, so the monitor counts the
sources that won at least once, and ``arb_three_sources`` counts the
requests inside the pipeline. ``repair_sources_meet`` counts two sources
in one cycle where they can be told. A dropped P2 request never shows on
the trace, so the monitor takes it from the predictor model, which
predicts the P2 result of each block from its P1 cycle. A P2 request is due
two cycles after a block's allocation when no winner came in between and
the model's P2 prediction differs from the P1 prediction on the trace in
end offset, taken flag, target or added history. A predecode or P2 winner
while the back-end port holds a request that is not accepted also counts.
The run also prints details that the points leave out
(offsets by cause, FENCE.I with data arrived, SFENCE.VMA with a TLB
request in flight, second-page ``tval``) as ``stats:`` lines.

Reset
-----

The block has one reset domain, so each reset test resets the whole block
together with its models. ``smoke`` covers a reset alone from a random
state. ``reset_mid_traffic`` asserts reset with blocks in flight and an AXI
burst open, checks that no port accepts or offers a transfer during it,
and sends a redirect in the first cycle after it ends. The testbench holds
off each reset until a burst has no beat due in the next two cycles, or
resets anyway after a quarter of the step between resets.

``sweep_redirects`` counts cycles from the release of ``rst_ni``, from 1 in
the first cycle with ``rst_ni`` high. Its back-end model sends only the
redirects of each case, and not the restart redirect of
``reset_mid_traffic``. It plans each case in the second reset cycle and
changes ``reset_vector_i`` only then, so that the input is stable while
``rst_ni`` is high. The reset vector and the targets are drawn apart from
the first 4,000 instructions of the correct path, among those at which no
call is open. The oracle can start from any of them, because every return
after it then finds its address on the oracle's stack, and it starts from
the address at which the first block must start. Each run prints a
``sweep:`` line with the plan of each reset and one with its first block.
Every target lies below 2^47, so ``target_hi`` is zero in each redirect
of the sweep.

The sweep check of the Common checks was run against a copy of the RTL
in which the compare of ``sweep_last_o`` in ``dif_bpu_train`` is swapped,
which reports the reset winner in every reset cycle and in the first
sweep cycle but not in the last, while fetch still starts at the reset
vector. ``make mutants``
with a table of that one fault failed ``smoke`` seed 1 on it, first with
a reset winner in a reset cycle. With the same fault, of the 187 runs of
``make test`` without ``sweep_redirects``, the 148 that use the top-level
testbench failed (the program run included), and the 39 runs of the unit
testbenches passed.

Gate-level test
---------------

``make gate-test`` runs the netlist that ``make synth`` writes to
``build/synth/dif_ifu_top.v`` in the simulator, with the ASAP7 cell models
and the macro models of ``rtl/macros``. Timing is off and no random start
state is drawn, so every register and every macro word starts at X. The
target never synthesizes. It fails when the netlist is missing or older
than a source or file list of ``rtl/``, when a bench fails, and when a
bench does not finish within ``GATE_TIMEOUT`` (3,600 s). Logs go to
``build/gate``. Two benches run:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Bench
     - Checks
   * - X-start bench (``dv/gate/xstart_tb.sv``)
     - Holds ``rst_ni`` low for 10 cycles, as the top-level testbench
       does, and checks that every valid and ready output is low
       meanwhile. In each of the 6,000 cycles after the release
       (``GATE_CYCLES``), which include the 4,096-cycle sweep, it checks
       that ``uop_valid_o``, ``redirect_ready_o``, ``axi_ar_valid_o``,
       ``axi_r_ready_o``, ``tlb_req_valid_o``, every bit of ``events_o``
       and the valid and pulse bits of ``trace_o`` are 0 or 1, and it
       names the port, bit and cycle of any X or Z. A redirect to the
       reset vector is offered in the first cycle after the release and
       must be taken in that cycle. Memory answers each fill after 8
       cycles with a 64-byte loop at the reset vector that ends in a JAL to
       its start. Rename takes three cycles in four, and the back end
       checks the path and commits each block it receives. The run also
       fails if no micro-op, commit or fill is seen.
   * - Top-level testbench
     - ``ftq_flush_storm`` seed 1 (``GATE_TEST``, ``GATE_SEED``), with
       every check at the ports: the back-end model, the predictor model,
       the cost checker with its event check, the rule monitor and the AXI
       and TLB models.

The top-level testbench differs from ``make test`` in two ways. It is
compiled with the define ``DIF_NETLIST``, which drops the
``U_RESET_PERIOD`` override because the netlist has no parameter, so the
run and its models use the shipped period of 262,144. It is also built
from ``dv/tb_ports.f``, which leaves out the properties that ``dv/tb.f``
binds into the FTQ, the history manager, the return stack, the loop
predictor, the corrector and the L2 BTB, and the arbitration cover,
because the netlist has none of these modules. The netlist carries none of
the RTL's own assertions either.

.. list-table:: Results of ``make gate-test``
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - Netlist
     - 806,454 cells and 381 macros
   * - X-start bench
     - Passed. No control output was unknown in the 6,000 cycles, and the
       redirect was taken in the first cycle.
   * - ``ftq_flush_storm`` seed 1
     - Passed.

The default test runs in M mode, so the TLB port carries no request.

Equivalence of the layout
-------------------------

``make equiv`` proves that the routed netlist of every unit that
``make pnr`` lays out is equivalent to the unit's RTL. ``make pnr`` runs it
after the layouts, and you can run it alone on the netlists already in
``build/pnr`` with the same ``PNR_UNITS``. For each unit the reference is
read from the sources of ``rtl/ifu.f`` with the unit as its top, and every
RAM macro stays a black box, so the macros are compared at their pins and
their contents are not. The routed netlist holds every cell that synthesis
and layout placed, including the buffers, resized cells and hold buffers
that layout adds. Fill, decap and tap cells are not written to it, because
they carry no logic.

The proof is sequential and starts at power-up. Every power-up state of the
netlist must behave as some power-up state of the RTL at every output and
macro pin, and synthesis may merge, copy or move registers. The netlist must
agree whatever value an unknown in the RTL holds. The core clock is the only
clock. The stages that the unit synthesis writes guide the search, but
nothing in them is assumed.

A unit passes only when the proof completes. A difference, a run that gives
no answer within its budget of 3,600 s, a missing netlist and a refused input
each fail the unit, with the reason in the table that ``make equiv``
prints, and the target fails if any unit fails. The own logic of
``dif_predict``, ``dif_fetch``, ``dif_deliver`` and ``dif_ifu_top`` sits
in leaf units that are laid out and proved like the others, and
``dif_predict_trace`` contains wiring only. The layout itself is not
checked against its netlist, because no layout-versus-schematic check is
run.

.. list-table:: Results of ``make equiv`` on the routed netlists of ``make pnr``
   :header-rows: 1
   :widths: 28 16 14 26 16

   * - Unit
     - Cells
     - RAM macros
     - Result
     - Run time (s)
   * - ``dif_bimodal``
     - 434
     - 4
     - Equivalent
     - 1
   * - ``dif_bpu``
     - 27,952
     - 0
     - Equivalent
     - 26
   * - ``dif_bpu_train``
     - 11,556
     - 0
     - Equivalent
     - 4
   * - ``dif_btb_l1``
     - 14,377
     - 36
     - Equivalent
     - 4
   * - ``dif_btb_l2``
     - 21,785
     - 128
     - Equivalent
     - 6
   * - ``dif_ftq``
     - 177,694
     - 27
     - Equivalent
     - 224
   * - ``dif_hist``
     - 42,828
     - 0
     - Equivalent
     - 29
   * - ``dif_ittage``
     - 7,757
     - 34
     - Equivalent
     - 4
   * - ``dif_ittage_train``
     - 24,748
     - 0
     - Equivalent
     - 8
   * - ``dif_l0_btb``
     - 38,573
     - 0
     - Equivalent
     - 37
   * - ``dif_loop_pred``
     - 36,454
     - 0
     - Equivalent
     - 30
   * - ``dif_ras``
     - 13,791
     - 0
     - Equivalent
     - 7
   * - ``dif_sc``
     - 1,460
     - 8
     - Equivalent
     - 2
   * - ``dif_sc_train``
     - 4,333
     - 0
     - Equivalent
     - 5
   * - ``dif_tage``
     - 52,593
     - 72
     - Equivalent
     - 90
   * - ``dif_tage_train``
     - 10,814
     - 0
     - Equivalent
     - 3
   * - ``dif_fetch_control``
     - 16,475
     - 0
     - Equivalent
     - 3
   * - ``dif_icache``
     - 38,011
     - 32
     - Equivalent
     - 27
   * - ``dif_icache_fill``
     - 46,343
     - 0
     - Equivalent
     - 13
   * - ``dif_itlb``
     - 34,197
     - 0
     - Equivalent
     - 9
   * - ``dif_prefetch``
     - 1,207
     - 0
     - Equivalent
     - 3
   * - ``dif_uop_cache``
     - 160,870
     - 40
     - Equivalent
     - 25
   * - ``dif_aligner``
     - 18,436
     - 0
     - Equivalent
     - 12
   * - ``dif_decode``
     - 9,687
     - 0
     - Equivalent
     - 4
   * - ``dif_ibuf``
     - 39,303
     - 0
     - Equivalent
     - 33
   * - ``dif_predecode``
     - 46,761
     - 0
     - Equivalent
     - 14
   * - ``dif_uop_fill``
     - 39,008
     - 0
     - Equivalent
     - 13
   * - ``dif_uop_issue``
     - 61,736
     - 0
     - Equivalent
     - 26
   * - ``dif_uop_queue``
     - 183,092
     - 0
     - Equivalent
     - 99
   * - ``dif_ckpt_keep``
     - 4,164
     - 0
     - Equivalent
     - 4
   * - ``dif_sweep_limit``
     - 12
     - 0
     - Equivalent
     - 3
   * - ``dif_path_merge``
     - 1,752
     - 0
     - Equivalent
     - 1
   * - ``dif_side_join``
     - 109
     - 0
     - Equivalent
     - 1

All 33 units are equivalent. The 18 units whose RTL and types did not
change since their proof keep their earlier results, most of whose time
was spent on ``dif_ftq`` and ``dif_uop_queue`` then. The 15 units laid
out again on this design were proved on their new netlists against the
RTL as it stands, 765,012 cells in 518 s with 3 threads on a shared
8-core machine, ``dif_ftq`` taking 224 s of it. ``dif_uop_queue`` was
laid out and proved again alone after its change to 80 entries, on a
netlist of 183,092 cells in 99 s.

The check finds faults in a routed netlist. In copies of two routed
netlists of an earlier layout run, one hold buffer of ``dif_ras`` was turned into an inverter, and two
read address pins of one RAM macro of ``dif_bimodal`` were swapped. Each copy
was reported not equivalent, with the changed cell or the two macro pins
among the points that differ.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the FTQ, the history manager, the
return stack and the loop trackers in ``build/formal``. The harness
``dv/formal/ftq_formal.sv`` drives every input of ``dif_ftq`` freely and
keeps a shadow of the queue written from the Fetch target queue chapter:
one held bit per entry and the oldest entry, moved by allocations, commits
and winners as that chapter states. The properties are immediate
assertions, because Yosys reads no implications or sequences.
``dv/formal/ftq_props.sv`` holds the same shadow and the same properties as
concurrent SVA. It is bound into ``dif_ftq`` in the FTQ testbench and in
the top-level testbench, so every run of ``make test`` checks them in the
simulator and in Verilator and prints how many allocations, commits and
flushed entries they saw.

The quick tasks run at a reduced size, set by the ``DIF_FTQ_ENTRIES``
define that only the formal build gives. At 5 entries the ring wraps, the
indices 5 to 7 do not exist, and the spare entry is the fifth. A second
task proves the same properties at 4 entries, where the index wraps at a
power of two. The metadata RAM is read as written, with its macro models at
65 entries, but no property depends on its data, so it drops out of the
model.

.. list-table::
   :header-rows: 1
   :widths: 14 12 22 14 10 28

   * - Task
     - Entries
     - Engine
     - Depth
     - Result
     - Time
   * - ``prove``
     - 5
     - abc pdr
     - unbounded
     - pass
     - about 5 s
   * - ``induct``
     - 5
     - smtbmc with Yices, k-induction
     - 2
     - pass
     - about 4 s
   * - ``prove4``
     - 4
     - abc pdr
     - unbounded
     - pass
     - about 4 s
   * - ``cover``
     - 5
     - smtbmc with Yices
     - 16
     - all 8 reached
     - about 3 s
   * - ``full``
     - 65
     - smtbmc with Bitwuzla, k-induction
     - 2
     - pass
     - 210 s

The properties hold after reset in every cycle, as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``HeldMatches_A``, ``CountMatches_A``, ``HeadMatches_A``
     - ``held_o``, ``count_o`` and ``head_o`` equal the shadow, so a flush
       frees exactly the entries younger than the winner's block, and the
       block too for a cut before offset 0.
   * - ``Contiguous_A``, ``HeadInRange_A``
     - The held entries are the ``count_o`` entries that follow the head
       around the ring.
   * - ``AllocFree_A``, ``AllocAtTail_A``
     - An allocation takes the entry after the youngest, and that entry is
       free.
   * - ``AllocReady_A``, ``RedirectReady_A``
     - ``alloc_ready_o`` keeps the spare entry for a restart, and
       ``redirect_ready_o`` holds off a redirect at the youngest block of a
       full queue.
   * - ``CommitOldest_A``, ``CommitFire_A``, ``CommitProgress_A``
     - Every taken commit names the oldest held entry, and a commit of the
       oldest held entry is taken in its own cycle.
   * - ``CommitNotFlushed_A``, ``KeepMatches_A``, ``RetireOnce_A``
     - No entry is committed and flushed in one cycle, ``keep_o`` follows
       the rule for a winner that meets a commit, and each taken commit
       retires once in the next cycle.
   * - ``AtMostOnce_A``, ``HeldNotEnded_A``, ``FreedOnce_A``
     - Counted from its allocation, every entry is committed or flushed
       once before it is allocated again, and never while it is held.
   * - ``ReuseOnce_A``
     - An entry that a P2 override frees and the new block takes in the
       same cycle ends its old block once and starts the new one.

The inputs are constrained only by what the prediction side and the back
end must do. Each constraint is an ``assume``, which the simulator checks
as an assertion on the testbench.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Rule
   * - ``ResetFirst_M``
     - Reset is asserted in the first cycle. It may also come at any time
       later.
   * - ``KnownSource_M``
     - A winner comes from the back end, predecode, P2, P3, P4 or the
       reset.
   * - ``WinnerHeld_M``
     - A back-end or predecode winner names a held entry when the queue is
       not empty.
   * - ``KnownCause_M``
     - A back-end cut carries one of the six defined causes.
   * - ``OverrideYoungest_M``, ``Override3Young_M``, ``Override4Young_M``
     - A P2 override names one of the two youngest entries, a P3 override
       one of the three youngest and a P4 override one of the four
       youngest, and none meets an empty queue.
   * - ``OverrideDue_M``, ``OverrideDueIdx_M``, ``OverrideHeld_M``
     - ``override_due_i`` follows an override winner in every cycle that a
       back-end redirect does not win, names the winner's entry then, and
       always names a held entry.

Commits are not constrained. A commit that names any other entry, an
index past the last entry included, must be ignored, and the proof covers
that. The back end is also free to redirect when ``redirect_ready_o`` is
low, because the ordering holds either way.

``make formal`` runs the first four FTQ tasks, about 15 s in all, and the
two history tasks below, about 3 minutes in all.
The ``full`` task proves the same properties at the shipped size of 65
entries and is left out of the default run and of CI because of its time.
You can run it with ``make formal FORMAL_TASKS=full``. At 65 entries abc pdr
did not finish in 15 minutes. The last such run, after the FTQ's
allocation began to follow the due override, proved the 65-entry task in
210 s, and the history, return stack and loop tracker tasks that the same
command runs passed in 493 s more.

The folded histories are proved on ``dif_hist`` at a reduced size, set by
the ``DIF_HIST_FORMAL`` define: a 32-bit buffer and three lengths (6, 9
and 13) with narrow folds. The harness ``dv/formal/hist_formal.sv`` keeps
its own shift register of the true history and two checkpoints that
``dif_hist`` itself produced, and repairs only from a stored checkpoint,
with any corrected update of up to two bits, while the bits added since
that checkpoint fit in the buffer's spare length. It asserts that every
fold equals the fold of the true history. The same property, with the
leaving bits and the repair checkpoint checked against the buffer, is
bound into ``dif_hist`` at full size in every top-level test
(``dv/formal/hist_props.sv``), which prints the cycles, repairs and bits
that it checked.

.. list-table::
   :header-rows: 1
   :widths: 14 22 30 14 10 10

   * - Task
     - Size
     - Engine
     - Depth
     - Result
     - Time
   * - ``induct``
     - 32-bit buffer
     - smtbmc with Bitwuzla, k-induction
     - 1
     - pass
     - about 12 s
   * - ``cover``
     - 32-bit buffer
     - smtbmc with Bitwuzla
     - 24
     - all 5 reached
     - about 160 s

The induction is unbounded. abc pdr did not finish in 5 minutes on this
harness, and induction with Yices did not finish in 10 minutes.

The return stack repair is proved on ``dif_ras`` at a reduced size, set by
the ``DIF_RAS_FORMAL`` define: a stack of 4 entries, 4 in-flight buffer
entries, 8 committed slots and 4-bit sequence numbers. Return addresses
keep their full 47 bits. The stack of a state is the list of addresses
that ``d`` successive pops return. It is read by following the top
reference through the buffer links while the reference is in flight, and
then the committed slots downward from the state's position.

The harness ``dv/formal/ras_formal.sv`` drives the unit as the prediction
side and the commit path do. It keeps the live blocks in order, each with
the checkpoint that ``ckpt_o`` gave it and the operation that it applied
last. A free input picks a block as its checkpoint is taken, so the proof
covers every block. The harness records the stack of that checkpoint and
asserts that a repair naming the block, at any later time in its life,
rebuilds the recorded stack with the corrected operation applied. Pushes
are written at the end of their cycle, so both stacks are read in the cycle
after their state is formed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``RepairedStack_A``, ``RepairedStackOp_A``
     - A repair of the tracked block without an operation gives the
       recorded stack. With a push or a pop, it gives the recorded stack
       after that operation.
   * - ``TrackedStackKept_A``
     - The stack of the tracked checkpoint stays as recorded while the
       block is live.
   * - ``TopValid_A``, ``TopAddr_A``, ``CkptDepth_A``, ``Full_A``
     - ``top_valid_o``, ``top_addr_o`` and the depth of ``ckpt_o`` are
       those of the current stack, after any repair of the same cycle.
       ``full_o`` is set when the state of ``ckpt_o`` has 4 pushes in
       flight.
   * - ``ChainFollows_A``, ``StateFollows_A``, ``CheckFollows_A``
     - Each live checkpoint is the one before it with that block's
       operation applied, in position, depth, ``nseq`` and top reference,
       and for a push in the buffer entry's address and link. The
       speculative state and the repaired state follow in the same way.
   * - ``CommittedOldest_A``, ``CommittedState_A``, ``YoungestNotFull_A``
     - ``cpos``, ``cd`` and ``cseq`` equal those of the oldest live
       checkpoint, or of the speculative state when no block is live, and
       every live checkpoint leaves a buffer entry free.
   * - ``OldestRecent_A``, ``LiveOp_A``, ``CommittedRange_A``
     - A valid reference is at most 4 pushes older than the state that
       holds it, and operations, depths and positions are in range.
   * - ``InflightBound_A`` to ``CommitPushInFlight_A``
     - The unit's own assertions and elaboration checks, restated as
       immediate assertions because Yosys reads no implication.
       ``PosRange_A`` has no unused position code at 8 slots. The X checks
       (``ControlKnown_A`` to ``TopKnown_A``) have no meaning in a
       two-valued proof and are left to simulation.

The inputs are constrained as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Rule
   * - ``ResetFirst_M``
     - Reset is asserted in the first cycle. It may also come at any time
       later.
   * - ``P1Op_M``, ``RepairOp_M``
     - Every operation is a push, a pop or none.
   * - ``RepairLive_M``
     - A repair names a live block and frees every younger one.
   * - ``RepairNotCommitted_M``
     - A repair does not name the block whose commit step falls in the
       same cycle. In the pipeline that step comes two cycles after the
       block leaves the FTQ, and a repair comes one cycle after a winner
       that names a block still held, so the two never meet.
   * - ``CommitLive_M``
     - A commit step retires the oldest live block with the operation
       that the block applied last.
   * - ``P1NotFull_M``, ``P1Room_M``
     - P1 does not fire while ``full_o`` is set, or when the harness
       already holds its limit of live blocks (6, or 12 in ``induct12``).

The harness leaves out the two cycles between a block's FTQ commit and its
commit step. A commit step may come in any cycle, which includes every
timing that the pipeline can produce.

.. list-table::
   :header-rows: 1
   :widths: 14 16 30 12 12 16

   * - Task
     - Live blocks
     - Engine
     - Depth
     - Result
     - Time
   * - ``induct``
     - 6
     - smtbmc with Bitwuzla, k-induction
     - 1
     - pass
     - about 80 s
   * - ``cover``
     - 6
     - smtbmc with Bitwuzla
     - 12
     - all 7 reached by step 9
     - about 10 s
   * - ``induct12``
     - 12
     - smtbmc with Bitwuzla, k-induction
     - 1
     - pass
     - about 10 min
   * - ``bmc``
     - 6
     - smtbmc with Bitwuzla
     - 8
     - pass
     - about 85 s

The induction is unbounded. ``make formal`` runs ``induct`` and ``cover``,
about 90 s in all. A copy of ``dif_ras`` that writes a committed
push one slot low fails ``TrackedStackKept_A`` at step 4 of ``bmc``.
You can run the others with ``make formal RAS_FORMAL_TASKS=induct12``, and
``bmc`` gives a trace that starts from reset when an induction fails.
At the shipped size, with 20 live blocks, the same induction did not
finish in 50 minutes, so no task is given for it.

``dv/formal/ras_props.sv`` holds the same property as concurrent SVA at
full size. It is bound into ``dif_ras`` in the return stack testbench and
in the top-level testbench. The unit does not see which block a repair
names, so the properties record the stack of every checkpoint by its value,
with the sequence number of an invalid top ignored. At every repair they
assert that the next cycle's stack of the repaired state equals the
recorded stack with the corrected operation applied, and that
``top_valid_o`` and ``top_addr_o`` in the repair cycle give its top. Live
blocks with equal checkpoints have equal stacks, so the newest record of a
value serves them all. Each run prints the cycles, checkpoints and repairs
that were checked. The same faulty copy fails ``RepairedStack_A`` in
``ras_unit`` seed 1, where the unit's own assertions stay silent.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Run
     - Simulator
     - Result
     - Repairs checked
   * - ``ras_unit`` seed 1
     - simulator and Verilator
     - pass
     - 18,807 (4,637 none, 7,442 push, 6,728 pop)
   * - ``ras_unit`` seed 2
     - simulator and Verilator
     - pass
     - 19,565 (4,893 none, 7,759 push, 6,913 pop)

The loop trackers are proved on ``dif_loop_pred`` at the shipped size, 64
entries and four trackers, so the proof needs no define. The harness
``dv/formal/loop_formal.sv`` drives P2 lookups, P3 decisions and updates,
repairs and training freely. It keeps two recorded checkpoints. A free
input picks the P3 fires whose ``ckpt_o`` is recorded into them, and a
repair always restores one of them, as the FTQ does. A shadow of the trackers is moved
by the rules of the Trackers section alone. Those rules are written once,
in ``dv/formal/loop_trackers.svh``, which the simulation check includes
too. The harness reads the unit's ``trackers_q``, and the fields of an
invalid tracker are never compared.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``TrackersMatch_A``, ``CkptMatches_A``
     - ``trackers_q`` equals the shadow after every P3 update and repair,
       and ``ckpt_o`` equals ``trackers_q``.
   * - ``RepairedTrackers_A``
     - In the cycle after a repair, the trackers are the recorded
       checkpoint with each valid corrected outcome applied, slot 0 first,
       to the valid tracker with the same key, by that tracker's own
       ``dir``. No tracker is allocated, and the pointer is the
       checkpoint's.
   * - ``P3Valid_A``, ``P3Dir_A``
     - ``p3_valid_o``, and ``p3_dir_o`` where it is valid, are the
       function of ``trackers_q``, ``p3_key_i`` and ``p3_hit_i`` that the
       Trackers section gives, so no other input or state reaches them.
       The direction at the end of a run is the opposite of the entry's
       ``dir`` from ``p3_hit_i``.
   * - ``KeysDistinct_A``, ``RecordDistinct_A``
     - No key is held by two valid trackers, in the unit or in a recorded
       checkpoint.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Rule
   * - ``ResetFirst_M``
     - Reset is asserted in the first cycle. It may also come at any time
       later.
   * - ``RepairNotP3_M``
     - A repair and a P3 update never fall in one cycle.
   * - ``RepairRecorded_M``
     - A repair restores a recorded checkpoint.
   * - ``OutcomeHit_M``
     - A P3 outcome is given only for a slot whose entry hit, with that
       slot's key.
   * - ``OutcomeKeys_M``, ``RepairKeys_M``
     - The two outcomes of one block have different keys, because their
       last parcels lie less than 32 bytes apart.

Training and the P2 lookups are left free. No tracker rule reads the
entries, so they are not constrained.

.. list-table::
   :header-rows: 1
   :widths: 14 30 12 16 28

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``induct``
     - smtbmc with Bitwuzla, k-induction
     - 1
     - pass
     - about 10 s
   * - ``cover``
     - smtbmc with Bitwuzla
     - 12
     - all 8 reached by step 5
     - about 10 s
   * - ``bmc``
     - smtbmc with Bitwuzla
     - 12
     - pass
     - 132 s alone, 411 s beside a test list

The induction is unbounded. ``make formal`` runs ``induct`` and
``cover``. On a machine shared with a test list, the default ``make
formal`` took 512 s in all, 20 s of them for the loop tasks. You can run
the bounded task, which gives a trace from reset when the induction
fails, with ``make formal LOOP_FORMAL_TASKS=bmc``.
The proof was also run on three faulty copies of the unit, each changed in
one line. A repair that allocates and a repair that keeps the trackers
fail ``RepairedTrackers_A``, and a run end whose direction is not flipped
fails ``P3Dir_A``, each within 6 steps of a bounded run. An earlier
version of the unit, which allocated a tracker for an entry that was not
confident and never wrote the tracker's ``dir``, failed
``TrackersMatch_A`` at step 2.

``dv/formal/loop_props.sv`` holds the same rules as concurrent SVA at full
size and is bound into ``dif_loop_pred`` in the top-level testbench. It
records the checkpoint of every P3 fire by its value, with the fields of
invalid trackers cleared, and asserts that every repair restores a
recorded checkpoint (``RepairCkptRecorded_A``) and gives it with the
corrected outcomes applied (``RepairedTrackers_A``). It also checks every
cycle's update against the rules, starting from the unit's own trackers
(``TrackersFollow_A``), so that one fault is reported once and not in
every later cycle, and it checks ``CkptMatches_A``, ``KeysDistinct_A``,
``P3Valid_A``, ``P3Dir_A`` and that no repair meets a P3 update. Each run
prints the cycles, checkpoints, loop decisions and repairs that it
checked. Records older than 65,536 P3 fires are dropped. Commits are in
order, so a block that old would have held up commits for far longer than
the watchdog's 8,000 cycles without progress.

Three more modules are bound in every top-level run. The first two hold
invariants that no proof covers, and the third counts a cover point.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - File
     - Bound into
     - Properties
   * - ``dv/formal/sc_props.sv``
     - ``dif_sc_train``
     - ``theta`` (``adapt_q.theta``), ``theta_now_o`` and ``theta_o`` stay
       at 8 or above, and 255 is the top of their width. ``TC``
       (``adapt_q.tc``) stays between -31 and 30, because it is cleared
       when it reaches 31 or -32. ``theta`` moves by one at most per
       cycle, and only with ``TC`` left between -1 and 1. Each run prints
       how often ``theta`` rose and fell and its range.
   * - ``dv/formal/l2_props.sv``
     - ``dif_btb_l2``
     - The single port never takes a P1 read together with an update's
       read or write or a sweep write, and ``rd_lost_o`` is set in every
       write cycle. An update's read cycle is followed by a free compare
       cycle, and a write comes two cycles after that read. An enabled
       lookup outside the held cycles and the sweep is read, and a lost or
       swept read gives no P2 hit. Each run prints the lookups, how many
       were lost, the held cycles and the writes.
   * - ``dv/formal/arb_cover.sv``
     - ``dif_bpu``
     - Counts the cycles in which three or more sources request at once:
       an accepted back-end redirect, a predecode redirect of a held block
       and the registered P2, P3 and P4 overrides. Each run prints the
       cycles by number of requesting sources and the cover point
       ``cover: arb_three_sources <count>``.

The checks were run as follows. The top-level runs used the pipeline with
the corrector, the loop predictor and the L2 BTB wired in, and none of the
four bound modules raised an assertion in any of them. The two runs of the
list that failed there, ``loop_repair`` seed 17 and ``corrector`` seed 1,
failed on their own count of loop exits and corrector decisions.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Runs
     - Simulator
     - Checked
   * - 66 top-level runs of the test list
     - simulator
     - 230,509 tracker repairs (7,131 with an outcome applied), 189,647
       loop decisions, 2,191,237 L2 lookups (71,858 lost to a training
       write), ``theta`` between 15 and 41. ``arb_three_sources`` was
       reached in 22 runs, 469 cycles in all, among them every seed of
       ``ftq_flush_storm`` (4 to 15 cycles).
   * - ``ftq_flush_storm`` seed 1
     - Verilator
     - 2,415 tracker repairs, 20,277 L2 lookups, ``arb_three_sources`` 6
   * - ``loop_unit`` seeds 1 and 17, with ``loop_props`` added
     - simulator and Verilator
     - 4,675 and 6,364 tracker repairs
   * - ``sc_unit`` seed 1, with ``sc_props`` added
     - simulator
     - ``theta`` between 8 and 255, raised 293 and lowered 266 times
   * - ``l2btb_unit`` seed 1, with ``l2_props`` added
     - simulator
     - 53,419 lookups, 19,590 of them lost

Coverage
--------

Line and branch coverage is measured in Verilator, because the simulator
counts neither. ``make coverage`` builds the testbenches with line and
user coverage in ``build/coverage``, runs every test of ``make test`` on
them and merges the runs that pass. It prints the lines and branches of each
RTL file and in total, checks the cover points and writes annotated sources
to ``build/coverage/annotated``, where a line marked ``%000000`` never ran.
``build/coverage/report.txt`` also lists every line and branch arm that was
never reached. The target fails when a test fails, when the lines or the
branches of the RTL stay below 90%, or when a cover point is not reached.

A line counts as run when a point that spans it was hit, and a branch is
one arm of an ``if``, ``else``, ``case`` item or ``?:``. An arm counts when
any instance of its module takes it. Verilator places points in procedural
code and on ``?:`` only, so continuous assignments without ``?:`` and the
functions in ``dif_pkg.sv`` are not measured, and ``dif_ifu_top.sv`` carries
no point. A failing run writes no coverage data.

Each exclusion is a line of ``lint/coverage_exclusions.txt`` that names the
file, the first and last source line by pattern, and the reason. Only code
that cannot run in simulation, or that Verilator cannot count, is excluded.
A pattern that no longer matches fails the run, so you must update the
entry when you edit the code that it names.

In the CI run of this design ``make coverage`` passed all 189 runs of the
test list under Verilator, the program run included, with the exclusions
of ``lint/coverage_exclusions.txt``, and merged all 189. The four listed
known failures were run and reported apart, and their data was not
merged. It took 510 s with eight jobs on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Target
     - Measured
   * - Lines of the RTL
     - 90%
     - 99.5% (4,780 of 4,802)
   * - Branches of the RTL
     - 90%
     - 99.0% (1,925 of 1,945)
   * - Cover points reached
     - 183
     - 183

The lines left are FTQ pointer corrections for a commit that meets a
winner or a quiet cycle with no block sent, and the FTQ's index sum when
it passes twice the ring, counter saturation in TAGE training, the ITLB's
round-robin replacement once all 48 entries are full, guard arms of the
decode and micro-op queue reads that no index reaches, the carry and
borrow into bits 63 to 48 of the P1 start in ``dif_fag`` for a start
across bit 47 from the block before it, the arm of the instruction
cache's probe read that a FENCE.I clears, and one arm of the counter step
in the corrector's training (``dif_sc_train``, line 44), which is not yet
traced.
Every line and branch of the return stack, ITTAGE, loop predictor and L2
BTB units is reached.

``redirect_cause_offset`` needs every cause at offset 0, a middle offset
and offset 15 in one run. With the history and TAGE build, seeds 1, 17
and 29 of ``ftq_flush_storm`` each miss SFENCE.VMA at offset 15 under
Verilator, while seeds 1 and 17 reach it under the simulator, so seed 2,
which reaches it in both, was added to the test list.

Mutants
-------

Mutation testing applies one-line faults to copies of the RTL and runs
each against the test that the table names. The table
(``dv/mutants.tsv``) holds one row per fault with its unit, file, line,
class, operator, test, seed, waiver and the old and new text of the line.
It is committed before any run, and a row leaves it only if its mutant
does not build or its line is gone. Later draws only add rows.

``make mutants MUTANT_JOBS=3`` runs every test of the table on the
unchanged design first and stops if one fails, because no row can be
judged against a broken baseline. It then copies ``rtl/`` for each row
into ``build/mutants/<row>``, applies the row and runs its test there. A
row is killed when a check, an assertion or the testbench watchdog fails
the test. A build error is reported as ``not built`` and a wall-clock
time-out as ``timed out``, and neither counts as a kill. A surviving row
must get a new test or a proof of equivalence, and at most two rows may be
waived, each with a reason. You should read the log of every kill in
``build/mutants/<row>/build/test`` to confirm that the first error comes
from the fault.

The waiver column holds one of three forms:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Waiver column
     - Meaning
   * - ``-``
     - The test must kill the row.
   * - ``equivalent: REASON``
     - The row is proved equivalent if its test does not kill it.
   * - any other text
     - The row is waived, with the text as its reason.

A row marked ``equivalent:`` is applied and run against its test like any
other, and a kill still counts as a kill. If the test passes, the runner
calls ``make mutant-equiv`` in the row's copy. It synthesizes the unit of
the row from the copy with the unit synthesis of ``make pnr``, reads the
reference of the unchanged RTL from ``build/mutants/baseline`` and proves
the two equivalent with the settings of ``make equiv`` (see Equivalence of
the layout), within a budget of 600 s (``MUTANT_BUDGET``). The row is
reported as ``equivalent`` only when the proof completes with that
verdict. A difference, a proof without an answer, a synthesis error, a
missing file or a call that runs past 1,800 s is reported as ``not
proved`` and fails the target. Proved rows do not count against the two
waivers. The log of the proof is ``build/mutants/<row>/equiv.log``.

The runner copies ``rtl/`` from the working tree, so you must run it on a
clean checkout. An RTL edit made while it runs ends up in some rows and
not in the baseline. The rest of the tree is linked, so a testbench edit
reaches every row.

Drawing rows
~~~~~~~~~~~~

``scripts/mutants_draw.py`` reads the RTL files that it is given, skips
declarations, assertions and reset branches, and sorts the remaining lines
into control and data lines. It draws with ``shuf``, fed from a seeded
generator so that a draw can be repeated, and picks the fault of each line
from a fixed list of operators (swapped equality, swapped logic, inverted
condition, off by one, swapped add, dropped term, stuck at zero). Lines
already in the table are not drawn again.

The first 13 rows (m001 to m013) were drawn by a one-off wrapper over the
same filter, operators and ``shuf``, one line per unit, seven in control
logic and six in data paths. The next 9 rows (m014 to m022) cover the units
that were still changing at that time. They were drawn by the script's
``--per-unit`` mode, which takes one line from each file and lets ``shuf``
choose which files give a control line, so that five are control and four
are data lines.

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit --count 9 \
     --draw-seed 2 --test smoke --seed 1 rtl/dif_bpu.sv rtl/dif_ibuf.sv \
     rtl/dif_decode.sv rtl/dif_ftq.sv rtl/dif_predict.sv rtl/dif_aligner.sv \
     rtl/dif_predecode.sv rtl/dif_uop_queue.sv rtl/dif_deliver.sv

In the ``--per-unit`` mode the number of rows is the number of files, and
``--count`` is not needed. Before the table was committed, the test and
seed of each new row were set to the test most likely to reach the faulty
line.

The L2 BTB's update pipeline and window marks, loop training, ITTAGE
training by full address, the ITTAGE tag hash, the micro-op queue's reset
gate and index view, and the micro-op cache's lookup by tag alone were
reworked after their rows had been drawn. Their rows stayed on their
statements, and the six files got one new row each (m048 to m053) from a
further draw with the next unused draw seed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit \
     --draw-seed 42 --test smoke --seed 1 rtl/dif_btb_l2.sv \
     rtl/dif_loop_pred.sv rtl/dif_ittage_train.sv rtl/dif_ittage.sv \
     rtl/dif_uop_queue.sv rtl/dif_uop_cache.sv

The script draws from the whole file and cannot be limited to the lines
that a rework changed. Only m049 fell on a changed line, and m048, m050
and m053 fell a few lines from one. Three are control and three are data
lines. Each row was given its unit's own bench before the table was
committed.

The upper address bits, the deeper micro-op queue and the cold-fetch rules
reworked eight files after their rows had been drawn. The compare line of
m007 in ``dif_icache`` was rewritten, so its row left the table. The rows
whose statements moved (m001, m009, m014, m021, m041, m046 and m052)
follow them to their new line numbers. The eight files got one new row
each (m054 to m061) from a draw with the next unused draw seed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit \
     --draw-seed 43 --test smoke --seed 1 rtl/dif_fag.sv rtl/dif_bpu.sv \
     rtl/dif_ckpt_keep.sv rtl/dif_uop_queue.sv rtl/dif_icache.sv \
     rtl/dif_icache_fill.sv rtl/dif_prefetch.sv rtl/dif_fetch_control.sv

Four are control and four are data lines. Each row was given the test most
likely to reach it, and the eight rows were run once before the table was
committed. m061, which forces the page-cross bit of the fetch response to
zero, survived ``uop_cache_pages`` seed 1 there, because no unit after
fetch reads that bit, and was given the fetch-side bench ``ucache_fetch``,
which checks it.

Taking the redirect port off the prefetch queue and the array grants,
registering the micro-op queue's write and selecting the FTQ's pointers by
the fetch ready last reworked five files after their rows had been drawn.
The statement of m060 in ``dif_prefetch`` gave way to the parallel
placement of the lanes, so its row left the table. The rows whose
statements moved (m009, m010, m017, m021, m037 to m039, m052, m057, m058
and m061) follow them to their new line numbers, and the old text of m017
takes the deeper indent of its statement inside the two copies of the
pointer logic. The five files got one new row each (m062 to m066) from a
draw with the next unused draw seed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit \
     --draw-seed 44 --test smoke --seed 1 rtl/dif_uop_queue.sv \
     rtl/dif_prefetch.sv rtl/dif_fetch_control.sv rtl/dif_icache.sv \
     rtl/dif_ftq.sv

Three are control and two are data lines. Each row was given the test most
likely to reach it, and the five rows were run once before the table was
committed. m063 falls in the plain form of the prefetch lanes that
``LanesKeptAsPlain_A`` compares with, which the script does not tell from
the design, so its kill shows only that the assertion fires. m064 drops the
forced install from the early forced probe, which reaches nothing but the
early block, where the forced install stands beside it anyway. It changes
no output, survived ``ftq_flush_storm`` seed 1 and is proved equivalent at
the ports of ``dif_fetch_control``.

Results
~~~~~~~

The first 30 rows hold 17 control and 13 data lines. The micro-op cache
and the units that it brought got five more rows from a later draw, the
fetch control three, and the leaf units that took the own logic of the
prediction side, the delivery side and the top eight, all described
below, so the table had 46 rows. The six reworked units described under
Drawing rows added m048 to m053, which made 52 rows. m007 and m060 have
since left the table and m054 to m066 without m060 joined it, so it now
has 63 rows.

.. list-table::
   :header-rows: 1
   :widths: 8 18 18 22 34

   * - Row
     - Unit
     - Operator
     - Test and seed
     - Result
   * - m001
     - ``dif_fag``
     - stuck at zero
     - ``smoke`` 1
     - Waived. The reset value of ``restart_q`` is never observed.
   * - m002
     - ``dif_l0_btb``
     - inverted condition
     - ``loops`` 1
     - Killed by the predictor model
   * - m003
     - ``dif_btb_l1``
     - off by one
     - ``late_predictors`` 1
     - Killed by the predictor model
   * - m004
     - ``dif_bimodal``
     - stuck at zero
     - ``loops`` 1
     - Killed by the predictor model
   * - m005
     - ``dif_bpu_train``
     - off by one
     - ``smoke`` 1
     - Killed by assertions
   * - m006
     - ``dif_itlb``
     - stuck at zero
     - ``faults`` 1
     - Killed by the back-end model
   * - m008
     - ``dif_icache_fill``
     - stuck at zero
     - ``fence_i`` 1
     - Killed by the back-end model
   * - m009
     - ``dif_prefetch``
     - stuck at zero
     - ``prefetch_ahead`` 1
     - Killed by the prefetch check
   * - m010
     - ``dif_fetch_control``
     - off by one
     - ``reset_mid_traffic`` 1
     - Waived. The reset value of ``f2_fresh_q`` is never observed.
   * - m011
     - ``dif_rvc_expand``
     - inverted condition
     - ``decode_unit`` 1
     - Killed by the decode model
   * - m012
     - ``dif_decoder``
     - off by one
     - ``decode_unit`` 1
     - Killed by the decode model
   * - m013
     - ``dif_side_join``
     - stuck at zero
     - ``fence_i`` 1
     - Killed by the back-end model
   * - m014
     - ``dif_bpu``
     - stuck at zero
     - ``calls_returns`` 1
     - Killed by the event check of the cost checker
       (``redirect_predecode``)
   * - m015
     - ``dif_ibuf``
     - swapped add
     - ``straight_line_rate`` 1
     - Killed by the back-end model
   * - m016
     - ``dif_decode``
     - swapped add
     - ``smoke`` 1
     - Killed by the back-end model (``pred_target`` of a not-taken
       micro-op)
   * - m017
     - ``dif_ftq``
     - stuck at zero
     - ``ftq_unit`` 1
     - Killed by the FTQ assertion ``PrefetchPtrMatches_A``
   * - m018
     - ``dif_predict_trace``
     - stuck at zero
     - ``reset_mid_traffic`` 1
     - Killed by the cost checker
   * - m019
     - ``dif_aligner``
     - stuck at zero
     - ``smoke`` 1
     - Killed by the back-end model
   * - m020
     - ``dif_predecode``
     - swapped logic
     - ``rvc_split`` 1
     - Killed by the back-end model
   * - m021
     - ``dif_uop_queue``
     - stuck at zero
     - ``backpressure`` 1
     - Killed by the back-end model and ``BusHeld_A``
   * - m022
     - ``dif_path_merge``
     - dropped term
     - ``backpressure`` 1
     - Killed by the event check of the cost checker (``bus_stall``)
   * - m023
     - ``dif_hist``
     - stuck at zero
     - ``history_repair`` 1
     - Killed by the predictor model's checkpoint check
   * - m024
     - ``dif_tage``
     - stuck at zero
     - ``tage_alloc`` 1
     - Killed by the predictor model
   * - m025
     - ``dif_tage_train``
     - inverted condition
     - ``tage_useful_reset`` 1
     - Killed by the testbench's check of the useful-reset period
   * - m026
     - ``dif_ras``
     - swapped equality
     - ``ras_repair`` 1
     - Killed by the predictor model (``alloc_ras``)
   * - m027
     - ``dif_ittage``
     - stuck at zero
     - ``ittage_alloc`` 1
     - Killed by the predictor model (``tgt_src`` and provider)
   * - m028
     - ``dif_ittage_train``
     - off by one
     - ``ittage_alloc`` 1
     - Killed by ``RegionsFollowTraining_A`` in the unit, and by the
       predictor model's check of ITTAGE allocation
   * - m029
     - ``dif_sc_train``
     - swapped equality
     - ``sc_unit`` 1
     - Killed by the bench's reference of ``theta``
   * - m030
     - ``dif_sc``
     - stuck at zero
     - ``sc_unit`` 1
     - Killed by the bench's reference of the counters
   * - m031
     - ``dif_uop_cache``
     - inverted condition
     - ``uop_cache_random`` 1
     - Killed
   * - m032
     - ``dif_uop_cache_fill``
     - stuck at zero
     - ``ucache_unit`` 1
     - Killed
   * - m033
     - ``dif_uop_issue``
     - stuck at zero
     - ``uop_cache_random`` 1
     - Killed
   * - m034
     - ``dif_uop_fill``
     - swapped equality
     - ``uop_cache_random`` 1
     - Killed by the micro-op cache monitor's floor of carry-in hits
   * - m036
     - ``dif_pd_correct``
     - stuck at zero
     - ``pdcorrect_unit`` 1
     - Killed by the bench's statement of the correction rule
   * - m037
     - ``dif_fetch_control``
     - stuck at zero
     - ``ftq_flush_storm`` 1
     - Killed by the cost checker
   * - m038
     - ``dif_fetch_control``
     - stuck at zero
     - ``ftq_flush_storm`` 1
     - Killed by the back-end model's progress check
   * - m039
     - ``dif_fetch_control``
     - stuck at zero
     - ``uop_cache_random`` 1
     - Killed by ``UcFillAfterFlush_A`` and ``UcFirstReadLooks_A`` in the
       unit
   * - m040
     - ``dif_path_merge``
     - off by one
     - ``uop_cache_random`` 1
     - Killed by the back-end model's progress check, because decode takes
       nothing while a cached block waits
   * - m041
     - ``dif_ckpt_keep``
     - stuck at zero
     - ``history_repair`` 1
     - Killed by the predictor model and ``RepairCkptLive_A`` of ``dif_ras``
   * - m042
     - ``dif_sweep_limit``
     - stuck at zero
     - ``reset_mid_traffic`` 1
     - Killed by the predictor model (a stale L2 BTB entry after the reset)
   * - m043
     - ``dif_side_join``
     - stuck at zero
     - ``smoke`` 1
     - Killed by the event check of the cost checker
   * - m044
     - ``dif_predict_trace``
     - stuck at zero
     - ``ittage_training`` 1
     - Killed by the predictor model
   * - m045
     - ``dif_path_merge``
     - stuck at zero
     - ``smoke`` 1
     - Killed by the event check of the cost checker (``bus_empty``)
   * - m046
     - ``dif_ckpt_keep``
     - stuck at zero
     - ``history_repair`` 1
     - Killed by the predictor model's checkpoint check
   * - m047
     - ``dif_sweep_limit``
     - swapped logic
     - ``corrector`` 1
     - Killed by ``SweepAndWrite_A`` of ``dif_sc``
   * - m048
     - ``dif_btb_l2``
     - off by one
     - ``l2btb_unit`` 1
     - Killed by the bench's check of every RAM write (the valid bit)
   * - m049
     - ``dif_loop_pred``
     - off by one
     - ``loop_unit`` 1
     - Killed by the bench's reference (a missed hit in P2)
   * - m050
     - ``dif_ittage_train``
     - stuck at zero
     - ``itttrain_unit`` 1
     - Killed by the bench's reference of the table writes (a forwarded
       counter)
   * - m051
     - ``dif_ittage``
     - stuck at zero
     - ``ittage_unit`` 1
     - Proved equivalent at the ports of ``dif_ittage`` in every run
   * - m052
     - ``dif_uop_queue``
     - swapped logic
     - ``uopq_unit`` 1
     - Killed by ``BusInOrder_A``, whose own input it changes
   * - m053
     - ``dif_uop_cache``
     - stuck at zero
     - ``ucache_unit`` 1
     - Killed by the bench's check of the hit record
   * - m054
     - ``dif_fag``
     - swapped equality
     - ``smoke`` 1
     - Killed by the predictor model (the first block after a restart)
   * - m055
     - ``dif_bpu``
     - stuck at zero
     - ``calls_returns`` 1
     - Killed by the predictor model (a return's target source)
   * - m056
     - ``dif_ckpt_keep``
     - stuck at zero
     - ``hibits_sv48`` 1
     - Killed by the back-end model (a predecode redirect fetched with wrong upper bits)
   * - m057
     - ``dif_uop_queue``
     - off by one
     - ``uopq_unit`` 1
     - Killed by the bench's check of the cached ready
   * - m058
     - ``dif_icache``
     - off by one
     - ``decode_rate`` 1
     - Killed by the back-end model (a line read before its second half was written)
   * - m059
     - ``dif_icache_fill``
     - swapped logic
     - ``smoke`` 1
     - Killed by ``ROutstanding_A``
   * - m061
     - ``dif_fetch_control``
     - stuck at zero
     - ``ucache_fetch`` 1
     - Killed by the bench's check of a page-crossing block
   * - m062
     - ``dif_uop_queue``
     - stuck at zero
     - ``uopq_unit`` 1
     - Killed by the bench's check of the bus contents
   * - m063
     - ``dif_prefetch``
     - inverted condition
     - ``prefetch_spec`` 1
     - Killed by ``LanesKeptAsPlain_A``, whose own reference it changes
   * - m064
     - ``dif_fetch_control``
     - dropped term
     - ``ftq_flush_storm`` 1
     - Proved equivalent at the ports of ``dif_fetch_control`` in every run
   * - m065
     - ``dif_icache``
     - stuck at zero
     - ``ucache_fetch`` 1
     - Killed by the bench's check of the parcels of a block
   * - m066
     - ``dif_ftq``
     - stuck at zero
     - ``ftq_unit`` 1
     - Killed by the bench's check of the prefetch channel

In all, 59 rows are killed, 2 are waived and 2 (m051 and m064) are proved
equivalent. No row timed out or failed to build.

The history manager and the two TAGE units got their rows (m023 to m025)
from a third draw in the landing where their tests first passed, one
control or data line per unit, with the test of each set before the table
was committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit \
     --draw-seed 10 --test history_repair --seed 1 rtl/dif_hist.sv \
     rtl/dif_tage.sv rtl/dif_tage_train.sv

The same landing rewrote parts of ``dif_fag``, ``dif_bpu``,
``dif_bpu_train``, ``dif_ftq``, ``dif_predict``, ``dif_fetch`` and
``dif_ifu_top``. The rows of those files (m001, m005, m010, m013, m014,
m017 and m018) follow their statements to the new line numbers. Rows m017 and m018 keep their
statement and fault, and their old text takes the statement's new
spelling (m017's ``ftq_next(win_next)`` is now a named signal, m018 was
realigned). With history and TAGE in place, seed 17 of ``rvc_split`` no
longer fills an L1 set for m003, which survived it, and seed 1 of the same
test kills it again.

Four rows of the first draw survived the tests first named for them and
were given other tests after the first run: m003 (was ``ftq_flush_storm``),
m007 (was ``loops``), m009 (was ``loops``, now the new ``prefetch_ahead``)
and m013 (was ``ftq_flush_storm``). When the ``rvc_split`` stimulus was
changed to carry every split instruction, seed 1 no longer reached m003's
fault, which needs a full L1 set, so m003 moved to seed 17 of the same
test. The rows of the second draw kept the tests set before their commit.

Rows m001 and m010 only change the reset value of a register. In the
assembled block that value is never read, because the prediction side
offers no block until its sweep has ended, and the redirect that ends the
sweep sets ``restart_q`` again. Row m001 is not equivalent at the ports of
``dif_fag`` alone. For m010 the equivalence run on ``dif_fetch`` did not
finish, and a bounded miter of two copies of ``dif_fetch`` fails even
without the mutant, because their unreset arrays start from different
values. Both rows are therefore waived, and they use up the table's two
waivers.

Rows m014 and m022 survived their first run, because no check read the
performance events. Neither is equivalent, because each changes a bit of
``events_o`` in cycles that the tests reach. The cost checker now checks
the performance events against the trace in every cycle, as described
under Testbench, and no run of the test list fails on that check. It kills
both rows with their original tests.

Row m017 is killed only by the FTQ's own invariant that the prefetch
pointer equals the head plus ``ahead_q``. The FTQ testbench's check of
``prefetch_req_o`` passes on this mutant, so the wrong pointer has not
been shown at the ports.

The return stack, ITTAGE and ITTAGE training units got their rows (m026
to m028) from a fourth draw in the landing where their tests first
passed, one line per unit. The draw gave the test ``ras_repair`` to all
three, and the two ITTAGE rows were moved to ``ittage_alloc`` before the
table was committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit \
     --draw-seed 11 --test ras_repair --seed 1 rtl/dif_ras.sv \
     rtl/dif_ittage.sv rtl/dif_ittage_train.sv

The same landing rewrote parts of ``dif_bpu``, ``dif_bpu_train``,
``dif_ftq``, ``dif_predict``, ``dif_hist``, ``dif_tage`` and
``dif_tage_train``, and rows m005, m014, m017, m018 and m023 to m025
follow their unchanged statements to the new line numbers.

The last 2 rows (m029 and m030) were drawn once across the four new units
of the corrector, loop predictor and L2 BTB, one control and one data
line, in the landing where their tests first passed. Both fell on the
corrector, and their test was set to ``sc_unit`` before the table was
committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --count 2 \
     --draw-seed 30 --test smoke --seed 1 rtl/dif_sc.sv rtl/dif_sc_train.sv \
     rtl/dif_loop_pred.sv rtl/dif_btb_l2.sv

The same landing split ``dif_bpu`` and rewrote parts of ``dif_fag``,
``dif_bpu_train``, ``dif_ftq`` and ``dif_predict``, and rows m001, m005,
m014, m017 and m018 follow their unchanged statements to the new line
numbers. With the L2 BTB in place, seed 1 of ``rvc_split`` no longer
reaches m003's fault (the first run of the table showed it surviving),
and neither do ``l2_btb`` and ``loops`` seed 1. The new ``late_predictors``
seed 1 kills it, and m003 now names that test.

The micro-op cache, its fetch-side fill buffer, the issue stage, the fill
collectors and the correction rule that predecode and the issue stage
share got their rows (m031 to m035) from a fifth draw, one line per file,
in the landing where their tests first passed. The draw gave every row
``uop_cache_random`` seed 1, and m032, m034 and m035 were moved to
``ucache_unit``, ``uop_cache_pages`` seed 17 and ``pdcorrect_unit``
before the table was committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit --count 5 \
     --draw-seed 5 --test uop_cache_random --seed 1 rtl/dif_uop_cache.sv \
     rtl/dif_uop_cache_fill.sv rtl/dif_uop_issue.sv rtl/dif_uop_fill.sv \
     rtl/dif_pd_correct.sv

Row m035 put ``'0`` into an enumerated field of ``dif_pd_correct``, which
does not build, so it left the table, and a sixth draw of one line from
the same file gave m036:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --count 1 \
     --draw-seed 6 --test pdcorrect_unit --seed 1 rtl/dif_pd_correct.sv

Row m034 swaps the page-start test of the fill collectors' rule for
carry-in blocks, so carry-in blocks away from a page start are no longer
filled and those at a page start are offered. The cache's own fill check
still refuses the second kind, so the mutant only loses hits, and it
survived ``uop_cache_pages`` seed 17 and every other micro-op cache run.
The micro-op cache monitor now counts carry-in blocks that come from the
cache, and ``uop_cache_random`` requires at least one (it sees 70 or 71
per seed). That check kills m034, which now names ``uop_cache_random``
seed 1.

The fetch control took the own logic of ``dif_fetch`` when that parent
was reduced to its connections. Row m010 follows its statement into
``dif_fetch_control``, and the new unit got three rows (m037 to m039) from
a seventh draw, with m039 moved to ``uop_cache_random`` before the table
was committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --count 3 \
     --draw-seed 7 --test ftq_flush_storm --seed 1 rtl/dif_fetch_control.sv

These four rows were run from a copy of the table that holds only them,
and the other rows were not run again. Row m039 never holds the micro-op
cache fill after a flush. In its run only the unit's own assertions fail,
and the cost checker and the models report no error.

The own logic of ``dif_predict``, ``dif_deliver`` and ``dif_ifu_top``
moved into the leaf units ``dif_ckpt_keep``, ``dif_sweep_limit``,
``dif_predict_trace``, ``dif_path_merge`` and ``dif_side_join``. Rows
m013, m018 and m022 follow their statements into ``dif_side_join``,
``dif_predict_trace`` and ``dif_path_merge``, and their old and new text
take the port names of the new units (``redirect_ready_i``,
``sweep_busy_i`` and ``uop_valid_i``). The new units got their rows
(m040 to m047) from two draws, one line per file, the second without
``dif_predict_trace``, which contains wiring only. The draws numbered
them from m037, and they were renumbered from m040, because the rows of
the fetch side's leaf unit hold m037 to m039. The test of each row was set
before the table was committed:

.. code-block:: sh

   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit --count 5 \
     --draw-seed 40 --test smoke --seed 1 rtl/dif_path_merge.sv \
     rtl/dif_ckpt_keep.sv rtl/dif_sweep_limit.sv rtl/dif_side_join.sv \
     rtl/dif_predict_trace.sv
   python3 scripts/mutants_draw.py --table dv/mutants.tsv --per-unit --count 4 \
     --draw-seed 41 --test smoke --seed 1 rtl/dif_path_merge.sv \
     rtl/dif_ckpt_keep.sv rtl/dif_sweep_limit.sv rtl/dif_side_join.sv

Row m042 stops the sweep of the L2 BTB. It survived ``swept_entries``
seed 1, which was first named for it, because that test does not predict
from an L2 entry that was written before a reset. ``reset_mid_traffic``
seed 1 and ``l2_btb`` seed 1 both kill it, and the row now names the
first.

With four jobs on 8 cores, ``make mutants`` ran the first 46 rows and their
baselines in 264 s. In that run 44 rows were killed, m001 and m010 were
waived, and none survived.

Rows m048 to m053 were run from a copy of the table that holds only them,
with three jobs, and the other rows were not run again. Every unit bench
passed on the unchanged design, and each row took about a second. Five
rows were killed, and the first error in each log comes from the faulty
statement.

Row m051 clears ``write_valid[0]``, which feeds only the assertion
``SweepAndWrite_A``, so the mutant can only hide a base-table write during
the sweep, and the unchanged design makes none. No test can kill it, so
its waiver column reads ``equivalent:`` with that reason, and every run of
``make mutants`` proves it again as described under Mutants. From a table
of m048, m050 and m051 with three jobs, the two other rows were killed and
m051 was proved equivalent (4,121 cells and 34 macros). The row took 5 s,
of which the proof took 3 s, and the whole run 7 s.

To show that the proof can fail, the same table was run with a control
row on line 104 of ``dif_ittage.sv`` that clears ``p2_entry[0].ctr``,
marked ``equivalent:`` and named with ``itttrain_unit`` seed 1, whose
bench does not contain ``dif_ittage``. Its test passed, the proof found
the netlist (4,110 cells) not equivalent at ``p2_meta_o``, the row was
reported as ``not proved`` and the run failed. The control row is not in
the table.

With four jobs on 8 cores, ``make mutants`` ran all 63 rows and their
baselines in 193 s in the CI run of this design and passed. It killed 59
rows, waived m001 and m010 and proved m051 and m064 equivalent.

Row m052 also lies in assertion logic. It makes ``in_order`` false for
every slot behind a valid one, so ``BusInOrder_A`` fails on the unchanged
queue's output. Its kill shows that the assertion runs, not that a fault
of the queue is caught.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Target
     - Value
     - Measured by
   * - Micro-ops per cycle from the micro-op cache on loop kernels that fit
       and whose blocks average eight micro-ops or more
     - 8
     - ``make kernels`` (``sw/loop_fir.c``, ``sw/loop_wide.S``),
       ``uop_cache_rate`` and ``uop_cache_loop_shapes``
   * - Instructions per cycle from the decode path on straight-line code
     - 6
     - ``decode_rate``, ``decode_rate_warm`` and the ``cold_pass`` tests
       for the decode path alone, ``straight_line_rate`` for both paths
       together
   * - Redirect and override costs
     - :doc:`costs`
     - Cost checker, all events of all tests
   * - Micro-op cache hit rate on the loop kernels
     - at least 85%
     - ``make kernels``
   * - Training absorbs one committed block per cycle without stalling
       prediction
     - 1 per cycle
     - Predictor model, all commits of all tests
