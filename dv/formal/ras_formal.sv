// Return stack proof harness

module ras_formal
  import dif_pkg::*;
#(
    parameter  int unsigned Blocks = 6,
    localparam int unsigned BlockW = $clog2(Blocks)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     p1_fire_i,
    input ras_update_t              p1_update_i,
    input logic                     repair_i,
    input logic        [BlockW-1:0] repair_block_i,
    input ras_update_t              repair_update_i,
    input logic                     commit_i,
    input logic                     track_i
);

  localparam int unsigned CountW = $clog2(Blocks + 1);

  `include "ras_stack.svh"
  typedef logic [CountW-1:0] count_t;

  // Design under proof
  ras_update_t commit_update;
  logic        top_valid;
  addr_t       top_addr;
  ras_ckpt_t   repair_ckpt;
  ras_ckpt_t   ckpt;
  logic        full;

  dif_ras u_ras (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .repair_i       (repair_i),
      .repair_ckpt_i  (repair_ckpt),
      .repair_update_i(repair_update_i),
      .p1_fire_i      (p1_fire_i),
      .p1_update_i    (p1_update_i),
      .commit_i       (commit_i),
      .commit_op_i    (commit_update.op),
      .top_valid_o    (top_valid),
      .top_addr_o     (top_addr),
      .ckpt_o         (ckpt),
      .full_o         (full)
  );

  // Unit state that the stack is read from
  addr_t     [   RAS_SLOTS-1:0] slots;
  addr_t     [RAS_INFLIGHT-1:0] buffer_addr;
  ras_ref_t  [RAS_INFLIGHT-1:0] buffer_link;
  seq_t                         cseq;
  pos_t                         cpos;
  depth_t                       cdepth;
  ras_ckpt_t                    state;

  assign slots  = u_ras.committed_q;
  assign cseq   = u_ras.cseq_q;
  assign cpos   = u_ras.cpos_q;
  assign cdepth = u_ras.cd_q;
  assign state  = u_ras.spec_q;

  for (genvar slot = 0; slot < RAS_INFLIGHT; slot++) begin : gen_buffer
    assign buffer_addr[slot] = u_ras.inflight_q[slot].addr;
    assign buffer_link[slot] = u_ras.inflight_q[slot].below;
  end

  function automatic pos_t pos_up(pos_t pos);
    return (pos == pos_t'(RAS_SLOTS - 1)) ? '0 : pos + pos_t'(1);
  endfunction

  // Walk the top reference through the buffer links, then the committed slots downward
  function automatic stack_t stack_of(ras_ckpt_t from, addr_t [RAS_SLOTS-1:0] cs,
                                      addr_t [RAS_INFLIGHT-1:0] ib_addr,
                                      ras_ref_t [RAS_INFLIGHT-1:0] ib_link, seq_t first);
    stack_t   result;
    ras_ref_t link;
    pos_t     pos;
    result       = '0;
    result.depth = from.depth;
    link         = from.top;
    pos          = from.pos;
    for (int unsigned k = 0; k < RAS_DEPTH; k++) begin
      if (depth_t'(k) < from.depth) begin
        if (link.valid && in_flight(link.seq, first, from.nseq)) begin
          result.addr[k] = ib_addr[link.seq[RAS_IB_W-1:0]];
          link           = ib_link[link.seq[RAS_IB_W-1:0]];
        end else begin
          result.addr[k] = cs[pos];
          link.valid     = 1'b0;
        end
        pos = pos_down(pos);
      end
    end
    return result;
  endfunction

  // Position, depth and sequence number after one operation
  function automatic logic counters_follow(ras_ckpt_t earlier, ras_update_t update,
                                           ras_ckpt_t later);
    pos_t   pos;
    depth_t depth;
    seq_t   nseq;
    pos   = earlier.pos;
    depth = earlier.depth;
    nseq  = earlier.nseq;
    if (((update.op == RAS_POP) || (update.op == RAS_SWAP)) && (depth != '0)) begin
      pos   = pos_down(pos);
      depth = depth - depth_t'(1);
    end
    if ((update.op == RAS_PUSH) || (update.op == RAS_SWAP)) begin
      pos   = pos_up(pos);
      depth = (depth == depth_t'(RAS_DEPTH)) ? depth : depth + depth_t'(1);
      nseq  = nseq + seq_t'(1);
    end
    return (later.pos == pos) && (later.depth == depth) && (later.nseq == nseq);
  endfunction

  // Live blocks, oldest first, with their checkpoint and the operation applied last
  count_t                   count_q;
  ras_ckpt_t   [Blocks-1:0] live_ckpt_q;
  ras_update_t [Blocks-1:0] live_update_q;

  assign repair_ckpt   = live_ckpt_q[repair_block_i];
  assign commit_update = live_update_q[0];

  // Apply the repair, then the commit, then the P1 block
  count_t                   kept;
  count_t                   count_d;
  ras_ckpt_t   [Blocks-1:0] live_ckpt_d;
  ras_update_t [Blocks-1:0] live_update_d;

  always_comb begin
    live_ckpt_d   = live_ckpt_q;
    live_update_d = live_update_q;
    kept          = count_q;
    if (repair_i) begin
      kept = count_t'(repair_block_i) + count_t'(1);
      live_update_d[repair_block_i] = repair_update_i;
    end
    if (commit_i) begin
      for (int unsigned i = 0; i + 1 < Blocks; i++) begin
        live_ckpt_d[i]   = live_ckpt_d[i+1];
        live_update_d[i] = live_update_d[i+1];
      end
      kept = kept - count_t'(1);
    end
    count_d = kept;
    if (p1_fire_i) begin
      live_ckpt_d[kept[BlockW-1:0]]   = ckpt;
      live_update_d[kept[BlockW-1:0]] = p1_update_i;
      count_d                         = kept + count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    live_ckpt_q   <= live_ckpt_d;
    live_update_q <= live_update_d;
  end

  // Tracked block, its stack when its checkpoint was taken, and repairs that name it
  logic                     tracked_q;
  logic        [BlockW-1:0] track_pos_q;
  logic                     record_pending_q;
  logic                     recorded_q;
  stack_t                   recorded_stack_q;
  logic                     check_q;
  ras_ckpt_t                check_ckpt_q;
  ras_update_t              check_update_q;
  logic                     track_named;
  logic                     track_freed;
  logic                     track_start;

  assign track_named = tracked_q && repair_i && (repair_block_i == track_pos_q);
  assign track_freed = tracked_q && ((repair_i && (repair_block_i < track_pos_q)) ||
                                     (commit_i && (track_pos_q == '0)));
  assign track_start = !tracked_q && p1_fire_i && track_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q        <= 1'b0;
      track_pos_q      <= '0;
      record_pending_q <= 1'b0;
      recorded_q       <= 1'b0;
      check_q          <= 1'b0;
    end else begin
      record_pending_q <= track_start;
      check_q          <= track_named;
      if (record_pending_q) begin
        recorded_q <= 1'b1;
      end
      if (track_start) begin
        tracked_q   <= 1'b1;
        track_pos_q <= kept[BlockW-1:0];
        recorded_q  <= 1'b0;
      end else if (track_freed) begin
        tracked_q  <= 1'b0;
        recorded_q <= 1'b0;
      end else if (tracked_q && commit_i) begin
        track_pos_q <= track_pos_q - BlockW'(1);
      end
    end
  end

  stack_t tracked_stack;
  stack_t repaired_stack;

  // Read the stacks one cycle after their state is made, when the push of that cycle is written
  always_ff @(posedge clk_i) begin
    if (record_pending_q) begin
      recorded_stack_q <= tracked_stack;
    end
    check_ckpt_q   <= ckpt;
    check_update_q <= repair_update_i;
  end

  assign tracked_stack  = stack_of(live_ckpt_q[track_pos_q], slots, buffer_addr, buffer_link, cseq);
  assign repaired_stack = stack_of(check_ckpt_q, slots, buffer_addr, buffer_link, cseq);

  // Start from reset
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Protocol of the prediction side and of commit
  always_comb begin
    if (!started_q) begin
      ResetFirst_M : assume (!rst_ni);
    end
    if (rst_ni) begin
      if (repair_i) begin
        RepairLive_M : assume (count_t'(repair_block_i) < count_q);
        RepairNotCommitted_M : assume (!commit_i || (repair_block_i != '0));
      end
      if (commit_i) begin
        CommitLive_M : assume (count_q != '0);
      end
      if (p1_fire_i) begin
        P1NotFull_M : assume (!full);
        P1Room_M : assume (kept < count_t'(Blocks));
      end
    end
  end

  // The repaired stack equals the stack at the checkpoint, after the corrected operation
  always_comb begin
    if (rst_ni && check_q) begin
      CheckRecorded_A : assert (recorded_q);
      if (check_update_q.op == RAS_NONE) begin
        RepairedStack_A : assert (repaired_stack == recorded_stack_q);
      end else begin
        RepairedStackOp_A :
        assert (repaired_stack == stack_after(recorded_stack_q, check_update_q));
      end
    end
    if (rst_ni && tracked_q && recorded_q) begin
      TrackedStackKept_A : assert (tracked_stack == recorded_stack_q);
    end
  end

  // A reference names a push in flight
  function automatic logic ref_live(ras_ref_t link, seq_t first, seq_t next);
    return link.valid && in_flight(link.seq, first, next);
  endfunction

  // Two references name the same push in flight, or neither names one
  function automatic logic ref_same(ras_ref_t left, ras_ref_t right, seq_t first, seq_t next);
    return (ref_live(left, first, next) == ref_live(right, first, next)) &&
        (!ref_live(left, first, next) || (left.seq == right.seq));
  endfunction

  // A valid reference is at most one buffer's worth older than its holder
  function automatic logic ref_recent(ras_ref_t link, seq_t holder);
    return !link.valid || (seq_t'(holder - link.seq - seq_t'(1)) < seq_t'(RAS_INFLIGHT));
  endfunction

  // The state after a block is its checkpoint with its operation applied
  function automatic logic state_follows(ras_ckpt_t earlier, ras_update_t update, ras_ckpt_t later,
                                         addr_t [RAS_INFLIGHT-1:0] ib_addr,
                                         ras_ref_t [RAS_INFLIGHT-1:0] ib_link, seq_t first);
    logic [RAS_IB_W-1:0] pushed;
    logic [RAS_IB_W-1:0] top;
    logic                result;
    pushed = earlier.nseq[RAS_IB_W-1:0];
    top    = earlier.top.seq[RAS_IB_W-1:0];
    result = counters_follow(earlier, update, later) && ref_recent(later.top, later.nseq);
    if (update.op == RAS_PUSH) begin
      result = result && ref_live(later.top, first, later.nseq) &&
          (later.top.seq == earlier.nseq) && (ib_addr[pushed] == update.addr) &&
          ref_same(ib_link[pushed], earlier.top, first, earlier.nseq) &&
          ref_recent(ib_link[pushed], earlier.nseq);
    end else if ((update.op == RAS_SWAP) && (earlier.depth != '0)) begin
      result = result && ref_live(later.top, first, later.nseq) &&
          (later.top.seq == earlier.nseq) && (ib_addr[pushed] == update.addr) &&
          ref_recent(ib_link[pushed], earlier.nseq);
      if (ref_live(earlier.top, first, earlier.nseq)) begin
        result = result && ref_same(ib_link[pushed], ib_link[top], first, earlier.nseq);
      end else begin
        result = result && !ref_live(ib_link[pushed], first, earlier.nseq);
      end
    end else if ((update.op == RAS_SWAP) && (earlier.depth == '0)) begin
      result = result && ref_live(later.top, first, later.nseq) &&
          (later.top.seq == earlier.nseq) && (ib_addr[pushed] == update.addr) &&
          ref_same(ib_link[pushed], earlier.top, first, earlier.nseq) &&
          ref_recent(ib_link[pushed], earlier.nseq);
    end else if ((update.op == RAS_POP) && (earlier.depth != '0)) begin
      if (ref_live(earlier.top, first, earlier.nseq)) begin
        result = result && ref_same(later.top, ib_link[top], first, earlier.nseq);
      end else begin
        result = result && !ref_live(later.top, first, later.nseq);
      end
    end else begin
      result = result && ref_same(later.top, earlier.top, first, earlier.nseq);
    end
    return result;
  endfunction

  logic [BlockW-1:0] youngest;

  assign youngest = BlockW'(count_q - count_t'(1));

  // Every live block follows from the one before, and the state from the youngest
  for (genvar i = 0; i + 1 < Blocks; i++) begin : gen_chain
    always_comb begin
      if (rst_ni && (count_t'(i + 1) < count_q)) begin
        ChainFollows_A :
        assert (state_follows(
            live_ckpt_q[i], live_update_q[i], live_ckpt_q[i+1], buffer_addr, buffer_link, cseq
        ));
      end
    end
  end

  // The committed state is the checkpoint of the oldest live block
  always_comb begin
    if (rst_ni) begin
      CountInRange_A : assert (count_q <= count_t'(Blocks));
      CommittedRange_A : assert ((cdepth <= depth_t'(RAS_DEPTH)) && (int'(cpos) < RAS_SLOTS));
      if (count_q != '0) begin
        StateFollows_A :
        assert (state_follows(
            live_ckpt_q[youngest], live_update_q[youngest], state, buffer_addr, buffer_link, cseq
        ));
        CommittedOldest_A :
        assert ((cseq == live_ckpt_q[0].nseq) && (cpos == live_ckpt_q[0].pos) &&
                (cdepth == live_ckpt_q[0].depth));
        YoungestNotFull_A :
        assert (seq_t'(live_ckpt_q[youngest].nseq - cseq) < seq_t'(RAS_INFLIGHT));
        OldestRecent_A : assert (ref_recent(live_ckpt_q[0].top, live_ckpt_q[0].nseq));
      end else begin
        CommittedState_A :
        assert ((cseq == state.nseq) && (cpos == state.pos) && (cdepth == state.depth) &&
                ref_recent(
            state.top, state.nseq
        ));
      end
    end
  end

  // Tracking bookkeeping
  always_comb begin
    if (rst_ni) begin
      if (tracked_q) begin
        TrackedLive_A : assert (count_t'(track_pos_q) < count_q);
        TrackedRecorded_A : assert (recorded_q != record_pending_q);
      end
      if (record_pending_q) begin
        RecordYoungest_A : assert (tracked_q && (track_pos_q == youngest));
      end
      if (check_q) begin
        CheckTracked_A : assert (tracked_q && (check_update_q == live_update_q[track_pos_q]));
        CheckFollows_A :
        assert (state_follows(
            live_ckpt_q[track_pos_q], check_update_q, check_ckpt_q, buffer_addr, buffer_link, cseq
        ));
      end
    end
  end

  // P1 reads the top of the stack and the full flag, after any repair of the same cycle
  stack_t view_stack;

  assign view_stack = repair_i ? stack_after(
      stack_of(repair_ckpt, slots, buffer_addr, buffer_link, cseq), repair_update_i
  ) : stack_of(
      state, slots, buffer_addr, buffer_link, cseq
  );

  always_comb begin
    if (rst_ni) begin
      TopValid_A : assert (top_valid == (view_stack.depth != '0));
      if (view_stack.depth != '0) begin
        TopAddr_A : assert (top_addr == view_stack.addr[0]);
      end
      CkptDepth_A : assert (ckpt.depth == view_stack.depth);
      Full_A : assert (full == (seq_t'(ckpt.nseq - cseq) == seq_t'(RAS_INFLIGHT)));
    end
  end

  // Assertions of the unit, in the immediate form that the prover reads
  localparam int unsigned PosCodes = 1 << RAS_POS_W;

  always_comb begin
    BufferPower_A : assert ((1 << RAS_IB_W) == RAS_INFLIGHT);
    SeqRange_A : assert ((1 << RAS_SEQ_W) > 2 * RAS_INFLIGHT);
    SpareSlots_A : assert (RAS_SLOTS == RAS_DEPTH + RAS_INFLIGHT);
    if (rst_ni) begin
      InflightBound_A : assert (u_ras.spec_count <= seq_t'(RAS_INFLIGHT));
      FireWhenFull_A : assert (!(p1_fire_i && full));
      DepthBound_A :
      assert ((state.depth <= depth_t'(RAS_DEPTH)) && (cdepth <= depth_t'(RAS_DEPTH)));
      if (RAS_SLOTS != PosCodes) begin
        PosRange_A : assert ((int'(state.pos) < RAS_SLOTS) && (int'(cpos) < RAS_SLOTS));
      end
      DepthFromCommitted_A : assert (32'(state.depth) <= 32'(cdepth) + 32'(u_ras.spec_count));
      TopInFlight_A : assert (!state.top.valid || in_flight(state.top.seq, cseq, state.nseq));
      TopNotEmpty_A : assert (!state.top.valid || (state.depth != '0));
      RepairCkptLive_A : assert (!repair_i || (u_ras.repair_count <= seq_t'(RAS_INFLIGHT)));
      RepairPushFree_A : assert (!u_ras.repair_push || (u_ras.repair_count < seq_t'(RAS_INFLIGHT)));
      CommitPushInFlight_A : assert (!u_ras.commit_push || (u_ras.base_count != '0));
    end
  end

  // Reach the cases that make the proof meaningful
  always_comb begin
    if (rst_ni) begin
      RepairNone_C :
      cover (check_q && (check_update_q.op == RAS_NONE) && (recorded_stack_q.depth > 1));
      RepairPush_C : cover (check_q && (check_update_q.op == RAS_PUSH));
      RepairPop_C :
      cover (check_q && (check_update_q.op == RAS_POP) && (recorded_stack_q.depth != '0));
      RepairSwap_C :
      cover (check_q && (check_update_q.op == RAS_SWAP) && (recorded_stack_q.depth != '0));
      RepairAfterCommit_C :
      cover (check_q && live_ckpt_q[track_pos_q].top.valid && !ref_live(
          live_ckpt_q[track_pos_q].top, cseq, live_ckpt_q[track_pos_q].nseq
      ));
      RepairFullDepth_C : cover (check_q && (recorded_stack_q.depth == depth_t'(RAS_DEPTH)));
      RepairWhileFull_C : cover (track_named && full);
      SlotsWrap_C :
      cover (check_q && (depth_t'(check_ckpt_q.pos) + depth_t'(1) < check_ckpt_q.depth));
    end
  end

endmodule
