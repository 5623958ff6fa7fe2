// Return stack

`include "dif_assert.svh"

module dif_ras
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Repair from the checkpoint of the named block
    input logic        repair_i,
    input ras_ckpt_t   repair_ckpt_i,
    input ras_update_t repair_update_i,

    // Operation of the block in P1
    input logic        p1_fire_i,
    input ras_update_t p1_update_i,

    // Commit step
    input logic    commit_i,
    input ras_op_e commit_op_i,

    // State before the P1 block's own operation
    output logic                       top_valid_o,
    output logic      [RAS_ADDR_W-1:0] top_addr_o,
    output ras_ckpt_t                  ckpt_o,
    output logic                       full_o
);

  typedef logic [RAS_ADDR_W-1:0] addr_t;
  typedef logic [RAS_POS_W-1:0] pos_t;
  typedef logic [RAS_DEPTH_W-1:0] depth_t;
  typedef logic [RAS_SEQ_W-1:0] seq_t;
  typedef logic [RAS_IB_W-1:0] slot_t;

  // One in-flight push
  typedef struct packed {
    addr_t    addr;
    ras_ref_t below;
  } inflight_t;

  localparam pos_t LastPos = pos_t'(RAS_SLOTS - 1);
  localparam depth_t MaxDepth = depth_t'(RAS_DEPTH);
  localparam seq_t InflightMax = seq_t'(RAS_INFLIGHT);

  function automatic pos_t pos_next(pos_t pos);
    return (pos == LastPos) ? '0 : pos + pos_t'(1);
  endfunction

  function automatic pos_t pos_prev(pos_t pos);
    return (pos == '0) ? LastPos : pos - pos_t'(1);
  endfunction

  function automatic depth_t depth_inc(depth_t depth);
    return (depth == MaxDepth) ? depth : depth + depth_t'(1);
  endfunction

  // A push uses the buffer entry of its sequence number's low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(seq_t seq);
    return seq[RAS_IB_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_flight(seq_t seq, seq_t cseq, seq_t nseq);
    return (seq - cseq) < (nseq - cseq);
  endfunction

  // Committed stack
  addr_t [RAS_SLOTS-1:0] committed_q;
  addr_t [RAS_SLOTS-1:0] committed_d;
  pos_t cpos_q;
  pos_t cpos_d;
  depth_t cd_q;
  depth_t cd_d;
  seq_t cseq_q;
  seq_t cseq_d;

  // In-flight buffer and speculative state
  inflight_t [RAS_INFLIGHT-1:0] inflight_q;
  inflight_t [RAS_INFLIGHT-1:0] inflight_d;
  ras_ckpt_t spec_q;
  ras_ckpt_t spec_d;

  // Decode the operations. A swap pops when the stack is not empty and always
  // pushes, so it sets both flags.
  logic repair_op_pushes;
  logic repair_op_pops;
  logic p1_op_pushes;
  logic p1_op_pops;
  logic commit_op_pushes;
  logic commit_op_pops;
  logic repair_push;
  logic repair_pop;
  logic p1_push;
  logic p1_pop;
  logic commit_push;
  logic commit_pop;

  assign repair_op_pushes = (repair_update_i.op == RAS_PUSH) || (repair_update_i.op == RAS_SWAP);
  assign repair_op_pops = (repair_update_i.op == RAS_POP) || (repair_update_i.op == RAS_SWAP);
  assign p1_op_pushes = (p1_update_i.op == RAS_PUSH) || (p1_update_i.op == RAS_SWAP);
  assign p1_op_pops = (p1_update_i.op == RAS_POP) || (p1_update_i.op == RAS_SWAP);
  assign commit_op_pushes = (commit_op_i == RAS_PUSH) || (commit_op_i == RAS_SWAP);
  assign commit_op_pops = (commit_op_i == RAS_POP) || (commit_op_i == RAS_SWAP);

  assign repair_push = repair_i && repair_op_pushes;
  assign repair_pop = repair_i && repair_op_pops && (repair_ckpt_i.depth != '0);
  assign p1_push = p1_fire_i && p1_op_pushes;
  assign p1_pop = p1_fire_i && p1_op_pops && (ckpt_o.depth != '0);
  assign commit_push = commit_i && commit_op_pushes;
  assign commit_pop = commit_i && commit_op_pops && (cd_q != '0);

  // Drop a checkpoint top that has committed since
  ras_ref_t repair_top;

  assign repair_top.seq = repair_ckpt_i.top.seq;
  assign repair_top.valid = repair_ckpt_i.top.valid && in_flight(
      repair_ckpt_i.top.seq, cseq_q, repair_ckpt_i.nseq
  );

  // Load the reference below the checkpoint top
  ras_ref_t repair_below_entry;
  ras_ref_t repair_below;

  assign repair_below_entry = inflight_q[slot_of(repair_ckpt_i.top.seq)].below;
  assign repair_below.seq = repair_below_entry.seq;
  assign repair_below.valid = repair_top.valid && repair_below_entry.valid && in_flight(
      repair_below_entry.seq, cseq_q, repair_ckpt_i.nseq
  );

  // Apply the corrected operation. A swap that pops leaves the position and
  // depth as they were, so every field still picks from three values.
  ras_ckpt_t repaired;
  ras_ref_t  repair_push_below;

  assign repair_push_below = repair_pop ? repair_below : repair_top;

  always_comb begin
    repaired     = repair_ckpt_i;
    repaired.top = repair_top;
    if (repair_push) begin
      repaired.top.valid = 1'b1;
      repaired.top.seq   = repair_ckpt_i.nseq;
      repaired.nseq      = repair_ckpt_i.nseq + seq_t'(1);
    end else if (repair_pop) begin
      repaired.top = repair_below;
    end
    if (repair_push && !repair_pop) begin
      repaired.pos   = pos_next(repair_ckpt_i.pos);
      repaired.depth = depth_inc(repair_ckpt_i.depth);
    end else if (repair_pop && !repair_push) begin
      repaired.pos   = pos_prev(repair_ckpt_i.pos);
      repaired.depth = repair_ckpt_i.depth - depth_t'(1);
    end
  end

  assign ckpt_o = repair_i ? repaired : spec_q;

  // Read the top once from the buffer and once from the committed slots
  addr_t top_inflight_addr;
  addr_t top_committed_addr;

  assign top_inflight_addr = inflight_q[slot_of(ckpt_o.top.seq)].addr;

  // Select with an AND-OR tree, so that the unused position codes read as zero
  always_comb begin
    top_committed_addr = '0;
    for (int unsigned slot = 0; slot < RAS_SLOTS; slot++) begin
      top_committed_addr |= committed_q[slot] & {RAS_ADDR_W{ckpt_o.pos == pos_t'(slot)}};
    end
  end

  assign top_valid_o = ckpt_o.depth != '0;
  assign top_addr_o = repair_push ? repair_update_i.addr :
      ckpt_o.top.valid ? top_inflight_addr : top_committed_addr;

  // Compare the in-flight counts with and without the repair's push in parallel
  seq_t spec_count;
  seq_t repair_count;
  logic repair_full;

  assign spec_count = seq_t'(spec_q.nseq - cseq_q);
  assign repair_count = seq_t'(repair_ckpt_i.nseq - cseq_q);
  assign repair_full  = repair_push ? (repair_count >= InflightMax - seq_t'(1)) :
      (repair_count >= InflightMax);
  assign full_o = repair_i ? repair_full : (spec_count >= InflightMax);

  // Load the reference below the P1 top. A push of the repair is not in the buffer yet.
  ras_ref_t p1_below_entry;
  ras_ref_t p1_below;
  slot_t    p1_top_slot;

  assign p1_top_slot = slot_of(ckpt_o.top.seq);

  assign p1_below_entry = repair_push ? repair_push_below : inflight_q[p1_top_slot].below;
  assign p1_below.seq = p1_below_entry.seq;
  assign p1_below.valid = ckpt_o.top.valid && p1_below_entry.valid && in_flight(
      p1_below_entry.seq, cseq_q, ckpt_o.nseq
  );

  // Apply the P1 operation in the same way
  ras_ckpt_t spec_next;
  ras_ref_t  p1_push_below;

  assign p1_push_below = p1_pop ? p1_below : ckpt_o.top;

  always_comb begin
    spec_next = ckpt_o;
    if (p1_push) begin
      spec_next.top.valid = 1'b1;
      spec_next.top.seq   = ckpt_o.nseq;
      spec_next.nseq      = ckpt_o.nseq + seq_t'(1);
    end else if (p1_pop) begin
      spec_next.top = p1_below;
    end
    if (p1_push && !p1_pop) begin
      spec_next.pos   = pos_next(ckpt_o.pos);
      spec_next.depth = depth_inc(ckpt_o.depth);
    end else if (p1_pop && !p1_push) begin
      spec_next.pos   = pos_prev(ckpt_o.pos);
      spec_next.depth = ckpt_o.depth - depth_t'(1);
    end
  end

  // Invalidate a top reference whose push commits
  always_comb begin
    spec_d = spec_next;
    if (commit_push && (spec_next.top.seq == cseq_q)) begin
      spec_d.top.valid = 1'b0;
    end
  end

  // Write the pushes of the repair and of P1
  always_comb begin
    inflight_d = inflight_q;
    if (repair_push) begin
      inflight_d[slot_of(repair_ckpt_i.nseq)].addr  = repair_update_i.addr;
      inflight_d[slot_of(repair_ckpt_i.nseq)].below = repair_push_below;
    end
    if (p1_push) begin
      inflight_d[slot_of(ckpt_o.nseq)].addr  = p1_update_i.addr;
      inflight_d[slot_of(ckpt_o.nseq)].below = p1_push_below;
    end
  end

  // Move the oldest push into the committed stack, or pop it. A swap that
  // pops overwrites the popped slot.
  pos_t commit_slot;

  assign commit_slot = commit_pop ? cpos_q : pos_next(cpos_q);

  always_comb begin
    committed_d = committed_q;
    cpos_d      = cpos_q;
    cd_d        = cd_q;
    cseq_d      = cseq_q;
    if (commit_push) begin
      committed_d[commit_slot] = inflight_q[slot_of(cseq_q)].addr;
      cseq_d                   = cseq_q + seq_t'(1);
    end
    if (commit_push && !commit_pop) begin
      cpos_d = pos_next(cpos_q);
      cd_d   = depth_inc(cd_q);
    end else if (commit_pop && !commit_push) begin
      cpos_d = pos_prev(cpos_q);
      cd_d   = cd_q - depth_t'(1);
    end
  end

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpos_q <= '0;
      cd_q   <= '0;
      cseq_q <= '0;
      spec_q <= '0;
    end else begin
      cpos_q <= cpos_d;
      cd_q   <= cd_d;
      cseq_q <= cseq_d;
      spec_q <= spec_d;
    end
  end

  // Leave the slots and the buffer without reset. Every read that reaches the state is of an
  // entry that a push has written, and the first pop needs a depth above zero.
  always_ff @(posedge clk_i) begin
    committed_q <= committed_d;
    inflight_q  <= inflight_d;
  end

  // Assertions
  seq_t base_count;

  assign base_count = repair_i ? repair_count : spec_count;

  `DIF_ASSERT_INIT(BufferPower_A, (1 << RAS_IB_W) == RAS_INFLIGHT)
  `DIF_ASSERT_INIT(SeqRange_A, (1 << RAS_SEQ_W) > 2 * RAS_INFLIGHT)
  `DIF_ASSERT_INIT(SpareSlots_A, RAS_SLOTS == RAS_DEPTH + RAS_INFLIGHT)
  `DIF_ASSERT_KNOWN(ControlKnown_A, {repair_i, p1_fire_i, commit_i}, clk_i, rst_ni)
  `DIF_ASSERT(RepairKnown_A, repair_i |-> !$isunknown({repair_ckpt_i, repair_update_i}), clk_i,
              rst_ni)
  `DIF_ASSERT(P1Known_A, p1_fire_i |-> !$isunknown(p1_update_i), clk_i, rst_ni)
  `DIF_ASSERT(CommitKnown_A, commit_i |-> !$isunknown(commit_op_i), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(CkptKnown_A, {ckpt_o, top_valid_o, full_o}, clk_i, rst_ni)
  `DIF_ASSERT(TopKnown_A, top_valid_o |-> !$isunknown(top_addr_o), clk_i, rst_ni)
  `DIF_ASSERT(InflightBound_A, spec_count <= InflightMax, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(FireWhenFull_A, p1_fire_i && full_o, clk_i, rst_ni)
  `DIF_ASSERT(DepthBound_A, (spec_q.depth <= MaxDepth) && (cd_q <= MaxDepth), clk_i, rst_ni)

  // Check the position range only where the slots leave unused codes
  if (RAS_SLOTS != (1 << RAS_POS_W)) begin : gen_pos_range
    `DIF_ASSERT(PosRange_A, (spec_q.pos <= LastPos) && (cpos_q <= LastPos), clk_i, rst_ni)
  end

  `DIF_ASSERT(DepthFromCommitted_A, 32'(spec_q.depth) <= 32'(cd_q) + 32'(spec_count), clk_i, rst_ni)
  `DIF_ASSERT(TopInFlight_A, spec_q.top.valid |-> in_flight(spec_q.top.seq, cseq_q, spec_q.nseq),
              clk_i, rst_ni)
  `DIF_ASSERT(TopNotEmpty_A, spec_q.top.valid |-> (spec_q.depth != '0), clk_i, rst_ni)
  `DIF_ASSERT(RepairCkptLive_A, repair_i |-> (repair_count <= InflightMax), clk_i, rst_ni)
  `DIF_ASSERT(RepairPushFree_A, repair_push |-> (repair_count < InflightMax), clk_i, rst_ni)
  `DIF_ASSERT(CommitPushInFlight_A, commit_push |-> (base_count != '0), clk_i, rst_ni)

  `DIF_COVER(Full_C, full_o, clk_i, rst_ni)
  `DIF_COVER(RepairPushP1Push_C, repair_push && p1_push, clk_i, rst_ni)
  `DIF_COVER(RepairPushP1Pop_C, repair_push && p1_pop, clk_i, rst_ni)
  `DIF_COVER(RepairTopCommits_C, repair_top.valid && (repair_top.seq == cseq_q) && commit_push,
             clk_i, rst_ni)
  `DIF_COVER(CommittedWrap_C, commit_push && (cpos_q == LastPos), clk_i, rst_ni)
  `DIF_COVER(P1Swap_C, p1_push && p1_pop, clk_i, rst_ni)
  `DIF_COVER(RepairSwap_C, repair_push && repair_pop, clk_i, rst_ni)
  `DIF_COVER(CommitSwap_C, commit_push && commit_pop, clk_i, rst_ni)
  `DIF_ASSERT(SwapKeepsPosition_A, p1_push && p1_pop |-> spec_next.pos == ckpt_o.pos, clk_i, rst_ni)

endmodule
