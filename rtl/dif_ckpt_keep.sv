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
    output ckpt_t repair_ckpt_o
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

  // Assertions
  `DIF_ASSERT_NEVER(RepairKeptBoth_A, repair_kept_i && repair_kept2_i, clk_i, rst_ni)

endmodule
