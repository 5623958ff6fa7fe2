// Repair of history, return stack and trackers

`include "dif_assert.svh"

module dif_bpu_repair
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sweep_busy_i,

    // Winner and overrides decided in this cycle
    input logic empty_i,
    input logic backend_win_i,
    input logic pd_win_i,
    input logic p4_override_i,
    input logic p3_override_i,
    input logic p2_override_i,

    // Corrected outcomes. Repair uses only the slots and start bits of the
    // block that a redirect names, and the fence fields are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t   redirect_i,
    input block_pred_t redirect_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ras_op_e     redirect_ras_op_i,
    input block_pred_t pd_pred_i,
    input block_pred_t p4_pred_i,
    input block_pred_t p3_pred_i,
    input block_pred_t p2_pred_i,

    // Tracker checkpoints
    input loop_ckpt_t p4_loop_ckpt_i,
    input loop_ckpt_t loop_ckpt_rd_i,

    // Stack operation of a redirect that wins in this cycle
    output ras_op_e win_ras_op_o,

    // Repair in the next cycle
    output logic                      repair_o,
    output logic                      repair_kept_o,
    output logic                      repair_kept2_o,
    output hist_update_t              repair_update_o,
    output ras_update_t               repair_ras_update_o,
    output logic                      loop_repair_o,
    output loop_ckpt_t                loop_repair_ckpt_o,
    output loop_outcome_t [SLOTS-1:0] loop_repair_outcome_o
);

  // Helpers take whole structs and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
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

  // Tracker outcomes that a back-end redirect leaves for the block it names,
  // one for each slot that adds a bit to the repaired history
  function automatic loop_outcome_t [SLOTS-1:0] backend_loop_outcome(
      slot_pred_t [SLOTS-1:0] slots, logic [VADDR_W-1:0] start, redirect_cause_e cause,
      logic [OFFSET_W-1:0] offset, logic taken);
    loop_outcome_t [SLOTS-1:0] outcome;
    outcome = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      outcome[slot].key = loop_key(start, slots[slot].offset);
      if (slots[slot].valid && (slots[slot].kind == BR_COND)) begin
        if (slots[slot].offset < offset) begin
          outcome[slot].valid = 1'b1;
        end else if ((cause == CAUSE_MISPREDICT) && (slots[slot].offset == offset)) begin
          outcome[slot].valid = 1'b1;
          outcome[slot].taken = taken;
        end
      end
    end
    return outcome;
  endfunction

  // Tracker outcomes of the conditional slots that a prediction lists
  function automatic loop_outcome_t [SLOTS-1:0] listed_loop_outcome(block_pred_t pred);
    loop_outcome_t [SLOTS-1:0] outcome;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      outcome[slot].valid = pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND);
      outcome[slot].key   = loop_key(pred.start, pred.slots[slot].offset);
      outcome[slot].taken = pred.slots[slot].taken;
    end
    return outcome;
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

  logic                      repair_d;
  logic                      repair_kept_d;
  logic                      repair_kept2_d;
  hist_update_t              repair_update_d;
  ras_update_t               repair_ras_update_d;
  logic                      repair_q;
  logic                      repair_kept_q;
  logic                      repair_kept2_q;
  hist_update_t              repair_update_q;
  ras_update_t               repair_ras_update_q;
  logic                      loop_repair_d;
  loop_outcome_t [SLOTS-1:0] loop_outcome_d;
  logic                      loop_repair_q;
  logic                      loop_repair_kept_q;
  loop_outcome_t [SLOTS-1:0] loop_outcome_q;
  loop_ckpt_t                loop_kept_q;

  // Work out the corrected outcome of the oldest source. An override that an
  // older winner beats in the next cycle is repaired anyway, and that winner's
  // own repair follows one cycle later.
  always_comb begin
    repair_d            = 1'b0;
    repair_kept_d       = 1'b0;
    repair_kept2_d      = 1'b0;
    repair_update_d     = '0;
    repair_ras_update_d = '0;
    loop_repair_d       = 1'b0;
    loop_outcome_d      = '0;
    if (backend_win_i) begin
      repair_d = !empty_i && !sweep_busy_i;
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
      loop_repair_d = !empty_i && !sweep_busy_i;
      loop_outcome_d = backend_loop_outcome(
        redirect_pred_i.slots,
        redirect_pred_i.start,
        redirect_i.cause,
        redirect_i.offset,
        redirect_i.taken
      );
    end else if (pd_win_i) begin
      repair_d            = 1'b1;
      repair_update_d     = hist_update_of(pd_pred_i);
      repair_ras_update_d = ras_update_of(pd_pred_i);
      loop_repair_d       = 1'b1;
      loop_outcome_d      = listed_loop_outcome(pd_pred_i);
    end else if (p4_override_i) begin
      repair_d            = 1'b1;
      repair_kept2_d      = 1'b1;
      repair_update_d     = hist_update_of(p4_pred_i);
      repair_ras_update_d = ras_update_of(p4_pred_i);
      loop_repair_d       = 1'b1;
      loop_outcome_d      = listed_loop_outcome(p4_pred_i);
    end else if (p3_override_i) begin
      repair_d            = 1'b1;
      repair_kept_d       = 1'b1;
      repair_update_d     = hist_update_of(p3_pred_i);
      repair_ras_update_d = ras_update_of(p3_pred_i);
    end else if (p2_override_i) begin
      repair_d            = 1'b1;
      repair_update_d     = hist_update_of(p2_pred_i);
      repair_ras_update_d = ras_update_of(p2_pred_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q           <= 1'b0;
      repair_kept_q      <= 1'b0;
      repair_kept2_q     <= 1'b0;
      loop_repair_q      <= 1'b0;
      loop_repair_kept_q <= 1'b0;
    end else begin
      repair_q           <= repair_d;
      repair_kept_q      <= repair_kept_d;
      repair_kept2_q     <= repair_kept2_d;
      loop_repair_q      <= loop_repair_d;
      loop_repair_kept_q <= repair_kept2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair_d) begin
      repair_update_q     <= repair_update_d;
      repair_ras_update_q <= repair_ras_update_d;
    end
    if (loop_repair_d) begin
      loop_outcome_q <= loop_outcome_d;
    end
  end

  // Keep the tracker checkpoint of a P4 override's block for its repair
  always_ff @(posedge clk_i) begin
    if (p4_override_i) begin
      loop_kept_q <= p4_loop_ckpt_i;
    end
  end

  assign win_ras_op_o          = repair_ras_update_d.op;
  assign repair_o              = repair_q;
  assign repair_kept_o         = repair_kept_q;
  assign repair_kept2_o        = repair_kept2_q;
  assign repair_update_o       = repair_update_q;
  assign repair_ras_update_o   = repair_ras_update_q;

  // Restore the trackers from the checkpoint kept from P3 for a P4 override,
  // else from the FTQ's, then apply the corrected outcome
  assign loop_repair_o         = loop_repair_q;
  assign loop_repair_ckpt_o    = loop_repair_kept_q ? loop_kept_q : loop_ckpt_rd_i;
  assign loop_repair_outcome_o = loop_outcome_q;

  `DIF_ASSERT(NoRepairInSweep_A, sweep_busy_i |-> !repair_d, clk_i, rst_ni)
  `DIF_ASSERT(LoopRepairWithHistory_A, loop_repair_d |-> repair_d, clk_i, rst_ni)
  `DIF_ASSERT(KeptOnce_A, !(repair_kept_d && repair_kept2_d), clk_i, rst_ni)

endmodule
