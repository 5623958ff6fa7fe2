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
  |  ITLB (48, Sv39/Sv48)    |-->|  cached blocks to the bus  |
  |  I-cache 32 KiB, 8-way   |   |  predecode, aligner        |
  |  10 fills, prefetch      |   |  decode, 6 per cycle       |
  |  uop cache 4,096         |<--|  fills, micro-op queue     |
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
- 64-bit fetch addresses, of which the predictors, the FTQ and the bus
  keep bits 47 to 0. Each block start takes bits 63 to 48 from the start
  of the block before it, as the nearest 64-bit address, so sequential
  fetch and every direct target follow the architectural path in Bare,
  Sv39 and Sv48, across 2^47 and 2^48 and through the wrap at 2^64.
- 32-entry fully associative L0 BTB with a zero-bubble taken branch, and a
  1,024-entry 4-way L1 BTB with TAGE that override in P2 at one bubble.
  The P2 override is registered, so no predictor RAM output reaches the
  redirect arbitration or the flush in the cycle it is read. The L1 and
  L2 BTB sets are hashed from the block start with its alignment bits, so
  straight code uses every set at any alignment.
- BTB entries with a stable end: a block whose third branch was seen once
  keeps its end after the second slot, and slots past the committed end
  are merged from the old entry rather than dropped.
- Global and path history updated at prediction time in a 2,048-bit
  circular buffer, with folded histories for every table, a checkpoint of
  each block in the FTQ and exact repair in one cycle on every redirect
  and override.
- TAGE with an 8,192-counter bimodal table and eight tagged tables of
  2,048 entries, history lengths 6 to 1,000, allocation by a 16-bit LFSR
  seeded from the hart ID, and a periodic useful-counter reset by row
  flags that training never waits for. Tagged entries of TAGE and ITTAGE
  have a valid bit, so an entry cleared by the sweep never provides.
- A 32-entry return stack with an in-flight buffer of 16 pushes and a
  committed stack with 16 spare slots, restored exactly from each block's
  checkpoint on every redirect and override, whose top gives a return's
  target in P1 at no bubble. JALR follows the hint table of the RISC-V
  unprivileged specification, so a coroutine swap between two link
  registers pops and then pushes, and reaches rename with the kind
  `BR_SWAP` from decode and from the micro-op cache alike.
- ITTAGE with a base table and six tagged tables of 512 entries, targets
  stored through a 16-entry region table, overriding the indirect target
  in P3 at two bubbles. Tags mix in the low start bits, so two jumps whose
  rows meet through the path history keep apart. Training judges a target
  by the full address that it predicted, keeps it only while its region
  pointer still names the committed region, and takes `alt_differs` from
  its own forwarded writes.
- A statistical corrector of four 512-row tables of 6-bit counters with an
  adaptive threshold, and a 64-entry loop predictor whose four speculative
  trackers are part of every checkpoint, both overriding TAGE in P3 at two
  bubbles. Both slots of a block are looked up, training takes every
  committed instance of a tracked loop branch at a branch end, whichever
  slot holds it, and an entry that keeps failing before it is confident
  ages out, from its second learned run on.
- An 8,192-entry 8-way L2 BTB in single-port RAMs that also hold its
  valid bits and replacement state, read for every block and used in P4
  for blocks that missed the L1 BTB, overriding at three bubbles. The first
  block after a back-end redirect does not wait for it. Training asks for
  an L2 update only where the L2 could predict differently, leaves
  indirect targets that ITTAGE predicts to ITTAGE, and reads the set
  before it writes, so a tag never takes a second way. An update compares
  in the cycle after its read and takes the port for a write only when
  the entry differs, and a lost read alone starts no update, so a loop
  predicted from the L2 settles with no writes and no lost reads.
- Training of one committed block per cycle that never stalls prediction,
  with forwarding of its own recent writes, and a post-reset sweep of the
  predictor tables.
- 32 KiB 8-way virtually indexed, physically tagged instruction cache with
  ten fill buffers on AXI4, fetch-directed prefetch, and a 48-entry ITLB
  for Sv39 and Sv48 with ASIDs, SFENCE.VMA and FENCE.I. A lookup reads only
  the array rows that the previous read did not leave in place, installs
  are split by data bank, probes have a compare of their own, and a
  restart queues the three lines after its block for prefetch, so a cold
  first pass of straight code reaches six instructions per cycle with an
  L2 that returns each burst's beats back to back and in address order.
- Predecode that repairs missed direct jumps and calls, false branch slots
  and wrong direct targets, joins 32-bit instructions split across blocks,
  lines and pages, and decode of six RV64GC instructions per cycle with
  compressed expansion.
- A micro-op cache of 4,096 micro-ops (64 sets of 8 ways, eight micro-ops
  a line) keyed by fetch block. Lines are selected by the block's start
  alone, and the physical page, carry-in and decoded end of the selected
  line then gate the hit, because a fill clears every line of its start.
  It is looked up beside the instruction cache,
  filled from decode, cleared by FENCE.I and SFENCE.VMA, and never holds a
  page-crossing block, a carry-in block at a page start or a fault. A
  micro-op queue of 80 entries in 16 banks takes a whole cached block or a
  decode group per cycle and issues eight micro-ops per cycle to rename,
  which holds on every cached loop that averages eight or more micro-ops
  per block and whose runs fall short of eight per block by at most 65 in
  total. It keeps the bus empty in reset and in the first cycle after it. Its hit rate is counted at
  commit, on the blocks whose micro-ops came from it.
- Fixed redirect costs, measured by the testbench on every event: 0
  bubbles for an L0 hit and for a return from the stack, 1 for a P2
  override, 2 for a P3 override, 3 for a P4 override, and 3 cycles from a
  back-end redirect to the first micro-op from the micro-op cache or 6
  from the instruction cache.

## Using it

| Command | Does |
|---|---|
| `make lint elab test coverage formal mutants` | The CI checks: lint of every shipped build, the design rule check of the whole design, the test list with one program, coverage, the FTQ, folded-history, return-stack and loop-tracker proofs, and the mutant table |
| `make coverage` | Line and branch coverage of the RTL over the test list in Verilator, and the test plan's cover points |
| `make test TEST=ftq_flush_storm SEED=17` | One constrained-random test |
| `make test SIM=verilator` | The test list in Verilator |
| `make run PROG=sw/interp_dispatch.c` | Compiles a program, takes its committed path from the ISA simulator, replays it and checks every micro-op on it, then prints MPKI by predictor, bubbles by redirect cause and the micro-op cache hit rate |
| `make run PROG=sw/rvc_split.S DUMP=ftq` | As above, and logs every fetch block with its provider table, altpred and allocation |
| `make kernels` | Runs the loop kernels through `make run`, compares their micro-op cache hit rate and micro-ops per cycle with the targets, and prints the committed blocks that missed the micro-op cache and the cached cycles below eight micro-ops, by cause |
| `make synth` | Synthesizes the whole design to ASAP7 |
| `make gate-test` | Runs the netlist of `make synth` from X in the simulator: one top-level test, and a check that every control output is known after reset |
| `make pnr` | Synthesizes each unit of `PNR_UNITS`, lays it out at both corners and proves its routed netlist equal to the RTL, then runs `make synth` and `make gate-test` and prints the layout report (see Layout). It is run by hand, outside CI |
| `make pnr-report` | Prints the layout report from the runs already in `build/pnr` |
| `make equiv` | Proves each routed unit netlist in `build/pnr` equal to its RTL, macros compared at their pins |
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

## Layout

The design holds about 807,000 cells and 381 RAM macros, far more than one
layout run takes, so `make pnr` lays it out unit by unit. Each unit is
synthesized alone at its shipped size and placed and routed under the
stock OpenROAD-flow-scripts on ASAP7, with the RAM macros that its wrappers
pick. All units share one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`), which `make synth` uses too. The configuration
places `dif_fetch_control` at 10% utilization in place of 30%, because
its 7,988 port bits do not fit along the edge of the smaller die, and
has `dif_bpu`, `dif_icache` and `dif_uop_queue` repair hold with a
margin of 10 ps. The
clock is 2,604 ps, and every unit is timed after extraction at the slow
(WC) and fast (BC) corners. A unit passes when every net is routed, the router
reports no DRC violation, and neither setup nor hold slack is negative at
either corner. `make pnr-report` prints these figures for each unit from
the reports in `build/pnr`, and fails on a missing report or a line that
it cannot read. `PNR_UNITS` selects the units and `PNR_JOBS` lays out
several at once.

The units are the leaf modules of prediction, fetch and delivery. Units
that contain modules of their own are laid out with them: `dif_bpu` with
the address generator, late prediction and repair, `dif_decode` with its
six decoders and expanders, `dif_predecode` and `dif_uop_issue` with their
predecode correction, `dif_icache` and `dif_uop_cache` with their arrays
and fill logic. `dif_predict`, `dif_fetch`, `dif_deliver` and
`dif_ifu_top` only connect their units. The logic that joins those units
is held in leaf units that are laid out like the others:
`dif_fetch_control` (the F1 and F2 control of fetch), `dif_ckpt_keep`
(the repair checkpoint, its two registers and the upper start bits of
each block), `dif_sweep_limit` (the
sweep enables of the smaller tables), `dif_path_merge` (the order and
merge of the two delivery paths) and `dif_side_join` (the redirect accept
and the event merge). `dif_predict_trace` assembles the prediction events
and the trace and contains wiring only, so it has no layout.

Unit ports are timed against a virtual clock (`core_io`) that stands for
the registers of the neighbouring units and follows the unit's own clock
tree in layout. Every port is given a quarter of the period outside the
unit, as at the ports of the whole design. Two paths that the
specification times across units split the period instead: the P1 loop
between `dif_bpu` and `dif_l0_btb`, and the P2 reads of the L1 BTB,
bimodal, TAGE and corrector RAMs into `dif_bpu`. The SDC gives each share
and its reason. The reset is not timed before placement, because its net is
unbuffered until then. From clock tree synthesis on, its recovery and
removal checks are timed.

The table gives the figures of `make pnr` on this design, read by
`make pnr-report`. Cells are those of the routed unit without fill and tap
cells, so they include the clock tree and the buffers of timing and hold
repair. Slack is in ps after extraction. Run time is that of the unit's
synthesis and layout.

| Unit | Cells | Area (um2) | Macros | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Run time (s) | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `dif_bimodal` | 434 | 1,008 | 4 | 761.0 | 25.7 | 1145.1 | 13.0 | 0 | 204 | passed |
| `dif_bpu` | 29,654 | 3,325 | 0 | 13.2 | 25.2 | 199.4 | 7.8 | 0 | 95 | passed |
| `dif_bpu_train` | 11,556 | 1,414 | 0 | 81.4 | 19.5 | 659.7 | 6.8 | 0 | 367 | passed |
| `dif_btb_l1` | 14,377 | 10,416 | 36 | 367.7 | 40.5 | 782.4 | 17.8 | 0 | 312 | passed |
| `dif_btb_l2` | 21,785 | 51,166 | 128 | 159.4 | 32.6 | 888.9 | 11.0 | 0 | 565 | passed |
| `dif_ftq` | 158,082 | 26,557 | 27 | 90.5 | 13.6 | 579.7 | 3.0 | 0 | 463 | passed |
| `dif_hist` | 42,828 | 5,373 | 0 | 115.1 | 22.6 | 660.5 | 10.7 | 0 | 1,312 | passed |
| `dif_ittage` | 7,757 | 8,911 | 34 | 480.0 | 24.5 | 987.9 | 18.4 | 0 | 105 | passed |
| `dif_ittage_train` | 24,748 | 3,407 | 0 | 557.5 | 32.9 | 919.5 | 7.1 | 0 | 411 | passed |
| `dif_l0_btb` | 38,573 | 5,173 | 0 | 80.7 | 18.6 | 501.5 | 15.8 | 0 | 1,140 | passed |
| `dif_loop_pred` | 36,454 | 4,418 | 0 | 95.9 | 56.1 | 650.3 | 15.0 | 0 | 642 | passed |
| `dif_ras` | 13,791 | 1,996 | 0 | 93.1 | 12.7 | 664.6 | 8.7 | 0 | 136 | passed |
| `dif_sc` | 1,460 | 2,062 | 8 | 557.6 | 19.4 | 973.0 | 7.3 | 0 | 215 | passed |
| `dif_sc_train` | 4,333 | 595 | 0 | 726.3 | 41.3 | 1290.4 | 5.6 | 0 | 489 | passed |
| `dif_tage` | 52,593 | 24,680 | 72 | 97.0 | 1.5 | 378.1 | 19.9 | 0 | 2,121 | passed |
| `dif_tage_train` | 10,814 | 1,465 | 0 | 318.7 | 31.3 | 1102.2 | 9.2 | 0 | 151 | passed |
| `dif_ckpt_keep` | 10,342 | 1,287 | 0 | 706.5 | 29.6 | 962.2 | 7.3 | 0 | 66 | passed |
| `dif_sweep_limit` | 12 | 3 | 0 | 1129.3 | 115.6 | 1207.4 | 74.7 | 0 | 874 | passed |
| `dif_fetch_control` | 16,219 | 1,633 | 0 | 180.4 | 20.7 | 709.7 | 10.7 | 0 | 95 | passed |
| `dif_icache` | 42,103 | 32,555 | 32 | 139.5 | 2.5 | 633.7 | 14.8 | 0 | 244 | passed |
| `dif_icache_fill` | 46,684 | 5,890 | 0 | 132.4 | 25.9 | 668.8 | 16.0 | 0 | 139 | passed |
| `dif_itlb` | 34,197 | 4,597 | 0 | 736.2 | 26.0 | 971.1 | 8.9 | 0 | 432 | passed |
| `dif_prefetch` | 4,951 | 636 | 0 | 282.0 | 24.7 | 1089.8 | 7.1 | 0 | 84 | passed |
| `dif_uop_cache` | 160,870 | 81,807 | 40 | 58.2 | 34.5 | 534.6 | 3.9 | 0 | 431 | passed |
| `dif_aligner` | 18,436 | 2,056 | 0 | 215.7 | 20.0 | 798.2 | 13.5 | 0 | 167 | passed |
| `dif_decode` | 9,687 | 867 | 0 | 166.6 | 13.7 | 729.5 | 16.5 | 0 | 152 | passed |
| `dif_ibuf` | 39,303 | 5,410 | 0 | 294.0 | 16.0 | 1022.3 | 10.6 | 0 | 470 | passed |
| `dif_predecode` | 46,761 | 5,059 | 0 | 89.5 | 30.0 | 649.5 | 13.0 | 0 | 374 | passed |
| `dif_uop_fill` | 39,008 | 5,255 | 0 | 414.4 | 27.9 | 814.3 | 9.8 | 0 | 248 | passed |
| `dif_uop_issue` | 61,736 | 7,045 | 0 | 17.4 | 35.0 | 594.5 | 12.6 | 0 | 487 | passed |
| `dif_uop_queue` | 219,853 | 29,775 | 0 | 117.4 | 24.2 | 617.6 | 11.9 | 0 | 350 | passed |
| `dif_path_merge` | 1,752 | 157 | 0 | 237.8 | 114.2 | 770.9 | 72.3 | 0 | 155 | passed |
| `dif_side_join` | 109 | 11 | 0 | 1168.8 | 107.9 | 1227.6 | 70.9 | 0 | 149 | passed |

The report finds no unrouted net and no router violation in any of the
33 units, and every unit meets setup and hold at both corners. The five
units whose RTL changed when the redirect port was taken off the prefetch
queue and the array grants, the micro-op queue's write was registered and
the FTQ's pointers were selected by the fetch ready last were laid out
again on this design by `make pnr-unit-UNIT`, one or two at a time on a
machine shared with test runs, and proved again by `make equiv`:
`dif_ftq`, `dif_fetch_control`, `dif_icache`, `dif_prefetch` and
`dif_uop_queue`. The other 28 units keep the figures of their earlier
runs, because neither their RTL nor the types that they use changed.
`dif_sweep_limit` was laid out on a heavily loaded machine, so its run
time is long for its size. `dif_sweep_limit` and `dif_side_join` have a
fixed core of 11 by 11 um in `syn/config.mk`, because at the shared
utilization their die is narrower than the power grid's straps.
`dif_icache` repairs hold with a margin of 10 ps, because its install data
ports reach the data macros with no logic between and its routed WC hold
ended 0.6 ps short without one. `dif_uop_queue` repairs hold with the
same margin, because its cached-block lanes reach the bus ports through
one select and its routed BC hold ended 6.7 ps short without one.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Micro-ops per cycle from the micro-op cache, loop kernels whose blocks average eight or more | 8 | 8.00 (`loop_wide.S`, 9.00 per block) and 7.93 (`loop_fir.c`, 10.18 per block; 136 of its 146 cycles below eight are blocks below eight arriving one a cycle, see Known issues) | `make kernels` |
| Micro-op cache hit rate, loop kernels: committed blocks whose micro-ops came from the micro-op cache over all committed blocks | at least 85% | 99.6% (`loop_wide.S`), 99.5% (`loop_fir.c`), 98.8% (`loop_dot.c`), 99.5% (`loop_crc32.c`), 99.1% (`loop_sort.c`). By the earlier count of tag hits over all lookups, wrong path included: 98.9%, 98.6%, 91.2%, 81.0% and 77.8% | `make kernels` |
| Micro-ops per cycle from the micro-op cache, directed kernel | 8 | 8.00 at a 100% hit rate | `make test TEST=uop_cache_rate SEED=1` |
| Micro-ops per cycle from the micro-op cache, eleven cached loops that average eight or more micro-ops per block, three of them at the deficit bound | 8 on each | 8.00 on each of the eleven (seeds 1 and 17) | `make test TEST=uop_cache_loop_shapes SEED=1` |
| Instructions per cycle, decode path, straight-line code | 6 | 6.00 on straight code that the micro-op cache does not hold, on a cold first pass (seed 1, no short cycle) and from a warm instruction cache (seeds 1 and 17). At the ports, over the first pass of 2,049 straight instructions from a cold cache, with an L2 that returns each burst's beats back to back and in address order and its first beat 6 or 4 cycles after the address, at seeds 1 and 17: 6.01 (341 cycles) for 32-bit, half compressed and compressed code from a line-aligned top and for 32-bit code whose first block crosses a line; 5.99 (342 cycles) for 32-bit code from a top at byte 2 to 32 of its line, four listed known failures (see Known issues) | `make test TEST=decode_rate SEED=1`, `make test TEST=decode_rate_warm SEED=1`, `make test TEST=cold_pass_rate SEED=1` and the other `cold_pass` tests |
| Instructions per cycle where the micro-op cache and decode alternate, straight-line code | 6 or more | 6.44 | `make test TEST=straight_line_rate SEED=1` |
| Redirect and override events off their stated cost | 0 | 0 in every run of the test list and of the programs run | `make test`, `make run`, `make kernels` |
| First micro-op after a back-end mispredict | 3 cycles from the micro-op cache, 6 from the instruction cache | 3 on all 237 events that hit the micro-op cache and 6 on all 18 that hit the instruction cache in `interp_dispatch.c` | `make run PROG=sw/interp_dispatch.c` |
| P3 override by the corrector, the loop predictor or ITTAGE | 2 bubbles | 2 on every event (1,634 ITTAGE overrides in `interp_dispatch.c`) | `make run`, `make test` |
| P4 override by the L2 BTB | 3 bubbles | 3 on every event over the test list | `make test` |
| MPKI, `interp_dispatch.c` | none | 5.44 at seed 1 (4.78 from indirect targets, 226 of 4,138 wrong from ITTAGE, 145 of them predicted before the last update of their start was visible; its committed path holds no return) | `make run PROG=sw/interp_dispatch.c` |
| MPKI, `loop_wide.S`, `loop_fir.c`, `loop_dot.c`, `loop_crc32.c`, `loop_sort.c` | none | 0.22, 0.23, 1.88, 1.03, 8.06 (loop predictor 0 of 512, 0 of 1,152 and 1 of 3,128 wrong in `loop_fir.c`, `loop_dot.c` and `loop_crc32.c`; corrector and L2 BTB 0 in each of those three) | `make kernels` |
| L2 BTB writes and lost reads, `interp_dispatch.c`, `loop_wide.S`, `loop_fir.c`, `loop_dot.c`, `loop_crc32.c`, `loop_sort.c` | none | 22 and 38, 8 and 15, 11 and 20, 11 and 20, 10 and 17, 20 and 32 | `make run`, `make kernels` |
| L2 BTB writes and lost reads of a loop predicted from the L2 | none after warm-up | `l2_coherence` seed 1: 7,233 writes and 11,866 lost reads; `l2_quiet_loop`: 0 writes and 0 lost reads after warm-up over 2,956 blocks final from the L2 | `make test TEST=l2_coherence SEED=1`, `make test TEST=l2_quiet_loop SEED=1` |
| L1 BTB misses on straight code at 16 alignments, after warm-up | none | 0 of 2,748 and 0 of 2,757 aligned blocks | `make test TEST=btb_alignment` (seeds 1 and 17) |
| Coroutine swaps predicted from the return stack | all | 2,529 and 2,730 of 2,529 and 2,730 known to the BTB, with 945 and 1,100 swaps delivered from the micro-op cache with the kind `BR_SWAP` | `make test TEST=ras_coroutine` (seeds 1 and 17) |
| Loop-predictor decisions wrong in loop runs that the trackers saw whole | none | 0 of 18,603 and 0 of 14,634 | `make test TEST=loop_repair` (seeds 1 and 17) |
| Loop trips confirmed wrong when exits lie in no slot or behind a trained slot 1 | none | 0 of 158 and 0 of 128 | `make test TEST=loop_train_gaps` (seeds 1 and 17) |
| TAGE allocations whose table the useful reset's epoch rule or stale rule decided | at least 10 and 4 | 31 and 21, 33 and 13 | `make test TEST=tage_reset_alloc` (seeds 1 and 17) |
| ITTAGE wrong targets of `interp_dispatch.c` over seeds 1 to 15 | none | 209 to 237 of 4,138, measured on the design before the upper address bits, the deeper micro-op queue and the cold-fetch rules; not run again on this design | `make run PROG=sw/interp_dispatch.c SEED=n` |
| Corrector decisions wrong on biased branches, after warm-up | none | 99 of 809 and 213 of 1,515 | `make test TEST=corrector` (seeds 1 and 17) |
| Returns mispredicted after warm-up, at a stack depth above 0 and known to the BTB | none | 0 of 835 to 3,021 per run | `make test TEST=call_return_mispredict`, `ras_overflow`, `ras_repair` (seeds 1 and 17) |
| Predictor reference model disagreements | 0 | 0 | `make test`, `make run` |
| Tests passing | all | 189 of 189 in the simulator and 189 of 189 in Verilator, the program run included, with the four listed known failures (`cold_pass_unaligned` and `cold_pass_unaligned_latency4` at seeds 1 and 17, which miss their rate) reported apart | `make test`, `make coverage` |
| Line and branch coverage of the RTL | 90%, and every cover point | 99.5% of lines (4,780 of 4,802), 99.0% of branches (1,925 of 1,945), 183 of 183 cover points, in 510 s on 8 cores | `make coverage` |
| FTQ committed or flushed exactly once | proved | proved unbounded at 4 and 5 entries, and by 2-induction at the shipped 65 entries in 123 s | `make formal`, `make formal FORMAL_TASKS=full` |
| Folded histories equal the fold of the true history | proved | proved unbounded by 1-induction at a 32-bit buffer with three lengths | `make formal` |
| Repaired return stack equals the stack at the checkpoint | proved | proved unbounded by 1-induction at a stack of 4 with 4 pushes in flight, with coroutine swaps | `make formal` |
| Repaired loop trackers equal the checkpoint with the corrected outcome | proved | proved unbounded by 1-induction at the shipped size | `make formal` |
| Mutants killed | 30, at most 2 waived | 59 of 63 killed, 2 waived (m001 and m010), 2 proved equivalent on every run (m051 and m064), 0 survived, in 193 s on 4 cores | `make mutants` |
| Worst setup slack at 384 MHz, slow corner | at least 0 | -525 ps by ideal clocks before buffering, total negative slack -4,719,699 ps; the synthesis estimate of the layout misses the clock by 173 ps (see Known issues) | `make synth` |
| Cells and area | none | 806,835 cells, 295,087 um2 | `make synth` |
| RAM macros | none | 381 macros (948 before the wrappers weighed area and the cache tags moved into macros) | `make synth` |
| Netlist in the simulator, started from X | one top-level test passes, and every control output is known after reset | `ftq_flush_storm` seed 1 passes, and no control output is unknown in the 6,000 cycles after reset, on 806,454 cells and 381 macros | `make gate-test` |
| Unit layouts with every net routed, no DRC violation and no negative slack at WC and BC | all 33 units | 33 of 33 (see Layout) | `make pnr` |
| Worst setup slack of the units, WC and BC | at least 0 | +13.2 ps at WC (`dif_bpu`) and +378.1 ps at BC (`dif_tage`) | `make pnr` |
| Worst hold slack of all units, WC and BC | at least 0 | +1.5 ps at WC (`dif_tage`) and +3.0 ps at BC (`dif_ftq`) | `make pnr` |
| Run time of the unit synthesis and layout | none | 1,236 s over the 5 units laid out on this design, one or two at a time on a machine shared with test runs (463 s for the longest, `dif_ftq`); the other 28 units keep the run times of their earlier rounds, given in the table | `make pnr` |
| Routed unit netlists equal to their RTL | every unit | 33 of 33 equivalent: the 5 units laid out on this design with 441,208 cells in 252 s (145 s for `dif_ftq`), and the 28 units unchanged since their earlier proofs | `make equiv`, which `make pnr` runs |

The simulator runs `make run` by default, and the programs' figures above
come from it. The test build lowers the useful-reset period of TAGE to
1,024 updates, and `make run` keeps the shipped 262,144.

## Known issues

- `loop_fir.c` gives 7.93 micro-ops per cycle from the micro-op cache
  against 8 (`make kernels`), with 10.18 micro-ops per block, because the
  rate counts every cycle of the cached path of the whole program. Of its
  146 cycles below eight, 136 are blocks of fewer than eight micro-ops
  arriving one a cycle. A probe of the bus, which is not part of the
  testbench, placed 125 of the 135 such cycles of a run with the same
  micro-op queue in the start-up code's loop that clears the BSS, whose
  blocks hold four micro-ops, and the other ten in the first passes of
  the filter's loop after it restarts and at its exit, in its eight
  rounds. Every loop kernel meets
  the 85% hit rate by the count on committed blocks, which the
  specification now defines, and `loop_crc32.c` and `loop_sort.c` stay
  below it by the earlier count of tag hits over all lookups (80.9% and
  78.1%).
- The first pass of straight 32-bit code from a cold cache gives 5.99
  instructions per cycle at the ports from a top at byte 2 to 32 of its
  line (342 cycles for 2,049 instructions). The second block
  then needs the top line and the next one, and the L2 returns the next
  line's last beat two cycles after the top line's, so that block is
  offered two cycles after the first. A block takes a line only after its
  last beat, because an error on either beat makes the whole line an
  error. The four runs of `cold_pass_unaligned` and
  `cold_pass_unaligned_latency4` are listed known failures for this. From
  their ninth instruction on they give 6.00, and from a line-aligned top
  the same code gives 6.01. Those tests draw their tops from bytes 2 to
  30, so no test starts at byte 32. An L2 that interleaves the beats of
  its bursts, as the interface allows, costs the first pass some cycles at
  its start, from a top in either half of a line.
- A restart queues the three lines after its first block for prefetch, so
  every redirect and override probes them. On branchy code this takes tag
  read cycles and can fetch lines that are never used, and no program run
  has measured that cost. A probe outside the test list, with an L2 that
  answers 4 to 26 cycles after the address and an AR channel ready in 80%
  of cycles, gave about 4.9 instructions per cycle over the first pass of
  32-bit code on an earlier version of these fetch rules. The
  specification gives no figure for such an L2.
- `interp_dispatch.c` gives 225 wrong ITTAGE targets of 4,138 at seed 1
  (`make run PROG=sw/interp_dispatch.c`, 5.42 MPKI), and 143 of them were
  predicted before the last update of the same start was visible, so most
  of what remains is the cost of training at commit. With the ITTAGE tag
  change alone, seeds 1 to 15 gave 209 to 237.
- Only the first block after a back-end redirect is offered from the
  micro-op cache before its bytes arrive. Every other hit waits for the
  instruction cache, because fetch cannot know the block's carry-in, so a
  hit whose instruction cache line was replaced waits for its refill.
- An early hit (the first block after a back-end redirect, offered
  before its bytes) whose lines do not cover its final end, or that shows
  a predecode error, is cut at its lines and corrected one cycle after
  its micro-ops are on the bus. Such a block is not withdrawn when its
  refill later returns an error, so it gives cached micro-ops where the
  decode path would give an access fault. A first block that hits with
  its bytes and shows a predecode error is corrected from its lines in the
  same way when they cover the corrected end, and otherwise goes through
  decode and costs 6 cycles.
- The event `uop_cache_hit` still counts tag hits on any path, and the hit
  rate is taken from `uop_cache_committed` over `block_committed`. Across
  the test list 15 of about 276,000 committed misses of the micro-op cache
  fall in no cause of the miss table ("other"), possibly an ITLB miss at
  lookup, which was not checked.
- Only two fill collectors follow decode, so a block that passes while
  both are busy is not filled, and a fill that meets a busy fill buffer is
  dropped. A fill clears any line of its set with the same 8-bit
  signature, so a signature collision can evict an unrelated block. The
  signature is taken from the start alone, so a block decoded on another
  page replaces the copy of the old page, and two address spaces that run
  one virtual start from different pages evict each other. Micro-ops after
  an illegal instruction are not stored, so a hit whose slot lies there
  goes through decode.
- A fill is held off the arrays from a flush until the first block after
  it has been read, but the new block of a P2 or P3 override is read in
  the flush cycle itself, so a waiting fill can still take its lookup.
  A forced install or probe of the instruction cache can still delay the
  first block after a back-end redirect when P1 waits.
- The micro-op queue holds 80 micro-ops in flops (23,360 bits), above the
  wrapper's 4,096-bit threshold, because a cycle writes up to 16 entries
  and reads eight. A cached loop whose runs fall short of eight micro-ops
  per block by more than 65 in total can leave the bus below eight per
  cycle. The bus valid mask of a block issued in its P3 cycle
  depends on the final read and the coverage check of the same cycle, a
  path from the F3 registers to the bus that misses the clock (see
  Timing).
- A block that lost its L2 read while it missed the L1 requests no L2
  update, so a new block of cold code that loses its read reaches the L2
  one commit later (`l2_btb` seed 1: 635 back-end mispredicts against 599
  with the earlier rule). A block whose own last update has already left
  the window of 8 is not caught by a replacement mark. The window mark is
  reached by `l2_window_replace` and the L2 unit bench only.
- The L1 BTB's valid bits and round-robin pointers are still flops. BTB
  tags are partial folds, so starts 32 MiB apart alias in the L1 and
  128 MiB apart in the L2.
- Loop training takes every committed branch end whose key matches an
  entry. A jump, call or return at a key that aliases a loop branch (512
  KiB apart) trains that entry as taken, as an aliasing conditional branch
  could before. A committed block without predecode information trains no
  loop entry, and the predictor model does not model that case.
- The predictor model cannot compare the slots of an early-hit correction,
  which the trace does not show, and checks its end, direction and target
  only. When the correction comes before the hit's last micro-op is on the
  bus, the model takes that end from the corrected target, and only the
  back-end model's check of that micro-op ties it to the bus. An early-hit
  correction that loses its cycle to a back-end redirect of the same block
  is dropped, as the interface chapter states, and no run of the test list
  reaches that case.
- The unit benches of the fetch side and the issue stage were written with
  their units, and so were `ucache_unit` and `uopq_unit`. The micro-op
  queue, the micro-op cache arrays and the prefetcher also have benches
  written from the documents alone (`uopq_spec`, `ucache_spec`,
  `prefetch_spec`), which agree with the RTL.
  Their rules are now stated at the units' ports, except the second-line
  hit rule that the verification chapter gives. `uopq_spec` seed 39, which
  is not in the test list, misses the floor of its cover point
  `uq_reset_hit_offered` (1 against 2) with no mismatch.
- Layout: `dif_bpu` passes at WC by 13.2 ps, from a layout of its RTL
  with the P2 prediction formed for each outcome of TAGE's directions and
  selected by them last. Two layouts of nearly the same RTL differed by
  27 ps, so a later run of this unit can miss. A copy of the blocks'
  upper start bits inside `dif_bpu` cost its P1 output to the L0 BTB
  48 ps in one layout, so that copy sits in `dif_ckpt_keep`.
- Layout: the worst path of `dif_uop_cache` (+58.2 ps at WC) runs from the
  ITLB's hit register through the page compare, which gates the hit record
  of the line that the start selected, and continues in the same cycle
  through the withdraw in `dif_fetch` and the stored-kind logic of
  `dif_uop_issue` to the F3 registers, against a quarter of the period on
  each side. An earlier design with the page compare in front of the way
  select missed by 125.5 ps. The lookup by start alone had been withdrawn
  once because `loop_repair` seed 1 failed in Verilator, and that failure
  was in the back-end model's check of an early-hit correction that a
  back-end redirect of the same block had dropped, which the model now
  skips.
- Layout: the P2 shares of the SDC (the L1 BTB 47% of the cycle, TAGE's
  directions 56%, the other reads 60%, and a quarter for the FTQ at its
  write port) come from the unit layouts of the L1 BTB and TAGE, not from
  a timing of the whole design. `dif_ftq` times its P2 write port with the
  default input delay, so its share is not checked. Two chains have no
  share: the bimodal counters enter `dif_tage` at the default quarter
  although the bimodal read is given 60%, and the L1 read feeds the loop
  key into `dif_loop_pred` and back into the P3 registers of `dif_bpu`.
  `dif_bpu` repairs hold with a 10 ps margin, because its repair
  checkpoint registers drive its ports directly and its routed BC hold
  ended at -0.5 ps without one.
- Layout: `dif_fetch_control` passes with the quarter budget on every
  port, but its F2 paths continue through its neighbours in the same
  cycle. The ITLB's lookup result selects the pages that the instruction
  cache and the micro-op cache compare, and their hits decide the fill
  buffer requests, whose grants return to the part state. Each of the five
  units on this chain was laid out against a quarter of the period on each
  side, so their shares add up to more than one period, and no split of
  the period could be given to `dif_fetch_control` alone that agrees with
  the layouts of `dif_itlb` and `dif_icache`. In an earlier layout of
  `dif_fetch_control` the slowest of these paths, from `icache_half_a_i`
  and `uc_rec_i` to `resp_o`, kept 650 ps of slack at WC against the
  quarter budgets. Only `make synth` times the whole chain. The F1 lookup
  forms a chain of the same kind: `dif_icache` compares the offered set
  with its held rows, `dif_fetch_control` grants the install its free
  banks from that result, and the grant returns to the data RAM enables
  of `dif_icache` in the same cycle. `make synth` was not run on it.
- Layout: `dif_path_merge`, `dif_ckpt_keep`, `dif_sweep_limit` and
  `dif_side_join` join the units of a side, so most of their paths run
  from port to port and continue through a neighbour in the same cycle.
  Their ports keep a quarter of the period on each side, because a split
  would change the budgets that the neighbours were laid out with, and the
  whole paths are timed only by `make synth`. The longest is the decode
  count of `dif_path_merge`, from `ftq_head_i` to `decode_count_o` (about
  1,070 ps inside the unit at WC), which continues through `dif_decode`
  into `dif_ibuf`.
- Layout: port budgets other than the P1 loop and the P2 reads assume a
  quarter of the period on the far side. Paths that pass combinationally
  through a neighbour, such as the FTQ's redirect index to its return-stack
  operation and the return stack's checkpoint to its top, are timed against
  that quarter on each side, which no run of the whole design has checked.
  The virtual clock of the ports has one latency for both corners, so port
  paths read worse than they are at the fast corner. On a path from port
  to port it is also charged a longer latency at the launch than at the
  capture (193.8 ps against 103.9 ps in `dif_uop_issue`, 455 ps against
  232 ps in a layout of `dif_uop_cache`), which takes that difference from
  the path.
- Layout: the figures come from the units of `make pnr` run in several
  batches, not from one call. The units whose RTL or P2 share changed last
  (`dif_bpu`, `dif_btb_l1`, `dif_tage`, `dif_uop_issue`, `dif_predecode`
  and the five joining units) were laid out one or two at
  a time by `make pnr-unit-UNIT` on a shared machine, often heavily
  loaded, so their run times are long for their size. Every other unit's
  RTL is the same as in its run but for the numbering of the two-port
  wrapper's macro choice. The equivalence check ran on the routed
  netlists by `make equiv`, and the `make synth` and gate-level steps ran
  by their own targets. The hold repair with the larger buffer cap was
  added after some units had met hold without it, and these were not
  rerun.
- Layout: `dif_btb_l1` keeps its write mask nets apart only through a
  registered copy of the sweep per RAM, marked to be kept. A synthesis
  that merges equal registers would bring back the one mask net that
  spans all 36 macros, and only a layout would show it. Its sweep writes
  land one cycle after the request, which is safe because the L1 rows are
  swept in the first 256 of the 4,096 sweep cycles.
- Timing: `make synth` gives a worst slack of -525 ps by ideal clocks
  before buffering and a total negative slack of -4,719,699 ps. The worst
  path runs from the P4 override register of `dif_bpu` to the rename bus
  (`uop_o`), a path through several units that no unit layout sees whole.
  Its estimate of the layout misses the clock by 173 ps, from the
  predecode F3 registers to the rename bus. While the clock is missed,
  the worst path and the estimate move by up to a few hundred picoseconds
  between runs of similar RTL. The design overview, Physical design,
  gives the paths that the redirect port was taken off.
- The return-stack proof runs at a stack of 4 with 4 pushes in flight,
  4-bit sequence numbers and at most 6 blocks in flight (12 in a task run
  by hand, in 560 s). Induction at the shipped size did not finish in 50
  minutes. The folded-history proof runs at a reduced size only.
- The TAGE decay step is reached only by `tage_decay`, with 7 and 52
  decays on its two seeds.
- Coverage counts only procedural code and conditional operators, so plain
  continuous assignments are not measured.
- Three redirect sources meeting in one cycle are not seen on the trace,
  which shows only the winner. They are counted by a module bound into the
  pipeline (cover point `arb_three_sources`), and the test-level checks of
  who wins take the due P2, P3 and P4 requests from the predictor model.
- Mutant m017 (FTQ prefetch pointer) is killed only by an FTQ assertion,
  not by a check at the ports. Mutant m039, which never holds the micro-op
  cache fill after a flush, is likewise killed only by two assertions of
  `dif_fetch_control`, and m052 only by the queue's `BusInOrder_A`. Mutant
  m063 falls in the plain form of the prefetch lanes that
  `LanesKeptAsPlain_A` checks against, and is killed only by that
  assertion. Mutants m051 and m064 change no output and are proved
  equivalent by `make mutants` on every run.
- Bare-mode fetch is limited to addresses below 2^48, because the
  predictors and the FTQ keep only bits 47 to 0 of an address. A Bare
  address with bits 63 to 48 set takes an access fault. An indirect jump,
  call or return whose target lies 2^47 or more from its block start,
  which Bare code on both sides of 2^47 can make, is fetched with the
  wrong bits 63 to 48 and costs a back-end redirect every time it runs,
  as under Sv48.
- Three cases of the upper-address rule have no test: a back-end
  redirect to the upper half of Sv39 accepted during the sweep after
  reset, a back end that forms block starts from the bus alone across a
  block with no micro-op (the back-end model takes block starts from the
  trace), and a far indirect target under Bare translation. No test
  reaches three cases of the cold-fetch review either: ITLB port 1 when a
  flush lets a page-crossing block into F1 while F2 waits, a lower buffer
  that fills between an install's way choice and its request, and
  prefetch addresses sent out of the order in which their buffers were
  taken. The lines that a restart queues are checked only at the
  prefetcher's ports, by `prefetch_spec`. The design review table gives
  each.
- The RAM wrappers' registered read row has no reset, so a wrapper's output
  is unknown until its first read.
- The RAM wrappers weigh each macro with a 5 um ring around its outline.
  With the bare outline the micro-op cache and the instruction cache data
  would take narrow macros at about half the area and twelve times the
  count, and with the platform's full 10 um halo the L2 BTB would take
  four 256x256 macros a way in place of sixteen 256x34. Only a layout
  can tell which of these is smaller in the end.
- Loops of 1,023 or more iterations are never predicted by the loop
  predictor.
- Spike is replaced by QEMU for the committed path, because no reachable
  registry serves Spike.
- No test offers a commit or a TLB response while `rst_ni` is low,
  because the models drive every input idle in reset.
- No test sets bits 7 to 3 of `hart_id_i`, which seed the TAGE
  allocation LFSR, because every test takes a hart ID from 0 to 7.
- No test shows that reset clears the instruction cache and the micro-op
  cache, because memory never changes across a reset, so a line kept
  through it would still deliver the right micro-ops.
- `axi_r_ready_o` is checked only in cycles with an R beat.
- `sweep_redirects` sends only targets below 2^47 during the sweep, so
  the upper bits that such a redirect gives the first block (`target_hi`)
  are tested only at zero.
- The reset test `uop_cache_reset` cannot catch a micro-op queue that
  drives the bus in reset, because at the top level nothing reaches the
  queue in reset and the sweep keeps fetch idle afterwards. Only the two
  queue benches check that rule.
- `l2_quiet_loop` requires no L2 writes and no lost reads after warm-up,
  but the earlier L2 rules also settled in that loop, so it fails on them
  only through the predictor model's checks of every update.
- The L2 model sends no error to an error site in the 16 cycles after a
  FENCE.I, because a fill buffer that FENCE.I discards before it sends its
  address cannot be seen at the port, and the predictor model could not
  place such an error.
- A replaced first line of a two-line cached block leaves its second line
  valid in its way, where it blocks the choice of an invalid way until the
  next fill of that start clears it.
- The AXI model tells a prefetch from a demand fill by an event that
  arrives a cycle late, so some prefetches of an error site also get an
  error.
