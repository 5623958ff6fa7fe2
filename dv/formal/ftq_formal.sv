// FTQ ordering proof harness

module ftq_formal
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         alloc_valid_i,
    input logic                         alloc_restart_i,
    input logic        [VADDR_HI_W-1:0] alloc_start_hi_i,
    input block_pred_t                  alloc_pred_i,    input ckpt_t alloc_ckpt_i,
    input ras_op_e alloc_ras_op_i,
    input logic        [ FTQ_IDX_W-1:0] ckpt_rd_idx_i,

    input logic                        p2_write_i,
    input logic        [FTQ_IDX_W-1:0] p2_idx_i,
    input block_pred_t                 p2_pred_i,
    input pred_meta_t                  p2_meta_i,

    input logic                        p3_write_i,
    input logic        [FTQ_IDX_W-1:0] p3_idx_i,
    input block_pred_t                 p3_pred_i,

    input logic                 final_set_i,
    input logic [FTQ_IDX_W-1:0] final_idx_i,
    input pred_final_t          final_meta_i,

    input logic                        p4_write_i,
    input logic        [FTQ_IDX_W-1:0] p4_idx_i,
    input block_pred_t                 p4_pred_i,
    input logic                        p4_final_i,
    input pred_final_t                 p4_final_meta_i,

    input logic                       loop_write_i,
    input logic       [FTQ_IDX_W-1:0] loop_idx_i,
    input loop_ckpt_t                 loop_ckpt_i,
    input logic [FTQ_IDX_W-1:0] final_rd_idx_i,

    input logic                     pd_info_valid_i,
    input logic     [FTQ_IDX_W-1:0] pd_info_idx_i,
    input pd_info_t                 pd_info_i,
    input logic                     pd_info_cached_i,

    input logic        [FTQ_IDX_W-1:0] redirect_idx_i,
    input win_t                        win_i,
    input logic                        override_due_i,
    input logic        [FTQ_IDX_W-1:0] override_idx_i,
    input redirect_t                   redirect_i,    input block_pred_t pd_pred_i,

    input logic ras_op_write_i,
    input logic [FTQ_IDX_W-1:0] ras_op_idx_i,
    input ras_op_e ras_op_i,

    input logic                 commit_valid_i,
    input logic [FTQ_IDX_W-1:0] commit_idx_i,

    input logic fetch_req_ready_i,
    input logic prefetch_req_ready_i
);

  localparam int unsigned CountW = FTQ_IDX_W + 1;
  localparam logic [CountW-1:0] Entries = CountW'(FTQ_ENTRIES);

  // Design under proof
  logic                          alloc_ready;
  logic        [  FTQ_IDX_W-1:0] alloc_idx;
  ckpt_t                         ckpt_rd;
  loop_ckpt_t                    loop_ckpt_rd;
  ftq_final_t                    final_rd;  logic redirect_ready;
  ras_op_e redirect_ras_op;
  logic        [     CountW-1:0] keep;
  logic                          commit_fire;
  logic                          commit_cached;
  logic                          retire_valid;
  ftq_retire_t                   retire;
  logic                          fetch_req_valid;
  fetch_req_t                    fetch_req;
  logic                          prefetch_req_valid;
  fetch_req_t                    prefetch_req;
  logic        [  FTQ_IDX_W-1:0] head;
  logic        [     CountW-1:0] count;
  logic        [FTQ_ENTRIES-1:0] held;

  dif_ftq u_ftq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_restart_i     (alloc_restart_i),
      .alloc_start_hi_i    (alloc_start_hi_i),
      .alloc_pred_i        (alloc_pred_i),
      .alloc_ckpt_i        (alloc_ckpt_i),
      .alloc_ras_op_i      (alloc_ras_op_i),
      .ckpt_rd_idx_i       (ckpt_rd_idx_i),
      .ckpt_rd_o           (ckpt_rd),
      .alloc_ready_o       (alloc_ready),
      .alloc_idx_o         (alloc_idx),
      .p2_write_i          (p2_write_i),
      .p2_idx_i            (p2_idx_i),
      .p2_pred_i           (p2_pred_i),
      .p2_meta_i           (p2_meta_i),
      .p3_write_i          (p3_write_i),
      .p3_idx_i            (p3_idx_i),
      .p3_pred_i           (p3_pred_i),
      .final_set_i         (final_set_i),
      .final_idx_i         (final_idx_i),
      .final_meta_i        (final_meta_i),
      .p4_write_i          (p4_write_i),
      .p4_idx_i            (p4_idx_i),
      .p4_pred_i           (p4_pred_i),
      .p4_final_i          (p4_final_i),
      .p4_final_meta_i     (p4_final_meta_i),
      .loop_write_i        (loop_write_i),
      .loop_idx_i          (loop_idx_i),
      .loop_ckpt_i         (loop_ckpt_i),
      .loop_ckpt_rd_o      (loop_ckpt_rd),
      .final_rd_idx_i      (final_rd_idx_i),
      .final_rd_o          (final_rd),
      .pd_info_valid_i     (pd_info_valid_i),
      .pd_info_idx_i       (pd_info_idx_i),
      .pd_info_i           (pd_info_i),
      .pd_info_cached_i    (pd_info_cached_i),
      .redirect_idx_i      (redirect_idx_i),
      .redirect_ready_o    (redirect_ready),
      .redirect_ras_op_o   (redirect_ras_op),
      .win_i               (win_i),
      .override_due_i      (override_due_i),
      .override_idx_i      (override_idx_i),
      .redirect_i          (redirect_i),
      .pd_pred_i           (pd_pred_i),
      .keep_o              (keep),
      .ras_op_write_i      (ras_op_write_i),
      .ras_op_idx_i        (ras_op_idx_i),
      .ras_op_i            (ras_op_i),
      .commit_valid_i      (commit_valid_i),
      .commit_idx_i        (commit_idx_i),
      .commit_fire_o       (commit_fire),
      .commit_cached_o     (commit_cached),
      .retire_valid_o      (retire_valid),
      .retire_o            (retire),
      .fetch_req_valid_o   (fetch_req_valid),
      .fetch_req_ready_i   (fetch_req_ready_i),
      .fetch_req_o         (fetch_req),
      .prefetch_req_valid_o(prefetch_req_valid),
      .prefetch_req_ready_i(prefetch_req_ready_i),
      .prefetch_req_o      (prefetch_req),
      .head_o              (head),
      .count_o             (count),
      .held_o              (held)
  );

  // Ring arithmetic of the shadow, kept apart from the package's
  function automatic logic [FTQ_IDX_W-1:0] ring_next(logic [FTQ_IDX_W-1:0] index);
    return (CountW'(index) == Entries - 1'b1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [FTQ_IDX_W-1:0] ring_prev(logic [FTQ_IDX_W-1:0] index);
    return (index == '0) ? FTQ_IDX_W'(FTQ_ENTRIES - 1) : index - 1'b1;
  endfunction

  function automatic logic [CountW-1:0] ring_distance(logic [FTQ_IDX_W-1:0] from,
                                                      logic [FTQ_IDX_W-1:0] to);
    return (to >= from) ? CountW'(to) - CountW'(from) : CountW'(to) + Entries - CountW'(from);
  endfunction

  function automatic logic [FTQ_IDX_W-1:0] ring_add(logic [FTQ_IDX_W-1:0] index,
                                                    logic [CountW-1:0] distance);
    logic [CountW:0] sum;
    sum = (CountW + 1)'(index) + (CountW + 1)'(distance);
    if (sum >= (CountW + 1)'(FTQ_ENTRIES)) sum = sum - (CountW + 1)'(FTQ_ENTRIES);
    return sum[FTQ_IDX_W-1:0];
  endfunction

  function automatic logic in_range(logic [FTQ_IDX_W-1:0] index);
    return CountW'(index) < Entries;
  endfunction

  // Shadow of the queue, one held bit per entry and the oldest entry
  logic [FTQ_ENTRIES-1:0] shadow_held_q;
  logic [FTQ_ENTRIES-1:0] shadow_held_d;
  logic [  FTQ_IDX_W-1:0] shadow_head_q;
  logic [  FTQ_IDX_W-1:0] shadow_head_d;
  logic [     CountW-1:0] shadow_count;
  logic [  FTQ_IDX_W-1:0] shadow_tail;
  logic [  FTQ_IDX_W-1:0] shadow_youngest;

  always_comb begin
    shadow_count = '0;
    for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
      shadow_count = shadow_count + CountW'(shadow_held_q[entry]);
    end
  end

  assign shadow_tail     = ring_add(shadow_head_q, shadow_count);
  assign shadow_youngest = ring_prev(shadow_tail);

  // Allocation, commit and cut
  logic                               spec_ready;
  logic                               allocate;
  logic                               commit;
  logic                               cut;
  logic                               override_cut;
  logic                               keeps_named;
  logic                               cut_before;
  logic [     CountW-1:0]             winner_age;
  logic [     CountW-1:0]             spec_keep;
  logic [     CountW-1:0]             alloc_count;
  logic [  FTQ_IDX_W-1:0]             alloc_tail;
  logic [FTQ_ENTRIES-1:0]             committed;
  logic [FTQ_ENTRIES-1:0]             flushed;
  logic [FTQ_ENTRIES-1:0]             kept;
  logic [FTQ_ENTRIES-1:0][CountW-1:0] entry_age;

  assign commit = commit_valid_i && (shadow_count != '0) && (commit_idx_i == shadow_head_q);
  assign cut = win_i.valid && (shadow_count != '0) &&
               ((win_i.src == RSRC_BACKEND) || (win_i.src == RSRC_PREDECODE) ||
                (win_i.src == RSRC_P2) || (win_i.src == RSRC_P3) || (win_i.src == RSRC_P4));
  assign override_cut = cut && ((win_i.src == RSRC_P2) || (win_i.src == RSRC_P3) ||
                                (win_i.src == RSRC_P4));
  assign keeps_named = (redirect_i.cause == CAUSE_MISPREDICT) ||
                       (redirect_i.cause == CAUSE_FENCE_I) ||
                       (redirect_i.cause == CAUSE_SFENCE_VMA);
  assign cut_before = cut && (win_i.src == RSRC_BACKEND) && !keeps_named &&
                      (redirect_i.offset == '0);
  assign winner_age = ring_distance(shadow_head_q, win_i.ftq_idx);
  assign spec_keep = cut ? winner_age + CountW'(!cut_before) : shadow_count;

  // An override lets P1's block in after its cut, every other winner cancels it
  assign alloc_count = override_cut ? spec_keep : shadow_count;
  assign alloc_tail = ring_add(shadow_head_q, alloc_count);
  assign spec_ready = alloc_restart_i ? (alloc_count < Entries) : (alloc_count < Entries - 1'b1);
  assign allocate = alloc_valid_i && spec_ready && (!win_i.valid || override_cut);

  // Free the head on a commit, and everything younger than the winner on a cut
  always_comb begin
    for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
      entry_age[entry] = ring_distance(shadow_head_q, FTQ_IDX_W'(entry));
      committed[entry] = commit && (shadow_head_q == FTQ_IDX_W'(entry));
      flushed[entry] = cut && shadow_held_q[entry] && !committed[entry] &&
                       ((entry_age[entry] > winner_age) ||
                        (cut_before && (win_i.ftq_idx == FTQ_IDX_W'(entry))));
    end
    kept = shadow_held_q & ~flushed;
    shadow_held_d = shadow_held_q & ~committed & ~flushed;
    if (allocate) shadow_held_d[alloc_tail] = 1'b1;
    shadow_head_d = commit ? ring_next(shadow_head_q) : shadow_head_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_held_q <= '0;
      shadow_head_q <= '0;
    end else begin
      shadow_held_q <= shadow_held_d;
      shadow_head_q <= shadow_head_d;
    end
  end

  // Count the ends of every entry since its allocation
  logic [FTQ_ENTRIES-1:0]      used_q;
  logic [FTQ_ENTRIES-1:0][1:0] ends_q;
  logic [FTQ_ENTRIES-1:0][2:0] ends_now;
  logic [FTQ_ENTRIES-1:0]      design_committed;

  always_comb begin
    for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
      design_committed[entry] = commit_fire && (commit_idx_i == FTQ_IDX_W'(entry));
      ends_now[entry] = 3'(ends_q[entry]) + 3'(design_committed[entry]) + 3'(flushed[entry]);
    end
  end

  // A block that an override frees and P1's block that takes its entry meet in one cycle,
  // so the old block's end is checked there before the count restarts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      ends_q <= '0;
    end else begin
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) begin
        if (allocate && (alloc_tail == FTQ_IDX_W'(entry))) begin
          used_q[entry] <= 1'b1;
          ends_q[entry] <= '0;
        end else begin
          ends_q[entry] <= (ends_now[entry] > 3'd3) ? 2'd3 : ends_now[entry][1:0];
        end
      end
    end
  end

  // Remember the commit for its retirement
  logic commit_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_fire_q <= 1'b0;
    end else begin
      commit_fire_q <= commit_fire;
    end
  end

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Back-end and prediction-side obligations
  always_comb begin
    if (!started_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
    if (win_i.valid) begin
      KnownSource_M :
      assume ((win_i.src == RSRC_BACKEND) || (win_i.src == RSRC_PREDECODE) ||
              (win_i.src == RSRC_P2) || (win_i.src == RSRC_P3) || (win_i.src == RSRC_P4) ||
              (win_i.src == RSRC_RESET));
    end
    if (cut) begin
      WinnerHeld_M : assume (in_range(win_i.ftq_idx) && shadow_held_q[win_i.ftq_idx]);
    end
    // Follow the winner with the due override, which a back-end win may meet
    if (!(win_i.valid && (win_i.src == RSRC_BACKEND))) begin
      OverrideDue_M :
      assume (override_due_i == (win_i.valid && ((win_i.src == RSRC_P2) ||
                                                 (win_i.src == RSRC_P3) ||
                                                 (win_i.src == RSRC_P4))));
    end
    if (override_due_i && !(win_i.valid && (win_i.src == RSRC_BACKEND))) begin
      OverrideDueIdx_M : assume (override_idx_i == win_i.ftq_idx);
    end
    if (override_due_i) begin
      OverrideHeld_M : assume (in_range(override_idx_i) && shadow_held_q[override_idx_i]);
    end
    if (cut && (win_i.src == RSRC_BACKEND)) begin
      KnownCause_M : assume (redirect_i.cause <= CAUSE_SFENCE_VMA);
    end
    if (win_i.valid && (win_i.src == RSRC_P2)) begin
      OverrideYoungest_M :
      assume ((shadow_count != '0) &&
              ((win_i.ftq_idx == shadow_youngest) ||
               ((shadow_count > 1) && (win_i.ftq_idx == ring_prev(
          shadow_youngest
      )))));
    end
    if (win_i.valid && (win_i.src == RSRC_P3)) begin
      Override3Young_M :
      assume ((shadow_count != '0) &&
              (ring_distance(win_i.ftq_idx, shadow_youngest) < CountW'(3)) &&
              (ring_distance(win_i.ftq_idx, shadow_youngest) < shadow_count));
    end
    if (win_i.valid && (win_i.src == RSRC_P4)) begin
      Override4Young_M :
      assume ((shadow_count != '0) &&
              (ring_distance(win_i.ftq_idx, shadow_youngest) < CountW'(4)) &&
              (ring_distance(win_i.ftq_idx, shadow_youngest) < shadow_count));
    end
  end

  // Ordering and ownership
  always_comb begin
    if (rst_ni) begin
      HeadInRange_A : assert (in_range(shadow_head_q));
      HeldMatches_A : assert (held == shadow_held_q);
      CountMatches_A : assert (count == shadow_count);
      HeadMatches_A : assert (head == shadow_head_q);
      // A back-end win that meets a due override allocates nothing, so its
      // allocation outputs are free
      if (!(win_i.valid && (win_i.src == RSRC_BACKEND) && override_due_i)) begin
        AllocAtTail_A : assert (alloc_idx == alloc_tail);
        AllocReady_A : assert (alloc_ready == spec_ready);
      end
      RedirectReady_A :
      assert (redirect_ready == !((shadow_count == Entries) &&
                                  (redirect_idx_i == shadow_youngest)));
      CommitFire_A : assert (commit_fire == commit);
      KeepMatches_A : assert (keep == spec_keep);
      RetireOnce_A : assert (retire_valid == commit_fire_q);
      if (alloc_valid_i && alloc_ready && (!win_i.valid || override_cut)) begin
        AllocFree_A : assert (!kept[alloc_idx] && (!held[alloc_idx] || flushed[alloc_idx]));
      end
      if (commit_fire) begin
        CommitOldest_A :
        assert ((shadow_count != '0) && (commit_idx_i == shadow_head_q) &&
                shadow_held_q[commit_idx_i]);
        CommitNotFlushed_A : assert (!flushed[commit_idx_i]);
      end
      if (commit_valid_i && (shadow_count != '0) && (commit_idx_i == shadow_head_q)) begin
        CommitProgress_A : assert (commit_fire);
      end
    end
  end

  // Every entry ends exactly once, and the held entries run in ring order from the head
  for (genvar entry = 0; entry < FTQ_ENTRIES; entry++) begin : gen_entry
    always_comb begin
      if (rst_ni) begin
        AtMostOnce_A : assert (ends_now[entry] <= 3'd1);
        if (shadow_held_q[entry]) begin
          HeldNotEnded_A : assert (ends_q[entry] == 2'd0);
        end
        if (used_q[entry] && !shadow_held_q[entry]) begin
          FreedOnce_A : assert (ends_q[entry] == 2'd1);
        end
        if (allocate && (alloc_tail == FTQ_IDX_W'(entry)) && shadow_held_q[entry]) begin
          ReuseOnce_A : assert (ends_now[entry] == 3'd1);
        end
        Contiguous_A : assert (shadow_held_q[entry] == (entry_age[entry] < shadow_count));
      end
    end
  end

  // Reach the cases that make the proof meaningful
  always_comb begin
    if (rst_ni) begin
      Full_C : cover (count == Entries);
      SpareTaken_C :
      cover (alloc_valid_i && alloc_restart_i && alloc_ready && !win_i.valid &&
                            (count == Entries - 1'b1));
      HeadWraps_C : cover (commit_fire && (CountW'(head) == Entries - 1'b1) && (count > 1));
      CutAndCommitHead_C : cover (commit_fire && cut_before && (win_i.ftq_idx == head));
      CutYoungerThanHead_C : cover (cut && (winner_age > 0) && (shadow_count == Entries));
      OverrideReuse_C : cover (allocate && override_cut && flushed[alloc_tail]);
      OverrideFull_C : cover (allocate && override_cut && (shadow_count == Entries));
      OverrideCommit_C : cover (allocate && override_cut && commit && (winner_age == '0));
      Override3FreesTwo_C :
      cover (allocate && override_cut && (win_i.src == RSRC_P3) &&
                        (ring_distance(win_i.ftq_idx, shadow_youngest) == CountW'(2)));
      Override4FreesThree_C :
      cover (allocate && override_cut && (win_i.src == RSRC_P4) &&
                        (ring_distance(win_i.ftq_idx, shadow_youngest) == CountW'(3)));
    end
  end

endmodule
