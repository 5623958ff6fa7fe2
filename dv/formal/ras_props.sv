// Return stack properties

`include "dif_assert.svh"

module ras_props
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         repair_i,
    input ras_ckpt_t                    repair_ckpt_i,
    input ras_update_t                  repair_update_i,
    input logic                         p1_fire_i,
    input logic                         top_valid_o,
    input logic        [RAS_ADDR_W-1:0] top_addr_o,
    input ras_ckpt_t                    ckpt_o,

    input logic [   RAS_SLOTS-1:0][        RAS_ADDR_W-1:0] committed_q,
    input logic [RAS_INFLIGHT-1:0][RAS_ADDR_W+RAS_SEQ_W:0] inflight_q,
    input logic [   RAS_SEQ_W-1:0]                         cseq_q
);

  `include "ras_stack.svh"
  typedef logic [$bits(ras_ckpt_t)-1:0] key_t;

  // Buffer entry as the unit packs it
  typedef struct packed {
    addr_t    addr;
    ras_ref_t below;
  } entry_t;

  localparam int unsigned PruneAt = 4096;

  // Walk the top reference through the buffer links, then the committed slots downward
  function automatic stack_t stack_of(ras_ckpt_t from, logic [RAS_SLOTS-1:0][RAS_ADDR_W-1:0] cs,
                                      logic [RAS_INFLIGHT-1:0][RAS_ADDR_W+RAS_SEQ_W:0] buffer,
                                      seq_t first);
    stack_t   result;
    entry_t   entry;
    ras_ref_t link;
    pos_t     pos;
    result       = '0;
    result.depth = from.depth;
    link         = from.top;
    pos          = from.pos;
    for (int unsigned k = 0; k < RAS_DEPTH; k++) begin
      if (depth_t'(k) < from.depth) begin
        if (link.valid && in_flight(link.seq, first, from.nseq)) begin
          entry          = buffer[link.seq[RAS_IB_W-1:0]];
          result.addr[k] = entry.addr;
          link           = entry.below;
        end else begin
          result.addr[k] = cs[pos];
          link.valid     = 1'b0;
        end
        pos = pos_down(pos);
      end
    end
    return result;
  endfunction

  // Stacks of the last cycle's checkpoint and repaired state, read once their pushes are written
  logic      alloc_q;
  ras_ckpt_t alloc_ckpt_q;
  logic      check_q;
  ras_ckpt_t repaired_q;
  logic      known_q;
  stack_t    expected_q;
  logic      top_valid_q;
  addr_t     top_addr_q;
  stack_t    alloc_stack;
  stack_t    repaired_stack;

  assign alloc_stack    = stack_of(alloc_ckpt_q, committed_q, inflight_q, cseq_q);
  assign repaired_stack = stack_of(repaired_q, committed_q, inflight_q, cseq_q);

  // Recorded stack of every checkpoint, by its value
  stack_t recorded[key_t];

  longint cycles = 0;
  longint recorded_count = 0;
  longint checked[3] = '{0, 0, 0};
  longint deepest_checked = 0;

  // Key a checkpoint by its value, ignoring the sequence number of an invalid top. Live blocks
  // with equal checkpoints have equal stacks, so the newest record of a value serves them all.
  function automatic key_t key_of(ras_ckpt_t ckpt);
    ras_ckpt_t key;
    key = ckpt;
    if (!key.top.valid) key.top.seq = '0;
    return key_t'(key);
  endfunction

  // Drop the records that no live block can name
  function automatic void prune(seq_t first);
    key_t      key;
    ras_ckpt_t ckpt;
    key_t      stale[$];
    if (recorded.first(key)) begin
      do begin
        ckpt = ras_ckpt_t'(key);
        if (seq_t'(ckpt.nseq - first) > seq_t'(RAS_INFLIGHT)) stale.push_back(key);
      end while (recorded.next(
          key
      ));
    end
    foreach (stale[i]) recorded.delete(stale[i]);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      check_q <= 1'b0;
      known_q <= 1'b0;
      recorded.delete();
    end else begin
      cycles <= cycles + 1;

      // Record the stack of the checkpoint taken in the last cycle
      if (alloc_q) begin
        recorded[key_of(alloc_ckpt_q)] = alloc_stack;
        recorded_count <= recorded_count + 1;
        if (recorded.num() > PruneAt) prune(cseq_q);
      end

      // Look up the stack that a repair of this cycle must rebuild
      known_q <= repair_i && recorded.exists(key_of(repair_ckpt_i));
      if (repair_i && recorded.exists(key_of(repair_ckpt_i))) begin
        expected_q <= stack_after(recorded[key_of(repair_ckpt_i)], repair_update_i);
        if (repair_update_i.op != ras_op_e'(2'd3)) begin
          checked[repair_update_i.op] <= checked[repair_update_i.op] + 1;
        end
        if (recorded[key_of(repair_ckpt_i)].depth > deepest_checked) begin
          deepest_checked <= recorded[key_of(repair_ckpt_i)].depth;
        end
      end

      alloc_q      <= p1_fire_i;
      alloc_ckpt_q <= ckpt_o;
      check_q      <= repair_i;
      repaired_q   <= ckpt_o;
      top_valid_q  <= top_valid_o;
      top_addr_q   <= top_addr_o;
    end
  end

  // The repaired stack equals the stack at the checkpoint, after the corrected operation
  `DIF_ASSERT(RepairCkptRecorded_A, check_q |-> known_q, clk_i, rst_ni)
  `DIF_ASSERT(RepairedStack_A, check_q && known_q |-> repaired_stack == expected_q, clk_i, rst_ni)

  // P1 in the repair cycle reads the top of the repaired stack
  `DIF_ASSERT(RepairedTopValid_A, check_q && known_q |-> top_valid_q == (expected_q.depth != '0),
              clk_i, rst_ni)
  `DIF_ASSERT(RepairedTopAddr_A,
              check_q && known_q && (expected_q.depth != '0) |-> top_addr_q == expected_q.addr[0],
              clk_i, rst_ni)

  `DIF_COVER(DeepRepairChecked_C, check_q && known_q && (expected_q.depth > 1), clk_i, rst_ni)

  final begin
    $display("ras_props: %0d cycles and %0d checkpoints recorded in %m", cycles, recorded_count);
    $display(
        "ras_props: %0d repairs checked, %0d with no operation, %0d pushes, %0d pops, deepest %0d",
        checked[0] + checked[1] + checked[2], checked[0], checked[1], checked[2], deepest_checked);
  end

endmodule

bind dif_ras ras_props u_ras_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .repair_i       (repair_i),
    .repair_ckpt_i  (repair_ckpt_i),
    .repair_update_i(repair_update_i),
    .p1_fire_i      (p1_fire_i),
    .top_valid_o    (top_valid_o),
    .top_addr_o     (top_addr_o),
    .ckpt_o         (ckpt_o),
    .committed_q    (committed_q),
    .inflight_q     (inflight_q),
    .cseq_q         (cseq_q)
);
