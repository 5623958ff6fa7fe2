Delivery side
=============

The delivery side (``dif_deliver``) turns the blocks of the fetch side into
micro-ops on the rename bus. It checks each block against its final
prediction in predecode, splits it into instructions, decodes up to six
instructions per cycle and issues up to eight micro-ops per cycle. It
runs from F3 to F6 and meets the prediction side only through the
``final_rd``, ``pd_info`` and ``pd_redirect`` channels of :doc:`units`.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Stage
     - Module
     - Work
   * - F3
     - ``dif_predecode``
     - Holds the block taken from ``fetch_resp``. Waits for its final
       prediction, finds instruction boundaries, decodes branch kinds and
       direct targets, and raises at most one correction.
   * - F4
     - ``dif_aligner``, ``dif_ibuf``
     - Cuts the block at its final end and at its first fetch fault, and
       writes one entry per instruction into the instruction buffer.
   * - F5
     - ``dif_decode``
     - Reads up to six instructions, expands compressed ones
       (``dif_rvc_expand``), decodes them (``dif_decoder``) and builds the
       micro-ops.
   * - F6
     - ``dif_uop_queue``
     - Its output register drives the rename bus.

Each stage passes a block on in the cycle after it receives it when
nothing stalls. A block offered on ``fetch_resp`` in cycle ``t+2`` after a
back-end redirect in ``t`` is therefore predecoded in ``t+3``, aligned in
``t+4`` and decoded in ``t+5``, and its first micro-op is on the bus in
``t+6``. This holds only when the block's prediction is final in ``t+3``,
which the prediction side guarantees for the first block after a back-end
redirect.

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
   * - ``pd_redirect_valid_o``, ``pd_redirect_o``
     - out
     - ``pd_redirect_t``
     - One pulse per corrected block, in the cycle after it leaves F3.
   * - ``uop_valid_o``, ``uop_o``, ``uop_ready_i``
     - out, out, in
     - ``uop_t``
     - Rename bus, see :doc:`interface`.
   * - ``events_o``
     - out
     - ``perf_events_t``
     - ``bus_stall`` and ``bus_empty``. Every other bit is zero.

Throughput
----------

The instruction buffer holds 24 instructions. The aligner writes a whole
block at once, and it may do so when at most 8 entries remain after the
read of the same cycle, so a block of 16 compressed instructions always
fits. Decode takes every available instruction up to six in a cycle where
the micro-op queue holds at most 6 micro-ops, which leaves room for a full
decode group in its 12 entries. The bus register is refilled in every
cycle where it is empty or rename takes it, first from the queue and then
straight from the decode group, with up to eight micro-ops.

On straight-line code of 32-bit instructions, with one block offered per
cycle and rename always ready, the buffer never runs below six entries
once it has filled, and the bus carries six micro-ops per cycle. Fetch is
held off through ``fetch_resp_ready_o`` when the buffer is full.

Both arrays stay in flops because their read and write widths rule out a
RAM macro, and they stay below 4,096 bits each (24 entries of
``inst_entry_t`` and 12 of ``uop_t``).

The instruction buffer is built as six banks of four rows, one bank per
decode lane, and entry ``e`` sits in bank ``e mod 6``. The six oldest
entries then lie in six different banks, so a read selects one of four
rows in each bank and rotates the banks into age order. A written block
puts at most three of its entries into any bank. The row and bank
selects of the read are registered together with the head. A flush by
index compares every entry in place and counts the survivors, which is
enough because the dropped entries are always the youngest. The buffer's
behaviour at its ports does not depend on this layout.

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

These kinds go into the BTB slots and ``pd_info``. The micro-op's
``br_kind`` follows :doc:`interface`, which reports a swap as
``BR_ICALL``.

Corrections
-----------

Predecode checks the final prediction only up to its end offset ``E``
and only before the first instruction that takes a fetch fault. It looks
for three errors and corrects the first in parcel order. Where a missed
jump and a wrong slot fall on the same parcel, the missed jump is taken.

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
       predicted when it is conditional or is the predicted taken slot,
       and a conditional one past ``E`` is kept as not taken. When the
       kept taken slot comes before any such jump, the block keeps its
       end, direction and target.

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
``tval`` carries the full 64-bit address, with the upper bits taken from
``start_hi``.

An illegal encoding found in F5 becomes an ``EXC_ILLEGAL`` micro-op with the
encoding in ``tval``. Decode drops the later instructions of the same
block, also those that reach it in later cycles, until the block's last
entry has passed. A fetch fault takes precedence over an illegal encoding
in the same instruction.

Flushes and reset
-----------------

Every stage applies ``flush_i`` at the end of the cycle: F3, F4, the
instruction buffer, decode's drop state, the queue and the bus register
drop every block that the rule of :doc:`units` selects, and a block
offered on ``fetch_resp`` in the same cycle is dropped by the same rule.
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
high.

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
   * - ``dif_uop_queue``
     - No overflow, input only while ready, valid slots contiguous from
       slot 0, the group and its payload held while rename is not ready.
