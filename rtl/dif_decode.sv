// Instruction decode (F5)

`include "dif_assert.svh"

module dif_decode
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    input  logic        [DECODE_CNT_W-1:0] ibuf_count_i,
    input  inst_entry_t [DECODE_WIDTH-1:0] ibuf_entries_i,
    output logic        [DECODE_CNT_W-1:0] ibuf_take_o,

    output logic [DECODE_WIDTH-1:0] out_valid_o,
    output uop_t [DECODE_WIDTH-1:0] out_uops_o,
    input  logic                    out_ready_i
);

  // Take every available instruction while the queue has room for a group
  assign ibuf_take_o = out_ready_i ? ibuf_count_i : '0;

  // Expand and decode each lane
  logic     [DECODE_WIDTH-1:0][31:0] expanded;
  logic     [DECODE_WIDTH-1:0]       rvc_illegal;
  decoded_t [DECODE_WIDTH-1:0]       dec;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    dif_rvc_expand u_rvc_expand (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .parcel_i (ibuf_entries_i[lane].raw[15:0]),
        .inst_o   (expanded[lane]),
        .illegal_o(rvc_illegal[lane])
    );

    dif_decoder u_decoder (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .inst_i(ibuf_entries_i[lane].rvc ? expanded[lane] : ibuf_entries_i[lane].raw),
        .dec_o (dec[lane])
    );
  end

  // Drop the rest of a block after an illegal instruction
  logic                    skip_q;
  logic [   FTQ_IDX_W-1:0] skip_idx_q;
  logic [DECODE_WIDTH-1:0] lane_valid;
  logic [DECODE_WIDTH-1:0] illegal;
  logic [DECODE_WIDTH-1:0] killed;
  logic [DECODE_WIDTH-1:0] dead_after;

  always_comb begin
    logic dead;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      lane_valid[k] = DECODE_CNT_W'(k) < ibuf_take_o;
      illegal[k]    = !ibuf_entries_i[k].fault.valid &&
                      (dec[k].illegal || (ibuf_entries_i[k].rvc && rvc_illegal[k]));
    end
    dead = skip_q;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      killed[k]     = dead;
      dead_after[k] = !ibuf_entries_i[k].block_last && (dead || illegal[k]);
      dead          = dead_after[k];
    end
  end

  logic                 skip_d;
  logic [FTQ_IDX_W-1:0] skip_idx_d;

  always_comb begin
    skip_d     = skip_q;
    skip_idx_d = skip_idx_q;
    if (ibuf_take_o != '0) begin
      skip_d = (ibuf_take_o - 1'b1 < DECODE_CNT_W'(DECODE_WIDTH)) ? dead_after[ibuf_take_o-1'b1] : skip_d;
      skip_idx_d = (ibuf_take_o - 1'b1 < DECODE_CNT_W'(DECODE_WIDTH)) ? ibuf_entries_i[ibuf_take_o-1'b1].ftq_idx : skip_idx_d;
    end
    if (flush_drops(flush_i, ftq_head_i, skip_idx_d)) skip_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q     <= 1'b0;
      skip_idx_q <= '0;
    end else begin
      skip_q     <= skip_d;
      skip_idx_q <= skip_idx_d;
    end
  end

  // Build the micro-ops
  always_comb begin
    inst_entry_t            entry;
    logic        [XLEN-1:0] pc_full;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      entry = ibuf_entries_i[k];
      pc_full = {entry.pc_hi, entry.pc};

      out_valid_o[k] = lane_valid[k] && !killed[k];
      out_uops_o[k] = '0;
      out_uops_o[k].pc = entry.pc;
      out_uops_o[k].ftq_idx = entry.ftq_idx;
      out_uops_o[k].offset = entry.offset;
      out_uops_o[k].block_last = entry.block_last;
      out_uops_o[k].rvc = entry.rvc;
      out_uops_o[k].raw = entry.raw;
      out_uops_o[k].pred_taken = entry.pred_taken;
      out_uops_o[k].pred_target = entry.pred_taken ? entry.target
                                                   : entry.pc + (entry.rvc ? VADDR_W'(2) : VADDR_W'(4));

      if (entry.fault.valid || illegal[k]) begin
        out_uops_o[k].op         = OP_EXCEPTION;
        out_uops_o[k].fu         = FU_NONE;
        out_uops_o[k].br_kind    = BR_NONE;
        out_uops_o[k].block_last = 1'b1;
        out_uops_o[k].exc_valid  = 1'b1;
        if (entry.fault.valid) begin
          // The faulting parcel is the instruction's last one, its second half for a 32-bit one
          out_uops_o[k].exc_cause = entry.fault.cause;
          out_uops_o[k].exc_tval  = pc_full + (entry.rvc ? XLEN'(0) : XLEN'(2));
        end else begin
          out_uops_o[k].exc_cause = EXC_ILLEGAL;
          out_uops_o[k].exc_tval  = XLEN'(entry.raw);
        end
      end else begin
        out_uops_o[k].op       = dec[k].op;
        out_uops_o[k].fu       = dec[k].fu;
        out_uops_o[k].rd_type  = dec[k].rd_type;
        out_uops_o[k].rd       = dec[k].rd;
        out_uops_o[k].rs1_type = dec[k].rs1_type;
        out_uops_o[k].rs1      = dec[k].rs1;
        out_uops_o[k].rs2_type = dec[k].rs2_type;
        out_uops_o[k].rs2      = dec[k].rs2;
        out_uops_o[k].rs3_type = dec[k].rs3_type;
        out_uops_o[k].rs3      = dec[k].rs3;
        out_uops_o[k].imm      = dec[k].imm;
        out_uops_o[k].rm       = dec[k].rm;
        out_uops_o[k].aq       = dec[k].aq;
        out_uops_o[k].rl       = dec[k].rl;
        out_uops_o[k].br_kind  = dec[k].br_kind;
      end
    end
  end

  // Assertions
  `DIF_ASSERT(TakeOnlyWhenReady_A, ibuf_take_o != '0 |-> out_ready_i, clk_i, rst_ni)
  `DIF_ASSERT(SkipSameBlock_A,
              skip_q && ibuf_take_o != '0 |-> ibuf_entries_i[0].ftq_idx == skip_idx_q, clk_i,
              rst_ni)

  // Check that legal compressed instructions expand to legal ones
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane_check
    `DIF_ASSERT(ExpandedLegal_A,
                ibuf_entries_i[lane].rvc && !rvc_illegal[lane] |-> !dec[lane].illegal, clk_i,
                rst_ni)
  end

endmodule
