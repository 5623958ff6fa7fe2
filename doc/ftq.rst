Fetch target queue
==================

The fetch target queue (``dif_ftq``) holds every fetch block from its P1
cycle until the back end commits it or a redirect frees it. It is a ring of
``FTQ_ENTRIES`` (65) entries, indexed 0 to 64, with a head (the oldest held
entry) and a tail (the next entry to allocate). Ring arithmetic uses
``ftq_next`` and ``ftq_age`` from ``dif_pkg``. Blocks leave only from the
head, one per cycle, or all at once from some point to the tail when a
redirect or override wins.

Every entry holds the block's prediction, its final flag, its predecode
information, the upper address bits and restart flag of its fetch request,
its checkpoint (``ckpt_t``, history and return stack), its tracker
checkpoint (``loop_ckpt_t``), its recorded stack operation, a metadata
record for training and the record of its final prediction
(``pred_final_t``). The checkpoints, the metadata, the predecode
information and the L2 entry of the final record are arrays in
``dif_ram_1r1w``. The slots and the ``from_l2``, ``l2_same`` and ``l2_same_but`` flags of
the final record are flops, because P3 and P4 can both write one in the same cycle. The
prediction stays in flops, because fetch requests, prefetch requests,
cuts and the final read index it in the same cycle. The stack operation
and the call and return masks of the predecode information are also kept
in flops, because a back-end redirect reads them in the cycle it arrives. Flags, pointers and the other per-entry control are flops.

All inputs are sampled at the rising edge of ``clk_i``, and every output
named combinational below depends on inputs of the same cycle. The module
uses the types of ``dif_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock, and asynchronous reset, active low. Reset empties the queue.
   * - ``alloc_valid_i``
     - in
     - logic
     - P1 offers a block. A winner in the same cycle (``win_i.valid``)
       other than an override (``RSRC_P2``, ``RSRC_P3`` or ``RSRC_P4``) cancels the
       allocation, but a bypassed fetch request for the block is still
       offered, and the fetch side drops it under the flush of that cycle.
       With an override the block is allocated after the cut, see Winners
       and cuts.
   * - ``alloc_restart_i``
     - in
     - logic
     - The offered block is the first after reset, a redirect or an
       override. It is stored and returned on the fetch request.
   * - ``alloc_start_hi_i``
     - in
     - ``[VADDR_HI_W-1:0]``
     - Bits 63 to 48 of the block start, stored for the fetch request.
   * - ``alloc_pred_i``
     - in
     - ``block_pred_t``
     - P1 prediction of the block.
   * - ``alloc_ckpt_i``
     - in
     - ``ckpt_t``
     - Checkpoint of the block, written with the allocation.
   * - ``alloc_ras_op_i``
     - in
     - ``ras_op_e``
     - Stack operation that P1 applied for the block, recorded with the
       allocation.
   * - ``ckpt_rd_idx_i``
     - in
     - ``[FTQ_IDX_W-1:0]``
     - Entry whose checkpoint is read in this cycle.
   * - ``ckpt_rd_o``
     - out
     - ``ckpt_t``
     - Registered. The checkpoint of the entry that ``ckpt_rd_idx_i``
       named in the previous cycle. A checkpoint written in a cycle is
       read from the next cycle on, and a read in the cycle of the write
       returns the entry's earlier content.
   * - ``alloc_ready_o``
     - out
     - logic
     - Combinational. High while at least two entries are free, or at
       least one when ``alloc_restart_i`` is high, counted after the cut
       of the override that ``override_due_i`` names and before the commit
       of the same cycle. The block is allocated in a cycle with
       ``alloc_valid_i`` and ``alloc_ready_o`` high and ``win_i.valid`` low
       or naming an override. Its value is free in a cycle won by a
       back-end redirect.
   * - ``alloc_idx_o``
     - out
     - ``[FTQ_IDX_W-1:0]``
     - The index an allocation in this cycle takes: the tail, or
       ``ftq_next(override_idx_i)`` with ``override_due_i``. Its value is
       free in a cycle won by a back-end redirect.
   * - ``p2_write_i``, ``p2_idx_i``, ``p2_pred_i``
     - in
     - logic, index, ``block_pred_t``
     - Replaces the prediction of a held entry at the end of the cycle.
   * - ``p2_meta_i``
     - in
     - ``pred_meta_t``
     - Metadata written with ``p2_write_i``, returned on ``retire_o`` in
       the cycle after the entry commits.
   * - ``p3_write_i``, ``p3_idx_i``, ``p3_pred_i``
     - in
     - logic, index, ``block_pred_t``
     - Replaces the prediction of a held entry at the end of the cycle, and
       is bypassed to ``final_rd_o`` in the same cycle.
   * - ``final_set_i``, ``final_idx_i``, ``final_meta_i``
     - in
     - logic, index, ``pred_final_t``
     - P3 marks a held entry final and stores the slots of its final
       prediction, ``l2_same`` and ``l2_same_but``. P3 never makes a block final from the
       L2, so ``from_l2`` and ``l2_entry`` are not used.
   * - ``p4_write_i``, ``p4_idx_i``, ``p4_pred_i``
     - in
     - logic, index, ``block_pred_t``
     - Replaces the prediction of a held entry at the end of the cycle, and
       is bypassed to ``final_rd_o`` in the same cycle.
   * - ``p4_final_i``, ``p4_final_meta_i``
     - in
     - logic, ``pred_final_t``
     - P4 marks the held entry ``p4_idx_i`` final and stores its final
       record. It never names the entry of ``final_set_i`` in the same
       cycle.
   * - ``loop_write_i``, ``loop_idx_i``, ``loop_ckpt_i``
     - in
     - logic, index, ``loop_ckpt_t``
     - Writes the tracker checkpoint of a held entry in its P3 cycle.
   * - ``loop_ckpt_rd_o``
     - out
     - ``loop_ckpt_t``
     - Registered. The tracker checkpoint of the entry that
       ``ckpt_rd_idx_i`` named in the previous cycle, with the timing of
       ``ckpt_rd_o``.
   * - ``final_rd_idx_i``
     - in
     - ``[FTQ_IDX_W-1:0]``
     - Entry to read on ``final_rd_o``.
   * - ``final_rd_o``
     - out
     - ``ftq_final_t``
     - Combinational. ``valid`` is high when the entry is held, ``pred``
       is its current prediction, or ``p4_pred_i`` or ``p3_pred_i`` when
       ``p4_write_i`` or ``p3_write_i`` names the entry in this cycle, and
       ``final_pred`` is high when the entry is marked final or
       ``final_set_i`` or ``p4_final_i`` names it in this cycle.
   * - ``pd_info_valid_i``, ``pd_info_idx_i``, ``pd_info_i``
     - in
     - logic, index, ``pd_info_t``
     - Stores predecode information in a held entry and marks it present.
       Its ``call_end`` and ``ret_end`` masks are also kept for
       ``redirect_ras_op_o``.
   * - ``pd_info_cached_i``
     - in
     - logic
     - Valid with ``pd_info_valid_i``. The information comes from the
       block's micro-op cache lines, so the block's micro-ops come from
       the micro-op cache. Kept in the entry's cached bit, which
       allocation clears.
   * - ``redirect_idx_i``
     - in
     - ``[FTQ_IDX_W-1:0]``
     - Index named by the back-end redirect on the port, used only for
       ``redirect_ready_o``.
   * - ``redirect_pred_o``
     - out
     - ``block_pred_t``
     - Combinational. The prediction held in the entry that
       ``redirect_idx_i`` names, whose slots the history repair of a
       back-end redirect uses. Zero for an index past the ring.
   * - ``redirect_ras_op_o``
     - out
     - ``ras_op_e``
     - Combinational. The stack operation of the branch that ends at
       ``redirect_i.offset`` in the entry that ``redirect_idx_i`` names:
       that of the first slot of ``redirect_pred_o`` ending there, else,
       with predecode information present, a swap when both ``call_end``
       and ``ret_end`` have the offset, else a call when ``call_end`` has
       it and a return when ``ret_end`` has it. A call (``BR_CALL``,
       ``BR_ICALL``) gives ``RAS_PUSH``, a return ``RAS_POP``, a swap
       (``BR_SWAP``) ``RAS_SWAP`` and every other case ``RAS_NONE``. The cause and ``taken`` bit are applied by the
       prediction side.
   * - ``redirect_ready_o``
     - out
     - logic
     - Combinational. Low while ``rst_ni`` is low, and while all 65
       entries are held and ``redirect_idx_i`` names the youngest. High
       otherwise.
   * - ``win_i``
     - in
     - ``win_t``
     - Winner of arbitration, see below. Only ``valid``, ``src`` and
       ``ftq_idx`` are used here.
   * - ``override_due_i``, ``override_idx_i``
     - in
     - logic, index
     - The override that wins in this cycle unless a back-end redirect
       does, and its entry. In every cycle that a back-end redirect does
       not win, ``override_due_i`` is high exactly when ``win_i`` names an
       override, and ``override_idx_i`` then equals ``win_i.ftq_idx``.
       They keep the redirect port off ``alloc_ready_o``, ``alloc_idx_o``
       and the fetch request.
   * - ``redirect_i``
     - in
     - ``redirect_t``
     - Back-end redirect payload. Its ``offset``, ``cause``, ``taken`` and
       ``target`` cut the named block when ``win_i.src`` is
       ``RSRC_BACKEND``.
   * - ``pd_pred_i``
     - in
     - ``block_pred_t``
     - Corrected prediction written to the named entry when ``win_i.src``
       is ``RSRC_PREDECODE``.
   * - ``keep_o``
     - out
     - ``[FTQ_IDX_W:0]``
     - Combinational. Number of entries, counted from the head, that the
       winner leaves held. It equals the count when no winner frees
       anything. When the winner frees the head and the head commits in
       the same cycle, it is 0 and the commit retires the head once.
   * - ``ras_op_write_i``, ``ras_op_idx_i``, ``ras_op_i``
     - in
     - logic, index, ``ras_op_e``
     - Records the corrected stack operation of the winner for a held
       entry at the end of the cycle.
   * - ``commit_valid_i``, ``commit_idx_i``
     - in
     - logic, index
     - Commit of the oldest entry.
   * - ``commit_fire_o``
     - out
     - logic
     - Combinational. The commit is taken: the queue is not empty and
       ``commit_idx_i`` is the head.
   * - ``commit_cached_o``
     - out
     - logic
     - Combinational. The commit is taken and the head's cached bit is
       set. It gives the ``uop_cache_committed`` event.
   * - ``retire_valid_o``, ``retire_o``
     - out
     - logic, ``ftq_retire_t``
     - Registered. In the cycle after a taken commit, the block start,
       recorded stack operation (``ras_op``), the slots of the prediction
       that the entry holds (``slots``), predecode information (with
       ``pd_valid``), metadata and final record (``final_meta``) of the
       committed entry. A ``ras_op_write_i`` for the entry in its commit
       cycle is included. ``final_meta.l2_entry`` is zero unless
       ``from_l2`` is set.
   * - ``fetch_req_valid_o``, ``fetch_req_ready_i``, ``fetch_req_o``
     - out, in, out
     - ``fetch_req_t``
     - Fetch request, one block per transfer in ring order. With the bypass
       the request is combinational from ``alloc_valid_i`` and
       ``alloc_ready_o`` of the same cycle. In a cycle won by a back-end
       redirect it is offered as after the cut of ``override_due_i``, and
       the fetch side drops it under that redirect's flush.
   * - ``prefetch_req_valid_o``, ``prefetch_req_ready_i``,
       ``prefetch_req_o``
     - out, in, out
     - ``fetch_req_t``
     - Prefetch request, one block per transfer, always younger than the
       block at the fetch pointer.
   * - ``head_o``
     - out
     - ``[FTQ_IDX_W-1:0]``
     - Oldest entry.
   * - ``count_o``
     - out
     - ``[FTQ_IDX_W:0]``
     - Number of held entries, 0 to 65.
   * - ``held_o``
     - out
     - ``[FTQ_ENTRIES-1:0]``
     - One bit per entry, set while the entry is held.

Allocation and commit
---------------------

An allocation writes the tail entry with the prediction and the P1 stack
operation, clears its final and predecode flags, and advances the tail. Because normal allocation
stops at two free entries, the block that follows a redirect always finds
an entry, even when the redirect names the youngest block. Once that
block takes the last entry, 65 are held, and ``redirect_ready_o`` then
holds off a redirect that names the youngest.

After reset the queue is empty, and the head, the tail and the fetch
pointer are at entry 0.

A commit is taken only for the head of a non-empty queue, and it frees the
head at the end of the cycle. The metadata and predecode arrays are read
in the commit cycle, so ``retire_o`` appears one cycle later. Predecode
information is written before the block's first micro-op reaches the bus,
so it is always in its array before the commit. A commit that names another entry
is a protocol error. An assertion reports it, and the queue ignores it.

Winners and cuts
----------------

``win_i`` carries the redirect or override that won arbitration in the
cycle. With a non-empty queue and source ``RSRC_BACKEND``,
``RSRC_PREDECODE``, ``RSRC_P2``, ``RSRC_P3`` or ``RSRC_P4``, the named entry ``W`` is
kept, every younger entry is freed, and the tail becomes ``ftq_next(W)``.
The source decides what happens to ``W`` itself. A P2 override names the
youngest entry or the one before it, because it wins in the cycle after
the block's P2 cycle, in which P1 may have allocated one more block. A P3
override wins one cycle later and names one of the three youngest
entries, so it frees up to two, and a P4 override names one of the four
youngest and frees up to three. In the cycle of any override, the
block offered on ``alloc_valid_i`` may take the entry ``ftq_next(W)``,
and the tail then becomes the entry after that. The freed entry and the
new block can be the same entry, which is then freed and allocated again
in one cycle. ``RSRC_RESET`` changes nothing. An override always names a
held entry, so it never meets an empty queue. In its cycle,
``p2_write_i``, ``p3_write_i``, ``p4_write_i``, ``loop_write_i``, the
final marks and ``pd_info_valid_i`` never name an entry that it frees,
because the prediction side drops the
writes and the final mark of a block that an override frees, and the
freed blocks have not reached predecode. A back-end or predecode winner
can meet a P3 or P4 write or a final mark of a block that it frees. The
write then lands in the freed entry, whose content has no meaning until
the entry is allocated again, and the final read of that block is dropped
by the same flush.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - ``win_i.src``
     - Effect on the named entry
   * - ``RSRC_BACKEND``, cause ``CAUSE_MISPREDICT``, ``CAUSE_FENCE_I`` or
       ``CAUSE_SFENCE_VMA``
     - ``end_offset`` becomes the redirect's ``offset``, ``taken`` its
       ``taken`` and ``target`` its ``target``.
   * - ``RSRC_BACKEND``, other causes, offset above zero
     - ``end_offset`` becomes ``offset - 1``, ``taken`` is cleared and
       ``target`` becomes the address after that parcel.
   * - ``RSRC_BACKEND``, other causes, offset zero
     - The entry is freed as well, and the tail becomes ``W``.
   * - ``RSRC_PREDECODE``
     - The prediction is replaced by ``pd_pred_i``.
   * - ``RSRC_P2``, ``RSRC_P3``, ``RSRC_P4``
     - Nothing here. The stage has already rewritten the entry on
       ``p2_write_i``, ``p3_write_i`` or ``p4_write_i``.

Only ``end_offset``, ``taken`` and ``target`` change on a back-end cut.
The slots, sources, final flag and final record stay. When a back-end cut
and a stage write name the same entry, the cut is kept.
The stack operation changes only through ``ras_op_write_i``.

A winner with an empty queue changes nothing here. A commit and a winner
in the same cycle both take effect. When the winner would free the head
that commits in the same cycle, the commit takes it, so the entry is
retired once.

Fetch and prefetch
------------------

The fetch pointer is the oldest block not yet sent to fetch. When it has
caught up with the tail, the block that P1 offers in the same cycle is
offered directly (the bypass), with ``ftq_idx`` equal to ``alloc_idx_o``,
whenever ``alloc_valid_i`` and ``alloc_ready_o`` are high. With an
override, the fetch pointer is taken as it stands after the cut.
A pointer past the named block ``W`` moves back to ``ftq_next(W)``. When
every kept block has been sent, the block allocated at ``ftq_next(W)`` in
the same cycle is offered directly. The flush of that cycle has
``keep_next`` set, and the fetch side keeps this request although it is
younger than ``W``. When a winner
cancels the allocation, a transfer of that request does not count and the
fetch pointer stays. An offered request stays valid until it is taken,
unless a winner frees it. After a winner, the fetch pointer moves back to
the new tail if it was beyond it.

The tail entry, while it is free, is written with the offered block in
every cycle, and only its held bit waits for the allocation. A free entry has no
meaning, so this is not visible at the ports.

The prefetch pointer runs ahead of the fetch pointer over blocks already
in the queue and offers each once. Every winner (``win_i.valid``, any
source) pulls it back to the block after the fetch pointer, so blocks
may be offered again after an override. Prefetch never offers the block
at the fetch pointer.

Assertions
----------

The module checks that an allocated entry is free, that a committed entry
is held, that the count equals the number of held entries, that the head
is held and the tail free whenever that applies, that an offered fetch
request stays valid until taken, that the fetch and prefetch pointers
agree with their counts, that a P2 override names one of the two youngest
entries, a P3 override one of the three youngest and a P4 override one of
the four youngest, that P3 and P4 never mark the same entry in one cycle,
that the prediction side writes, marks and records only held entries, and
the protocol errors above.
