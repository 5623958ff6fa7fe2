Predictors
==========

This page gives every rule that decides a block's prediction and every
training update, exactly enough to build a reference model without the
RTL. Addresses are the 48-bit virtual block start ``S``, and ``S[i:j]``
is a bit field of it.

Prediction of a block
---------------------

A block's prediction (``block_pred_t``) lists up to two branch slots, each
with its kind, end offset, compressed flag and predicted direction, and
the block's end offset, whether it ends taken, and ``target``, the start of
the next block. A block ends at its first slot that is predicted taken,
with that slot's target. When no slot is taken, it ends at its entry's end
offset ``E`` and ``target`` is ``S + 2 * (E + 1)``. A block with no entry
ends at offset 15 and ``target`` is ``S + 32``. Unconditional slots are
always predicted taken, and conditional slots take the direction below.

BTB entries
~~~~~~~~~~~

An entry holds an end offset and two slots. A slot holds a valid bit, its
kind (``br_kind_e``), its end offset, its compressed flag and a 48-bit
target. Slot 0 always lies before slot 1, and an unconditional slot is
always the last valid one.

P1 and the L0 BTB
-----------------

The L0 BTB has 32 entries in flops, fully associative, each tagged with
``S[47:1]`` and holding a BTB entry plus one direction hint per slot. A
hit gives the P1 prediction: conditional slots take their hint as
direction, and ``btb_src`` is ``SRC_L0`` with ``dir_src`` ``DIR_L0`` for
conditional slots. A miss gives the no-entry prediction with ``SRC_NONE``.
P1 of the next cycle starts at ``target``.

P2, the L1 BTB and the bimodal table
------------------------------------

The L1 BTB has 256 sets of 4 ways. The set is ``S[8:1]`` and the tag is
``S[24:9] ^ S[40:25]`` (16 bits). Valid bits are in flops. A way hits when
it is valid and its tag matches, and the lowest hitting way wins.

The bimodal table T0 has 4,096 rows of two 2-bit counters, one per slot.
The row is ``S[12:1] ^ S[24:13]``. Slot ``i`` of the block uses counter
``i`` of the row. A counter predicts taken when it is 2 or 3. Its reset
value is 1.

The P2 prediction uses the L1 entry on an L1 hit (``SRC_L1``), else the L0
entry on an L0 hit (``SRC_L0``), else no entry (``SRC_NONE``).
Conditional slots take their direction from T0 and report ``DIR_BASE``.
Unconditional slots report ``DIR_NONE``. P2 overrides P1 when the end
offset, taken flag or target differ. Whether or not it overrides, P2
writes its prediction to the block's FTQ entry.

P3 and P4
---------

The corrector, loop predictor and ITTAGE decide in P3, and the L2 BTB in
P4. None of them is built yet, so every block's prediction is final in its
P3 cycle and equals its P2 prediction, and no P3 or P4 override occurs.

Redirects and overrides
-----------------------

Back-end redirects, predecode redirects and overrides meet in one
arbiter. The one naming the oldest block wins, compared by FTQ age from
the oldest entry, and within a block by offset (overrides and predecode
redirects count as offset 15). The winner's block keeps its FTQ entry,
every younger entry is freed, and P1 runs at the winner's next fetch
address in the following cycle.

A back-end redirect rewrites the named block's entry: for the causes that
keep the named instruction, the end offset becomes the redirect's offset,
``taken`` its ``taken`` bit and ``target`` its target. For the other
causes, the end offset becomes the offset minus one, or the block is freed
at offset zero.

Training
--------

Training takes the committed block in the cycle of its commit, ``c``, and
its writes become visible to every prediction whose P1 is in cycle
``c + 3`` or later, and to no earlier one. A block with an empty committed
mask trains nothing. Otherwise let ``L`` be the highest set bit of the
committed mask.

The branches of the block are the ones that predecode recorded
(``pd_info``), in parcel order, that end at or before ``L``. A block with
none writes no BTB entry and no counter. Otherwise the new entry holds the
first two as slots. Direct slots take their decoded target. The taken slot
takes the commit's target. Other indirect slots keep the target of the
same slot in the entry that the block used at prediction when its offset
matches, and zero otherwise. The entry's end offset is the offset of slot 1
when predecode recorded a further branch after it, and 15 otherwise.

Each conditional slot of the new entry updates its T0 counter with its
outcome, taken when the commit's taken mask has its offset. When the
block's final prediction had a conditional slot at the same index and
offset, the counter moves by one towards the outcome and saturates.
Otherwise it is written as 2 for taken and 1 for not taken.

The L1 write goes to the way that hit at prediction, or, when the L1
missed at prediction, to the lowest invalid way of the set, else the way
that the set's 2-bit round-robin pointer names, which then advances by one.
The L0 write goes to the entry with the same tag if there is one, else to
the lowest invalid entry, else the entry that a 5-bit round-robin pointer
names, which then advances by one. L0 hints are the slot's outcome in this
commit, and 1 for unconditional slots.

Forwarding
~~~~~~~~~~

Updates are computed from the values that the block read at prediction,
which can be stale. Training therefore keeps its last 8 writes to the L1
BTB and to T0. When an update names a set and tag, or a T0 row, that one of
these writes named, the newest such write gives the old value and the way,
in place of what was read at prediction.

Reset sweep
-----------

After reset, every predictor RAM is written with its reset value, one row
per cycle, for 4,096 cycles. The trace's ``sweep_busy`` is high meanwhile.
The L0 BTB and every valid bit are cleared by the reset itself.

Trace timing
------------

``alloc_*`` reports a block in its P1 cycle. ``final_*`` reports it in its
P3 cycle with the final prediction. ``redirect_*`` reports the winner of
arbitration in the cycle it wins. ``train_*`` reports a commit in the cycle
it is taken.
