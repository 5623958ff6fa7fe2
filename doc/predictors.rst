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

A slot after the taken slot is not listed: its fields and its ``dir_src``
are zero (``DIR_NONE``). Unconditional slots report ``DIR_NONE``.
``tgt_src`` names the source of ``target`` for a block that ends taken:
``TGT_RAS`` for a return whose target came from the return stack,
``TGT_ITTAGE`` for an indirect jump or call whose target came from ITTAGE,
and ``TGT_BTB`` otherwise, including blocks that do not end taken.
A coroutine swap (``BR_SWAP``) takes its target from the return stack as
a return does, so every rule on this page that gives a return the stack's
top address applies to a swap too.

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
When the P1 prediction ends at a return and the return stack is not
empty, ``target`` is the stack's top address (``TGT_RAS``), so a predicted
return costs no bubble. P1 of the next cycle starts at ``target``.

P1 runs every cycle once the sweep has ended. The block in P1 takes an FTQ
entry (and appears on ``alloc_*``) only when the FTQ has two free entries
(counted at the start of the cycle, so a commit of the same cycle does not
count), or one for the first block after reset, a redirect or an override,
and no redirect or override wins in the same cycle. Otherwise P1 holds its
address and looks up again in the next cycle. A wait for FTQ space pulses
``ftq_full``, and a wait of the block whose cost is measured adds to that
cost in :doc:`costs`.

P2, the L1 BTB and the bimodal table
------------------------------------

The L1 BTB has 256 sets of 4 ways. The set and the 16-bit tag of a block
start are::

   set = S[12:5] ^ {S[4:1], 4'b0000}
   tag = S[28:13] ^ S[44:29] ^ {S[4:1], 12'h000}

Consecutive 32-byte blocks of straight code differ in ``S[12:5]``, so they
fall in different sets at every alignment, and a run of 256 of them uses
every set once. The alignment bits go into the top of the set, so two
starts less than 480 bytes apart never share a set. The tag repeats ``S[4:1]`` in its top
bits, where it meets ``S[28:25]``, so two starts that share set and tag lie
at least 32 MiB apart. Valid bits are in flops.
A way hits when it is valid and its tag matches, and the lowest hitting way
wins.

The bimodal table T0 has 4,096 rows of two 2-bit counters, one per slot.
The row is ``S[12:1] ^ S[24:13]``. Slot ``i`` of the block uses counter
``i`` of the row. A counter predicts taken when it is 2 or 3. Its reset
value is 1.

The P2 prediction uses the L1 entry on an L1 hit (``SRC_L1``), else the L0
entry on an L0 hit (``SRC_L0``), else no entry (``SRC_NONE``).
Conditional slots take TAGE's direction and report its ``dir_src`` (see
TAGE prediction). Unconditional slots report ``DIR_NONE``. A P2 prediction
that ends at a return takes the top address that the block's P1 cycle
read from the return stack, when the stack was not empty then. P2 overrides
P1 when the end offset, taken flag or target differ, when the history
that the block adds (see Global history and Path history) differs in the
number of bits, their values or the path bits, or when the stack
operation differs. Whether or not it overrides, P2 writes its prediction
to the block's FTQ entry.

The L1 valid bits, the L1 RAM, T0 and the tagged tables are read in the
block's P1 cycle, so P2 uses the table state as it was in that cycle. The entry that P2 used
(the hitting L1 way, else the L0 entry, else none), the way, the T0 row
and the P2 slots are kept with the block for training.

P3 and P4
---------

The corrector, the loop predictor and ITTAGE decide in P3. The P3
prediction is built from the entry that P2 used, as P2 builds its own,
with two changes. Each conditional slot takes its P3 direction: the loop
predictor's direction when it decides the slot (see Trackers), else the
corrector's when it overrides TAGE (see Statistical corrector), else
TAGE's. When the prediction then ends at an indirect jump or call
(``BR_IJUMP`` or ``BR_ICALL``) and ITTAGE has a target, ``target`` becomes
ITTAGE's target and ``tgt_src`` becomes ``TGT_ITTAGE``. A return takes the
top address that the block's P1 cycle read, as in P2. P3 writes its
prediction to the block's FTQ entry.

A block goes on to P4 when it missed the L1 BTB, its L2 lookup hit, and
it is neither the first block after a back-end redirect nor a block that
lost its L2 read (see L2 BTB). It becomes final in its P4 cycle, one cycle
after P3. Every other block becomes final in its P3 cycle. The first block
after a back-end redirect is the first block that takes an FTQ entry after
the redirect wins, whether or not it waited in P1. A block freed by the
winner of its P3 or P4 cycle is not marked final, and a block that is not
freed always is, so a P3 block and a P4 block can become final in the same
cycle.

The P4 prediction is built from the L2 entry with ``btb_src`` ``SRC_L2``.
Conditional slot ``i`` of the entry takes, when the P3 prediction lists a
conditional slot at the same offset, that slot's P3 direction and
``dir_src``. Otherwise it takes the direction that slot index ``i`` had in
P3 without the loop predictor: the corrector's when it overrides TAGE for
bank ``i``, else TAGE's, with the matching ``dir_src``. These directions are
formed in P3 for both slot indices, whatever P3's own entry holds. A
return takes the stack top of the block's P1 cycle and an indirect jump or
call ITTAGE's target, as in P3. P4 writes its prediction to the FTQ entry.

P3 overrides when its prediction differs from the P2 prediction in end
offset, taken flag, target, added history or stack operation, and P4
overrides when its prediction differs from the P3 prediction in the same
way. The override is registered
at the end of the P3 cycle ``t`` and requests in cycle ``t+1``, the P3
override cycle, in which P1 runs at the corrected successor, marked as a
restart. The successor's P1 is therefore three cycles after the block's
own, which is 2 bubbles. A P3 override is decided unless a winner in the
P3 cycle other than a P2 override of the same block takes the cycle. A P2
override of a block and its P3 override therefore fall in consecutive
cycles, and the P3 override then frees the successor that the P2 override
started.

A P4 override follows the same rules one stage later. It is registered at
the end of the P4 cycle ``t`` and requests in cycle ``t+1``, the P4
override cycle, in which P1 runs at the corrected successor. The
successor's P1 is four cycles after the block's own, which is 3 bubbles.
It is decided unless the winner of the P4 cycle frees the block, which a
back-end or predecode redirect can do, and so can the P4 override of the
block before it when both went on to P4.

Redirects and overrides
-----------------------

Back-end redirects, predecode redirects and overrides meet in one
arbiter. An accepted back-end redirect always wins. Otherwise a predecode
redirect wins over an override, a P4 override wins over a P3 override, and
a P3 override wins over a P2 override. The block of the later stage is
always the older one. The winner's block keeps its FTQ entry,
and every younger entry is freed. A redirect or predecode redirect that
names an entry the FTQ does not hold, while it holds some, takes no part.
A back-end redirect into an empty FTQ always wins.

After a back-end or predecode win, P1 runs at the winner's next fetch
address in the following cycle, marked as a restart, and the block that
was in P1 in the winning cycle takes no entry.

A P2 override is registered at the end of the block's P2 cycle ``t`` and
requests in cycle ``t+1``, the override cycle, so that no predictor RAM
output reaches the arbiter, the flush or the FTQ's entry control in the
cycle it is read. The block that P1 handled in cycle ``t`` is not held
back and may take an entry, which the override frees. P1 runs at the
corrected successor in the override cycle itself, marked as a restart.
When the override wins, that block may take the entry after the
overriding block in the same cycle, which no other winner allows. When a
back-end or predecode redirect wins in cycle ``t`` or ``t+1``, the
override is dropped, and the block that P1 handled in ``t+1`` takes no
entry. P3 and P4 overrides follow the same rules one and two cycles
later: the new block may take the entry after the named block in the
override cycle, and the flush carries ``keep_next``.

This order is the oldest-first rule without its age compares. Micro-ops
of a block reach rename only after the block has left predecode and its
prediction is final, so a back-end redirect always names an instruction
older than every block that a predecode redirect or an override can
name. A predecode redirect names a block that has left F3, which is
older than the P2 block and no younger than the block of a registered P3
or P4 override. A predecode redirect of that same block wins, because
predecode checked the block's final prediction. Measured by FTQ age from the oldest entry, and
within a block by offset (predecode redirects and overrides at offset
15), the winner is therefore always the oldest request. The pipeline
asserts this whenever a back-end and a predecode redirect meet, so a
source that breaks it is reported.

The flush that goes with a back-end win has ``all`` set, and its
``ftq_idx`` is then unused. It carries the index of a predecode redirect
or of the registered override instead of the back-end index, which keeps
the back-end port out of the flush compares of the fetch and delivery
sides. The flush of a winning override has ``keep_next`` set, so that
fetch takes the override's new block, bypassed by the FTQ, in the
override cycle.

A back-end redirect rewrites the named block's entry: for the causes that
keep the named instruction, the end offset becomes the redirect's offset,
``taken`` its ``taken`` bit and ``target`` its target. For the other
causes, the end offset becomes the offset minus one, ``taken`` is cleared
and ``target`` becomes ``S + 2 * offset``, or the block is freed at offset
zero. The slots and sources are not changed. When the named block commits
in the same cycle, the commit retires it and it is not freed twice. A
predecode redirect replaces the whole prediction of its block.

Bits 63 to 48 of every block start follow the rule of :doc:`interface`
(Upper address bits). The address generator forms them in the cycle after
it chooses a start, from the start and upper bits of the block that named
it, so the P1 loop does not see them. P2, P3 and P4 carry the upper bits
of their block for the overrides. ``dif_ckpt_keep`` keeps a copy of each
block's upper bits beside its FTQ entry, written a cycle after the
allocation, and a predecode redirect takes those of its block from it.

Training
--------

Training takes the committed block in the cycle of its commit, ``c``, and
its writes become visible to every prediction whose P1 is in cycle
``c + 3`` or later, and to no earlier one. The L2 BTB is the exception,
with ``c + 5`` (see L2 BTB). Here a prediction's P1 cycle is the cycle in
which it takes its FTQ entry. A block with an empty committed
mask, or whose predecode information never arrived, trains nothing.
Otherwise let ``L`` be the highest set bit of the committed mask.

The committed branches of the block are the ones that predecode recorded
(``pd_info.first``) that end at or before ``L``. A block with none writes
no BTB entry and no counter. Otherwise training builds a new entry ``N``
from the predecode information and the old entry ``O``. ``O`` is the newest
forwarded L1 write of the block's set and tag (see Forwarding), else the
entry that the block used at prediction ``U``. ``U`` is the L2 entry for a
block made final from the L2, else the L1 entry on an L1 hit, else the L0
entry on an L0 hit, else the L2 entry on an L2 hit, and all zeros
otherwise. The fourth case is the first block after a back-end redirect,
whose L2 lookup serves training only.

Slot 0 of ``N`` is ``pd_info.first[0]``. When slot 0 is conditional, slot 1
is ``pd_info.first[1]`` when that is valid, whether or not it ends past
``L``. When slot 0 is conditional and ``pd_info.first[1]`` is not valid,
slot 1 is merged from ``O``: it is ``O``'s slot 1, with all its fields,
when ``O``'s slot 0 has the offset and kind of ``N``'s slot 0, ``O``'s slot
1 is valid, and no bit of ``pd_info.inst_end`` is set at or above its
offset, so that predecode did not see that far. Otherwise slot 1 is empty.
Slots that end at or before ``L`` are the committed slots. A slot past
``L`` is kept in the entry only, and trains no counter and no other
predictor. Every rule below and in the predictor sections that speaks of a
conditional slot of the new entry means a committed one. In this way a
block whose first branch alternates keeps its second slot when the first
is taken, and its entry stops changing from one pass to the next.

The targets of ``N``'s slots are:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Slot
     - Target
   * - Merged from ``O``
     - ``O``'s target.
   * - Taken (the commit's taken mask has its offset)
     - The commit's target.
   * - ``BR_COND``, ``BR_JUMP``, ``BR_CALL``, not taken
     - The decoded target.
   * - ``BR_IJUMP``, ``BR_ICALL``, ``BR_RET``, not taken
     - ``O``'s target when ``O``'s slot of the same index is valid with
       the same offset, else zero.

The end offset of ``N`` is the offset of slot 1 when slot 1 is valid and
either predecode recorded a third branch (``pd_info.more``) or ``O``'s slot
1 is valid with the same offset and ``O``'s end offset equals it. Otherwise it is 15.
Predecode sees only up to the block's corrected end, so a pass that ends
the block after slot 1 cannot see the third branch. ``O`` then carries the
end forward, and the block ends after its second slot on every pass once
a third branch has been seen.

Each committed conditional slot of the new entry updates its T0 counter
with its outcome, taken when the commit's taken mask has its offset. When the
block's final prediction had a conditional slot at the same index and
offset, the counter moves by one towards the outcome and saturates.
Otherwise it is written as 2 for taken and 1 for not taken. The final
prediction here is the one reported on ``final_*``, whatever a later
redirect wrote into the FTQ entry. Counters of slots that are not
conditional are not written.

The L1 write goes to the way that hit at prediction, or, when the L1
missed at prediction, to the lowest invalid way of the set, else the way
that the set's 2-bit round-robin pointer names, which then advances by one.
The L0 write goes to the entry with the same tag if there is one, else to
the lowest invalid entry, else the entry that a 5-bit round-robin pointer
names, which then advances by one. L0 hints are the slot's outcome in this
commit (0 for a slot past ``L``), and 1 for unconditional slots. Both choices use the valid bits,
tags and pointers as they are in cycle ``c + 2``, when the write is made,
so they include every earlier commit's write.

Forwarding
~~~~~~~~~~

Updates are computed from the values that the block read at prediction,
which can be stale. Training therefore keeps its last 8 writes to the L1
BTB and to T0. When an update names a set and tag, or a T0 row, that one of
these writes named, the newest such write gives the old value and the way,
in place of what was read at prediction.

The eight are counted separately for the L1 BTB and for T0, over the
commits taken before the one being trained. Every commit that writes a BTB
entry adds one L1 write, and every commit with a conditional slot adds one
T0 write. A forwarded L1 write is ``O`` for the rules of the new
entry, and its way is used for the write even when the block missed in
the L1. T0 forwarding is per
counter: counter ``i`` comes from the newest write of the row that wrote
counter ``i``.

Reset sweep
-----------

After reset, every predictor RAM is written with its reset value, one row
per cycle, for 4,096 cycles. The trace's ``sweep_busy`` is high meanwhile.
The L0 BTB and every valid bit held in flops are cleared by the reset
itself. The L2 BTB keeps its valid bits in its RAM, and the sweep clears
them.

The sweep runs in the 4,096 cycles that follow the release of ``rst_ni``,
and P1 runs from the next cycle on. In the last sweep cycle the trace
reports a winner with source ``RSRC_RESET``, index 0 and target
``reset_vector_i``, unless a back-end redirect has been accepted during the
sweep, including that cycle. In that case P1 starts at the newest
redirect's target. T0 counters are reset to 1 and the L1 RAM to zero. The
FTQ metadata is not swept, because it is always written before it is read.

Trace timing
------------

``alloc_*`` reports a block in its P1 cycle, with ``alloc_hist`` the
history before its own update, which is the block's checkpoint.
``final_*`` reports a block that becomes final in its P3 cycle, with the
final prediction and ``final_loop`` its tracker checkpoint, and
``final_alt`` and ``final_alt_used`` give each conditional slot's altpred
and whether TAGE's direction came from it (``DIR_NONE`` and 0 for other
slots). ``final4_*`` reports a block that becomes final in its P4 cycle
with the same fields, where ``final4_alt`` and ``final4_alt_used`` are
TAGE's for each slot index of the L2 entry, also when the slot took its
direction from a P3 slot at another index. When both report in one cycle, the ``final4_*``
block is the older. ``redirect_*`` reports the winner of arbitration in the cycle it
wins, which for a P2 override is the override cycle. ``alloc_*`` can then
report the corrected successor in the same cycle. ``train_valid`` and
``train_idx`` report a commit in the cycle ``c`` it is taken.
``train_tage_valid`` is set in cycle ``c + 2`` when that commit trains at
least one TAGE slot, with ``train_alloc`` (table 1 to 8 allocated for
each slot, 0 for none) and ``train_decay`` (the slot made an allocation
attempt, found no candidate and decayed).
``u_reset`` is set in the cycle that the row flags are set.

A block freed by a winner in its P2, P3 or P4 cycle is not reported on
``final_*`` or ``final4_*``. ``redirect_target`` is the next fetch address: the redirect's
target, the corrected prediction's target, or the P2 prediction's target.
``head`` is the oldest FTQ entry before this cycle's commit.

Global history
--------------

The global history is a circular buffer ``G`` of
2,048 bits with an 11-bit head pointer ``H``, both zero after reset. The
buffer is longer than the longest history (1,000 bits) plus the 130 bits
that the 65 blocks in flight can add, so the wrong path never overwrites a
bit that a live block still needs.

A block adds one bit for every conditional slot of its prediction, in slot
order, up to and including its taken slot, so 0, 1 or 2 bits. The bit is
the slot's predicted direction (1 for taken). Adding bit ``b`` writes
``G[H] = b`` and then increments ``H`` modulo 2,048. History bit ``h[j]``,
with ``j = 0`` the newest, is ``G[(H - 1 - j) mod 2048]``.

The bits of a block are added in its P1 cycle from its P1 prediction. A
block's own predictions use the history before its own bits.

Path history
------------

The path history is a 16-bit register ``P``, zero
after reset. A block that ends taken shifts in two bits of the address of
its taken slot's last parcel ``A = S + 2 * o`` (``o`` the slot's end
offset)::

   P = {P[13:0], A[2:1]}

A block that does not end taken leaves ``P`` unchanged. ``P`` is updated
together with the global history.

Folded histories
----------------

The fold of the newest ``L`` history
bits into ``w`` bits is

.. math::

   \mathrm{fold}_w(L)[k] = \bigoplus_{0 \le j < L,\; j \,\mathrm{mod}\, w = k} h[j],
   \qquad 0 \le k < w

Every fold used below is held in a register. Adding one bit ``b`` whose
leaving bit is ``x`` (the bit that was ``h[L-1]`` before the addition)
updates a fold of width ``w`` and length ``L`` as follows, where ``rotl``
rotates left by one within ``w`` bits::

   F = rotl(F) ^ b ^ (x << (L mod w))

A block that adds two bits applies this twice, older slot first. For a
block whose history starts at head ``H``, the leaving bit of its ``m``-th
added bit (``m`` = 0 or 1) is ``G[(H - L + m) mod 2048]``. All tables take
their lengths from one series, so one set of leaving bits per length
serves every fold of that length.

A checkpoint keeps the four bits ``G[(H - L + m) mod 2048]``, ``m`` = 0 to
3, of every length. The first two serve the block's own update at repair,
and the others the update of the block that follows it in the repair
cycle, which starts at most two bits later. None of these bits can change
while the block is in flight, because they lie before ``H``.

TAGE tagged tables
------------------

The tagged tables T1 to T8 and T0 form a TAGE
predictor as introduced in Seznec and Michaud, *A case for (partially)
TAgged GEometric history length branch prediction*, section 1. Their
history lengths form a geometric series from 6 to 1,000:

.. math::

   L_i = \mathrm{round}\left(6 \cdot (1000/6)^{(i-1)/7}\right),
   \qquad i = 1 \ldots 8

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 10 14

   * - Table
     - T1
     - T2
     - T3
     - T4
     - T5
     - T6
     - T7
     - T8
   * - History length ``L_i``
     - 6
     - 12
     - 26
     - 54
     - 112
     - 232
     - 481
     - 1000
   * - Tag width ``W_i``
     - 8
     - 8
     - 9
     - 9
     - 10
     - 10
     - 11
     - 11
   * - Path bits ``m_i``
     - 4
     - 8
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10

Each table has 1,024 rows of two slot banks, 2,048 entries in all. Slot
``s`` of a block uses bank ``s`` of the row. An entry holds a valid bit, a
3-bit signed counter ``ctr`` (-4 to 3, taken when ``ctr >= 0``), a
``W_i``-bit partial tag and a 2-bit useful counter ``u``. The sweep writes
every entry to zero, which leaves it invalid. Allocation sets the valid
bit, and no other write changes it.

Each table keeps three folds: ``FI_i = fold_10(L_i)``, ``FT_i =
fold_W(L_i)`` and ``FU_i = fold_(W-1)(L_i)`` with ``W = W_i``. Row and tag
of table ``i`` for block start ``S``, where ``Pm_i`` is ``P`` with all but
its low ``m_i`` bits cleared::

   row_i = S[10:1] ^ S[20:11] ^ FI_i ^ Pm_i[9:0]
   tag_i = (S[W+10:11] ^ FT_i ^ (FU_i << 1))[W-1:0]

A bank hits when it is valid and its tag equals ``tag_i``, so a swept
entry never hits, whatever the tag hash. Every table is read in P1 and the
result is used in P2.

TAGE prediction
~~~~~~~~~~~~~~~

For each conditional slot ``s``, the provider is the hitting table with
the highest number, and altpred is the next lower hitting table, or T0
when there is none. With no hit, T0 gives the direction and there is no
provider. The metadata and the trace name a missing provider, and an
altpred of T0, as ``DIR_BASE``. With no provider, altpred is T0 and
``final_alt_used`` is 0.

A provider entry is new when its ``ctr`` is 0 or -1 and its ``u`` reads
as 0. A 4-bit signed counter ``USE_ALT`` (-8 to 7, reset 0) decides such
entries: when the provider is new and ``USE_ALT >= 0``, TAGE's direction is
altpred's, otherwise it is the provider's. ``dir_src`` names the table
whose counter gave the direction (``DIR_T1`` to ``DIR_T8`` or
``DIR_BASE``). This direction replaces the T0 rule of
P2.

TAGE training
~~~~~~~~~~~~~

TAGE trains slot ``s`` of a committed block when the new entry's slot
``s`` is conditional and the block's final prediction had a conditional
slot ``s`` at the same offset, using the values that the block read at
prediction (with forwarding and the reset rules below). T0 is trained for
every conditional slot as given under Training, whatever the provider.

The provider and altpred are the tables found at prediction, which the
block records. The values that training uses are their ``ctr``, and the
``u`` of bank ``s`` in every table, as read at prediction, each replaced
by the newest forwarded write of the same table, row, bank and field, and
then set to 0 where the reset rules below say so. An altpred of T0 uses
the T0 counter as T0 training uses it, forwarding included. A direction
is taken when its counter is at least 0 (tagged) or at least 2 (T0).
TAGE's direction is the one that the block recorded at prediction, and it
is wrong when it differs from the outcome. Training never compares tags.
With ``t`` the outcome:

#. The provider's ``ctr`` moves by one towards ``t`` and saturates.
#. When the provider's direction differs from altpred's, the provider's
   ``u`` is incremented if the provider was right and decremented if not,
   saturating at 0 and 3.
#. When the provider was new and its direction differed from altpred's,
   ``USE_ALT`` is incremented if altpred was right and decremented if not,
   saturating. Slot 0 is applied before slot 1.
#. When TAGE's direction was wrong and the provider is not T8, the
   candidates are the tables above the provider (all tables without a
   provider) whose bank ``s`` had ``u`` equal to 0. With candidates, one is
   allocated. Without any, the ``u`` of bank ``s`` in every table above the
   provider is decremented, saturating at 0.

Every write goes to the row that the block read at prediction. The
allocated entry is made valid and gets the block's ``tag_i``, ``ctr`` 0 for
taken or -1 for not taken, and ``u`` 0. The candidate is chosen from the candidates in
increasing table order ``C[0], C[1], ...`` (``n`` of them) with two bits
``z`` of the allocation LFSR::

   k = (z < 2) ? 0 : z - 1
   allocated = C[min(k, n - 1)]

Slot 0 uses ``LFSR[1:0]`` and slot 1 uses ``LFSR[3:2]``.

Allocation LFSR
~~~~~~~~~~~~~~~

The allocation LFSR is a 16-bit Fibonacci register with polynomial
``x^16 + x^14 + x^13 + x^11 + 1``. One step is::

   LFSR = {LFSR[14:0], LFSR[15] ^ LFSR[13] ^ LFSR[12] ^ LFSR[10]}

It is loaded with ``16'hACE1 ^ {8'h00, hart_id_i[7:0]}`` in every cycle
of the sweep, so every hart of a cluster draws a different sequence and the
value is never zero. It steps once for every training update in which a
TAGE slot or ITTAGE made an allocation attempt, after that update's
choices. A TAGE slot attempts when TAGE's direction was wrong and its
provider is not T8, and ITTAGE attempts when its target was wrong or
absent and its provider is not I6. Each
update therefore draws on the value that every earlier update left.

Useful-counter reset
~~~~~~~~~~~~~~~~~~~~

A counter counts training cycles that train at least one TAGE slot. When it
reaches ``N`` it wraps to zero and every useful counter of T1 to T8 is reset.
``N`` is the TAGE unit's parameter ``U_RESET_PERIOD``, 262,144 by default.
A test build may lower it to no less than 128, so that at most one reset
falls within the life of a block.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Element
     - Rule
   * - Row flag
     - One flop per row and table, clear after reset. The reset sets every
       flag in the cycle that the training writes of the N-th update are
       made. A flag set in the same cycle as a write to its row stays set.
   * - Read of a flagged row
     - The ``u`` of both banks read as 0, at prediction and for the
       candidates of allocation.
   * - Write to a flagged row
     - Writes the fields as computed and writes 0 to every ``u`` of the
       row that the write does not set itself, then clears the flag. This
       keeps an old useful counter from reappearing, in the untouched bank
       and in a bank whose ``ctr`` alone is written.
   * - Reset epoch
     - A 1-bit epoch toggles at every reset. Each block records the epoch
       in its P1 cycle, and a ``u`` taken from a block of another epoch
       than the one in force for the update is treated as 0. The epoch in
       force for an update is the one that every earlier update left,
       including the toggle of a reset made by the update just before it.
       A block lives through at most one reset, so one bit suffices.
   * - Stale forwarded ``u``
     - Each forwarding buffer entry has a stale bit, clear when the write
       enters the buffer and set by every reset, including the reset that
       the writing update itself makes. A ``u`` taken from
       a stale entry is treated as 0. A buffer entry can outlive several
       resets, which an epoch compare would miss.

The reset and the epoch are seen by exactly the predictions that see the
writes of the N-th update. Training never waits for the reset, and the
reset never waits for training.

Forwarding to the later predictors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TAGE, the corrector and ITTAGE forward as given under Forwarding, with a
buffer of the last 8 writes of each table. A forwarded write supplies only
the fields that it wrote, and the newest such write wins. The registers
that training updates (``USE_ALT``, ``theta``, ``TC``, the loop entries and
the region table) are seen by the same predictions as the table writes of
the same commit. Training uses them as every earlier
commit left them, so a commit always sees the change of the one before
it, although that change reaches the predictions one cycle later.

Statistical corrector
---------------------

The corrector has four tables, C0 to C3, each of 512 rows of two slot
banks holding 6-bit signed counters (-32 to 31, reset 0). Slot ``s`` uses
bank ``s``. The tables are read in the block's P1 cycle, and the four
``(2*c_k + 1)`` terms of each bank are summed in P2 and registered, for
both banks whatever the entry holds.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Table
     - History length
     - Row
   * - C0
     - 0
     - ``S[9:1] ^ S[18:10]``
   * - C1
     - ``L_1`` (6)
     - ``S[9:1] ^ S[18:10] ^ fold_9(6)``
   * - C2
     - ``L_2`` (12)
     - ``S[9:1] ^ S[18:10] ^ fold_9(12)``
   * - C3
     - ``L_3`` (26)
     - ``S[9:1] ^ S[18:10] ^ fold_9(26)``

The row folds are the 9-bit row folds (``index_small``) of the first three
lengths of the series. For slot index ``s``, with ``c_k`` the counters read
and ``q`` the counter that gave TAGE's direction for bank ``s`` (altpred's
when TAGE used it, else the provider's), the sum is::

   sum = 8 * T + (2*c_0 + 1) + (2*c_1 + 1) + (2*c_2 + 1) + (2*c_3 + 1)
   T   = 2*q + 1      for a tagged counter
   T   = 2*q - 3      for a T0 counter

The corrector's direction is taken when ``sum >= 0``. It overrides TAGE
when its direction differs from TAGE's and ``|sum| >= theta``, and the slot
then reports ``DIR_SC``. The compare uses ``theta`` as training had left
it in the block's P1 cycle, as for every other register that training
updates.

``theta`` is an 8-bit threshold (reset 24, kept between 8 and 255) with a
6-bit signed damping counter ``TC`` (reset 0). It adapts in the manner of
Seznec, *Analysis of the O-GEHL branch predictor*. Training uses the
block's sum as it was at prediction, recomputed from the counters and
TAGE's counter that the block read then, and ``theta`` and ``TC`` as every
earlier commit left them. Each counter update starts from the value read
at prediction, replaced by the newest of the last 8 writes of its table
that wrote the same row and bank. At training, for every conditional slot
that TAGE trains, slot 0 first:

* When the corrector's direction was wrong, or ``|sum| < theta``, each of
  the four counters moves by one towards the outcome and saturates.
* When the corrector's direction was wrong, ``TC`` is incremented. At 31 it
  is cleared and ``theta`` is incremented.
* When the direction was right and ``|sum| < theta``, ``TC`` is
  decremented. At -32 it is cleared and ``theta`` is decremented.

Slot 1 sees ``theta`` and ``TC`` as slot 0 left them. The counter writes
are made in cycle ``c + 2`` for a commit in cycle ``c``, with the table
writes of the other predictors, and ``theta`` and ``TC`` change in the
same cycle.

Loop predictor
--------------

The loop predictor's 64 entries are in flops, 16 sets of 4 ways. A conditional slot is keyed by the address of its last parcel
``A = S + 2 * o``, with set ``A[4:1] ^ A[8:5]`` and tag ``A[18:5]``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - Entry in use, clear after reset.
   * - ``tag``
     - 14
     - ``A[18:5]``.
   * - ``dir``
     - 1
     - Direction that the branch takes while the loop iterates.
   * - ``trip``
     - 10
     - Number of ``dir`` outcomes in one run of the loop.
   * - ``count``
     - 10
     - ``dir`` outcomes committed in the current run.
   * - ``conf``
     - 2
     - Confidence. The entry is confident at 3.
   * - ``age``
     - 3
     - Replacement age.

Trackers
~~~~~~~~

Four trackers hold the speculative iteration counts. A tracker holds a
valid bit, a key ``A[18:1]``, the entry's ``dir`` as it was at allocation,
a 10-bit count of ``dir`` outcomes and a ``begun`` flag. A 2-bit
round-robin pointer chooses the tracker to replace.

Entries are looked up in P2 for both slots of the entry that P2 used (the
L1 way that hit, else the L0 entry), for each slot that is valid and
conditional, whatever direction P2 gives it. The lowest hitting way wins.
A slot that P2 does not list, because an earlier slot is predicted taken,
therefore still has its entry when P3 turns the earlier slot to not
taken. In P3, a slot whose entry hits and whose key matches a tracker
with ``begun`` set and a confident entry gets the direction ``not dir``
when the tracker's count equals ``trip``, and ``dir`` otherwise, with the
entry's ``dir`` and ``trip``. The slot
reports ``DIR_LOOP``. This decision overrides the corrector and TAGE.

In the same P3 cycle, each conditional slot of the P3 prediction that adds
a history bit and whose entry hit updates its tracker. A slot without a
tracker allocates the one that the pointer names, with the entry's ``dir``,
count 0 and ``begun`` clear, only when its entry is confident, and the
pointer then advances by one. The slot's outcome then updates the new
tracker as below. An outcome equal to the tracker's ``dir`` increments the
count, saturating. The other outcome clears the count and sets ``begun``,
because the next occurrence starts a new run. Slot 0 is applied before
slot 1, so slot 1 sees slot 0's allocation. Every block updates the
trackers in its P3 cycle, including one that goes on to P4. A block freed
by a winner in its P3 cycle updates nothing.

The block's tracker checkpoint (``loop_ckpt_t``, the four trackers and the
pointer) is the state before its own P3 update, and P3 writes it into the
FTQ. Repairs restore the trackers as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Trackers after the repair
   * - P2 or P3 override
     - Unchanged. The named block's own P3 update already used its final
       P3 prediction, and no younger block has passed P3.
   * - P4 override
     - The named block's checkpoint, kept with the block from P3, then the
       conditional slots of the P4 prediction that add a history bit,
       applied in slot order to the tracker with the same key. A slot
       without a matching tracker allocates none.
   * - Back-end or predecode redirect
     - The named block's checkpoint, then the corrected outcome's
       conditional slots that add a history bit (the bits of the repaired
       history, keyed by their offsets in the named block), applied in the
       same way.

The restored trackers are used from the cycle after the repair. No block
is in P3 in the repair cycle of a back-end or predecode redirect.

Loop training
~~~~~~~~~~~~~

At commit, loop training updates every valid entry whose key is the end
of a committed branch of the block, that is ``A = S + 2 * o`` for an
offset ``o`` whose bit is set both in the commit's committed mask and in
``pd_info.br_end``, the branch ends that predecode recorded. These are
the committed branch ends of the block. The outcome ``t`` of such a hit is
taken when the commit's taken mask has ``o``. Hits need no slot, so every
committed instance of a branch that holds an entry is trained, also where
the BTB missed the branch or the block's two slots hold other branches.
The end of any other instruction never trains, because its key can equal
that of a loop branch 512 KiB away. The entries that one block hits are
distinct, because their keys differ, and each is updated on its own:

* With ``t == dir``, ``count`` is incremented (saturating). When it
  then exceeds a nonzero ``trip``, ``conf`` is cleared. When it then
  reaches 1,023, ``trip`` and ``conf`` are cleared, so a loop of 1,023 or
  more iterations is never predicted.
* With ``t != dir``, when ``count`` equals a nonzero ``trip``, ``conf`` is
  incremented (saturating) and ``age`` set to 7. Otherwise the run has
  failed: ``trip`` takes ``count`` and ``conf`` is cleared. A failed run
  also ages the entry when the entry was not confident before this update
  and the run is not its first learned run (``trip`` 0 and ``count``
  above 0). Its ``age`` is decremented, and when it was already 0 the
  entry is invalidated instead. ``count`` is then cleared in every case.

Only a conditional slot allocates. Training takes the conditional slots
of the prediction that the block's FTQ entry holds at commit (the final
prediction, as a later predecode or back-end redirect rewrote it) whose
offset is a committed branch end, slot 0 first. A slot's direction was wrong
when its predicted direction differs from its outcome ``t``. A slot whose
direction was wrong and whose key no valid entry held before this block's
training allocates. The lowest way of the set that is invalid or has
``age`` 0 is written with ``tag``, ``dir = not t``, ``trip`` 0, ``count``
0, ``conf`` 0 and ``age`` 3. With no such way, the ``age`` of every way
of the set is decremented, saturating at 0. The allocation sees the set
as the hits of the same block and the allocation of slot 0 left it.

An entry allocated on a mispredicted iteration rather than on the exit of
its loop has the wrong ``dir``. It fails on nearly every later iteration
with a ``count`` of 0, so four failed runs invalidate it, and the next
mispredicted exit allocates it again with the right ``dir``. The first
run of a new entry counts as failed, because its ``trip`` is still 0, but
it does not age the entry. Training sees instances that the trackers do
not count, those of a branch that no slot of the P3 prediction held, so
a loop whose branch the BTB keeps missing is trained whole but can still
be predicted late.

``br_end`` also marks jumps, calls and returns, which train the entries
that their keys hit, always as taken. Predecode gives the kind of the
first two branches of a block only, and the micro-op cache keeps no mask
of conditional ends, so they cannot be left out. Only a conditional slot
allocates, so the key of a jump never holds an entry of its own. A jump
trains only an entry whose key it shares with a conditional branch
512 KiB away, as an aliasing conditional branch does.

The lookup uses the entries as they are in cycle ``c + 3`` for a commit in
cycle ``c``, and the write is made in that cycle. The P2 lookup of a block
whose P1 is in cycle ``c + 3`` or later therefore sees the write, as
Training requires, and an earlier one does not. The loop predictor has no
sweep, because reset clears every valid bit and every tracker.

ITTAGE
------

ITTAGE predicts the target of a block whose taken slot
is an indirect jump or call (``BR_IJUMP``, ``BR_ICALL``). Returns use the
return stack. One entry serves a whole block, because an indirect jump
always ends its block.

Targets are stored as a region pointer and an offset. A region table of 16
entries in flops holds ``target[47:20]`` with a valid bit, and an entry holds
a 4-bit region pointer and ``target[19:1]``. The predicted target is
``{region[pointer], offset, 1'b0}``. Every ITTAGE training update looks
up ``T[47:20]`` in all 16 entries first. When no valid entry matches, it
writes the entry that a 4-bit round-robin pointer names, which then
advances. Entries that still point to
a replaced region predict a wrong target until they are retrained.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Table
     - Base
     - I1
     - I2
     - I3
     - I4
     - I5
     - I6
   * - Entries
     - 512
     - 512
     - 512
     - 512
     - 512
     - 512
     - 512
   * - History length
     - 0
     - 26
     - 54
     - 112
     - 232
     - 481
     - 1000
   * - Tag width ``V``
     - none
     - 9
     - 9
     - 10
     - 10
     - 11
     - 11

Base entries hold a valid bit, the target and a 2-bit confidence ``ctr``.
Tagged entries hold a valid bit, a tag, the target, a 2-bit ``ctr`` and a
1-bit ``u``. The sweep writes every entry to zero, which leaves it invalid.
A base entry is made valid by its first update and a tagged entry by its
allocation, and no other write changes a valid bit. Rows and tags, with
``V`` the tag width and folds of the table's length::

   row_base = S[9:1] ^ S[18:10]
   row_k    = S[9:1] ^ S[18:10] ^ fold_9(L) ^ P[8:0]
   tag_k    = (S[V+9:10] ^ {S[8:1], S[9]} ^ fold_V(L) ^ (fold_(V-1)(L) << 1))[V-1:0]

The term ``{S[8:1], S[9]}`` is ``S[9:1]`` rotated left by one. It is
zero-extended to ``V`` bits, so it reaches tag bits 8 to 0 only. The path
bits can cancel the low start bits in the row. Two blocks with the same
history and the same ``S[47:10]``, whose ``S[9:1]`` differ by exactly the
difference of their ``P[8:0]``, share a row, and only this term gives them
different tags. It is rotated so that the tag does not repeat the row's
``S[9:1] ^ S[18:10]``. With equal history and path bits, two starts
therefore share both row and tag only when every bit of ``S[18:1]``
differs between them.

A tagged entry hits when it is valid and its tag equals ``tag_k``, so a
swept entry never hits. The provider is the highest hitting table, and
altpred is the next lower hitting table, or the base entry when it is
valid and no lower table hits. ITTAGE's target is the provider's, except that a provider whose
``ctr`` is 0 yields to altpred when there is one. With no hit, it is the
base entry's target when that entry is valid, and otherwise ITTAGE has no
target and the BTB's target stands. ``tgt_src`` is ``TGT_ITTAGE`` when
ITTAGE gave the target, and the trace's ``final_it_provider`` names the
table that gave it (0 for the base entry, 7 for none).

The tables are read in P1 with the history before the block's update,
the target is prepared in P2 and registered, and P3 selects it. The
region table is read in P2 and follows the visibility of the table
writes: an update made for a commit in cycle ``c`` is seen by the blocks
whose P1 is in cycle ``c + 3`` or later.

Two stored targets are equal when their pointers and offsets are equal.
Training judges whether a stored target is right by the full address
that it gives, never by its pointer. The full address of a target that the block read is the
one formed in P2 from the region entry that its pointer named then,
whatever that entry's valid bit, and the FTQ keeps that entry's
``target[47:20]`` for the provider with the block. The full address of a
target taken from a forwarded write (see below) is the committed target
of the update that made the write. A region write made after the
prediction therefore never makes the provider's target right. The
provider's target is right when its full address equals ``T``. ITTAGE's
prediction was right when it gave the block a target and that target,
the full address formed in P2, equals ``T``.

Training uses the values that the block read at prediction, each
replaced by the newest forwarded write of the same table, row and field
from the last 8 writes of the table, as TAGE does. The provider and
altpred are the tables that the block found at prediction, and their
targets are the ones that it read, each replaced in this way. The base
entry is valid for training when it was valid at prediction or one of
the forwarded writes names its row, because every base write leaves it
valid. An altpred of the base entry then counts only when the base entry
is valid for training. Training applies to a committed block whose new
BTB entry's taken slot is ``BR_IJUMP`` or ``BR_ICALL``, with the commit's
target ``T``:

* The provider, or the base entry without one, is updated. Its target is
  current when it is right and its stored pointer names the region entry
  that holds ``T[47:20]`` in the lookup of this update, which is made
  before its own region write (see the start of this section). When its target is current its ``ctr`` is incremented
  (saturating at 3), else when ``ctr`` is above 0 it is decremented, else
  its target is replaced by ``T``. A target that gave ``T`` through a
  region entry that has since been given another region is therefore not
  current, and it is rewritten with the pointer of ``T``'s region once its
  ``ctr`` reaches 0. A base entry is also made valid. The target of a base
  entry that is not valid for training is never right, so its first
  update writes ``T``.
* When there is no altpred, or the provider's target and altpred's
  target are not equal as stored targets, the provider's ``u`` is set when
  the provider's target is right and cleared otherwise.
* When ITTAGE's prediction was not right, including when ITTAGE had no
  target, and the provider is not I6, one table above the provider (any
  table without a provider) whose entry had ``u`` 0 is allocated with the
  TAGE rule, using ``LFSR[5:4]``. The new entry is made valid and gets the
  tag, ``T``, ``ctr`` 0 and ``u`` 0. With no candidate, the ``u`` of every
  table above the provider is cleared.

Return stack
------------

The return stack consists of a committed stack of 48 slots (32 entries
and 16 spare), an in-flight buffer of 16 entries for the pushes in
flight, and a speculative state. Positions count modulo 48.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - State
     - Content
   * - Committed stack
     - Slots ``CS[0..47]`` holding ``address[47:1]``, the committed
       position ``cpos`` and the committed depth ``cd`` (0 to 32), both
       reset to 0.
   * - In-flight buffer
     - Entry ``IB[q mod 16]`` for the push with sequence number ``q``
       (7 bits), holding the return address and the reference of the entry
       below it. The pushes from ``cseq`` to ``nseq - 1`` are in flight.
   * - Speculative state
     - Top reference (sequence number and a valid bit), position ``pos``,
       depth ``d`` (0 to 32) and ``nseq``.

The top address of a state is ``IB[q mod 16]`` when the top reference is
valid and ``q`` is in flight, and ``CS[pos]`` otherwise. A push with
return address ``R = S + 2 * (o + 1)`` (``o`` the call's end offset) writes
``IB[nseq mod 16]`` with ``R`` and the current top reference, makes
``nseq`` the new top, increments ``pos``, sets ``d = min(d + 1, 32)`` and
increments ``nseq``. A pop with ``d`` above 0 predicts the top address,
takes the stored reference below the top (invalid when the top is in
``CS``), decrements ``pos`` and ``d``, and reports ``TGT_RAS``. A pop with
``d`` equal to 0 finds the stack empty, keeps the BTB target with
``TGT_BTB`` and changes nothing. Deeper recursion than 32 therefore drops
the deepest entries, which read as empty.

A swap is a pop followed by a push of ``R`` in the same block. With ``d``
above 0 it predicts the top address with ``TGT_RAS`` and writes
``IB[nseq mod 16]`` with ``R`` and the reference below the popped top, so
``pos`` and ``d`` are unchanged. With ``d`` equal to 0 the pop finds the
stack empty, the block keeps its BTB target with ``TGT_BTB``, and the
swap acts as a push. In both cases ``nseq`` becomes the new top and is
incremented.

A reference is in flight when ``(q - cseq) mod 128`` is less than ``(nseq
- cseq) mod 128``. The speculative state's top reference is made invalid at
the end of the cycle in which the push it names commits, unless a P1
push of that cycle replaces it, and a reference that a pop or a repair
loads is stored as invalid when it is not in flight. A checkpoint taken in
the commit cycle still holds the valid reference, which its repair then
drops. Sequence
numbers therefore never alias.

The stack operation of a block is that of its taken slot: a call
(``BR_CALL``, ``BR_ICALL``) pushes (``RAS_PUSH``), a return (``BR_RET``)
pops (``RAS_POP``) and a swap (``BR_SWAP``) pops and then pushes
(``RAS_SWAP``). Delivery gives the kinds of JALR from its link registers
(see Branch kinds in :doc:`deliver`). Because calls, returns and swaps are
unconditional and end their block, a block applies at most one
operation, and a call and a return that share a 32-byte window are
applied in program order by the blocks that end at them. P1 applies
the operation of its prediction from the L0 guess, with the return's
target from the stack, and every repair applies the corrected one. Every
block waits in P1 while all 16 buffer entries are in flight, so that an
override or repair that turns a block into a call or a swap always finds
a free entry. Such a wait pulses ``ras_full`` in the cycles in which a wait for
FTQ space would pulse ``ftq_full``.

After reset every position, depth and sequence number is 0 and the top
reference is invalid. The contents of ``CS`` and ``IB`` are not reset,
because no state reaches them before a push writes them.

The checkpoint of a block holds the speculative state before its own
operation: the top reference, ``pos``, ``d`` and ``nseq``. A repair loads
the named block's checkpoint, drops a top reference that is no longer in
flight, and applies the corrected operation, in the cycle and with the
checkpoint read given under Checkpoints and repair, so P1 in the repair
cycle reads the repaired top. The buffer entries from the checkpoint's
``nseq`` on are then free again.

Each FTQ entry records the stack operation that was last applied for its
block: the P1 operation at allocation, and the corrected operation of
every later repair that names the block. An override and a P2 or P3
write that does not override always agree with it, because a different
stack operation makes the stage override. Commit replays the recorded
operation, so the committed stack applies exactly the operations that the
speculative state applied for the blocks on the correct path. When a
back-end redirect names the block that commits in the same cycle, its
corrected operation is the one replayed. The commit of cycle ``c`` takes
effect at the end of cycle ``c + 2``, so P1 sees it from ``c + 3`` on,
like the table writes. A push writes
``IB[cseq mod 16]`` into ``CS[(cpos + 1) mod 48]``, increments ``cpos``
and ``cseq``, and sets ``cd = min(cd + 1, 32)``. A pop with ``cd`` above 0
decrements ``cpos`` and ``cd``. A swap with ``cd`` above 0 writes
``IB[cseq mod 16]`` into ``CS[cpos]`` and increments ``cseq``, leaving
``cpos`` and ``cd`` unchanged, and with ``cd`` equal to 0 it commits as a
push. ``full_o`` and the in-flight test use ``cseq`` as it was before the
cycle's commit step. Commit keeps the committed state equal to the
speculative state at the committed block, because both apply the same
operations from reset. The 16 spare slots keep every slot that a live
checkpoint can reach from being overwritten. The slot that a swap
overwrites held the popped entry, which no younger block can reach.

L2 BTB
------

The L2 BTB has 1,024 sets of 8 ways. Each way is a single-port RAM of
1,024 words, one per set, and a word holds the way's valid bit, its round
bit, its 16-bit tag and its entry. No L2 state is kept in flops. The set
and tag of a block start are::

   set = S[14:5] ^ {S[4:1], 6'b000000}
   tag = S[30:15] ^ S[46:31] ^ {S[4:1], 12'h000}

As in the L1 BTB, consecutive blocks of straight code fall in different
sets at every alignment, two starts less than 2,000 bytes apart never
share a set, and two starts that share set and tag lie at least 128 MiB
apart. A way hits when its valid bit is set and its tag
matches. Training never writes a tag into a second way of a set, so at
most one way hits.

The round bits of a set hold its replacement pointer. The pointer is the
lowest way ``w`` from 1 to 7 whose round bit differs from that of way 0,
and 0 when all eight round bits are equal. A write made into the
pointer's way because the tag missed and the set has no invalid way is a
replacement. It inverts that way's round bit, which advances the pointer
by one. Every other write keeps the round bit that the way had, also a
write into the pointer's way whose tag hit there. The sweep writes every
word to zero in the first 1,024 sweep cycles, so every way is invalid and
the pointer is 0 after reset.

Lookup
~~~~~~

The L2 is read in the block's P1 cycle for every block and used in P4
when the block missed the L1 BTB (see P3 and P4). Two blocks get no L2
result for their prediction:

* the block that takes its FTQ entry in a cycle in which an L2 update
  holds the port (its read cycle, or its write cycle when it writes, see
  Updates), which loses its read and is counted (``l2_read_lost``),
* the first block after a back-end redirect, whose lookup serves training
  only, so that the redirect keeps its stated cost.

Every block keeps its lookup for training: lost, or hit and way. The FTQ
also keeps ``l2_same``, set when the lookup hit and the entry that hit
equals ``U``, the entry that the block used at prediction (see Training),
and for each slot index ``s`` the bit ``l2_same_but[s]``, set when the
lookup hit and the two are equal outside the target of slot ``s``. A
block made final from the L2 has all of them set.

Update requests
~~~~~~~~~~~~~~~

Training asks for an L2 update only where the L2 could hold something
that predicts differently from the new entry ``N`` of the block. Indirect
targets belong to ITTAGE, so the L2 does not follow them while ITTAGE
predicts the block. When ITTAGE had a target for the block at prediction
(its lookup found a provider or a base entry that gives one, see ITTAGE),
the target of ``N``'s ``BR_IJUMP`` or ``BR_ICALL`` slot is masked, whether
or not that slot is taken in this commit. Two entries match when they are equal in every
field outside the mask. The L0 and L1 entries still take the commit's
target, as every P1 and P2 prediction follows them.

Every committed block that writes a BTB entry is checked, with ``F`` the
newest update in the window (see Updates) that names its set and tag:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case, in order
     - The block requests an update when
   * - ``F`` exists
     - ``F`` is marked replaced (see Updates), or ``F``'s entry does not
       match ``N``.
   * - The read was lost
     - The L1 held the block and its entry changed: the block hit the L1
       at prediction or found a forwarded L1 write of its set and tag, and
       ``O`` does not match ``N``.
   * - The lookup missed
     - Always.
   * - The lookup hit
     - The entry that hit does not match ``U`` (``l2_same`` is clear for
       an empty mask, ``l2_same_but`` of the masked slot otherwise), or
       ``N`` does not match ``U``.

The mask is that of the block being checked. An empty slot of an entry
that training built is all zeros. A lost read tells nothing about the L2,
because the port was taken by another update, so a lost read alone never
starts an update. A block that lost its read and missed the L1 requests
nothing, and a later commit of the block with a lookup decides. The
common cases come out as follows.

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Block
     - L2
   * - New block, or an L1 entry whose L2 copy was lost or replaced
     - Requests, and the entry is written.
   * - A slot, its target or the end offset corrected
     - Requests, and the entry is written.
   * - Block that hits the L1 while its L2 entry is stale
     - Requests, and the entry is written.
   * - Block that lost its read and missed the L1
     - No request.
   * - Block that lost its read while its L1 entry changed
     - Requests, and the update's own read decides.
   * - Taken indirect jump or call whose target changed while ITTAGE had
       one
     - No request, because the target is masked.
   * - First branch alternating, second slot past the committed end
     - No request, because the slot is merged.
   * - Block that hits the L2 and misses the L1 with an unchanged entry
     - No request. The L1 is filled by the ordinary L1 write.

Updates
~~~~~~~

The request of the commit of cycle ``c`` is accepted in cycle ``c + 1``
unless an update was accepted in cycle ``c``, or an update accepted in
cycle ``c - 1`` writes (its compare is in cycle ``c + 1``). A request that
is not accepted is dropped, and the block requests again on a later
commit for as long as its L2 copy differs. An update accepted in cycle
``c + 1`` goes through three cycles:

#. In cycle ``c + 2`` it holds the port and reads all eight words of the
   set.
#. In cycle ``c + 3`` it compares their tags with the block's tag, and
   the port is free. When a way hits and its entry matches ``N`` under
   the block's mask, nothing is written. Otherwise the update writes the
   way that hits, else the lowest invalid way, else the way that the
   pointer names.
#. In cycle ``c + 4`` it holds the port and writes that way, when the
   compare asked for a write. The word written has its valid bit set, the
   block's tag, ``N`` and the round bit given above. The trace's
   ``l2_write`` is set in this cycle. An update that writes nothing
   leaves the port free in this cycle.

The block whose P1 is in cycle ``c + 2`` therefore always loses its read,
and the block whose P1 is in cycle ``c + 4`` loses it only when the update
writes. The lookup of cycle ``c + 3`` reads the set as it was before the
write. A prediction whose P1 is in cycle ``c + 5`` or later sees the
write, two cycles later than the writes of the other tables. The next
update reads its set in cycle ``c + 4`` at the earliest when this one
writes nothing, and in cycle ``c + 5`` when it writes, so every update
reads its set after the write of the one before. An update therefore
always sees the L2 as it is: a tag is never written into a second way,
and a way that was replaced after the block's lookup is never
overwritten with the block's entry.

The window of the ``F`` rule holds the last 8 accepted updates, each as
set, tag, ``N`` and a replaced mark, whether or not its write was made,
because the L2 holds an entry that matches ``N`` under that tag after
either outcome. The request of the commit of cycle ``c`` is checked
against the window in cycle ``c + 1``, the cycle in which it may be
accepted. It finds every update accepted up to cycle ``c``, with the marks
as they stand at the end of cycle ``c``.

A replacement (a write made into the pointer's way because the tag missed
and the set has no invalid way) replaces the tag that the way held. At
the end of its compare cycle it marks as replaced every update in the
window that names the same set and the replaced tag. A marked update
stays in the window, and a block whose ``F`` is marked requests an update
whatever its lookup showed, because a lookup made before the write can
still have hit the replaced tag. A request checked in the write cycle or
later finds the mark. A request checked in the compare cycle does not,
but it is never accepted, because a replacement always writes. A write
into the pointer's way whose tag hit there replaces nothing and marks
nothing. A marked update keeps its place among the 8 until it leaves
them, and a newer update of the same set and tag becomes ``F`` in its
place. A block whose lookup hit a tag before its replacement, and whose
own last update has left the window, requests nothing on that commit.
Its next commit, with a lookup made after the write, misses and requests.

Every block with a lookup writes the L2 when the L2 may lack its entry,
so an entry that the L1 replaces is normally still in the L2. A block
that hit in the L2 and missed in the L1 fills the L1 through the ordinary
L1 training write.

Overrides with the later predictors
-----------------------------------

P2 uses TAGE's directions. P3 applies the loop predictor, the corrector
and ITTAGE, and P4 the L2 BTB. A stage overrides the one before when its
prediction differs in end offset, taken flag, target, the history bits that
the block adds or its stack operation. The costs are in :doc:`costs`.

Checkpoints and repair
----------------------

Every block's checkpoint (``ckpt_t``) holds the history and return stack
state before its own update, and P1 writes it into the FTQ's checkpoint
array with the allocation. The loop trackers' part (``loop_ckpt_t``) is
kept in a separate array of the FTQ, written in the block's P3 cycle, and
read with the rest. The rules for the trackers are under Trackers. Each fold is stored at the widest width
of its kind, with the bits above a table's own width zero.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Field
     - Bits
     - Note
   * - Head pointer ``H``
     - 11
     -
   * - Path history ``P``
     - 16
     -
   * - Folds of the 8 lengths
     - 320
     - Per length, a 10-bit row fold, an 11-bit tag fold, a 10-bit
       shortened tag fold and a 9-bit row fold of the 512-row tables
       (``index_small``). TAGE uses ``fold_10``, ``fold_W`` and
       ``fold_(W-1)``. ITTAGE table ``Ik`` uses the 9-bit row fold and the
       tag folds of TAGE table ``T(k+2)``, whose tag width equals ``V``.
   * - Leaving bits
     - 32
     - ``G[(H - L + m) mod 2048]`` for the 8 lengths and ``m`` = 0 to 3
   * - Return stack top reference
     - 8
     - Valid bit and sequence number
   * - Return stack ``pos``, ``d``, ``nseq``
     - 6, 6, 7
     -

A redirect or override names a block ``B`` and gives its corrected
outcome. The repair loads ``B``'s checkpoint, applies the outcome with the
stored leaving bits in place of the buffer and writes the corrected bits
into ``G`` at ``B``'s positions, and P1 of the next fetch address uses the
result in the same cycle. The FTQ's checkpoint array is read in the cycle
that a back-end or predecode redirect wins, and the repair is made in the
next cycle, when P1 runs the successor. For a P2 override the array is
read in the block's P2 cycle, and the repair is made in the override
cycle. For a P3 override the checkpoint read in the block's P2 cycle is
kept one more cycle, and the repair is made in the P3 override cycle, and
for a P4 override it is kept two more cycles, and the repair is made in
the P4 override cycle. The repaired state is written into the history at the end of the
repair cycle, whether or not the P1 block takes an entry. A back-end
redirect into an empty FTQ, and any redirect during the sweep, leaves the
history as it is, after any repair of the same cycle. The corrected
outcome is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Corrected history bits and stack operation
   * - Override or predecode redirect
     - Those of the corrected prediction, by the ordinary rules.
   * - Back-end mispredict at offset ``o``
     - The conditional slots before ``o`` of the prediction in ``B``'s FTQ
       entry as not taken, then, when a conditional slot ends at ``o``, the
       redirect's ``taken`` bit. The block ends taken when ``taken`` is
       set, and the path bits are then those of ``S + 2 * o``. When
       ``taken`` is set, the stack operation is that of the slot ending at
       ``o``, or without such a slot, that of a call, return or swap that
       predecode found ending at ``o`` (``pd_info.call_end`` and
       ``ret_end``, both set for a swap). Predecode leaves returns, swaps
       and indirect calls that the BTB missed to the back end, so this case follows every cold miss,
       at any offset of the block. The FTQ keeps both masks of every entry
       in flops for this rule. Otherwise there is no stack operation.
   * - FENCE.I or SFENCE.VMA at ``o``
     - The conditional slots before ``o`` as not taken, and not taken at
       the end. No stack operation.
   * - Exception, trap return or replay at ``o``
     - The conditional slots before ``o`` as not taken, and not taken at
       the end. No stack operation.

A block never adds more than two history bits after repair, because
branches that the prediction did not know add none.

Trace fields of the later predictors
------------------------------------

The fields of the later predictors in ``trace_t`` are:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Meaning, reported in the cycle of the existing group
   * - ``final_it_provider``
     - For a block that ends at an indirect jump or call, the ITTAGE table
       that gave its target: 0 for the base entry, 1 to 6 for I1 to I6, 7
       for none. 7 for every other block.
   * - ``train_it_valid``, ``train_it_alloc``
     - Set in cycle ``c + 2`` when the commit of cycle ``c`` trains ITTAGE,
       with the table allocated (1 to 6), 0 for none.
   * - ``alloc_ras``
     - Return stack checkpoint of the block on ``alloc_*``.
   * - ``ras_commit``, ``ras_commit_op``
     - Set in cycle ``c + 2`` when the operation of the commit of cycle
       ``c`` is a push, a pop or a swap, with the operation, whether or not
       the pop finds the committed stack empty.
   * - ``l2_write``
     - Set in the cycle that an L2 update writes the RAM, cycle ``c + 4``
       for the commit of cycle ``c``.
   * - ``l2_busy``
     - Set in the cycles that an accepted L2 update holds the port: its
       read cycle ``c + 2``, and its write cycle ``c + 4`` when it writes.
   * - ``alloc_l2_lost``
     - The block on ``alloc_*`` lost its L2 read. It equals ``l2_busy``
       in every cycle that reports a block on ``alloc_*``.
   * - ``final_loop``
     - The tracker checkpoint of the block on ``final_*``.
   * - ``final4_*``
     - A block made final in its P4 cycle, with the fields of ``final_*``
       (``valid``, ``idx``, ``pred``, ``alt``, ``alt_used``,
       ``it_provider``, ``loop``).
   * - ``sc_theta``
     - ``theta`` in this cycle, before this cycle's training.
