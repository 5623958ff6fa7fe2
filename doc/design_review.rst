Design review
=============

Before design work began, the plan was given, with the requirements, to
reviewers who had no part in it. They worked concrete cases through it,
recomputed its budgets and reported only faults that they could show. A
second review of the revised plan found six more cases. Each row below
gives the failing case, its severity, the fix now in the design and the
test, cover point or proof that covers it. Tests and cover points are
described in :doc:`verification`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A line is filled while a branch in parcel 3 is predicted taken, so
       it holds two micro-ops. The branch is later predicted not taken and
       the block runs to parcel 15. The tag still matches, and parcels 4 to
       15 are never delivered.
     - high
     - The tag records the end offset that the line was decoded through. A
       hit needs the lines to cover the block's final end, and a block
       that grows past them goes through decode. Lines carry no prediction.
     - ``uop_cache_end`` (cover point ``uc_end_grows``)
   * - 2
     - Fill buffer 3 is reading line L when FENCE.I clears the caches. The
       patched code misses and merges into buffer 3, so it receives the
       old bytes or waits for data that is discarded. A fill whose data
       arrived before the fence, or a pending micro-op cache fill, is
       written after the clear.
     - high
     - At FENCE.I each open buffer discards its line, takes no more merges
       and is freed after its last beat, so a new miss gets its own buffer
       and ID. FENCE.I and SFENCE.VMA cancel pending micro-op cache fills.
       A prefetch that a demand joins takes demand status, so its error
       raises the access fault.
     - ``fence_i`` (cover point ``fence_i_open_fill``) and ``faults``.
       ``uop_cache_fence_i`` for the micro-op cache (cover points
       ``uc_fence_after_miss`` and ``uc_fence_from_cache``).
   * - 3
     - All 64 entries are in flight and the back end redirects at the
       youngest block. No entry is freed, so the target waits for a commit
       that may be hundreds of cycles away.
     - high
     - The FTQ has one spare entry, and P1 allocates normally only while
       two entries are free.
     - ``ftq_full_redirect`` (cover point ``ftq_65_held``), ``ftq_unit``
       and the FTQ proof (``AllocReady_A``)
   * - 4
     - A five-instruction loop runs one block per cycle on the decode
       path. Every cycle has a lookup, so a waiting fill never gets the
       arrays and the hit rate stays at 0%. Prefetch probes starve in the
       same way.
     - high
     - A waiting fill takes the arrays from the next lookup, whose block
       goes through decode without being filled again. Cache fills wait at
       most 4 cycles and prefetch probes at most 8. Neither takes the first
       cycle after a redirect.
     - ``loops`` and ``fence_i`` for cache fills, ``prefetch_ahead`` for
       probes. ``uop_cache_rate`` and ``make run`` of the loop kernels for
       micro-op cache fills (cover point ``uc_lookup_lost``).
   * - 5
     - A loop of twelve 32-bit instructions gives blocks of 8 and 4, so 6
       micro-ops per cycle. A 16-instruction body that starts 16 bytes
       into an aligned window gives 4, 8 and 4.
     - high
     - Fetch blocks are unaligned, so a body of 32 bytes or more fills whole
       blocks. No second block per cycle is added, because the commit port
       bounds all sustained rates to micro-ops per block. The rate is
       measured on loop kernels whose blocks average at least eight
       micro-ops, and the rate of each kernel is reported.
     - ``uop_cache_rate`` and ``make kernels``, which report the rate of
       each loop kernel. ``straight_line_rate`` covers the decode path.
   * - 6
     - A loop block's micro-ops are masked at P2 to the taken back edge.
       The loop predictor predicts the exit in P3, the block now runs to
       parcel 15, and parcels 10 to 15 are never fetched. A predecode
       redirect for block X also beats the P4 override of the older
       block X-1.
     - high
     - P3 only compares and selects values registered in P2. A block that
       goes straight to the bus is issued in its P3 cycle under that
       selection, and other blocks take their end and branch fields from
       the FTQ once final. Predecode checks a block only once it is final.
       Redirects are ordered by FTQ age and offset.
     - ``late_predictors`` (due P4 overrides meeting predecode, back-end,
       P3 and P2 requests), ``loops`` (cover point ``p2_override``),
       ``ftq_flush_storm``, the cover point ``arb_three_sources`` and the
       predictor model. ``uop_cache_loop`` and the cost checker cover the
       micro-op cache's issue in P3 (cover point ``uc_backend_hit_3``).
   * - 7
     - Block A hits in the micro-op cache and ends with the first half of a
       32-bit load. Block B misses and goes to predecode without the
       carried parcel, so the upper half is decoded as an instruction.
     - high
     - A line keeps the first parcel of an instruction that it leaves
       unfinished and hands it to the aligner when the next block misses.
     - ``uop_cache_random`` (cover point ``uc_carry_to_miss``).
       ``rvc_split`` covers the carry-in on the decode path (cover points
       ``carry_in_block``, ``carry_in_line`` and ``carry_in_page``).
   * - 8
     - A redirect to byte 30 of an aligned window that holds a 32-bit
       instruction gives a first block with no instruction in it. The
       target arrives with the second block, late for all stated costs.
     - high
     - A fetch block covers the 32 bytes after its start, so the first
       block after a redirect holds the target whole. The cache reads both
       half lines in one cycle, and the ITLB has two lookup ports.
     - ``rvc_split`` and ``ftq_flush_storm`` (cover point
       ``redirect_last_parcel``), with the cost checker in all tests
   * - 9
     - The committed stack holds X1 to X32. A call C and 32 returns are in
       flight, and block B's checkpoint points at X1. C commits and its
       push overwrites X1's slot, so B's repair gives C's address.
     - medium
     - The committed stack has 16 spare slots for the in-flight buffer.
       Entries lost to deeper recursion read as empty, and a return on an
       empty stack uses its BTB target.
     - ``ras_overflow`` and the return-stack proof
   * - 10
     - The wrong path after a mispredict in block B passes an inner loop's
       branch twice. The redirect restores only the entry that B used, so
       the exit is predicted two iterations early.
     - medium
     - Speculative counts live in four trackers that each checkpoint
       holds. A tracker predicts only after it has seen its loop begin.
     - ``loop_repair`` (every redirect source while a tracker counts), the
       tracker proof of ``make formal`` and its bound check in every test,
       and the model's check of ``final_loop`` for every block.
   * - 11
     - The first block after a back-end redirect was final at P2, so its
       indirect jump used the BTB's last target, and the next block left
       an empty bus cycle.
     - high
     - The corrector and ITTAGE prepare their results in P2 and select in
       P3, so each block is issued in its P3 cycle. Only the L2 BTB is
       skipped for the first block after a back-end redirect.
     - ``late_predictors`` (the first block after a back-end redirect is
       final in P3 even when it hit the L2), the cost checker's t+6 on
       every back-end redirect, and the predictor model.
   * - 12
     - The repair cycle adds a checkpoint read, a head-minus-length
       subtract, a read of the history buffer, the fold, the hash and the
       routing to all predictor RAMs, about 2.8 ns against 2.60 ns.
     - medium
     - Each checkpoint stores the bits that leave every history length at
       its block's update, so the repair is checkpoint, XOR and hash.
     - ``history_repair`` (every redirect source and cause, back to back),
       the fold property bound into ``dif_hist`` in every test, the fold
       proof of ``make formal`` and the checkpoint check of the predictor
       model. ``make synth`` times the repair path.
   * - 13
     - A one-block loop whose branch is provided by T3 writes T3's row on
       every commit, and a sweep that yields to training never clears that
       table.
     - medium
     - Each row has a reset flag in flops. The reset sets all flags in one
       cycle, a set flag makes the row's useful counters read as zero, and
       the row's next training write clears it.
     - ``tage_useful_reset`` at a lowered period, with the cover points
       ``tage_alloc_on_reset`` and ``tage_flagged_one_bank``, and the
       predictor model's check of every allocation and reset.
   * - 14
     - A function called from two sites costs a bubble on each return,
       because an L0 hit on a return waited for P2 for its target.
     - low
     - An L0 hit on a return takes its target from the return stack in P1.
     - ``calls_returns`` and ``ras_overflow``, with the cost checker

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A carry-in block starts on a page boundary, so its carried parcel
       lies in the previous page, while its line is tagged with its own
       page only. After a remap of the previous page, possibly by another
       process, a hit returns an instruction built from the old bytes.
     - high
     - A carry-in block that starts on a page boundary is not cached.
     - ``uop_cache_pages`` (cover point ``uc_carry_page_asid``)
   * - 16
     - A block that took a page fault or access fault is cached with its
       exception micro-op. After the mapping or the line is repaired, a
       legal fetch hits and gets the fault again.
     - high
     - The micro-op cache is not filled from a block that holds a
       page-fault or access-fault micro-op.
     - ``uop_cache_pages`` (cover point ``uc_fault_again``)
   * - 17
     - The redirect target has 48 bits. A jump to a non-canonical address
       arrives with its upper bits dropped, so fetch runs from a legal
       address instead of raising a page fault.
     - high
     - The redirect carries ``target_hi`` (bits 63 to 48). The first block
       after the redirect uses it for its canonical and range checks and
       for ``tval``.
     - ``faults``, with targets whose bits 63 to 48 alone are
       non-canonical, and ``faults_bare`` (cover point
       ``exception_causes``)
   * - 18
     - A first redirect leaves the FTQ with the spare entry in use. A second
       redirect that names the new youngest block then finds no free entry
       for its target.
     - high
     - ``redirect_ready_o`` is low only while all 65 entries are held and
       the redirect names the youngest, until a commit frees an entry.
     - ``ftq_full_redirect`` (cover point ``ftq_65_held``), ``ftq_unit``
       and the FTQ proof (``RedirectReady_A``)
   * - 19
     - A block served by the micro-op cache never passes predecode, so its
       FTQ entry has no branch positions or kinds, and repair and training
       of that block lose its branches.
     - medium
     - Each micro-op cache line keeps the branch positions and kinds of its
       block and writes them to the FTQ on each hit.
     - ``uop_cache_loop`` (cover point ``uc_hit_after_wrong_path``)
   * - 20
     - After the periodic reset, a training write to one slot bank clears
       the row flag, and the other bank's old useful counter reads again.
       A block predicted before the reset and trained after it also writes
       back its old useful counters.
     - medium
     - The first write to a flagged row also writes the other bank's
       useful counter as zero. Each block records a reset epoch, and useful
       counters read under another epoch, or forwarded from before a
       reset, count as zero.
     - ``tage_useful_reset``, whose blocks are predicted before a reset
       and trained after it, checked by the predictor model.

The reviewers also recomputed, and found sound, the override costs of 1, 2
and 3 bubbles, the back-end redirect reaching the bus at t+3 and t+6, the
size of the history buffer, the P1 loop through the L0 BTB at about 1.5 ns,
the ITLB dropping responses after SFENCE.VMA, the second-page ``tval``
rule and the macro fits of the tagged tables, T0, checkpoints and cache
arrays.

Review of the registered override and the history checkpoints
--------------------------------------------------------------

Registering the P2 override, the per-block history checkpoints with their
one-cycle repair, and the TAGE useful reset changed the architecture, so
the revised plan went to a reviewer with the requirements alone. The
reviewer worked cases through the plan without the RTL. Rows marked "no
fault in the RTL" describe a case that the plan's wording left open and
the RTL already handles, and the wording has been fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - Blocks Z and A differ at P2 in consecutive cycles. Z's override
       wins and frees A, and A's own override, still registered, then
       names the entry that Z's corrected successor took.
     - high
     - No fault in the RTL. A block in P2 raises no override in a cycle
       with any winner, an override from P2 included, and its P2 write is
       dropped by the same cut. The plan now says so.
     - ``loops`` and ``history_repair`` (367 and more P2 overrides a run),
       with ``OverrideHeld_A`` and ``OverrideBlockInP3_A`` in
       ``dif_bpu``.
   * - 22
     - A repair adds two bits, so the checkpoint of the block that follows
       needs leaving bits beyond the four that the repaired checkpoint
       keeps.
     - medium
     - No fault in the RTL. The successor's own fold update uses the
       stored bits, and the successor's checkpoint reads the buffer at the
       repaired head, a path into the array's write data only. Timed by
       ``make synth`` of ``dif_hist`` alone.
     - The fold property bound into ``dif_hist`` and
       ``LeaveMatchesBuffer_A``, in every test.
   * - 23
     - A repair is due in the cycle that another redirect wins, or when the
       FTQ is full, so its successor takes no entry.
     - medium
     - No fault in the RTL. The repair is written into the history state
       at the end of its cycle whether or not P1 allocates. The plan now
       says so.
     - ``history_repair`` (repeated back-end redirects one and two cycles
       apart) and ``ftq_full_redirect``.
   * - 24
     - Fetch keeps up with P1. The block handled in the P2 cycle is
       flushed, and the override's new block is held back from fetch for
       a cycle, so fetch loses two cycles for a one-bubble override.
     - medium
     - The override cycle's flush carries ``keep_next``, so the fetch side
       keeps the same-cycle request for the entry after the named block,
       the FTQ offers the new block directly, and F1 may take it as the
       flush drops the block in F2. Fetch loses one cycle again.
     - The FTQ bench's check of every fetch request under an override,
       and ``loops`` (the new path taken on 371 of 375 P2 overrides,
       counted once in a scratch build). The cost checker measures at P1
       only.
   * - 25
     - With all 65 entries held the tail is the head, and the rule that the
       free tail entry is written every cycle would overwrite the head.
     - medium
     - No fault in the RTL. Only a free tail entry is written. The plan
       now says "free" in both places.
     - ``ftq_full_redirect`` and the FTQ bench, which holds 65 entries.
   * - 26
     - The fetch pointer rule after an override cut could be read as
       leaving the pointer past the new block.
     - low
     - Wording. The pointer moves back to the entry after the named block
       before the same-cycle allocation.
     - The FTQ bench checks every fetch request.
   * - 27
     - A wait for FTQ space by a block that an override then discards
       could be added to the override's cost.
     - low
     - Wording. Only the waits of the block whose cost is measured add to
       that cost.
     - No directed test. The cost checker found no cost off in any run.
   * - 28
     - A registered P2 override and a P3 decision of the same block fall in
       one cycle, with the same index and offset.
     - low
     - The P3 override is registered and requests in the cycle after the
       P2 override of the same block, and a P3 override wins over a P2
       override of a younger block in the same cycle.
     - ``p3_after_p2`` cover point in ``indirect_history``, and
       the predictor model's check of every winner.

The reviewer also recomputed, and found sound, the costs of an L0 hit, a
P2 override at P1, a predecode redirect and a back-end redirect, the
oldest-first order with the registered override, the checkpoint array's
one read port, freeing and allocating one entry in one cycle, the fold
update and its leaving-bit index, the size of the history buffer, and the
useful-reset visibility with flags sampled in P1, the epoch and the stale
bits.

Review of the return stack, ITTAGE and the P3 override
------------------------------------------------------

The plan for the return stack, ITTAGE and the P3 override stage went to a
reviewer with the requirements and the project's documents alone, before
the RTL was finished. Row 28 of the previous review is settled by the P3
timing: the P3 request is registered and falls in the cycle after a P2
override of the same block, and it then frees that override's successor.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - An indirect call or a return that the BTB missed has no slot, and
       predecode leaves it to the back end. The back-end repair applies no
       stack operation, but commit, taking the operation from the new BTB
       entry, pushes or pops. ``cseq`` passes ``nseq`` and P1 waits for
       ever on a full in-flight buffer.
     - high
     - Predecode records call and return masks, which the FTQ keeps per
       entry in flops, and the back-end repair takes the operation at the
       redirect's offset from them. Commit replays the operation that the
       speculative side applied last, so both sides match by
       construction.
     - ``call_return_mispredict``, ``ras_repair`` and the model's check of
       ``alloc_ras`` for every block, with ``InflightBound_A`` in the
       return stack
   * - 30
     - A block with two not-taken conditional branches and a call is cut
       by predecode after the call, which pushes. The new BTB entry keeps
       the two conditional branches, so commit replays no push and the
       in-flight count stays one high for ever.
     - high
     - Commit replays the recorded operation (row 29). P2 and P3 also
       override when the stack operation alone differs, so a write that
       does not override never changes the recorded operation.
     - ``call_return_mispredict`` (windows with a call behind two
       branches) and ``ras_repair``
   * - 31
     - The P3 prediction is written at the end of the P3 cycle, but the
       block is already final in that cycle, so predecode and delivery
       can read the P2 target of an indirect jump that ITTAGE corrected.
     - high
     - The FTQ bypasses the P3 write to the final read that names the
       same entry.
     - The FTQ bench, whose check of every final read fails without the
       bypass, and ``indirect`` and ``indirect_history`` with the
       scoreboard's check of every micro-op's predicted target
   * - 32
     - Block B's P3 override wins and the new block takes the entry after
       B, which B+1, then in P3, held. B+1's P3 write and final mark name
       the reused entry.
     - high
     - A block in P3 writes nothing and sets no final mark in a cycle with
       a winner that frees it. The FTQ's rule on the entries an override
       may name covers P3.
     - The FTQ bench, the FTQ proof's cover of a P3 override that frees
       two blocks, and ``ftq_flush_storm``
   * - 33
     - A wait of a block in P1 for the return stack's in-flight buffer
       has no cost in the plan, so a redirect's successor that waits
       breaks the stated cost.
     - medium
     - A wait of the measured block in P1, for FTQ space or for the
       in-flight buffer, adds one cycle to its cost.
     - The cost checker in every test, ``ras_repair``
   * - 34
     - Reset values of the return stack's positions, depths, sequence
       numbers and top reference are not given.
     - low
     - All are zero and the top reference invalid. The slots and buffer
       entries are not reset, because a push writes them before any read.
     - ``ras_unit`` from an unknown start state
   * - 35
     - ITTAGE's "wrong" target and the LFSR's "allocation attempt" can be
       read in two ways when a region is replaced between prediction and
       training.
     - low
     - Wording. The stored target that ITTAGE predicted is compared with
       ``T`` through ``T``'s region pointer, and the attempt conditions of
       TAGE and ITTAGE are given.
     - ``ittage_alloc`` and the model's check of every allocation
   * - 36
     - A JALR whose destination and source are both link registers is
       treated as a call only, so coroutine switches leave the stack one
       entry deeper.
     - low
     - Not changed. The limitation is listed in the README.
     - Not applicable.

The reviewer also worked through, and found sound, the drop of a top
reference that is no longer in flight, the 7-bit sequence numbers over a
checkpoint's life, the 16 spare committed slots, the in-flight buffer
wait, a back-end redirect and a commit of one block in the same cycle,
the P1 and P2 return targets, the P3 cost of 2 bubbles, the arbitration
of a P3 override with a P2 override of the next block and a predecode
redirect of the same block, the checkpoint kept one cycle for the P3
repair, ITTAGE's folds shared with TAGE, the region table's visibility and
the LFSR shared with TAGE.

Review of the corrector, loop predictor, L2 BTB and P4
------------------------------------------------------

The rules for the corrector, the loop predictor, the L2 BTB and the P4
stage went to a reviewer with the requirements and the project's
documents alone, before any of their RTL was written. The rules were
changed for rows 37 to 41, 43, 48 and 49 before the RTL was finished.
Rows 44 to 47 were not changed and are listed as known issues in the
README.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - A P4 override of block A was dropped when the P2 override of A+1
       won in A's P4 cycle, and A's entry then named the L2 target while
       the stream ran on from the P3 target.
     - high
     - A P4 override is decided unless the winner of its cycle frees the
       block.
     - ``late_predictors`` and the model's check of every winner
   * - 38
     - A P3-final block and an older P4-final block fall in the same
       cycle, with one final mark, one final record and one trace group. A
       P4 block whose own P3 override was registered was never marked
       final, and predecode waited on it.
     - high
     - The FTQ has a final mark and record for each stage, the trace has
       ``final4_*``, and a final mark is dropped only for a block that the
       cycle's winner frees.
     - ``late_predictors``, ``l2_btb`` and the model's check of both groups
   * - 39
     - The FTQ had no P4 write and no bypass of it to the final read, so
       predecode delivered a block to its P3 end while P4 changed it.
     - high
     - A P4 write port bypassed to the final read like the P3 write, and
       ``RSRC_P4`` treated as an override by the FTQ.
     - ``ftq_unit``, the FTQ proof and ``late_predictors``
   * - 40
     - A loop of 1,024 or more iterations saturates its count at the trip
       count, becomes confident and predicts an exit on every late
       iteration.
     - high
     - A count that reaches 1,023 clears ``trip`` and ``conf``.
     - ``loop_unit``
   * - 41
     - A tracker repair applies outcomes by ``dir``, which no tracker or
       outcome held.
     - medium
     - Each tracker keeps its entry's ``dir`` from allocation, and repairs
       use it.
     - ``loop_unit``, the tracker proof and ``loop_repair``
   * - 42
     - A block made final from the L2 dropped the loop decision of a slot
       that P3 had decided, so a loop exit cost a P3 override, a P4
       override back and a mispredict.
     - medium
     - An L2 slot takes the P3 direction of a P3 slot at the same offset.
       The trackers are repaired whatever the entry's source.
     - ``loop_repair`` (nests whose blocks come from the L2 while a tracker
       counts) and the model
   * - 43
     - Every hitting entry allocated a tracker, so five loop-like
       branches cycled through four trackers and none predicted.
     - medium
     - Only a confident entry allocates a tracker, and the pointer
       advances on each allocation.
     - ``loop_unit``, the tracker proof and ``loop_repair``
   * - 44
     - Past the 8-write forwarding window, a cold loop of many blocks
       writes a second L2 way for the same tag, and a stale hit way can
       evict a newer line.
     - medium
     - Not changed. Listed in the README.
     - Not applicable.
   * - 45
     - A block that hits the L1 and a stale L2 entry compares its new
       entry with the L1 entry and never rewrites the L2.
     - medium
     - Not changed. The stale entry is replaced after the block next
       predicts from it and mispredicts. Listed in the README.
     - Not applicable.
   * - 46
     - In a steady loop a block can lose its L2 read on every pass, and a
       block that lost its read never trains the L2.
     - medium
     - Not changed. Listed in the README.
     - Not applicable.
   * - 47
     - Training keeps no slot past the committed end, so a block whose
       early branch alternates rewrites its BTB entries on every commit.
     - medium
     - Not changed. Listed in the README with the older end-offset issue.
     - Not applicable.
   * - 48
     - A second block after a back-end redirect with no BTB entry waited
       for P4 and could leave an empty bus cycle.
     - low
     - Only a block that missed the L1, hit the L2 and is neither the
       first after a back-end redirect nor lost its read goes on to P4.
     - ``late_predictors`` and the model's finality check
   * - 49
     - The first block after a redirect was not defined when it waited in
       P1, the loop entries were said to change with the table writes
       although they are written a cycle later, and the L2's one-way write
       into a RAM without a write mask was not given.
     - low
     - Wording. The L2 uses one RAM per way.
     - ``late_predictors``, ``l2btb_unit``

The reviewer also worked through, and found sound, the P3 and P4 costs,
the back-end redirect at t+6 with the first block final in P3, the
history and return stack repair after a P4 override, the visibility of the
corrector's writes, ``theta`` and the loop entries, and the widths of the
corrector's sums. The reviewer's estimate for P3 was about 2.2 ns, with the
path through the final-read bypass into predecode not budgeted.

Review of the micro-op cache and the predictor fixes
----------------------------------------------------

The micro-op cache with its early issue after a back-end redirect, and the
fixes to the BTB, L2 BTB, ITTAGE, return stack and loop predictor rules,
changed the architecture. Their specifications went to a reviewer with the
requirements and the project's documents alone, before the RTL was
finished, and the reviewer worked cases through them without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - The first block after a back-end redirect in cycle ``t`` waits one
       cycle in P1 because every entry of the return stack's in-flight
       buffer is in flight, so its F1 cycle is ``t+2``. A fill offered in
       ``t`` by a block decoded before the redirect is buffered, and it
       writes the micro-op cache in ``t+2``, because only the cycle after a
       flush is held. The block's lookup is lost, it misses although its
       line is cached, and its first micro-op reaches the bus in ``t+7``
       instead of ``t+4``. The redirect costs are classed by the block's
       F2 hit, so the cost checker counts the event as a miss and does
       not report it. A forced install or probe of the instruction cache
       in that cycle delays the F1 of the same block by one more cycle on
       the decode path.
     - medium
     - A fill is held off the arrays from any flush until the first block
       after it has been read by F1, also when P1 waits, so that block
       always makes its lookup.
     - ``ucache_fetch`` (a fill offered in the redirect cycle with the
       first block read in ``t+2``) and the assertion
       ``UcFirstReadLooks_A``
   * - 51
     - A hit that delivery uses skips predecode, so none of its three
       corrections is made. A block whose L1 BTB entry is an alias (the
       tag is a 16-bit fold) is predicted taken at offset 5, where its
       line holds an ADDI. The ADDI ends at 5, so the hit covers the end
       and is used, and the ADDI reaches rename with ``pred_taken`` set
       and another block's target. Through decode, predecode removes the
       slot in two cycles. A block on the cache path is never seen by
       predecode. The interface does not require the back end to
       check ``pred_target`` of an instruction that is not a branch, so a
       back end that resolves only branches runs the wrong path. A stale
       direct target or an unknown jump at the final end is likewise left
       to the back end.
     - medium
     - A hit that has its bytes and shows any of predecode's three errors
       under the final prediction is not used, so the block goes through
       predecode. The rule is shared by predecode and the cache path
       (``dif_pd_correct``), with each parcel's kind and direct target
       worked out in F2 from the stored micro-ops.
     - ``uissue_unit`` and ``pdcorrect_unit``
   * - 52
     - Block X ends with a JAL at offset 9, and its line was filled after
       predecode cut X at that jump, so the line is decoded through 9.
       X's BTB entry is now in the L2 only. A back-end redirect returns
       to X, which as the first block after it does not use the L2, so
       its prediction runs to offset 15. The hit is offered early with
       ``parcels_valid`` clear, does not cover 15, and delivery ends X at
       offset 9 not taken. The JAL goes to rename predicted not taken,
       the block at X+20 is fetched, and the back end must redirect at
       the jump, where predecode would have predicted it taken with its
       decoded target.
     - medium
     - An early hit is corrected from its lines by predecode's rule,
       limited to the parcels that they cover, so a direct jump or call at
       or before the covered end ends the block taken with its stored
       target. The micro-ops carry the corrected prediction, and the
       correction reaches ``pd_redirect`` one cycle after them.
     - ``uissue_unit``
   * - 53
     - In M mode, or with a Bare satp, fetch does not translate, but a hit
       needs the block's first page to hit in the ITLB and its physical
       page to equal the ITLB result. Read as written, no block of a
       program that runs in M mode ever hits. The port table of the unit
       says "translated", so the fault may lie in the wording only.
     - low
     - In M mode, or with a satp mode other than Sv39 or Sv48, a block's
       physical page is ``start[47:12]``, and such blocks hit.
     - ``ucache_fetch`` (hits in M mode and under a Bare satp) and ``make
       run`` of the loop kernels, which run in M mode
   * - 54
     - Block X's line is in the micro-op cache, but its instruction cache
       line was replaced, and the refill returns SLVERR. X is not the
       first block after a back-end redirect, so it waits for the fill and
       is offered with ``fault_lo`` set and a hit that covers its end.
       Delivery takes the cache path for a used hit and drops the fault,
       but the architecture's error table gives a demand fetch whose fill
       returns an error an access-fault micro-op, and the fetch side makes
       the block wait for a fill whose bytes are not used. The testbench
       has no single expected result, and random tests with error
       injection reach this case.
     - low
     - A hit over faulting bytes is withdrawn (``fault_lo``, or
       ``fault_hi`` when the lines reach the split), so the block gives
       the access fault of the decode path. An early hit, offered before
       its bytes arrive, is not withdrawn, which the fetch rules state.
     - ``ucache_fetch`` (first-part and second-part SLVERR refills) and
       the assertion ``UcHitOnFault_A``
   * - 55
     - The indirect jump that ends block X goes to T0 in a program's first
       phase, so X's BTB slot holds T0, and to T1 in every later pass.
       ITTAGE learns T1 within a few commits and from then on has a
       target for X at every prediction, so training keeps ``O``'s target
       T0 in the new entry. The rule applies to the L0 and L1 BTBs as well
       as the L2, so P1 and P2 keep predicting T0 and ITTAGE changes the
       target in P3. Every later execution of X costs a P3 override of 2
       bubbles, where the old rule moved the BTB to T1 after one commit
       and an L0 hit cost none. Only the L2 write needed to be avoided.
     - medium
     - The L0 and L1 entries take the commit's target again, and only the
       L2's request and update compares mask the taken indirect target
       while ITTAGE has one.
     - ``l2_write_policy`` and ``ras_coroutine``, and ``make run`` of
       ``interp_dispatch.c``
   * - 56
     - A loop whose blocks do not fit the L1 BTB is predicted from the L2.
       An accepted L2 update holds the port in ``c+2`` and ``c+3``, so
       blocks A and B, in P1 in those cycles, lose their reads. Neither
       hit the L1 or is among the last 8 accepted updates, so each
       requests an update at its commit, although the L2 holds its entry.
       A's request is accepted (B's too when B does not commit in the next
       cycle), and A's update, which writes nothing, makes two more blocks
       lose their reads on the same pass. Each accepted update so starts
       at least one more for as long as the loop runs, every genuine
       update starts such a chain, and each link costs two blocks their
       L2 prediction. The first block after a back-end redirect that
       misses the L1 and hits the L2 also requests an update whenever its
       own last update has left the window of 8, because ``U`` is then
       empty and ``l2_same`` is clear. Separately, an accepted update
       whose way a later update replaces within the next 8 still counts as
       present, so its block is not written again while it stays among
       the 8.
     - medium
     - An update reads its set, compares in the next cycle with the port
       free, and takes the port for a write a cycle later only when the
       entry differs, so an update that finds its entry costs one lost
       read. A block that lost its read requests an update only when the
       L1 held it and its entry changed, so a lost read alone never starts
       an update. A write into the pointer's way drops the updates of the
       replaced tag from the window.
     - ``l2_coherence``, whose predictor model checks every update and
       lost read (at seed 1 every accepted update writes, and the lost
       reads fall from 17,789 to 12,027), and ``l2btb_unit`` (the compare
       cycle, the window drop and the lost-read rule against the unit's
       reference)
   * - 57
     - The ITTAGE rules say that a stored target whose region has been
       replaced never equals ``T``. An entry stored with pointer 3 while
       region 3 held R, whose region entry another update then replaced
       by ``T``'s region, does equal ``T`` at training when its offset
       matches. Its ``ctr`` is incremented and its ``u`` set, while the
       prediction that it gave with R was wrong and allocates.
     - low
     - Fixed later. Training judges the provider's target by its full
       address, the one formed in P2, whose region the FTQ keeps with the
       block, or for a target from a forwarded write the committed target
       that the write stored. A region write made after the prediction can
       no longer make the target right.
     - ``itttrain_unit`` (an aliased pointer trained as wrong and a
       replaced region trained as right must both be reached),
       ``ittage_unit``, ``ittage_region_alias`` with the predictor model
   * - 58
     - A threaded interpreter has 12 handlers, each ending in its own
       indirect jump whose target changes from pass to pass. Each
       dispatch block hits the L1, whose entry follows the last target,
       and the L2, whose entry keeps an older target because the L2
       compares mask it. ``l2_same`` compares the two entries in full, so
       it is clear on every pass, and the block requests an update
       whenever its own last update has left the window of 8, which the
       other 11 handlers' updates ensure. Every dispatch then starts an
       update that writes nothing and costs two blocks their L2 read, as
       many lost reads as the old write policy gave.
     - medium
     - The request compares the L2 entry that hit with ``U`` outside the
       masked slot's target (``l2_same_but``).
     - ``l2_write_policy`` (no ITTAGE-predicted block writes the L2 after
       warm-up) and ``make run`` of ``interp_dispatch.c`` (22 L2 writes in
       4,704 commits)
   * - 59
     - A loop body of 17 compressed instructions gives blocks of 16 and 1
       micro-ops, 8.5 on average, and every block hits. A cached block
       enters the queue only while it holds at most 8 micro-ops. On the
       second pass the 1-micro-op block finds 9 and waits a cycle, then
       enters with 1 left, and the bus register takes only 2 micro-ops.
       The loop settles at 34 micro-ops in 5 cycles, 6.8 per cycle, where
       the delivery rules claim eight per cycle for every loop whose
       blocks average at least eight. Blocks of 12 and 5 settle in the
       same way at 102 micro-ops in 13 cycles.
     - medium
     - A cached block enters the queue when the queue's count plus the
       block's own count fits in its 24 entries, which sustains eight per
       cycle for every mix that averages eight or more.
     - ``uopq_unit`` (mixes of 16 and 1, 12 and 5, and 8 and 8 micro-ops
       must give 8.00 per cycle) and ``uop_cache_rate``
   * - 60
     - Block X has conditional branches at offsets 3 and 12, and its second
       line returns an access fault from offset 10. The branch at 3 is
       mispredicted, and the back end redirects before rename takes the
       exception micro-op at 10, which the redirect then withdraws. The
       predictor model learns a block's fault only from an exception
       micro-op that rename takes, so it builds slot 1 from the branch at
       12, which the new training rule keeps past the committed end. The
       RTL's predecode information stops at 10 and has no second branch,
       so the model and the RTL train different entries and the test
       fails without a design error.
     - medium
     - Fixed later in the model. A probe beside fetch and delivery gives
       it the FTQ index and the part faults of each fetch response, and an
       access fault counts as an L2 error when an error burst on that line
       ended in time for the block. The model checks the AXI port against
       that, so a fault that a redirect withdraws is followed as the RTL
       follows it.
     - ``fault_branches`` (page, access and walker faults) and
       ``l2_error_branches`` (errors injected by the L2, with floors on
       faults taken and withdrawn)

The reviewer also worked through, and found sound, a fill that waits while
every cycle has a lookup, which now takes the arrays at once, FENCE.I and
SFENCE.VMA in the cycle of a fill write or while the cache supplies the
line with fills pending, under the clear one cycle later, and a hit whose
final end grows in P3 or P4, which delivery checks in F3 with the parcels
kept. The hit behind a decode-path block waits in its own register without
a deadlock against the queue, and a two-line hit with a carry-out hands
the parcel to a decoded successor. The back-end redirect to a hit reaches
the bus in ``t+3`` under the final prediction, also with a P2 or P3
override of that block and with rename not ready. The duplicate check by
signature, the way choice a cycle ahead, a redirect in the first cycle
after reset, the 40 line macros for rows of 1,236 bits, the 6,144 tag
bits of a way and the queue's 7,008 bits were also checked. On the
predictor side the reviewer found sound the hashed sets on straight code
at all 16 alignments, where 256 consecutive blocks use every L1 set once,
the stable end of a block whose third branch a pass does not see, the
merged slot past the committed end, the L2's read before write with no
second way for a tag and no overwrite of a replaced way, the round-bit
pointer, the L2 following the commit's target once ITTAGE stops
providing, the valid bits of TAGE and ITTAGE against the sweep, the
coroutine swap against redirects, overrides and commit, loop training on
the slots that the FTQ holds at commit against the tracker repairs, the
lookup of both slots, and the aging of a loop that is still being learned.

Review of the training fixes and the delivery rules
---------------------------------------------------

The L2 BTB's update timing and window, ITTAGE training by full address,
loop training of every committed instance, the new ITTAGE tag, the rename
bus in reset, the swap kind and the hit rate counted at commit changed the
architecture. Their specification text went to a reviewer with the
requirements and the project's documents alone, before the RTL had
landed, and the reviewer worked cases through it without the RTL. Row 66
was found by a measurement of ``interp_dispatch.c`` and not by the
review.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 61
     - A back edge taken nine times and then not taken shares ``A[18:1]``
       with an ADDI 512 KiB away in a helper that the loop calls after
       its third and sixth iterations. Loop training updates every entry
       whose key is a committed instruction end, so the ADDI trains the
       entry as not taken, fails the run at count 3 and then confirms a
       trip of 3. The entry becomes confident and costs two back-end
       mispredicts on every later run.
     - medium
     - Training takes only committed ends that predecode marks as branch
       ends, and only a conditional slot at such an end allocates. A jump,
       call or return trains only an entry that it aliases, as an aliased
       conditional branch already could.
     - ``loop_unit`` (an aliased end that is not a branch must not train),
       ``handoff_unit`` and ``loop_train_gaps``
   * - 62
     - The region table is full and its pointer names entry 5, holding R.
       Block X's provider has pointer 5 and forms ``T`` in P2. Before X
       commits, another commit gives entry 5 the region R2. Judged by its
       P2 address X's target is right, so its ``ctr`` rises and the stale
       pointer is kept, while X's own update writes R into entry 6. The
       next two predictions of X form a wrong address and allocate twice.
     - low
     - The ``ctr`` and target step also requires that the stored pointer
       names ``T``'s region in the region lookup of the update, made before
       its own region write, so a stale pointer is replaced at ``ctr`` 0.
       The useful bit and allocation keep the P2 address.
     - ``itttrain_unit`` (a stale pointer replaced at ``ctr`` 0),
       ``ittage_region_alias`` and ``ittage_regions``
   * - 63
     - The window rule drops entries on "a write into the way that the
       pointer names". When the update's tag hits in that way, the text can
       be read as a replacement of its own tag, and a model written from it
       then disagrees with the RTL.
     - low
     - A replacement is a write into the pointer's way because the tag
       missed and the set has no invalid way. The RTL was checked to do
       exactly that.
     - ``l2btb_unit`` (a tag hit in the pointer's way of a full set)
   * - 64
     - Update Z replaces the way of X's tag and drops X's update from the
       window at the end of its write cycle. An instance of X whose P1 was
       in Z's compare cycle read the set before the write and hit, so at
       its commit it finds no window entry and no reason to request, and
       the L2 has lost X for one more pass.
     - low
     - A replaced update stays in the window as a mark, set at the end of
       the replacement's compare cycle, and a request that finds a mark as
       the newest entry of its tag is made. A block whose own update has
       already left the window is still not caught, and the text says so.
     - ``l2btb_unit`` and ``l2_window_replace`` (42 and 40 requests that
       found a mark then hit the L2, seeds 1 and 17)
   * - 65
     - The verification chapter still paired each ``l2_write`` with the
       commit three cycles before it and checked two busy cycles for every
       update, and the predictor model followed the old update rules, so
       either the L2 tests failed without a design error or the checks
       were not what the chapter said.
     - high
     - The rule monitor pairs a write with the commit four cycles before
       it, and the predictor model follows the read, compare and optional
       write, the lost-read rule and the window marks.
     - Every top-level test through the predictor model and the rule
       monitor, and ``l2_quiet_loop``, which fails on the old rules
   * - 66
     - Two jumps of ``interp_dispatch.c`` (blocks ``0x800000b0`` and
       ``0x8000019a``) see the same conditional history. The path bits in
       ITTAGE's row cancel the difference of their low start bits, and the
       tag takes no start bit below bit 10, so they share an entry in I1
       and I2 with different targets, and the seed decides whether the run
       gives about 220 or about 310 wrong targets.
     - medium
     - The tag also takes ``S[9:1]`` rotated left by one, so a pair whose
       rows meet through the path bits has different tags.
     - ``ittage_unit`` (a region pair with equal rows must have different
       tags in I1 to I6) and ``make run PROG=sw/interp_dispatch.c``
       (209 to 237 wrong targets on seeds 1 to 15)
   * - 67
     - The FTQ's metadata grew by the provider's region (28 bits) and the
       chapters still gave the old array shapes and macro count.
     - low
     - The Physical design table and the wrapper shapes give the new
       widths.
     - ``make synth`` and the FTQ layout
   * - 68
     - The interface's event table gave no bit numbers, while the register
       header counts bit 0 from the last field of the event struct. The
       new event was listed after ``block_committed``, which by that order
       made it bit 0 and moved every other event.
     - medium
     - The table gives each event its bit, the new event is bit 20, and
       every old event keeps its number.
     - A check of every event bit in ``events_o`` at the start of each run
   * - 69
     - The hit rate was redefined on committed blocks in the same change
       that turns two kernels from misses into passes, so a target could
       look met by a change of metric alone.
     - medium
     - The definition is the specification's: committed blocks whose
       micro-ops came from the micro-op cache over all committed blocks.
       ``make kernels`` prints the lookup tag-hit rate beside it, and the
       README gives both.
     - ``make kernels``
   * - 70
     - The decode reference still gave a coroutine swap ``BR_ICALL``,
       written from the interface's old text, so every swap on the correct
       path disagreed in a decoded field.
     - medium
     - The decode reference gives ``BR_SWAP`` for a JALR between two
       different link registers, from decode and the micro-op cache alike.
     - ``decode_unit`` and ``ras_coroutine`` (at least 100 swaps from the
       micro-op cache)
   * - 71
     - An early hit's correction is registered at the end of the cycle in
       which its micro-ops are on the bus. A back-end redirect of the same
       block in the next cycle wins, so the correction is never taken. The
       interface said the correction "is then taken", and no chapter said
       what the FTQ entry, history repair and training then use.
     - medium
     - The interface states that the correction is dropped, that the FTQ
       entry keeps its uncorrected prediction rewritten by the back-end
       redirect, and that micro-ops already on the bus are compared with
       the program's path alone.
     - The back-end model's deferred end check, which skips such a
       micro-op. No run of the test list reaches the case today. It was
       reached once by ``loop_repair`` seed 1 in Verilator on an earlier
       micro-op cache
   * - 72
     - A target is current when its pointer names ``T``'s region "in the
       lookup of this update". When ``T``'s region is absent and the update
       writes it into the entry that the pointer names, the text can be
       read before or after that write, with different counters.
     - low
     - The lookup is the one made before the update's own region write.
     - ``itttrain_unit``
   * - 73
     - The micro-op cache's layout and equivalence figures were taken from
       the run of the lookup by tag alone before its withdrawal, while the
       RTL that returns differs in its assertions and formatting.
     - low
     - The unit was laid out and proved again on the RTL that lands.
     - ``make pnr-unit-dif_uop_cache`` and ``make equiv``
   * - 74
     - The ITTAGE text said that with equal history and path bits two
       starts share both row and tag only when every bit of ``S[18:1]``
       differs. Starts 512 KiB apart differ only in bit 19 and share both
       in I1 and I2, so the sentence was false, although the formulas
       were exact.
     - low
     - Two starts that differ in ``S[18:1]`` share both only when they
       differ in every bit of it and agree in ``S[V+9:19]``.
     - ``ittage_unit`` (a region pair with equal rows must have different
       tags)
   * - 75
     - A loop of cached blocks of 16, 16, 16, 1, 1 and 1 micro-ops averages
       8.5, but with the queue at 24 entries a block of 16 waits while the
       queue holds 9. The bus is full in that cycle, but every later block
       arrives one cycle late, and the three blocks of 1 then drain the
       queue, so the loop gives 7.29 per cycle. Seven blocks of 16 followed
       by eight of 1 average exactly 8 and give 6.00, because the queue
       must absorb a swing of 56 micro-ops. Row 59 claimed eight per cycle
       for every mix that averages eight or more.
     - medium
     - The queue holds 80 entries, and the Cached loops section of
       :doc:`deliver` states the guarantee with its bound: every loop that
       averages eight or more and whose deficit is at most 65. A block that
       waits finds at least 65 micro-ops queued, so the bus stays full.
     - ``uopq_unit`` and ``uopq_spec`` (the loops of the Cached loops table
       of :doc:`deliver` at exactly 8.00 per cycle, loops at the bound, and
       one beyond it with every micro-op in order), and
       ``uop_cache_loop_shapes`` at the top level (eleven loops, three of
       them at the bound, 8.00 per cycle on each)

The reviewer also worked through the lookup by tag alone: two fills of one
start on two pages back to back, a two-line block whose first line is
replaced, a fill write in the F2 cycle of a lookup, fences in two
consecutive cycles, and reset with signatures that are not reset. Set and
tag give all of ``start[47:1]`` and every fill clears every valid line of
its tag, so a set holds at most one first and one second line of a start,
and selecting by tag and then gating by page gives the same hit as the
page compare in front. No fault was found in that rule.

Review of the upper address bits, the queue depth and cold fetch
----------------------------------------------------------------

The rule for address bits 63 to 48, the 80-entry micro-op queue with its
bound on cached loops, and the array arbitration, probes and prefetch
queue for cold fetch changed the architecture. Their specification text
went to a reviewer with the requirements alone, and the reviewer worked
cases through it before their RTL had landed. Each row gives the fix now
in the design or its text and what covers it. Rows marked "no fault in
the RTL" describe a case that the text left open or stated wrongly and
the RTL already handles, and the text has been fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 34 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 76
     - In M mode a jump to 0x0000_ffff_ffff_ffe8 gives a block whose
       second part (parcels 12 to 15) lies at 2^48, so the 32-bit
       instruction at parcels 12 and 13 must take an access fault with
       ``exc_tval`` 0x0001_0000_0000_0000. The new rule forms bits 63 to
       48 for block starts only. Fetch checks each part, but the text
       gives the second part no upper bits other than the block's
       ``start_hi``, which is zero, and delivery takes the upper bits of
       ``tval`` from ``start_hi``. Read that way the part passes the Bare
       check and line 0 is fetched and delivered, and a model written from
       the delivery chapter expects a ``tval`` of 0. Under Sv39 or Sv48
       the second part of a block at 2^64 - 16 lies at 0, reads in the
       same way as 0xffff_0000_0000_0000 and takes a false page fault,
       although the interface states that the wrap to 0 works.
     - medium
     - No fault in the RTL. Every address inside a block is the 64-bit block
       start plus its distance, so the second line and page take the carry
       out of bit 47, and fetch translates and checks them with it
       (:doc:`interface`, Upper address bits). ``tval`` is the 64-bit sum of
       the block start and ``2p`` (:doc:`deliver`, Exceptions).
     - ``hibits_bare_edge``, whose jumps land at any parcel of the last 32
       windows below 2^48. At seeds 1 and 2 every block that reaches 2^48
       starts below it and holds 2^48 in its second part, and the test
       requires at least 20 access faults there with ``exc_tval``
       0x0001_0000_0000_0000 (112 and 128). ``hibits_sv39`` and
       ``hibits_sv48`` cover the wrap to 0 (at least 10 split instructions
       across zero in a block that holds both halves).
   * - 77
     - In M mode a 32-bit instruction at 0x0000_ffff_ffff_fffe is carried
       into the block at 2^48, whose first part takes the Bare access
       fault. The Exceptions table of :doc:`deliver` gives ``exc_tval``
       0x0001_0000_0000_0000, the address of the second half. The Fetch
       faults table of :doc:`interface` gives the instruction's own
       address, 0x0000_ffff_ffff_fffe, in its Bare and non-canonical rows,
       so a model written from the interface fails on a correct RTL. The
       same case arises at 2^47 under Sv48, which the new rule makes
       reachable for a carried instruction, because the block after
       0x0000_7fff_ffff_ffe0 is now 0x0000_8000_0000_0000 and not
       canonical. The privileged architecture gives the address of the
       portion that faulted.
     - medium
     - No fault in the RTL. The Bare and non-canonical rows of the Fetch
       faults table of :doc:`interface` give the first faulting byte, as the
       other rows do.
     - ``hibits_bare_edge`` seed 1 and ``hibits_sv48`` seed 1, whose last
       instruction before the edge is 32 bits wide, with at least 20 and 10
       faults whose ``exc_tval`` is the edge address. There the instruction
       is split inside one block. The carried form is not reached, because no
       block of these seeds starts 32 bytes below the edge.
   * - 78
     - Under Sv39 a redirect to 0xffff_ffff_8000_0000 (``target_hi``
       0xffff) is accepted during the sweep after reset. The first block
       is then both the first after reset, which rule 1 gives zero upper
       bits, and the first after an accepted back-end redirect, which rule
       2 gives ``target_hi``. Read by rule 1 the block is not canonical
       and takes a page fault.
     - low
     - No fault in the RTL. Rule 1 of Upper address bits in :doc:`interface`
       applies only when no back-end redirect was accepted during the sweep,
       and such a redirect takes rule 2.
     - Not covered with a non-zero ``target_hi``. The tests with resets in
       mid-traffic (``reset_mid_traffic`` and ``hibits_bare_high`` among
       them) redirect during the sweep after each reset, but to targets below
       2^48, where both rules give zero, and ``hibits_sv39`` and
       ``hibits_sv48`` have no reset.
   * - 79
     - Under Sv48 block K-2 at 0xffff_8000_0000_0000 ends with an indirect
       jump to 0xffff_ffff_ffff_fffe, 2^47 - 2 away, which rule 3 forms
       correctly. Block K-1 there ends at offset 0 by a stale BTB end and
       holds only the first half of a 32-bit instruction, so none of its
       micro-ops reaches the bus, and block K starts at 0. The back-end
       rule asks for the 64-bit start of K-1, which the bus does not show.
       A back end that uses the last block it saw forms K from K-2,
       exactly 2^47 away, which rule 3 counts as negative. It gets
       0xffff_0000_0000_0000, so the carried instruction's ``pc`` is wrong
       by 2^48.
     - low
     - No fault in the RTL. Upper address bits in :doc:`interface` states
       that a block with no micro-op of its own holds only the first half of
       an instruction carried out to the next block, at its start, so its
       start is the ``pc`` of that micro-op, and that each block start
       follows by rule 3 from the block before it.
     - Not covered. The back-end model takes every block start from
       ``alloc_*`` on the trace, not from the bus, so no test forms the
       starts from the micro-ops as this rule does, and none aims at a block
       with no micro-op.
   * - 80
     - Prefetch is held because only two buffers are free, so demand
       reaches its front. Block A starts at byte 8 of line ``L`` and has
       read the tag rows of lines ``L`` and ``L+1``. Block B starts at
       byte 40 and needs line ``L+1``, which no buffer holds, and the
       oldest prefetch entry is block C at byte 8 of ``L+1``. In cycle
       ``c`` a buffer frees, B's lookup reads only data bank 0 from held
       tags, and C's probe takes the free tag port in the same cycle. In
       ``c+1`` B's second part misses and takes a demand buffer, and the
       probe misses with no live buffer for ``L+1`` and three free, so it
       takes another. The line is fetched by two bursts and installed
       into two ways of its set, where the interface promises one burst
       for two misses on one line. Before the change a probe never shared
       a cycle with a lookup, so the later compare always saw the earlier
       buffer.
     - medium
     - A prefetch miss takes the highest free buffer, and one whose line a
       live buffer holds or a demand part requests in the same cycle is
       dropped (:doc:`fetch`, Prefetch). The Collisions table of
       :doc:`interface` gives one buffer and one burst for a demand and a
       prefetch miss on one line.
     - ``LineUnique_A`` in ``dif_icache_fill`` (no two live buffers hold one
       line) and ``HitLoOneHot_A``, ``HitHiOneHot_A`` and
       ``ProbeHitOneHot_A`` in ``dif_icache`` (at most one valid way
       matches), in every test. ``rvc_split`` drops such prefetch misses at
       seeds 1, 7 and 17, and the ``cold_pass`` tests fail on a line fetched
       twice.
   * - 81
     - The Lookups section says that on straight code each block after
       the first reads at most one data bank and the tags at most once
       per line. On a cold pass where a line arrives just in time, the
       block at byte 0 of line ``L`` finds the line in its Full buffer and
       reads tag row ``L``. The install then writes that row and drops it,
       and the block at byte 32 reads the tags of ``L`` again. With
       unaligned code, the block at byte 40 of ``L`` takes line ``L+1``
       from its buffer, the install drops data bank 0 row ``L+1``, and the
       block at byte 8 of ``L+1`` reads both banks. Both take cycles
       from the probe and the install that the cold-pass budget counts on.
     - low
     - No fault in the RTL. The Lookups section of :doc:`fetch` states the
       claim for lines installed before the first lookup that needs them, and
       that a later install drops the held rows of its set, so the next block
       that needs them reads them again. The budget of a cold pass is the
       prefetch lead given below the table.
     - Not covered as a count of array reads, which no check makes. The
       ``cold_pass`` tests measure the budget, and their runs from a
       line-aligned top and their ``line_cross`` runs give 6.01 with no
       short cycle.
   * - 82
     - A loop of one block X runs from the micro-op cache. Every F1 lookup
       of X finds its instruction cache rows held and reads no array. The
       micro-op cache is looked up "in the cycle it is read from the
       instruction cache arrays for its F1 read", so a model written from
       that sentence makes no micro-op cache lookup for X and misses on
       every pass.
     - low
     - No fault in the RTL. The Micro-op cache section of :doc:`fetch` looks
       a block up in the cycle of its F1 lookup, also when that lookup reads
       no array.
     - ``uop_cache_loop_shapes``, which needs a hit on every block for its
       8.00 per cycle. Its loop of two blocks of 8 lies in two adjacent
       windows, whose lookups find every row held once the loop runs.
   * - 83
     - The interface says that only Sv48 allows an indirect target 2^47 or
       more away from its block start. Bare fetch allows it too. In M mode
       a call in the block at 0x0000_0000_8000_0000 to code at
       0x0000_8000_8000_0000, which the new rule lets run, is 2^47 away
       and is formed as 0xffff_8000_8000_0000. It takes an access fault on
       the predicted path, and the back end redirects with the right
       ``target_hi``. The call and its return then cost a back-end
       redirect on every pass, because the BTB and the return stack keep
       48 bits.
     - low
     - No fault in the RTL. Upper address bits in :doc:`interface` names Bare
       translation beside Sv48, and the README lists the cost under Known
       issues.
     - Not covered under Bare translation, because ``hibits_bare_high`` keeps
       all its code between 2^47 and 2^48. ``hibits_sv48`` covers the same
       rule under Sv48, with at least 10 jumps 2^47 or more away that the
       back end redirects and fetch then follows to the right target.
   * - 84
     - Block Y starts in the last half line of page A, runs into page B
       and waits in F2 for the translation of B. In cycle ``c`` a P2
       override of the block before Y wins with ``keep_next``, and F1
       takes the new block Y', a few bytes from Y, in that cycle. Because
       a flush is valid, Y' makes its F1 lookup although F2 waits, and it
       needs ITLB port 1 for page B. Its tag and data rows are those that
       Y read, so it reads no array, and the oldest prefetch entry may
       probe in the same cycle. The prefetcher may use port 1 "whenever
       ... F2 waits", so both lookups take port 1 in cycle ``c``. Read in
       favour of the probe, Y' compares its second part under the probe's
       translation and can be given bytes of the wrong physical line.
       Before the change a probe never shared a cycle with an F1 read, so
       the rule was safe.
     - medium
     - No fault in the RTL. The prefetcher gets port 1 only when the probe is
       forced, when F2 waits on a translation or a fill with no flush valid,
       or when the offered request does not start in the last half line of
       its page. The first two allow no F1 lookup, so Y' takes port 1 and the
       probe waits (:doc:`fetch`, Translation).
     - ``PortOneForCross_A`` in ``dif_fetch_control`` checks in every test
       that an F1 read of a page-crossing block has port 1. The case itself,
       such a read under a flush while F2 waits, is not covered. At seed 1
       ``rvc_split``, ``faults``, ``fault_branches`` and ``late_predictors``
       take page-crossing blocks into F1 under a flush, but never while F2
       waits.
   * - 85
     - Buffer 5 is the lowest Full buffer in cycle ``r-1``, so the way of
       its line is chosen in set ``s`` in that cycle. Buffer 2 becomes
       Full at the end of ``r-1``. The fill unit requests its install in
       ``r`` "from the lowest Full buffer", which is now buffer 2, while
       the way was chosen from the valid bits of buffer 5's set. A model
       written from the text can then install buffer 2's line into a way
       chosen for another set, replacing a valid line where its own set
       has an invalid way, and later hits and misses differ from the RTL.
     - low
     - No fault in the RTL. The fill unit chooses the buffer and its way
       together in the cycle before the request, and that buffer keeps the
       request until its last half line (:doc:`fetch`, Array arbitration).
     - Not covered. The testbench keeps no model of the cache contents, and
       the fill unit's assertions check only that an install writes what its
       request has left (``WriteGrantOnRequest_A``, ``HalfLeftOnRequest_A``).
       A lower buffer becomes Full while another holds the request in
       ``rvc_split``, ``ftq_flush_storm`` and the ``cold_pass`` tests.
   * - 86
     - A P2 override wins in cycle ``c`` with ``keep_next``, and F1 takes
       the override's new block, marked ``restart``, in ``c`` itself. The
       revised Prefetch text queues the three lines after a restart block
       in the cycle that fetch accepts it, and "a flush empties the
       queue", here in the same cycle, with no order given between the
       two. Read with the flush last, every override whose new block F1
       takes in the override cycle loses its three lines, and a model of
       the prefetch traffic disagrees with an RTL that keeps them.
     - low
     - A restart block that F1 accepts in a cycle with a flush queues no
       lines ahead (:doc:`fetch`, Prefetch), and the RTL does so.
     - ``prefetch_spec`` checks the lines that the prefetcher queues at its
       ports, with a flush in the cycle of a restart accept (cover point
       ``pf_restart_accept_flush``). No check at the top follows them. The
       case comes with every P2 or P3 override whose new block F1 takes in
       the override cycle, as in ``loops`` and ``rvc_split``.
   * - 87
     - The budget of a cold pass of 32-bit code from a top at byte 2 to 32
       of its line falls one cycle short at its start. A redirect to parcel
       4 of cold line ``L`` is taken in cycle ``t``. The first block lies
       in ``L`` alone, and its
       burst is sent in ``t+3`` with beats in ``t+9`` and ``t+10``, so it
       is offered in ``t+12``. The restart's probe of ``L+1`` in ``t+2``
       sends its burst in ``t+4``, but the L2 returns bursts in order on
       one data channel, so its beats come in ``t+11`` and ``t+12``. The
       second block, which needs ``L+1``, is offered in ``t+14``, two
       cycles after the first, whose eight instructions fill only one
       decode group and a third. Decode then has a short cycle, and 2,049
       instructions take 342 cycles (5.99 per cycle). From a line-aligned
       top the second block lies in ``L`` and no cycle is lost.
     - low
     - None. The README lists the 5.99 from a top at byte 2 to 32 of its
       line under Known issues. A block may not take the lower beat of its
       second line alone, because an error on either beat makes the whole
       line an error at the interface.
     - ``cold_pass_unaligned`` and ``cold_pass_unaligned_latency4`` check
       the rate from the top and give 5.99 (342 cycles) at seeds 1 and 17,
       four listed known failures. From the ninth instruction on they give
       6.00, which is not checked.
   * - 88
     - The AR channel is held off, and buffers 9 and 8 hold older
       prefetches. Prefetch A of line ``X`` takes buffer 7, the highest
       free one, in cycle ``c``. Buffer 9 is freed in ``c+1``, and
       prefetch B of line ``X+1`` takes it in ``c+2``. Both still wait when
       the channel is ready again, and waiting prefetches send their
       addresses from the highest ID down, so ``X+1`` leaves before ``X``.
       The Prefetch section says that prefetches that wait together send
       their addresses in the order in which they were taken, which
       holds only while no higher buffer is freed between two of them.
       Demand then waits for ``X`` behind ``X+1``, as in the line-crossing
       case that the rule was meant to mend.
     - low
     - The text gives the order by ID alone. Waiting prefetches send their
       addresses from the highest ID down, which is the order in which they
       were taken unless a higher buffer was freed between two of them
       (:doc:`fetch`, Fills and Prefetch). The buffers keep no allocation
       order.
     - Not covered. No check follows the order of prefetch addresses. The
       case is reached in ``prefetch_ahead`` seed 17 and at seed 1 of
       ``fence_i``, ``ftq_flush_storm``, ``faults`` and
       ``l2_error_branches``.

The reviewer also worked through, and found sound, the upper bits of block
starts across the wrap at 2^64 and the step to 2^48, overrides and
predecode redirects of a block whose predecessor lies at either boundary,
a back-end redirect meeting an override, and canonical Sv39 targets, which
always lie less than 2^47 apart. For the queue the reviewer recomputed the
average and deficit of every loop of the Throughput table. A cycle model
of the queue, the bus register and the rule of entry gave 8.00 per cycle
from the third pass on for each of them, 6.86 for the loop beyond the
bound, and no short cycle after the second pass in 24,572 random loops
within the bound from random starting levels. Flushes in mid-loop, reset,
rename backpressure, a block of 16 that meets a queue one entry too full,
the decode threshold of 74, the bank layout and the 23,360 bits were also
checked. For cold fetch the reviewer found sound an install meeting a
probe or a lookup of its set in one cycle, an install split across its
banks with the victim and the new line looked up in between, FENCE.I and
flushes against held rows, forced installs against urgent replays, error
lines, the cycle after a flush, and the 704 flops of the held tag rows. At
six 32-bit instructions per cycle a line is used every 2.67 cycles. Each
data bank then needs one read and one write per line, aligned or not, and
the tag read port one probe and half a lookup read (aligned) or one
(unaligned), so the arrays could serve 32 bytes per cycle against the 24
needed. A prefetch at an L2 latency of 6 holds its buffer for about 12
cycles, which needs 4.5 of the 8 buffers that prefetch may use, and its
probe must come 10 cycles (240 bytes of code) before the first lookup of
its line. After a redirect to cold code the three lines that the restart
queues are probed while the first block waits on its own fill, and from
a line-aligned top each of them arrives before demand needs it (row 87
gives a top at byte 2 to 32 of its line). The lines of the next blocks
that the window of three lets in again after a restart are probed in the
same wait and cost no cycle, because the prefetcher then waits for P1's
blocks anyway.
