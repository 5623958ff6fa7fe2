// Drayton-IFU shared types

package dif_pkg;

  // Address space
  localparam int unsigned XLEN = 64;
  localparam int unsigned VADDR_W = 48;
  localparam int unsigned VADDR_HI_W = XLEN - VADDR_W;
  localparam int unsigned PADDR_W = 56;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = VADDR_W - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PADDR_W - PAGE_OFFSET_W;
  localparam int unsigned ASID_W = 16;

  // Fetch blocks
  localparam int unsigned BLOCK_BYTES = 32;
  localparam int unsigned PARCELS = 16;
  localparam int unsigned PARCEL_W = 16;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned SLOTS = 2;

  // Fetch target queue, resized only by the formal build
`ifdef DIF_FTQ_ENTRIES
  localparam int unsigned FTQ_ENTRIES = `DIF_FTQ_ENTRIES;
`else
  localparam int unsigned FTQ_ENTRIES = 65;
`endif
  localparam int unsigned FTQ_IDX_W = $clog2(FTQ_ENTRIES);

  // Decode and rename bus
  localparam int unsigned DECODE_WIDTH = 6;
  localparam int unsigned BUS_SLOTS = 8;

  // Predictor sizes
  localparam int unsigned L0_ENTRIES = 32;
  localparam int unsigned L1_SETS = 256;
  localparam int unsigned L1_WAYS = 4;
  localparam int unsigned L2_SETS = 1024;
  localparam int unsigned L2_WAYS = 8;
  localparam int unsigned T0_ROWS = 4096;
  localparam int unsigned TAGE_TABLES = 8;
  localparam int unsigned TAGE_ROWS = 1024;
  localparam int unsigned ITTAGE_TABLES = 6;
  localparam int unsigned ITTAGE_ROWS = 512;
  localparam int unsigned RAS_ENTRIES = 32;
  localparam int unsigned LOOP_ENTRIES = 64;

  // Instruction cache and ITLB
  localparam int unsigned IC_SETS = 64;
  localparam int unsigned IC_WAYS = 8;
  localparam int unsigned IC_LINE_BYTES = 64;
  localparam int unsigned FILL_BUFFERS = 10;
  localparam int unsigned ITLB_ENTRIES = 48;

  // Micro-op cache
  localparam int unsigned UC_SETS = 64;
  localparam int unsigned UC_WAYS = 8;
  localparam int unsigned UC_LINE_UOPS = 8;
  localparam int unsigned UC_BLOCK_LINES = 2;
  localparam int unsigned UC_BLOCK_UOPS = UC_LINE_UOPS * UC_BLOCK_LINES;
  localparam int unsigned UC_SET_W = $clog2(UC_SETS);
  localparam int unsigned UC_WAY_W = $clog2(UC_WAYS);
  localparam int unsigned UC_SET_LSB = 5;
  localparam int unsigned UC_TAG_W = VADDR_W - 1 - UC_SET_W;
  localparam int unsigned UC_COUNT_W = $clog2(UC_BLOCK_UOPS + 1);
  localparam int unsigned UC_SIG_W = 8;
  localparam int unsigned UC_ROW_W = 1280;

  // AXI4 read channel
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_ADDR_W = PADDR_W;

  // Privilege modes and satp modes
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  localparam logic [3:0] SATP_BARE = 4'd0;
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;

  // Redirect causes
  typedef enum logic [2:0] {
    CAUSE_MISPREDICT  = 3'd0,
    CAUSE_EXCEPTION   = 3'd1,
    CAUSE_TRAP_RETURN = 3'd2,
    CAUSE_REPLAY      = 3'd3,
    CAUSE_FENCE_I     = 3'd4,
    CAUSE_SFENCE_VMA  = 3'd5
  } redirect_cause_e;

  // Branch kinds
  typedef enum logic [2:0] {
    BR_NONE  = 3'd0,
    BR_COND  = 3'd1,
    BR_JUMP  = 3'd2,
    BR_CALL  = 3'd3,
    BR_IJUMP = 3'd4,
    BR_ICALL = 3'd5,
    BR_RET   = 3'd6,
    BR_SWAP  = 3'd7
  } br_kind_e;

  // Exception causes carried by micro-ops
  typedef enum logic [4:0] {
    EXC_FETCH_ACCESS = 5'd1,
    EXC_ILLEGAL      = 5'd2,
    EXC_FETCH_PAGE   = 5'd12
  } exc_cause_e;

  // Register file of an operand
  typedef enum logic [1:0] {
    REG_NONE = 2'd0,
    REG_INT  = 2'd1,
    REG_FP   = 2'd2
  } reg_type_e;

  // Functional unit classes
  typedef enum logic [3:0] {
    FU_NONE   = 4'd0,
    FU_ALU    = 4'd1,
    FU_MUL    = 4'd2,
    FU_DIV    = 4'd3,
    FU_LOAD   = 4'd4,
    FU_STORE  = 4'd5,
    FU_AMO    = 4'd6,
    FU_BRANCH = 4'd7,
    FU_JUMP   = 4'd8,
    FU_CSR    = 4'd9,
    FU_FENCE  = 4'd10,
    FU_SYSTEM = 4'd11,
    FU_FPU    = 4'd12,
    FU_FMA    = 4'd13,
    FU_FDIV   = 4'd14
  } fu_e;

  // Operations of RV64GC with Zicsr, Zifencei and the privileged instructions
  typedef enum logic [7:0] {
    OP_EXCEPTION,
    // RV64I
    OP_LUI,
    OP_AUIPC,
    OP_JAL,
    OP_JALR,
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_LB,
    OP_LH,
    OP_LW,
    OP_LD,
    OP_LBU,
    OP_LHU,
    OP_LWU,
    OP_SB,
    OP_SH,
    OP_SW,
    OP_SD,
    OP_ADDI,
    OP_SLTI,
    OP_SLTIU,
    OP_XORI,
    OP_ORI,
    OP_ANDI,
    OP_SLLI,
    OP_SRLI,
    OP_SRAI,
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_ADDIW,
    OP_SLLIW,
    OP_SRLIW,
    OP_SRAIW,
    OP_ADDW,
    OP_SUBW,
    OP_SLLW,
    OP_SRLW,
    OP_SRAW,
    OP_FENCE,
    OP_ECALL,
    OP_EBREAK,
    // Privileged
    OP_MRET,
    OP_SRET,
    OP_WFI,
    OP_SFENCE_VMA,
    // Zifencei and Zicsr
    OP_FENCE_I,
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    OP_CSRRWI,
    OP_CSRRSI,
    OP_CSRRCI,
    // M
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    OP_MULW,
    OP_DIVW,
    OP_DIVUW,
    OP_REMW,
    OP_REMUW,
    // A
    OP_LR_W,
    OP_SC_W,
    OP_AMOSWAP_W,
    OP_AMOADD_W,
    OP_AMOXOR_W,
    OP_AMOAND_W,
    OP_AMOOR_W,
    OP_AMOMIN_W,
    OP_AMOMAX_W,
    OP_AMOMINU_W,
    OP_AMOMAXU_W,
    OP_LR_D,
    OP_SC_D,
    OP_AMOSWAP_D,
    OP_AMOADD_D,
    OP_AMOXOR_D,
    OP_AMOAND_D,
    OP_AMOOR_D,
    OP_AMOMIN_D,
    OP_AMOMAX_D,
    OP_AMOMINU_D,
    OP_AMOMAXU_D,
    // F
    OP_FLW,
    OP_FSW,
    OP_FMADD_S,
    OP_FMSUB_S,
    OP_FNMSUB_S,
    OP_FNMADD_S,
    OP_FADD_S,
    OP_FSUB_S,
    OP_FMUL_S,
    OP_FDIV_S,
    OP_FSQRT_S,
    OP_FSGNJ_S,
    OP_FSGNJN_S,
    OP_FSGNJX_S,
    OP_FMIN_S,
    OP_FMAX_S,
    OP_FCVT_W_S,
    OP_FCVT_WU_S,
    OP_FMV_X_W,
    OP_FEQ_S,
    OP_FLT_S,
    OP_FLE_S,
    OP_FCLASS_S,
    OP_FCVT_S_W,
    OP_FCVT_S_WU,
    OP_FMV_W_X,
    OP_FCVT_L_S,
    OP_FCVT_LU_S,
    OP_FCVT_S_L,
    OP_FCVT_S_LU,
    // D
    OP_FLD,
    OP_FSD,
    OP_FMADD_D,
    OP_FMSUB_D,
    OP_FNMSUB_D,
    OP_FNMADD_D,
    OP_FADD_D,
    OP_FSUB_D,
    OP_FMUL_D,
    OP_FDIV_D,
    OP_FSQRT_D,
    OP_FSGNJ_D,
    OP_FSGNJN_D,
    OP_FSGNJX_D,
    OP_FMIN_D,
    OP_FMAX_D,
    OP_FCVT_S_D,
    OP_FCVT_D_S,
    OP_FEQ_D,
    OP_FLT_D,
    OP_FLE_D,
    OP_FCLASS_D,
    OP_FCVT_W_D,
    OP_FCVT_WU_D,
    OP_FCVT_D_W,
    OP_FCVT_D_WU,
    OP_FCVT_L_D,
    OP_FCVT_LU_D,
    OP_FMV_X_D,
    OP_FCVT_D_L,
    OP_FCVT_D_LU,
    OP_FMV_D_X
  } uop_op_e;

  // Micro-op on the rename bus
  typedef struct packed {
    logic [VADDR_W-1:0]   pc;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic [OFFSET_W-1:0]  offset;
    logic                 block_last;
    logic                 rvc;
    logic [31:0]          raw;
    uop_op_e              op;
    fu_e                  fu;
    reg_type_e            rd_type;
    logic [4:0]           rd;
    reg_type_e            rs1_type;
    logic [4:0]           rs1;
    reg_type_e            rs2_type;
    logic [4:0]           rs2;
    reg_type_e            rs3_type;
    logic [4:0]           rs3;
    logic [31:0]          imm;
    logic [2:0]           rm;
    logic                 aq;
    logic                 rl;
    br_kind_e             br_kind;
    logic                 pred_taken;
    logic [VADDR_W-1:0]   pred_target;
    logic                 exc_valid;
    exc_cause_e           exc_cause;
    logic [XLEN-1:0]      exc_tval;
  } uop_t;

  // Decoded fields of one instruction, before the fetch context is added
  typedef struct packed {
    uop_op_e     op;
    fu_e         fu;
    reg_type_e   rd_type;
    logic [4:0]  rd;
    reg_type_e   rs1_type;
    logic [4:0]  rs1;
    reg_type_e   rs2_type;
    logic [4:0]  rs2;
    reg_type_e   rs3_type;
    logic [4:0]  rs3;
    logic [31:0] imm;
    logic [2:0]  rm;
    logic        aq;
    logic        rl;
    br_kind_e    br_kind;
    logic        illegal;
  } decoded_t;

  // Back-end redirect
  typedef struct packed {
    logic [FTQ_IDX_W-1:0]  ftq_idx;
    logic [OFFSET_W-1:0]   offset;
    redirect_cause_e       cause;
    logic                  taken;
    logic [VADDR_W-1:0]    target;
    logic [VADDR_HI_W-1:0] target_hi;
    logic                  sfence_addr_valid;
    logic                  sfence_asid_valid;
    logic [VADDR_W-1:0]    sfence_vaddr;
    logic [ASID_W-1:0]     sfence_asid;
  } redirect_t;

  // Commit of one fetch block
  typedef struct packed {
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic [PARCELS-1:0]   committed;
    logic [PARCELS-1:0]   taken;
    logic [VADDR_W-1:0]   target;
  } commit_t;

  // AXI4 read address and data
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // TLB miss request and response
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic              sv48;
  } tlb_req_t;

  typedef enum logic [1:0] {
    TLB_OK           = 2'd0,
    TLB_PAGE_FAULT   = 2'd1,
    TLB_ACCESS_FAULT = 2'd2
  } tlb_status_e;

  typedef struct packed {
    tlb_status_e      status;
    logic [PPN_W-1:0] ppn;
    logic [1:0]       level;
    logic             x;
    logic             u;
    logic             g;
  } tlb_resp_t;

  // Performance event pulses
  typedef struct packed {
    logic uop_cache_committed;
    logic block_predicted;
    logic override_p2;
    logic override_p3;
    logic override_p4;
    logic redirect_backend;
    logic redirect_predecode;
    logic ftq_full;
    logic ras_full;
    logic l2_read_lost;
    logic icache_access;
    logic icache_miss;
    logic itlb_access;
    logic itlb_miss;
    logic fill_issued;
    logic prefetch_issued;
    logic uop_cache_access;
    logic uop_cache_hit;
    logic bus_stall;
    logic bus_empty;
    logic block_committed;
  } perf_events_t;

  // Predicted branch slot of a fetch block
  typedef struct packed {
    logic                valid;
    br_kind_e            kind;
    logic [OFFSET_W-1:0] offset;
    logic                rvc;
    logic                taken;
  } slot_pred_t;

  // Source of a block's end and target
  typedef enum logic [2:0] {
    SRC_NONE      = 3'd0,
    SRC_L0        = 3'd1,
    SRC_L1        = 3'd2,
    SRC_L2        = 3'd3,
    SRC_PREDECODE = 3'd4
  } btb_src_e;

  // Provider of a slot's direction
  typedef enum logic [3:0] {
    DIR_NONE = 4'd0,
    DIR_BASE = 4'd1,
    DIR_T1   = 4'd2,
    DIR_T2   = 4'd3,
    DIR_T3   = 4'd4,
    DIR_T4   = 4'd5,
    DIR_T5   = 4'd6,
    DIR_T6   = 4'd7,
    DIR_T7   = 4'd8,
    DIR_T8   = 4'd9,
    DIR_SC   = 4'd10,
    DIR_LOOP = 4'd11,
    DIR_L0   = 4'd12
  } dir_src_e;

  // Provider of a taken slot's target
  typedef enum logic [1:0] {
    TGT_BTB    = 2'd0,
    TGT_RAS    = 2'd1,
    TGT_ITTAGE = 2'd2
  } tgt_src_e;

  // Prediction of one fetch block as held by the FTQ
  typedef struct packed {
    logic [VADDR_W-1:0]     start;
    logic [OFFSET_W-1:0]    end_offset;
    logic                   taken;
    logic [VADDR_W-1:0]     target;
    slot_pred_t [SLOTS-1:0] slots;
    btb_src_e               btb_src;
    dir_src_e [SLOTS-1:0]   dir_src;
    tgt_src_e               tgt_src;
  } block_pred_t;

  // Fetch request from the FTQ to F1
  typedef struct packed {
    logic [FTQ_IDX_W-1:0]  ftq_idx;
    logic [VADDR_W-1:0]    start;
    logic [VADDR_HI_W-1:0] start_hi;
    logic                  restart;
  } fetch_req_t;

  // Fetch fault of one part of a block
  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } fetch_fault_t;

  // Branch found by predecode
  typedef struct packed {
    logic                valid;
    br_kind_e            kind;
    logic [OFFSET_W-1:0] offset;
    logic                rvc;
    logic [VADDR_W-1:0]  target;
  } pd_branch_t;

  // Predecode information written to the FTQ for training
  typedef struct packed {
    logic [PARCELS-1:0]     inst_end;
    logic [PARCELS-1:0]     br_end;
    logic [PARCELS-1:0]     call_end;
    logic [PARCELS-1:0]     ret_end;
    pd_branch_t [SLOTS-1:0] first;
    logic                   more;
  } pd_info_t;

  // Micro-op as the micro-op cache stores it. Delivery adds pc, FTQ index, block_last, the
  // prediction and the exception fields (an illegal one takes raw as tval).
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic                rvc;
    logic [31:0]         raw;
    uop_op_e             op;
    fu_e                 fu;
    reg_type_e           rd_type;
    logic [4:0]          rd;
    reg_type_e           rs1_type;
    logic [4:0]          rs1;
    reg_type_e           rs2_type;
    logic [4:0]          rs2;
    reg_type_e           rs3_type;
    logic [4:0]          rs3;
    logic [31:0]         imm;
    logic [2:0]          rm;
    logic                aq;
    logic                rl;
    br_kind_e            br_kind;
    logic                illegal;
  } uc_uop_t;

  // First parcel of an instruction that a block leaves unfinished
  typedef struct packed {
    logic                valid;
    logic [PARCEL_W-1:0] parcel;
  } uc_carry_t;

  // Lookup result of a block in F2
  typedef struct packed {
    logic                        hit;
    logic                        no_fill;
    logic                        carry_in;
    logic [OFFSET_W-1:0]         end_offset;
    logic [PARCELS-1:0]          covered;
    logic [UC_COUNT_W-1:0]       count;
    uc_uop_t [UC_BLOCK_UOPS-1:0] uops;
    pd_info_t                    pd_info;
    uc_carry_t                   carry_out;
  } uc_hit_t;

  // Decoded block offered to the micro-op cache
  typedef struct packed {
    logic [VADDR_W-1:0]          start;
    logic                        carry_in;
    logic [PPN_W-1:0]            ppn;
    logic [OFFSET_W-1:0]         end_offset;
    logic [UC_COUNT_W-1:0]       count;
    uc_uop_t [UC_BLOCK_UOPS-1:0] uops;
    pd_info_t                    pd_info;
    uc_carry_t                   carry_out;
  } uc_fill_t;

  // One micro-op cache line as stored in its way's RAM row
  typedef struct packed {
    logic [UC_TAG_W-1:0]        tag;
    logic                       carry_in;
    logic                       second;
    logic [PPN_W-1:0]           ppn;
    logic [OFFSET_W-1:0]        end_offset;
    logic [UC_COUNT_W-1:0]      count;
    uc_uop_t [UC_LINE_UOPS-1:0] uops;
    pd_info_t                   pd_info;
    uc_carry_t                  carry_out;
  } uc_line_t;

  // Micro-op cache set and tag of a block start
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [UC_SET_W-1:0] uc_set_of(logic [VADDR_W-1:0] start);
    return start[UC_SET_LSB+:UC_SET_W];
  endfunction

  function automatic logic [UC_TAG_W-1:0] uc_tag_of(logic [VADDR_W-1:0] start);
    return {start[VADDR_W-1:UC_SET_LSB+UC_SET_W], start[UC_SET_LSB-1:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Block from F2 to delivery, with its bytes and its micro-op cache lookup
  typedef struct packed {
    logic [FTQ_IDX_W-1:0]             ftq_idx;
    logic [VADDR_W-1:0]               start;
    logic [VADDR_HI_W-1:0]            start_hi;
    logic                             restart;
    logic                             parcels_valid;
    logic [PARCELS-1:0][PARCEL_W-1:0] parcels;
    logic [OFFSET_W:0]                split;
    fetch_fault_t                     fault_lo;
    fetch_fault_t                     fault_hi;
    logic                             page_cross;
    logic [PPN_W-1:0]                 ppn_lo;
    uc_hit_t                          uc;
  } fetch_resp_t;

  // Predecode redirect to the prediction pipeline
  typedef struct packed {
    logic [FTQ_IDX_W-1:0] ftq_idx;
    block_pred_t          pred;
  } pd_redirect_t;

  // Final prediction read by the decode path
  typedef struct packed {
    logic        valid;
    logic        final_pred;
    block_pred_t pred;
  } ftq_final_t;

  // Flush of the fetch side, everything younger than ftq_idx, or all. Under a P2 override,
  // keep_next spares a same-cycle fetch request for ftq_next(ftq_idx), which is the new block.
  typedef struct packed {
    logic                 valid;
    logic                 all;
    logic                 keep_next;
    logic [FTQ_IDX_W-1:0] ftq_idx;
  } flush_t;

  // Sources of an accepted redirect or override
  typedef enum logic [2:0] {
    RSRC_BACKEND   = 3'd0,
    RSRC_PREDECODE = 3'd1,
    RSRC_P2        = 3'd2,
    RSRC_P3        = 3'd3,
    RSRC_P4        = 3'd4,
    RSRC_RESET     = 3'd5
  } redirect_src_e;

  // Position of an FTQ index counted from the oldest entry
  function automatic logic [FTQ_IDX_W-1:0] ftq_age(logic [FTQ_IDX_W-1:0] idx,
                                                   logic [FTQ_IDX_W-1:0] head);
    logic [FTQ_IDX_W:0] diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (diff[FTQ_IDX_W]) diff = diff + (FTQ_IDX_W + 1)'(FTQ_ENTRIES);
    return diff[FTQ_IDX_W-1:0];
  endfunction

  // Next FTQ index around the ring
  function automatic logic [FTQ_IDX_W-1:0] ftq_next(logic [FTQ_IDX_W-1:0] idx);
    return (idx == FTQ_IDX_W'(FTQ_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  // Prediction side types and index functions

  localparam int unsigned L0_TAG_W = VADDR_W - 1;
  localparam int unsigned L0_IDX_W = $clog2(L0_ENTRIES);
  localparam int unsigned L1_SET_W = $clog2(L1_SETS);
  localparam int unsigned L1_WAY_W = $clog2(L1_WAYS);
  localparam int unsigned L1_TAG_W = 16;
  localparam int unsigned T0_ROW_W = $clog2(T0_ROWS);
  localparam int unsigned CTR_W = 2;
  localparam int unsigned SWEEP_CYCLES = 4096;
  localparam int unsigned TRAIN_FWD_DEPTH = 8;

  // Branch slot of a BTB entry
  typedef struct packed {
    logic                valid;
    br_kind_e            kind;
    logic [OFFSET_W-1:0] offset;
    logic                rvc;
    logic [VADDR_W-1:0]  target;
  } btb_slot_t;

  // BTB entry shared by L0 and L1
  typedef struct packed {
    logic [OFFSET_W-1:0]   end_offset;
    btb_slot_t [SLOTS-1:0] slots;
  } btb_entry_t;

  // One L1 way as stored in its RAM
  typedef struct packed {
    logic [L1_TAG_W-1:0] tag;
    btb_entry_t          entry;
  } l1_line_t;

  // L0 entry with its P1 prediction worked out at training
  typedef struct packed {
    logic [L0_TAG_W-1:0]    tag;
    btb_entry_t             entry;
    logic [OFFSET_W-1:0]    end_offset;
    logic                   taken;
    logic [VADDR_W-1:0]     target;
    slot_pred_t [SLOTS-1:0] slots;
  } l0_entry_t;

  // Two bimodal counters of one T0 row, indexed by slot
  typedef logic [SLOTS-1:0][CTR_W-1:0] t0_row_t;

  // ---------------------------------------------------------------------------
  // History, checkpoints and the tagged tables
  // ---------------------------------------------------------------------------

  // History sizes, shrunk only by the formal build of the history manager
`ifdef DIF_HIST_FORMAL
  localparam int unsigned GHIST_BITS = 32;
  localparam int unsigned HIST_LENGTHS = 3;
  localparam int unsigned TAGE_ROW_W = 4;
  localparam int unsigned TAGE_TAG_MAX_W = 7;
  localparam int unsigned SMALL_ROW_W = 3;
`else
  localparam int unsigned GHIST_BITS = 2048;
  localparam int unsigned HIST_LENGTHS = 8;
  localparam int unsigned TAGE_ROW_W = $clog2(TAGE_ROWS);
  localparam int unsigned TAGE_TAG_MAX_W = 11;
  localparam int unsigned SMALL_ROW_W = $clog2(ITTAGE_ROWS);
`endif
  localparam int unsigned GHIST_PTR_W = $clog2(GHIST_BITS);
  localparam int unsigned PHIST_W = 16;
  localparam int unsigned LEAVE_BITS = 4;
  localparam int unsigned TAGE_CTR_W = 3;
  localparam int unsigned TAGE_U_W = 2;
  localparam int unsigned USE_ALT_W = 4;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned U_RESET_PERIOD_DEFAULT = 262144;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

`ifdef DIF_HIST_FORMAL
  // Reduced lengths and tag widths of the formal build
  function automatic int unsigned hist_length(int unsigned i);
    case (i)
      0: return 6;
      1: return 9;
      default: return 13;
    endcase
  endfunction

  function automatic int unsigned tage_tag_w(int unsigned i);
    case (i)
      0: return 7;
      1: return 4;
      default: return 5;
    endcase
  endfunction
`else
  // History length of series entry i, shared by every history-indexed table
  function automatic int unsigned hist_length(int unsigned i);
    case (i)
      0: return 6;
      1: return 12;
      2: return 26;
      3: return 54;
      4: return 112;
      5: return 232;
      6: return 481;
      default: return 1000;
    endcase
  endfunction

  // Partial tag width of tagged table T(i+1)
  function automatic int unsigned tage_tag_w(int unsigned i);
    case (i)
      0, 1: return 8;
      2, 3: return 9;
      4, 5: return 10;
      default: return 11;
    endcase
  endfunction
`endif

  // Path history bits hashed into the row of tagged table T(i+1)
  function automatic int unsigned tage_path_bits(int unsigned i);
    case (i)
      0: return 4;
      1: return 8;
      default: return 10;
    endcase
  endfunction

  // Folds of one history length. Bits above a table's own width are zero.
  // index_small is the row fold of the 512-row tables (ITTAGE and the corrector).
  typedef struct packed {
    logic [TAGE_ROW_W-1:0]     index;
    logic [TAGE_TAG_MAX_W-1:0] tag;
    logic [TAGE_TAG_MAX_W-2:0] tag_short;
    logic [SMALL_ROW_W-1:0]    index_small;
  } hist_fold_t;

  // Speculative history before a block's own update, kept per FTQ entry
  typedef struct packed {
    logic [GHIST_PTR_W-1:0]                  head;
    logic [PHIST_W-1:0]                      path;
    hist_fold_t [HIST_LENGTHS-1:0]           folds;
    logic [HIST_LENGTHS-1:0][LEAVE_BITS-1:0] leave;
  } hist_ckpt_t;

  // History bits and path bits that one block adds
  typedef struct packed {
    logic [1:0] count;
    logic [1:0] bits;
    logic       taken;
    logic [1:0] path_bits;
  } hist_update_t;

  // History added by a block's prediction, older slot in bits[0]
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hist_update_t hist_update_of(block_pred_t pred);
    hist_update_t update;
    logic [1:0] end_low;
    update = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pred.slots[slot].valid && (pred.slots[slot].kind == BR_COND)) begin
        update.bits[update.count[0]] = pred.slots[slot].taken;
        update.count = update.count + 1'b1;
      end
    end
    end_low          = pred.end_offset[1:0];
    update.taken     = pred.taken;
    update.path_bits = pred.taken ? (pred.start[2:1] + end_low) : 2'b00;
    return update;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One bank of a tagged table row
  typedef struct packed {
    logic                      valid;
    logic [TAGE_CTR_W-1:0]     ctr;
    logic [TAGE_TAG_MAX_W-1:0] tag;
    logic [TAGE_U_W-1:0]       u;
  } tage_entry_t;

  // What one slot read from the tagged tables at prediction
  typedef struct packed {
    logic [TAGE_TABLES-1:0]                 hit;
    logic [TAGE_TABLES-1:0][TAGE_CTR_W-1:0] ctr;
    logic [TAGE_TABLES-1:0][TAGE_U_W-1:0]   u;
    dir_src_e                               provider;
    dir_src_e                               alt;
    logic                                   alt_used;
    logic                                   taken;
  } tage_slot_meta_t;

  // Rows, tags and reads of a block, kept for training
  typedef struct packed {
    logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0]     row;
    logic [TAGE_TABLES-1:0][TAGE_TAG_MAX_W-1:0] tag;
    logic                                       epoch;
    tage_slot_meta_t [SLOTS-1:0]                slots;
  } tage_meta_t;

  // Training write of one tagged table row, with field enables per bank
  typedef struct packed {
    logic                    valid;
    logic [TAGE_ROW_W-1:0]   row;
    logic [SLOTS-1:0]        ctr_we;
    logic [SLOTS-1:0]        tag_we;
    logic [SLOTS-1:0]        u_we;
    tage_entry_t [SLOTS-1:0] data;
  } tage_write_t;

  // Committed block handed from the BTB and T0 training to TAGE training
  typedef struct packed {
    logic             valid;
    logic [SLOTS-1:0] train;
    logic [SLOTS-1:0] outcome;
    t0_row_t          t0_ctr;
    tage_meta_t       meta;
  } tage_train_t;

  // ---------------------------------------------------------------------------
  // Return stack
  // ---------------------------------------------------------------------------

  // Sizes, shrunk only by the formal build of the return stack
`ifdef DIF_RAS_FORMAL
  localparam int unsigned RAS_DEPTH = 4;
  localparam int unsigned RAS_INFLIGHT = 4;
  localparam int unsigned RAS_SEQ_W = 4;
`else
  localparam int unsigned RAS_DEPTH = RAS_ENTRIES;
  localparam int unsigned RAS_INFLIGHT = 16;
  localparam int unsigned RAS_SEQ_W = 7;
`endif
  localparam int unsigned RAS_SLOTS = RAS_DEPTH + RAS_INFLIGHT;
  localparam int unsigned RAS_POS_W = $clog2(RAS_SLOTS);
  localparam int unsigned RAS_DEPTH_W = $clog2(RAS_DEPTH + 1);
  localparam int unsigned RAS_IB_W = $clog2(RAS_INFLIGHT);
  localparam int unsigned RAS_ADDR_W = VADDR_W - 1;

  // Stack operation of a block
  typedef enum logic [1:0] {
    RAS_NONE = 2'd0,
    RAS_PUSH = 2'd1,
    RAS_POP  = 2'd2,
    RAS_SWAP = 2'd3
  } ras_op_e;

  // Operation with the return address of a push
  typedef struct packed {
    ras_op_e               op;
    logic [RAS_ADDR_W-1:0] addr;
  } ras_update_t;

  // Reference to an in-flight push
  typedef struct packed {
    logic                 valid;
    logic [RAS_SEQ_W-1:0] seq;
  } ras_ref_t;

  // Speculative return stack state before a block's own operation
  typedef struct packed {
    ras_ref_t               top;
    logic [RAS_POS_W-1:0]   pos;
    logic [RAS_DEPTH_W-1:0] depth;
    logic [RAS_SEQ_W-1:0]   nseq;
  } ras_ckpt_t;

  // Checkpoint of a block: history and return stack before its own update
  typedef struct packed {
    hist_ckpt_t hist;
    ras_ckpt_t  ras;
  } ckpt_t;

  // ---------------------------------------------------------------------------
  // ITTAGE
  // ---------------------------------------------------------------------------

  localparam int unsigned ITTAGE_ROW_W = $clog2(ITTAGE_ROWS);
  localparam int unsigned ITTAGE_TAG_MAX_W = 11;
  localparam int unsigned ITTAGE_CTR_W = 2;
  localparam int unsigned ITTAGE_FIRST_LENGTH = 2;
  localparam int unsigned REGIONS = 16;
  localparam int unsigned REGION_PTR_W = $clog2(REGIONS);
  localparam int unsigned REGION_LOW = 20;
  localparam int unsigned REGION_W = VADDR_W - REGION_LOW;
  localparam int unsigned REGION_OFFSET_W = REGION_LOW - 1;
  localparam int unsigned ITTAGE_SRC_W = 3;
  localparam logic [ITTAGE_SRC_W-1:0] ITTAGE_SRC_BASE = 3'd0;
  localparam logic [ITTAGE_SRC_W-1:0] ITTAGE_SRC_NONE = 3'd7;

  // Tag width of tagged table I(i+1), equal to that of TAGE table T(i+3)
  function automatic int unsigned ittage_tag_w(int unsigned i);
    case (i)
      0, 1: return 9;
      2, 3: return 10;
      default: return 11;
    endcase
  endfunction

  // Target as stored: region pointer and bits 19:1
  typedef struct packed {
    logic [REGION_PTR_W-1:0]    region;
    logic [REGION_OFFSET_W-1:0] offset;
  } itt_target_t;

  // Entry of the base table or of a tagged table (tag and u used)
  typedef struct packed {
    logic                        valid;
    logic [ITTAGE_TAG_MAX_W-1:0] tag;
    itt_target_t                 target;
    logic [ITTAGE_CTR_W-1:0]     ctr;
    logic                        u;
  } itt_entry_t;

  // Region table entry
  typedef struct packed {
    logic                valid;
    logic [REGION_W-1:0] high;
  } itt_region_t;

  // What a block read from ITTAGE at prediction, kept for training.
  // Table 0 is the base table and 1 to 6 are I1 to I6. alt is the next
  // lower hit below the provider, else the base table whatever its valid bit.
  // provider_high is the region that the provider's pointer named in P2.
  typedef struct packed {
    logic [ITTAGE_TABLES:0][ITTAGE_ROW_W-1:0]     row;
    logic [ITTAGE_TABLES:1][ITTAGE_TAG_MAX_W-1:0] tag;
    logic [ITTAGE_TABLES:1]                       hit;
    logic [ITTAGE_TABLES:1]                       u;
    logic                                         base_valid;
    logic [ITTAGE_SRC_W-1:0]                      provider;
    itt_entry_t                                   provider_entry;
    logic [REGION_W-1:0]                          provider_high;
    logic [ITTAGE_SRC_W-1:0]                      alt;
    itt_target_t                                  alt_target;
    logic [ITTAGE_SRC_W-1:0]                      used;
    logic [VADDR_W-1:1]                           used_address;
  } itt_meta_t;

  // Training write of one ITTAGE table, with field enables
  typedef struct packed {
    logic                    valid;
    logic [ITTAGE_ROW_W-1:0] row;
    logic                    tag_we;
    logic                    target_we;
    logic                    ctr_we;
    logic                    u_we;
    itt_entry_t              data;
  } itt_write_t;

  // Committed block handed to ITTAGE training
  typedef struct packed {
    logic               valid;
    logic [VADDR_W-1:0] target;
    itt_meta_t          meta;
  } itt_train_t;

  // ---------------------------------------------------------------------------
  // Statistical corrector
  // ---------------------------------------------------------------------------

  localparam int unsigned SC_TABLES = 4;
  localparam int unsigned SC_ROWS = 512;
  localparam int unsigned SC_ROW_W = $clog2(SC_ROWS);
  localparam int unsigned SC_CTR_W = 6;
  localparam int unsigned SC_PART_W = 9;
  localparam int unsigned SC_SUM_W = 10;
  localparam int unsigned SC_THETA_W = 8;
  localparam int unsigned SC_TC_W = 6;
  localparam logic [SC_THETA_W-1:0] SC_THETA_RESET = 8'd24;
  localparam logic [SC_THETA_W-1:0] SC_THETA_MIN = 8'd8;
  localparam logic [SC_THETA_W-1:0] SC_THETA_MAX = 8'd255;

  // Two signed counters of one corrector row, indexed by slot
  typedef logic [SLOTS-1:0][SC_CTR_W-1:0] sc_row_t;

  // Rows and counters that a block read from the corrector, kept for training
  typedef struct packed {
    logic [SC_TABLES-1:0][SC_ROW_W-1:0] row;
    sc_row_t [SC_TABLES-1:0]            ctr;
  } sc_meta_t;

  // Partial sum of one slot, formed in P2: the four (2c + 1) terms
  typedef logic [SLOTS-1:0][SC_PART_W-1:0] sc_part_t;

  // Training write of one corrector table, with bank enables
  typedef struct packed {
    logic                valid;
    logic [SC_ROW_W-1:0] row;
    logic [SLOTS-1:0]    we;
    sc_row_t             data;
  } sc_write_t;

  // Committed block handed to corrector training. sum is recomputed from the
  // counters read at prediction and TAGE's counter, as the block saw them.
  typedef struct packed {
    logic                           valid;
    logic [SLOTS-1:0]               train;
    logic [SLOTS-1:0]               outcome;
    logic [SLOTS-1:0][SC_SUM_W-1:0] sum;
    sc_meta_t                       meta;
  } sc_train_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Partial sum of one slot: the four (2c + 1) terms
  function automatic logic [SC_PART_W-1:0] sc_part(sc_row_t [SC_TABLES-1:0] ctr, int unsigned slot);
    logic signed [SC_PART_W-1:0] part;
    part = '0;
    for (int unsigned table_i = 0; table_i < SC_TABLES; table_i++) begin
      part = part + {{(SC_PART_W - SC_CTR_W) {ctr[table_i][slot][SC_CTR_W-1]}}, ctr[table_i][slot]} +
          {{(SC_PART_W - SC_CTR_W) {ctr[table_i][slot][SC_CTR_W-1]}}, ctr[table_i][slot]} + 1'b1;
    end
    return part;
  endfunction

  // TAGE term 8 * T of one slot, from the counter that gave TAGE's direction
  function automatic logic [SC_SUM_W-1:0] sc_tage_term(tage_slot_meta_t slot_meta,
                                                       logic [CTR_W-1:0] t0_ctr);
    dir_src_e                     source;
    logic signed [SC_SUM_W-1:0]   term;
    logic signed [TAGE_CTR_W-1:0] ctr;
    source = slot_meta.alt_used ? slot_meta.alt : slot_meta.provider;
    if (source >= DIR_T1 && source <= DIR_T8) begin
      ctr  = slot_meta.ctr[$clog2(TAGE_TABLES)'(source - DIR_T1)];
      term = 8 * (2 * SC_SUM_W'(ctr) + 1);
    end else begin
      term = 8 * (2 * $signed({1'b0, t0_ctr}) - 3);
    end
    return term;
  endfunction

  // Full sum of one slot
  function automatic logic [SC_SUM_W-1:0] sc_sum(logic [SC_PART_W-1:0] part,
                                                 logic [SC_SUM_W-1:0] term);
    return {{(SC_SUM_W - SC_PART_W) {part[SC_PART_W-1]}}, part} + term;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Loop predictor
  // ---------------------------------------------------------------------------

  localparam int unsigned LOOP_WAYS = 4;
  localparam int unsigned LOOP_SETS = LOOP_ENTRIES / LOOP_WAYS;
  localparam int unsigned LOOP_SET_W = $clog2(LOOP_SETS);
  localparam int unsigned LOOP_WAY_W = $clog2(LOOP_WAYS);
  localparam int unsigned LOOP_TAG_W = 14;
  localparam int unsigned LOOP_KEY_W = 18;
  localparam int unsigned LOOP_CNT_W = 10;
  localparam int unsigned LOOP_CONF_W = 2;
  localparam int unsigned LOOP_AGE_W = 3;
  localparam int unsigned LOOP_TRACKERS = 4;
  localparam int unsigned LOOP_TRK_W = $clog2(LOOP_TRACKERS);

  // Loop entry
  typedef struct packed {
    logic                   valid;
    logic [LOOP_TAG_W-1:0]  tag;
    logic                   dir;
    logic [LOOP_CNT_W-1:0]  trip;
    logic [LOOP_CNT_W-1:0]  count;
    logic [LOOP_CONF_W-1:0] conf;
    logic [LOOP_AGE_W-1:0]  age;
  } loop_entry_t;

  // Speculative iteration count of one loop branch
  typedef struct packed {
    logic                  valid;
    logic [LOOP_KEY_W-1:0] key;
    logic                  dir;
    logic [LOOP_CNT_W-1:0] count;
    logic                  begun;
  } loop_tracker_t;

  // Trackers before a block's own P3 update, kept per FTQ entry
  typedef struct packed {
    loop_tracker_t [LOOP_TRACKERS-1:0] trk;
    logic [LOOP_TRK_W-1:0]             ptr;
  } loop_ckpt_t;

  // Entry found in P2 for one slot, registered for P3
  typedef struct packed {
    logic                  hit;
    logic                  dir;
    logic [LOOP_CNT_W-1:0] trip;
    logic                  confident;
  } loop_hit_t;

  // Outcome of one conditional slot applied to the trackers
  typedef struct packed {
    logic                  valid;
    logic [LOOP_KEY_W-1:0] key;
    logic                  taken;
  } loop_outcome_t;

  // Committed block handed to loop training. start is the key of offset 0,
  // branch_end the predecode branch ends, and wrong marks a conditional slot
  // at a committed branch end that was mispredicted.
  typedef struct packed {
    logic                              valid;
    logic [LOOP_KEY_W-1:0]             start;
    logic [PARCELS-1:0]                committed;
    logic [PARCELS-1:0]                branch_end;
    logic [PARCELS-1:0]                taken;
    logic [SLOTS-1:0]                  wrong;
    logic [SLOTS-1:0]                  outcome;
    logic [SLOTS-1:0][LOOP_KEY_W-1:0]  key;
  } loop_train_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Loop key of the parcel at an end offset: bits 18:1 of its address
  function automatic logic [LOOP_KEY_W-1:0] loop_key(logic [VADDR_W-1:0] start,
                                                     logic [OFFSET_W-1:0] offset);
    logic [VADDR_W-1:0] addr;
    addr = start + {(VADDR_W - OFFSET_W - 1)'(0), offset, 1'b0};
    return addr[LOOP_KEY_W:1];
  endfunction

  // Loop set and tag of a key
  function automatic logic [LOOP_SET_W-1:0] loop_set(logic [LOOP_KEY_W-1:0] key);
    return key[3:0] ^ key[7:4];
  endfunction

  function automatic logic [LOOP_TAG_W-1:0] loop_tag(logic [LOOP_KEY_W-1:0] key);
    return key[17:4];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // L2 BTB
  // ---------------------------------------------------------------------------

  localparam int unsigned L2_SET_W = $clog2(L2_SETS);
  localparam int unsigned L2_WAY_W = $clog2(L2_WAYS);
  localparam int unsigned L2_TAG_W = 16;
  localparam int unsigned L2_FWD_DEPTH = 8;

  // One L2 way as stored in its RAM. The round bits of a set encode its
  // replacement pointer.
  typedef struct packed {
    logic                valid;
    logic                round;
    logic [L2_TAG_W-1:0] tag;
    btb_entry_t          entry;
  } l2_line_t;

  // L2 lookup of a block, kept for training. lost is set when the block got
  // no lookup because an update took the port.
  typedef struct packed {
    logic                lost;
    logic                hit;
    logic [L2_WAY_W-1:0] way;
  } l2_meta_t;

  // Committed block handed to L2 training. used is the entry the block was
  // predicted with (L1, L0 or L2), entry the new one. mask names the slot
  // whose target ITTAGE owns, l1_found is set when the block hit the L1 or
  // a forwarded L1 write, l1_holds when that entry also matches the new one,
  // and l2_same when the L2 lookup hit an entry that matches used.
  typedef struct packed {
    logic               valid;
    logic [VADDR_W-1:0] start;
    l2_meta_t           meta;
    logic [SLOTS-1:0]   mask;
    logic               l1_found;
    logic               l1_holds;
    logic               l2_same;
    btb_entry_t         used;
    btb_entry_t         entry;
  } l2_train_t;

  // Entries match when they are equal outside the targets of masked slots
  function automatic logic btb_match(btb_entry_t first, btb_entry_t second,
                                     logic [SLOTS-1:0] mask);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (mask[slot]) begin
        first.slots[slot].target  = '0;
        second.slots[slot].target = '0;
      end
    end
    return first == second;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // L2 set of a block start
  function automatic logic [L2_SET_W-1:0] l2_set(logic [VADDR_W-1:0] start);
    return start[14:5] ^ {start[4:1], 6'b000000};
  endfunction

  // L2 tag of a block start
  function automatic logic [L2_TAG_W-1:0] l2_tag(logic [VADDR_W-1:0] start);
    return start[30:15] ^ start[46:31] ^ {start[4:1], 12'h000};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Verification trace of the prediction side
  typedef struct packed {
    logic                    alloc_valid;
    logic [FTQ_IDX_W-1:0]    alloc_idx;
    block_pred_t             alloc_pred;
    hist_ckpt_t              alloc_hist;
    ras_ckpt_t               alloc_ras;
    logic                    final_valid;
    logic [FTQ_IDX_W-1:0]    final_idx;
    block_pred_t             final_pred;
    dir_src_e [SLOTS-1:0]    final_alt;
    logic [SLOTS-1:0]        final_alt_used;
    logic [ITTAGE_SRC_W-1:0] final_it_provider;
    logic                    redirect_valid;
    redirect_src_e           redirect_src;
    logic [FTQ_IDX_W-1:0]    redirect_idx;
    logic [VADDR_W-1:0]      redirect_target;
    logic                    train_valid;
    logic [FTQ_IDX_W-1:0]    train_idx;
    logic                    train_tage_valid;
    logic [SLOTS-1:0][3:0]   train_alloc;
    logic [SLOTS-1:0]        train_decay;
    logic                    u_reset;
    logic                    train_it_valid;
    logic [ITTAGE_SRC_W-1:0] train_it_alloc;
    logic                    ras_commit;
    ras_op_e                 ras_commit_op;
    logic                    alloc_l2_lost;
    loop_ckpt_t              final_loop;
    logic                    final4_valid;
    logic [FTQ_IDX_W-1:0]    final4_idx;
    block_pred_t             final4_pred;
    dir_src_e [SLOTS-1:0]    final4_alt;
    logic [SLOTS-1:0]        final4_alt_used;
    logic [ITTAGE_SRC_W-1:0] final4_it_provider;
    loop_ckpt_t              final4_loop;
    logic [SC_THETA_W-1:0]   sc_theta;
    logic                    l2_write;
    logic                    l2_busy;
    logic [FTQ_IDX_W-1:0]    head;
    logic                    sweep_busy;
    logic [BUS_SLOTS-1:0]    bus_cached;
    logic                    resp_valid;
    logic [FTQ_IDX_W-1:0]    resp_idx;
    logic                    resp_uc_hit;
    logic                    resp_no_fill;
    logic                    resp_uc_carry_in;
    logic [PARCELS-1:0]      resp_uc_covered;
    logic [PPN_W-1:0]        resp_ppn;
    logic [OFFSET_W:0]       resp_split;
    logic                    resp_fault_lo;
    logic                    resp_fault_hi;
    logic                    uc_fill_valid;
    logic [VADDR_W-1:0]      uc_fill_start;
    logic                    uc_fill_carry_in;
    logic [PPN_W-1:0]        uc_fill_ppn;
    logic [OFFSET_W-1:0]     uc_fill_end;
    logic [UC_COUNT_W-1:0]   uc_fill_count;
    logic                    uc_fill_go;
    logic                    uc_busy_skip;
    logic [FTQ_IDX_W-1:0]    uc_busy_skip_idx;
  } trace_t;

  // What training needs from the prediction of a block
  typedef struct packed {
    logic                   l1_hit;
    logic [L1_WAY_W-1:0]    l1_way;
    btb_entry_t             entry;
    t0_row_t                t0_ctr;
    slot_pred_t [SLOTS-1:0] slots;
    tage_meta_t             tage;
    itt_meta_t              ittage;
    sc_meta_t               sc;
    l2_meta_t               l2;
  } pred_meta_t;

  // What training needs from a block's final prediction, written in the cycle
  // the block becomes final. l2_entry is the entry of a block made final from
  // the L2 BTB. l2_same is set when the L2 lookup hit the entry the block used,
  // and l2_same_but when the two differ at most in that slot's target.
  typedef struct packed {
    slot_pred_t [SLOTS-1:0] slots;
    logic                   from_l2;
    logic                   l2_same;
    logic [SLOTS-1:0]       l2_same_but;
    btb_entry_t             l2_entry;
  } pred_final_t;

  // Retired block handed from the FTQ to training, with the stack operation to
  // replay and the slots of the prediction that the entry holds at commit
  typedef struct packed {
    ras_op_e                ras_op;
    logic [VADDR_W-1:0]     start;
    slot_pred_t [SLOTS-1:0] slots;
    logic               pd_valid;
    pd_info_t           pd_info;
    pred_meta_t         meta;
    pred_final_t        final_meta;
  } ftq_retire_t;

  // Winner of redirect and override arbitration. Only a back-end winner sets
  // target_hi, and the address generator forms the upper bits of every other
  // start itself.
  typedef struct packed {
    logic                  valid;
    redirect_src_e         src;
    logic [FTQ_IDX_W-1:0]  ftq_idx;
    logic [VADDR_W-1:0]    target;
    logic [VADDR_HI_W-1:0] target_hi;
  } win_t;

  // Block whose full start gives the upper bits of the start in P1
  typedef enum logic [1:0] {
    BASE_OWN = 2'd0,
    BASE_P2  = 2'd1,
    BASE_P3  = 2'd2,
    BASE_P4  = 2'd3
  } base_src_e;

  // ---------------------------------------------------------------------------
  // Delivery side: predecoded blocks, instruction buffer and micro-op queue
  // ---------------------------------------------------------------------------

  localparam int unsigned IBUF_ENTRIES = 24;
  localparam int unsigned IBUF_PTR_W = $clog2(IBUF_ENTRIES);
  localparam int unsigned IBUF_CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam int unsigned UOPQ_ENTRIES = 80;
  localparam int unsigned UOPQ_IN_LANES = 2 * UC_LINE_UOPS;
  localparam int unsigned UOPQ_BANKS = UOPQ_IN_LANES;
  localparam int unsigned UOPQ_ROWS = UOPQ_ENTRIES / UOPQ_BANKS;
  localparam int unsigned UOPQ_PTR_W = $clog2(UOPQ_ENTRIES);
  localparam int unsigned UOPQ_CNT_W = $clog2(UOPQ_ENTRIES + 1);
  localparam int unsigned PARCEL_CNT_W = $clog2(PARCELS + 1);
  localparam int unsigned DECODE_CNT_W = $clog2(DECODE_WIDTH + 1);
  localparam int unsigned BUS_CNT_W = $clog2(BUS_SLOTS + 1);

  // Block leaving predecode for the aligner
  typedef struct packed {
    logic [FTQ_IDX_W-1:0]             ftq_idx;
    logic [VADDR_W-1:0]               start;
    logic [VADDR_HI_W-1:0]            start_hi;
    logic [PARCELS-1:0][PARCEL_W-1:0] parcels;
    logic                             carry_in;
    logic [PARCEL_W-1:0]              carry_parcel;
    logic [PARCELS-1:0]               inst_end;
    logic [PARCELS-1:0]               inst_rvc;
    logic [PARCELS-1:0]               parcel_fault;
    logic [OFFSET_W:0]                split;
    exc_cause_e                       cause_lo;
    exc_cause_e                       cause_hi;
    logic [OFFSET_W-1:0]              end_offset;
    logic                             taken;
    logic [VADDR_W-1:0]               target;
  } pd_block_t;

  // One instruction in the instruction buffer
  typedef struct packed {
    logic [VADDR_W-1:0]    pc;
    logic [VADDR_HI_W-1:0] pc_hi;
    logic [FTQ_IDX_W-1:0]  ftq_idx;
    logic [OFFSET_W-1:0]   offset;
    logic [31:0]           raw;
    logic                  rvc;
    logic                  block_last;
    logic                  pred_taken;
    logic [VADDR_W-1:0]    target;
    fetch_fault_t          fault;
  } inst_entry_t;

  // A flush drops the block with this index
  function automatic logic flush_drops(flush_t flush, logic [FTQ_IDX_W-1:0] head,
                                       logic [FTQ_IDX_W-1:0] idx);
    return flush.valid && (flush.all || (ftq_age(idx, head) > ftq_age(flush.ftq_idx, head)));
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch side: ITLB, instruction cache and fills
  // ---------------------------------------------------------------------------

  localparam int unsigned IC_OFFSET_W = $clog2(IC_LINE_BYTES);
  localparam int unsigned IC_SET_W = $clog2(IC_SETS);
  localparam int unsigned IC_WAY_W = $clog2(IC_WAYS);
  localparam int unsigned IC_LINE_W = PADDR_W - IC_OFFSET_W;
  localparam int unsigned IC_TAG_W = PPN_W;
  localparam int unsigned IC_HALF_W = BLOCK_BYTES * 8;
  localparam int unsigned FILL_ID_W = $clog2(FILL_BUFFERS);
  localparam int unsigned ITLB_IDX_W = $clog2(ITLB_ENTRIES);
  localparam int unsigned PAGE_LEVEL_BITS = 9;

  // Translation of one page for fetch
  typedef struct packed {
    logic             miss;
    fetch_fault_t     fault;
    logic [PPN_W-1:0] ppn;
  } xlat_t;

  // ITLB entry
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [1:0]        level;
    logic [ASID_W-1:0] asid;
    logic              g;
    logic              x;
    logic              u;
    logic [PPN_W-1:0]  ppn;
  } itlb_entry_t;

  // Fill buffer states
  typedef enum logic [2:0] {
    FILL_FREE = 3'd0,
    FILL_REQ  = 3'd1,
    FILL_WAIT = 3'd2,
    FILL_FULL = 3'd3,
    FILL_LAST = 3'd4
  } fill_state_e;

  // State of one part (line and page) of the block in F2
  typedef enum logic [2:0] {
    PART_DONE   = 3'd0,
    PART_XLAT   = 3'd1,
    PART_LOOKUP = 3'd2,
    PART_FILL   = 3'd3
  } part_state_e;

  // Index functions take the whole block start and use a field of it.
  /* verilator lint_off UNUSEDSIGNAL */

  // L1 BTB set of a block start. Consecutive blocks differ in start[12:5].
  function automatic logic [L1_SET_W-1:0] l1_set(logic [VADDR_W-1:0] start);
    return start[12:5] ^ {start[4:1], 4'b0000};
  endfunction

  // L1 BTB tag of a block start
  function automatic logic [L1_TAG_W-1:0] l1_tag(logic [VADDR_W-1:0] start);
    return start[28:13] ^ start[44:29] ^ {start[4:1], 12'h000};
  endfunction

  // T0 row of a block start
  function automatic logic [T0_ROW_W-1:0] t0_row(logic [VADDR_W-1:0] start);
    return start[12:1] ^ start[24:13];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Address after the parcel at an end offset
  function automatic logic [VADDR_W-1:0] fall_through(logic [VADDR_W-1:0] start,
                                                      logic [OFFSET_W-1:0] end_offset);
    return start + {(VADDR_W - OFFSET_W - 2)'(0), {1'b0, end_offset} + 1'b1, 1'b0};
  endfunction

  // Block prediction from a BTB entry and the directions of its conditional slots
  function automatic block_pred_t btb_predict(logic [VADDR_W-1:0] start, logic hit,
                                              btb_entry_t entry, logic [SLOTS-1:0] cond_taken,
                                              btb_src_e src, dir_src_e [SLOTS-1:0] cond_src);
    block_pred_t pred;
    logic        ended;
    pred         = '0;
    pred.start   = start;
    pred.tgt_src = TGT_BTB;
    if (!hit) begin
      pred.end_offset = OFFSET_W'(PARCELS - 1);
      pred.target     = start + VADDR_W'(BLOCK_BYTES);
      pred.btb_src    = SRC_NONE;
      return pred;
    end
    pred.btb_src    = src;
    pred.end_offset = entry.end_offset;
    pred.target     = fall_through(start, entry.end_offset);
    ended           = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (entry.slots[slot].valid && !ended) begin
        pred.slots[slot].valid  = 1'b1;
        pred.slots[slot].kind   = entry.slots[slot].kind;
        pred.slots[slot].offset = entry.slots[slot].offset;
        pred.slots[slot].rvc    = entry.slots[slot].rvc;
        if (entry.slots[slot].kind == BR_COND) begin
          pred.slots[slot].taken = cond_taken[slot];
          pred.dir_src[slot]     = cond_src[slot];
        end else begin
          pred.slots[slot].taken = 1'b1;
        end
        if (pred.slots[slot].taken) begin
          ended           = 1'b1;
          pred.taken      = 1'b1;
          pred.end_offset = entry.slots[slot].offset;
          pred.target     = entry.slots[slot].target;
        end
      end
    end
    return pred;
  endfunction

  // A return or a coroutine swap takes its target from the return stack
  function automatic logic pops_stack(br_kind_e kind);
    return (kind == BR_RET) || (kind == BR_SWAP);
  endfunction

  // Kind of the slot that a prediction ends taken at
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic br_kind_e ending_kind(block_pred_t pred);
    br_kind_e kind;
    kind = BR_NONE;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pred.taken && pred.slots[slot].valid && pred.slots[slot].taken &&
          (pred.slots[slot].offset == pred.end_offset)) begin
        kind = pred.slots[slot].kind;
      end
    end
    return kind;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stack operation of a block's prediction: that of its taken slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ras_update_t ras_update_of(block_pred_t pred);
    ras_update_t update;
    logic [VADDR_W-1:0] after;
    update = '0;
    after  = fall_through(pred.start, pred.end_offset);
    if (pred.taken) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (pred.slots[slot].valid && pred.slots[slot].taken &&
            (pred.slots[slot].offset == pred.end_offset)) begin
          case (pred.slots[slot].kind)
            BR_CALL, BR_ICALL: update.op = RAS_PUSH;
            BR_RET: update.op = RAS_POP;
            BR_SWAP: update.op = RAS_SWAP;
            default: update.op = RAS_NONE;
          endcase
        end
      end
    end
    update.addr = after[VADDR_W-1:1];
    return update;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
