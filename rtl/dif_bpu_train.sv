// Predictor training and reset sweep

`include "dif_assert.svh"

module dif_bpu_train
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit in cycle c, FTQ record in c+1. The FTQ has already checked the
    // commit's index.
    input logic        commit_fire_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t     commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        retire_valid_i,
    input ftq_retire_t retire_i,

    // L0 write
    output logic      l0_wr_valid_o,
    output l0_entry_t l0_wr_entry_o,

    // L1 write
    output logic                    l1_wr_valid_o,
    output logic     [L1_SET_W-1:0] l1_wr_set_o,
    output l1_line_t                l1_wr_line_o,
    output logic                    l1_wr_way_known_o,
    output logic     [L1_WAY_W-1:0] l1_wr_way_o,
    input  logic     [L1_WAY_W-1:0] l1_wr_way_i,

    // T0 write
    output logic                   t0_wr_valid_o,
    output logic    [T0_ROW_W-1:0] t0_wr_row_o,
    output logic    [   SLOTS-1:0] t0_wr_mask_o,
    output t0_row_t                t0_wr_ctr_o,

    // Committed block handed to TAGE training
    output tage_train_t tage_train_o,

    // Committed block handed to ITTAGE training
    output itt_train_t itt_train_o,

    // Committed block handed to corrector and L2 training
    output sc_train_t sc_train_o,
    output l2_train_t l2_train_o,

    // Committed block handed to loop training in c+3
    output loop_train_t loop_train_o,

    // Committed return stack step in c+2
    output logic    ras_commit_o,
    output ras_op_e ras_commit_op_o,

    // Reset sweep
    output logic                sweep_busy_o,
    output logic                sweep_last_o,
    output logic                l1_sweep_o,
    output logic [T0_ROW_W-1:0] sweep_row_o
);

  localparam logic [T0_ROW_W-1:0] SweepLast = T0_ROW_W'(SWEEP_CYCLES - 1);
  localparam logic [CTR_W-1:0] CtrMax = '1;
  localparam logic [CTR_W-1:0] CtrWeakTaken = CTR_W'(2);
  localparam logic [CTR_W-1:0] CtrWeakNotTaken = CTR_W'(1);

  // Recent L1 write
  typedef struct packed {
    logic [L1_SET_W-1:0] set;
    logic [L1_TAG_W-1:0] tag;
    logic [L1_WAY_W-1:0] way;
    btb_entry_t          entry;
  } l1_forward_t;

  // Recent T0 write
  typedef struct packed {
    logic [T0_ROW_W-1:0] row;
    logic [SLOTS-1:0]    mask;
    t0_row_t             ctr;
  } t0_forward_t;

  // Reset sweep
  logic                sweep_busy_q;
  logic [T0_ROW_W-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_busy_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == SweepLast) begin
        sweep_busy_q <= 1'b0;
      end
    end
  end

  assign sweep_busy_o = sweep_busy_q;
  assign sweep_last_o = sweep_busy_q && (sweep_row_q == SweepLast);
  assign l1_sweep_o   = sweep_busy_q && (sweep_row_q < T0_ROW_W'(L1_SETS));
  assign sweep_row_o  = sweep_row_q;

  // Register the commit in T1
  logic               t2_valid_q;
  logic [PARCELS-1:0] t2_committed_q;
  logic [PARCELS-1:0] t2_taken_q;
  logic [VADDR_W-1:0] t2_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= commit_fire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_fire_i) begin
      t2_committed_q <= commit_i.committed;
      t2_taken_q     <= commit_i.taken;
      t2_target_q    <= commit_i.target;
    end
  end

  // Find the branches up to the last committed parcel in T2
  logic       [OFFSET_W-1:0] last;
  logic       [   SLOTS-1:0] branch;
  pd_branch_t [   SLOTS-1:0] found;
  logic                      more;

  assign found = retire_i.pd_info.first;
  assign more  = retire_i.pd_info.more;

  always_comb begin
    last = '0;
    for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
      if (t2_committed_q[parcel]) begin
        last = OFFSET_W'(parcel);
      end
    end
  end

  assign branch[0] = t2_valid_q && (t2_committed_q != '0) && retire_i.pd_valid &&
                     found[0].valid && (found[0].offset <= last);
  assign branch[1] = branch[0] && (found[0].kind == BR_COND) && found[1].valid &&
                     (found[1].offset <= last);

  // Look up the newest L1 write to this set and tag
  l1_forward_t [TRAIN_FWD_DEPTH-1:0] l1_forward_q;
  logic        [TRAIN_FWD_DEPTH-1:0] l1_forward_valid_q;
  l1_forward_t                       l1_forward_newest;
  logic                              t3_l1_valid_q;
  logic        [       L1_SET_W-1:0] set;
  logic        [       L1_TAG_W-1:0] tag;
  logic                              l1_forward_hit;
  logic        [       L1_WAY_W-1:0] l1_forward_way;
  btb_entry_t                        l1_forward_entry;

  assign set = l1_set(retire_i.start);
  assign tag = l1_tag(retire_i.start);

  // The newest buffered write may still sit in T3, whose way is chosen this cycle.
  always_comb begin
    l1_forward_newest = l1_forward_q[0];
    if (t3_l1_valid_q) begin
      l1_forward_newest.way = l1_wr_way_i;
    end
  end

  always_comb begin
    l1_forward_hit   = 1'b0;
    l1_forward_way   = '0;
    l1_forward_entry = '0;
    for (int index = TRAIN_FWD_DEPTH - 1; index >= 0; index--) begin
      l1_forward_t candidate;
      candidate = (index == 0) ? l1_forward_newest : l1_forward_q[index];
      if (l1_forward_valid_q[index] && (candidate.set == set) && (candidate.tag == tag)) begin
        l1_forward_hit   = 1'b1;
        l1_forward_way   = candidate.way;
        l1_forward_entry = candidate.entry;
      end
    end
  end

  // Take the entry that the block was predicted with
  btb_entry_t used_entry;

  assign used_entry = retire_i.final_meta.from_l2 ? retire_i.final_meta.l2_entry :
                                                    retire_i.meta.entry;

  // Build the new entry
  btb_entry_t             old_entry;
  btb_entry_t             new_entry;
  logic       [SLOTS-1:0] outcome;
  logic       [SLOTS-1:0] taken;
  logic       [SLOTS-1:0] hint;
  logic       [SLOTS-1:0] same_offset;
  logic       [SLOTS-1:0] itt_owned;
  logic                   itt_target;
  logic                   second;
  logic                   merge;
  logic                   third;

  assign old_entry  = l1_forward_hit ? l1_forward_entry : used_entry;
  assign itt_target = retire_i.meta.ittage.used != ITTAGE_SRC_NONE;

  // Take the second slot past the committed end from predecode, else from
  // the old entry when predecode did not reach it
  assign second = branch[0] && (found[0].kind == BR_COND) && found[1].valid;
  assign merge = branch[0] && (found[0].kind == BR_COND) && !found[1].valid &&
      old_entry.slots[0].valid && (old_entry.slots[0].offset == found[0].offset) &&
      (old_entry.slots[0].kind == BR_COND) && old_entry.slots[1].valid &&
      ((retire_i.pd_info.inst_end >> old_entry.slots[1].offset) == '0);

  always_comb begin
    new_entry = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      outcome[slot] = t2_taken_q[found[slot].offset];
      taken[slot] = branch[slot] && outcome[slot];
      hint[slot] = (found[slot].kind == BR_COND) ? taken[slot] : 1'b1;
      same_offset[slot] = old_entry.slots[slot].valid &&
          (old_entry.slots[slot].offset == found[slot].offset);
      if ((slot == 0) ? branch[0] : second) begin
        new_entry.slots[slot].valid  = 1'b1;
        new_entry.slots[slot].kind   = found[slot].kind;
        new_entry.slots[slot].offset = found[slot].offset;
        new_entry.slots[slot].rvc    = found[slot].rvc;
        if (taken[slot]) begin
          new_entry.slots[slot].target = t2_target_q;
        end else if ((found[slot].kind == BR_COND) || (found[slot].kind == BR_JUMP) ||
                     (found[slot].kind == BR_CALL)) begin
          new_entry.slots[slot].target = found[slot].target;
        end else if (same_offset[slot]) begin
          new_entry.slots[slot].target = old_entry.slots[slot].target;
        end
      end
    end
    if (merge) begin
      new_entry.slots[1] = old_entry.slots[1];
      hint[1] = old_entry.slots[1].kind != BR_COND;
    end

    // End after the second slot once a third branch has been seen
    third = more || (old_entry.slots[1].valid &&
        (old_entry.slots[1].offset == new_entry.slots[1].offset) &&
        (old_entry.end_offset == new_entry.slots[1].offset));
    new_entry.end_offset = OFFSET_W'(PARCELS - 1);
    if (new_entry.slots[1].valid && third) begin
      new_entry.end_offset = new_entry.slots[1].offset;
    end
  end

  // Leave the indirect target to ITTAGE when it had one for the block
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_owned
    assign itt_owned[slot] = itt_target && new_entry.slots[slot].valid &&
        ((new_entry.slots[slot].kind == BR_IJUMP) || (new_entry.slots[slot].kind == BR_ICALL));
  end

  // Look up the newest T0 write of each counter
  t0_forward_t [TRAIN_FWD_DEPTH-1:0] t0_forward_q;
  logic        [TRAIN_FWD_DEPTH-1:0] t0_forward_valid_q;
  logic        [       T0_ROW_W-1:0] row;
  t0_row_t                           old_ctr;
  t0_row_t                           new_ctr;
  logic        [          SLOTS-1:0] cond;

  assign row = t0_row(retire_i.start);

  always_comb begin
    old_ctr = retire_i.meta.t0_ctr;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int index = TRAIN_FWD_DEPTH - 1; index >= 0; index--) begin
        if (t0_forward_valid_q[index] && (t0_forward_q[index].row == row) &&
            t0_forward_q[index].mask[slot]) begin
          old_ctr[slot] = t0_forward_q[index].ctr[slot];
        end
      end
    end
  end

  // Move counters that the prediction used, set the others weakly
  logic [SLOTS-1:0] predicted;

  always_comb begin
    new_ctr = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      cond[slot] = branch[slot] && (found[slot].kind == BR_COND);
      predicted[slot] = retire_i.final_meta.slots[slot].valid &&
                        (retire_i.final_meta.slots[slot].kind == BR_COND) &&
                        (retire_i.final_meta.slots[slot].offset == found[slot].offset);
      if (predicted[slot]) begin
        if (outcome[slot]) begin
          new_ctr[slot] = (old_ctr[slot] == CtrMax) ? CtrMax : old_ctr[slot] + 1'b1;
        end else begin
          new_ctr[slot] = (old_ctr[slot] == '0) ? '0 : old_ctr[slot] - 1'b1;
        end
      end else begin
        new_ctr[slot] = outcome[slot] ? CtrWeakTaken : CtrWeakNotTaken;
      end
    end
  end

  // Hand the block to TAGE training. TAGE trains a conditional slot of the new
  // entry that the final prediction had at the same index and offset.
  assign tage_train_o.valid   = t2_valid_q;
  assign tage_train_o.train   = cond & predicted;
  assign tage_train_o.outcome = outcome;
  assign tage_train_o.t0_ctr  = old_ctr;
  assign tage_train_o.meta    = retire_i.meta.tage;

  // Hand the same slots to the corrector with the sums the block formed
  logic [SLOTS-1:0][SC_PART_W-1:0] sc_parts;
  logic [SLOTS-1:0][ SC_SUM_W-1:0] sc_terms;
  logic [SLOTS-1:0][ SC_SUM_W-1:0] sc_sums;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      sc_parts[slot] = sc_part(retire_i.meta.sc.ctr, slot);
      sc_terms[slot] = sc_tage_term(retire_i.meta.tage.slots[slot], retire_i.meta.t0_ctr[slot]);
      sc_sums[slot]  = sc_sum(sc_parts[slot], sc_terms[slot]);
    end
  end

  assign sc_train_o = '{
          valid: t2_valid_q,
          train: cond & predicted,
          outcome: outcome,
          sum: sc_sums,
          meta: retire_i.meta.sc
      };

  // Hand every block that writes a BTB entry to the L2
  assign l2_train_o.valid = branch[0];
  assign l2_train_o.start = retire_i.start;
  assign l2_train_o.meta = retire_i.meta.l2;
  assign l2_train_o.mask = itt_owned;
  assign l2_train_o.l1_found = l1_forward_hit || retire_i.meta.l1_hit;
  assign l2_train_o.l1_holds = l2_train_o.l1_found && btb_match(old_entry, new_entry, itt_owned);
  assign l2_train_o.l2_same = (itt_owned == '0) ? retire_i.final_meta.l2_same :
      |(itt_owned & retire_i.final_meta.l2_same_but);
  assign l2_train_o.used = used_entry;
  assign l2_train_o.entry = new_entry;

  // Delay loop training to c+3, when the loop entries are looked up
  logic        t3_loop_valid_q;
  logic        t4_loop_valid_q;
  loop_train_t loop_train;
  loop_train_t t3_loop_q;
  loop_train_t t4_loop_q;
  logic [SLOTS-1:0] loop_slot_end;

  // Pass the committed ends and the branch ends, so that every entry of the
  // block trains whether a slot holds its branch or not, and the end of an
  // instruction that aliases a loop key does not. Only the conditional slots
  // of the held prediction at a committed branch end can allocate.
  logic        [PARCELS-1:0] loop_branch_end;

  assign loop_branch_end = retire_i.pd_valid ? retire_i.pd_info.br_end : '0;

  always_comb begin
    loop_train            = '0;
    loop_train.valid      = t2_valid_q;
    loop_train.start      = loop_key(retire_i.start, '0);
    loop_train.committed  = t2_committed_q;
    loop_train.branch_end = loop_branch_end;
    loop_train.taken      = t2_taken_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      loop_train.outcome[slot] = t2_taken_q[retire_i.slots[slot].offset];
      loop_train.key[slot]     = loop_key(retire_i.start, retire_i.slots[slot].offset);
      loop_slot_end[slot]      = t2_valid_q && retire_i.slots[slot].valid &&
                                 (retire_i.slots[slot].kind == BR_COND) &&
                                 t2_committed_q[retire_i.slots[slot].offset] &&
                                 loop_branch_end[retire_i.slots[slot].offset];
      loop_train.wrong[slot]   = loop_slot_end[slot] &&
                                 (retire_i.slots[slot].taken != loop_train.outcome[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_loop_valid_q <= 1'b0;
      t4_loop_valid_q <= 1'b0;
    end else begin
      t3_loop_valid_q <= t2_valid_q;
      t4_loop_valid_q <= t3_loop_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid_q) begin
      t3_loop_q <= loop_train;
    end
    if (t3_loop_valid_q) begin
      t4_loop_q <= t3_loop_q;
    end
  end

  always_comb begin
    loop_train_o       = t4_loop_q;
    loop_train_o.valid = t4_loop_valid_q;
  end

  // Find the taken slot of the new entry
  logic     taken_found;
  br_kind_e taken_kind;

  always_comb begin
    taken_found = 1'b0;
    taken_kind  = BR_NONE;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (branch[slot] && outcome[slot]) begin
        taken_found = 1'b1;
        taken_kind  = found[slot].kind;
      end
    end
  end

  // Hand an indirect jump or call to ITTAGE training
  assign itt_train_o.valid  = taken_found && ((taken_kind == BR_IJUMP) || (taken_kind == BR_ICALL));
  assign itt_train_o.target = t2_target_q;
  assign itt_train_o.meta   = retire_i.meta.ittage;

  // Replay the stack operation that the FTQ recorded for the block
  ras_op_e ras_op;

  assign ras_op = t2_valid_q ? retire_i.ras_op : RAS_NONE;

  // Work out the L0 entry and its P1 prediction
  // The L0 entry keeps only the fields that P1 cannot rebuild cheaply.
  /* verilator lint_off UNUSEDSIGNAL */
  block_pred_t l0_pred;
  /* verilator lint_on UNUSEDSIGNAL */
  l0_entry_t   l0_entry;

  assign l0_pred = btb_predict(retire_i.start, 1'b1, new_entry, hint, SRC_L0, {SLOTS{DIR_L0}});

  always_comb begin
    l0_entry            = '0;
    l0_entry.tag        = retire_i.start[VADDR_W-1:1];
    l0_entry.entry      = new_entry;
    l0_entry.end_offset = l0_pred.end_offset;
    l0_entry.taken      = l0_pred.taken;
    l0_entry.target     = l0_pred.target;
    l0_entry.slots      = l0_pred.slots;
  end

  // T3 registers
  logic                     t3_t0_valid_q;
  logic      [   SLOTS-1:0] t3_t0_mask_q;
  logic      [T0_ROW_W-1:0] t3_t0_row_q;
  t0_row_t                  t3_t0_ctr_q;
  logic                     t3_ras_commit_q;
  ras_op_e                  t3_ras_op_q;
  logic      [L1_SET_W-1:0] t3_set_q;
  l1_line_t                 t3_line_q;
  logic                     t3_way_known_q;
  logic      [L1_WAY_W-1:0] t3_way_q;
  l0_entry_t                t3_l0_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_l1_valid_q <= 1'b0;
      t3_t0_valid_q <= 1'b0;
      t3_ras_commit_q <= 1'b0;
      t3_ras_op_q <= RAS_NONE;
      t0_forward_valid_q <= '0;
      l1_forward_valid_q <= '0;
    end else begin
      t3_l1_valid_q <= branch[0];
      t3_t0_valid_q <= |cond;
      t3_ras_commit_q <= ras_op != RAS_NONE;
      t3_ras_op_q <= ras_op;

      if (branch[0]) begin
        l1_forward_valid_q <= {l1_forward_valid_q[TRAIN_FWD_DEPTH-2:0], 1'b1};
      end

      if (|cond) begin
        t0_forward_valid_q <= {t0_forward_valid_q[TRAIN_FWD_DEPTH-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (branch[0]) begin
      t3_set_q <= set;
      t3_line_q <= '{tag: tag, entry: new_entry};
      t3_way_known_q <= l1_forward_hit || retire_i.meta.l1_hit;
      t3_way_q <= l1_forward_hit ? l1_forward_way : retire_i.meta.l1_way;
      t3_l0_entry_q <= l0_entry;

      // Shift the L1 buffer, resolving the way of the write in T3
      l1_forward_q <= {
        l1_forward_q[TRAIN_FWD_DEPTH-2:1],
        l1_forward_newest,
        l1_forward_t'{set: set, tag: tag, way: '0, entry: new_entry}
      };
    end else if (t3_l1_valid_q) begin
      l1_forward_q[0].way <= l1_wr_way_i;
    end

    if (|cond) begin
      t3_t0_row_q <= row;
      t3_t0_mask_q <= cond;
      t3_t0_ctr_q <= new_ctr;
      t0_forward_q <= {
        t0_forward_q[TRAIN_FWD_DEPTH-2:0], t0_forward_t'{row: row, mask: cond, ctr: new_ctr}
      };
    end
  end

  // Write the tables in T3
  assign l0_wr_valid_o     = t3_l1_valid_q;
  assign l0_wr_entry_o     = t3_l0_entry_q;
  assign l1_wr_valid_o     = t3_l1_valid_q;
  assign l1_wr_set_o       = t3_set_q;
  assign l1_wr_line_o      = t3_line_q;
  assign l1_wr_way_known_o = t3_way_known_q;
  assign l1_wr_way_o       = t3_way_q;
  assign t0_wr_valid_o     = t3_t0_valid_q;
  assign t0_wr_row_o       = t3_t0_row_q;
  assign t0_wr_mask_o      = t3_t0_mask_q;
  assign t0_wr_ctr_o       = t3_t0_ctr_q;
  assign ras_commit_o      = t3_ras_commit_q;
  assign ras_commit_op_o   = t3_ras_op_q;

  `DIF_ASSERT(RetireFollowsCommit_A, retire_valid_i == t2_valid_q, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(CommitInSweep_A, commit_fire_i && sweep_busy_q, clk_i, rst_ni)
  `DIF_ASSERT(SlotOrder_A, branch[1] |-> found[1].offset > found[0].offset, clk_i, rst_ni)
  `DIF_ASSERT(HeldSlotOrder_A, &loop_slot_end |->
              retire_i.slots[1].offset > retire_i.slots[0].offset, clk_i, rst_ni)
  `DIF_ASSERT(WritesTogether_A, t3_t0_valid_q |-> t3_l1_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(OneOwnedTarget_A, $onehot0(itt_owned), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(RasCommitKnown_A, {t3_ras_commit_q, t3_ras_op_q}, clk_i, rst_ni)

endmodule
