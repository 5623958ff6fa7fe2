Design
======

Drayton-IFU is a decoupled front end for a 64-bit RISC-V core. A
prediction pipeline produces one fetch block per cycle into the fetch
target queue (FTQ). A fetch pipeline takes the blocks from the FTQ in order
and turns each one into micro-ops, through the instruction cache,
predecode and decode, or from the micro-op cache. A micro-op queue
drives the eight-slot bus to rename. The back end commits one block per
cycle back into the FTQ, which trains the predictors, and redirects fetch
when it finds a misprediction, an exception or a fence.

The block runs on one clock, ``clk_i``, at 384 MHz (2.60 ns) and has one
active-low asynchronous reset, ``rst_ni``. Virtual addresses are 48 bits
and physical addresses 56 bits. What you see at the ports is specified in
:doc:`interface`, the channels between the three sides in :doc:`units`,
the prediction rules in :doc:`predictors` and the redirect costs in
:doc:`costs`.

.. code-block:: text

                  redirect   commit
                     |         |
   +-----------------v---------v--------------------------+
   | dif_predict                                          |
   |   P1 L0 BTB -> P2 L1 BTB, T0 -> P3 -> P4            |
   |   FTQ (65 entries) <-> training                      |
   +----+-------------------------^-----------------^-----+
        | fetch_req, flush        | final_rd,       | pd_redirect
        v                         | pd_info         |
   +----+-------------------+  +--+-----------------+-----+
   | dif_fetch              |  | dif_deliver              |
   |  F1 ITLB, arrays       |->|  F3 predecode            |
   |  F2 tags, way select   |  |  F4 aligner, buffer      |
   |  fills, prefetch       |  |  F5 decode (6 lanes)     |
   +----+---------------^---+  |  F6 micro-op queue       |
        | AXI4, TLB     |      +-----------+--------------+
        v               |                  v
      L2, walker -------+            rename bus (8 slots)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Unit
     - Modules
   * - Prediction control, fetch address generation
     - ``dif_predict``, ``dif_bpu``, ``dif_bpu_late``, ``dif_bpu_repair``, ``dif_fag``,
       ``dif_sweep_limit``, ``dif_predict_trace``
   * - L0, L1 and L2 BTB
     - ``dif_l0_btb``, ``dif_btb_l1``, ``dif_btb_l2``
   * - Bimodal table T0, TAGE T1 to T8
     - ``dif_bimodal``, ``dif_tage``, ``dif_tage_train``
   * - Statistical corrector
     - ``dif_sc``, ``dif_sc_train``
   * - Loop predictor
     - ``dif_loop_pred``
   * - ITTAGE
     - ``dif_ittage``, ``dif_ittage_train``
   * - Return stack, history manager, repair checkpoint
     - ``dif_ras``, ``dif_hist``, ``dif_ckpt_keep``
   * - Training of the BTBs and T0
     - ``dif_bpu_train``
   * - Fetch target queue
     - ``dif_ftq``
   * - Fetch pipeline, ITLB
     - ``dif_fetch``, ``dif_fetch_control``, ``dif_itlb``
   * - Instruction cache, fills, prefetch
     - ``dif_icache``, ``dif_icache_fill``, ``dif_prefetch``
   * - Micro-op cache
     - ``dif_uop_cache``, ``dif_uop_cache_fill``
   * - Predecode, aligner, instruction buffer
     - ``dif_deliver``, ``dif_predecode``, ``dif_pd_correct``, ``dif_aligner``, ``dif_ibuf``
   * - Decode
     - ``dif_decode``, ``dif_rvc_expand``, ``dif_decoder``
   * - Micro-op cache path and fills
     - ``dif_uop_issue``, ``dif_uop_fill``, ``dif_path_merge``
   * - Micro-op queue
     - ``dif_uop_queue``
   * - Top level, redirect accept, event merge
     - ``dif_ifu_top``, ``dif_side_join``
   * - RAM wrappers
     - ``dif_ram_1r1w``, ``dif_ram_1rw``

Prediction pipeline
-------------------

Every cycle P1 picks the start of the next block and looks it up in the
32-entry L0 BTB, whose hit gives the block's slots, directions and target
in the same cycle. P1 also addresses the predictor RAMs and allocates the
block's FTQ entry. A taken branch that hits in the L0 BTB therefore starts
its target in P1 of the next cycle, with no bubble.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P1
     - Next-address mux, L0 lookup, history and return-stack update from
       the L0 guess, a return's target from the stack, predictor hashes
       and RAM addresses, FTQ entry and checkpoint written.
   * - P2
     - L1 BTB, T0 and TAGE results, ITTAGE target prepared, corrector
       partial sums and loop lookup registered, L2 result registered.
       Override registered, and taken in the next cycle at 1 bubble. FTQ
       entry rewritten.
   * - P3
     - Corrector and loop decisions, ITTAGE target selected, trackers
       updated and their checkpoint written. Final for every block that
       does not use the L2. Override registered, and taken in the next
       cycle at 2 bubbles.
   * - P4
     - Prediction from the registered L2 entry for a block that missed the
       L1 BTB and hit the L2, final. Override at 3 bubbles.

An override squashes the younger blocks, rewrites the block's FTQ entry
and runs P1 for the corrected successor. It first restores the history
from the block's checkpoint and applies the later stage's outcome. The
return stack is restored from the same checkpoint in the same cycle.

P3 is built to only compare and select values that P2 registered. This
keeps a block's micro-ops from reaching rename with a prediction that a
later stage changes, because each block can be issued in its P3 cycle.

Fetch target queue
------------------

The FTQ has 65 entries, 64 for blocks in flight and one spare. Each entry
holds the block's prediction, a flag set once the prediction is final, the
branch information that predecode writes, and the metadata that training
needs (the values read at prediction), and the block's history checkpoint
for repair.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Pointer
     - Moves
   * - Allocation
     - One entry per block in P1. A block is allocated normally only while
       two entries are free, so the first block after a redirect always
       finds one.
   * - Fetch
     - One block per accepted fetch request. A block is offered in its P1
       cycle when no older block waits.
   * - Prefetch
     - Ahead of fetch, pulled back to the block after the fetch pointer
       by each winner.
   * - Head
     - One committed block per cycle, into training.

A redirect reads the named entry in its own cycle, cuts that block by its
cause and frees all younger entries. Assertions check that each entry is
committed or flushed once and only once.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Stage
     - Decode path
     - Micro-op cache path
   * - F1
     - Block from the FTQ or from P1. ITLB lookup for one or two pages.
       Cache arrays addressed.
     - Same, with the micro-op cache RAMs of every way read at the
       block's set.
   * - F2
     - Tag compare for one or two lines, way select, 32 bytes aligned to
       the block start.
     - Tag compare, way select of one or two lines and mask of the
       covered end offsets. The page compare gates the hit record. Up to
       16 micro-ops offered to delivery.
   * - F3
     - Predecode, once the block's prediction is final.
     - On the bus under P3's selection.
   * - F4
     - Aligner and instruction buffer.
     -
   * - F5
     - Decode, up to six instructions.
     -
   * - F6
     - Micro-op queue drives the bus.
     -

A back-end redirect accepted in cycle t runs P1 and F1 for its target in
t+1, and puts the first micro-op on the bus in t+6 from the instruction
cache when the ITLB and cache hit, or in t+3 when the block hits in the
micro-op cache. Nothing else may use an array in the first cycle after a
redirect.

Instruction cache and ITLB
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache holds 32 KiB in 64 sets of 8 ways with 64-byte lines. It is
virtually indexed and physically tagged, and a way is 4 KiB, so no aliasing
can occur. The data arrays are split by half-line parity and the tag
arrays by set parity, so the two half lines of any block are read in one
cycle. The data arrays are single-port RAMs. The tags of a bank share one
two-port RAM whose rows hold all eight ways, and an install writes its
way's tag through the bit mask. Valid bits and pseudo-LRU state are flops.
A lookup reads only the rows that its block needs and the arrays do not
still hold from their last read, so on straight code a block reads one
data bank and the tags once a line.

Ten fill buffers, each with its own AXI ID, fetch lines as two-beat bursts.
A miss merges into a fill already open for its line. Responses may return
in any order with interleaved beats. A fill writes each half line in a
cycle in which fetch does not read its bank, or takes the arrays after
waiting 4 cycles. The prefetcher walks the FTQ ahead of fetch and probes
the tags in cycles in which fetch does not read them, or after waiting 8
cycles, translating through the ITLB's second port. It prefetches the
lines of each block and, after a restart, the three lines that follow the
new target's block, and keeps two fill buffers free for demand misses.

The ITLB holds 48 entries in flops for pages of 4 KiB to 512 GiB, with
ASIDs and global bits. It translates in S and U mode under Sv39 or Sv48 and
checks execute and user permission. A miss sends one request to the
core's shared TLB, and the fetch waits for the response.

Predecode and decode
~~~~~~~~~~~~~~~~~~~~

Predecode finds the instruction boundaries from the block start and any
carried parcel, with the kind and direct target of each branch. Once the
block is final, it corrects a missed direct jump or call, a predicted
branch where there is none, and a wrong direct target, by a redirect from
the block's FTQ entry. Other mispredictions are left to the back end.
Predecode also writes the block's branch positions and kinds into the FTQ
for training.

The aligner joins a parcel carried from one block to the next sequential
block, whatever line or page that block is in. The instruction buffer
holds 24 instructions in six banks of four rows, one bank per decode lane,
so the six oldest entries always lie in different banks. Decode takes up
to six instructions per cycle from it, expands compressed instructions and
decodes all of RV64GC. Illegal encodings and
fetch faults become exception micro-ops.

The micro-op queue holds 80 micro-ops in FTQ order, in 16 banks of five
rows, and takes either a decode group or a cached block of up to 16
micro-ops per cycle. A cached block enters while the queue and its own
micro-ops fit, and that depth keeps the bus full on cached loops within
the bound that :doc:`deliver` gives (Throughput). Its output
register drives the bus and is refilled with up to eight micro-ops
whenever it is empty or rename takes it, first from the queue and then
straight from the input, across block boundaries. A cached block that
finds the queue and the bus empty is shown on the bus in its F3 cycle.
Rename takes a whole group at once, and a group waits unchanged while
``uop_ready_i`` is low.

Micro-op cache
~~~~~~~~~~~~~~

The micro-op cache holds 512 lines of eight micro-ops, in 64 sets of 8
ways, keyed by block start. A block of more than eight micro-ops takes two
lines of one set, which are read together. A line's tag holds the block
start, the carry-in flag, the line number, the physical page number and
the end offset through which the block was decoded. The lines sit in one
single-port RAM per way, tag and micro-ops in the same row, and the valid
bits are flops.

Every block looks up the cache in F1 beside the instruction cache. In F2
the tag, line number and physical page are compared, the hitting ways
selected, and the end offsets that the lines cover are worked out. A hit
needs the physical page to match the ITLB result, or the block start's
own page when fetch does not translate, and the lines to cover the
block's final end, which delivery checks under the final prediction. The
first block after a back-end redirect is offered on a hit without waiting
for the instruction cache, so its micro-ops can reach the bus in t+3.

Lines hold no prediction, which comes from the FTQ. They do keep the
block's branch positions and kinds, which delivery writes to the FTQ on
each hit for repair and training, and the first parcel of an instruction
that the block leaves unfinished, for the aligner of a carry-in successor
that misses. Delivery fills a block's lines after decoding it, except for
these blocks, which are never cached:

* a block that crosses a page,
* a carry-in block that starts on a page boundary, because its carried
  parcel lies in a page that the tag does not name,
* a block that holds a page-fault or access-fault micro-op.

A waiting fill takes the arrays from the next lookup, except from the
first block after a redirect, and that block goes through decode without
being filled again. A fill replaces any copy of its block start in the
set, whatever its page, so a block is never cached twice. FENCE.I and
SFENCE.VMA clear the cache and cancel pending fills. The exact rules are
in :doc:`fetch`.

Training
--------

Training takes one committed block per cycle and never stalls prediction.
It builds the block's BTB entry from the predecode information and the
commit outcome, and computes each counter update from the values recorded
at prediction. Its own recent writes are forwarded to later updates of the
same entry. A training write is seen by all predictions whose P1 is three
cycles or more after the commit. After reset a sweep writes every
predictor table to its reset value before the first prediction.

Flow control
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Path
     - Rule
   * - Redirect port
     - Valid and ready. Ready is low only in reset and while all 65 FTQ
       entries are held and the redirect names the youngest.
   * - Commit port
     - Always taken, one block per cycle.
   * - Prediction to fetch
     - Valid and ready per block, in FTQ order. P1 waits while fewer than
       two FTQ entries are free.
   * - Fetch to delivery
     - Valid and ready per block. A block waits in F2 while a fill or a
       translation that it needs is pending.
   * - Delivery to rename
     - Valid per slot, one ready for the group.
   * - AXI4 and TLB
     - Read data is always accepted. One TLB request is outstanding at a
       time.

Ordering
--------

Blocks keep FTQ order through all stages, on both paths. When back-end
redirects, predecode redirects and overrides meet in one cycle, an
accepted back-end redirect always wins, and a predecode redirect wins over
an override. No age compare is needed, because a block reaches rename only
once its prediction is final, so this fixed order always picks the oldest
instruction. A winner flushes everything younger than itself on all sides in
the same cycle. A back-end redirect flushes the whole fetch side.

Fences and errors
-----------------

FENCE.I and SFENCE.VMA arrive as redirects. FENCE.I clears all valid bits
of the instruction cache in one cycle. Each open fill buffer then discards
its line, takes no more merges and is freed after its last beat, so a new
miss to that line gets its own buffer and ID. SFENCE.VMA invalidates the
ITLB entries that its operands select, and a TLB response to a request
made before it serves the waiting fetch without being installed.

Fetch faults become exception micro-ops with the cause and ``tval`` given
in :doc:`interface`. A fault in the second line or page of a block matters
only to the instructions that use its bytes. An AXI error response on a
prefetch that no demand joined is dropped. A redirect that names an entry
the FTQ does not hold while it holds some, and a commit that names any
entry other than the oldest, are protocol errors, which an assertion
reports and the block ignores. A redirect into an empty FTQ restarts
fetch at its target.

While ``rst_ni`` is low each control register is reset and no port
accepts or offers a transfer. After reset the predictor sweep runs, and
fetch starts at the reset vector when it ends, or at the target of a
redirect accepted during the sweep.

Physical design
---------------

RAMs over 4,096 bits go through ``dif_ram_1r1w`` and ``dif_ram_1rw``,
which map them to the ASAP7 fakeregfile (1R1W with a bit mask) and fakeram
(single port) macros. Smaller arrays stay in flops. Either way the
wrappers behave alike, as the table shows, so a unit never depends on
which macro holds its table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - Read
     - ``dif_ram_1r1w`` reads when ``rd_en_i`` is high, ``dif_ram_1rw``
       when ``en_i`` is high and ``we_i`` low. The word appears on the
       data output in the next cycle and stays there until the cycle after
       the next read.
   * - Write
     - ``dif_ram_1r1w`` writes the bits of ``wr_data_i`` that are set in
       ``wr_mask_i`` and keeps the others. ``dif_ram_1rw`` writes the
       whole word when ``en_i`` and ``we_i`` are high. A write never
       changes the word held on the data output.
   * - Read and write of one address in one cycle (``dif_ram_1r1w``)
     - The read returns the word from before the write.
   * - Address at or past ``DEPTH``
     - Not allowed, and flagged by an assertion.

Each wrapper chooses its macro and arrangement from ``DEPTH`` and
``WIDTH`` when it is elaborated. It charges every macro the area of its
LEF outline grown by 5 um on each side, and every flop bit the area of
one flip-flop, and takes the arrangement with the least area, then the
one with the fewest macros. The 5 um ring is half the placement halo of
the ASAP7 platform, because neighbouring macros share the channel between
them. Without it narrow macros would win at many times the count (61
macros of 64x21 in place of five of 64x256 for a way of the micro-op
cache). ``dif_ram_1r1w`` does not use ``fakeregfile_128x64``, whose M4
power stripes lie 0.048 um from its pin edge. The corrector and TAGE
layouts with 4 and 40 of them ended detailed routing with spacing
violations at that edge, and with ``fakeregfile_64x64`` in their place
both route clean.

``dif_ram_1r1w`` packs narrow tables several rows to a macro word. With
``K`` rows to a word (a power of two, up to 64), row ``a`` is held in
word ``a / K`` at lane ``a % K``. A write is placed in its lane and its
bit mask keeps the other lanes, and the read lane is selected by the
registered low address bits. A read and a write of two rows of one word
in the same cycle both take effect, and the read returns the word from
before the write. ``dif_ram_1rw`` never packs rows, because the
single-port macros have no write mask.

Words past the last full row of macros are kept in flops inside the
wrapper when they hold at most 4,096 bits and take less area than
another row of macros, so the spare FTQ entry (entry 64 of 65) does not
cost a row of macros. The flops behave as the table above says.

Every group of output bits as wide as one macro has its own copy of the
read valid and read row registers. The copies carry the ``keep``
attribute, so that synthesis does not merge them into one register that
drives the hold multiplexer of every table.

The tables of the design map as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 16 22 12 20

   * - Table
     - Rows and bits
     - Macro
     - Rows a word
     - Macros
   * - Bimodal T0
     - 4,096 x 4
     - fakeregfile_64x64
     - 16
     - 4
   * - TAGE, each of 8 tables
     - 512 x 68
     - fakeregfile_64x64
     - 8
     - 9
   * - ITTAGE base
     - 512 x 26
     - fakeregfile_64x64
     - 2
     - 4
   * - ITTAGE, each of 6 tagged tables
     - 512 x 36 to 38
     - fakeregfile_64x64
     - 8
     - 5
   * - L1 BTB, each of 4 ways in three RAMs
     - 256 x 45, 45 and 44
     - fakeregfile_64x64
     - 4
     - 3 each, 9 a way
   * - Corrector, each of 4 tables
     - 512 x 12
     - fakeregfile_64x64
     - 4
     - 2
   * - FTQ, 5 arrays of 118 to 806 bits
     - 65 x 1,635 in all
     - fakeregfile_64x64
     - 1
     - 27, and entry 64 in flops
   * - L2 BTB, each of 8 ways
     - 1,024 x 136
     - fakeram7_256x34
     - 1
     - 16
   * - Instruction cache tags, each of 2 banks
     - 32 x 352
     - fakeregfile_32x46
     - 1
     - 8
   * - Instruction cache data, each of 16
     - 64 x 256
     - fakeram7_64x256
     - 1
     - 1
   * - Micro-op cache lines, each of 8 ways
     - 64 x 1,280
     - fakeram7_64x256
     - 1
     - 5

Each L1 BTB way is split by bit range into three RAMs of three macros,
and each RAM has its own copy of the sweep request in a register with the
``keep`` attribute. The copies keep the write address of every RAM
apart, and with it the write mask of each lane, which then reaches at most
two macros. With one shared sweep select, synthesis merged the mask of
each lane into a single net to 536 mask pins of all 36 macros, which
timing repair did not split. Because the request is registered, each L1
row is written one cycle after ``sweep_i`` names it. The L1 rows are swept
in the first 256 of the 4,096 sweep cycles, and the delay is not seen at
any port.

The tightest paths are the P1 loop (address, L0 compare, next address),
P2 (RAM output to override), F2 of the micro-op cache and the P3 selection
of the bus group. The back-end redirect port reaches the arbitration, the
FTQ's cut and the flush in the cycle it is accepted, and is kept off the
paths in the table below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Path
     - How the redirect port is kept off it
   * - FTQ allocation index, free count and fetch request
     - They follow the override that is due unless a back-end redirect
       wins. Such a win allocates nothing, and its flush drops the fetch
       request, so their value does not matter in its cycle.
   * - Final prediction read by predecode and the micro-op cache path
     - P3 and P4 write the FTQ unless a registered P3 or P4 override
       frees the block. When a back-end or predecode redirect frees it,
       the write lands in a freed entry, and the same flush drops the
       block's F3 stage.
   * - Checkpoint read for the P2 block
     - It is addressed from a reset copy of the P2 index, which drives
       nothing else.
   * - Instruction cache enables and addresses, fill installs and the
       fill unit's next install
     - Fetch grants its arrays by the flush of predecode and the overrides
       alone. A back-end flush drops both the F1 request and the F2 block,
       so a lookup in its cycle is only lost, and the flush gates the probe
       grant last.
   * - Prefetch queue
     - The lines of a cycle are placed from the F1 read formed without the
       flush, and the flush only clears the queue's registers.
   * - Micro-op queue storage
     - The input lanes are written one cycle after they arrive, from a
       registered write stage that reads and flushes see. Decode lanes are
       ranked by their valid bits, and the flush then drops the young end.

A cached block that goes straight to the bus writes its predecode
information into the FTQ in its F3 cycle, because a back-end redirect in the
next cycle looks up the calls and returns of that information. Its path
therefore runs from the FTQ's final read through the issue stage and back
into the FTQ. The issue stage keeps the final prediction off most of it.
Every value that depends only on the corrected end (the cut end, the lane
mask, the training mask and the carry) is tabulated by end from the F3
registers, so the corrected end only selects a row. The corrected
prediction is taken straight from the correction, which returns the
prediction unchanged when it finds no error, and the training data is
selected by the registered valid of the waiting block. The lane targets are
added in F2 by a carry-select sum and placed at their parcels in F3.

``make synth`` synthesizes the whole design and gives two figures: the
slack by ideal clocks, with every net unbuffered, and an estimate of the
layout with wires, clock tree and port buffers. On the current design the
worst slack is -525 ps by ideal clocks, from the P4 override register of
``dif_bpu`` to the rename bus (``uop_o``). The estimate misses the clock
by 173 ps, from the predecode F3 registers to the rename bus. The FTQ
computes its sent and ahead counts and its fetch and prefetch pointers
both for a taken and for a refused fetch request, and the fetch ready
only selects between them, because the ready arrives late from the F2
response. The
table gives the paths as measured before the RAM wrappers weighed macro
area and the cache tags moved into macros, when the worst slack was
-1,330 ps and the estimate missed by 616 ps. The estimate lists only the four
latest paths of each kind (port to port, port to register, register to
port and register to register), and a path that it does not list is
marked as not among the worst. While the clock is missed, synthesis aims
at the period it can reach, so a path other than the worst can move by a
few hundred picoseconds after a small change elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Path
     - Ideal clocks (ps)
     - Layout estimate (ps)
   * - P4 index through the final read's bypass to the FTQ's call and
       return masks, which the predecode information write drives
       unbuffered
     - -1,330
     - not among the worst
   * - F3 block, or the P3 and P4 bypass of the final read, through the
       coverage check to the bus valid mask and ``bus_stall``
     - -904
     - -616
   * - The same to the FTQ's prefetch pointer
     - -1,174
     - -474
   * - Redirect port to ``block_predicted`` and ``l2_read_lost``
     - not measured
     - -321
   * - Redirect port to the FTQ's back-end cut of the named entry
     - not measured
     - -252
   * - Redirect port to the checkpoint macros' read enables, through the
       read address that drives 37 loads
     - -1,009
     - not among the worst
   * - Redirect port to the bus valid mask
     - -169
     - not among the worst
   * - Redirect port to the prefetch counters
     - +428
     - not among the worst

The layout is built unit by
unit (``make pnr``), from one configuration and one SDC, on the leaf
modules of prediction, fetch and delivery, each with the macros of its
own tables. A unit sees its neighbours only through the port budgets of
the SDC. Each port is given a quarter of the period outside the unit,
except on the P1 loop and the P2 reads, whose period is split between the
RAM unit or the L0 BTB and ``dif_bpu``. On the P2 reads the FTQ keeps a
quarter of the period at its write port, and each RAM unit gets the share
that its own read path needs, as the table shows. ``dif_bpu`` has the rest.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - P2 ports of ``dif_bpu``
     - RAM unit
     - ``dif_bpu``
     - FTQ write
   * - ``l1_lines_i``, ``l1_valid_i`` (L1 BTB)
     - 47%
     - 28%
     - 25%
   * - ``tage_taken_i``, ``tage_dir_src_i`` (TAGE)
     - 56%
     - 19%
     - 25%
   * - Bimodal counters, corrector sums and the TAGE metadata
     - 60%
     - 15%
     - 25%

``dif_predict``, ``dif_fetch``,
``dif_deliver`` and ``dif_ifu_top`` only connect their units. The F1 and
F2 control of fetch sits in ``dif_fetch_control``, which is placed on a
die at 10% utilization in place of 30% because its 7,988 port bits need
the longer edge. The gates that join the other units sit in the leaf
units ``dif_ckpt_keep``, ``dif_sweep_limit``, ``dif_path_merge`` and
``dif_side_join``. All five are laid out like the others. Their paths
mostly run from port to port into a neighbour, and they keep the quarter
of the period on each side, so the whole path is timed only by
``make synth``.

All 33 units of ``make pnr`` meet both corners and route with no
violation. ``dif_bpu`` has the least setup slack at the slow corner,
13.2 ps, on its P2 paths, and forms its P2 prediction for each outcome of
TAGE's directions before they arrive so that they select it last. The
five units that took the logic of the parents meet both corners in
``make pnr``. The closest is ``dif_fetch_control``, at +207.7 ps of setup
slack at WC, and ``make equiv`` proves all five equal to their RTL.

The micro-op cache selects its lines in F2 by tag from the way RAMs alone,
and the physical page compare only gates the hit record at its end,
because the ITLB result reaches the unit late in F2. Its worst path runs
from ``cmp_ppn_i`` through the compare and the fan-out of that gate to
``rec_o``, port to port against a quarter of the period on each side. It
meets the slow corner with 58.2 ps to spare in ``make pnr``, where the
earlier lookup, with the page compare in front of the way select, missed
by 125.5 ps.

The P2 override also loads the next start of P1 in the same cycle, a path
that no unit layout times across the RAM units. The override's target and
decision drive only the last select of that register (``u_fag.start_q``).
