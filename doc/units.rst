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
     - ``dif_bpu``, ``dif_fag``, ``dif_l0_btb``, ``dif_btb_l1``,
       ``dif_bimodal``, ``dif_hist``, ``dif_tage``, ``dif_tage_train``,
       ``dif_ftq``, ``dif_bpu_train``
     - Prediction P1 to P4, redirect arbitration, FTQ, training
   * - ``dif_fetch``
     - ``dif_itlb``, ``dif_icache``, ``dif_icache_fill``, ``dif_prefetch``
     - F1 and F2: translation, tags, data, fills, prefetch
   * - ``dif_deliver``
     - ``dif_predecode``, ``dif_aligner``, ``dif_ibuf``, ``dif_decode``,
       ``dif_rvc_expand``, ``dif_decoder``, ``dif_uop_queue``
     - F3 to F6: predecode, alignment, decode, rename bus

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
     - P3: final for a block that hit in the L1 BTB
     - F3: predecode, once the prediction is final
   * - t+3
     - P4: final for a block that missed in the L1 BTB
     - F4: aligner and instruction buffer
   * - t+4
     -
     - F5: decode, up to six instructions
   * - t+5
     -
     - F6: micro-op queue output register drives the bus

A back-end redirect accepted in cycle t flushes the whole fetch side in t,
runs P1 and F1 for its target in t+1, and drives the first micro-op on the
bus in t+6 when the ITLB and cache hit.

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
       block after reset, a redirect or an override, whose ``start_hi``
       then holds target bits 63 to 48. Other blocks carry the sign
       extension of ``start[47]`` there. A block is offered in the cycle
       it enters P1 when no older block waits.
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
       lies in another page. A block waits here while the faulting part's
       fill or translation is pending, so every valid response is final.
   * - ``final_rd_idx``, ``final_rd`` (``ftq_final_t``)
     - deliver, predict
     - Combinational read of a block's prediction. ``final_pred`` is set
       once no stage can change it, including in the cycle that the P3 or
       P4 decision is made. Predecode waits for it.
   * - ``pd_info_valid``, ``pd_info_idx``, ``pd_info`` (``pd_info_t``)
     - deliver, predict
     - Branch positions, kinds and direct targets of a block, written once
       per block before its first micro-op reaches the bus.
   * - ``pd_redirect_valid``, ``pd_redirect`` (``pd_redirect_t``)
     - deliver, predict
     - Registered at the end of F3. Carries the block's corrected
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
  removed, and the block continues to its next direct jump or call, or to
  parcel 15, with the remaining conditional slots kept as predicted.

Conditional branches that the BTB missed, returns and indirect jumps are
left to the back end. A corrected block is marked ``SRC_PREDECODE``.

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
