// Prediction pipeline P1 to P3

`include "dif_assert.svh"

module dif_bpu
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start after the sweep
    input logic [VADDR_W-1:0] reset_vector_i,
    input logic               sweep_busy_i,
    input logic               sweep_last_i,

    // L0 lookup
    output logic      [VADDR_W-1:0] l0_start_o,
    input  logic                    l0_hit_i,
    // The pipeline needs neither the L0 tag nor the fence fields of a redirect.
    /* verilator lint_off UNUSEDSIGNAL */
    input  l0_entry_t               l0_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // L1 and T0 reads
    output logic                    l1_rd_en_o,
    output logic     [L1_SET_W-1:0] l1_rd_set_o,
    input  l1_line_t [ L1_WAYS-1:0] l1_lines_i,
    input  logic     [ L1_WAYS-1:0] l1_valid_i,
    output logic                    t0_rd_en_o,
    output logic     [T0_ROW_W-1:0] t0_rd_row_o,
    input  t0_row_t                 t0_ctr_i,

    // TAGE lookup in P1 and directions in P2
    output logic                     tage_rd_en_o,
    output logic       [VADDR_W-1:0] tage_rd_start_o,
    input  logic       [  SLOTS-1:0] tage_taken_i,
    input  dir_src_e   [  SLOTS-1:0] tage_dir_src_i,
    input  tage_meta_t               tage_meta_i,

    // ITTAGE result of the block in P2
    input logic                         itt_valid_i,
    input logic      [     VADDR_W-1:0] itt_target_i,
    input logic      [ITTAGE_SRC_W-1:0] itt_src_i,
    input itt_meta_t                    itt_meta_i,

    // Return stack top and occupancy in P1
    input logic                  ras_top_valid_i,
    input logic [RAS_ADDR_W-1:0] ras_top_addr_i,
    input logic                  ras_full_i,

    // History and stack update in P1, and repair after a winner
    output logic                         p1_fire_o,
    output hist_update_t                 p1_update_o,
    output ras_update_t                  p1_ras_update_o,
    output logic         [FTQ_IDX_W-1:0] ckpt_rd_idx_o,
    output logic                         repair_o,
    output logic                         repair_kept_o,
    output hist_update_t                 repair_update_o,
    output ras_update_t                  repair_ras_update_o,

    // FTQ allocation, rewrite and final mark
    output logic                         alloc_valid_o,
    output logic                         alloc_restart_o,
    output logic        [VADDR_HI_W-1:0] alloc_start_hi_o,
    output block_pred_t                  alloc_pred_o,
    input  logic                         alloc_ready_i,
    input  logic        [ FTQ_IDX_W-1:0] alloc_idx_i,
    output logic                         p2_write_o,
    output logic        [ FTQ_IDX_W-1:0] p2_idx_o,
    output block_pred_t                  p2_pred_o,
    output pred_meta_t                   p2_meta_o,
    output logic                         p3_write_o,
    output logic        [ FTQ_IDX_W-1:0] p3_idx_o,
    output block_pred_t                  p3_pred_o,
    output logic                         final_set_o,
    output logic        [ FTQ_IDX_W-1:0] final_idx_o,

    // FTQ occupancy
    input logic [  FTQ_IDX_W-1:0] head_i,
    input logic [    FTQ_IDX_W:0] count_i,
    input logic [FTQ_ENTRIES-1:0] held_i,
    input logic [    FTQ_IDX_W:0] keep_i,

    // Redirects and the winner
    input  logic         redirect_valid_i,
    input  logic         redirect_ready_i,
    // Repair uses only the slots and start bits of the named block, and the
    // fence fields of a redirect are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t    redirect_i,
    input  block_pred_t  redirect_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ras_op_e      redirect_ras_op_i,
    input  logic         pd_redirect_valid_i,
    input  pd_redirect_t pd_redirect_i,
    output win_t         win_o,
    output flush_t       flush_o,

    // Stack operation of the winner, recorded for its block
    output logic                    ras_op_write_o,
    output logic    [FTQ_IDX_W-1:0] ras_op_idx_o,
    output ras_op_e                 ras_op_o,

    // Events and trace of the pipeline
    output perf_events_t events_o,
    output trace_t       trace_o
);

  localparam int unsigned CountW = FTQ_IDX_W + 1;
  localparam int unsigned KeyW = FTQ_IDX_W + OFFSET_W;
  localparam logic [OFFSET_W-1:0] BlockEnd = OFFSET_W'(PARCELS - 1);

  // Check an index from another unit, which may lie outside the ring
  function automatic logic held(logic [FTQ_ENTRIES-1:0] held_vector, logic [FTQ_IDX_W-1:0] idx);
    return (idx < FTQ_IDX_W'(FTQ_ENTRIES)) && held_vector[idx];
  endfunction

  // Kind of the slot that a prediction ends taken at. Helpers take whole
  // structs and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic br_kind_e taken_kind(block_pred_t pred);
    br_kind_e kind;
    kind = BR_NONE;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pred.taken && pred.slots[slot].valid && pred.slots[slot].taken &&
          (pred.slots[slot].offset == pred.end_offset)) begin
        kind = pred.slots[slot].kind;
      end
    end
    return kind;
  endfunction

  // Take a return's target from the stack top read in the block's P1 cycle
  function automatic block_pred_t return_from_stack(block_pred_t pred, logic top_valid,
                                                    logic [RAS_ADDR_W-1:0] top_addr);
    block_pred_t result;
    result = pred;
    if (top_valid && (taken_kind(pred) == BR_RET)) begin
      result.target  = {top_addr, 1'b0};
      result.tgt_src = TGT_RAS;
    end
    return result;
  endfunction

  // History that a back-end redirect leaves for the block it names
  function automatic hist_update_t backend_update(slot_pred_t [SLOTS-1:0] slots,
                                                  logic [1:0] start_low, redirect_cause_e cause,
                                                  logic [OFFSET_W-1:0] offset, logic taken);
    hist_update_t update;
    logic         mispredict;
    update     = '0;
    mispredict = cause == CAUSE_MISPREDICT;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slots[slot].valid && (slots[slot].kind == BR_COND)) begin
        if (slots[slot].offset < offset) begin
          update.bits[update.count[0]] = 1'b0;
          update.count = update.count + 1'b1;
        end else if (mispredict && (slots[slot].offset == offset)) begin
          update.bits[update.count[0]] = taken;
          update.count = update.count + 1'b1;
        end
      end
    end
    if (mispredict && taken) begin
      update.taken     = 1'b1;
      update.path_bits = start_low + offset[1:0];
    end
    return update;
  endfunction

  // Stack operation that a back-end redirect leaves for the block it names.
  // The FTQ finds the kind of branch that ends at the redirect's offset.
  function automatic ras_update_t backend_ras_update(
      logic [VADDR_W-1:0] start, redirect_cause_e cause, logic [OFFSET_W-1:0] offset, logic taken,
      ras_op_e op_at_offset);
    ras_update_t               update;
    logic        [VADDR_W-1:0] after;
    update      = '0;
    after       = fall_through(start, offset);
    update.addr = after[VADDR_W-1:1];
    if ((cause == CAUSE_MISPREDICT) && taken) begin
      update.op = op_at_offset;
    end
    return update;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // P1 state
  logic         [     VADDR_W-1:0] p1_start;
  logic         [  VADDR_HI_W-1:0] p1_start_hi;
  logic                            p1_restart;
  logic                            p1_active;
  logic                            p1_fire;
  logic                            p1_may_fire;
  logic                            use_reset_vector;
  block_pred_t                     p1_pred;

  // P2 state
  logic                            p2_valid_q;
  logic         [   FTQ_IDX_W-1:0] p2_idx_q;
  logic         [     VADDR_W-1:0] p2_start_q;
  logic         [    OFFSET_W-1:0] p2_p1_end_q;
  logic                            p2_p1_taken_q;
  logic         [     VADDR_W-1:0] p2_p1_target_q;
  hist_update_t                    p2_p1_update_q;
  ras_op_e                         p2_p1_ras_op_q;
  logic                            p2_l0_hit_q;
  btb_entry_t                      p2_l0_entry_q;
  logic         [    L1_TAG_W-1:0] p2_tag_q;
  logic                            p2_top_valid_q;
  logic         [  RAS_ADDR_W-1:0] p2_top_addr_q;
  logic                            p2_kill;
  hist_update_t                    p2_update;
  ras_update_t                     p2_ras_update;
  logic                            p2_differs;
  logic         [     L1_WAYS-1:0] way_first;
  logic         [     L1_WAYS-1:0] way_differs;
  logic                            l0_differs;

  logic                            p2_override;
  logic         [     L1_WAYS-1:0] way_hit;
  logic                            l1_hit;
  logic         [    L1_WAY_W-1:0] l1_way;
  block_pred_t  [     L1_WAYS-1:0] way_pred;
  block_pred_t                     l0_pred;
  block_pred_t                     p2_pred;
  btb_entry_t                      p2_entry;

  // Registered P2 override
  logic                            override_q;
  logic         [   FTQ_IDX_W-1:0] override_idx_q;
  logic         [     VADDR_W-1:0] override_target_q;
  ras_op_e                         override_ras_op_q;

  // P3 state
  logic                            p3_valid_q;
  logic         [   FTQ_IDX_W-1:0] p3_idx_q;
  block_pred_t                     p3_p2_pred_q;
  ras_op_e                         p3_p2_ras_op_q;
  logic                            p3_itt_valid_q;
  logic         [     VADDR_W-1:0] p3_itt_target_q;
  logic         [ITTAGE_SRC_W-1:0] p3_itt_src_q;
  logic                            p3_kill;
  dir_src_e     [       SLOTS-1:0] p3_alt_q;
  logic         [       SLOTS-1:0] p3_alt_used_q;
  dir_src_e     [       SLOTS-1:0] p2_alt;
  logic         [       SLOTS-1:0] p2_alt_used;
  logic                            p3_indirect;
  block_pred_t                     p3_pred;
  hist_update_t                    p3_update;
  ras_update_t                     p3_ras_update;
  hist_update_t                    p3_p2_update;
  logic                            p3_differs;
  logic                            p3_override;

  // Registered P3 override
  logic                            override3_q;
  logic         [   FTQ_IDX_W-1:0] override3_idx_q;
  logic         [     VADDR_W-1:0] override3_target_q;
  ras_op_e                         override3_ras_op_q;

  // Arbitration
  logic                            empty;
  logic                            backend_valid;
  logic                            pd_valid;
  logic         [        KeyW-1:0] backend_key;
  logic         [        KeyW-1:0] pd_key;
  logic         [        KeyW-1:0] p2_key;
  logic         [        KeyW-1:0] override_key;
  logic         [        KeyW-1:0] override3_key;
  logic                            backend_win;
  logic                            pd_win;
  logic                            p3_win;
  logic                            p2_win;
  logic                            override_win;
  logic                            reset_win;

  // Repair of history and return stack
  logic                            repair_d;
  logic                            repair_kept_d;
  hist_update_t                    repair_update_d;
  ras_update_t                     repair_ras_update_d;
  logic                            repair_q;
  logic                            repair_kept_q;
  hist_update_t                    repair_update_q;
  ras_update_t                     repair_ras_update_q;

  // Run P1 with the L0 lookup, RAM reads and allocation. A P3 override decided
  // in the same cycle as a P2 override is of an older block and wins next cycle.
  dif_fag u_fag (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .win_i             (win_o),
      .override_i        (p3_override || p2_override),
      .override_target_i (p3_override ? p3_pred.target : p2_pred.target),
      .fire_i            (p1_fire),
      .pred_target_i     (p1_pred.target),
      .start_o           (p1_start),
      .start_hi_o        (p1_start_hi),
      .restart_o         (p1_restart),
      .use_reset_vector_o(use_reset_vector)
  );

  assign l0_start_o = p1_start;

  // Build the P1 prediction from the L0 entry. The stack top arrives late after
  // a repair, so it only drives the last select of the target.
  always_comb begin
    p1_pred = btb_predict(p1_start, 1'b0, '0, '0, SRC_NONE, {SLOTS{DIR_NONE}});
    if (l0_hit_i) begin
      p1_pred.end_offset = l0_entry_i.end_offset;
      p1_pred.taken      = l0_entry_i.taken;
      p1_pred.target     = l0_entry_i.target;
      p1_pred.slots      = l0_entry_i.slots;
      p1_pred.btb_src    = SRC_L0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (l0_entry_i.slots[slot].valid && (l0_entry_i.slots[slot].kind == BR_COND)) begin
          p1_pred.dir_src[slot] = DIR_L0;
        end
      end
    end
    p1_pred = return_from_stack(p1_pred, ras_top_valid_i, ras_top_addr_i);
  end

  assign p1_active        = !sweep_busy_i;
  assign l1_rd_en_o       = p1_active;
  assign l1_rd_set_o      = l1_set(p1_start);
  assign t0_rd_en_o       = p1_active;
  assign t0_rd_row_o      = t0_row(p1_start);
  assign tage_rd_en_o     = p1_active;
  assign tage_rd_start_o  = p1_start;

  // Allocate unless a winner other than an override takes the cycle. P1 also
  // waits while every in-flight stack entry is taken, so that a repair that
  // turns a block into a call always finds a free entry.
  assign override_win     = p2_win || p3_win;
  assign p1_may_fire      = p1_active && (!win_o.valid || override_win);
  assign alloc_valid_o    = p1_active && !ras_full_i;
  assign alloc_restart_o  = p1_restart;
  assign alloc_start_hi_o = p1_start_hi;
  assign alloc_pred_o     = p1_pred;
  assign p1_fire          = alloc_valid_o && alloc_ready_i && (!win_o.valid || override_win);
  assign p1_fire_o        = p1_fire;
  assign p1_update_o      = hist_update_of(p1_pred);
  assign p1_ras_update_o  = ras_update_of(p1_pred);

  // Compare L1 tags in P2
  always_comb begin
    l1_way = '0;
    for (int way = L1_WAYS - 1; way >= 0; way--) begin
      way_hit[way] = l1_valid_i[way] && (l1_lines_i[way].tag == p2_tag_q);
      if (way_hit[way]) begin
        l1_way = L1_WAY_W'(way);
      end
    end
  end

  assign l1_hit = |way_hit;

  // Predict from every way and from L0 in parallel, then select
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_way_pred
    assign way_pred[way] = return_from_stack(
        btb_predict(
            p2_start_q, 1'b1, l1_lines_i[way].entry, tage_taken_i, SRC_L1, tage_dir_src_i
        ),
        p2_top_valid_q,
        p2_top_addr_q
    );
  end

  assign l0_pred = return_from_stack(
      btb_predict(
          p2_start_q, p2_l0_hit_q, p2_l0_entry_q, tage_taken_i, SRC_L0, tage_dir_src_i
      ),
      p2_top_valid_q,
      p2_top_addr_q
  );

  always_comb begin
    if (l1_hit) begin
      p2_pred  = way_pred[l1_way];
      p2_entry = l1_lines_i[l1_way].entry;
    end else begin
      p2_pred  = l0_pred;
      p2_entry = p2_l0_hit_q ? p2_l0_entry_q : '0;
    end
  end

  assign p2_update = hist_update_of(p2_pred);
  assign p2_ras_update = ras_update_of(p2_pred);

  // A P2 prediction differs from the P1 prediction of its block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic differs_from_p1(block_pred_t pred, logic [OFFSET_W-1:0] p1_end,
                                           logic p1_taken, logic [VADDR_W-1:0] p1_target,
                                           hist_update_t p1_update, ras_op_e p1_op);
    hist_update_t history;
    ras_update_t  stack;
    logic         differs;
    history = hist_update_of(pred);
    stack   = ras_update_of(pred);
    differs = (pred.end_offset != p1_end) || (pred.taken != p1_taken);
    differs = differs || (pred.target != p1_target) || (history != p1_update);
    return differs || (stack.op != p1_op);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare every way's prediction with P1 before the way is known, so that
  // only a one-hot select follows the tag compare on the way to the override.
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_way_differs
    logic [L1_WAYS-1:0] below;
    assign below = (L1_WAYS'(1) << way) - 1'b1;
    assign way_first[way] = way_hit[way] && ((way_hit & below) == '0);
    assign way_differs[way] = differs_from_p1(
        way_pred[way], p2_p1_end_q, p2_p1_taken_q, p2_p1_target_q, p2_p1_update_q, p2_p1_ras_op_q
    );
  end

  assign l0_differs = differs_from_p1(
      l0_pred, p2_p1_end_q, p2_p1_taken_q, p2_p1_target_q, p2_p1_update_q, p2_p1_ras_op_q
  );
  assign p2_differs = |(way_first & way_differs) || (!l1_hit && l0_differs);

  // Register the override for the next cycle. Any winner in this cycle frees
  // the P2 block, or is an override of the block before it, so the P2 block
  // then raises none. The next-address register alone takes the target now.
  assign p2_override = p2_valid_q && p2_differs && !win_o.valid;

  // Write P2 back unless a winner frees the block. Every winner names an older
  // block than the one in P2, so the winner's valid replaces the age compare
  // against keep_i, which sits on the FTQ's write enables.
  assign p2_kill = flush_o.valid;
  assign p2_write_o = p2_valid_q && !p2_kill;
  assign p2_idx_o = p2_idx_q;
  assign p2_pred_o = p2_pred;

  assign p2_meta_o.l1_hit = l1_hit;
  assign p2_meta_o.l1_way = l1_way;
  assign p2_meta_o.entry = p2_entry;
  assign p2_meta_o.t0_ctr = t0_ctr_i;
  assign p2_meta_o.slots = p2_pred.slots;
  assign p2_meta_o.tage = tage_meta_i;
  assign p2_meta_o.ittage = itt_meta_i;
  assign p2_meta_o.sc = '0;
  assign p2_meta_o.l2 = '0;

  // Keep altpred of the conditional slots for the trace
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_alt
    logic conditional;
    assign conditional = p2_pred.slots[slot].valid && (p2_pred.slots[slot].kind == BR_COND);
    assign p2_alt[slot] = conditional ? tage_meta_i.slots[slot].alt : DIR_NONE;
    assign p2_alt_used[slot] = conditional && tage_meta_i.slots[slot].alt_used;
  end

  // Replace an indirect target by ITTAGE's in P3. Only registered values meet
  // here, so the compare feeds the override register directly.
  assign p3_indirect = (taken_kind(
      p3_p2_pred_q
  ) == BR_IJUMP) || (taken_kind(
      p3_p2_pred_q
  ) == BR_ICALL);

  always_comb begin
    p3_pred = p3_p2_pred_q;
    if (p3_indirect && p3_itt_valid_q) begin
      p3_pred.target  = p3_itt_target_q;
      p3_pred.tgt_src = TGT_ITTAGE;
    end
  end

  assign p3_update = hist_update_of(p3_pred);
  assign p3_p2_update = hist_update_of(p3_p2_pred_q);
  assign p3_ras_update = ras_update_of(p3_pred);
  assign p3_differs = (p3_pred.end_offset != p3_p2_pred_q.end_offset) ||
                      (p3_pred.taken != p3_p2_pred_q.taken) ||
                      (p3_pred.target != p3_p2_pred_q.target) ||
                      (p3_update != p3_p2_update) ||
                      (p3_ras_update.op != p3_p2_ras_op_q);

  // Decide the P3 override unless a winner other than the same block's P2
  // override takes the cycle. A P2 winner in the P3 cycle is always that one.
  assign p3_override = p3_valid_q && p3_differs && (!win_o.valid || p2_win);

  // Write P3 back and make the block final. The FTQ mark does not wait for the
  // arbiter, because a block freed in this cycle leaves delivery by the same
  // flush and the early mark is never used. Under a registered P3 override the
  // P3 block is always freed, so it is not marked and its entry can be taken
  // again at once.
  assign p3_kill = flush_o.valid && !p2_win;
  assign p3_write_o = p3_valid_q && !p3_kill;
  assign p3_idx_o = p3_idx_q;
  assign p3_pred_o = p3_pred;
  assign final_set_o = p3_valid_q && !override3_q;
  assign final_idx_o = p3_idx_q;

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= 1'b0;
      p3_valid_q  <= 1'b0;
      override_q  <= 1'b0;
      override3_q <= 1'b0;
    end else begin
      p2_valid_q  <= p1_fire;
      p3_valid_q  <= p2_write_o;
      override_q  <= p2_override;
      override3_q <= p3_override;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fire) begin
      p2_idx_q       <= alloc_idx_i;
      p2_start_q     <= p1_start;
      p2_p1_end_q    <= p1_pred.end_offset;
      p2_p1_taken_q  <= p1_pred.taken;
      p2_p1_target_q <= p1_pred.target;
      p2_p1_update_q <= p1_update_o;
      p2_p1_ras_op_q <= p1_ras_update_o.op;
      p2_l0_hit_q    <= l0_hit_i;
      p2_l0_entry_q  <= l0_entry_i.entry;
      p2_tag_q       <= l1_tag(p1_start);
      p2_top_valid_q <= ras_top_valid_i;
      p2_top_addr_q  <= ras_top_addr_i;
    end
    if (p2_write_o) begin
      p3_idx_q        <= p2_idx_q;
      p3_p2_pred_q    <= p2_pred;
      p3_p2_ras_op_q  <= p2_ras_update.op;
      p3_alt_q        <= p2_alt;
      p3_alt_used_q   <= p2_alt_used;
      p3_itt_valid_q  <= itt_valid_i;
      p3_itt_target_q <= itt_target_i;
      p3_itt_src_q    <= itt_src_i;
    end
    if (p2_override) begin
      override_idx_q    <= p2_idx_q;
      override_target_q <= p2_pred.target;
      override_ras_op_q <= p2_ras_update.op;
    end
    if (p3_override) begin
      override3_idx_q    <= p3_idx_q;
      override3_target_q <= p3_pred.target;
      override3_ras_op_q <= p3_ras_update.op;
    end
  end

  // Arbitrate by age from the head, then by offset
  assign empty = count_i == '0;
  assign backend_valid = redirect_valid_i && redirect_ready_i && (empty || held(
      held_i, redirect_i.ftq_idx
  ));
  assign pd_valid = pd_redirect_valid_i && held(held_i, pd_redirect_i.ftq_idx);

  assign backend_key = {ftq_age(redirect_i.ftq_idx, head_i), redirect_i.offset};
  assign pd_key = {ftq_age(pd_redirect_i.ftq_idx, head_i), BlockEnd};
  assign p2_key = {ftq_age(p2_idx_q, head_i), BlockEnd};
  assign override_key = {ftq_age(override_idx_q, head_i), BlockEnd};
  assign override3_key = {ftq_age(override3_idx_q, head_i), BlockEnd};

  // An accepted back-end redirect wins without an age compare. Its block
  // reached rename, which happens only after that block left predecode, so
  // every block that a predecode correction or an override names is younger.
  // BackendOldest_A keeps the oldest-first rule checked.
  assign backend_win = backend_valid;
  assign pd_win = pd_valid && !backend_valid;
  assign p3_win = override3_q && !backend_valid && !pd_valid;
  assign p2_win = override_q && !override3_q && !backend_valid && !pd_valid;
  assign reset_win = sweep_last_i && use_reset_vector && !backend_win;

  always_comb begin
    win_o = '0;
    if (backend_win) begin
      win_o.valid     = 1'b1;
      win_o.src       = RSRC_BACKEND;
      win_o.ftq_idx   = redirect_i.ftq_idx;
      win_o.target    = redirect_i.target;
      win_o.target_hi = redirect_i.target_hi;
    end else if (pd_win) begin
      win_o.valid     = 1'b1;
      win_o.src       = RSRC_PREDECODE;
      win_o.ftq_idx   = pd_redirect_i.ftq_idx;
      win_o.target    = pd_redirect_i.pred.target;
      win_o.target_hi = {VADDR_HI_W{pd_redirect_i.pred.target[VADDR_W-1]}};
    end else if (p3_win) begin
      win_o.valid     = 1'b1;
      win_o.src       = RSRC_P3;
      win_o.ftq_idx   = override3_idx_q;
      win_o.target    = override3_target_q;
      win_o.target_hi = {VADDR_HI_W{override3_target_q[VADDR_W-1]}};
    end else if (p2_win) begin
      win_o.valid     = 1'b1;
      win_o.src       = RSRC_P2;
      win_o.ftq_idx   = override_idx_q;
      win_o.target    = override_target_q;
      win_o.target_hi = {VADDR_HI_W{override_target_q[VADDR_W-1]}};
    end else if (reset_win) begin
      win_o.valid  = 1'b1;
      win_o.src    = RSRC_RESET;
      win_o.target = reset_vector_i;
    end
  end

  // Flush in the winning cycle. The index is taken from predecode or the
  // registered overrides alone, because a back-end win sets all and the index
  // is then unused. This keeps redirect_i off the age compares of every
  // flushed stage.
  assign flush_o.valid = win_o.valid && (win_o.src != RSRC_RESET);
  assign flush_o.all = backend_win;
  assign flush_o.keep_next = override_win;
  assign flush_o.ftq_idx = pd_valid ? pd_redirect_i.ftq_idx :
                           override3_q ? override3_idx_q : override_idx_q;

  // Read the checkpoint of the block that a winner names, or of the P2 block
  // for its override in the next cycle. The P3 override reuses that P2 read,
  // which dif_predict keeps one more cycle. A redirect into an empty queue or
  // during the sweep leaves the history as it is.
  assign ckpt_rd_idx_o = backend_valid ? redirect_i.ftq_idx :
                         pd_valid ? pd_redirect_i.ftq_idx : p2_idx_q;

  always_comb begin
    repair_d            = 1'b0;
    repair_kept_d       = 1'b0;
    repair_update_d     = '0;
    repair_ras_update_d = '0;
    if (backend_win) begin
      repair_d = !empty && !sweep_busy_i;
      repair_update_d = backend_update(
        redirect_pred_i.slots,
        redirect_pred_i.start[2:1],
        redirect_i.cause,
        redirect_i.offset,
        redirect_i.taken
      );
      repair_ras_update_d = backend_ras_update(
        redirect_pred_i.start,
        redirect_i.cause,
        redirect_i.offset,
        redirect_i.taken,
        redirect_ras_op_i
      );
    end else if (pd_win) begin
      repair_d            = 1'b1;
      repair_update_d     = hist_update_of(pd_redirect_i.pred);
      repair_ras_update_d = ras_update_of(pd_redirect_i.pred);
    end else if (p3_override) begin
      repair_d            = 1'b1;
      repair_kept_d       = 1'b1;
      repair_update_d     = p3_update;
      repair_ras_update_d = p3_ras_update;
    end else if (p2_override) begin
      repair_d            = 1'b1;
      repair_update_d     = p2_update;
      repair_ras_update_d = p2_ras_update;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q      <= 1'b0;
      repair_kept_q <= 1'b0;
    end else begin
      repair_q      <= repair_d;
      repair_kept_q <= repair_kept_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair_d) begin
      repair_update_q     <= repair_update_d;
      repair_ras_update_q <= repair_ras_update_d;
    end
  end

  // Record the winner's stack operation for its block, which commit replays.
  // A repair of an override that loses needs no record, because an older
  // winner frees its block.
  always_comb begin
    ras_op_write_o = 1'b0;
    ras_op_idx_o   = win_o.ftq_idx;
    ras_op_o       = RAS_NONE;
    if (backend_win) begin
      ras_op_write_o = !empty;
      ras_op_o       = repair_ras_update_d.op;
    end else if (pd_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = repair_ras_update_d.op;
    end else if (p3_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = override3_ras_op_q;
    end else if (p2_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = override_ras_op_q;
    end
  end

  assign repair_o            = repair_q;
  assign repair_kept_o       = repair_kept_q;
  assign repair_update_o     = repair_update_q;
  assign repair_ras_update_o = repair_ras_update_q;

  // Events
  always_comb begin
    events_o                    = '0;
    events_o.block_predicted    = p1_fire;
    events_o.override_p2        = p2_win;
    events_o.override_p3        = p3_win;
    events_o.redirect_backend   = backend_win;
    events_o.redirect_predecode = pd_win;
    events_o.ftq_full           = p1_may_fire && !alloc_ready_i;
    events_o.ras_full           = p1_may_fire && ras_full_i;
  end

  // Trace of allocation, final prediction and winner
  always_comb begin
    trace_o                   = '0;
    trace_o.alloc_valid       = p1_fire;
    trace_o.alloc_idx         = alloc_idx_i;
    trace_o.alloc_pred        = p1_pred;
    trace_o.final_valid       = p3_valid_q && !p3_kill;
    trace_o.final_idx         = p3_idx_q;
    trace_o.final_pred        = p3_pred;
    trace_o.final_alt         = p3_alt_q;
    trace_o.final_alt_used    = p3_alt_used_q;
    trace_o.final_it_provider = (p3_indirect && p3_itt_valid_q) ? p3_itt_src_q : ITTAGE_SRC_NONE;
    trace_o.redirect_valid    = win_o.valid;
    trace_o.redirect_src      = win_o.src;
    trace_o.redirect_idx      = win_o.ftq_idx;
    trace_o.redirect_target   = win_o.target;
  end

  // Protocol errors, reported and ignored
  `DIF_ASSERT(RedirectHeld_A,
              redirect_valid_i && redirect_ready_i && !empty |-> held_i[redirect_i.ftq_idx], clk_i,
              rst_ni)
  `DIF_ASSERT(PdRedirectHeld_A, pd_redirect_valid_i |-> held_i[pd_redirect_i.ftq_idx], clk_i,
              rst_ni)

  // Pipeline invariants
  `DIF_ASSERT(OneWinner_A, $onehot0({backend_win, pd_win, p3_win, p2_win}), clk_i, rst_ni)
  `DIF_ASSERT(BackendOldest_A, backend_valid && pd_valid && !empty |-> backend_key < pd_key, clk_i,
              rst_ni)
  `DIF_ASSERT(FlushIndexed_A, flush_o.valid && !flush_o.all |-> flush_o.ftq_idx == win_o.ftq_idx,
              clk_i, rst_ni)
  `DIF_ASSERT(
      KeepNextOverride_A,
      flush_o.keep_next |-> flush_o.valid && !flush_o.all && (win_o.src == RSRC_P2 || win_o.src == RSRC_P3),
      clk_i, rst_ni)
  `DIF_ASSERT(BackendNotYounger_A, backend_valid && p2_valid_q && !empty |-> backend_key <= p2_key,
              clk_i, rst_ni)
  `DIF_ASSERT(BackendBeforeOverride_A,
              backend_valid && override_q && !empty |-> backend_key <= override_key, clk_i, rst_ni)
  `DIF_ASSERT(BackendBeforeOverride3_A,
              backend_valid && override3_q && !empty |-> backend_key <= override3_key, clk_i,
              rst_ni)
  `DIF_ASSERT(PredecodeOlder_A, pd_valid && p2_valid_q |-> pd_key < p2_key, clk_i, rst_ni)
  `DIF_ASSERT(PredecodeBeforeOverride_A, pd_valid && override_q |-> pd_key < override_key, clk_i,
              rst_ni)
  `DIF_ASSERT(PredecodeBeforeOverride3_A, pd_valid && override3_q |-> pd_key <= override3_key,
              clk_i, rst_ni)
  `DIF_ASSERT(P2Held_A, p2_valid_q |-> held_i[p2_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(P3Held_A, p3_valid_q |-> held_i[p3_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(OverrideHeld_A, override_q |-> held_i[override_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(Override3Held_A, override3_q |-> held_i[override3_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(OverrideBlockInP3_A, override_q |-> p3_valid_q && (p3_idx_q == override_idx_q),
              clk_i, rst_ni)
  `DIF_ASSERT(Override3NextInP3_A, override3_q && p3_valid_q |-> p3_idx_q == ftq_next(
                                   override3_idx_q), clk_i, rst_ni)
  `DIF_ASSERT(P3BeforeP2_A, override3_q && override_q |-> override_idx_q == ftq_next(
                            override3_idx_q), clk_i, rst_ni)
  `DIF_ASSERT(P3OverrideKept_A, p3_override |-> !p3_kill, clk_i, rst_ni)
  `DIF_ASSERT(P2KillByAge_A, p2_valid_q |-> p2_kill == (CountW'(ftq_age(p2_idx_q, head_i
                             )) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P3KillByAge_A, p3_valid_q |-> p3_kill == (CountW'(ftq_age(p3_idx_q, head_i
                             )) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P3CheckpointRead_A, p2_write_o |-> ckpt_rd_idx_o == p2_idx_q, clk_i, rst_ni)
  `DIF_ASSERT(ResetWinAlone_A, reset_win |-> !pd_valid && !override_q && !override3_q, clk_i,
              rst_ni)
  `DIF_ASSERT(NoAllocInSweep_A, sweep_busy_i |-> !p1_fire, clk_i, rst_ni)
  `DIF_ASSERT(NoAllocStackFull_A, ras_full_i |-> !p1_fire, clk_i, rst_ni)
  `DIF_ASSERT(NoRepairInSweep_A, sweep_busy_i |-> !repair_d, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FlushKnown_A, flush_o.valid, clk_i, rst_ni)

endmodule
