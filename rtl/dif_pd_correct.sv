// Predecode correction rule

`include "dif_assert.svh"

module dif_pd_correct
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      valid_i,
    input logic        [VADDR_W-1:0] start_i,
    input block_pred_t               pred_i,

    // Instruction ending at each parcel, and the parcels that may be checked
    input br_kind_e [PARCELS-1:0]              end_kind_i,
    input logic     [PARCELS-1:0][VADDR_W-1:0] end_target_i,
    input logic     [PARCELS-1:0]              end_rvc_i,
    input logic     [PARCELS-1:0]              checked_i,

    output logic        correct_o,
    output block_pred_t corr_o
);

  localparam logic [OFFSET_W-1:0] LAST_PARCEL = OFFSET_W'(PARCELS - 1);

  function automatic logic is_direct(br_kind_e kind);
    return kind == BR_COND || kind == BR_JUMP || kind == BR_CALL;
  endfunction

  function automatic logic is_jump(br_kind_e kind);
    return kind == BR_JUMP || kind == BR_CALL;
  endfunction

  // Find the first checked jump or call, and the first jump or call after each parcel. Neither
  // needs the final prediction, which then only selects among them.
  logic     [PARCELS-1:0]               first_hit;
  logic     [PARCELS-1:0]               first_onehot;
  logic                                 first_valid;
  logic     [OFFSET_W-1:0]              first_offset;
  logic     [2:0]                       first_kind;
  logic     [VADDR_W-1:0]               first_target;
  logic                                 first_rvc;
  logic     [PARCELS-1:0][PARCELS-1:0] after_onehot;
  logic     [PARCELS-1:0]               after_valid;
  logic     [PARCELS-1:0][OFFSET_W-1:0] after_offset;

  always_comb begin
    logic [PARCELS-1:0] after_hit;
    for (int e = 0; e < PARCELS; e++) first_hit[e] = checked_i[e] && is_jump(end_kind_i[e]);
    first_onehot = first_hit & (~first_hit + PARCELS'(1));
    first_valid  = |first_hit;
    first_offset = '0;
    first_kind   = '0;
    first_target = '0;
    first_rvc    = 1'b0;
    for (int e = 0; e < PARCELS; e++) begin
      if (first_onehot[e]) first_offset = first_offset | OFFSET_W'(e);
      first_kind   = first_kind | (first_onehot[e] ? end_kind_i[e] : '0);
      first_target = first_target | (first_onehot[e] ? end_target_i[e] : '0);
      first_rvc    = first_rvc | (first_onehot[e] && end_rvc_i[e]);
    end

    for (int p = 0; p < PARCELS; p++) begin
      for (int e = 0; e < PARCELS; e++) after_hit[e] = e > p && is_jump(end_kind_i[e]);
      after_onehot[p] = after_hit & (~after_hit + PARCELS'(1));
      after_valid[p]  = |after_hit;
      after_offset[p] = LAST_PARCEL;
      for (int e = 0; e < PARCELS; e++) begin
        if (after_onehot[p][e]) after_offset[p] = after_offset[p] & OFFSET_W'(e);
      end
    end
  end

  // Check the final prediction
  block_pred_t                pred;
  logic        [OFFSET_W-1:0] pred_end;
  logic                       taken_slot_valid;
  logic                       taken_slot;
  logic                       r1_valid;
  logic        [ VADDR_W-1:0] r1_target;
  logic        [         2:0] r1_kind;
  logic                       r1_rvc;
  logic        [OFFSET_W-1:0] r1_offset;
  logic                       r2_stored;
  logic                       r2_valid;
  logic        [   SLOTS-1:0] r3_slot;
  logic                       r3_valid;
  logic                       r3_index;
  logic        [   SLOTS-1:0]                first_before;
  logic        [   SLOTS-1:0][ PARCELS-1:0] slot_after_onehot;
  logic        [   SLOTS-1:0]                slot_after_valid;
  logic        [   SLOTS-1:0][OFFSET_W-1:0] slot_after_offset;
  logic                       pick_r1;
  logic                       pick_r3;
  logic                       correct;

  assign pred     = pred_i;
  assign pred_end = pred.end_offset;

  always_comb begin
    taken_slot_valid = 1'b0;
    taken_slot       = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pred.taken && pred.slots[s].valid && pred.slots[s].taken && pred.slots[s].offset == pred_end) begin
        taken_slot_valid = 1'b1;
        taken_slot       = 1'(s);
      end
    end

    // Missed direct jump or call, which can only be the first checked one
    r1_valid = first_valid && (first_offset < pred_end ||
        (first_offset == pred_end && !(taken_slot_valid && pred.slots[taken_slot].kind == br_kind_e'(first_kind))));
    r1_offset = first_offset;
    r1_target = first_target;
    r1_kind   = first_kind;
    r1_rvc    = first_rvc;

    // Wrong direct target of the taken slot. The stored target is taken whenever it applies, and
    // the compare only marks the correction, so no target waits for the compare.
    r2_stored = taken_slot_valid && checked_i[pred_end] &&
                pred.slots[taken_slot].kind == end_kind_i[pred_end] && is_direct(end_kind_i[pred_end]);
    r2_valid  = r2_stored && end_target_i[pred_end] != pred.target;

    // Slot where no instruction of its kind ends
    for (int s = 0; s < SLOTS; s++) begin
      r3_slot[s] = pred.slots[s].valid && pred.slots[s].offset <= pred_end &&
                   checked_i[pred.slots[s].offset] &&
                   end_kind_i[pred.slots[s].offset] != pred.slots[s].kind;
    end
    r3_valid  = |r3_slot;
    r3_index  = !r3_slot[0];

    // Compare and look up at both slots at once, so that the removed slot only selects
    for (int s = 0; s < SLOTS; s++) begin
      first_before[s]      = first_offset <= pred.slots[s].offset;
      slot_after_onehot[s] = after_onehot[pred.slots[s].offset];
      slot_after_valid[s]  = after_valid[pred.slots[s].offset];
      slot_after_offset[s] = after_offset[pred.slots[s].offset];
    end

    pick_r1   = valid_i && r1_valid && (!r3_valid || first_before[r3_index]);
    pick_r3   = valid_i && r3_valid && !pick_r1;
    correct   = valid_i && (r1_valid || r2_valid || r3_valid);
  end

  // Build the corrected prediction
  block_pred_t                corr;
  slot_pred_t                 other;
  logic                       other_valid;
  logic                       other_ends;
  logic        [ PARCELS-1:0] next_first;
  logic                       next_valid;
  logic        [ VADDR_W-1:0] next_target;
  logic        [         2:0] next_kind;
  logic                       next_rvc;
  logic        [OFFSET_W-1:0] next_offset;

  always_comb begin
    corr        = pred;
    other       = pred.slots[!r3_index];
    other_valid = 1'b0;
    other_ends  = 1'b0;

    // Next direct jump after a removed slot
    next_first  = slot_after_onehot[r3_index];
    next_valid  = slot_after_valid[r3_index];
    next_offset = slot_after_offset[r3_index];
    next_target = '0;
    next_kind   = '0;
    next_rvc    = 1'b0;
    for (int e = 0; e < PARCELS; e++) begin
      next_target = next_target | (next_first[e] ? end_target_i[e] : '0);
      next_kind   = next_kind | (next_first[e] ? end_kind_i[e] : '0);
      next_rvc    = next_rvc | (next_first[e] && end_rvc_i[e]);
    end

    if (pick_r1) begin
      corr.end_offset = r1_offset;
      corr.taken      = 1'b1;
      corr.target     = r1_target;
      corr.tgt_src    = TGT_BTB;
      if (pred.slots[0].valid && pred.slots[0].offset < r1_offset) begin
        corr.slots[1] = '{
            valid: 1'b1,
            kind: br_kind_e'(r1_kind),
            offset: r1_offset,
            rvc: r1_rvc,
            taken: 1'b1
        };
        corr.dir_src[1] = DIR_NONE;
      end else begin
        corr.slots[0] = '{
            valid: 1'b1,
            kind: br_kind_e'(r1_kind),
            offset: r1_offset,
            rvc: r1_rvc,
            taken: 1'b1
        };
        corr.slots[1] = '0;
        corr.dir_src[0] = DIR_NONE;
        corr.dir_src[1] = DIR_NONE;
      end
    end else if (pick_r3) begin
      // The remaining slot is kept as predicted, a conditional one beyond the old end as not taken.
      // Keep it only when it passes its own check, because an aliased entry can have both slots
      // wrong and a wrong taken slot would cut the block inside an instruction.
      other_ends  = r3_index == 1'b0 && other.valid && other.taken && taken_slot_valid &&
                    taken_slot == 1'b1 && !r3_slot[1];
      other_valid = other.valid && !r3_slot[!r3_index] && (other_ends || other.kind == BR_COND);
      if (other_valid && !other_ends) other.taken = 1'b0;
      if (next_valid && other_valid && other.offset >= next_offset) other_ends = 1'b0;
      if (next_valid && other_valid && other.offset >= next_offset) other_valid = 1'b0;

      corr.slots[0]   = other_valid ? other : '0;
      corr.slots[1]   = '0;
      corr.dir_src[0] = other_valid ? pred.dir_src[!r3_index] : DIR_NONE;
      corr.dir_src[1] = DIR_NONE;
      if (other_ends) begin
        corr.end_offset = other.offset;
        corr.taken      = 1'b1;
        corr.target     = r2_stored ? end_target_i[pred_end] : pred.target;
        if (r2_valid) corr.tgt_src = TGT_BTB;
      end else if (next_valid) begin
        corr.end_offset = next_offset;
        corr.taken = 1'b1;
        corr.target = next_target;
        corr.tgt_src = TGT_BTB;
        corr.slots[other_valid] = '{
            valid: 1'b1,
            kind: br_kind_e'(next_kind),
            offset: next_offset,
            rvc: next_rvc,
            taken: 1'b1
        };
      end else begin
        corr.end_offset = LAST_PARCEL;
        corr.taken      = 1'b0;
        corr.target     = start_i + VADDR_W'(BLOCK_BYTES);
      end
    end else if (valid_i && r2_stored) begin
      corr.target = end_target_i[pred_end];
      if (r2_valid) corr.tgt_src = TGT_BTB;
    end
    if (correct) corr.btb_src = SRC_PREDECODE;
  end

  assign correct_o = correct;
  assign corr_o    = corr;

  // Assertions
  `DIF_ASSERT(
      CorrSlotsOrdered_A,
      correct && corr.slots[1].valid |-> corr.slots[0].valid && corr.slots[0].offset < corr.slots[1].offset,
      clk_i, rst_ni)
  `DIF_ASSERT(
      CorrTakenAtEnd_A,
      correct && corr.taken |-> corr.slots[0].valid && corr.slots[0].taken && corr.slots[0].offset == corr.end_offset || corr.slots[1].valid && corr.slots[1].taken && corr.slots[1].offset == corr.end_offset,
      clk_i, rst_ni)

endmodule
