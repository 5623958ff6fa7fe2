// Prediction pipeline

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

    // Corrector sums of the block in P2, and theta in P3
    input sc_part_t                  sc_part_i,
    input sc_meta_t                  sc_meta_i,
    input logic     [SC_THETA_W-1:0] sc_theta_i,

    // Loop lookup in P2, decision and tracker update in P3
    output logic          [SLOTS-1:0]                 loop_p2_cond_o,
    output logic          [SLOTS-1:0][LOOP_KEY_W-1:0] loop_p2_key_o,
    input  loop_hit_t     [SLOTS-1:0]                 loop_p2_hit_i,
    output logic          [SLOTS-1:0][LOOP_KEY_W-1:0] loop_p3_key_o,
    output loop_hit_t     [SLOTS-1:0]                 loop_p3_hit_o,
    input  logic          [SLOTS-1:0]                 loop_p3_valid_i,
    input  logic          [SLOTS-1:0]                 loop_p3_dir_i,
    output logic                                      loop_p3_fire_o,
    output loop_outcome_t [SLOTS-1:0]                 loop_p3_outcome_o,
    input  loop_ckpt_t                                loop_ckpt_i,
    output logic                                      loop_repair_o,
    output loop_ckpt_t                                loop_repair_ckpt_o,
    output loop_outcome_t [SLOTS-1:0]                 loop_repair_outcome_o,

    // L2 lookup result of the block in P2
    input logic                      l2_rd_lost_i,
    input logic                      l2_hit_i,
    input logic       [L2_WAY_W-1:0] l2_way_i,
    input btb_entry_t                l2_entry_i,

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
    output logic                         repair_kept2_o,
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
    output pred_final_t                  final_meta_o,
    output logic                         p4_write_o,
    output logic        [ FTQ_IDX_W-1:0] p4_idx_o,
    output block_pred_t                  p4_pred_o,
    output logic                         p4_final_o,
    output pred_final_t                  p4_final_meta_o,
    output logic                         loop_write_o,
    output logic        [ FTQ_IDX_W-1:0] loop_idx_o,
    output loop_ckpt_t                   loop_ckpt_o,
    input  loop_ckpt_t                   loop_ckpt_rd_i,

    // FTQ occupancy
    input logic [  FTQ_IDX_W-1:0] head_i,
    input logic [    FTQ_IDX_W:0] count_i,
    input logic [FTQ_ENTRIES-1:0] held_i,
    input logic [    FTQ_IDX_W:0] keep_i,

    // Redirects and the winner
    input  logic                          redirect_valid_i,
    input  logic                          redirect_ready_i,
    // Repair uses only the slots and start bits of the named block, and the
    // fence fields of a redirect are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t                     redirect_i,
    input  block_pred_t                   redirect_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ras_op_e                       redirect_ras_op_i,
    input  logic                          pd_redirect_valid_i,
    input  pd_redirect_t                  pd_redirect_i,
    input  logic         [VADDR_HI_W-1:0] pd_start_hi_i,
    output win_t                          win_o,
    output flush_t                        flush_o,
    output logic                          override_due_o,
    output logic         [ FTQ_IDX_W-1:0] override_idx_o,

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
  localparam int unsigned Candidates = L1_WAYS + 1;
  localparam int unsigned Outcomes = 1 << SLOTS;

  // Check an index from another unit, which may lie outside the ring
  function automatic logic held(logic [FTQ_ENTRIES-1:0] held_vector, logic [FTQ_IDX_W-1:0] idx);
    return (idx < FTQ_IDX_W'(FTQ_ENTRIES)) && held_vector[idx];
  endfunction

  // Helpers take whole structs and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Take a return's target from the stack top read in the block's P1 cycle
  function automatic block_pred_t return_from_stack(block_pred_t pred, logic top_valid,
                                                    logic [RAS_ADDR_W-1:0] top_addr);
    block_pred_t result;
    result = pred;
    if (top_valid && pops_stack(ending_kind(pred))) begin
      result.target  = {top_addr, 1'b0};
      result.tgt_src = TGT_RAS;
    end
    return result;
  endfunction

  // Tell whether a P2 prediction differs from the P1 prediction of its block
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

  // Tell whether each conditional slot that a prediction reaches has the given direction
  function automatic logic follows_directions(block_pred_t pred, logic [SLOTS-1:0] taken);
    logic follows;
    follows = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND)) begin
        follows = follows && (pred.slots[slot].taken == taken[slot]);
      end
    end
    return follows;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // P1 state
  logic         [   VADDR_W-1:0]                               p1_start;
  logic         [VADDR_HI_W-1:0]                               p1_start_hi;
  logic         [      XLEN-1:0]                               win_base;
  logic                                                        p1_restart;
  logic                                                        p1_active;
  logic                                                        p1_fire;
  logic                                                        p1_may_fire;
  logic                                                        p1_first_q;
  logic                                                        use_reset_vector;
  block_pred_t                                                 p1_pred;

  // P2 state
  logic                                                        p2_valid_q;
  logic         [ FTQ_IDX_W-1:0]                               p2_idx_q;
  logic         [ FTQ_IDX_W-1:0]                               ckpt_p2_idx_q;
  logic         [   VADDR_W-1:0]                               p2_start_q;
  logic         [VADDR_HI_W-1:0]                               p2_start_hi_q;
  logic         [  OFFSET_W-1:0]                               p2_p1_end_q;
  logic                                                        p2_p1_taken_q;
  logic         [   VADDR_W-1:0]                               p2_p1_target_q;
  hist_update_t                                                p2_p1_update_q;
  ras_op_e                                                     p2_p1_ras_op_q;
  logic                                                        p2_l0_hit_q;
  btb_entry_t                                                  p2_l0_entry_q;
  logic         [  L1_TAG_W-1:0]                               p2_tag_q;
  logic                                                        p2_top_valid_q;
  logic         [RAS_ADDR_W-1:0]                               p2_top_addr_q;
  logic                                                        p2_first_q;
  logic                                                        p2_l2_lost_q;
  logic                                                        p2_kill;
  ras_op_e                                                     p2_ras_op;
  logic                                                        p2_differs;
  logic         [   L1_WAYS-1:0]                               way_first;

  logic                                                        p2_override;
  logic         [   L1_WAYS-1:0]                               way_hit;
  logic                                                        l1_hit;
  logic         [  L1_WAY_W-1:0]                               l1_way;
  block_pred_t                                                 p2_pred;
  btb_entry_t                                                  p2_entry;
  dir_src_e     [     SLOTS-1:0]                               p2_alt;
  logic         [     SLOTS-1:0]                               p2_alt_used;
  logic         [     SLOTS-1:0][SC_SUM_W-1:0]                 p2_tage_term;
  logic                                                        p2_l2_hit;

  // P2 candidates, the L1 ways and then L0
  logic         [Candidates-1:0]                               candidate_sel;
  logic         [Candidates-1:0]                               candidate_hit;
  btb_entry_t   [Candidates-1:0]                               candidate_raw;
  btb_entry_t   [Candidates-1:0]                               candidate_entry;
  block_pred_t  [Candidates-1:0][Outcomes-1:0]                 candidate_pred;
  logic         [Candidates-1:0][Outcomes-1:0]                 candidate_differs;
  logic         [Candidates-1:0][Outcomes-1:0][     SLOTS-1:0] candidate_reached;
  block_pred_t  [  Outcomes-1:0]                               outcome_pred;
  logic         [  Outcomes-1:0]                               outcome_differs;
  logic         [  Outcomes-1:0][   SLOTS-1:0]                 outcome_reached;
  logic         [  Outcomes-1:0]                               outcome_sel;
  logic         [Candidates-1:0][   SLOTS-1:0]                 candidate_cond;
  logic         [Candidates-1:0][   SLOTS-1:0][LOOP_KEY_W-1:0] candidate_key;

  // Registered P2 override
  logic                                                        override_q;
  logic         [ FTQ_IDX_W-1:0]                               override_idx_q;
  logic         [   VADDR_W-1:0]                               override_target_q;
  ras_op_e                                                     override_ras_op_q;

  // P3 and P4 stages
  logic                                                        p3_valid;
  logic                                                        p3_override;
  logic         [ FTQ_IDX_W-1:0]                               p3_idx;
  block_pred_t                                                 p3_pred;
  logic         [      XLEN-1:0]                               p3_base;
  logic                                                        p4_valid;
  logic                                                        p4_override;
  block_pred_t                                                 p4_pred;
  logic         [      XLEN-1:0]                               p4_base;
  loop_ckpt_t                                                  p4_loop_ckpt;
  // The late stages fill only the final fields of the trace.
  /* verilator lint_off UNUSEDSIGNAL */
  trace_t                                                      final_trace;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered P3 override
  logic                                                        override3_q;
  logic         [ FTQ_IDX_W-1:0]                               override3_idx_q;
  logic         [   VADDR_W-1:0]                               override3_target_q;
  ras_op_e                                                     override3_ras_op_q;

  // Registered P4 override
  logic                                                        override4_q;
  logic         [ FTQ_IDX_W-1:0]                               override4_idx_q;
  logic         [   VADDR_W-1:0]                               override4_target_q;
  ras_op_e                                                     override4_ras_op_q;

  // Arbitration
  logic                                                        empty;
  logic                                                        backend_valid;
  logic                                                        pd_valid;
  logic         [      KeyW-1:0]                               backend_key;
  logic         [      KeyW-1:0]                               pd_key;
  logic         [      KeyW-1:0]                               p2_key;
  logic         [      KeyW-1:0]                               override_key;
  logic         [      KeyW-1:0]                               override3_key;
  logic         [      KeyW-1:0]                               override4_key;
  logic                                                        backend_win;
  logic                                                        pd_win;
  logic                                                        p4_win;
  logic                                                        p3_win;
  logic                                                        p2_win;
  logic                                                        override_win;
  logic                                                        reset_win;

  // Stack operation of a redirect that wins
  ras_op_e                                                     win_ras_op;

  // Run P1 with the L0 lookup, RAM reads and allocation. Of the overrides
  // decided in one cycle, the one of the oldest block wins in the next.
  dif_fag u_fag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .win_i(win_o),
      .win_base_i(win_base),
      .override_i(p4_override || p3_override),
      .override_p4_i(p4_override),
      .override_target_i(p4_override ? p4_pred.target : p3_pred.target),
      .p2_override_i(p2_override),
      .p2_target_i(p2_pred.target),
      .fire_i(p1_fire),
      .pred_target_i(p1_pred.target),
      .p2_base_i({p2_start_hi_q, p2_start_q}),
      .p3_base_i(p3_base),
      .p4_base_i(p4_base),
      .start_o(p1_start),
      .start_hi_o(p1_start_hi),
      .restart_o(p1_restart),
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
  assign override_win     = p2_win || p3_win || p4_win;
  assign p1_may_fire      = p1_active && (!win_o.valid || override_win);
  assign alloc_valid_o    = p1_active && !ras_full_i;
  assign alloc_restart_o  = p1_restart;
  assign alloc_start_hi_o = p1_start_hi;
  assign alloc_pred_o     = p1_pred;
  assign p1_fire          = alloc_valid_o && alloc_ready_i && (!win_o.valid || override_win);
  assign p1_fire_o        = p1_fire;
  assign p1_update_o      = hist_update_of(p1_pred);
  assign p1_ras_update_o  = ras_update_of(p1_pred);

  // Mark the first block that takes an entry after a back-end win, even after
  // a wait in P1. It becomes final in P3 and ignores its L2 result, so that the
  // redirect keeps its cost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_first_q <= 1'b0;
    end else if (backend_win) begin
      p1_first_q <= 1'b1;
    end else if (p1_fire) begin
      p1_first_q <= 1'b0;
    end
  end

  // Compare L1 tags in P2. The lowest way that hits provides the entry.
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_way_hit
    logic [L1_WAYS-1:0] below;
    assign below = (L1_WAYS'(1) << way) - 1'b1;
    assign way_hit[way] = l1_valid_i[way] && (l1_lines_i[way].tag == p2_tag_q);
    assign way_first[way] = way_hit[way] && ((way_hit & below) == '0);
  end

  assign l1_hit = |way_hit;
  assign candidate_sel = {!l1_hit, way_first};

  always_comb begin
    l1_way = '0;
    for (int way = 0; way < L1_WAYS; way++) begin
      if (way_first[way]) begin
        l1_way = l1_way | L1_WAY_W'(way);
      end
    end
  end

  // Gather the candidates, the four ways and then the L0 entry
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_candidate_way
    assign candidate_hit[way] = 1'b1;
    assign candidate_raw[way] = l1_lines_i[way].entry;
  end

  assign candidate_hit[L1_WAYS] = p2_l0_hit_q;
  assign candidate_raw[L1_WAYS] = p2_l0_entry_q;

  // Predict every candidate once for each outcome of TAGE's directions, before
  // they are known. The tag compare selects the candidate, and the directions
  // then pick the outcome in the last select, because they arrive after the L1
  // BTB read. A slot that the outcome reaches as a conditional branch takes its
  // provider from TAGE.
  for (genvar candidate = 0; candidate < Candidates; candidate++) begin : gen_candidate
    localparam btb_src_e Src = (candidate < L1_WAYS) ? SRC_L1 : SRC_L0;

    assign candidate_entry[candidate] = candidate_hit[candidate] ? candidate_raw[candidate] : '0;

    for (genvar outcome = 0; outcome < Outcomes; outcome++) begin : gen_outcome
      assign candidate_pred[candidate][outcome] = return_from_stack(
          btb_predict(
              p2_start_q,
              candidate_hit[candidate],
              candidate_raw[candidate],
              SLOTS'(outcome),
              Src,
              {SLOTS{DIR_NONE}}
          ),
          p2_top_valid_q,
          p2_top_addr_q
      );
      assign candidate_differs[candidate][outcome] = differs_from_p1(
          candidate_pred[candidate][outcome],
          p2_p1_end_q,
          p2_p1_taken_q,
          p2_p1_target_q,
          p2_p1_update_q,
          p2_p1_ras_op_q
      );

      for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_reached
        assign candidate_reached[candidate][outcome][slot] =
            candidate_pred[candidate][outcome].slots[slot].valid &&
            (candidate_pred[candidate][outcome].slots[slot].kind == BR_COND);
      end
    end

    // Form the loop keys of every slot before the candidate is known
    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
      assign candidate_key[candidate][slot] = loop_key(
          p2_start_q, candidate_raw[candidate].slots[slot].offset
      );
      assign candidate_cond[candidate][slot] = candidate_entry[candidate].slots[slot].valid &&
          (candidate_entry[candidate].slots[slot].kind == BR_COND);
    end
  end

  // Select the candidate by its one-hot hit
  always_comb begin
    outcome_pred    = '0;
    outcome_differs = '0;
    outcome_reached = '0;
    p2_entry        = '0;
    loop_p2_cond_o  = '0;
    loop_p2_key_o   = '0;
    for (int candidate = 0; candidate < Candidates; candidate++) begin
      if (candidate_sel[candidate]) begin
        for (int outcome = 0; outcome < Outcomes; outcome++) begin
          outcome_pred[outcome] = outcome_pred[outcome] | candidate_pred[candidate][outcome];
          outcome_differs[outcome] = outcome_differs[outcome] ||
              candidate_differs[candidate][outcome];
          outcome_reached[outcome] = outcome_reached[outcome] |
              candidate_reached[candidate][outcome];
        end
        p2_entry       = p2_entry | candidate_entry[candidate];
        loop_p2_cond_o = loop_p2_cond_o | candidate_cond[candidate];
        loop_p2_key_o  = loop_p2_key_o | candidate_key[candidate];
      end
    end

    // Give the reached conditional slots TAGE's providers
    for (int outcome = 0; outcome < Outcomes; outcome++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (outcome_reached[outcome][slot]) begin
          outcome_pred[outcome].dir_src[slot] = tage_dir_src_i[slot];
        end
      end
    end
  end

  // Decode TAGE's directions into the outcome select
  for (genvar outcome = 0; outcome < Outcomes; outcome++) begin : gen_outcome_sel
    assign outcome_sel[outcome] = tage_taken_i == SLOTS'(outcome);
  end

  // Take the prediction of the outcome that TAGE's directions name
  always_comb begin
    p2_pred    = '0;
    p2_differs = 1'b0;
    for (int outcome = 0; outcome < Outcomes; outcome++) begin
      p2_pred = block_pred_t
          '(p2_pred | (outcome_pred[outcome] & {$bits(block_pred_t) {outcome_sel[outcome]}}));
      p2_differs = p2_differs || (outcome_differs[outcome] && outcome_sel[outcome]);
    end
    p2_pred.start = p2_start_q;
  end

  assign p2_ras_op = ras_update_of(p2_pred).op;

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
  assign p2_meta_o.entry = (!l1_hit && !p2_l0_hit_q && p2_l2_hit) ? l2_entry_i : p2_entry;
  assign p2_meta_o.t0_ctr = t0_ctr_i;
  assign p2_meta_o.slots = p2_pred.slots;
  assign p2_meta_o.tage = tage_meta_i;
  assign p2_meta_o.ittage = itt_meta_i;
  assign p2_meta_o.sc = sc_meta_i;
  assign p2_meta_o.l2.lost = p2_l2_lost_q;
  assign p2_meta_o.l2.hit = p2_l2_hit;
  assign p2_meta_o.l2.way = l2_way_i;

  // Drop the L2 result of a block that lost its read. The first block after a
  // back-end redirect keeps it in its metadata, because training uses it.
  assign p2_l2_hit = l2_hit_i && !p2_l2_lost_q;

  // Keep altpred and the corrector's TAGE term of both banks for P3
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_bank
    assign p2_alt[slot] = tage_meta_i.slots[slot].alt;
    assign p2_alt_used[slot] = tage_meta_i.slots[slot].alt_used;
    assign p2_tage_term[slot] = sc_tage_term(tage_meta_i.slots[slot], t0_ctr_i[slot]);
  end


  // Run P3 and P4
  dif_bpu_late u_late (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .p2_write_i     (p2_write_o),
      .p2_idx_i       (p2_idx_q),
      .p2_start_i     (p2_start_q),
      .p2_start_hi_i  (p2_start_hi_q),
      .p2_pred_i      (p2_pred),
      .p2_entry_i     (p2_entry),
      .p2_l1_hit_i    (l1_hit),
      .p2_first_i     (p2_first_q),
      .p2_taken_i     (tage_taken_i),
      .p2_dir_src_i   (tage_dir_src_i),
      .p2_alt_i       (p2_alt),
      .p2_alt_used_i  (p2_alt_used),
      .p2_tage_term_i (p2_tage_term),
      .p2_sc_part_i   (sc_part_i),
      .p2_top_valid_i (p2_top_valid_q),
      .p2_top_addr_i  (p2_top_addr_q),
      .p2_itt_valid_i (itt_valid_i),
      .p2_itt_target_i(itt_target_i),
      .p2_itt_src_i   (itt_src_i),
      .p2_loop_hit_i  (loop_p2_hit_i),
      .p2_loop_key_i  (loop_p2_key_o),
      .p2_l2_hit_i    (p2_l2_hit),
      .p2_l2_entry_i  (l2_entry_i),
      .theta_i        (sc_theta_i),
      .loop_key_o     (loop_p3_key_o),
      .loop_hit_o     (loop_p3_hit_o),
      .loop_valid_i   (loop_p3_valid_i),
      .loop_dir_i     (loop_p3_dir_i),
      .loop_fire_o    (loop_p3_fire_o),
      .loop_outcome_o (loop_p3_outcome_o),
      .loop_ckpt_i    (loop_ckpt_i),
      .win_valid_i    (win_o.valid),
      .flush_i        (flush_o.valid),
      .p2_win_i       (p2_win),
      .p3_win_i       (p3_win),
      .override3_i    (override3_q),
      .override4_i    (override4_q),
      .p3_valid_o     (p3_valid),
      .p3_override_o  (p3_override),
      .p3_write_o     (p3_write_o),
      .p3_idx_o       (p3_idx),
      .p3_pred_o      (p3_pred),
      .p3_base_o      (p3_base),
      .final_set_o    (final_set_o),
      .final_meta_o   (final_meta_o),
      .loop_write_o   (loop_write_o),
      .loop_ckpt_o    (loop_ckpt_o),
      .p4_valid_o     (p4_valid),
      .p4_override_o  (p4_override),
      .p4_write_o     (p4_write_o),
      .p4_idx_o       (p4_idx_o),
      .p4_pred_o      (p4_pred),
      .p4_base_o      (p4_base),
      .p4_loop_ckpt_o (p4_loop_ckpt),
      .p4_final_o     (p4_final_o),
      .p4_final_meta_o(p4_final_meta_o),
      .final_trace_o  (final_trace)
  );

  assign p3_idx_o = p3_idx;
  assign p3_pred_o = p3_pred;
  assign final_idx_o = p3_idx;
  assign loop_idx_o = p3_idx;
  assign p4_pred_o = p4_pred;

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= 1'b0;
      override_q  <= 1'b0;
      override3_q <= 1'b0;
      override4_q <= 1'b0;
    end else begin
      p2_valid_q  <= p1_fire;
      override_q  <= p2_override;
      override3_q <= p3_override;
      override4_q <= p4_override;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fire) begin
      p2_idx_q       <= alloc_idx_i;
      p2_start_q     <= p1_start;
      p2_start_hi_q  <= p1_start_hi;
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
      p2_first_q     <= p1_first_q;
      p2_l2_lost_q   <= l2_rd_lost_i;
    end
    if (p2_override) begin
      override_idx_q    <= p2_idx_q;
      override_target_q <= p2_pred.target;
      override_ras_op_q <= p2_ras_op;
    end
    if (p3_override) begin
      override3_idx_q    <= p3_idx;
      override3_target_q <= p3_pred.target;
      override3_ras_op_q <= ras_update_of(p3_pred).op;
    end
    if (p4_override) begin
      override4_idx_q    <= p4_idx_o;
      override4_target_q <= p4_pred.target;
      override4_ras_op_q <= ras_update_of(p4_pred).op;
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
  assign override4_key = {ftq_age(override4_idx_q, head_i), BlockEnd};

  // An accepted back-end redirect wins without an age compare. Its block
  // reached rename, which happens only after that block left predecode, so
  // every block that a predecode correction or an override names is younger.
  // BackendOldest_A keeps the oldest-first rule checked. Among the overrides
  // the later stage holds the older block.
  assign backend_win = backend_valid;
  assign pd_win = pd_valid && !backend_valid;
  assign p4_win = override4_q && !backend_valid && !pd_valid;
  assign p3_win = override3_q && !override4_q && !backend_valid && !pd_valid;
  assign p2_win = override_q && !override3_q && !override4_q && !backend_valid && !pd_valid;
  assign reset_win = sweep_last_i && use_reset_vector && !backend_win;

  // Name the override that wins unless a back-end redirect does, for the
  // FTQ's allocation and fetch request
  assign override_due_o = !pd_valid && (override_q || override3_q || override4_q);
  assign override_idx_o = override4_q ? override4_idx_q : override3_q ? override3_idx_q :
                          override_idx_q;

  always_comb begin
    win_o    = '0;
    win_base = '0;
    if (backend_win) begin
      win_o.valid     = 1'b1;
      win_o.src       = RSRC_BACKEND;
      win_o.ftq_idx   = redirect_i.ftq_idx;
      win_o.target    = redirect_i.target;
      win_o.target_hi = redirect_i.target_hi;
      win_base        = {redirect_i.target_hi, redirect_i.target};
    end else if (pd_win) begin
      win_o.valid   = 1'b1;
      win_o.src     = RSRC_PREDECODE;
      win_o.ftq_idx = pd_redirect_i.ftq_idx;
      win_o.target  = pd_redirect_i.pred.target;
      win_base      = {pd_start_hi_i, pd_redirect_i.pred.start};
    end else if (p4_win) begin
      win_o.valid   = 1'b1;
      win_o.src     = RSRC_P4;
      win_o.ftq_idx = override4_idx_q;
      win_o.target  = override4_target_q;
    end else if (p3_win) begin
      win_o.valid   = 1'b1;
      win_o.src     = RSRC_P3;
      win_o.ftq_idx = override3_idx_q;
      win_o.target  = override3_target_q;
    end else if (p2_win) begin
      win_o.valid   = 1'b1;
      win_o.src     = RSRC_P2;
      win_o.ftq_idx = override_idx_q;
      win_o.target  = override_target_q;
    end else if (reset_win) begin
      win_o.valid  = 1'b1;
      win_o.src    = RSRC_RESET;
      win_o.target = reset_vector_i;
      win_base     = XLEN'(reset_vector_i);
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
                           override4_q ? override4_idx_q :
                           override3_q ? override3_idx_q : override_idx_q;

  // Read the checkpoint of the block that a winner names, or of the P2 block
  // for its override in the next cycle. The P3 and P4 overrides reuse that P2
  // read, which dif_predict keeps one and two more cycles. A redirect into an
  // empty queue or during the sweep leaves the history as it is.
  assign ckpt_rd_idx_o = backend_valid ? redirect_i.ftq_idx :
                         pd_valid ? pd_redirect_i.ftq_idx : ckpt_p2_idx_q;

  // Keep a reset copy of the P2 index for the checkpoint read. It drives only
  // the read address and enables of the checkpoint macros, whose load would
  // otherwise add to the many compares on p2_idx_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_p2_idx_q <= '0;
    end else if (p1_fire) begin
      ckpt_p2_idx_q <= alloc_idx_i;
    end
  end

  // Work out the repair for the next cycle
  dif_bpu_repair u_repair (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweep_busy_i         (sweep_busy_i),
      .empty_i              (empty),
      .backend_win_i        (backend_win),
      .pd_win_i             (pd_win),
      .p4_override_i        (p4_override),
      .p3_override_i        (p3_override),
      .p2_override_i        (p2_override),
      .redirect_i           (redirect_i),
      .redirect_pred_i      (redirect_pred_i),
      .redirect_ras_op_i    (redirect_ras_op_i),
      .pd_pred_i            (pd_redirect_i.pred),
      .p4_pred_i            (p4_pred),
      .p3_pred_i            (p3_pred),
      .p2_pred_i            (p2_pred),
      .p4_loop_ckpt_i       (p4_loop_ckpt),
      .loop_ckpt_rd_i       (loop_ckpt_rd_i),
      .win_ras_op_o         (win_ras_op),
      .repair_o             (repair_o),
      .repair_kept_o        (repair_kept_o),
      .repair_kept2_o       (repair_kept2_o),
      .repair_update_o      (repair_update_o),
      .repair_ras_update_o  (repair_ras_update_o),
      .loop_repair_o        (loop_repair_o),
      .loop_repair_ckpt_o   (loop_repair_ckpt_o),
      .loop_repair_outcome_o(loop_repair_outcome_o)
  );

  // Record the winner's stack operation for its block, which commit replays.
  // A repair of an override that loses needs no record, because an older
  // winner frees its block.
  always_comb begin
    ras_op_write_o = 1'b0;
    ras_op_idx_o   = win_o.ftq_idx;
    ras_op_o       = RAS_NONE;
    if (backend_win) begin
      ras_op_write_o = !empty;
      ras_op_o       = win_ras_op;
    end else if (pd_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = win_ras_op;
    end else if (p4_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = override4_ras_op_q;
    end else if (p3_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = override3_ras_op_q;
    end else if (p2_win) begin
      ras_op_write_o = 1'b1;
      ras_op_o       = override_ras_op_q;
    end
  end

  // Events
  always_comb begin
    events_o                    = '0;
    events_o.block_predicted    = p1_fire;
    events_o.override_p2        = p2_win;
    events_o.override_p3        = p3_win;
    events_o.override_p4        = p4_win;
    events_o.redirect_backend   = backend_win;
    events_o.redirect_predecode = pd_win;
    events_o.ftq_full           = p1_may_fire && !alloc_ready_i;
    events_o.ras_full           = p1_may_fire && ras_full_i;
    events_o.l2_read_lost       = p1_fire && l2_rd_lost_i;
  end

  // Trace of allocation, final prediction and winner
  always_comb begin
    trace_o                    = '0;
    trace_o.alloc_valid        = p1_fire;
    trace_o.alloc_idx          = alloc_idx_i;
    trace_o.alloc_pred         = p1_pred;
    trace_o.alloc_l2_lost      = p1_fire && l2_rd_lost_i;
    trace_o.final_valid        = final_trace.final_valid;
    trace_o.final_idx          = final_trace.final_idx;
    trace_o.final_pred         = final_trace.final_pred;
    trace_o.final_alt          = final_trace.final_alt;
    trace_o.final_alt_used     = final_trace.final_alt_used;
    trace_o.final_it_provider  = final_trace.final_it_provider;
    trace_o.final_loop         = final_trace.final_loop;
    trace_o.final4_valid       = final_trace.final4_valid;
    trace_o.final4_idx         = final_trace.final4_idx;
    trace_o.final4_pred        = final_trace.final4_pred;
    trace_o.final4_alt         = final_trace.final4_alt;
    trace_o.final4_alt_used    = final_trace.final4_alt_used;
    trace_o.final4_it_provider = final_trace.final4_it_provider;
    trace_o.final4_loop        = final_trace.final4_loop;
    trace_o.redirect_valid     = win_o.valid;
    trace_o.redirect_src       = win_o.src;
    trace_o.redirect_idx       = win_o.ftq_idx;
    trace_o.redirect_target    = win_o.target;
  end

  // Protocol errors, reported and ignored
  `DIF_ASSERT(RedirectHeld_A,
              redirect_valid_i && redirect_ready_i && !empty |-> held_i[redirect_i.ftq_idx], clk_i,
              rst_ni)
  `DIF_ASSERT(PdRedirectHeld_A, pd_redirect_valid_i |-> held_i[pd_redirect_i.ftq_idx], clk_i,
              rst_ni)

  // Pipeline invariants
  `DIF_ASSERT(OneWinner_A, $onehot0({backend_win, pd_win, p4_win, p3_win, p2_win}), clk_i, rst_ni)
  `DIF_ASSERT(BackendOldest_A, backend_valid && pd_valid && !empty |-> backend_key < pd_key, clk_i,
              rst_ni)
  `DIF_ASSERT(FlushIndexed_A, flush_o.valid && !flush_o.all |-> flush_o.ftq_idx == win_o.ftq_idx,
              clk_i, rst_ni)
  `DIF_ASSERT(
      KeepNextOverride_A,
      flush_o.keep_next |-> flush_o.valid && !flush_o.all && (win_o.src == RSRC_P2 || win_o.src == RSRC_P3 || win_o.src == RSRC_P4),
      clk_i, rst_ni)
  `DIF_ASSERT(BackendNotYounger_A, backend_valid && p2_valid_q && !empty |-> backend_key <= p2_key,
              clk_i, rst_ni)
  `DIF_ASSERT(BackendBeforeOverride_A,
              backend_valid && override_q && !empty |-> backend_key <= override_key, clk_i, rst_ni)
  `DIF_ASSERT(BackendBeforeOverride3_A,
              backend_valid && override3_q && !empty |-> backend_key <= override3_key, clk_i,
              rst_ni)
  `DIF_ASSERT(BackendBeforeOverride4_A,
              backend_valid && override4_q && !empty |-> backend_key <= override4_key, clk_i,
              rst_ni)
  `DIF_ASSERT(PredecodeOlder_A, pd_valid && p2_valid_q |-> pd_key < p2_key, clk_i, rst_ni)
  `DIF_ASSERT(PredecodeBeforeOverride_A, pd_valid && override_q |-> pd_key < override_key, clk_i,
              rst_ni)
  `DIF_ASSERT(PredecodeBeforeOverride3_A, pd_valid && override3_q |-> pd_key <= override3_key,
              clk_i, rst_ni)
  `DIF_ASSERT(PredecodeBeforeOverride4_A, pd_valid && override4_q |-> pd_key <= override4_key,
              clk_i, rst_ni)
  `DIF_ASSERT(P2Held_A, p2_valid_q |-> held_i[p2_idx_q], clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(P2DirectionsKnown_A, p2_valid_q ? tage_taken_i : '0, clk_i, rst_ni)
  `DIF_ASSERT(P2FollowsDirections_A, p2_valid_q |-> follows_directions(p2_pred, tage_taken_i),
              clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(P2StartHiKnown_A, p2_valid_q ? p2_start_hi_q : '0, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PdStartHiKnown_A, pd_win ? pd_start_hi_i : '0, clk_i, rst_ni)
  `DIF_ASSERT(P3Held_A, p3_valid |-> held_i[p3_idx], clk_i, rst_ni)
  `DIF_ASSERT(P4Held_A, p4_valid |-> held_i[p4_idx_o], clk_i, rst_ni)
  `DIF_ASSERT(OverrideHeld_A, override_q |-> held_i[override_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(Override3Held_A, override3_q |-> held_i[override3_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(Override4Held_A, override4_q |-> held_i[override4_idx_q], clk_i, rst_ni)
  `DIF_ASSERT(OverrideBlockInP3_A, override_q |-> p3_valid && (p3_idx == override_idx_q), clk_i,
              rst_ni)
  `DIF_ASSERT(Override3BlockInP4_A, override3_q && p4_valid |-> p4_idx_o == override3_idx_q, clk_i,
              rst_ni)
  `DIF_ASSERT(Override3NextInP3_A, override3_q && p3_valid |-> p3_idx == ftq_next(override3_idx_q),
              clk_i, rst_ni)
  `DIF_ASSERT(Override4NextInP4_A, override4_q && p4_valid |-> p4_idx_o == ftq_next(override4_idx_q
                                   ), clk_i, rst_ni)
  `DIF_ASSERT(P3BeforeP2_A, override3_q && override_q |-> override_idx_q == ftq_next(
                            override3_idx_q), clk_i, rst_ni)
  `DIF_ASSERT(P4BeforeP3_A, override4_q && override3_q |-> override3_idx_q == ftq_next(
                            override4_idx_q), clk_i, rst_ni)
  `DIF_ASSERT(P4OlderThanP3_A, p4_valid && p3_valid |-> ftq_age(p4_idx_o, head_i) < ftq_age(
                               p3_idx, head_i), clk_i, rst_ni)
  `DIF_ASSERT(P2KillByAge_A, p2_valid_q |-> p2_kill == (CountW'(ftq_age(p2_idx_q, head_i
                             )) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P3KillByAge_A, p3_valid |-> !loop_write_o == (CountW'(ftq_age(p3_idx, head_i
                             )) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P3WriteByAge_A,
              p3_valid && !backend_win && !pd_win |-> !p3_write_o == (CountW'(ftq_age(
              p3_idx, head_i)) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P4WriteByAge_A,
              p4_valid && !backend_win && !pd_win |-> !p4_write_o == (CountW'(ftq_age(
              p4_idx_o, head_i)) >= keep_i), clk_i, rst_ni)
  `DIF_ASSERT(P3CheckpointRead_A, p2_write_o |-> ckpt_rd_idx_o == p2_idx_q, clk_i, rst_ni)
  `DIF_ASSERT(CheckpointIndexCopy_A, p2_valid_q |-> ckpt_p2_idx_q == p2_idx_q, clk_i, rst_ni)
  `DIF_ASSERT(ResetWinAlone_A,
              reset_win |-> !pd_valid && !override_q && !override3_q && !override4_q, clk_i, rst_ni)
  `DIF_ASSERT(NoAllocInSweep_A, sweep_busy_i |-> !p1_fire, clk_i, rst_ni)
  `DIF_ASSERT(NoAllocStackFull_A, ras_full_i |-> !p1_fire, clk_i, rst_ni)
  `DIF_ASSERT(LoopRepairNotInP3_A, loop_repair_o |-> !loop_p3_fire_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FlushKnown_A, flush_o.valid, clk_i, rst_ni)

endmodule
