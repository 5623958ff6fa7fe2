# Drayton-IFU

Drayton-IFU is the instruction fetch unit of a 64-bit RISC-V application
core, written in SystemVerilog. It predicts one 32-byte fetch block per
cycle, keeps up to 64 blocks in flight in a fetch target queue, and
delivers up to eight micro-ops per cycle to rename. One instance serves
each core of an eight-core cluster, and only the hart ID and the reset
vector differ between instances.

```
           redirect    commit
              |          |
  +-----------v----------v------------------------------------+
  | Prediction                                                 |
  |  P1 L0 BTB, RAS, history -> P2 L1 BTB, TAGE               |
  |  -> P3 corrector, loop, ITTAGE -> P4 L2 BTB                |
  |  FTQ (64 + 1 entries, checkpoints) -> training, 1 a cycle  |
  +------+----------------------------^--------------^--------+
         | blocks in order             | final pred,  | predecode
         v                             | branch info  | redirect
  +------+-------------------+   +-----+--------------+-------+
  | Fetch                    |   | Delivery                   |
  |  ITLB (48, Sv39/Sv48)    |-->|  predecode, aligner        |
  |  I-cache 32 KiB, 8-way   |   |  decode, 6 per cycle       |
  |  10 fills, prefetch      |   |  micro-op queue            |
  +------+-------------^-----+   +-------------+--------------+
         | AXI4 256-bit| TLB miss              | 8 micro-ops
         v             |                       v
       L2 and page-table walker              rename
```

## Features

- Decoupled front end: prediction runs ahead of fetch through a 65-entry
  fetch target queue (64 blocks in flight and one spare) that holds the
  prediction and training metadata of every block.
- Unaligned 32-byte fetch blocks with up to two branch slots each, so the
  target of every redirect is fetched whole in the first block.
- 32-entry fully associative L0 BTB with a zero-bubble taken branch, and a
  1,024-entry 4-way L1 BTB with TAGE that override in P2 at one bubble.
  The P2 override is registered, so no predictor RAM output reaches the
  redirect arbitration or the flush in the cycle it is read.
- Global and path history updated at prediction time in a 2,048-bit
  circular buffer, with folded histories for every table, a checkpoint of
  each block in the FTQ and exact repair in one cycle on every redirect
  and override.
- TAGE with an 8,192-counter bimodal table and eight tagged tables of
  2,048 entries, history lengths 6 to 1,000, allocation by a 16-bit LFSR
  seeded from the hart ID, and a periodic useful-counter reset by row
  flags that training never waits for.
- A 32-entry return stack with an in-flight buffer of 16 pushes and a
  committed stack with 16 spare slots, restored exactly from each block's
  checkpoint on every redirect and override, whose top gives a return's
  target in P1 at no bubble.
- ITTAGE with a base table and six tagged tables of 512 entries, targets
  stored through a 16-entry region table, overriding the indirect target
  in P3 at two bubbles.
- A statistical corrector of four 512-row tables of 6-bit counters with an
  adaptive threshold, and a 64-entry loop predictor whose four speculative
  trackers are part of every checkpoint, both overriding TAGE in P3 at two
  bubbles.
- An 8,192-entry 8-way L2 BTB in single-port RAMs, read for every block
  and used in P4 for blocks that missed the L1 BTB, overriding at three
  bubbles. The first block after a back-end redirect does not wait for it.
- Training of one committed block per cycle that never stalls prediction,
  with forwarding of its own recent writes, and a post-reset sweep of the
  predictor tables.
- 32 KiB 8-way virtually indexed, physically tagged instruction cache with
  ten fill buffers on AXI4, fetch-directed prefetch, and a 48-entry ITLB
  for Sv39 and Sv48 with ASIDs, SFENCE.VMA and FENCE.I.
- Predecode that repairs missed direct jumps and calls, false branch slots
  and wrong direct targets, joins 32-bit instructions split across blocks,
  lines and pages, and decode of six RV64GC instructions per cycle with
  compressed expansion.
- Fixed redirect costs, measured by the testbench on every event: 0
  bubbles for an L0 hit and for a return from the stack, 1 for a P2
  override, 2 for a P3 override, 3 for a P4 override, and 6 cycles from a
  back-end redirect to the first micro-op from the instruction cache.

The micro-op cache is specified in `doc/design.rst` but not built yet.

## Using it

| Command | Does |
|---|---|
| `make lint elab test mutants` | The CI checks: lint of every shipped build, the design rule check of the whole design, the test list with one program, and the mutant table |
| `make coverage formal` | Coverage with the cover points, and the FTQ, folded-history, return-stack and loop-tracker proofs. They run before a change lands, and join CI once every unit is built |
| `make test TEST=ftq_flush_storm SEED=17` | One constrained-random test |
| `make test SIM=verilator` | The test list in Verilator |
| `make coverage` | Line and branch coverage of the RTL over the test list, and the test plan's cover points |
| `make run PROG=sw/interp_dispatch.c` | Compiles a program, takes its committed path from the ISA simulator, replays it and checks every micro-op on it, then prints MPKI by predictor, bubbles by redirect cause and the micro-op cache hit rate |
| `make run PROG=sw/rvc_split.S DUMP=ftq` | As above, and logs every fetch block with its provider table, altpred and allocation |
| `make synth` | Synthesizes the whole design to ASAP7 |
| `.ci/run` | Installs what CI needs and runs the CI checks on a clean clone |

The tools that run each step, and their versions, are listed in
`tools/README.rst`. `make run` also needs a RISC-V compiler, its C library
and an ISA simulator, and so does `make test`, which takes
`sw/rvc_split.S` through `make run` with the test list. You can install
them from Debian's packages:

```
apt-get install gcc-riscv64-unknown-elf binutils-riscv64-unknown-elf \
  picolibc-riscv64-unknown-elf qemu-system-riscv
```

`make run-tools` tells you which of these packages are missing, and
`make run` stops with the same message. Debian 12 has no
`qemu-system-riscv` package and ships `qemu-system-riscv64` in
`qemu-system-misc`. `.ci/run` installs all of them.

Spike is not served by any package registry reachable from the build
machines, so QEMU stands in for it: its per-instruction execution log gives
the committed path of `make run`. The path ends with the program's store to
QEMU's test device, which reports the exit status of `main`. The replay runs
in the simulator, or in Verilator with `SIM=verilator`.

The specification is in `doc/` (start at `doc/index.rst`, and see
`doc/interface.rst` for the ports), the register header for software in
`include/dif_ifu_events.h`, the RTL and its file lists in `rtl/`, the
testbench, reference models, formal harness and mutant table in `dv/`, and
the constraints in `syn/`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Instructions per cycle, decode path, straight-line code | 6 | 6.00 | `make test TEST=straight_line_rate SEED=1` |
| Micro-ops per cycle from the micro-op cache, loop kernels | 8 | not built | |
| Micro-op cache hit rate, loop kernels | at least 85% | not built | |
| Redirect and override events off their stated cost | 0 | 0 in every run of the test list and of the six programs | `make test`, `make run` |
| First micro-op after a back-end mispredict, cache hit | 6 cycles | 6 on every event (246 in `interp_dispatch.c`) | `make run PROG=sw/interp_dispatch.c` |
| P3 override by the corrector, the loop predictor or ITTAGE | 2 bubbles | 2 on every event (1,458, 2,181 and 7,863 over the test list) | `make test` |
| P4 override by the L2 BTB | 3 bubbles | 3 on every event (53,869 over the test list) | `make test` |
| MPKI, `interp_dispatch.c` | none | 5.2 (4.6 from indirect targets, of which 4.5 from ITTAGE's; its committed path holds no return) | `make run PROG=sw/interp_dispatch.c` |
| MPKI, `loop_dot.c`, `loop_crc32.c`, `loop_sort.c` | none | 3.6, 8.4, 28.4 (loop predictor 0, 0.04, 0; corrector 0 in each; L2 BTB 0 in each) | `make run PROG=sw/loop_*.c` |
| Loop-predictor decisions wrong in loop runs that the trackers saw whole, after warm-up | none | 0 of 4,565 and 0 of 3,418 | `make test TEST=loop_repair` (seeds 1 and 17) |
| Corrector decisions wrong on biased branches, after warm-up | none | 20 of 163 and 48 of 378 | `make test TEST=corrector` (seeds 1 and 17) |
| Returns mispredicted after warm-up, at a stack depth above 0 and known to the BTB | none | 0 of 777 to 2,968 per run | `make test TEST=call_return_mispredict`, `ras_overflow`, `ras_repair` (seeds 1 and 17) |
| Predictor reference model disagreements | 0 | 0 | `make test`, `make run` |
| Tests passing | all | 86 of 86 in the simulator, the program run included; 85 of 86 in Verilator (see Known issues) | `make test`, `make coverage` |
| Line and branch coverage of the RTL | 90%, and every cover point | 99.6% of lines, 99.0% of branches, 71 of 71 cover points | `make coverage` |
| FTQ committed or flushed exactly once | proved | proved unbounded at 4 and 5 entries, and by 2-induction at 65 | `make formal`, `make formal FORMAL_TASKS=full` |
| Folded histories equal the fold of the true history | proved | proved unbounded by 1-induction at a 32-bit buffer with three lengths | `make formal` |
| Repaired return stack equals the stack at the checkpoint | proved | proved unbounded by 1-induction at a stack of 4 with 4 pushes in flight and up to 6 blocks in flight | `make formal` |
| Repaired loop trackers equal the checkpoint with the corrected outcome | proved | proved unbounded by 1-induction at the shipped size | `make formal` |
| Mutants killed | 30, at most 2 waived | 28 of 30 killed, 2 waived | `make mutants` |
| Worst setup slack at 384 MHz, slow corner | at least 0 | -1,714 ps by ideal clocks before buffering; the synthesis estimate of the layout meets the clock with 8 ps | `make synth` |
| Cells and area | none | 643,646 cells, 214,530 um2 | `make synth` |

The simulator runs `make run` by default, and the programs' figures above
come from it. The test build lowers the useful-reset period of TAGE to
1,024 updates, and `make run` keeps the shipped 262,144.

## Known issues

- The micro-op cache is not built yet. The targets of eight micro-ops per
  cycle, the 85% hit rate and the three-cycle redirect from the micro-op
  cache cannot be measured until it is.
- Timing: by ideal clocks before buffering, synthesis finds a worst slack
  of -1,714 ps against the 2.60 ns clock, on the path from the P2 block's
  FTQ index through the checkpoint read address into the read enables of
  the checkpoint and tracker-checkpoint macros, which it drives
  unbuffered. The back-end redirect port into the fetch side's prefetch
  counters follows at -1,415 ps, and the P2 override into P1's next
  address misses by 80 ps. The synthesis estimate of the layout, with
  buffers, meets the clock with 8 ps. The paths of the later predictors
  meet by ideal clocks: the corrector's adder tree into the P3 register
  with 906 ps, the P3 compare into the registered override with 804 ps,
  the P4 override with 901 ps and the P4 prediction register with 527 ps.
  Layout, equivalence of the layout and the gate-level test are not run.
- Training sets a BTB entry's end offset after its second slot only when
  predecode saw a further branch, and predecode sees only up to the
  block's predicted end. A block with three branches therefore alternates
  between the two ends from one training to the next, and loses history
  bits and predictions on every other pass.
- Swept TAGE and ITTAGE entries have tag 0 and no valid bit, as
  specified, so after reset a block whose tag hash is 0 hits with a zero
  counter. In ITTAGE such a hit predicts the address of region 0 and
  offset 0, which 14 blocks of `interp_dispatch.c` took.
- ITTAGE training uses `alt_differs` as it was at prediction, not
  recomputed from forwarded writes as every other training value is.
  Training compares targets through the committed target's region
  pointer, so when that pointer takes over the slot of a replaced region,
  a wrong prediction whose offset matches trains as right.
- On `interp_dispatch.c` the predictor model counts 251 wrongly
  predicted committed blocks against 247 back-end redirects. The
  difference is not explained yet.
- A JALR whose destination and source are both link registers is taken
  as a call only, so coroutine switches leave the return stack one entry
  deeper.
- The mutant table is full at 30 rows, so the micro-op cache, when it is
  built, gets none. Both waivers are used, by m001 and m010, whose mutants
  change a reset value that no test can observe and which no equivalence
  run could decide. Row m003 survived its first test once the L2 BTB was in
  place and now names `late_predictors`, which kills it.
- The return-stack proof runs at a stack of 4 with 4 pushes in flight,
  4-bit sequence numbers and at most 6 blocks in flight (12 in a task run
  by hand, in 560 s). Induction at the shipped size did not finish in 50
  minutes. The folded-history proof runs at a reduced size only.
- The TAGE decay step is reached only by `tage_decay`, with 7 and 52
  decays on its two seeds. The epoch and stale rules of the useful reset
  clear a nonzero useful counter a few times per run of
  `tage_useful_reset`, but no run has yet shown one of them change an
  allocation.
- Coverage counts only procedural code and conditional operators, so plain
  continuous assignments are not measured.
- Three redirect sources meeting in one cycle are not seen on the trace,
  which shows only the winner. They are counted by a module bound into the
  pipeline (cover point `arb_three_sources`), and the test-level checks of
  who wins take the due P2, P3 and P4 requests from the predictor model.
- Mutant m017 (FTQ prefetch pointer) is killed only by an FTQ assertion,
  not by a check at the ports.
- The predictor model ignores the fetch-fault limit of the predecode
  information, so a faulting block with a third branch after the fault
  could make it disagree with the RTL.
- Bare-mode fetch is limited to addresses below 2^48, because fetch
  addresses are 48 bits wide. A Bare address with bits 63 to 48 set takes
  an access fault.
- The RAM wrappers' registered read row has no reset, so a wrapper's output
  is unknown until its first read. Synthesis merges the wrappers' read
  valid registers, and the merged register drives the hold multiplexer of
  every table.
- The L2 BTB keeps its last 8 writes for forwarding only. A cold loop of
  more than 8 blocks that write the L2 can give one tag a second way, and
  a block whose hit way was replaced since its lookup overwrites the newer
  line.
- A block that hit the L1 BTB and a stale L2 entry compares its new entry
  with the L1 entry, so the stale L2 entry stays until the block predicts
  from it and mispredicts.
- A block that loses its L2 read never trains the L2, and in a steady loop
  the same block can lose its read on every pass.
- A block that ends at an indirect jump rewrites its BTB entries whenever
  its target changes, so `interp_dispatch.c` makes 1,471 L2 writes in
  4,704 commits, and 1,465 blocks lose their L2 read.
- Training keeps no slot past the committed end, so a block whose early
  branch alternates rewrites its L0, L1 and L2 entries on every commit.
- The L1 and L2 BTB sets take bits 4 to 1 of the block start, which a run
  of fall-through blocks never changes, so straight code entered at one
  alignment uses one in 16 sets.
- The loop predictor looks up only the slots that the P2 prediction lists.
  When P3 turns the first slot to not taken, the second slot gets no loop
  decision and updates no tracker.
- Loops of 1,023 or more iterations are never predicted by the loop
  predictor.
- Loop training counts only the instances of a branch that TAGE trains,
  which leaves out an instance committed from a block whose final
  prediction had no slot for it, while the trackers count every instance
  in P3. A trip can then be learned one short and the exit predicted one
  iteration early. Seed 8 of `late_predictors` shows it and is listed in
  `dv/tests/known_failures.txt`.
- A loop entry allocated on a mispredicted iteration rather than on the
  exit takes the wrong `dir`, keeps hitting with trip 0 and is never
  replaced.
- In Verilator, seed 17 of `loop_repair` draws a different program from
  the simulator's (their random generators differ) and sees 43 loop exits
  in whole runs after warm-up, below the test's floor of 100, so it fails
  there with no design error. `make coverage` merges the other 85 runs.
- Spike is replaced by QEMU for the committed path, because no reachable
  registry serves Spike.
