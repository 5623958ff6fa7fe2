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

  // Check the final prediction
  block_pred_t                pred;
  logic        [OFFSET_W-1:0] pred_end;
  logic                       taken_slot_valid;
  logic                       taken_slot;
  logic        [ PARCELS-1:0] r1_hit;
  logic        [ PARCELS-1:0] r1_first;
  logic                       r1_valid;
  logic        [ VADDR_W-1:0] r1_target;
  logic        [         2:0] r1_kind;
  logic                       r1_rvc;
  logic        [OFFSET_W-1:0] r1_offset;
  logic                       r2_valid;
  logic        [   SLOTS-1:0] r3_slot;
  logic                       r3_valid;
  logic                       r3_index;
  logic        [OFFSET_W-1:0] r3_offset;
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

    // Missed direct jump or call
    for (int e = 0; e < PARCELS; e++) begin
      r1_hit[e] = checked_i[e] && OFFSET_W'(e) <= pred_end && is_jump(end_kind_i[e]) &&
          !(taken_slot_valid && OFFSET_W'(e) == pred_end &&
            pred.slots[taken_slot].kind == end_kind_i[e]);
    end
    r1_first  = r1_hit & (~r1_hit + PARCELS'(1));
    r1_valid  = |r1_hit;
    r1_offset = '0;
    r1_target = '0;
    r1_kind   = '0;
    r1_rvc    = 1'b0;
    for (int e = 0; e < PARCELS; e++) begin
      if (r1_first[e]) r1_offset = r1_offset | OFFSET_W'(e);
      r1_target = r1_target | (r1_first[e] ? end_target_i[e] : '0);
      r1_kind   = r1_kind | (r1_first[e] ? end_kind_i[e] : '0);
      r1_rvc    = r1_rvc | (r1_first[e] && end_rvc_i[e]);
    end

    // Wrong direct target of the taken slot
    r2_valid = taken_slot_valid && checked_i[pred_end] &&
               pred.slots[taken_slot].kind == end_kind_i[pred_end] &&
               is_direct(end_kind_i[pred_end]) && end_target_i[pred_end] != pred.target;

    // Slot where no instruction of its kind ends
    for (int s = 0; s < SLOTS; s++) begin
      r3_slot[s] = pred.slots[s].valid && pred.slots[s].offset <= pred_end &&
                   checked_i[pred.slots[s].offset] &&
                   end_kind_i[pred.slots[s].offset] != pred.slots[s].kind;
    end
    r3_valid  = |r3_slot;
    r3_index  = !r3_slot[0];
    r3_offset = pred.slots[r3_index].offset;

    pick_r1   = valid_i && r1_valid && (!r3_valid || r1_offset <= r3_offset);
    pick_r3   = valid_i && r3_valid && !pick_r1;
    correct   = valid_i && (r1_valid || r2_valid || r3_valid);
  end

  // Build the corrected prediction
  block_pred_t                corr;
  slot_pred_t                 other;
  logic                       other_valid;
  logic                       other_ends;
  logic        [ PARCELS-1:0] next_hit;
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
    next_valid  = 1'b0;
    next_offset = LAST_PARCEL;

    // Next direct jump after a removed slot
    for (int e = 0; e < PARCELS; e++) begin
      next_hit[e] = OFFSET_W'(e) > r3_offset && is_jump(end_kind_i[e]);
    end
    next_first = next_hit & (~next_hit + PARCELS'(1));
    next_valid = |next_hit;
    next_target = '0;
    next_kind   = '0;
    next_rvc    = 1'b0;
    for (int e = 0; e < PARCELS; e++) begin
      if (next_first[e]) next_offset = next_offset & OFFSET_W'(e);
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
        corr.target     = r2_valid ? end_target_i[pred_end] : pred.target;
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
    end else if (valid_i && r2_valid) begin
      corr.target  = end_target_i[pred_end];
      corr.tgt_src = TGT_BTB;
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
