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
  |  P1 L0 BTB (32) -> P2 L1 BTB (1K), T0 (8K) -> P3 -> P4     |
  |  FTQ (64 + 1 entries) -> training, one block per cycle     |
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
  fetch target queue with prediction metadata for every block.
- Unaligned 32-byte fetch blocks with up to two branch slots each, so the
  target of every redirect is fetched whole in the first block.
- 32-entry fully associative L0 BTB with a zero-bubble taken branch, and a
  1,024-entry 4-way L1 BTB with an 8,192-counter bimodal table that
  override in P2 at one bubble.
- Training of one committed block per cycle that never stalls prediction,
  with forwarding of its own recent writes.
- 32 KiB 8-way virtually indexed, physically tagged instruction cache with
  ten outstanding fills on AXI4, fetch-directed prefetch and a 48-entry
  ITLB for Sv39 and Sv48 with ASIDs.
- Predecode that repairs missed direct jumps and calls, and decode of six
  RV64GC instructions per cycle with compressed expansion.
- Fixed redirect costs, checked on every event by the testbench: 0
  bubbles for an L0 hit, 1 for a P2 override, and 6 cycles from a back-end
  redirect to the first micro-op from the instruction cache.

The TAGE tagged tables, statistical corrector, loop predictor, ITTAGE,
return stack, history manager, L2 BTB and micro-op cache are specified in
`doc/predictors.rst` and `doc/design.rst` but not built yet.

## Using it

| Command | Does |
|---|---|
| `make lint test elab` | The CI checks: lint of every shipped build, the test list, and the design rule check of the whole design |
| `make test TEST=ftq_flush_storm SEED=17` | One constrained-random test |
| `make test SIM=verilator` | The test list under Verilator |
| `make run PROG=sw/interp_dispatch.c` | Compiles a program, takes its committed path from the ISA simulator and replays it, then prints MPKI by predictor, bubbles by redirect cause and the micro-op cache hit rate |
| `make run PROG=sw/rvc_split.S DUMP=ftq` | As above, and logs every fetch block with its provider, altpred and allocation |
| `make mutants` | Runs the mutant table against its tests |
| `make synth` | Synthesizes the whole design to ASAP7 |
| `.ci/run` | Installs what CI needs and runs the CI checks on a clean clone |

The tools that run each step, and their versions, are listed in
`tools/README.rst`. Spike is not served by any package registry reachable
from the build machines, so QEMU (`qemu-system-riscv64` from Debian's
`qemu-system-misc`) stands in for it: its per-instruction execution log
gives the committed path of `make run`. Programs are compiled with Debian's
`gcc-riscv64-unknown-elf` and `picolibc-riscv64-unknown-elf`.

The specification is in `doc/` (start at `doc/index.rst`), the register
header for software in `include/dif_ifu_events.h`, the RTL and its file
lists in `rtl/`, the testbench and reference models in `dv/`, and the
constraints in `syn/`.

## Measured results

| Result | Target | Measured |
|---|---|---|
| Instructions per cycle, decode path, straight-line code | 6 | not measured yet |
| Micro-ops per cycle, micro-op cache, loop kernels | 8 | not measured yet |
| Micro-op cache hit rate, loop kernels | at least 85% | not measured yet |
| Redirect and override events off their stated cost | 0 | not measured yet |
| MPKI, `sw/interp_dispatch.c` | none | not measured yet |
| Tests passing in `make test` | all | not measured yet |
| Line and branch coverage | 90% | not measured yet |
| Mutants killed | 30, at most 2 waived | not measured yet |
| Worst setup slack at 384 MHz, `make synth` | at least 0 | not measured yet |
| Cell area, `make synth` | none | not measured yet |

## Known issues

- The history manager, TAGE tagged tables, statistical corrector, loop
  predictor, ITTAGE, return stack and L2 BTB are not built yet. The build
  order puts them after the front end runs end to end, so P3 and P4 pass
  the P2 prediction through and no P3 or P4 override occurs.
- The micro-op cache is not built yet, for the same reason. The targets of
  eight micro-ops per cycle, the 85% hit rate and the three-cycle redirect
  from the micro-op cache cannot be measured until it is.
- `hart_id_i` is unused until the TAGE allocation LFSR, which it seeds, is
  built.
- Formal proofs, the coverage run and `make pnr` are not built yet.
- Spike is replaced by QEMU for the committed path, because no reachable
  registry serves Spike.
