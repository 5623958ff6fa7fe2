// Checkpoint pairing and repair select

`include "dif_assert.svh"

module dif_ckpt_keep
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Checkpoint of a new block
    input  hist_ckpt_t hist_ckpt_i,
    input  ras_ckpt_t  ras_ckpt_i,
    output ckpt_t      alloc_ckpt_o,

    // Checkpoint read and repair
    input  ckpt_t ckpt_rd_i,
    input  logic  repair_kept_i,
    input  logic  repair_kept2_i,
    output ckpt_t repair_ckpt_o,

    // Upper start bits of each block, for its predecode redirect
    input  logic                  p1_fire_i,
    input  logic [ FTQ_IDX_W-1:0] alloc_idx_i,
    input  logic [VADDR_HI_W-1:0] alloc_start_hi_i,
    input  logic [ FTQ_IDX_W-1:0] pd_idx_i,
    output logic [VADDR_HI_W-1:0] pd_start_hi_o
);

  ckpt_t ckpt_kept_q;
  ckpt_t ckpt_kept2_q;

  // Pair the checkpoints of history and stack for the FTQ
  assign alloc_ckpt_o.hist = hist_ckpt_i;
  assign alloc_ckpt_o.ras  = ras_ckpt_i;

  // Keep the checkpoint read of the P2 block one and two more cycles, for the
  // repair of its P3 or P4 override. The array has been read for the next
  // blocks by then. These registers hold data only and are not reset.
  always_ff @(posedge clk_i) begin
    ckpt_kept_q  <= ckpt_rd_i;
    ckpt_kept2_q <= ckpt_kept_q;
  end

  assign repair_ckpt_o = repair_kept2_i ? ckpt_kept2_q : repair_kept_i ? ckpt_kept_q : ckpt_rd_i;

  // Copy bits 63 to 48 of every new block's start beside its FTQ entry. The
  // write is registered first, so the allocation's late fire reaches no
  // array enable. No predecode redirect names a block that new.
  logic                                   start_write_q;
  logic [  FTQ_IDX_W-1:0]                 start_idx_q;
  logic [ VADDR_HI_W-1:0]                 start_hi_q;
  logic [FTQ_ENTRIES-1:0][VADDR_HI_W-1:0] block_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_write_q <= 1'b0;
    end else begin
      start_write_q <= p1_fire_i && (alloc_idx_i < FTQ_IDX_W'(FTQ_ENTRIES));
    end
  end

  always_ff @(posedge clk_i) begin
    start_idx_q <= alloc_idx_i;
    start_hi_q  <= alloc_start_hi_i;
    if (start_write_q) begin
      block_hi_q[start_idx_q] <= start_hi_q;
    end
  end

  // Read the copy of the block that predecode names
  assign pd_start_hi_o = (pd_idx_i < FTQ_IDX_W'(FTQ_ENTRIES)) ? block_hi_q[pd_idx_i] : '0;

  // Assertions
  `DIF_ASSERT_NEVER(RepairKeptBoth_A, repair_kept_i && repair_kept2_i, clk_i, rst_ni)
  `DIF_ASSERT(StartWriteInRange_A, start_write_q |-> start_idx_q < FTQ_IDX_W'(FTQ_ENTRIES), clk_i,
              rst_ni)

endmodule
