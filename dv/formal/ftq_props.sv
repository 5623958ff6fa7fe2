// FTQ ordering properties

`include "dif_assert.svh"

module ftq_props
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        alloc_valid_i,
    input logic                        alloc_restart_i,
    input logic                        alloc_ready_o,
    input logic      [  FTQ_IDX_W-1:0] alloc_idx_o,
    input logic      [  FTQ_IDX_W-1:0] redirect_idx_i,
    input logic                        redirect_ready_o,
    input win_t                        win_i,
    input logic                        override_due_i,
    input redirect_t                   redirect_i,
    input logic      [    FTQ_IDX_W:0] keep_o,
    input logic                        commit_valid_i,
    input logic      [  FTQ_IDX_W-1:0] commit_idx_i,
    input logic                        commit_fire_o,
    input logic                        retire_valid_o,
    input logic      [  FTQ_IDX_W-1:0] head_o,
    input logic      [    FTQ_IDX_W:0] count_o,
    input logic      [FTQ_ENTRIES-1:0] held_o
);

  localparam int unsigned CountW = FTQ_IDX_W + 1;
  localparam logic [CountW-1:0] Entries = CountW'(FTQ_ENTRIES);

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
      design_committed[entry] = commit_fire_o && (commit_idx_i == FTQ_IDX_W'(entry));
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

  // Back-end and prediction-side obligations
  KnownSource_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    win_i.valid |-> (win_i.src inside {RSRC_BACKEND, RSRC_PREDECODE, RSRC_P2, RSRC_P3, RSRC_P4,
                                       RSRC_RESET}))
  else $error("%m: KnownSource_M");

  WinnerHeld_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni) cut |-> in_range(
      win_i.ftq_idx
  ) && shadow_held_q[win_i.ftq_idx])
  else $error("%m: WinnerHeld_M");

  KnownCause_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    cut && (win_i.src == RSRC_BACKEND) |-> redirect_i.cause <= CAUSE_SFENCE_VMA)
  else $error("%m: KnownCause_M");

  OverrideYoungest_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    win_i.valid && (win_i.src == RSRC_P2) |-> (shadow_count != '0) &&
      ((win_i.ftq_idx == shadow_youngest) ||
       ((shadow_count > 1) && (win_i.ftq_idx == ring_prev(
      shadow_youngest
  )))))
  else $error("%m: OverrideYoungest_M");

  Override3Young_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    win_i.valid && (win_i.src == RSRC_P3) |-> (shadow_count != '0) &&
      (ring_distance(win_i.ftq_idx, shadow_youngest) < CountW'(3)) &&
      (ring_distance(win_i.ftq_idx, shadow_youngest) < shadow_count))
  else $error("%m: Override3Young_M");

  Override4Young_M :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    win_i.valid && (win_i.src == RSRC_P4) |-> (shadow_count != '0) &&
      (ring_distance(win_i.ftq_idx, shadow_youngest) < CountW'(4)) &&
      (ring_distance(win_i.ftq_idx, shadow_youngest) < shadow_count))
  else $error("%m: Override4Young_M");

  // Ordering and ownership
  `DIF_ASSERT(HeadInRange_A, in_range(shadow_head_q), clk_i, rst_ni)
  `DIF_ASSERT(HeldMatches_A, held_o == shadow_held_q, clk_i, rst_ni)
  `DIF_ASSERT(CountMatches_A, count_o == shadow_count, clk_i, rst_ni)
  `DIF_ASSERT(HeadMatches_A, head_o == shadow_head_q, clk_i, rst_ni)
  // Leave the allocation outputs free where a back-end win meets a pending
  // override, because that win allocates nothing
  logic free_alloc;

  assign free_alloc = win_i.valid && (win_i.src == RSRC_BACKEND) && override_due_i;

  `DIF_ASSERT(AllocAtTail_A, !free_alloc |-> alloc_idx_o == alloc_tail, clk_i, rst_ni)
  `DIF_ASSERT(AllocReady_A, !free_alloc |-> alloc_ready_o == spec_ready, clk_i, rst_ni)
  `DIF_ASSERT(
      RedirectReady_A,
      redirect_ready_o == !((shadow_count == Entries) && (redirect_idx_i == shadow_youngest)),
      clk_i, rst_ni)
  `DIF_ASSERT(CommitFire_A, commit_fire_o == commit, clk_i, rst_ni)
  `DIF_ASSERT(KeepMatches_A, keep_o == spec_keep, clk_i, rst_ni)
  `DIF_ASSERT(RetireOnce_A, retire_valid_o == $past(commit_fire_o), clk_i, rst_ni)
  `DIF_ASSERT(
      AllocFree_A,
      alloc_valid_i && alloc_ready_o && (!win_i.valid || override_cut) |-> !kept[alloc_idx_o] && (!held_o[alloc_idx_o] || flushed[alloc_idx_o]),
      clk_i, rst_ni)
  `DIF_ASSERT(
      CommitOldest_A,
      commit_fire_o |-> (shadow_count != '0) && (commit_idx_i == shadow_head_q) && shadow_held_q[commit_idx_i],
      clk_i, rst_ni)
  `DIF_ASSERT(CommitNotFlushed_A, commit_fire_o |-> !flushed[commit_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(
      CommitProgress_A,
      commit_valid_i && (shadow_count != '0) && (commit_idx_i == shadow_head_q) |-> commit_fire_o,
      clk_i, rst_ni)

  // Every entry ends exactly once, and the held entries run in ring order from the head
  for (genvar entry = 0; entry < FTQ_ENTRIES; entry++) begin : gen_entry
    `DIF_ASSERT(AtMostOnce_A, ends_now[entry] <= 3'd1, clk_i, rst_ni)
    `DIF_ASSERT(HeldNotEnded_A, shadow_held_q[entry] |-> ends_q[entry] == 2'd0, clk_i, rst_ni)
    `DIF_ASSERT(FreedOnce_A, used_q[entry] && !shadow_held_q[entry] |-> ends_q[entry] == 2'd1,
                clk_i, rst_ni)
    `DIF_ASSERT(ReuseOnce_A,
                allocate && (alloc_tail == FTQ_IDX_W'(entry)) && shadow_held_q[entry] |-> ends_now[entry] == 3'd1,
                clk_i, rst_ni)
    `DIF_ASSERT(Contiguous_A, shadow_held_q[entry] == (entry_age[entry] < shadow_count), clk_i,
                rst_ni)
  end

  // Reach the cases that make the checks meaningful
  `DIF_COVER(Full_C, count_o == Entries, clk_i, rst_ni)
  `DIF_COVER(
      SpareTaken_C,
      alloc_valid_i && alloc_restart_i && alloc_ready_o && !win_i.valid && (count_o == Entries - 1'b1),
      clk_i, rst_ni)
  `DIF_COVER(HeadWraps_C, commit_fire_o && (CountW'(head_o) == Entries - 1'b1) && (count_o > 1),
             clk_i, rst_ni)
  `DIF_COVER(CutAndCommitHead_C, commit_fire_o && cut_before && (win_i.ftq_idx == head_o), clk_i,
             rst_ni)
  `DIF_COVER(CutYoungerThanHead_C, cut && (winner_age > 0) && (shadow_count == Entries), clk_i,
             rst_ni)
  `DIF_COVER(OverrideReuse_C, allocate && override_cut && flushed[alloc_tail], clk_i, rst_ni)
  `DIF_COVER(OverrideFull_C, allocate && override_cut && (shadow_count == Entries), clk_i, rst_ni)
  `DIF_COVER(OverrideCommit_C, allocate && override_cut && commit && (winner_age == '0), clk_i,
             rst_ni)
  `DIF_COVER(Override3FreesTwo_C,
             allocate && override_cut && (win_i.src == RSRC_P3) &&
             (ring_distance(win_i.ftq_idx, shadow_youngest) == CountW'(2)), clk_i, rst_ni)
  `DIF_COVER(Override4FreesThree_C,
             allocate && override_cut && (win_i.src == RSRC_P4) &&
             (ring_distance(win_i.ftq_idx, shadow_youngest) == CountW'(3)), clk_i, rst_ni)

  // Report what the checks saw
  longint allocations = 0;
  longint commits = 0;
  longint flushes = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      allocations <= allocations + longint'(allocate);
      commits     <= commits + longint'(commit);
      flushes     <= flushes + longint'($countones(flushed));
    end
  end

  final begin
    $display("ftq_props: %0d allocations, %0d commits and %0d flushed entries checked in %m",
             allocations, commits, flushes);
  end

endmodule

bind dif_ftq ftq_props u_ftq_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_valid_i   (alloc_valid_i),
    .alloc_restart_i (alloc_restart_i),
    .alloc_ready_o   (alloc_ready_o),
    .alloc_idx_o     (alloc_idx_o),
    .redirect_idx_i  (redirect_idx_i),
    .redirect_ready_o(redirect_ready_o),
    .win_i           (win_i),
    .override_due_i  (override_due_i),
    .redirect_i      (redirect_i),
    .keep_o          (keep_o),
    .commit_valid_i  (commit_valid_i),
    .commit_idx_i    (commit_idx_i),
    .commit_fire_o   (commit_fire_o),
    .retire_valid_o  (retire_valid_o),
    .head_o          (head_o),
    .count_o         (count_o),
    .held_o          (held_o)
);
