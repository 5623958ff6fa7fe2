// Instruction aligner (F4)

`include "dif_assert.svh"

module dif_aligner
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      block_valid_i,
    output logic      block_ready_o,
    input  pd_block_t block_i,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output logic        [PARCEL_CNT_W-1:0] wr_count_o,
    output inst_entry_t [     PARCELS-1:0] wr_entries_o,
    output logic                           busy_o,
    output logic        [   FTQ_IDX_W-1:0] busy_idx_o
);

  // F4 register
  logic      f4_valid_q;
  pd_block_t f4_q;
  logic      f4_drop;

  assign f4_drop       = flush_drops(flush_i, ftq_head_i, f4_q.ftq_idx);
  assign block_ready_o = !f4_valid_q || wr_ready_i;
  assign wr_valid_o    = f4_valid_q && !f4_drop;
  assign busy_o        = f4_valid_q;
  assign busy_idx_o    = f4_q.ftq_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_valid_q <= 1'b0;
      f4_q       <= '0;
    end else begin
      if (block_ready_o) begin
        f4_valid_q <= block_valid_i;
      end else if (f4_drop) begin
        f4_valid_q <= 1'b0;
      end
      if (block_valid_i && block_ready_o) f4_q <= block_i;
    end
  end

  // Cut the block at its first faulting instruction
  logic [PARCELS-1:0] fault_end;
  logic [PARCELS-1:0] keep;
  logic [PARCELS-1:0] last;

  always_comb begin
    logic faulted;
    faulted = 1'b0;
    for (int e = 0; e < PARCELS; e++) begin
      fault_end[e] = f4_q.inst_end[e] && f4_q.parcel_fault[e];
      keep[e]      = f4_q.inst_end[e] && !faulted;
      faulted      = faulted || fault_end[e];
    end
    last = '0;
    for (int e = 0; e < PARCELS; e++) begin
      if (keep[e]) last = PARCELS'(1) << e;
    end
  end

  // Build one entry per end parcel
  inst_entry_t [PARCELS-1:0] entry;

  always_comb begin
    logic [XLEN-1:0] pc_full;
    for (int e = 0; e < PARCELS; e++) begin
      pc_full = {f4_q.start_hi, f4_q.start} + XLEN'(f4_q.inst_rvc[e] ? 2 * e : 2 * e - 2);
      entry[e].pc = pc_full[VADDR_W-1:0];
      entry[e].pc_hi = pc_full[XLEN-1:VADDR_W];
      entry[e].ftq_idx = f4_q.ftq_idx;
      entry[e].offset = OFFSET_W'(e);
      entry[e].rvc = f4_q.inst_rvc[e];
      entry[e].block_last = last[e];
      entry[e].pred_taken = f4_q.taken && f4_q.end_offset == OFFSET_W'(e);
      entry[e].target = f4_q.target;
      entry[e].fault.valid = fault_end[e];
      entry[e].fault.cause = ((OFFSET_W + 1)'(e) < f4_q.split) ? f4_q.cause_lo : f4_q.cause_hi;
      if (f4_q.inst_rvc[e]) begin
        entry[e].raw = {16'h0, f4_q.parcels[e]};
      end else if (e == 0) begin
        entry[e].raw = {f4_q.parcels[0], f4_q.carry_parcel};
      end else begin
        entry[e].raw = {f4_q.parcels[e], f4_q.parcels[(e+PARCELS-1)%PARCELS]};
      end
    end
  end

  // Pack the kept entries in program order
  always_comb begin
    logic [PARCEL_CNT_W-1:0] rank;
    rank         = '0;
    wr_entries_o = '0;
    for (int e = 0; e < PARCELS; e++) begin
      if (keep[e]) begin
        wr_entries_o[rank[OFFSET_W-1:0]] = entry[e];
        rank = rank + 1'b1;
      end
    end
    wr_count_o = rank;
  end

  // Assertions
  `DIF_ASSERT(F4Held_A, f4_valid_q && !wr_ready_i && !f4_drop |=> f4_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(OneLast_A, wr_valid_o && wr_count_o != '0 |-> $onehot(last), clk_i, rst_ni)
  `DIF_ASSERT(CarryOnlyFirst_A,
              f4_valid_q && f4_q.carry_in |-> f4_q.inst_end[0] && !f4_q.inst_rvc[0], clk_i, rst_ni)

endmodule
