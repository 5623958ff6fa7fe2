Delivery side
=============

The delivery side (``dif_deliver``) turns the blocks of the fetch side into
micro-ops on the rename bus. A block that hits in the micro-op cache takes
its micro-ops from the lookup and goes to the bus in its F3 cycle. Every
other block is checked against its final prediction in predecode, split
into instructions and decoded, up to six instructions per cycle, and the
decoded block is offered to the micro-op cache as a fill. The micro-op
queue merges both paths in FTQ order and issues up to eight micro-ops per
cycle. The side runs from F3 to F6 and meets the prediction side only
through the ``final_rd``, ``pd_info`` and ``pd_redirect`` channels of
:doc:`units`.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Stage
     - Module
     - Work
   * - F3
     - ``dif_predecode``, ``dif_uop_issue``, ``dif_pd_correct``
     - Holds the block taken from ``fetch_resp``. Waits for its final
       prediction. A block that uses its micro-op cache hit goes to the
       queue, or straight to the bus, from here. Any other block has its
       instruction boundaries found, its branch kinds and direct targets
       decoded, and at most one correction raised.
   * - F4
     - ``dif_aligner``, ``dif_ibuf``
     - Cuts the block at its final end and at its first fetch fault, and
       writes one entry per instruction into the instruction buffer.
   * - F5
     - ``dif_decode``, ``dif_uop_fill``
     - Reads up to six instructions, expands compressed ones
       (``dif_rvc_expand``), decodes them (``dif_decoder``) and builds the
       micro-ops. The fill collectors copy the micro-ops of the blocks they
       track.
   * - F6
     - ``dif_uop_queue``
     - Its output register drives the rename bus.

Each stage passes a block on in the cycle after it receives it when
nothing stalls. On the decode path, a block offered on ``fetch_resp`` in
cycle ``t+2`` after a back-end redirect in ``t`` is predecoded in ``t+3``,
aligned in ``t+4`` and decoded in ``t+5``, and its first micro-op is on the
bus in ``t+6``. A block that hits in the micro-op cache puts its first
micro-op on the bus in ``t+3``. Both hold only when the block's prediction
is final in ``t+3``, which the prediction side guarantees for the first
block after a back-end redirect.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 20 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``fetch_resp_valid_i``, ``fetch_resp_ready_o``, ``fetch_resp_i``
     - in, out, in
     - ``fetch_resp_t``
     - Blocks in FTQ order. Ready is high when F3 is empty or its block
       leaves, and low during reset and in the first cycle after it.
   * - ``flush_i``, ``ftq_head_i``
     - in
     - ``flush_t``
     - Flush of every stage by the rule of :doc:`units`.
   * - ``final_rd_idx_o``, ``final_rd_i``
     - out, in
     - ``ftq_final_t``
     - Index of the block in F3, and its prediction.
   * - ``pd_info_valid_o``, ``pd_info_idx_o``, ``pd_info_o``
     - out
     - ``pd_info_t``
     - One pulse per block, in the cycle after it leaves F3.
   * - ``pd_info_cached_o``
     - out
     - logic
     - Set with ``pd_info_valid_o`` when the block takes the micro-op
       cache path, so that its information comes from its lines.
   * - ``pd_redirect_valid_o``, ``pd_redirect_o``
     - out
     - ``pd_redirect_t``
     - One pulse per corrected block, in the cycle after it leaves F3.
   * - ``uop_valid_o``, ``uop_o``, ``uop_ready_i``
     - out, out, in
     - ``uop_t``
     - Rename bus, see :doc:`interface`.
   * - ``uop_cached_o``
     - out
     - ``[BUS_SLOTS-1:0]``
     - Per bus slot, the micro-op came from the micro-op cache. The top
       level puts it into the trace as ``bus_cached``.
   * - ``uc_fill_valid_o``, ``uc_fill_o``
     - out
     - ``uc_fill_t``
     - Fills for the micro-op cache, see Fills.
   * - ``uc_busy_skip_o``, ``uc_busy_skip_idx_o``
     - out
     - logic, index
     - A block passes to F4 while both fill collectors are busy, so it is
       not filled. The top level puts it into the trace.
   * - ``events_o``
     - out
     - ``perf_events_t``
     - ``bus_stall`` and ``bus_empty``. Every other bit is zero.

Throughput
----------

The instruction buffer holds 24 instructions. The aligner writes a whole
block at once, and it may do so when at most 8 entries remain after the
read of the same cycle, so a block of 16 compressed instructions always
fits. The micro-op queue holds 80 micro-ops behind the bus register and
takes one of two inputs in a cycle: a decode group of up to six micro-ops,
or a cached block of up to 16, which is two groups. Decode takes every
available instruction up to six in a cycle where the queue holds at most
74 micro-ops. A cached block enters in a cycle where the queue's
micro-ops and the block's ``count`` together fit in 80. Both rules use the
queue's count at the start of the cycle, so ``hit_ready_o`` depends only
on that count, ``hit_count_i`` and reset, and never on ``uop_ready_i`` or
the flush. The bus register is refilled in every cycle where it is empty
or rename takes it, first from the queue and then straight from the input
of the same cycle, with up to eight micro-ops, across block boundaries.

On straight-line code of 32-bit instructions from the decode path, with
one block offered per cycle and rename always ready, the buffer never runs
below six entries once it has filled, and the bus carries six micro-ops
per cycle. Fetch is held off through ``fetch_resp_ready_o`` when the
buffer is full.

Decode reads across block ends, so neither the end of a block nor a 32-bit
instruction split across two blocks shortens a group. A group is cut only
in front of an older cached block that waits (see Leaving F3), and lanes
are dropped only behind an illegal instruction of the same block.
Otherwise decode gives fewer than six instructions in a cycle only when
the buffer holds fewer or the queue holds more than 74 micro-ops.

Cached loops
~~~~~~~~~~~~

The micro-op cache supplies at most one block per cycle and the bus takes
at most eight micro-ops, so a loop of cached blocks can keep the bus full
only when its blocks average at least eight and the queue absorbs the
swing between its large and small blocks. The deficit of a run of
consecutive blocks is eight for each block less the run's micro-ops, and
the deficit of a loop is the largest deficit of any of its runs, runs
across the end of the loop included. On a loop whose blocks all hit,
offered one per cycle with rename always ready, the bus carries eight
micro-ops in every cycle from the third pass of the loop on when two
conditions hold:

* the blocks average at least eight micro-ops;
* the deficit of the loop is at most 65.

Let ``Q`` be the number of micro-ops that the queue holds at the start of
a cycle. In a cycle where a block of ``c`` micro-ops enters, the bus
register takes eight when ``Q + c`` is at least eight, and the queue then
holds ``Q + c - 8`` at the end of the cycle. Otherwise the register takes
all of them and the queue runs empty, which raises the level of the queue
for the rest of the loop. After one pass from the first block of more than
eight micro-ops, the queue never runs empty again while no block waits,
because on a loop that averages eight or more no later run can take the
level below the lowest point of the first pass. A block waits only when
``Q + c`` exceeds 80, so the queue holds at least 65 micro-ops then, and
the bus is full in every cycle that the block waits. It enters in the
first cycle where ``Q + c`` is at most 80, one cycle after the queue held
eight micro-ops more, so ``Q + c`` is then at least 73 and the queue holds
at least 65 micro-ops after that cycle. No run that follows takes more
than 65 from it before the next block waits. A loop that averages exactly
eight settles with the queue between 0 and the loop's deficit, so none of
its blocks waits. A loop that averages more fills the queue until blocks
wait, and each wait costs the input a cycle but never the bus.

Beyond the bound the bus can fall short of eight, and the queue still
holds off every block that does not fit and loses or reorders no micro-op.
The queue's testbenches offer the loops below one block per cycle with
rename always ready and require exactly eight micro-ops per cycle over
1,200 cycles after 600 cycles of warm-up, except for the last loop, which
lies beyond the bound.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Block sizes in loop order (micro-ops)
     - Average per block
     - Deficit of the loop
   * - 16, 1
     - 8.50
     - 7
   * - 12, 5
     - 8.50
     - 3
   * - 8, 8
     - 8.00
     - 0
   * - 16, 16, 3, 3
     - 9.50
     - 10
   * - 16, 16, 1, 1
     - 8.50
     - 14
   * - 16, 16, 16, 1, 1, 1
     - 8.50
     - 21
   * - 16, 16, 16, 2, 2, 2, 2
     - 8.00
     - 24
   * - Seven of 16, then eight of 1
     - 8.00
     - 56
   * - Nine of 16, nine of 1, then 6
     - 8.37
     - 65
   * - Fourteen of 16, then sixteen of 1
     - 8.00
     - 112

Storage
~~~~~~~

The instruction buffer stays in flops because its read and write widths
rule out a RAM macro, and it stays below 4,096 bits (24 entries of
``inst_entry_t``). The queue's 80 entries of ``uop_t`` take 23,360 bits,
above the 4,096 bits that the RAM wrapper keeps in flops. They stay in
flops because a cycle writes up to 16 entries and reads eight.

The instruction buffer is built as six banks of four rows, one bank per
decode lane, and entry ``e`` sits in bank ``e mod 6``. The six oldest
entries then lie in six different banks, so a read selects one of four
rows in each bank and rotates the banks into age order. A written block
puts at most three of its entries into any bank. The row and bank
selects of the read are registered together with the head. A flush by
index compares every entry in place and counts the survivors, which is
enough because the dropped entries are always the youngest. The buffer's
behaviour at its ports does not depend on this layout.

The micro-op queue is built in the same way as 16 banks of five rows,
and entry ``m`` sits in bank ``m mod 16``. The up to 16 lanes of a
cycle's input then fall into 16 different banks, so one rotation by the
tail's bank steers them and each bank writes at most one row. The
steered lanes wait one cycle in a write stage of one entry per bank
before they are written, and reads and flushes take an entry from the
stage until then. The eight oldest entries lie in eight different banks,
so each bank reads one of its five rows, with row selects registered
together with the head, and one rotation by the head's bank puts them in
slot order. The queue's behaviour at its ports does not depend on this
layout either.

Instruction boundaries
----------------------

Predecode marks the first parcel of the block as an instruction start,
or the second parcel when the block takes a carry-in. After that, a parcel
is a start when the parcel before it was not, or was a compressed
instruction. Every instruction ends in the block that holds its last
parcel, and parcels after the block's final end offset are dropped.

A block has a carry-out when its final prediction is not taken and a
32-bit instruction starts at its end offset ``E``. The first half is kept,
and the next block takes it as carry-in when it starts at the predicted
target (``start + 2 * (E + 1)``, which is ``start + 32`` for ``E`` of 15).
This includes a restart block, because the successor of an override or a
predecode redirect that leaves a block not taken falls through into the
next block. A back-end redirect clears the carry, so the first block after
it never takes one. The carried instruction then has offset 0
in the new block and a ``pc`` two bytes before its start. The rule for an
end offset below 15 covers a stale BTB end that falls inside an
instruction, so the next block still decodes from a correct boundary.

A carry is produced whatever happens to the block that holds its first
half, so an illegal instruction or fault earlier in that block does not
change how the next block is split. A flush by index clears the carry
when it drops the FTQ entry after the one that produced it, unless it
names the producing block itself. The producing block is not tested
directly because it may already have been committed.

Branch kinds
~~~~~~~~~~~~

Predecode decodes the control transfers itself: JAL, JALR and the
conditional branches, and the compressed C.J, C.BEQZ, C.BNEZ, C.JR and
C.JALR. C.JAL does not exist in RV64, where its encoding is C.ADDIW.
Reserved encodings (C.JR with rs1 x0, JALR with a nonzero ``funct3``,
branches with ``funct3`` 2 or 3) are not branches. The direct target of
JAL, a conditional branch, C.J, C.BEQZ and C.BNEZ is the instruction's
``pc`` plus its immediate.

Conditional branches are ``BR_COND``, and JAL (C.J) is ``BR_CALL`` when rd
is a link register (x1 or x5) and ``BR_JUMP`` otherwise. JALR takes its
kind from the return-address stack hints of *The RISC-V Instruction Set
Manual, Volume I: Unprivileged Architecture*, section 2.5.1 (Unconditional
Jumps). C.JR counts as JALR with rd x0, and C.JALR as JALR with rd x1.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - rd
     - rs1
     - Kind and stack operation
   * - Not a link
     - Not a link
     - ``BR_IJUMP``, none
   * - Not a link
     - Link
     - ``BR_RET``, pop
   * - Link
     - Not a link
     - ``BR_ICALL``, push
   * - Link
     - The same link
     - ``BR_ICALL``, push
   * - Link
     - The other link
     - ``BR_SWAP``, pop then push (a coroutine swap)

These kinds go into the BTB slots and ``pd_info``. Decode gives every
instruction the same kind in the micro-op's ``br_kind``, so the micro-op
cache stores it too.

Corrections
-----------

Predecode checks the final prediction only up to its end offset ``E``
and only before the first instruction that takes a fetch fault. It looks
for three errors and corrects the first in parcel order. Where a missed
jump and a wrong slot fall on the same parcel, the missed jump is taken.
The rule sits in ``dif_pd_correct``, which the micro-op cache path uses
as well. On the cache path the lines hold nothing after a stored illegal
instruction, so a jump there is not corrected, and a slot there makes
delivery decline the hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Corrected prediction
   * - Direct jump or call at ``e <= E`` that is not the predicted taken
       slot with the same kind
     - End ``e``, taken, target the decoded target. Slots before ``e`` are
       kept and the jump takes the next free slot. When both slots lie
       before ``e``, slot 1 is replaced by the jump.
   * - Predicted taken slot of kind conditional, jump or call whose kind
       matches and whose decoded target differs
     - Target replaced, everything else kept.
   * - Slot at ``o <= E`` whose kind differs from the instruction that
       ends at ``o`` (``BR_NONE`` where none ends)
     - The slot is removed and the block runs to the first direct jump or
       call after ``o``, taken with its decoded target, or else to parcel
       15 not taken with target ``start + 32``. The other slot is kept as
       predicted when it is conditional or is the predicted taken slot
       and shows no error of this row itself. A slot that the final
       prediction does not list is not kept. When both slots are wrong,
       both are removed, because a kept taken slot would cut the block
       inside an instruction. When the kept taken slot comes before any
       such jump, the block keeps its end and direction, and its target is
       replaced as in the row above when the decoded target differs.

A corrected block is marked ``SRC_PREDECODE`` in ``btb_src``. Its
correction is registered and presented on ``pd_redirect`` in the cycle
after the block leaves F3, and the block itself carries the corrected
prediction down to the bus. Younger blocks in F1 to F3 are dropped by
the flush that the redirect causes when it wins arbitration.

Training summary
~~~~~~~~~~~~~~~~

``pd_info`` describes the block up to its corrected end. ``inst_end`` and
``br_end`` have a bit at the last parcel of every instruction and every
control transfer, including a carried-in instruction at offset 0.
``call_end`` marks the last parcel of every call and swap, and ``ret_end``
that of every return and swap.
``first`` lists the first two transfers with their kind, offset, size and
direct target (zero for JALR and its compressed forms), and ``more`` is
set when a third one exists. ``pd_info_valid_o`` is held low in a cycle
where ``flush_i`` drops the named block, so an entry that the FTQ frees in
that cycle is never written.

Micro-op cache path
-------------------

A block that arrives with ``uc.hit`` set is checked in F3 once its
prediction is final, with the carry-in that predecode works out for the
block. The hit is used when the lines cover the final end by the rule of
:doc:`fetch` (Use of a hit) and the final prediction shows none of the
three errors of Corrections. A used hit and every hit offered with
``parcels_valid`` clear take the cache path. Every other block takes the
decode path, so a hit that has its bytes and needs a correction is
corrected by predecode as usual.

The errors are found from the lines alone. Every stored micro-op carries
its offset, branch kind and immediate, so the kind and the direct target
(``pc`` plus the immediate) of the instruction that ends at each parcel
are known, and only parcels up to the lines' ``end_offset`` are checked.
The stored kind is the one that predecode gives, a swap included. These
values are worked out from the lookup result in F2 and registered
with the block, so F3 only compares them with the final prediction, as
predecode does with its own decoded values. A block on the cache path is
never seen by predecode, the aligner or decode.

The micro-ops are rebuilt from their stored form. ``pc`` is
``start + 2 * offset`` for a compressed instruction and two bytes less for
a 32-bit one. ``block_last`` is set on the last micro-op delivered, and
``pred_taken`` and ``pred_target`` follow the final prediction as on the
decode path, or the corrected prediction of an early hit. A stored illegal
instruction becomes the ``EXC_ILLEGAL`` micro-op that decode would have
built.

Leaving F3
~~~~~~~~~~

A cached block leaves F3 in one of two ways:

* When F4 and the instruction buffer are empty, so that every older
  micro-op is in the queue, the block enters the queue in its F3 cycle.
  When the bus register and the queue are empty as well, its first eight
  micro-ops are on the bus in that same cycle, unless the flush of that
  cycle drops the block. This is the one case where the bus is not driven
  from a register, because the valid mask follows the final prediction and
  the flush of that cycle.
* Otherwise the block moves into the waiting register, and younger blocks
  follow it into predecode. Decode takes only the instructions older than
  the waiting block, and the block enters the queue in the first cycle in
  which neither F4 nor the head of the instruction buffer holds an older
  block.

The waiting register holds one block. A cached block in F3 stays in F3
while the waiting register is occupied, unless the waiting block leaves in
the same cycle.

The predecode information of a cached block is its stored ``pd_info`` cut
at the end that is delivered. It is written on ``pd_info`` in the cycle the
block enters the queue from F3, or in the cycle after it leaves F3 for the
waiting register. Either way it is written no later than the cycle in
which the block's first micro-op is on the bus, and never in the same
cycle as the predecode information of a decode-path block.

A cached block that ends not taken at the lines' ``end_offset`` with a
``carry_out`` hands that parcel to predecode as the carry for the block at
its target, so a successor on the decode path is aligned as usual.

Early hits
~~~~~~~~~~

The first block after a back-end redirect can be offered with its lookup
and without its bytes (an early hit), so it cannot go through predecode.
When its lines do not cover its final end, or its final prediction shows
one of the three errors, delivery corrects it from the lines by
predecode's rule, limited to the parcels up to the lines' ``end_offset``:

* A direct jump or call at or before both ends that is not the predicted
  taken slot with the same kind ends the block there, taken, with its
  stored target.
* A predicted taken slot whose stored direct target differs gets the
  stored target.
* A slot whose kind differs from the stored instruction that ends at its
  offset is removed as the Corrections table says.

When the block then still ends past the lines, or at a parcel where no
stored instruction ends, it ends at the first stored direct jump or call
after that parcel, taken with its stored target. When there is none, it
is cut at ``end_offset``, not taken, with its target at the next parcel.
Either way every slot that is taken or lies past ``end_offset`` is
removed, and the jump takes the next free slot (slot 1 when both are
held). A corrected early hit is marked ``SRC_PREDECODE``.

The same correction applies to that block when it hits with its bytes,
its final prediction shows one of the three errors, and the lines cover
the corrected end. Its micro-ops then reach the bus in F3 as those of an
early hit do. Delivery marks the block as the first one it takes after
reset or after a flush with ``all`` set, and a flush without ``all`` that
comes before the block clears the mark. Any other hit with its bytes that
needs a correction goes through predecode.

The micro-ops of an early hit carry the corrected prediction in
``pred_taken``, ``pred_target`` and ``block_last``, so no micro-op's
prediction changes after it is on the bus. The correction is presented on
``pd_redirect`` in the cycle after the block leaves F3. Note that this is
one cycle after the block's first micro-ops are on the bus when the block
goes straight to the bus, while a correction made by predecode always comes
before the block's micro-ops.

Fills
-----

Two collectors in ``dif_uop_fill`` build fills from the decode path. A
collector is started when a block passes from F3 to F4 and a collector is
free, and skips the block when it has ``uc.no_fill`` set, holds no
instruction, or takes a carry-in and starts on a page boundary. The
collector keeps the block's start, carry-in flag, ``ppn_lo``, end offset
and carry-out, takes the block's ``pd_info`` in the next cycle, and copies
its micro-ops in order as decode produces them. When the block's last
micro-op leaves decode, the block is offered on ``uc_fill`` in the next
cycle, unless one of its micro-ops has a fetch fault. When both collectors
finish in one cycle, the second waits one cycle. A block that the flush
drops is dropped by its collector, and a flush with ``all`` set empties
both. A block whose hit was used never reaches a collector.

Exceptions
----------

Predecode treats every parcel in a faulting part as zero. A fetch fault
then always shows as the first instruction whose last parcel is zero and
faulting. That instruction becomes an exception micro-op with the part's
cause, and the block ends there. Its ``tval`` is the address of that last
parcel, which is the instruction's own address for a compressed or
undelimited one and the address of the second half for a 32-bit one
whose first half was fetched. The results for the cases that verification
needs are these.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - ``offset``
     - ``pc``
     - ``exc_tval``
   * - Instruction starting at parcel ``p`` in a faulting part
     - ``p``
     - ``start + 2p``
     - ``start + 2p``
   * - 32-bit instruction at parcels ``split-1`` and ``split`` with the
       second part faulting
     - ``split``
     - ``start + 2*split - 2``
     - ``start + 2*split``
   * - Carried instruction whose second half faults in the new block
     - 0
     - ``start - 2``
     - ``start``
   * - 32-bit instruction at parcel 15 in a faulting part
     - 15, in its own block
     - ``start + 30``
     - ``start + 30``

The last case follows from the zeroed parcel, which reads as a compressed
instruction, so no carry-out is produced. ``raw`` holds the fetched bits
and zero for the faulting ones, and ``rvc`` follows the zeroed encoding.
``start`` in the table is the 64-bit block start, whose bits 63 to 48 are
``start_hi``, and ``tval`` is the 64-bit sum, so a carry or borrow out of
bit 47 reaches its upper bits.

An illegal encoding found in F5 becomes an ``EXC_ILLEGAL`` micro-op with the
encoding in ``tval``. Decode drops the later instructions of the same
block, also those that reach it in later cycles, until the block's last
entry has passed. A fetch fault takes precedence over an illegal encoding
in the same instruction.

Flushes and reset
-----------------

Every stage applies ``flush_i`` at the end of the cycle: F3, the waiting
register, F4, the instruction buffer, decode's drop state, the fill
collectors, the queue and the bus register drop every block that the rule
of :doc:`units` selects, and a block offered on ``fetch_resp`` in the same
cycle is dropped by the same rule.
A flush with ``all`` set also withdraws the group on the bus. Because
blocks move through the side in FTQ order and only final blocks pass F3,
a flush by index never reaches past F3 in normal operation, but every
stage still applies it.

Ages are taken against ``ftq_head_i``, so a block whose entry has been
freed would read as the youngest one. The delivery side therefore relies
on the FTQ keeping every block that it still holds. This holds in normal
operation because a block leaves the FTQ only after all of its micro-ops
have reached the bus. A block cut by an illegal instruction is the only
case where entries of a block can outlast its last micro-op, since its
later instructions may still wait in the instruction buffer to be dropped.
Such a block is committed only after the back end's redirect for the
illegal instruction, and that redirect flushes everything.

Every register is reset by ``rst_ni``. While it is low, and in the first
cycle after it rises, ``fetch_resp_ready_o`` is low, and no valid output is
high. The micro-op queue keeps the rename bus empty in these cycles by
itself and takes no cached block then, whatever the issue stage offers.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Checked
   * - ``dif_predecode``
     - The F3 block is held until it leaves or is dropped. A final
       prediction does not change while F3 waits. Corrected slots stay
       ordered. A correction always comes with training data.
   * - ``dif_aligner``
     - The F4 block is held while the buffer is full. Exactly one entry of
       a written block is marked last. A carry-in always gives an entry at
       offset 0.
   * - ``dif_ibuf``
     - Count and head in range, registered read selects that match the
       head, no overflow, reads only of available entries, a flush drops
       only a suffix, a write keeps every entry.
   * - ``dif_decode``
     - Decode takes entries only while the queue has room, and a dropped
       block's later entries belong to that block.
   * - ``dif_pd_correct``
     - Corrected slots stay ordered, and a corrected taken block ends at
       its taken slot.
   * - ``dif_uop_issue``
     - A cached block leaves F3 only when final. The waiting register
       holds its block until it leaves or is dropped. The delivered mask
       is contiguous and not empty. Predecode information is written once.
       A delivered block ends where its lines cover it, a taken one at a
       stored transfer, and a block without a correction keeps its final
       prediction.
   * - ``dif_uop_fill``
     - A fill has its predecode information and 1 to 16 micro-ops, and two
       collectors never track one block.
   * - ``dif_uop_queue``
     - No overflow, a head within the 80 entries, row selects that match
       the head, bus reads that return the oldest entries, writes only
       into free entries, decode input only while ready, a cached block's
       lanes within its ``count``, one input per cycle, contiguous input
       lanes, a flush that drops only the young end and, when it drops the
       whole bus group, every younger micro-op, an empty queue behind an
       empty bus register, an empty bus in the first cycle after reset,
       valid slots contiguous from slot 0 and in FTQ order, and the group
       and its payload held while rename is not ready.
   * - ``dif_path_merge``
     - The two paths never write ``pd_info`` or ``pd_redirect`` in the same
       cycle.
