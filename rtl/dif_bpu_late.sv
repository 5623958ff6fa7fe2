// Prediction stages P3 and P4

`include "dif_assert.svh"

module dif_bpu_late
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block leaving P2
    input logic                                           p2_write_i,
    input logic        [   FTQ_IDX_W-1:0]                 p2_idx_i,
    input logic        [     VADDR_W-1:0]                 p2_start_i,
    input logic        [  VADDR_HI_W-1:0]                 p2_start_hi_i,
    input block_pred_t                                    p2_pred_i,
    input btb_entry_t                                     p2_entry_i,
    input logic                                           p2_l1_hit_i,
    input logic                                           p2_first_i,
    input logic        [       SLOTS-1:0]                 p2_taken_i,
    input dir_src_e    [       SLOTS-1:0]                 p2_dir_src_i,
    input dir_src_e    [       SLOTS-1:0]                 p2_alt_i,
    input logic        [       SLOTS-1:0]                 p2_alt_used_i,
    input logic        [       SLOTS-1:0][  SC_SUM_W-1:0] p2_tage_term_i,
    input sc_part_t                                       p2_sc_part_i,
    input logic                                           p2_top_valid_i,
    input logic        [  RAS_ADDR_W-1:0]                 p2_top_addr_i,
    input logic                                           p2_itt_valid_i,
    input logic        [     VADDR_W-1:0]                 p2_itt_target_i,
    input logic        [ITTAGE_SRC_W-1:0]                 p2_itt_src_i,
    input loop_hit_t   [       SLOTS-1:0]                 p2_loop_hit_i,
    input logic        [       SLOTS-1:0][LOOP_KEY_W-1:0] p2_loop_key_i,
    input logic                                           p2_l2_hit_i,
    input btb_entry_t                                     p2_l2_entry_i,

    // Corrector threshold and loop predictor in P3
    input  logic          [SC_THETA_W-1:0]                 theta_i,
    output logic          [     SLOTS-1:0][LOOP_KEY_W-1:0] loop_key_o,
    output loop_hit_t     [     SLOTS-1:0]                 loop_hit_o,
    input  logic          [     SLOTS-1:0]                 loop_valid_i,
    input  logic          [     SLOTS-1:0]                 loop_dir_i,
    output logic                                           loop_fire_o,
    output loop_outcome_t [     SLOTS-1:0]                 loop_outcome_o,
    input  loop_ckpt_t                                     loop_ckpt_i,

    // Winner of this cycle and the registered overrides
    input logic win_valid_i,
    input logic flush_i,
    input logic p2_win_i,
    input logic p3_win_i,
    input logic override3_i,
    input logic override4_i,

    // P3 stage and its FTQ writes
    output logic                        p3_valid_o,
    output logic                        p3_override_o,
    output logic                        p3_write_o,
    output logic        [FTQ_IDX_W-1:0] p3_idx_o,
    output block_pred_t                 p3_pred_o,
    output logic        [     XLEN-1:0] p3_base_o,
    output logic                        final_set_o,
    output pred_final_t                 final_meta_o,
    output logic                        loop_write_o,
    output loop_ckpt_t                  loop_ckpt_o,

    // P4 stage and its FTQ writes
    output logic                        p4_valid_o,
    output logic                        p4_override_o,
    output logic                        p4_write_o,
    output logic        [FTQ_IDX_W-1:0] p4_idx_o,
    output block_pred_t                 p4_pred_o,
    output logic        [     XLEN-1:0] p4_base_o,
    output loop_ckpt_t                  p4_loop_ckpt_o,
    output logic                        p4_final_o,
    output pred_final_t                 p4_final_meta_o,

    // Final prediction for the trace
    output trace_t final_trace_o
);

  localparam int unsigned Combos = 1 << SLOTS;

  // Helpers take whole structs and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic ends_indirect(block_pred_t pred);
    return (ending_kind(pred) == BR_IJUMP) || (ending_kind(pred) == BR_ICALL);
  endfunction

  // Take a return's target from the stack top of the P1 cycle, and an
  // indirect target from ITTAGE
  function automatic block_pred_t late_targets(block_pred_t pred, logic top_valid,
                                               logic [RAS_ADDR_W-1:0] top_addr, logic itt_valid,
                                               logic [VADDR_W-1:0] itt_target);
    block_pred_t result;
    result = pred;
    if (top_valid && pops_stack(ending_kind(pred))) begin
      result.target  = {top_addr, 1'b0};
      result.tgt_src = TGT_RAS;
    end
    if (itt_valid && ends_indirect(pred)) begin
      result.target  = itt_target;
      result.tgt_src = TGT_ITTAGE;
    end
    return result;
  endfunction

  // Fill the direction sources of the conditional slots that a prediction lists
  function automatic block_pred_t with_sources(block_pred_t pred, dir_src_e [SLOTS-1:0] source);
    block_pred_t result;
    result = pred;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      result.dir_src[slot] = (pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND)) ?
          source[slot] : DIR_NONE;
    end
    return result;
  endfunction

  // A later prediction differs from an earlier one in what fetch or history sees
  function automatic logic differs(block_pred_t later, block_pred_t earlier);
    hist_update_t later_history;
    hist_update_t earlier_history;
    ras_update_t  later_stack;
    ras_update_t  earlier_stack;
    logic         result;
    later_history = hist_update_of(later);
    earlier_history = hist_update_of(earlier);
    later_stack = ras_update_of(later);
    earlier_stack = ras_update_of(earlier);
    result = (later.end_offset != earlier.end_offset) || (later.taken != earlier.taken);
    result = result || (later.target != earlier.target) || (later_history != earlier_history);
    return result || (later_stack.op != earlier_stack.op);
  endfunction

  // Altpred of the conditional slots that a prediction lists
  function automatic dir_src_e [SLOTS-1:0] listed_alt(block_pred_t pred, dir_src_e [SLOTS-1:0] alt);
    dir_src_e [SLOTS-1:0] result;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      result[slot] = (pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND)) ?
          alt[slot] : DIR_NONE;
    end
    return result;
  endfunction

  function automatic logic [SLOTS-1:0] listed_alt_used(block_pred_t pred,
                                                       logic [SLOTS-1:0] alt_used);
    logic [SLOTS-1:0] result;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      result[slot] = pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND) && alt_used[slot];
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // P3 state
  logic                                           p3_valid_q;
  logic        [   FTQ_IDX_W-1:0]                 p3_idx_q;
  logic        [     VADDR_W-1:0]                 p3_start_q;
  logic        [  VADDR_HI_W-1:0]                 p3_start_hi_q;
  block_pred_t                                    p3_p2_pred_q;
  btb_entry_t                                     p3_entry_q;
  logic                                           p3_l1_hit_q;
  logic                                           p3_first_q;
  logic        [       SLOTS-1:0]                 p3_taken_q;
  dir_src_e    [       SLOTS-1:0]                 p3_dir_src_q;
  dir_src_e    [       SLOTS-1:0]                 p3_alt_q;
  logic        [       SLOTS-1:0]                 p3_alt_used_q;
  logic        [       SLOTS-1:0][  SC_SUM_W-1:0] p3_term_q;
  sc_part_t                                       p3_part_q;
  logic                                           p3_top_valid_q;
  logic        [  RAS_ADDR_W-1:0]                 p3_top_addr_q;
  logic                                           p3_itt_valid_q;
  logic        [     VADDR_W-1:0]                 p3_itt_target_q;
  logic        [ITTAGE_SRC_W-1:0]                 p3_itt_src_q;
  loop_hit_t   [       SLOTS-1:0]                 p3_loop_hit_q;
  logic        [       SLOTS-1:0][LOOP_KEY_W-1:0] p3_loop_key_q;
  logic                                           p3_l2_hit_q;
  btb_entry_t                                     p3_l2_entry_q;

  // P3 directions and predictions
  logic        [       SLOTS-1:0][  SC_SUM_W-1:0] sc_sum_value;
  logic        [       SLOTS-1:0]                 sc_flip;
  logic        [       SLOTS-1:0]                 dir_plain;
  dir_src_e    [       SLOTS-1:0]                 src_plain;
  logic        [       SLOTS-1:0]                 dir_final;
  dir_src_e    [       SLOTS-1:0]                 src_final;
  logic        [       SLOTS-1:0]                 l2_dir;
  dir_src_e    [       SLOTS-1:0]                 l2_src;
  block_pred_t [      Combos-1:0]                 p3_choice;
  logic        [      Combos-1:0]                 p3_choice_differs;
  block_pred_t [      Combos-1:0]                 l2_choice;
  block_pred_t                                    p3_pred;
  block_pred_t                                    l2_pred;
  logic                                           p3_kill;
  logic                                           p3_fire;
  logic                                           p3_final;
  logic                                           p4_enter;

  // P4 state
  logic                                           p4_valid_q;
  logic        [   FTQ_IDX_W-1:0]                 p4_idx_q;
  block_pred_t                                    p4_p3_pred_q;
  block_pred_t                                    p4_pred_q;
  logic        [  VADDR_HI_W-1:0]                 p4_start_hi_q;
  btb_entry_t                                     p4_l2_entry_q;
  loop_ckpt_t                                     p4_loop_q;
  dir_src_e    [       SLOTS-1:0]                 p4_alt_q;
  logic        [       SLOTS-1:0]                 p4_alt_used_q;
  logic        [ITTAGE_SRC_W-1:0]                 p4_it_q;
  logic                                           p4_from_first_q;
  logic                                           p4_kill;
  logic                                           p4_fire;

  // Form the corrector sum of each bank. The corrector overrides TAGE only
  // past theta on the other side of zero, so one signed compare per bank
  // decides it, and theta of at least 8 keeps zero out of both ranges.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_bank
    logic signed [SC_SUM_W-1:0] sum;
    logic signed [SC_SUM_W-1:0] threshold;

    assign sc_sum_value[slot] = sc_sum(p3_part_q[slot], p3_term_q[slot]);
    assign sum = $signed(sc_sum_value[slot]);
    assign threshold = $signed({{(SC_SUM_W - SC_THETA_W) {1'b0}}, theta_i});
    assign sc_flip[slot] = p3_taken_q[slot] ? (sum <= -threshold) : (sum >= threshold);

    // Apply the corrector, then the loop predictor
    assign dir_plain[slot] = p3_taken_q[slot] ^ sc_flip[slot];
    assign src_plain[slot] = sc_flip[slot] ? DIR_SC : p3_dir_src_q[slot];
    assign dir_final[slot] = loop_valid_i[slot] ? loop_dir_i[slot] : dir_plain[slot];
    assign src_final[slot] = loop_valid_i[slot] ? DIR_LOOP : src_plain[slot];
  end

  // Build the P3 and L2 predictions for every pair of directions from
  // registered values, and compare each P3 one with P2, so that the
  // directions only select at the end
  for (genvar combo = 0; combo < Combos; combo++) begin : gen_combo
    assign p3_choice[combo] = late_targets(
        btb_predict(
            p3_start_q,
            p3_p2_pred_q.btb_src != SRC_NONE,
            p3_entry_q,
            SLOTS'(combo),
            p3_p2_pred_q.btb_src,
            {SLOTS{DIR_NONE}}
        ),
        p3_top_valid_q,
        p3_top_addr_q,
        p3_itt_valid_q,
        p3_itt_target_q
    );
    assign p3_choice_differs[combo] = differs(p3_choice[combo], p3_p2_pred_q);
    assign l2_choice[combo] = late_targets(
        btb_predict(
            p3_start_q, 1'b1, p3_l2_entry_q, SLOTS'(combo), SRC_L2, {SLOTS{DIR_NONE}}
        ),
        p3_top_valid_q,
        p3_top_addr_q,
        p3_itt_valid_q,
        p3_itt_target_q
    );
  end

  assign p3_pred = with_sources(p3_choice[dir_final], src_final);

  // Give each L2 slot the P3 direction of a listed conditional slot at the
  // same offset, else its bank's direction without the loop predictor
  always_comb begin
    l2_dir = dir_plain;
    l2_src = src_plain;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned listed = 0; listed < SLOTS; listed++) begin
        if (p3_pred.slots[listed].valid && (p3_pred.slots[listed].kind == BR_COND) &&
            (p3_pred.slots[listed].offset == p3_l2_entry_q.slots[slot].offset)) begin
          l2_dir[slot] = p3_pred.slots[listed].taken;
          l2_src[slot] = p3_pred.dir_src[listed];
        end
      end
    end
  end

  assign l2_pred = with_sources(l2_choice[l2_dir], l2_src);

  // Decide the P3 override unless a winner other than the same block's P2
  // override takes the cycle
  assign p3_override_o = p3_valid_q && p3_choice_differs[dir_final] && (!win_valid_i || p2_win_i);

  // Write P3 back, update the trackers and keep their checkpoint. Only a block
  // that missed the L1, hit the L2 and is not the first after a back-end
  // redirect goes on to P4. The final mark does not wait for the arbiter,
  // because a block freed in this cycle leaves delivery by the same flush. A
  // registered P3 or P4 override always frees the P3 block, so that block is
  // not marked.
  assign p3_kill = flush_i && !p2_win_i;
  assign p3_fire = p3_valid_q && !p3_kill;
  assign p3_final = p3_l1_hit_q || p3_first_q || !p3_l2_hit_q;
  assign p4_enter = p3_fire && !p3_final;

  assign p3_valid_o = p3_valid_q;
  // Write the FTQ entry unless a registered P3 or P4 override frees the block.
  // A back-end or predecode redirect that frees it lets the write land in a
  // freed entry, as the final mark does, which keeps the arbitration off the
  // final prediction that delivery reads in this cycle.
  assign p3_write_o = p3_valid_q && !override3_i && !override4_i;
  assign p3_idx_o = p3_idx_q;
  assign p3_pred_o = p3_pred;
  assign p3_base_o = {p3_start_hi_q, p3_start_q};
  assign final_set_o = p3_valid_q && p3_final && !override3_i && !override4_i;
  assign final_meta_o.slots = p3_pred.slots;
  assign final_meta_o.from_l2 = 1'b0;
  // A block without an L1 or L0 entry trains from its L2 entry
  logic l2_used;

  assign l2_used = p3_p2_pred_q.btb_src == SRC_NONE;
  assign final_meta_o.l2_same = p3_l2_hit_q && (l2_used || (p3_l2_entry_q == p3_entry_q));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_l2_same
    assign final_meta_o.l2_same_but[slot] = p3_l2_hit_q &&
        (l2_used || btb_match(p3_l2_entry_q, p3_entry_q, SLOTS'(1) << slot));
  end
  assign final_meta_o.l2_entry = '0;

  assign loop_key_o = p3_loop_key_q;
  assign loop_hit_o = p3_loop_hit_q;
  assign loop_fire_o = p3_fire;
  assign loop_write_o = p3_fire;
  assign loop_ckpt_o = loop_ckpt_i;

  // Update the trackers of the listed conditional slots whose entry hit
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_outcome
    assign loop_outcome_o[slot].valid = p3_pred.slots[slot].valid &&
        (p3_pred.slots[slot].kind == BR_COND) && p3_loop_hit_q[slot].hit;
    assign loop_outcome_o[slot].key = p3_loop_key_q[slot];
    assign loop_outcome_o[slot].taken = p3_pred.slots[slot].taken;
  end

  // Compare the registered L2 prediction with P3. A back-end or predecode
  // redirect frees the P4 block, and so does the P4 override of the block
  // before it, which wins in this cycle.
  assign p4_override_o = p4_valid_q && differs(
      p4_pred_q, p4_p3_pred_q
  ) && (!win_valid_i || p2_win_i || p3_win_i);

  // Write P4 back and make the block final. A P3 override in this cycle is the
  // same block's and a P2 override is of a younger block, so neither frees it.
  assign p4_kill = flush_i && !p2_win_i && !p3_win_i;
  assign p4_valid_o = p4_valid_q;
  assign p4_fire = p4_valid_q && !p4_kill;
  assign p4_write_o = p4_valid_q && !override4_i;
  assign p4_idx_o = p4_idx_q;
  assign p4_pred_o = p4_pred_q;
  assign p4_base_o = {p4_start_hi_q, p4_pred_q.start};
  assign p4_loop_ckpt_o = p4_loop_q;
  assign p4_final_o = p4_valid_q && !override4_i;
  assign p4_final_meta_o.slots = p4_pred_q.slots;
  assign p4_final_meta_o.from_l2 = 1'b1;
  assign p4_final_meta_o.l2_same = 1'b1;
  assign p4_final_meta_o.l2_same_but = '1;
  assign p4_final_meta_o.l2_entry = p4_l2_entry_q;

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_write_i;
      p4_valid_q <= p4_enter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_write_i) begin
      p3_idx_q        <= p2_idx_i;
      p3_start_q      <= p2_start_i;
      p3_start_hi_q   <= p2_start_hi_i;
      p3_p2_pred_q    <= p2_pred_i;
      p3_entry_q      <= p2_entry_i;
      p3_l1_hit_q     <= p2_l1_hit_i;
      p3_first_q      <= p2_first_i;
      p3_taken_q      <= p2_taken_i;
      p3_dir_src_q    <= p2_dir_src_i;
      p3_alt_q        <= p2_alt_i;
      p3_alt_used_q   <= p2_alt_used_i;
      p3_term_q       <= p2_tage_term_i;
      p3_part_q       <= p2_sc_part_i;
      p3_top_valid_q  <= p2_top_valid_i;
      p3_top_addr_q   <= p2_top_addr_i;
      p3_itt_valid_q  <= p2_itt_valid_i;
      p3_itt_target_q <= p2_itt_target_i;
      p3_itt_src_q    <= p2_itt_src_i;
      p3_loop_hit_q   <= p2_loop_hit_i;
      p3_loop_key_q   <= p2_loop_key_i;
      p3_l2_hit_q     <= p2_l2_hit_i;
      p3_l2_entry_q   <= p2_l2_entry_i;
    end
    if (p4_enter) begin
      p4_idx_q <= p3_idx_q;
      p4_p3_pred_q <= p3_pred;
      p4_pred_q <= l2_pred;
      p4_start_hi_q <= p3_start_hi_q;
      p4_l2_entry_q <= p3_l2_entry_q;
      p4_loop_q <= loop_ckpt_i;
      p4_alt_q <= p3_alt_q;
      p4_alt_used_q <= p3_alt_used_q;
      p4_it_q <= (p3_itt_valid_q && ends_indirect(l2_pred)) ? p3_itt_src_q : ITTAGE_SRC_NONE;
      p4_from_first_q <= p3_first_q;
    end
  end

  // Report the final predictions of both stages
  always_comb begin
    final_trace_o = '0;
    final_trace_o.final_valid = p3_fire && p3_final;
    final_trace_o.final_idx = p3_idx_q;
    final_trace_o.final_pred = p3_pred;
    final_trace_o.final_alt = listed_alt(p3_pred, p3_alt_q);
    final_trace_o.final_alt_used = listed_alt_used(p3_pred, p3_alt_used_q);
    final_trace_o.final_it_provider = (p3_itt_valid_q && ends_indirect(p3_pred)) ? p3_itt_src_q :
        ITTAGE_SRC_NONE;
    final_trace_o.final_loop = loop_ckpt_i;
    final_trace_o.final4_valid = p4_fire;
    final_trace_o.final4_idx = p4_idx_q;
    final_trace_o.final4_pred = p4_pred_q;
    final_trace_o.final4_alt = listed_alt(p4_pred_q, p4_alt_q);
    final_trace_o.final4_alt_used = listed_alt_used(p4_pred_q, p4_alt_used_q);
    final_trace_o.final4_it_provider = p4_it_q;
    final_trace_o.final4_loop = p4_loop_q;
  end

  // Stage invariants
  `DIF_ASSERT(P3OverrideKept_A, p3_override_o |-> !p3_kill, clk_i, rst_ni)
  `DIF_ASSERT(P4OverrideKept_A, p4_override_o |-> !p4_kill, clk_i, rst_ni)
  `DIF_ASSERT(P3StartKept_A, p3_valid_q |-> p3_pred.start == p3_start_q, clk_i, rst_ni)
  `DIF_ASSERT(P4StartKept_A, p4_valid_q |-> p4_p3_pred_q.start == p4_pred_q.start, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(P3StartHiKnown_A, p3_valid_q ? p3_start_hi_q : '0, clk_i, rst_ni)
  `DIF_ASSERT(P4BlockOlder_A, p4_valid_q && p3_valid_q |-> p4_idx_q != p3_idx_q, clk_i, rst_ni)
  `DIF_ASSERT(FirstNeverInP4_A, p4_valid_q |-> !p4_from_first_q, clk_i, rst_ni)
  `DIF_ASSERT(FirstFinalInP3_A,
              p3_valid_q && p3_first_q && !override3_i && !override4_i |-> final_set_o, clk_i,
              rst_ni)

endmodule
