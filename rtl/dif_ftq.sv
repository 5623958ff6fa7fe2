// Fetch target queue

`include "dif_assert.svh"

module dif_ftq
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in P1
    input  logic                         alloc_valid_i,
    input  logic                         alloc_restart_i,
    input  logic        [VADDR_HI_W-1:0] alloc_start_hi_i,
    input  block_pred_t                  alloc_pred_i,
    input  ckpt_t                        alloc_ckpt_i,
    input  ras_op_e                      alloc_ras_op_i,
    output logic                         alloc_ready_o,
    output logic        [ FTQ_IDX_W-1:0] alloc_idx_o,

    // Checkpoint read for the repair of history and return stack
    input  logic  [FTQ_IDX_W-1:0] ckpt_rd_idx_i,
    output ckpt_t                 ckpt_rd_o,

    // Prediction rewrite and metadata from P2
    input logic                        p2_write_i,
    input logic        [FTQ_IDX_W-1:0] p2_idx_i,
    input block_pred_t                 p2_pred_i,
    input pred_meta_t                  p2_meta_i,

    // Prediction rewrite and final mark from P3
    input logic                        p3_write_i,
    input logic        [FTQ_IDX_W-1:0] p3_idx_i,
    input block_pred_t                 p3_pred_i,
    input logic                        final_set_i,
    input logic        [FTQ_IDX_W-1:0] final_idx_i,
    // P3 never makes a block final from the L2, so only its slots are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input pred_final_t                 final_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Prediction rewrite and final mark from P4
    input logic                        p4_write_i,
    input logic        [FTQ_IDX_W-1:0] p4_idx_i,
    input block_pred_t                 p4_pred_i,
    input logic                        p4_final_i,
    input pred_final_t                 p4_final_meta_i,

    // Tracker checkpoints from P3, read with the other checkpoints
    input  logic                       loop_write_i,
    input  logic       [FTQ_IDX_W-1:0] loop_idx_i,
    input  loop_ckpt_t                 loop_ckpt_i,
    output loop_ckpt_t                 loop_ckpt_rd_o,

    // Final prediction read
    input  logic       [FTQ_IDX_W-1:0] final_rd_idx_i,
    output ftq_final_t                 final_rd_o,

    // Predecode information
    input logic                     pd_info_valid_i,
    input logic     [FTQ_IDX_W-1:0] pd_info_idx_i,
    input pd_info_t                 pd_info_i,
    input logic                     pd_info_cached_i,

    // Redirect and override winner, of which only the block and the cut are used here
    input  logic        [FTQ_IDX_W-1:0] redirect_idx_i,
    output logic                        redirect_ready_o,
    output block_pred_t                 redirect_pred_o,
    output ras_op_e                     redirect_ras_op_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_t                        win_i,
    input  redirect_t                   redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        override_due_i,
    input  logic        [FTQ_IDX_W-1:0] override_idx_i,
    input  block_pred_t                 pd_pred_i,
    output logic        [  FTQ_IDX_W:0] keep_o,

    // Stack operation of a repair, recorded for the named block
    input logic                    ras_op_write_i,
    input logic    [FTQ_IDX_W-1:0] ras_op_idx_i,
    input ras_op_e                 ras_op_i,

    // Commit and retirement into training
    input  logic                        commit_valid_i,
    input  logic        [FTQ_IDX_W-1:0] commit_idx_i,
    output logic                        commit_fire_o,
    output logic                        commit_cached_o,
    output logic                        retire_valid_o,
    output ftq_retire_t                 retire_o,

    // Fetch and prefetch requests
    output logic       fetch_req_valid_o,
    input  logic       fetch_req_ready_i,
    output fetch_req_t fetch_req_o,
    output logic       prefetch_req_valid_o,
    input  logic       prefetch_req_ready_i,
    output fetch_req_t prefetch_req_o,

    // Occupancy
    output logic [  FTQ_IDX_W-1:0] head_o,
    output logic [    FTQ_IDX_W:0] count_o,
    output logic [FTQ_ENTRIES-1:0] held_o
);

  localparam int unsigned CountW = FTQ_IDX_W + 1;
  localparam logic [CountW-1:0] Entries = CountW'(FTQ_ENTRIES);

  // Ring index a given number of entries after idx
  function automatic logic [FTQ_IDX_W-1:0] ftq_add(logic [FTQ_IDX_W-1:0] idx,
                                                   logic [CountW-1:0] distance);
    logic [CountW:0] sum;
    sum = {2'b00, idx} + {1'b0, distance};
    if (sum >= (CountW + 1)'(2 * FTQ_ENTRIES)) begin
      sum = sum - (CountW + 1)'(2 * FTQ_ENTRIES);
    end else if (sum >= (CountW + 1)'(FTQ_ENTRIES)) begin
      sum = sum - (CountW + 1)'(FTQ_ENTRIES);
    end
    return sum[FTQ_IDX_W-1:0];
  endfunction

  // Ring index before idx
  function automatic logic [FTQ_IDX_W-1:0] ftq_prev(logic [FTQ_IDX_W-1:0] idx);
    return (idx == '0) ? FTQ_IDX_W'(FTQ_ENTRIES - 1) : idx - 1'b1;
  endfunction

  // Index inside the ring
  function automatic logic in_ring(logic [FTQ_IDX_W-1:0] idx);
    return idx < FTQ_IDX_W'(FTQ_ENTRIES);
  endfunction

  // Entry storage
  block_pred_t [FTQ_ENTRIES-1:0]                 pred_q;
  ras_op_e     [FTQ_ENTRIES-1:0]                 ras_op_q;
  logic        [FTQ_ENTRIES-1:0][   PARCELS-1:0] call_end_q;
  logic        [FTQ_ENTRIES-1:0][   PARCELS-1:0] ret_end_q;
  logic        [FTQ_ENTRIES-1:0][VADDR_HI_W-1:0] start_hi_q;
  logic        [FTQ_ENTRIES-1:0]                 restart_q;
  logic        [FTQ_ENTRIES-1:0]                 final_q;
  slot_pred_t  [FTQ_ENTRIES-1:0][     SLOTS-1:0] final_slots_q;
  logic        [FTQ_ENTRIES-1:0]                 from_l2_q;
  logic        [FTQ_ENTRIES-1:0]                 l2_same_q;
  logic        [FTQ_ENTRIES-1:0][     SLOTS-1:0] l2_same_but_q;
  logic        [FTQ_ENTRIES-1:0]                 pd_valid_q;
  logic        [FTQ_ENTRIES-1:0]                 cached_q;
  logic        [FTQ_ENTRIES-1:0]                 held_q;
  logic        [FTQ_ENTRIES-1:0]                 flushed;

  // Pointers and counts, the counts taken from the head
  logic [FTQ_IDX_W-1:0] head_q, head_d;
  logic [FTQ_IDX_W-1:0] tail_q, tail_d;
  logic [CountW-1:0] count_q, count_d;
  logic [CountW-1:0] sent_q, sent_d;
  logic [CountW-1:0] ahead_q, ahead_d;
  logic [FTQ_IDX_W-1:0] fetch_ptr_q, fetch_ptr_d;
  logic [FTQ_IDX_W-1:0] prefetch_ptr_q, prefetch_ptr_d;

  logic alloc_fire;
  logic alloc_ready_quiet;
  logic prefetch_fire;
  logic from_queue;
  logic bypass;
  logic cut;
  logic cut_backend;
  logic cut_predecode;
  logic cut_override;
  logic win_override;
  logic keep_named;
  logic cut_named;
  logic free_named;
  logic [FTQ_IDX_W-1:0] win_age;
  logic [FTQ_IDX_W-1:0] win_next;
  logic [FTQ_IDX_W-1:0] win_next2;
  logic [CountW-1:0] keep;
  logic [CountW-1:0] count_cut;
  logic [CountW-1:0] count_due;
  logic [CountW-1:0] count_next;
  logic [CountW-1:0] sent_base;
  logic [FTQ_IDX_W-1:0] youngest;
  block_pred_t win_pred;
  block_pred_t cut_pred;
  logic [VADDR_W-1:0] fetch_start;
  logic [VADDR_W-1:0] prefetch_start;

  // Count the entries that the winner keeps. A P2 override names one of the two
  // youngest entries, a P3 override one of the three youngest and a P4
  // override one of the four youngest. Each keeps its block and frees only the
  // blocks that P1 allocated after it.
  assign win_override = (win_i.src == RSRC_P2) || (win_i.src == RSRC_P3) || (win_i.src == RSRC_P4);
  assign cut = win_i.valid && (count_q != '0) &&
               ((win_i.src == RSRC_BACKEND) || (win_i.src == RSRC_PREDECODE) || win_override);
  assign cut_backend = cut && (win_i.src == RSRC_BACKEND);
  assign cut_predecode = cut && (win_i.src == RSRC_PREDECODE);
  assign cut_override = cut && win_override;
  assign keep_named    = (redirect_i.cause == CAUSE_MISPREDICT) ||
                         (redirect_i.cause == CAUSE_FENCE_I) ||
                         (redirect_i.cause == CAUSE_SFENCE_VMA);
  assign win_age = ftq_age(win_i.ftq_idx, head_q);
  assign win_next = ftq_next(win_i.ftq_idx);
  assign win_next2 = ftq_next(win_next);

  // A commit of the named entry in the same cycle wins over freeing it, so
  // the internal count keeps it for the commit to retire.
  assign cut_named = cut_backend && !keep_named && (redirect_i.offset == '0);
  assign free_named = cut_named && !(commit_fire_o && (win_age == '0));
  assign keep = cut ? (CountW'(win_age) + CountW'(!free_named)) : count_q;
  assign keep_o = cut ? (CountW'(win_age) + CountW'(!cut_named)) : count_q;
  assign count_cut = cut_override ? keep : count_q;

  // Count the free entries, place the new block and offer the fetch request
  // after the cut of the override that wins unless a back-end redirect does.
  // A back-end win allocates nothing and the fetch side drops the request, so
  // these outputs need not wait for the redirect port's arbitration.
  assign count_due = override_due_i ? CountW'(ftq_age(override_idx_i, head_q)) + 1'b1 : count_q;

  // Allocate at the tail, or right after the block that an override keeps
  assign alloc_ready_quiet = alloc_restart_i ? (count_q < Entries) : (count_q < Entries - 1'b1);
  assign alloc_ready_o = alloc_restart_i ? (count_due < Entries) : (count_due < Entries - 1'b1);
  assign alloc_fire = alloc_valid_i && alloc_ready_o && (!win_i.valid || win_override);
  assign alloc_idx_o = override_due_i ? ftq_next(override_idx_i) : tail_q;

  // Commit of the oldest entry
  assign commit_fire_o = commit_valid_i && (count_q != '0) && (commit_idx_i == head_q);
  assign commit_cached_o = commit_fire_o && in_ring(head_q) && cached_q[head_q];

  // Hold off a redirect that would leave no entry for the next block. The
  // reset gates the port directly, so it is closed in reset and open in the
  // first cycle after, and its release is synchronous.
  assign youngest = ftq_prev(tail_q);
  assign redirect_ready_o = rst_ni && !((count_q == Entries) && (redirect_idx_i == youngest));

  // Read the entries named by the ports and pointers
  assign win_pred = in_ring(win_i.ftq_idx) ? pred_q[win_i.ftq_idx] : '0;
  assign redirect_pred_o = in_ring(redirect_idx_i) ? pred_q[redirect_idx_i] : '0;
  assign fetch_start = in_ring(fetch_ptr_q) ? pred_q[fetch_ptr_q].start : '0;
  assign prefetch_start = in_ring(prefetch_ptr_q) ? pred_q[prefetch_ptr_q].start : '0;

  // Find the stack operation of a branch ending at the redirect's offset, from
  // the entry's slots, else from the calls and returns that predecode found.
  // The back end meets returns and indirect calls that the BTB missed here.
  always_comb begin
    br_kind_e kind;
    logic     found;
    kind  = BR_NONE;
    found = 1'b0;
    if (in_ring(redirect_idx_i)) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (!found && redirect_pred_o.slots[slot].valid &&
            (redirect_pred_o.slots[slot].offset == redirect_i.offset)) begin
          kind  = redirect_pred_o.slots[slot].kind;
          found = 1'b1;
        end
      end
      if (!found && pd_valid_q[redirect_idx_i]) begin
        if (call_end_q[redirect_idx_i][redirect_i.offset] &&
            ret_end_q[redirect_idx_i][redirect_i.offset]) begin
          kind = BR_SWAP;
        end else if (call_end_q[redirect_idx_i][redirect_i.offset]) begin
          kind = BR_CALL;
        end else if (ret_end_q[redirect_idx_i][redirect_i.offset]) begin
          kind = BR_RET;
        end
      end
    end
    case (kind)
      BR_CALL, BR_ICALL: redirect_ras_op_o = RAS_PUSH;
      BR_RET: redirect_ras_op_o = RAS_POP;
      BR_SWAP: redirect_ras_op_o = RAS_SWAP;
      default: redirect_ras_op_o = RAS_NONE;
    endcase
  end

  // Cut the named block per cause
  always_comb begin
    cut_pred = win_pred;
    if (keep_named) begin
      cut_pred.end_offset = redirect_i.offset;
      cut_pred.taken      = redirect_i.taken;
      cut_pred.target     = redirect_i.target;
    end else begin
      cut_pred.end_offset = redirect_i.offset - 1'b1;
      cut_pred.taken      = 1'b0;
      cut_pred.target     = fall_through(cut_pred.start, redirect_i.offset - 1'b1);
    end
  end

  // Offer the block in P1 when no older block waits. The offer does not wait
  // for a back-end or predecode winner, which would make the valid late. A
  // block that such a winner cancels is dropped by the fetch side under the
  // same flush and is not counted as sent. An override is decided from
  // registers, so the queue is offered as it stands after the override's cut,
  // and the block that P1 allocates with it is bypassed like any other. Its
  // flush marks that block to be kept.
  assign from_queue = sent_q < count_due;
  assign bypass     = !from_queue && alloc_valid_i && alloc_ready_o;

  always_comb begin
    if (from_queue) begin
      fetch_req_o.ftq_idx  = fetch_ptr_q;
      fetch_req_o.start    = fetch_start;
      fetch_req_o.start_hi = in_ring(fetch_ptr_q) ? start_hi_q[fetch_ptr_q] : '0;
      fetch_req_o.restart  = in_ring(fetch_ptr_q) && restart_q[fetch_ptr_q];
    end else begin
      fetch_req_o.ftq_idx  = alloc_idx_o;
      fetch_req_o.start    = alloc_pred_i.start;
      fetch_req_o.start_hi = alloc_start_hi_i;
      fetch_req_o.restart  = alloc_restart_i;
    end
  end

  assign fetch_req_valid_o = from_queue || bypass;

  // Prefetch request ahead of the fetch pointer
  assign prefetch_req_valid_o = ahead_q < count_q;
  assign prefetch_req_o.ftq_idx = prefetch_ptr_q;
  assign prefetch_req_o.start = prefetch_start;
  assign prefetch_req_o.start_hi = in_ring(prefetch_ptr_q) ? start_hi_q[prefetch_ptr_q] : '0;
  assign prefetch_req_o.restart = in_ring(prefetch_ptr_q) && restart_q[prefetch_ptr_q];
  assign prefetch_fire = prefetch_req_valid_o && prefetch_req_ready_i;

  // Update the count and both ends, then retire the head
  always_comb begin
    count_next = cut ? keep + CountW'(cut_override && alloc_fire) : count_q + CountW'(alloc_fire);
    sent_base = (sent_q > count_cut) ? count_cut : sent_q;

    count_d = count_next;
    head_d = head_q;
    if (commit_fire_o) begin
      count_d = count_next - 1'b1;
      head_d  = ftq_next(head_q);
    end

    tail_d = tail_q;
    if (cut_override) begin
      tail_d = alloc_fire ? win_next2 : win_next;
    end else if (cut) begin
      tail_d = free_named ? win_i.ftq_idx : win_next;
    end else if (alloc_fire) begin
      tail_d = ftq_next(tail_q);
    end
  end

  // Next head and the entry after it
  logic [FTQ_IDX_W-1:0] head_next;
  logic [FTQ_IDX_W-1:0] head_after;

  assign head_next  = ftq_next(head_q);
  assign head_after = commit_fire_o ? ftq_next(head_next) : head_next;

  // Compute the sent and ahead counts and both pointers once with the fetch
  // request refused and once with it taken, and let the fetch ready pick one
  // in the last select. The ready comes late from the fetch side and would
  // otherwise start the count compares that steer the pointers.
  logic [1:0][CountW-1:0] sent_by_ready;
  logic [1:0][CountW-1:0] ahead_by_ready;
  logic [1:0][FTQ_IDX_W-1:0] fetch_ptr_by_ready;
  logic [1:0][FTQ_IDX_W-1:0] prefetch_ptr_by_ready;

  for (genvar ready = 0; ready < 2; ready++) begin : gen_ready
    logic              fetch_taken;
    logic              fetch_fire;
    logic [CountW-1:0] sent_next;
    logic [CountW-1:0] ahead_next;
    logic [CountW-1:0] sent_after;
    logic [CountW-1:0] ahead_after;

    assign fetch_taken = fetch_req_valid_o && (ready == 1);
    assign fetch_fire  = fetch_taken && (from_queue || alloc_fire);

    // Move the sent and ahead counts, then retire the head
    always_comb begin
      sent_next = sent_base + CountW'(fetch_fire);
      if (sent_next > count_next) begin
        sent_next = count_next;
      end
      if (win_i.valid) begin
        ahead_next = sent_next + 1'b1;
      end else begin
        ahead_next = ahead_q + CountW'(prefetch_fire);
        if (ahead_next <= sent_next) begin
          ahead_next = sent_next + 1'b1;
        end
      end

      sent_after  = sent_next;
      ahead_after = ahead_next;
      if (commit_fire_o) begin
        sent_after  = (sent_next != '0) ? sent_next - 1'b1 : '0;
        ahead_after = ahead_next - 1'b1;
        if (ahead_after <= sent_after) begin
          ahead_after = sent_after + 1'b1;
        end
      end
    end

    assign sent_by_ready[ready]  = sent_after;
    assign ahead_by_ready[ready] = ahead_after;

    // Move the pointers by one, or back to the tail or the head. They follow
    // the counts without an adder around the ring. Both pointers are computed
    // once as if no winner came and once for a winner, and the winner's valid
    // picks one late, because the winner's index and cause arrive last.
    logic                 alloc_quiet;
    logic                 fetch_quiet;
    logic [   CountW-1:0] sent_inc_quiet;
    logic [   CountW-1:0] count_quiet;
    logic [   CountW-1:0] sent_quiet;
    logic [   CountW-1:0] sent_quiet_d;
    logic [   CountW-1:0] ahead_quiet;
    logic [   CountW-1:0] ahead_quiet_d;
    logic [FTQ_IDX_W-1:0] fetch_ptr_quiet;
    logic [FTQ_IDX_W-1:0] fetch_next_quiet;
    logic [FTQ_IDX_W-1:0] prefetch_ptr_quiet;

    // Pointers without a winner
    always_comb begin
      alloc_quiet    = alloc_valid_i && alloc_ready_quiet;
      fetch_quiet    = fetch_taken && ((sent_q < count_q) || alloc_quiet);
      count_quiet    = count_q + CountW'(alloc_quiet);
      sent_inc_quiet = sent_q + CountW'(fetch_quiet);
      sent_quiet     = (sent_inc_quiet > count_quiet) ? count_quiet : sent_inc_quiet;
      ahead_quiet    = ahead_q + CountW'(prefetch_fire);
      if (ahead_quiet <= sent_quiet) ahead_quiet = sent_quiet + 1'b1;
      sent_quiet_d  = sent_quiet;
      ahead_quiet_d = ahead_quiet;
      if (commit_fire_o) begin
        sent_quiet_d  = (sent_quiet != '0) ? sent_quiet - 1'b1 : '0;
        ahead_quiet_d = ahead_quiet - 1'b1;
        if (ahead_quiet_d <= sent_quiet_d) ahead_quiet_d = sent_quiet_d + 1'b1;
      end

      fetch_ptr_quiet  = fetch_quiet ? ftq_next(fetch_ptr_q) : fetch_ptr_q;
      fetch_next_quiet = fetch_quiet ? ftq_next(ftq_next(fetch_ptr_q)) : ftq_next(fetch_ptr_q);
      if (commit_fire_o && (sent_quiet == '0)) begin
        fetch_ptr_quiet  = head_d;
        fetch_next_quiet = head_after;
      end

      prefetch_ptr_quiet = prefetch_fire ? ftq_next(prefetch_ptr_q) : prefetch_ptr_q;
      if (ahead_quiet_d == sent_quiet_d + 1'b1) prefetch_ptr_quiet = fetch_next_quiet;
    end

    // Pointers after a winner, which always places the prefetch pointer right
    // after the fetch pointer
    logic                 fetch_won;
    logic                 bypass_won;
    logic [   CountW-1:0] sent_inc_won;
    logic                 past_keep;
    logic                 sent_won_zero;
    logic [FTQ_IDX_W-1:0] fetch_ptr_won;
    logic [FTQ_IDX_W-1:0] fetch_next_won;

    always_comb begin
      fetch_won = fetch_taken && from_queue;
      bypass_won = fetch_fire && !from_queue;
      sent_inc_won = sent_base + CountW'(fetch_fire);
      past_keep = free_named ? (sent_inc_won > CountW'(win_age)) :
                               (sent_inc_won > CountW'(win_age) + 1'b1);
      sent_won_zero = cut ? (sent_inc_won == '0 || (free_named && win_age == '0)) :
                            (sent_inc_won == '0 || count_q == '0);

      fetch_ptr_won = fetch_won ? ftq_next(fetch_ptr_q) : fetch_ptr_q;
      fetch_next_won = fetch_won ? ftq_next(ftq_next(fetch_ptr_q)) : ftq_next(fetch_ptr_q);
      if (cut_override && !from_queue) begin
        fetch_ptr_won  = bypass_won ? win_next2 : win_next;
        fetch_next_won = bypass_won ? ftq_next(win_next2) : win_next2;
      end else if (cut && !cut_override && past_keep) begin
        fetch_ptr_won  = free_named ? win_i.ftq_idx : win_next;
        fetch_next_won = free_named ? win_next : win_next2;
      end
      if (commit_fire_o && sent_won_zero) begin
        fetch_ptr_won  = head_d;
        fetch_next_won = head_after;
      end
    end

    assign fetch_ptr_by_ready[ready]    = win_i.valid ? fetch_ptr_won : fetch_ptr_quiet;
    assign prefetch_ptr_by_ready[ready] = win_i.valid ? fetch_next_won : prefetch_ptr_quiet;
  end

  // Take the fetch ready last
  assign sent_d         = sent_by_ready[fetch_req_ready_i];
  assign ahead_d        = ahead_by_ready[fetch_req_ready_i];
  assign fetch_ptr_d    = fetch_ptr_by_ready[fetch_req_ready_i];
  assign prefetch_ptr_d = prefetch_ptr_by_ready[fetch_req_ready_i];

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      sent_q         <= '0;
      ahead_q        <= CountW'(1);
      fetch_ptr_q    <= '0;
      prefetch_ptr_q <= FTQ_IDX_W'(1);
    end else begin
      head_q         <= head_d;
      tail_q         <= tail_d;
      count_q        <= count_d;
      sent_q         <= sent_d;
      ahead_q        <= ahead_d;
      fetch_ptr_q    <= fetch_ptr_d;
      prefetch_ptr_q <= prefetch_ptr_d;
    end
  end

  // Keep per-entry state. The free entry at the tail is written every cycle,
  // so only its held bit waits for the allocation decision. An override that
  // names an older block than the youngest frees the entry after it and
  // allocates it again, which is the only entry written while held.
  logic refill;

  assign refill = cut_override && (win_i.ftq_idx != youngest);

  for (genvar entry = 0; entry < FTQ_ENTRIES; entry++) begin : gen_entry
    logic fill;
    logic allocate;
    logic committed;

    assign flushed[entry] = cut && (CountW'(ftq_age(FTQ_IDX_W'(entry), head_q)) >= keep);
    assign fill = ((tail_q == FTQ_IDX_W'(entry)) && !held_q[entry]) ||
                  (refill && (win_next == FTQ_IDX_W'(entry)));
    assign allocate = alloc_fire && (alloc_idx_o == FTQ_IDX_W'(entry));
    assign committed = commit_fire_o && (head_q == FTQ_IDX_W'(entry));

    // Track ownership. An entry that an override frees can be allocated
    // again in the same cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[entry] <= 1'b0;
      end else if (allocate) begin
        held_q[entry] <= 1'b1;
      end else if (committed || flushed[entry]) begin
        held_q[entry] <= 1'b0;
      end
    end

    // Clear the flags of a new block, then set them as it moves on
    logic final_p3;
    logic final_p4;

    assign final_p3 = final_set_i && (final_idx_i == FTQ_IDX_W'(entry)) && held_q[entry];
    assign final_p4 = p4_final_i && (p4_idx_i == FTQ_IDX_W'(entry)) && held_q[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        final_q[entry]    <= 1'b0;
        from_l2_q[entry]  <= 1'b0;
        pd_valid_q[entry] <= 1'b0;
        cached_q[entry]   <= 1'b0;
        restart_q[entry]  <= 1'b0;
      end else if (fill) begin
        final_q[entry]    <= 1'b0;
        from_l2_q[entry]  <= 1'b0;
        pd_valid_q[entry] <= 1'b0;
        cached_q[entry]   <= 1'b0;
        restart_q[entry]  <= alloc_restart_i;
      end else begin
        if (final_p3 || final_p4) begin
          final_q[entry]   <= 1'b1;
          from_l2_q[entry] <= final_p4 && p4_final_meta_i.from_l2;
        end
        if (pd_info_valid_i && (pd_info_idx_i == FTQ_IDX_W'(entry)) && held_q[entry]) begin
          pd_valid_q[entry] <= 1'b1;
          cached_q[entry]   <= pd_info_cached_i;
        end
      end
    end

    // Keep the slots of the final prediction for training
    always_ff @(posedge clk_i) begin
      if (final_p4) begin
        final_slots_q[entry] <= p4_final_meta_i.slots;
        l2_same_q[entry]     <= p4_final_meta_i.l2_same;
        l2_same_but_q[entry] <= p4_final_meta_i.l2_same_but;
      end else if (final_p3) begin
        final_slots_q[entry] <= final_meta_i.slots;
        l2_same_q[entry]     <= final_meta_i.l2_same;
        l2_same_but_q[entry] <= final_meta_i.l2_same_but;
      end
    end

    // Record the stack operation of the allocation, then of a repair
    always_ff @(posedge clk_i) begin
      if (fill) begin
        ras_op_q[entry] <= alloc_ras_op_i;
      end else if (ras_op_write_i && (ras_op_idx_i == FTQ_IDX_W'(entry))) begin
        ras_op_q[entry] <= ras_op_i;
      end
    end

    // Keep the call and return masks of the predecode information
    always_ff @(posedge clk_i) begin
      if (pd_info_valid_i && (pd_info_idx_i == FTQ_IDX_W'(entry)) && held_q[entry]) begin
        call_end_q[entry] <= pd_info_i.call_end;
        ret_end_q[entry]  <= pd_info_i.ret_end;
      end
    end

    // Write the prediction at the allocation index, then by the winner, P4, P3 or P2
    always_ff @(posedge clk_i) begin
      if (fill) begin
        pred_q[entry]     <= alloc_pred_i;
        start_hi_q[entry] <= alloc_start_hi_i;
      end else if (cut_backend && !free_named && (win_i.ftq_idx == FTQ_IDX_W'(entry))) begin
        pred_q[entry] <= cut_pred;
      end else if (cut_predecode && (win_i.ftq_idx == FTQ_IDX_W'(entry))) begin
        pred_q[entry] <= pd_pred_i;
      end else if (p4_write_i && (p4_idx_i == FTQ_IDX_W'(entry))) begin
        pred_q[entry] <= p4_pred_i;
      end else if (p3_write_i && (p3_idx_i == FTQ_IDX_W'(entry))) begin
        pred_q[entry] <= p3_pred_i;
      end else if (p2_write_i && (p2_idx_i == FTQ_IDX_W'(entry))) begin
        pred_q[entry] <= p2_pred_i;
      end
    end
  end

  // Final prediction read, marked final and bypassed from P3 and P4 in their
  // own cycles, so that predecode checks the final prediction at once
  always_comb begin
    final_rd_o = '0;
    if (in_ring(final_rd_idx_i)) begin
      final_rd_o.valid = held_q[final_rd_idx_i];
      final_rd_o.final_pred = final_q[final_rd_idx_i] ||
                              (final_set_i && (final_idx_i == final_rd_idx_i)) ||
                              (p4_final_i && (p4_idx_i == final_rd_idx_i));
      if (p4_write_i && (p4_idx_i == final_rd_idx_i)) begin
        final_rd_o.pred = p4_pred_i;
      end else if (p3_write_i && (p3_idx_i == final_rd_idx_i)) begin
        final_rd_o.pred = p3_pred_i;
      end else begin
        final_rd_o.pred = pred_q[final_rd_idx_i];
      end
    end
  end

  // History and return stack checkpoints, written with the allocation
  dif_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(ckpt_t))
  ) u_ckpt (
      .clk_i    (clk_i),
      .rd_en_i  (in_ring(ckpt_rd_idx_i)),
      .rd_addr_i(ckpt_rd_idx_i),
      .rd_data_o(ckpt_rd_o),
      .wr_en_i  (alloc_fire),
      .wr_addr_i(alloc_idx_o),
      .wr_data_i(alloc_ckpt_i),
      .wr_mask_i('1)
  );

  // Tracker checkpoints, written in P3 and read with the other checkpoints
  dif_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(loop_ckpt_t))
  ) u_loop_ckpt (
      .clk_i    (clk_i),
      .rd_en_i  (in_ring(ckpt_rd_idx_i)),
      .rd_addr_i(ckpt_rd_idx_i),
      .rd_data_o(loop_ckpt_rd_o),
      .wr_en_i  (loop_write_i),
      .wr_addr_i(loop_idx_i),
      .wr_data_i(loop_ckpt_i),
      .wr_mask_i('1)
  );

  // Prediction metadata and predecode information for training, both read
  // in the commit cycle
  logic                       retire_valid_q;
  logic       [FTQ_IDX_W-1:0] retire_idx_q;
  pred_meta_t                 retire_meta;
  pd_info_t                   retire_pd_info;
  logic                       pd_info_write;

  assign pd_info_write = pd_info_valid_i && (in_ring(pd_info_idx_i) ? held_q[pd_info_idx_i] : 1'b0);

  dif_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(pred_meta_t))
  ) u_meta (
      .clk_i    (clk_i),
      .rd_en_i  (commit_fire_o),
      .rd_addr_i(commit_idx_i),
      .rd_data_o(retire_meta),
      .wr_en_i  (p2_write_i),
      .wr_addr_i(p2_idx_i),
      .wr_data_i(p2_meta_i),
      .wr_mask_i('1)
  );

  // L2 entry of a block made final from the L2, read in the commit cycle
  btb_entry_t retire_l2_entry;

  dif_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(btb_entry_t))
  ) u_l2_entry (
      .clk_i    (clk_i),
      .rd_en_i  (commit_fire_o),
      .rd_addr_i(commit_idx_i),
      .rd_data_o(retire_l2_entry),
      .wr_en_i  (p4_final_i && p4_final_meta_i.from_l2),
      .wr_addr_i(p4_idx_i),
      .wr_data_i(p4_final_meta_i.l2_entry),
      .wr_mask_i('1)
  );

  dif_ram_1r1w #(
      .DEPTH(FTQ_ENTRIES),
      .WIDTH($bits(pd_info_t))
  ) u_pd_info (
      .clk_i    (clk_i),
      .rd_en_i  (commit_fire_o),
      .rd_addr_i(commit_idx_i),
      .rd_data_o(retire_pd_info),
      .wr_en_i  (pd_info_write),
      .wr_addr_i(pd_info_idx_i),
      .wr_data_i(pd_info_i),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_idx_q   <= '0;
    end else begin
      retire_valid_q <= commit_fire_o;
      if (commit_fire_o) begin
        retire_idx_q <= commit_idx_i;
      end
    end
  end

  // The flops of the entry are read a cycle after its commit. Only a full wrap
  // can reuse the entry, and that allocation writes at the end of this cycle.
  assign retire_valid_o = retire_valid_q;
  assign retire_o.start = in_ring(retire_idx_q) ? pred_q[retire_idx_q].start : '0;
  assign retire_o.slots = in_ring(retire_idx_q) ? pred_q[retire_idx_q].slots : '0;
  assign retire_o.ras_op = in_ring(retire_idx_q) ? ras_op_q[retire_idx_q] : RAS_NONE;
  assign retire_o.pd_valid = in_ring(retire_idx_q) && pd_valid_q[retire_idx_q];
  assign retire_o.pd_info = retire_pd_info;
  assign retire_o.meta = retire_meta;
  assign retire_o.final_meta.slots = in_ring(retire_idx_q) ? final_slots_q[retire_idx_q] : '0;
  assign retire_o.final_meta.from_l2 = in_ring(retire_idx_q) && from_l2_q[retire_idx_q];
  assign retire_o.final_meta.l2_same = in_ring(retire_idx_q) && l2_same_q[retire_idx_q];
  assign retire_o.final_meta.l2_same_but = in_ring(retire_idx_q) ? l2_same_but_q[retire_idx_q] : '0;
  assign retire_o.final_meta.l2_entry = retire_o.final_meta.from_l2 ? retire_l2_entry : '0;

  // Occupancy
  assign head_o = head_q;
  assign count_o = count_q;
  assign held_o = held_q;

  // Every entry allocated free, then committed or flushed exactly once
  `DIF_ASSERT(AllocFree_A,
              alloc_fire |-> !held_q[alloc_idx_o] || (cut_override && flushed[alloc_idx_o]), clk_i,
              rst_ni)
  `DIF_ASSERT(CommitHeld_A, commit_fire_o |-> held_q[commit_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(CountMatchesHeld_A, count_q == CountW'($countones(held_q)), clk_i, rst_ni)
  `DIF_ASSERT(HeadHeld_A, (count_q != '0) |-> held_q[head_q], clk_i, rst_ni)
  `DIF_ASSERT(TailFree_A, (count_q != Entries) |-> !held_q[tail_q], clk_i, rst_ni)
  `DIF_ASSERT(SentInRange_A, sent_q <= count_q && ahead_q > sent_q, clk_i, rst_ni)
  `DIF_ASSERT(FetchPtrMatches_A, fetch_ptr_q == ftq_add(head_q, sent_q), clk_i, rst_ni)
  `DIF_ASSERT(PrefetchPtrMatches_A, prefetch_ptr_q == ftq_add(head_q, ahead_q), clk_i, rst_ni)
  `DIF_ASSERT(NoAllocOnCut_A, !(cut && !cut_override && alloc_fire), clk_i, rst_ni)
  `DIF_ASSERT(OverrideDue_A, !cut_backend |-> override_due_i == cut_override, clk_i, rst_ni)
  `DIF_ASSERT(OverrideDueIdx_A, cut_override |-> override_idx_i == win_i.ftq_idx, clk_i, rst_ni)
  `DIF_ASSERT(OverrideFreesOne_A,
              cut_override && (win_i.src == RSRC_P2) |-> count_q - keep <= CountW'(1), clk_i,
              rst_ni)
  `DIF_ASSERT(OverrideFreesTwo_A,
              cut_override && (win_i.src != RSRC_P4) |-> count_q - keep <= CountW'(2), clk_i,
              rst_ni)
  `DIF_ASSERT(OverrideFreesThree_A, cut_override |-> count_q - keep <= CountW'(3), clk_i, rst_ni)

  // Protocol errors at the ports, ignored by the logic
  `DIF_ASSERT(CommitOldest_A, commit_valid_i |-> commit_fire_o, clk_i, rst_ni)
  `DIF_ASSERT(PdInfoHeld_A, pd_info_valid_i |-> held_q[pd_info_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(WinHeld_A, cut |-> held_q[win_i.ftq_idx], clk_i, rst_ni)
  `DIF_ASSERT(
      OverrideYoung_A,
      win_i.valid && (win_i.src == RSRC_P2) && (count_q != '0) |-> (win_i.ftq_idx == youngest) || ((count_q > CountW'(1)) && (win_next == youngest)),
      clk_i, rst_ni)
  `DIF_ASSERT(Override3Young_A,
              win_i.valid && (win_i.src == RSRC_P3) && (count_q != '0) |-> CountW'(ftq_age(
              youngest, win_i.ftq_idx)) < CountW'(3) && (CountW'(ftq_age(youngest, win_i.ftq_idx
              )) < count_q), clk_i, rst_ni)
  `DIF_ASSERT(Override4Young_A,
              win_i.valid && (win_i.src == RSRC_P4) && (count_q != '0) |-> CountW'(ftq_age(
              youngest, win_i.ftq_idx)) < CountW'(4) && (CountW'(ftq_age(youngest, win_i.ftq_idx
              )) < count_q), clk_i, rst_ni)
  `DIF_ASSERT(P2WriteHeld_A, p2_write_i |-> held_q[p2_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(P3WriteHeld_A, p3_write_i |-> held_q[p3_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(P4WriteHeld_A, p4_write_i |-> held_q[p4_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(LoopWriteHeld_A, loop_write_i |-> held_q[loop_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(OneFinalPerEntry_A, final_set_i && p4_final_i |-> final_idx_i != p4_idx_i, clk_i,
              rst_ni)
  `DIF_ASSERT(RasOpWriteHeld_A, ras_op_write_i |-> held_q[ras_op_idx_i], clk_i, rst_ni)
  `DIF_ASSERT(FinalNotFreedByOverride_A,
              final_set_i && cut_override && held_q[final_idx_i] |-> !flushed[final_idx_i], clk_i,
              rst_ni)
  `DIF_ASSERT(P4FinalNotFreedByOverride_A,
              p4_final_i && cut_override && held_q[p4_idx_i] |-> !flushed[p4_idx_i], clk_i, rst_ni)

  // Requests hold until taken or cut
  `DIF_ASSERT(FetchReqKnown_A, !$isunknown(fetch_req_valid_o), clk_i, rst_ni)
  `DIF_ASSERT(
      FetchReqHeld_A,
      fetch_req_valid_o && !fetch_req_ready_i && !win_i.valid && !commit_fire_o |=> fetch_req_valid_o || win_i.valid,
      clk_i, rst_ni)
  `DIF_ASSERT(PrefetchBehindTail_A, prefetch_req_valid_o |-> held_q[prefetch_ptr_q], clk_i, rst_ni)

endmodule
