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
and a metadata record for training. The metadata goes through
``dif_ram_1r1w``, everything else is in flops.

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
       cancels the allocation, but a bypassed fetch request for the block
       is still offered, and the fetch side drops it under the flush of
       that cycle.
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
   * - ``alloc_ready_o``
     - out
     - logic
     - Combinational. High while at least two entries are free, or at
       least one when ``alloc_restart_i`` is high. The block is allocated
       in a cycle with ``alloc_valid_i`` and ``alloc_ready_o`` high and
       ``win_i.valid`` low.
   * - ``alloc_idx_o``
     - out
     - ``[FTQ_IDX_W-1:0]``
     - The tail, which is the index an allocation in this cycle takes.
   * - ``p2_write_i``, ``p2_idx_i``, ``p2_pred_i``
     - in
     - logic, index, ``block_pred_t``
     - Replaces the prediction of a held entry at the end of the cycle.
   * - ``p2_meta_i``
     - in
     - ``pred_meta_t``
     - Metadata written with ``p2_write_i``, returned on ``retire_o`` in
       the cycle after the entry commits.
   * - ``final_set_i``, ``final_idx_i``
     - in
     - logic, index
     - Marks a held entry final.
   * - ``final_rd_idx_i``
     - in
     - ``[FTQ_IDX_W-1:0]``
     - Entry to read on ``final_rd_o``.
   * - ``final_rd_o``
     - out
     - ``ftq_final_t``
     - Combinational. ``valid`` is high when the entry is held, ``pred``
       is its current prediction, and ``final_pred`` is high when the
       entry is marked final or ``final_set_i`` names it in this cycle.
   * - ``pd_info_valid_i``, ``pd_info_idx_i``, ``pd_info_i``
     - in
     - logic, index, ``pd_info_t``
     - Stores predecode information in a held entry and marks it present.
   * - ``redirect_idx_i``
     - in
     - ``[FTQ_IDX_W-1:0]``
     - Index named by the back-end redirect on the port, used only for
       ``redirect_ready_o``.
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
   * - ``commit_valid_i``, ``commit_idx_i``
     - in
     - logic, index
     - Commit of the oldest entry.
   * - ``commit_fire_o``
     - out
     - logic
     - Combinational. The commit is taken: the queue is not empty and
       ``commit_idx_i`` is the head.
   * - ``retire_valid_o``, ``retire_o``
     - out
     - logic, ``ftq_retire_t``
     - Registered. In the cycle after a taken commit, the block start,
       predecode information (with ``pd_valid``) and metadata of the
       committed entry.
   * - ``fetch_req_valid_o``, ``fetch_req_ready_i``, ``fetch_req_o``
     - out, in, out
     - ``fetch_req_t``
     - Fetch request, one block per transfer in ring order. With the bypass
       the request is combinational from ``alloc_valid_i`` and
       ``alloc_ready_o`` of the same cycle.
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

An allocation writes the tail entry with the prediction, clears its final
and predecode flags, and advances the tail. Because normal allocation
stops at two free entries, the block that follows a redirect always finds
an entry, even when the redirect names the youngest block. Once that
block takes the last entry, 65 are held, and ``redirect_ready_o`` then
holds off a redirect that names the youngest.

A commit is taken only for the head of a non-empty queue, and it frees the
head at the end of the cycle. The metadata RAM is read in the commit cycle,
so ``retire_o`` appears one cycle later. A commit that names another entry
is a protocol error. An assertion reports it, and the queue ignores it.

Winners and cuts
----------------

``win_i`` carries the redirect or override that won arbitration in the
cycle. With a non-empty queue and source ``RSRC_BACKEND`` or
``RSRC_PREDECODE``, the named entry ``W`` is kept, every younger entry is
freed, and the tail becomes ``ftq_next(W)``. The source decides what
happens to ``W`` itself. An override (``RSRC_P2``) must name the youngest
entry, which it always does because the P2 block is the last one
allocated, so it frees nothing here. ``RSRC_RESET`` changes nothing.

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
   * - ``RSRC_P2``
     - Nothing here. The P2 stage rewrites the entry on ``p2_write_i``, and
       an assertion checks that the entry is the youngest.

Only ``end_offset``, ``taken`` and ``target`` change on a back-end cut.
The slots, sources and final flag stay. When a back-end cut and
``p2_write_i`` name the same entry, the cut is kept.

A winner with an empty queue changes nothing here. A commit and a winner
in the same cycle both take effect. When the winner would free the head
that commits in the same cycle, the commit takes it, so the entry is
retired once.

Fetch and prefetch
------------------

The fetch pointer is the oldest block not yet sent to fetch. When it has
caught up with the tail, the block that P1 offers in the same cycle is
offered directly (the bypass), with ``ftq_idx`` equal to ``alloc_idx_o``,
whenever ``alloc_valid_i`` and ``alloc_ready_o`` are high. When a winner
cancels the allocation, a transfer of that request does not count and the
fetch pointer stays. An offered request stays valid until it is taken,
unless a winner frees it. After a winner, the fetch pointer moves back to
the new tail if it was beyond it.

The free entry at the tail is written with the offered block in every
cycle, and only its held bit waits for the allocation. A free entry has no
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
agree with their counts, that an override names the youngest entry, and
the protocol errors above.
