// Predecode (F3)

`include "dif_assert.svh"

module dif_predecode
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        resp_valid_i,
    output logic        resp_ready_o,
    input  fetch_resp_t resp_i,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    output logic       [FTQ_IDX_W-1:0] final_rd_idx_o,
    input  ftq_final_t                 final_rd_i,

    output logic                         pd_info_valid_o,
    output logic         [FTQ_IDX_W-1:0] pd_info_idx_o,
    output pd_info_t                     pd_info_o,
    output logic                         pd_redirect_valid_o,
    output pd_redirect_t                 pd_redirect_o,

    output logic      block_valid_o,
    input  logic      block_ready_i,
    output pd_block_t block_o,

    // Micro-op cache path
    output logic                       f3_valid_o,
    output fetch_resp_t                f3_o,
    output logic                       f3_carry_in_o,
    input  logic                       hit_i,
    input  logic                       hit_leave_i,
    input  logic                       hit_carry_i,
    input  logic        [PARCEL_W-1:0] hit_carry_parcel_i,
    input  logic        [ VADDR_W-1:0] hit_target_i
);

  // Branch kind of a compressed parcel
  function automatic br_kind_e rvc_kind(logic [PARCEL_W-1:0] p);
    br_kind_e kind;
    kind = BR_NONE;
    if (p[1:0] == 2'b01 && p[15:13] == 3'b101) begin
      kind = BR_JUMP;
    end else if (p[1:0] == 2'b01 && p[15:14] == 2'b11) begin
      kind = BR_COND;
    end else if (p[1:0] == 2'b10 && p[15:13] == 3'b100 && p[11:7] != 5'd0 && p[6:2] == 5'd0) begin
      // C.JALR links through x1, so a source of x5 swaps coroutines
      if (p[12] && p[11:7] == 5'd5) kind = BR_SWAP;
      else if (p[12]) kind = BR_ICALL;
      else if (p[11:7] == 5'd1 || p[11:7] == 5'd5) kind = BR_RET;
      else kind = BR_IJUMP;
    end
    return kind;
  endfunction

  // Offset of C.J, C.BEQZ and C.BNEZ
  function automatic logic [31:0] rvc_imm(logic [PARCEL_W-1:2] p);
    if (p[15:13] == 3'b101) begin
      return {{20{p[12]}}, p[12], p[8], p[10:9], p[6], p[7], p[2], p[11], p[5:3], 1'b0};
    end
    return {{23{p[12]}}, p[12], p[6:5], p[2], p[11:10], p[4:3], 1'b0};
  endfunction

  // Branch kind of a 32-bit encoding
  function automatic br_kind_e inst_kind(logic [19:0] inst);
    logic     rd_link;
    logic     rs1_link;
    br_kind_e kind;
    rd_link  = inst[11:7] == 5'd1 || inst[11:7] == 5'd5;
    rs1_link = inst[19:15] == 5'd1 || inst[19:15] == 5'd5;
    kind     = BR_NONE;
    case (inst[6:0])
      7'b1101111: kind = rd_link ? BR_CALL : BR_JUMP;
      7'b1100111: begin
        if (inst[14:12] == 3'b000) begin
          if (rd_link && rs1_link && (inst[11:7] != inst[19:15])) kind = BR_SWAP;
          else if (rd_link) kind = BR_ICALL;
          else if (rs1_link) kind = BR_RET;
          else kind = BR_IJUMP;
        end
      end
      7'b1100011: if (inst[14:13] != 2'b01) kind = BR_COND;
      default: kind = BR_NONE;
    endcase
    return kind;
  endfunction

  // Offset of JAL and the conditional branches
  function automatic logic [31:0] inst_imm(logic [31:7] inst, logic jal);
    if (jal) begin
      return {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
    end
    return {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
  endfunction

  function automatic logic is_direct(br_kind_e kind);
    return kind == BR_COND || kind == BR_JUMP || kind == BR_CALL;
  endfunction

  // F3 register and carry state
  logic                        f3_valid_q;
  fetch_resp_t                 f3_q;
  logic                        carry_valid_q;
  logic        [ PARCEL_W-1:0] carry_parcel_q;
  logic        [  VADDR_W-1:0] carry_start_q;
  logic        [FTQ_IDX_W-1:0] carry_owner_q;

  logic                        running_q;
  logic                        f3_final;
  logic                        f3_drop;
  logic                        f3_leave;
  logic                        f3_pass;

  assign final_rd_idx_o = f3_q.ftq_idx;
  assign f3_final       = final_rd_i.valid && final_rd_i.final_pred;
  assign f3_drop        = flush_drops(flush_i, ftq_head_i, f3_q.ftq_idx);
  assign f3_leave       = f3_valid_q && f3_final && (hit_i ? hit_leave_i : block_ready_i);
  assign f3_pass        = f3_leave && !f3_drop;
  assign f3_valid_o     = f3_valid_q;
  assign f3_o           = f3_q;
  assign resp_ready_o   = running_q && (!f3_valid_q || f3_leave);

  // Accept nothing until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
      f3_q       <= '0;
    end else begin
      if (resp_ready_o) begin
        f3_valid_q <= resp_valid_i && !flush_drops(flush_i, ftq_head_i, resp_i.ftq_idx);
      end else if (f3_drop) begin
        f3_valid_q <= 1'b0;
      end
      if (resp_valid_i && resp_ready_o) f3_q <= resp_i;
    end
  end

  // Zero the parcels of a faulting part
  logic [PARCELS-1:0]               parcel_fault;
  logic [PARCELS-1:0][PARCEL_W-1:0] parcels;
  logic [PARCELS-1:0]               parcel_rvc;

  always_comb begin
    for (int p = 0; p < PARCELS; p++) begin
      parcel_fault[p] = ((OFFSET_W + 1)'(p) < f3_q.split) ? f3_q.fault_lo.valid : f3_q.fault_hi.valid;
      parcels[p] = parcel_fault[p] ? '0 : f3_q.parcels[p];
      parcel_rvc[p] = parcels[p][1:0] != 2'b11;
    end
  end

  // Find instruction boundaries
  logic               carry_in;
  logic [PARCELS-1:0] inst_start;
  logic [PARCELS-1:0] inst_end;
  logic [PARCELS-1:0] inst_rvc;

  // A restart block may take the carry, because the successor of an override falls through
  assign carry_in = carry_valid_q && f3_q.start == carry_start_q;
  assign f3_carry_in_o = carry_in;

  // Find instruction starts as a prefix tree. A compressed parcel sets the
  // start flag of its successor and any other parcel inverts it, and these
  // maps are merged in four levels to avoid a sixteen-parcel ripple.
  logic [PARCELS-1:0] prefix_const;
  logic [PARCELS-1:0] prefix_bit;

  always_comb begin
    logic [PARCELS-1:0] level_const;
    logic [PARCELS-1:0] level_bit;
    prefix_const = parcel_rvc;
    prefix_bit   = '1;
    for (int span = 1; span < PARCELS; span = span * 2) begin
      level_const = prefix_const;
      level_bit   = prefix_bit;
      for (int p = span; p < PARCELS; p++) begin
        level_const[p] = prefix_const[p] || prefix_const[p-span];
        level_bit[p]   = prefix_const[p] ? prefix_bit[p] : prefix_bit[p] ^ prefix_bit[p-span];
      end
      prefix_const = level_const;
      prefix_bit   = level_bit;
    end
  end

  always_comb begin
    inst_start[0] = !carry_in;
    for (int p = 1; p < PARCELS; p++) begin
      inst_start[p] = prefix_const[p-1] ? prefix_bit[p-1] : prefix_bit[p-1] ^ !carry_in;
    end
    for (int p = 0; p < PARCELS; p++) begin
      inst_end[p] = !inst_start[p] || parcel_rvc[p];
      inst_rvc[p] = inst_start[p] && parcel_rvc[p];
    end
  end

  // Decode both readings of every end parcel
  br_kind_e [PARCELS-1:0]              rvc_end_kind;
  br_kind_e [PARCELS-1:0]              wide_end_kind;
  logic     [PARCELS-1:0][VADDR_W-1:0] rvc_end_target;
  logic     [PARCELS-1:0][VADDR_W-1:0] wide_end_target;

  always_comb begin
    logic [31:0] inst;
    for (int e = 0; e < PARCELS; e++) begin
      inst = (e == 0) ? {parcels[0], carry_parcel_q} : {parcels[e], parcels[(e+PARCELS-1)%PARCELS]};
      rvc_end_kind[e] = rvc_kind(parcels[e]);
      wide_end_kind[e] = inst_kind(inst[19:0]);
      rvc_end_target[e] = f3_q.start + VADDR_W'(2 * e) +
          {{(VADDR_W - 32) {parcels[e][12]}}, rvc_imm(parcels[e][PARCEL_W-1:2])};
      wide_end_target[e] = f3_q.start + VADDR_W'(2 * e - 2) +
          {{(VADDR_W - 32) {inst[31]}}, inst_imm(inst[31:7], inst[2])};
    end
  end

  // Pick the reading at each instruction end
  br_kind_e [PARCELS-1:0]              end_kind;
  logic     [PARCELS-1:0][VADDR_W-1:0] end_target;
  logic     [PARCELS-1:0]              fault_end;
  logic     [PARCELS-1:0]              checked;

  always_comb begin
    for (int e = 0; e < PARCELS; e++) begin
      end_kind[e]   = inst_rvc[e] ? rvc_end_kind[e] : wide_end_kind[e];
      end_target[e] = inst_rvc[e] ? rvc_end_target[e] : wide_end_target[e];
      if (!inst_end[e]) end_kind[e] = BR_NONE;
      fault_end[e] = inst_end[e] && parcel_fault[e];
    end

    // Corrections stop at the first faulting instruction
    for (int e = 0; e < PARCELS; e++) begin
      checked[e] = !(|(fault_end & PARCELS'((2 ** (e + 1)) - 1)));
    end
  end

  // Check the final prediction
  block_pred_t corr;
  logic        correct;

  dif_pd_correct u_correct (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (f3_valid_q && f3_final),
      .start_i     (f3_q.start),
      .pred_i      (final_rd_i.pred),
      .end_kind_i  (end_kind),
      .end_target_i(end_target),
      .end_rvc_i   (inst_rvc),
      .checked_i   (checked),
      .correct_o   (correct),
      .corr_o      (corr)
  );

  // Find the first three transfers of the whole block
  logic [PARCELS-1:0]               branch_any;
  logic [    SLOTS:0][ PARCELS-1:0] branch_first;
  logic [    SLOTS:0][OFFSET_W-1:0] branch_offset;
  logic [    SLOTS:0]               branch_found;
  logic [  SLOTS-1:0][ VADDR_W-1:0] branch_target;
  logic [  SLOTS-1:0][         2:0] branch_bits;
  logic [  SLOTS-1:0]               branch_rvc;

  always_comb begin
    logic [PARCELS-1:0] rest;
    for (int e = 0; e < PARCELS; e++) begin
      branch_any[e] = inst_end[e] && end_kind[e] != BR_NONE;
    end
    rest = branch_any;
    for (int k = 0; k <= SLOTS; k++) begin
      branch_first[k]  = rest & (~rest + PARCELS'(1));
      rest             = rest & ~branch_first[k];
      branch_found[k]  = |branch_first[k];
      branch_offset[k] = '0;
      for (int e = 0; e < PARCELS; e++) begin
        if (branch_first[k][e]) branch_offset[k] = branch_offset[k] | OFFSET_W'(e);
      end
    end

    // Select their fields one-hot
    for (int k = 0; k < SLOTS; k++) begin
      branch_target[k] = '0;
      branch_bits[k]   = '0;
      branch_rvc[k]    = 1'b0;
      for (int e = 0; e < PARCELS; e++) begin
        if (branch_first[k][e]) begin
          branch_target[k] = branch_target[k] | (is_direct(end_kind[e]) ? end_target[e] : '0);
          branch_bits[k]   = branch_bits[k] | end_kind[e];
          branch_rvc[k]    = branch_rvc[k] | inst_rvc[e];
        end
      end
    end
  end

  // Cut the training summary at the corrected end
  logic     [PARCELS-1:0] end_mask;
  logic     [PARCELS-1:0] block_end;
  pd_info_t               info;

  always_comb begin
    for (int e = 0; e < PARCELS; e++) begin
      end_mask[e] = OFFSET_W'(e) <= corr.end_offset;
    end
    block_end     = inst_end & end_mask;

    info          = '0;
    info.inst_end = block_end;
    info.br_end   = branch_any & end_mask;
    for (int e = 0; e < PARCELS; e++) begin
      info.call_end[e] = block_end[e] &&
          (end_kind[e] == BR_CALL || end_kind[e] == BR_ICALL || end_kind[e] == BR_SWAP);
      info.ret_end[e] = block_end[e] && (end_kind[e] == BR_RET || end_kind[e] == BR_SWAP);
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (branch_found[k] && branch_offset[k] <= corr.end_offset) begin
        info.first[k] = '{
            valid: 1'b1,
            kind: br_kind_e'(branch_bits[k]),
            offset: branch_offset[k],
            rvc: branch_rvc[k],
            target: branch_target[k]
        };
      end
    end
    info.more = branch_found[SLOTS] && branch_offset[SLOTS] <= corr.end_offset;
  end

  // Hand the block to the aligner
  logic carry_out;

  assign carry_out     = !corr.taken && !inst_end[corr.end_offset];
  assign block_valid_o = f3_valid_q && f3_final && !f3_drop && !hit_i;

  always_comb begin
    block_o              = '0;
    block_o.ftq_idx      = f3_q.ftq_idx;
    block_o.start        = f3_q.start;
    block_o.start_hi     = f3_q.start_hi;
    block_o.parcels      = parcels;
    block_o.carry_in     = carry_in;
    block_o.carry_parcel = carry_parcel_q;
    block_o.inst_end     = block_end;
    block_o.inst_rvc     = inst_rvc;
    block_o.parcel_fault = parcel_fault;
    block_o.split        = f3_q.split;
    block_o.cause_lo     = f3_q.fault_lo.cause;
    block_o.cause_hi     = f3_q.fault_hi.cause;
    block_o.end_offset   = corr.end_offset;
    block_o.taken        = corr.taken;
    block_o.target       = corr.target;
  end

  // Keep the first half of an instruction that ends in the next block
  logic carry_flushed;

  // Test the block after the owner, because the owner may have been committed already
  assign carry_flushed = flush_drops(
      flush_i, ftq_head_i, ftq_next(carry_owner_q)
  ) && !(flush_i.valid && !flush_i.all && flush_i.ftq_idx == carry_owner_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q  <= 1'b0;
      carry_parcel_q <= '0;
      carry_start_q  <= '0;
      carry_owner_q  <= '0;
    end else if (f3_pass && hit_i) begin
      carry_valid_q  <= hit_carry_i;
      carry_parcel_q <= hit_carry_parcel_i;
      carry_start_q  <= hit_target_i;
      carry_owner_q  <= f3_q.ftq_idx;
    end else if (f3_pass) begin
      carry_valid_q  <= carry_out;
      carry_parcel_q <= parcels[corr.end_offset];
      carry_start_q  <= corr.target;
      carry_owner_q  <= f3_q.ftq_idx;
    end else if (carry_flushed) begin
      carry_valid_q <= 1'b0;
    end
  end

  // Register training data and the correction
  logic                         info_valid_q;
  logic         [FTQ_IDX_W-1:0] info_idx_q;
  pd_info_t                     info_q;
  logic                         redirect_valid_q;
  pd_redirect_t                 redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q     <= 1'b0;
      info_idx_q       <= '0;
      info_q           <= '0;
      redirect_valid_q <= 1'b0;
      redirect_q       <= '0;
    end else begin
      info_valid_q     <= f3_pass && !hit_i;
      redirect_valid_q <= f3_pass && !hit_i && correct;
      if (f3_pass) begin
        info_idx_q         <= f3_q.ftq_idx;
        info_q             <= info;
        redirect_q.ftq_idx <= f3_q.ftq_idx;
        redirect_q.pred    <= corr;
      end
    end
  end

  // Withhold training data for a block dropped in the same cycle
  assign pd_info_valid_o     = info_valid_q && !flush_drops(flush_i, ftq_head_i, info_idx_q);
  assign pd_info_idx_o       = info_idx_q;
  assign pd_info_o           = info_q;
  assign pd_redirect_valid_o = redirect_valid_q;
  assign pd_redirect_o       = redirect_q;

  // Assertions
  `DIF_ASSERT(RespHeld_A, f3_valid_q && !f3_leave && !f3_drop |=> f3_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(OneCorrection_A, redirect_valid_q |-> info_valid_q, clk_i, rst_ni)
  `DIF_ASSERT(SplitRange_A, f3_valid_q |-> f3_q.split <= (OFFSET_W + 1)'(PARCELS), clk_i, rst_ni)
  `DIF_ASSERT(
      CorrSlotsOrdered_A,
      f3_pass && !hit_i && correct && corr.slots[1].valid |-> corr.slots[0].valid && corr.slots[0].offset < corr.slots[1].offset,
      clk_i, rst_ni)
  `DIF_ASSERT(
      FinalStable_A,
      f3_valid_q && f3_final && !f3_leave && !flush_i.valid |=> final_rd_i.final_pred && final_rd_i.pred == $past
      (final_rd_i.pred), clk_i, rst_ni)

endmodule
