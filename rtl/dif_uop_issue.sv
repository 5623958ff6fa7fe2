// Micro-op cache issue (F3)

`include "dif_assert.svh"

module dif_uop_issue
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    // F2 block as F3 loads it
    input logic        resp_load_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_resp_t resp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // F3 block and its final prediction, of which the bytes serve predecode
    input logic        f3_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_resp_t f3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        f3_carry_in_i,
    input ftq_final_t  final_rd_i,

    // Decode path state: nothing in it, and an entry older than the waiting cached block
    input  logic                 path_empty_i,
    input  logic                 path_older_i,
    output logic                 wait_valid_o,
    output logic [FTQ_IDX_W-1:0] wait_idx_o,

    // Predecode hand-off
    output logic                hit_o,
    output logic                hit_leave_o,
    output logic                hit_carry_o,
    output logic [PARCEL_W-1:0] hit_carry_parcel_o,
    output logic [ VADDR_W-1:0] hit_target_o,

    // Micro-op queue
    output logic                     queue_valid_o,
    output logic                     queue_drop_o,
    output logic [UOPQ_IN_LANES-1:0] queue_mask_o,
    output uop_t [UOPQ_IN_LANES-1:0] queue_uops_o,
    output logic [   UC_COUNT_W-1:0] queue_count_o,
    input  logic                     queue_ready_i,

    // Training data and correction of a cached block
    output logic                         pd_info_valid_o,
    output logic         [FTQ_IDX_W-1:0] pd_info_idx_o,
    output pd_info_t                     pd_info_o,
    output logic                         pd_redirect_valid_o,
    output pd_redirect_t                 pd_redirect_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  uc_hit_t     rec;
  /* verilator lint_on UNUSEDSIGNAL */
  block_pred_t pred;
  logic        final_pred;

  assign rec        = f3_i.uc;
  assign pred       = final_rd_i.pred;
  assign final_pred = f3_valid_i && final_rd_i.valid && final_rd_i.final_pred;

  // Decode the stored transfers in F2, which leaves F3 only the compares
  logic     [UC_BLOCK_UOPS-1:0][VADDR_W-1:0] lane_target;
  logic     [UC_BLOCK_UOPS-1:0][VADDR_W-1:0] lane_target_q;
  logic     [      PARCELS-1:0][        2:0] stored_kind_d;
  logic     [      PARCELS-1:0]              stored_rvc_d;
  br_kind_e [      PARCELS-1:0]              stored_kind_q;
  logic     [      PARCELS-1:0][VADDR_W-1:0] stored_target;
  logic     [      PARCELS-1:0]              stored_rvc_q;

  // Add the start, immediate and parcel offset of a lane as one carry-save row pair and a
  // carry-select sum of 8-bit groups, because the record reaches F2 late and a rippled sum of three
  // rows left too little of the cycle.
  localparam int unsigned ADD_GROUP_W = 8;
  localparam int unsigned ADD_GROUPS = VADDR_W / ADD_GROUP_W;

  function automatic logic [VADDR_W-1:0] add_three(logic [VADDR_W-1:0] a, logic [VADDR_W-1:0] b,
                                                   logic [VADDR_W-1:0] c);
    logic [  VADDR_W-1:0] half;
    logic [  VADDR_W-1:0] carry;
    logic [  VADDR_W-1:0] sum;
    logic [ADD_GROUP_W:0] low;
    logic [ADD_GROUP_W:0] high;
    logic                 carry_in;
    half     = a ^ b ^ c;
    carry    = ((a & b) | (a & c) | (b & c)) << 1;
    carry_in = 1'b0;
    for (int g = 0; g < ADD_GROUPS; g++) begin
      low = {1'b0, half[g*ADD_GROUP_W+:ADD_GROUP_W]} + {1'b0, carry[g*ADD_GROUP_W+:ADD_GROUP_W]};
      high = {1'b0, half[g*ADD_GROUP_W+:ADD_GROUP_W]} + {1'b0, carry[g*ADD_GROUP_W+:ADD_GROUP_W]} +
          (ADD_GROUP_W + 1)'(1);
      sum[g*ADD_GROUP_W+:ADD_GROUP_W] = carry_in ? high[ADD_GROUP_W-1:0] : low[ADD_GROUP_W-1:0];
      carry_in = carry_in ? high[ADD_GROUP_W] : low[ADD_GROUP_W];
    end
    return sum;
  endfunction

  function automatic logic lane_ends(logic [UC_COUNT_W-1:0] lane, logic [UC_COUNT_W-1:0] count,
                                     logic [OFFSET_W-1:0] offset, logic illegal,
                                     logic [OFFSET_W-1:0] parcel);
    return lane < count && offset == parcel && !illegal;
  endfunction

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    uc_uop_t stored;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    here;
    for (int k = 0; k < UC_BLOCK_UOPS; k++) begin
      stored = resp_i.uc.uops[k];
      lane_target[k] = add_three(resp_i.start, {{(VADDR_W - 32) {stored.imm[31]}}, stored.imm},
                                 VADDR_W'(2 * stored.offset) - (stored.rvc ? VADDR_W'(0) : VADDR_W'(2)));
    end
    for (int e = 0; e < PARCELS; e++) begin
      stored_kind_d[e] = '0;
      stored_rvc_d[e]  = 1'b0;
      for (int k = 0; k < UC_BLOCK_UOPS; k++) begin
        stored = resp_i.uc.uops[k];
        here = lane_ends(UC_COUNT_W'(k), resp_i.uc.count, stored.offset, stored.illegal,
                         OFFSET_W'(e));
        stored_kind_d[e] = stored_kind_d[e] | (here ? stored.br_kind : '0);
        stored_rvc_d[e] = stored_rvc_d[e] | (here && stored.rvc);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_target_q <= '0;
      stored_kind_q <= {PARCELS{BR_NONE}};
      stored_rvc_q  <= '0;
    end else if (resp_load_i) begin
      lane_target_q <= lane_target;
      for (int e = 0; e < PARCELS; e++) stored_kind_q[e] <= br_kind_e'(stored_kind_d[e]);
      stored_rvc_q <= stored_rvc_d;
    end
  end

  // Place the lane targets at their parcels in F3, from the record that F3 loaded with them. This
  // keeps the target adders alone in F2, and F3 has time to spare before the final read arrives.
  always_comb begin
    for (int e = 0; e < PARCELS; e++) begin
      stored_target[e] = '0;
      for (int k = 0; k < UC_BLOCK_UOPS; k++) begin
        if (lane_ends(UC_COUNT_W'(k), rec.count, rec.uops[k].offset, rec.uops[k].illegal,
                      OFFSET_W'(e))) begin
          stored_target[e] = stored_target[e] | lane_target_q[k];
        end
      end
    end
  end

  // Check the final prediction against the lines by the predecode rule
  logic        [PARCELS-1:0] in_lines;
  logic                      stored_error;
  block_pred_t               stored_corr;

  always_comb begin
    for (int e = 0; e < PARCELS; e++) in_lines[e] = OFFSET_W'(e) <= rec.end_offset;
  end

  dif_pd_correct u_correct (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (final_pred && rec.hit),
      .start_i     (f3_i.start),
      .pred_i      (pred),
      .end_kind_i  (stored_kind_q),
      .end_target_i(stored_target),
      .end_rvc_i   (stored_rvc_q),
      .checked_i   (in_lines),
      .correct_o   (stored_error),
      .corr_o      (stored_corr)
  );

  // Mark the first block loaded after a flush with all set
  logic first_due_q;
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_due_q <= 1'b1;
      first_q     <= 1'b0;
    end else begin
      if (flush_i.valid) begin
        first_due_q <= flush_i.all;
      end else if (resp_load_i) begin
        first_due_q <= 1'b0;
      end
      if (resp_load_i) begin
        first_q <= first_due_q && !flush_i.valid;
      end
    end
  end

  // Send a hit that has its bytes and needs a correction through predecode, so that the
  // correction reaches the prediction side before its micro-ops reach the bus. The first block
  // after a back-end redirect is corrected from its lines instead, as an early hit is, when the
  // lines cover the corrected end, because the redirect cost counts its micro-ops from F3.
  block_pred_t                checked_pred;
  logic        [OFFSET_W-1:0] checked_end;
  logic                       fits;
  logic                       used;
  logic                       forced;
  logic                       early_form;

  // Take the checked prediction from the correction alone, which keeps its error flag and the
  // target compare behind it off the data. The correction returns the prediction unchanged when
  // it finds no error.
  assign checked_pred = stored_corr;
  assign checked_end  = stored_corr.end_offset;
  assign fits         = rec.covered[checked_end];
  assign early_form = !f3_i.parcels_valid ||
      (first_q && rec.carry_in == f3_carry_in_i && stored_error && fits);
  assign used = rec.hit && rec.carry_in == f3_carry_in_i && fits && !(stored_error && !early_form);
  assign hit_o = rec.hit && (used || early_form);
  assign forced = hit_o && (stored_error || !used);

  // Tabulate, for each end the correction can give, the first stored jump after it and the end
  // of the cut. The F3 registers settle long before the final read, which then only selects a row.
  logic [PARCELS-1:0][      PARCELS-1:0] after_onehot;
  logic [PARCELS-1:0]                    after_valid;
  logic [PARCELS-1:0][     OFFSET_W-1:0] after_offset;
  logic [PARCELS-1:0][     OFFSET_W-1:0] cut_end;
  logic [PARCELS-1:0][      PARCELS-1:0] cut_mask;
  logic [PARCELS-1:0][UOPQ_IN_LANES-1:0] cut_lanes;
  logic [PARCELS-1:0]                    carry_fit;
  logic [PARCELS-1:0]                    carry_cut;

  always_comb begin
    logic [PARCELS-1:0] after_hit;
    for (int p = 0; p < PARCELS; p++) begin
      for (int e = 0; e < PARCELS; e++) begin
        after_hit[e] = e > p && (stored_kind_q[e] == BR_JUMP || stored_kind_q[e] == BR_CALL);
      end
      after_onehot[p] = after_hit & (~after_hit + PARCELS'(1));
      after_valid[p]  = |after_hit;
      after_offset[p] = '0;
      for (int e = 0; e < PARCELS; e++) begin
        if (after_onehot[p][e]) after_offset[p] = after_offset[p] | OFFSET_W'(e);
      end
      cut_end[p] = rec.covered[p] ? OFFSET_W'(p) : after_valid[p] ? after_offset[p] : rec.end_offset;
      carry_fit[p] = rec.covered[p] && OFFSET_W'(p) == rec.end_offset && rec.carry_out.valid;
      carry_cut[p] = !rec.covered[p] && !after_valid[p] && rec.carry_out.valid;
      for (int e = 0; e < PARCELS; e++) cut_mask[p][e] = OFFSET_W'(e) <= cut_end[p];
      for (int k = 0; k < UOPQ_IN_LANES; k++) begin
        cut_lanes[p][k] = UC_COUNT_W'(k) < rec.count && rec.uops[k].offset <= cut_end[p];
      end
    end
  end

  // Find the first stored jump past the corrected end
  logic       [PARCELS-1:0] jump_first;
  logic                     jump_valid;
  slot_pred_t               jump_slot;
  logic       [VADDR_W-1:0] jump_target;

  always_comb begin
    jump_first  = after_onehot[checked_end];
    jump_valid  = after_valid[checked_end];
    jump_slot   = '0;
    jump_target = '0;
    for (int e = 0; e < PARCELS; e++) begin
      if (jump_first[e]) begin
        jump_slot.kind = stored_kind_q[e];
        jump_slot.rvc  = jump_slot.rvc | stored_rvc_q[e];
        jump_target    = jump_target | stored_target[e];
      end
    end
    jump_slot.offset = after_offset[checked_end];
    jump_slot.valid  = jump_valid;
    jump_slot.taken  = jump_valid;
  end

  // Cut a hit without its bytes at the lines' end, or at the first jump within them,
  // when it does not end where a stored instruction ends
  block_pred_t corr;

  always_comb begin
    corr = checked_pred;
    if (!fits) begin
      corr.end_offset = rec.end_offset;
      corr.taken      = 1'b0;
      corr.target     = fall_through(f3_i.start, rec.end_offset);
      corr.btb_src    = SRC_PREDECODE;
      corr.tgt_src    = TGT_BTB;
      for (int s = 0; s < SLOTS; s++) begin
        if (!corr.slots[s].valid || corr.slots[s].taken || corr.slots[s].offset > rec.end_offset) begin
          corr.slots[s]   = '0;
          corr.dir_src[s] = DIR_NONE;
        end
      end
      if (!corr.slots[0].valid) begin
        corr.slots[0]   = corr.slots[1];
        corr.dir_src[0] = corr.dir_src[1];
        corr.slots[1]   = '0;
        corr.dir_src[1] = DIR_NONE;
      end
      if (jump_valid) begin
        corr.end_offset                   = jump_slot.offset;
        corr.taken                        = 1'b1;
        corr.target                       = jump_target;
        corr.slots[corr.slots[0].valid]   = jump_slot;
        corr.dir_src[corr.slots[0].valid] = DIR_NONE;
      end
    end
  end

  logic [OFFSET_W-1:0] end_offset;
  logic                taken;
  logic [ VADDR_W-1:0] target;

  assign end_offset = cut_end[checked_end];
  assign taken      = corr.taken;
  assign target     = corr.target;

  // Leave F3 straight into the queue when the decode path is empty, else
  // into the waiting register, which lets younger blocks pass into decode
  logic                        offer;
  logic                        drop;
  logic                        to_queue;
  logic                        to_wait;

  logic                        wait_q;
  logic    [    FTQ_IDX_W-1:0] wait_idx_q;
  logic    [      VADDR_W-1:0] wait_start_q;
  logic    [     OFFSET_W-1:0] wait_end_q;
  logic                        wait_taken_q;
  logic    [      VADDR_W-1:0] wait_target_q;
  logic    [   UC_COUNT_W-1:0] wait_count_q;
  uc_uop_t [UC_BLOCK_UOPS-1:0] wait_uops_q;
  logic                        wait_drop;
  logic                        wait_go;

  assign offer        = final_pred && hit_o && (!wait_q || wait_go);
  assign drop         = flush_drops(flush_i, ftq_head_i, f3_i.ftq_idx);
  assign to_queue     = offer && !wait_q && path_empty_i && queue_ready_i;
  assign to_wait      = offer && (wait_q || !path_empty_i);
  assign hit_leave_o  = to_queue || to_wait;

  assign wait_drop    = flush_drops(flush_i, ftq_head_i, wait_idx_q);
  assign wait_go      = wait_q && !path_older_i && queue_ready_i;
  assign wait_valid_o = wait_q;
  assign wait_idx_o   = wait_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= 1'b0;
      wait_idx_q    <= '0;
      wait_start_q  <= '0;
      wait_end_q    <= '0;
      wait_taken_q  <= 1'b0;
      wait_target_q <= '0;
      wait_count_q  <= '0;
      wait_uops_q   <= '0;
    end else begin
      if (wait_go || wait_drop) wait_q <= 1'b0;
      if (to_wait && !drop) begin
        wait_q        <= 1'b1;
        wait_idx_q    <= f3_i.ftq_idx;
        wait_start_q  <= f3_i.start;
        wait_end_q    <= end_offset;
        wait_taken_q  <= taken;
        wait_target_q <= target;
        wait_count_q  <= rec.count;
        wait_uops_q   <= rec.uops;
      end
    end
  end

  // Offer the waiting block, or the F3 block
  logic                        from_wait;
  logic    [    FTQ_IDX_W-1:0] src_idx;
  logic    [      VADDR_W-1:0] src_start;
  logic    [     OFFSET_W-1:0] src_end;
  logic                        src_taken;
  logic    [      VADDR_W-1:0] src_target;
  logic    [   UC_COUNT_W-1:0] src_count;
  uc_uop_t [UC_BLOCK_UOPS-1:0] src_uops;

  assign from_wait     = wait_q;
  assign src_idx       = from_wait ? wait_idx_q : f3_i.ftq_idx;
  assign src_start     = from_wait ? wait_start_q : f3_i.start;
  assign src_end       = from_wait ? wait_end_q : end_offset;
  assign src_taken     = from_wait ? wait_taken_q : taken;
  assign src_target    = from_wait ? wait_target_q : target;
  assign src_count     = from_wait ? wait_count_q : rec.count;
  assign src_uops      = from_wait ? wait_uops_q : rec.uops;
  assign queue_valid_o = from_wait ? !path_older_i : offer && path_empty_i;
  assign queue_drop_o  = from_wait ? wait_drop : drop;

  // Mask the stored micro-ops at the end and rebuild them
  logic [UOPQ_IN_LANES-1:0] wait_mask;
  logic [UOPQ_IN_LANES-1:0] mask;
  logic [UOPQ_IN_LANES-1:0] last;

  always_comb begin
    for (int k = 0; k < UOPQ_IN_LANES; k++) begin
      wait_mask[k] = UC_COUNT_W'(k) < wait_count_q && wait_uops_q[k].offset <= wait_end_q;
    end
    mask = from_wait ? wait_mask : cut_lanes[checked_end];
    for (int k = 0; k < UOPQ_IN_LANES; k++) begin
      last[k] = mask[k] && (k == UOPQ_IN_LANES - 1 || !mask[(k+1)%UOPQ_IN_LANES]);
    end
  end

  always_comb begin
    uc_uop_t stored;
    logic    ends;
    for (int k = 0; k < UOPQ_IN_LANES; k++) begin
      stored = src_uops[k];
      ends = src_taken && stored.offset == src_end;
      queue_uops_o[k] = '0;
      queue_uops_o[k].pc          = src_start + VADDR_W'(2 * stored.offset) -
                                    (stored.rvc ? VADDR_W'(0) : VADDR_W'(2));
      queue_uops_o[k].ftq_idx = src_idx;
      queue_uops_o[k].offset = stored.offset;
      queue_uops_o[k].block_last = last[k];
      queue_uops_o[k].rvc = stored.rvc;
      queue_uops_o[k].raw = stored.raw;
      queue_uops_o[k].pred_taken = ends;
      queue_uops_o[k].pred_target = ends ? src_target :
                                    src_start + VADDR_W'(2 * stored.offset) + VADDR_W'(2);
      if (stored.illegal) begin
        queue_uops_o[k].op         = OP_EXCEPTION;
        queue_uops_o[k].fu         = FU_NONE;
        queue_uops_o[k].br_kind    = BR_NONE;
        queue_uops_o[k].block_last = 1'b1;
        queue_uops_o[k].exc_valid  = 1'b1;
        queue_uops_o[k].exc_cause  = EXC_ILLEGAL;
        queue_uops_o[k].exc_tval   = XLEN'(stored.raw);
      end else begin
        queue_uops_o[k].op       = stored.op;
        queue_uops_o[k].fu       = stored.fu;
        queue_uops_o[k].rd_type  = stored.rd_type;
        queue_uops_o[k].rd       = stored.rd;
        queue_uops_o[k].rs1_type = stored.rs1_type;
        queue_uops_o[k].rs1      = stored.rs1;
        queue_uops_o[k].rs2_type = stored.rs2_type;
        queue_uops_o[k].rs2      = stored.rs2;
        queue_uops_o[k].rs3_type = stored.rs3_type;
        queue_uops_o[k].rs3      = stored.rs3;
        queue_uops_o[k].imm      = stored.imm;
        queue_uops_o[k].rm       = stored.rm;
        queue_uops_o[k].aq       = stored.aq;
        queue_uops_o[k].rl       = stored.rl;
        queue_uops_o[k].br_kind  = stored.br_kind;
      end
    end
  end

  assign queue_mask_o       = mask;
  assign queue_count_o      = src_count;

  // Hand a carried parcel to predecode
  assign hit_carry_o        = carry_fit[checked_end] && !checked_pred.taken || carry_cut[checked_end];
  assign hit_carry_parcel_o = rec.carry_out.parcel;
  assign hit_target_o       = target;

  // Cut the stored predecode information at the end
  logic     [PARCELS-1:0] end_mask;
  logic     [PARCELS-1:0] second_mask;
  pd_info_t               info;

  always_comb begin
    end_mask = cut_mask[checked_end];
    for (int e = 0; e < PARCELS; e++) begin
      second_mask[e] = OFFSET_W'(e) <= rec.pd_info.first[SLOTS-1].offset;
    end
    info          = rec.pd_info;
    info.inst_end = rec.pd_info.inst_end & end_mask;
    info.br_end   = rec.pd_info.br_end & end_mask;
    info.call_end = rec.pd_info.call_end & end_mask;
    info.ret_end  = rec.pd_info.ret_end & end_mask;
    for (int s = 0; s < SLOTS; s++) begin
      if (!end_mask[rec.pd_info.first[s].offset]) info.first[s] = '0;
    end
    info.more = info.first[SLOTS-1].valid && |(rec.pd_info.br_end & end_mask & ~second_mask);
  end

  // Write a block that goes straight to the queue at once, because its
  // micro-ops can reach the bus in this cycle. A waiting block writes one
  // cycle later, where it cannot meet the data of a decode-path block.
  logic                     info_valid_q;
  logic     [FTQ_IDX_W-1:0] info_idx_q;
  pd_info_t                 info_q;
  logic                     info_now;

  assign info_now = to_queue && !drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q <= 1'b0;
      info_idx_q   <= '0;
      info_q       <= '0;
    end else begin
      info_valid_q <= to_wait && !drop;
      if (to_wait) begin
        info_idx_q <= f3_i.ftq_idx;
        info_q     <= info;
      end
    end
  end

  assign pd_info_valid_o = info_now || (info_valid_q && !flush_drops(
      flush_i, ftq_head_i, info_idx_q
  ));
  // Select the data by the registered valid alone, because a direct write and a registered one
  // never meet and the final prediction must stay off the select
  assign pd_info_idx_o = info_valid_q ? info_idx_q : f3_i.ftq_idx;
  assign pd_info_o     = info_valid_q ? info_q : info;

  // Register the correction of a hit without its bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_redirect_valid_o <= 1'b0;
      pd_redirect_o       <= '0;
    end else begin
      pd_redirect_valid_o <= hit_leave_o && !drop && forced;
      if (hit_leave_o && !drop) begin
        pd_redirect_o.ftq_idx <= f3_i.ftq_idx;
        pd_redirect_o.pred    <= corr;
      end
    end
  end

  // Assertions
  `DIF_ASSERT(HitOnlyWhenFinal_A, hit_leave_o |-> final_rd_i.final_pred, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(HitInfoTwice_A, info_now && info_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(HitWaitHeld_A, wait_q && !wait_go && !wait_drop |=> wait_q && wait_idx_q == $past
                             (wait_idx_q), clk_i, rst_ni)
  `DIF_ASSERT(HitCountRange_A, f3_valid_i && rec.hit |-> rec.count <= UC_COUNT_W'(UC_BLOCK_UOPS),
              clk_i, rst_ni)
  `DIF_ASSERT(HitBareCarry_A,
              f3_valid_i && rec.hit && !f3_i.parcels_valid |-> rec.carry_in == f3_carry_in_i,
              clk_i, rst_ni)
  `DIF_ASSERT(HitMaskContiguous_A, ((mask + 1'b1) & mask) == '0, clk_i, rst_ni)
  `DIF_ASSERT(HitNotEmpty_A, queue_valid_o |-> mask[0], clk_i, rst_ni)
  `DIF_ASSERT(HitEndCovered_A, hit_leave_o |-> rec.covered[end_offset], clk_i, rst_ni)
  `DIF_ASSERT(HitTakenAtTransfer_A, hit_leave_o && taken |-> stored_kind_q[end_offset] != BR_NONE,
              clk_i, rst_ni)
  `DIF_ASSERT(HitUncorrected_A, f3_valid_i && !stored_error |-> stored_corr == pred, clk_i, rst_ni)
  `DIF_ASSERT(HitCarryRule_A, f3_valid_i |-> hit_carry_o == (!taken && end_offset == rec.end_offset &&
                                                           rec.carry_out.valid), clk_i, rst_ni)
  `DIF_ASSERT(HitCutEnd_A, f3_valid_i |-> end_offset == corr.end_offset, clk_i, rst_ni)
  `DIF_ASSERT(HitUsedAsPredicted_A, hit_leave_o && !forced |-> corr == pred, clk_i, rst_ni)
  `DIF_ASSERT(
      HitSlotsOrdered_A,
      pd_redirect_valid_o && pd_redirect_o.pred.slots[1].valid |-> pd_redirect_o.pred.slots[0].valid,
      clk_i, rst_ni)

endmodule
