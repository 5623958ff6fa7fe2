Unit interfaces
===============

The top level, ``dif_ifu_top``, holds three sides that meet only through
the channels below. Each channel is a packed struct from ``dif_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Side
     - Units
     - Job
   * - ``dif_predict``
     - ``dif_bpu``, ``dif_bpu_late``, ``dif_bpu_repair``, ``dif_fag``,
       ``dif_l0_btb``, ``dif_btb_l1``, ``dif_btb_l2``, ``dif_sc``,
       ``dif_sc_train``, ``dif_loop_pred``,
       ``dif_bimodal``, ``dif_hist``, ``dif_tage``, ``dif_tage_train``,
       ``dif_ras``, ``dif_ittage``, ``dif_ittage_train``, ``dif_ftq``,
       ``dif_bpu_train``, ``dif_ckpt_keep``, ``dif_sweep_limit``,
       ``dif_predict_trace``
     - Prediction P1 to P4, redirect arbitration, FTQ, training
   * - ``dif_fetch``
     - ``dif_fetch_control``, ``dif_itlb``, ``dif_icache``,
       ``dif_icache_fill``, ``dif_prefetch``, ``dif_uop_cache``,
       ``dif_uop_cache_fill``
     - F1 and F2: translation, tags, data, fills, prefetch, micro-op
       cache lookup and fills
   * - ``dif_deliver``
     - ``dif_predecode``, ``dif_aligner``, ``dif_ibuf``, ``dif_decode``,
       ``dif_rvc_expand``, ``dif_decoder``, ``dif_uop_issue``,
       ``dif_uop_fill``, ``dif_uop_queue``, ``dif_path_merge``
     - F3 to F6: micro-op cache issue, predecode, alignment, decode,
       micro-op cache fills, rename bus

Timing of one block
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - Prediction
     - Fetch and delivery
   * - t
     - P1: next address, L0 lookup, FTQ entry written
     - F1: ITLB lookup, arrays addressed (block bypassed from P1 when no
       older block waits)
   * - t+1
     - P2: L1 BTB and bimodal, override at 1 bubble
     - F2: tag compare, way select, 32 bytes from the block start
   * - t+2
     - P3: corrector, loop predictor and ITTAGE target, final for every
       block that does not go on to P4, override at 2 bubbles
     - F3: predecode, once the prediction is final
   * - t+3
     - P4: prediction from the L2 BTB, final for a block that missed the
       L1 and hit the L2, override at 3 bubbles
     - F4: aligner and instruction buffer
   * - t+4
     -
     - F5: decode, up to six instructions
   * - t+5
     -
     - F6: micro-op queue output register drives the bus

A back-end redirect accepted in cycle t flushes the whole fetch side in t,
runs P1 and F1 for its target in t+1, and drives the first micro-op on the
bus in t+6 when the ITLB and cache hit. When the block hits in the
micro-op cache, it is offered in t+2 and its micro-ops go to the bus in
its P3 cycle, t+3.

``dif_predict``, ``dif_deliver`` and the top only instantiate and connect
their units. The few gates that join the units of a side, and the top's
redirect accept and event merge, are held in small leaf units of their
own, so that they can be laid out like the other units.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Unit
     - Parent
     - Contents
   * - ``dif_ckpt_keep``
     - ``dif_predict``
     - The checkpoint of a new block (history and return stack) for the
       FTQ, the two registers that keep the checkpoint read of a P2 block,
       the selection of the repair checkpoint by ``repair_kept`` and
       ``repair_kept2``, and a copy of bits 63 to 48 of each block's start,
       written from the allocation a cycle late and read for the block
       that a predecode redirect names.
   * - ``dif_sweep_limit``
     - ``dif_predict``
     - The sweep enables of TAGE, ITTAGE, the corrector and the L2 BTB,
       which have fewer rows than the bimodal table that the sweep counts.
   * - ``dif_predict_trace``
     - ``dif_predict``
     - The prediction events and the verification trace, assembled from
       the pipeline's own and the training outputs. It contains wiring
       only.
   * - ``dif_path_merge``
     - ``dif_deliver``
     - The order of the decode path against a waiting cached block, the
       number of entries that decode can take, the merge of both paths'
       ``pd_info`` and ``pd_redirect``, the load strobes of the issue
       stage and the fill collectors, and the bus events.
   * - ``dif_side_join``
     - ``dif_ifu_top``
     - The accept of a back-end redirect for the fetch side, and the OR of
       the event pulses of the three sides.

The trace field ``bus_cached`` and the micro-op cache fields of the trace
(the block that delivery takes from fetch, the fill offered and the fill
write) enter ``dif_predict`` from the top level, so that the whole trace
is assembled in one place.

Channels
--------

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Signals
     - From, to
     - Rule
   * - ``fetch_req_valid``, ``fetch_req_ready``, ``fetch_req``
       (``fetch_req_t``)
     - predict, fetch
     - One block per transfer in FTQ order. ``restart`` is set on the first
       block after reset, a redirect or an override. ``start_hi`` holds
       bits 63 to 48 of the block start, formed as :doc:`interface` (Upper
       address bits) gives. A block is offered in the cycle it enters P1
       when no older block waits.
   * - ``prefetch_req_valid``, ``prefetch_req_ready``, ``prefetch_req``
     - predict, fetch
     - Blocks ahead of the fetch pointer, in FTQ order, each offered once.
       A flush pulls the prefetch pointer back to the fetch pointer.
   * - ``flush`` (``flush_t``), ``ftq_head``
     - predict, fetch and deliver
     - Valid in the cycle a redirect or override wins. With ``all`` set,
       every block in fetch and delivery is dropped at the end of the
       cycle. Otherwise every block whose FTQ age (``ftq_age`` against
       ``ftq_head``) is greater than that of ``ftq_idx`` is dropped, and the
       named block itself is kept. A request offered in the same cycle is
       dropped by the same rule, except under an override. Its flush has
       ``keep_next`` set, and fetch then keeps a same-cycle request for
       ``ftq_next(ftq_idx)``, which is the override's new block. Delivery
       ignores ``keep_next``, because that block cannot reach it in the
       flush cycle.
   * - ``flush_internal``
     - predict, fetch
     - Set when predecode or an override flushes, also in a cycle that a
       back-end redirect wins. It never depends on the redirect port, and
       fetch grants its arrays by it.
   * - ``redirect_accept``, ``redirect``
     - top, fetch
     - Fences act on the accepted back-end redirect.
   * - ``fetch_resp_valid``, ``fetch_resp_ready``, ``fetch_resp``
       (``fetch_resp_t``)
     - fetch, deliver
     - One block per transfer, in order, with its 16 parcels from the
       block start. Parcels from ``split`` on come from the second line
       (``split`` is 16 when there is none). ``fault_lo`` and ``fault_hi``
       describe the two parts. ``page_cross`` is set when the second part
       lies in another page. A block waits here while a part's fill or
       translation is pending, so every valid response is final. The one
       exception is a micro-op cache hit offered early with
       ``parcels_valid`` clear. ``uc`` carries the block's micro-op cache
       lookup (see :doc:`fetch`).
   * - ``uc_fill_valid``, ``uc_fill`` (``uc_fill_t``)
     - deliver, fetch
     - One decoded block per transfer, always accepted, for the micro-op
       cache. Which blocks are offered, and when a fill is kept or
       dropped, is given in :doc:`fetch`.
   * - ``final_rd_idx``, ``final_rd`` (``ftq_final_t``)
     - deliver, predict
     - Combinational read of a block's prediction. ``final_pred`` is set
       once no stage can change it, including in the cycle that the P3 or
       P4 decision is made. Predecode waits for it.
   * - ``pd_info_valid``, ``pd_info_idx``, ``pd_info`` (``pd_info_t``),
       ``pd_info_cached``
     - deliver, predict
     - Branch positions, kinds and direct targets of a block, written once
       per block, from predecode or from the block's micro-op cache lines,
       no later than the cycle in which its first micro-op is on the bus.
       ``pd_info_cached`` is set when they come from the lines.
   * - ``pd_redirect_valid``, ``pd_redirect`` (``pd_redirect_t``)
     - deliver, predict
     - Registered at the end of F3, from predecode or from the micro-op
       cache path (see :doc:`deliver`). Carries the block's corrected
       prediction, whose ``target`` is the next block start. It is taken in
       the following cycle under the oldest-first arbitration, rewrites the
       block's FTQ entry and runs P1 at that target one cycle later.

Predecode corrections
---------------------

Predecode checks a block only once its prediction is final and only
against the parcels up to the final end. It raises one correction at most,
for the first of these, in parcel order:

* A direct jump or call (``BR_JUMP`` or ``BR_CALL``) that ends at or before
  the predicted end and is not the predicted taken slot. The block is cut
  after it, predicted taken with its decoded target. The jump takes a
  slot, so when two predicted conditional slots lie before it only the
  first is kept, and the second adds no history.
* The predicted taken slot is a direct jump, call or conditional branch
  whose decoded target differs from the predicted target. The target is
  replaced.
* A predicted slot at an offset where no instruction of the slot's kind
  ends, or a slot whose kind differs from the decoded one. The slot is
  removed, and the block continues to its next direct jump or call, which
  takes a slot and ends the block taken, or to parcel 15, with the
  remaining conditional slots kept as predicted. Every slot that shows
  this error is removed, so an aliased entry with two wrong slots leaves
  neither of them.

Conditional branches that the BTB missed, returns and indirect jumps are
left to the back end. A corrected block is marked ``SRC_PREDECODE``.

Micro-op cache unit
-------------------

``dif_uop_cache`` sits inside ``dif_fetch``. Its lookup runs beside the
instruction cache, with the RAM read in F1 and the hit in F2, and its fill
port comes from delivery through ``dif_fetch``. Its rules are given in
:doc:`fetch`.

.. list-table:: ``dif_uop_cache`` ports
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``lookup_i``, ``lookup_start_i``
     - in
     - logic, address
     - Read every way at the set of the block start, in F1. Never high
       together with ``fill_go_o``.
   * - ``cmp_i``, ``cmp_ok_i``
     - in
     - logic
     - The first F2 cycle of a block, and whether its lookup was made and
       its first page has a physical page without a fault, from the ITLB
       or from the start when fetch does not translate. A lookup made in
       the cycle of ``fence_i`` is never compared, because the flush of
       the same redirect drops its block.
   * - ``cmp_ppn_i``
     - in
     - ``PPN_W`` bits
     - Physical page of the block in its first F2 cycle. The lines are
       selected by tag alone, and this compare only gates the hit record,
       so the page can arrive late in the cycle.
   * - ``cmp_first_i``
     - in
     - logic
     - The F2 block is the first after reset or after a flush with
       ``all`` set, so only lines without carry-in hit.
   * - ``hit_o``, ``rec_o``
     - out
     - logic, ``uc_hit_t``
     - Result of the compare while ``cmp_i`` is high, else the result of
       the last compare. ``rec_o.no_fill`` is zero, and
       ``dif_fetch_control`` sets it.
   * - ``fill_valid_i``, ``fill_i``
     - in
     - logic, ``uc_fill_t``
     - Fill from delivery, always accepted. The unit itself ignores a
       fill for a block that crosses a page or for a carry-in block that
       starts on a page boundary, so such a fill never enters the buffer.
   * - ``fill_hold_i``
     - in
     - logic
     - The buffered fill may not write in this cycle.
       ``dif_fetch_control`` holds it from the cycle after a flush until
       the next block is accepted in F1. It must be high in the cycle
       after ``fence_i``, because a write in that cycle would advance its
       set's pointer although the fence clears its lines.
   * - ``fill_go_o``
     - out
     - logic
     - The buffered fill writes the arrays in this cycle, so no lookup is
       made.
   * - ``fence_i``
     - in
     - logic
     - FENCE.I or SFENCE.VMA accepted. Every valid bit is cleared at the
       end of the next cycle, and the fills of that cycle are dropped.
       Lookups made in the cycle of ``fence_i`` and in the next find no
       valid line.

.. list-table:: ``dif_fetch`` ports added for the micro-op cache
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``uc_fill_valid_i``, ``uc_fill_i``
     - in
     - logic, ``uc_fill_t``
     - Fill channel from delivery. Both default to zero, so a top level
       that does not connect them has no fills.
   * - ``resp_o``
     - out
     - ``fetch_resp_t``
     - Gains ``parcels_valid`` and the lookup record ``uc``.
   * - ``uc_fill_go_o``
     - out
     - logic
     - ``fill_go_o`` of the micro-op cache, for the trace.

Fetch control unit
------------------

``dif_fetch`` holds no logic of its own. It connects its units, and
``dif_fetch_control`` holds the F1 and F2 control that sits between them:
the F2 block and its two parts, the arbitration of the cache arrays and
the ITLB's second port, the response to delivery and the fetch events. It
takes the ports of ``dif_fetch`` on the FTQ, flush, redirect cause and
delivery sides, and the groups below towards the other units. Their rules
are those of :doc:`fetch`.

.. list-table:: ``dif_fetch_control`` ports towards the fetch units
   :header-rows: 1
   :widths: 30 12 58

   * - Ports
     - Unit
     - Meaning
   * - ``itlb_page_o``, ``itlb_result_i``, ``itlb_late_i``,
       ``itlb_translate_i``
     - ``dif_itlb``
     - Pages of the two lookup ports in F1, and their results in F2
   * - ``itlb_miss_valid_o``, ``itlb_miss_vpn_o``, ``itlb_miss_done_i``,
       ``itlb_miss_xlat_i``
     - ``dif_itlb``
     - Miss request of the first waiting part, and its translation
   * - ``fence_o``, ``sfence_o``, ``uc_fence_o``
     - all
     - FENCE.I and SFENCE.VMA accepted on the redirect port. The micro-op
       cache takes either.
   * - ``icache_lookup_o``, ``icache_rd_*_o``, ``icache_replay_*_o``,
       ``icache_replay_o``, ``icache_need_*_i``, ``icache_ppn_*_o``,
       ``icache_touch_o``, ``icache_hit_*_i``, ``icache_half_*_i``
     - ``dif_icache``
     - Lookup in F1 or in an F2 replay, the physical pages of the compare,
       and the hits and half lines in F2. The cache takes the start of the
       offered request (``icache_rd_*_o``) and of the F2 block
       (``icache_replay_*_o``), checks both against its held rows, and
       returns the rows that the lookup picked by ``icache_replay_o`` must
       read
   * - ``fill_req_*``, ``fill_done_*_i``, ``fill_fwd_*``
     - ``dif_icache_fill``
     - Buffer requests of the missing parts, the buffers that already hold
       their lines, and the lines of the buffers that the parts wait on
   * - ``fill_wr_left_i``, ``fill_go_o``, ``fill_issued_i``,
       ``prefetch_issued_i``
     - ``dif_icache_fill``
     - Half lines that the install has left and their grant by data bank,
       and the events of issued fills and prefetches
   * - ``f1_read_early_o``, ``probe_*``
     - ``dif_prefetch``, ``dif_icache``
     - Block read in F1, formed without the flush and equal to the F1 read
       in every cycle without one, and the probe of the tags with its grant
       and the hold while its set is installed
   * - ``uc_*``
     - ``dif_uop_cache``
     - Lookup in F1, compare in F2 with its page and first-block flag,
       the hit record, and the hold and grant of the buffered fill

Micro-op cache delivery units
-----------------------------

``dif_uop_issue``, ``dif_uop_fill`` and ``dif_uop_queue`` sit inside
``dif_deliver`` and carry the micro-op cache path of :doc:`deliver`.
``dif_predecode`` keeps the F3 register and the carry for both paths, and
exports the F3 block and its carry-in to ``dif_uop_issue``.

.. list-table:: ``dif_uop_issue`` ports
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``resp_load_i``, ``resp_i``
     - in
     - logic, ``fetch_resp_t``
     - The block that F3 takes in this cycle. Its stored transfers are
       decoded here and registered with it.
   * - ``f3_valid_i``, ``f3_i``, ``f3_carry_in_i``
     - in
     - logic, ``fetch_resp_t``, logic
     - The F3 block and the carry-in that predecode finds for it.
   * - ``final_rd_i``
     - in
     - ``ftq_final_t``
     - Final prediction of the F3 block, the read that predecode makes.
   * - ``path_empty_i``
     - in
     - logic
     - F4 and the instruction buffer are empty.
   * - ``path_older_i``
     - in
     - logic
     - F4 or the head of the instruction buffer holds a block older than
       the waiting block.
   * - ``wait_valid_o``, ``wait_idx_o``
     - out
     - logic, index
     - The waiting register holds a block, and its FTQ index. Decode takes
       only the instructions older than it.
   * - ``hit_o``, ``hit_leave_o``
     - out
     - logic
     - The F3 block takes the cache path, and leaves F3 in this cycle.
       Predecode then hands nothing to the aligner and writes no training
       data or correction for it.
   * - ``hit_carry_o``, ``hit_carry_parcel_o``, ``hit_target_o``
     - out
     - logic, parcel, address
     - Carry that the block leaves for the block at its target.
   * - ``queue_valid_o``, ``queue_drop_o``, ``queue_mask_o``,
       ``queue_uops_o``, ``queue_count_o``, ``queue_ready_i``
     - out, out, out, out, out, in
     - logic, logic, ``[15:0]``, ``uop_t [15:0]``, count, logic
     - Cached block offered to the queue, from the waiting register or
       from F3, with the micro-op count of its lines. ``queue_drop_o`` is
       set when the flush drops it.
   * - ``pd_info_valid_o``, ``pd_info_idx_o``, ``pd_info_o``,
       ``pd_redirect_valid_o``, ``pd_redirect_o``
     - out
     - see :doc:`deliver`
     - Training data and correction of a cached block.

.. list-table:: ``dif_uop_fill`` ports
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``block_valid_i``, ``block_i``, ``block_no_fill_i``,
       ``block_ppn_i``
     - in
     - logic, ``pd_block_t``, logic, PPN
     - Block passing from F3 to F4, with ``uc.no_fill`` and ``ppn_lo`` of
       its response.
   * - ``pd_info_valid_i``, ``pd_info_idx_i``, ``pd_info_i``
     - in
     - logic, index, ``pd_info_t``
     - Predecode's training data, one cycle after the block passes.
   * - ``dec_valid_i``, ``dec_uops_i``
     - in
     - ``[5:0]``, ``uop_t [5:0]``
     - Decode group that the queue takes in this cycle.
   * - ``fill_valid_o``, ``fill_o``
     - out
     - logic, ``uc_fill_t``
     - Registered fill, see :doc:`deliver`.
   * - ``busy_skip_o``, ``busy_skip_idx_o``
     - out
     - logic, index
     - A block that a collector would take passes while both collectors
       are busy, and is not filled. For the trace only.

.. list-table:: ``dif_uop_queue`` ports
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``dec_valid_i``, ``dec_uops_i``, ``dec_ready_o``
     - in, in, out
     - ``[5:0]``, ``uop_t [5:0]``, logic
     - Decode group in lane order. Lanes behind an illegal instruction
       can be empty while later lanes are valid, and the queue closes the
       gaps. Ready while the queue holds
       at most 74 micro-ops. A group offered while ``rst_ni`` is low is
       discarded, and one offered in the first cycle after it rises is
       taken as in any other cycle.
   * - ``hit_valid_i``, ``hit_drop_i``, ``hit_mask_i``, ``hit_uops_i``,
       ``hit_count_i``, ``hit_ready_o``
     - in, in, in, in, in, out
     - see ``dif_uop_issue``
     - Cached block, with the micro-op count of its lines, which is at
       least the number of lanes set. Ready while the queue's micro-ops
       and that count fit in 80, except that ready is low while ``rst_ni``
       is low and in the first cycle after it rises. Never valid together
       with a decode group.
   * - ``uop_valid_o``, ``uop_o``, ``uop_ready_i``, ``uop_cached_o``
     - out, out, in, out
     - bus
     - Rename bus, and the slots that came from the micro-op cache. Every
       valid bit is low while ``rst_ni`` is low and in the first cycle
       after it rises, whatever is offered on the inputs.

History and TAGE units
----------------------

The history manager and the two TAGE units sit inside ``dif_predict`` and
talk to ``dif_bpu``, ``dif_ftq`` and ``dif_bpu_train`` through the ports
below. Their rules are given in :doc:`predictors`.

``dif_hist`` holds ``G``, ``H``, ``P`` and the folds of every length.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``repair_i``
     - in
     - logic
     - P1 runs the first block after a winner in this cycle, so the state
       is first rebuilt from ``repair_ckpt_i`` and ``repair_update_i``.
   * - ``repair_ckpt_i``
     - in
     - ``hist_ckpt_t``
     - Checkpoint of the block that the winner named.
   * - ``repair_update_i``
     - in
     - ``hist_update_t``
     - Corrected history of that block.
   * - ``p1_fire_i``
     - in
     - logic
     - The block in P1 takes an FTQ entry, and its history is added at
       the end of the cycle.
   * - ``p1_update_i``
     - in
     - ``hist_update_t``
     - History of the P1 prediction.
   * - ``ckpt_o``
     - out
     - ``hist_ckpt_t``
     - State before the P1 block's own update, after any repair in the
       same cycle. It is the block's checkpoint and the input of every
       predictor hash.

``dif_tage`` holds T1 to T8 and their row flags, hashes rows and tags in
P1 and decides directions in P2.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rd_en_i``, ``rd_start_i``, ``rd_hist_i``
     - in
     - logic, address, ``hist_ckpt_t``
     - P1 lookup of a block start with the history before its update.
   * - ``epoch_i``, ``use_alt_i``
     - in
     - logic, ``[USE_ALT_W-1:0]``
     - Reset epoch and ``USE_ALT``, sampled with the P1 lookup.
   * - ``t0_ctr_i``
     - in
     - ``t0_row_t``
     - T0 counters of the block in P2, from ``dif_bimodal``.
   * - ``p2_taken_o``, ``p2_dir_src_o``
     - out
     - ``[SLOTS-1:0]``, ``dir_src_e [SLOTS-1:0]``
     - P2 direction of each slot index and the table that gave it.
   * - ``p2_meta_o``
     - out
     - ``tage_meta_t``
     - Rows, tags, reads, provider, altpred and direction of the block in
       P2, for its FTQ metadata.
   * - ``wr_i``
     - in
     - ``tage_write_t [TAGE_TABLES-1:0]``
     - One training write per table and cycle. The flag rule is applied
       here.
   * - ``u_reset_i``
     - in
     - logic
     - Sets every row flag at the end of the cycle.
   * - ``sweep_i``, ``sweep_row_i``
     - in
     - logic, ``[TAGE_ROW_W-1:0]``
     - Post-reset sweep, writing both banks of the row, and of the row
       that shares its array word, to zero.

``dif_tage_train`` computes the TAGE updates of one committed block per
cycle, keeps the forwarding buffers, ``USE_ALT``, the allocation LFSR and
the useful-reset counter. Its parameter ``U_RESET_PERIOD`` is ``N``.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``hart_id_i``, ``sweep_i``
     - in
     - ``[XLEN-1:0]``, logic
     - The LFSR is loaded from the hart ID while the sweep runs.
   * - ``train_i``
     - in
     - ``tage_train_t``
     - The block committed in the previous cycle, from ``dif_bpu_train``
       in its T2 stage, with the slots that TAGE trains, their outcomes,
       the T0 counters as T0 training uses them and the FTQ metadata.
   * - ``wr_o``
     - out
     - ``tage_write_t [TAGE_TABLES-1:0]``
     - Registered writes, one cycle after ``train_i``.
   * - ``u_reset_o``, ``epoch_o``, ``use_alt_o``
     - out
     - logic, logic, ``[USE_ALT_W-1:0]``
     - Registered. ``u_reset_o`` is high in the cycle of the N-th
       update's writes, and ``epoch_o`` and ``use_alt_o`` change at the end
       of the cycle in which the writes of their update are made.
   * - ``alloc_o``, ``decay_o``
     - out
     - ``[SLOTS-1:0][3:0]``, ``[SLOTS-1:0]``
     - Registered, with ``wr_o``. Table allocated and decay of each slot,
       for the trace.
   * - ``train_valid_o``
     - out
     - logic
     - Registered, with ``wr_o``. The block trained at least one slot.

``dif_bpu_train`` adds the output ``tage_train_o`` (``tage_train_t``) in
its T2 stage, the cycle after a commit.

Return stack and ITTAGE units
-----------------------------

``dif_ras`` holds the committed stack, the in-flight buffer and the
speculative state of the return stack.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``repair_i``, ``repair_ckpt_i``, ``repair_update_i``
     - in
     - logic, ``ras_ckpt_t``, ``ras_update_t``
     - The state is first rebuilt from the named block's checkpoint and
       its corrected operation, in the same cycle as the history repair.
   * - ``p1_fire_i``, ``p1_update_i``
     - in
     - logic, ``ras_update_t``
     - The P1 block takes an FTQ entry, and its operation is applied at
       the end of the cycle.
   * - ``commit_i``, ``commit_op_i``
     - in
     - logic, ``ras_op_e``
     - Commit step in cycle ``c + 2`` for the commit of cycle ``c``.
   * - ``top_valid_o``, ``top_addr_o``
     - out
     - logic, ``[RAS_ADDR_W-1:0]``
     - The stack is not empty, and its top address, after any repair in
       the same cycle. P1 takes a return's target from them.
   * - ``ckpt_o``
     - out
     - ``ras_ckpt_t``
     - State before the P1 block's own operation, after any repair in the
       same cycle. It is the block's checkpoint.
   * - ``full_o``
     - out
     - logic
     - All in-flight buffer entries are in flight in the state of
       ``ckpt_o``, so P1 waits.

``dif_ittage`` holds the base table and I1 to I6 in ``dif_ram_1r1w``,
hashes rows and tags in P1 and prepares the target in P2.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rd_en_i``, ``rd_start_i``, ``rd_hist_i``
     - in
     - logic, address, ``hist_ckpt_t``
     - P1 lookup of a block start with the history before its update.
   * - ``regions_i``
     - in
     - ``itt_region_t [REGIONS-1:0]``
     - Region table as the predictions see it, read in P2.
   * - ``p2_valid_o``, ``p2_target_o``, ``p2_src_o``
     - out
     - logic, address, ``[ITTAGE_SRC_W-1:0]``
     - ITTAGE has a target for the block in P2, the target, and the table
       that gave it (7 for none).
   * - ``p2_meta_o``
     - out
     - ``itt_meta_t``
     - Rows, tags, hits, useful bits, provider entry, the region that the
       provider's pointer names in P2 (``provider_high``) and target used,
       for the FTQ metadata.
   * - ``wr_i``
     - in
     - ``itt_write_t [ITTAGE_TABLES:0]``
     - One training write per table and cycle, index 0 for the base table.
   * - ``sweep_i``, ``sweep_row_i``
     - in
     - logic, ``[ITTAGE_ROW_W-1:0]``
     - Post-reset sweep writing every table's row to zero.

``dif_ittage_train`` computes the ITTAGE update of one committed block per
cycle, and keeps the forwarding buffers and the region table. Each
buffered write also keeps the region of the committed target that it
stored, so a forwarded target is judged by the address that it was
written with.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sweep_i``
     - in
     - logic
     - The region table and its pointer are cleared while the sweep runs.
   * - ``train_i``
     - in
     - ``itt_train_t``
     - The block committed in the previous cycle, from ``dif_bpu_train``
       in its T2 stage, when its new entry's taken slot is an indirect
       jump or call.
   * - ``lfsr_i``
     - in
     - ``[LFSR_W-1:0]``
     - The allocation LFSR as this update uses it, from
       ``dif_tage_train``.
   * - ``attempt_o``
     - out
     - logic
     - This update makes an allocation attempt. It does not depend on
       ``lfsr_i``, and steps the LFSR.
   * - ``wr_o``
     - out
     - ``itt_write_t [ITTAGE_TABLES:0]``
     - Registered writes, one cycle after ``train_i``.
   * - ``regions_o``
     - out
     - ``itt_region_t [REGIONS-1:0]``
     - Region table for predictions. A change made for the commit of cycle
       ``c`` appears in cycle ``c + 4``, the P2 cycle of the first block
       that sees the writes.
   * - ``alloc_o``, ``train_valid_o``
     - out
     - ``[ITTAGE_SRC_W-1:0]``, logic
     - Registered, with ``wr_o``. Table allocated (0 for none), and the
       block trained ITTAGE.

``dif_tage_train`` adds ``lfsr_o`` (the LFSR value that the update in T2
uses) and ``itt_attempt_i``. The LFSR steps when either TAGE or ITTAGE
made an allocation attempt. ``dif_bpu_train`` adds ``itt_train_o``
(``itt_train_t``) in its T2 stage and the registered ``ras_commit_o`` and
``ras_commit_op_o`` (``ras_op_e``) in cycle ``c + 2``, taken from the
retire record's ``ras_op``. The FTQ fills ``ras_op`` from the operation
that it records per entry, or from the corrected operation of a back-end
redirect that names the committing block in the same cycle.

``dif_bpu`` takes the stack top and ``full_o`` in P1, ITTAGE's P2 result,
and drives the stack operation of P1 and of every repair. It writes the P3
prediction through the FTQ's P3 write port (``p3_write_i``, ``p3_idx_i``,
``p3_pred_i``), and the FTQ's checkpoint array holds ``ckpt_t``. The FTQ
also keeps in flops, per entry, the recorded stack operation and the call
and return masks of the block's predecode information. The
checkpoint that the array returns is kept one more cycle in
``dif_ckpt_keep`` for the repair of a P3 override. The ports of
``dif_bpu`` for the return stack, ITTAGE and P3 are listed below, and
:doc:`ftq` gives the FTQ's side.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ras_top_valid_i``, ``ras_top_addr_i``, ``ras_full_i``
     - in
     - logic, ``[RAS_ADDR_W-1:0]``, logic
     - Stack top and occupancy from ``dif_ras`` in P1. The top is kept
       with the block for P2. While ``ras_full_i`` is high,
       ``alloc_valid_o`` is low and P1 holds its address.
   * - ``itt_valid_i``, ``itt_target_i``, ``itt_src_i``, ``itt_meta_i``
     - in
     - logic, address, ``[ITTAGE_SRC_W-1:0]``, ``itt_meta_t``
     - ITTAGE's result for the block in P2. The first three are
       registered with the block for P3, and ``itt_meta_i`` goes into the
       P2 metadata.
   * - ``p1_ras_update_o``
     - out
     - ``ras_update_t``
     - Stack operation of the P1 prediction, applied with ``p1_fire_o``
       and recorded by the FTQ with the allocation.
   * - ``repair_ras_update_o``
     - out
     - ``ras_update_t``
     - Corrected stack operation, valid with ``repair_o``.
   * - ``repair_kept_o``
     - out
     - logic
     - With ``repair_o``, the repair is a P3 override's and uses the
       checkpoint that ``dif_ckpt_keep`` kept from the previous cycle's
       read.
   * - ``redirect_ras_op_i``
     - in
     - ``ras_op_e``
     - From the FTQ, the operation of the branch that ends at the back-end
       redirect's offset, used when the cause is a mispredict and
       ``taken`` is set.
   * - ``ras_op_write_o``, ``ras_op_idx_o``, ``ras_op_o``
     - out
     - logic, index, ``ras_op_e``
     - In the winning cycle, the winner's corrected stack operation for
       the block it names. An override that loses needs no record,
       because the older winner frees its block.
   * - ``p3_write_o``, ``p3_idx_o``, ``p3_pred_o``
     - out
     - logic, index, ``block_pred_t``
     - P3 prediction of a block that no registered P3 or P4 override
       frees in its P3 cycle. A back-end or predecode redirect that frees
       the block does not stop the write, which then lands in a freed
       entry.

The P3 override is registered at the end of the P3 cycle and wins in the
next cycle over a P2 override. When both are decided in the same cycle,
the P3 override is of the block before the P2 override's block, and P1
takes the P3 target. ``final_set_o`` is dropped in a cycle with a
registered P3 override, because that override or an older winner always
frees the block in P3.

Corrector, loop predictor and L2 BTB units
------------------------------------------

``dif_sc`` holds the corrector's four tables in ``dif_ram_1r1w``, hashes
their rows in P1 and forms the partial sums in P2.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rd_en_i``, ``rd_start_i``, ``rd_hist_i``
     - in
     - logic, address, ``hist_ckpt_t``
     - P1 lookup of a block start with the history before its update.
   * - ``p2_part_o``
     - out
     - ``sc_part_t``
     - Partial sum of each bank for the block in P2, from the counters
       read. ``dif_bpu`` registers it for P3.
   * - ``p2_meta_o``
     - out
     - ``sc_meta_t``
     - Rows and counters read, for the FTQ metadata.
   * - ``wr_i``
     - in
     - ``sc_write_t [SC_TABLES-1:0]``
     - One training write per table and cycle.
   * - ``sweep_i``, ``sweep_row_i``
     - in
     - logic, ``[SC_ROW_W-1:0]``
     - Post-reset sweep writing every row to zero.

``dif_sc_train`` computes the corrector update of one committed block per
cycle and holds ``theta``, ``TC`` and the forwarding buffers.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``train_i``
     - in
     - ``sc_train_t``
     - The block committed in the previous cycle, from ``dif_bpu_train``
       in its T2 stage, with the slots that TAGE trains and the sums as
       the block formed them.
   * - ``wr_o``
     - out
     - ``sc_write_t [SC_TABLES-1:0]``
     - Registered writes, one cycle after ``train_i``.
   * - ``theta_o``
     - out
     - ``[SC_THETA_W-1:0]``
     - ``theta`` for P3. A change made for the commit of cycle ``c``
       appears in cycle ``c + 5``, the P3 cycle of the first block that
       sees the writes.
   * - ``theta_now_o``
     - out
     - ``[SC_THETA_W-1:0]``
     - The register itself, for the trace's ``sc_theta``. It changes with
       the table writes, so a change made for the commit of cycle ``c``
       appears in cycle ``c + 3``.

``dif_loop_pred`` holds the 64 loop entries and the four trackers in
flops.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``p2_cond_i``, ``p2_key_i``
     - in
     - ``[SLOTS-1:0]``, ``[SLOTS-1:0][LOOP_KEY_W-1:0]``
     - Conditional slots of the P2 prediction and their keys.
   * - ``p2_hit_o``
     - out
     - ``loop_hit_t [SLOTS-1:0]``
     - Entry found for each slot, registered by ``dif_bpu`` for P3.
   * - ``p3_key_i``, ``p3_hit_i``
     - in
     - ``[SLOTS-1:0][LOOP_KEY_W-1:0]``, ``loop_hit_t [SLOTS-1:0]``
     - Keys and registered lookups of the block in P3.
   * - ``p3_valid_o``, ``p3_dir_o``
     - out
     - ``[SLOTS-1:0]``, ``[SLOTS-1:0]``
     - The loop predictor decides the slot, and its direction. Only
       registered values and the trackers feed them.
   * - ``p3_fire_i``, ``p3_outcome_i``
     - in
     - logic, ``loop_outcome_t [SLOTS-1:0]``
     - The P3 block is not freed in its P3 cycle, and the slots of its P3
       prediction that add a history bit and whose entry hit, with their
       directions. Applied at the end of the cycle. A slot without a
       tracker allocates one only when ``p3_hit_i`` shows a confident
       entry, and the tracker takes that entry's ``dir``.
   * - ``ckpt_o``
     - out
     - ``loop_ckpt_t``
     - Trackers before this cycle's P3 update, which is the P3 block's
       checkpoint.
   * - ``repair_i``, ``repair_ckpt_i``, ``repair_outcome_i``
     - in
     - logic, ``loop_ckpt_t``, ``loop_outcome_t [SLOTS-1:0]``
     - Restore the trackers from a checkpoint and apply the outcomes to
       matching trackers by their own ``dir``, without allocation. Never in
       the same cycle as ``p3_fire_i``.
   * - ``train_i``
     - in
     - ``loop_train_t``
     - Commit of cycle ``c``, valid in cycle ``c + 3``, when the entries
       are looked up and written. ``start`` is the key of offset 0,
       ``committed`` and ``taken`` are the commit's masks, and
       ``branch_end`` is ``pd_info.br_end``, zero for a block whose
       predecode information never arrived. Every entry whose key is an
       end in both ``committed`` and ``branch_end`` trains. ``wrong``,
       ``outcome`` and ``key`` give the held prediction's conditional
       slots at such an end that were mispredicted, which allocate when no
       entry holds their key.

``dif_btb_l2`` holds the eight way RAMs of the L2 (``dif_ram_1rw``), whose
words carry the valid and round bits, the update requests with their
window of accepted updates, and the read, compare and write of each
update.

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rd_en_i``, ``rd_start_i``
     - in
     - logic, address
     - P1 lookup. It is dropped in a cycle in which an update holds the
       port.
   * - ``rd_lost_o``
     - out
     - logic
     - An update holds the port in this cycle (its read cycle, or its
       write cycle when it writes), so the P1 block gets no lookup. It
       comes from registers and does not depend on ``rd_en_i``.
   * - ``p2_hit_o``, ``p2_way_o``, ``p2_entry_o``
     - out
     - logic, ``[L2_WAY_W-1:0]``, ``btb_entry_t``
     - Lookup of the block in P2, from the words read in its P1 cycle.
       ``dif_bpu`` registers them for P3 and P4.
   * - ``train_i``
     - in
     - ``l2_train_t``
     - The block committed in the previous cycle, from ``dif_bpu_train``
       in its T2 stage. ``mask`` names the indirect slot whose target
       ITTAGE owns, ``l1_found`` is set when the block hit the L1 or found
       a forwarded L1 write, ``l1_holds`` when in addition ``O`` matches
       the new entry, and
       ``l2_same`` is set when the L2 entry that hit matches the entry
       that the block used, under ``mask``, from the final record's
       ``l2_same`` and ``l2_same_but``.
   * - ``write_o``
     - out
     - logic
     - An update writes the RAM in this cycle, cycle ``c + 4``.
   * - ``sweep_i``, ``sweep_set_i``
     - in
     - logic, ``[L2_SET_W-1:0]``
     - Post-reset sweep writing every word to zero. The read is dropped
       meanwhile.

``dif_bpu_train`` adds ``sc_train_o`` (``sc_train_t``) and ``l2_train_o``
(``l2_train_t``) in its T2 stage and ``loop_train_o`` (``loop_train_t``) in
cycle ``c + 3``. It forms the corrector's sums with ``sc_part`` and
``sc_tage_term`` from the metadata. The final prediction's slots, which
the T0 and TAGE rules compare with, come from the retire record's
``final_meta`` (``pred_final_t``), which the FTQ writes in the cycle the
block becomes final, together with the L2 entry of a block made final from
the L2 and the ``l2_same`` and ``l2_same_but`` flags. That entry is then the entry the block
used at prediction, for ``l2_train_o.used`` and for the old entry of the
new BTB entry's rules. P3 forms the flags by comparing the registered L2
entry with the entry that P2 used. Loop training takes the block start and
the committed and taken masks from the commit, the branch ends from the
retire record's predecode information, and the slots that may
allocate, with their keys and predicted directions, from the retire
record's ``slots``, the prediction that the entry holds at commit.

``dif_bpu`` registers the corrector's partial sums, the loop lookups and
the L2 lookup with each block, and takes ``theta_o`` in P3. Its P3 stage forms the P3 prediction and the per-bank directions
without the loop predictor, updates the trackers, and writes the tracker
checkpoint through the FTQ's loop checkpoint port (``loop_write_i``,
``loop_idx_i``, ``loop_ckpt_i``). Its P4 stage writes the P4 prediction
through ``p4_write_i``, ``p4_idx_i`` and ``p4_pred_i``, bypassed to the
final read in the same cycle like the P3 write. The FTQ has a final mark
and a ``pred_final_t`` write for each of P3 and P4, because a P3 block and
an older P4 block can become final in the same cycle, and the FTQ treats
``RSRC_P4`` as an override like ``RSRC_P3`` (``keep_next``, the successor
allocating after the named block). The P4 override is registered at the end
of the P4 cycle like the P3 override, and the checkpoint is kept two
cycles for its repair. The pipeline's P4 stage and arbitration may sit in
a module of their own.

``dif_bpu`` keeps P1, P2 and the arbiter. P3 and P4 sit in
``dif_bpu_late``, and the repair that follows a winner in
``dif_bpu_repair``, both instantiated inside ``dif_bpu``. The corrector,
the L2 BTB and ITTAGE take their P1 lookup from ``tage_rd_en_o`` and
``tage_rd_start_o``. The ports that ``dif_bpu`` adds for the later
predictors are:

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sc_part_i``, ``sc_meta_i``
     - in
     - ``sc_part_t``, ``sc_meta_t``
     - Corrector result of the block in P2. The sums are registered for
       P3 and the metadata goes into the P2 metadata.
   * - ``sc_theta_i``
     - in
     - ``[SC_THETA_W-1:0]``
     - ``theta_o`` of ``dif_sc_train``, compared in P3.
   * - ``loop_p2_cond_o``, ``loop_p2_key_o``, ``loop_p2_hit_i``
     - out, out, in
     - see ``dif_loop_pred``
     - P2 lookup of the conditional slots of the P2 prediction.
   * - ``loop_p3_key_o``, ``loop_p3_hit_o``, ``loop_p3_valid_i``,
       ``loop_p3_dir_i``
     - out, out, in, in
     - see ``dif_loop_pred``
     - P3 decision from the registered lookup.
   * - ``loop_p3_fire_o``, ``loop_p3_outcome_o``, ``loop_ckpt_i``
     - out, out, in
     - see ``dif_loop_pred``
     - Tracker update of the P3 block and its checkpoint.
   * - ``loop_repair_o``, ``loop_repair_ckpt_o``,
       ``loop_repair_outcome_o``
     - out
     - see ``dif_loop_pred``
     - Tracker repair, in the cycle of the history repair.
   * - ``l2_rd_lost_i``
     - in
     - logic
     - ``rd_lost_o`` of ``dif_btb_l2`` in P1, kept with an allocated block.
   * - ``l2_hit_i``, ``l2_way_i``, ``l2_entry_i``
     - in
     - logic, ``[L2_WAY_W-1:0]``, ``btb_entry_t``
     - L2 lookup of the block in P2, registered for P3 and P4.
   * - ``repair_kept2_o``
     - out
     - logic
     - With ``repair_o``, the repair is a P4 override's and uses the
       checkpoint that ``dif_ckpt_keep`` kept two cycles from the P2 read.
   * - ``final_meta_o``
     - out
     - ``pred_final_t``
     - Final record of the block marked on ``final_set_o``.
   * - ``p4_write_o``, ``p4_idx_o``, ``p4_pred_o``
     - out
     - logic, index, ``block_pred_t``
     - P4 prediction of a block that no registered P4 override frees in
       its P4 cycle. A back-end or predecode redirect that frees the block
       does not stop the write.
   * - ``p4_final_o``, ``p4_final_meta_o``
     - out
     - logic, ``pred_final_t``
     - Final mark and record of the P4 block, dropped in a cycle with a
       registered P4 override, which always frees that block.
   * - ``loop_write_o``, ``loop_idx_o``, ``loop_ckpt_o``, ``loop_ckpt_rd_i``
     - out, out, out, in
     - logic, index, ``loop_ckpt_t``, ``loop_ckpt_t``
     - Tracker checkpoint of the P3 block into the FTQ, and the FTQ's
       read for the repair of a redirect.

P3 forms the corrector sum of each bank from the registered partial sum
and the TAGE term that P2 worked out from TAGE's metadata and the T0
counter. It builds the P3 and L2 predictions for all four pairs of
directions and compares each P3 candidate with the P2 prediction before
the directions are known, so that only selects follow the sum compare.
The L2 prediction is registered into P4, where a compare of registered
values decides the P4 override.
