// RV64GC instruction decoder

`include "dif_assert.svh"

module dif_decoder
  import dif_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic     [31:0] inst_i,
    output decoded_t        dec_o
);

  localparam logic [6:0] OpcLoad = 7'b0000011;
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcMiscMem = 7'b0001111;
  localparam logic [6:0] OpcOpImm = 7'b0010011;
  localparam logic [6:0] OpcAuipc = 7'b0010111;
  localparam logic [6:0] OpcOpImm32 = 7'b0011011;
  localparam logic [6:0] OpcStore = 7'b0100011;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcAmo = 7'b0101111;
  localparam logic [6:0] OpcOp = 7'b0110011;
  localparam logic [6:0] OpcLui = 7'b0110111;
  localparam logic [6:0] OpcOp32 = 7'b0111011;
  localparam logic [6:0] OpcMadd = 7'b1000011;
  localparam logic [6:0] OpcMsub = 7'b1000111;
  localparam logic [6:0] OpcNmsub = 7'b1001011;
  localparam logic [6:0] OpcNmadd = 7'b1001111;
  localparam logic [6:0] OpcOpFp = 7'b1010011;
  localparam logic [6:0] OpcBranch = 7'b1100011;
  localparam logic [6:0] OpcJalr = 7'b1100111;
  localparam logic [6:0] OpcJal = 7'b1101111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Alt = 7'b0100000;
  localparam logic [6:0] Funct7Muldiv = 7'b0000001;
  localparam logic [6:0] Funct7SfenceVma = 7'b0001001;

  localparam logic [1:0] FmtSingle = 2'b00;
  localparam logic [1:0] FmtDouble = 2'b01;

  localparam logic [2:0] RmReserved5 = 3'b101;
  localparam logic [2:0] RmReserved6 = 3'b110;

  localparam logic [31:0] InstEcall = 32'h0000_0073;
  localparam logic [31:0] InstEbreak = 32'h0010_0073;
  localparam logic [31:0] InstSret = 32'h1020_0073;
  localparam logic [31:0] InstMret = 32'h3020_0073;
  localparam logic [31:0] InstWfi = 32'h1050_0073;

  typedef enum logic [3:0] {
    ImmNone,
    ImmI,
    ImmS,
    ImmB,
    ImmU,
    ImmJ,
    ImmShift,
    ImmCsr,
    ImmFence
  } imm_sel_e;

  logic      [6:0] opcode;
  logic      [2:0] funct3;
  logic      [6:0] funct7;
  logic      [4:0] funct5;
  logic      [1:0] fmt;
  logic      [4:0] rd;
  logic      [4:0] rs1;
  logic      [4:0] rs2;
  logic      [4:0] rs3;
  logic            fmt_valid;
  logic            is_double;

  logic            legal;
  uop_op_e         op;
  fu_e             fu;
  reg_type_e       rd_type;
  reg_type_e       rs1_type;
  reg_type_e       rs2_type;
  reg_type_e       rs3_type;
  imm_sel_e        imm_sel;
  logic            has_rm;
  logic            fp_opcode;
  logic            atomic;
  reg_type_e       rd_type_final;

  // Split the instruction into fields
  assign opcode = inst_i[6:0];
  assign funct3 = inst_i[14:12];
  assign funct7 = inst_i[31:25];
  assign funct5 = inst_i[31:27];
  assign fmt = inst_i[26:25];
  assign rd = inst_i[11:7];
  assign rs1 = inst_i[19:15];
  assign rs2 = inst_i[24:20];
  assign rs3 = inst_i[31:27];
  assign fmt_valid = (fmt == FmtSingle) || (fmt == FmtDouble);
  assign is_double = (fmt == FmtDouble);

  // Decode operation, unit and operand files
  always_comb begin
    legal = 1'b1;
    op = OP_EXCEPTION;
    fu = FU_NONE;
    rd_type = REG_NONE;
    rs1_type = REG_NONE;
    rs2_type = REG_NONE;
    rs3_type = REG_NONE;
    imm_sel = ImmNone;
    has_rm = 1'b0;
    fp_opcode = 1'b0;
    atomic = 1'b0;

    case (opcode)
      OpcLui: begin
        op = OP_LUI;
        fu = FU_ALU;
        rd_type = REG_INT;
        imm_sel = ImmU;
      end

      OpcAuipc: begin
        op = OP_AUIPC;
        fu = FU_ALU;
        rd_type = REG_INT;
        imm_sel = ImmU;
      end

      OpcJal: begin
        op = OP_JAL;
        fu = FU_JUMP;
        rd_type = REG_INT;
        imm_sel = ImmJ;
      end

      OpcJalr: begin
        op = OP_JALR;
        fu = FU_JUMP;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        imm_sel = ImmI;
        legal = (funct3 == 3'b000);
      end

      OpcBranch: begin
        fu = FU_BRANCH;
        rs1_type = REG_INT;
        rs2_type = REG_INT;
        imm_sel = ImmB;
        case (funct3)
          3'b000:  op = OP_BEQ;
          3'b001:  op = OP_BNE;
          3'b100:  op = OP_BLT;
          3'b101:  op = OP_BGE;
          3'b110:  op = OP_BLTU;
          3'b111:  op = OP_BGEU;
          default: legal = 1'b0;
        endcase
      end

      OpcLoad: begin
        fu = FU_LOAD;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        imm_sel = ImmI;
        case (funct3)
          3'b000:  op = OP_LB;
          3'b001:  op = OP_LH;
          3'b010:  op = OP_LW;
          3'b011:  op = OP_LD;
          3'b100:  op = OP_LBU;
          3'b101:  op = OP_LHU;
          3'b110:  op = OP_LWU;
          default: legal = 1'b0;
        endcase
      end

      OpcStore: begin
        fu = FU_STORE;
        rs1_type = REG_INT;
        rs2_type = REG_INT;
        imm_sel = ImmS;
        case (funct3)
          3'b000:  op = OP_SB;
          3'b001:  op = OP_SH;
          3'b010:  op = OP_SW;
          3'b011:  op = OP_SD;
          default: legal = 1'b0;
        endcase
      end

      OpcLoadFp: begin
        fu = FU_LOAD;
        rd_type = REG_FP;
        rs1_type = REG_INT;
        imm_sel = ImmI;
        case (funct3)
          3'b010:  op = OP_FLW;
          3'b011:  op = OP_FLD;
          default: legal = 1'b0;
        endcase
      end

      OpcStoreFp: begin
        fu = FU_STORE;
        rs1_type = REG_INT;
        rs2_type = REG_FP;
        imm_sel = ImmS;
        case (funct3)
          3'b010:  op = OP_FSW;
          3'b011:  op = OP_FSD;
          default: legal = 1'b0;
        endcase
      end

      OpcOpImm: begin
        fu = FU_ALU;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        imm_sel = ImmI;
        case (funct3)
          3'b000: op = OP_ADDI;
          3'b010: op = OP_SLTI;
          3'b011: op = OP_SLTIU;
          3'b100: op = OP_XORI;
          3'b110: op = OP_ORI;
          3'b111: op = OP_ANDI;
          3'b001: begin
            op = OP_SLLI;
            imm_sel = ImmShift;
            legal = (inst_i[31:26] == 6'b000000);
          end
          default: begin
            op = inst_i[30] ? OP_SRAI : OP_SRLI;
            imm_sel = ImmShift;
            legal = ({inst_i[31], inst_i[29:26]} == 5'b00000);
          end
        endcase
      end

      OpcOpImm32: begin
        fu = FU_ALU;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        imm_sel = ImmShift;
        case (funct3)
          3'b000: begin
            op = OP_ADDIW;
            imm_sel = ImmI;
          end
          3'b001: begin
            op = OP_SLLIW;
            legal = (funct7 == Funct7Base);
          end
          3'b101: begin
            op = inst_i[30] ? OP_SRAIW : OP_SRLIW;
            legal = (funct7 == Funct7Base) || (funct7 == Funct7Alt);
          end
          default: legal = 1'b0;
        endcase
      end

      OpcOp: begin
        fu = FU_ALU;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        rs2_type = REG_INT;
        case ({
          funct7, funct3
        })
          {Funct7Base, 3'b000} : op = OP_ADD;
          {Funct7Base, 3'b001} : op = OP_SLL;
          {Funct7Base, 3'b010} : op = OP_SLT;
          {Funct7Base, 3'b011} : op = OP_SLTU;
          {Funct7Base, 3'b100} : op = OP_XOR;
          {Funct7Base, 3'b101} : op = OP_SRL;
          {Funct7Base, 3'b110} : op = OP_OR;
          {Funct7Base, 3'b111} : op = OP_AND;
          {Funct7Alt, 3'b000} : op = OP_SUB;
          {Funct7Alt, 3'b101} : op = OP_SRA;
          {
            Funct7Muldiv, 3'b000
          } : begin
            op = OP_MUL;
            fu = FU_MUL;
          end
          {
            Funct7Muldiv, 3'b001
          } : begin
            op = OP_MULH;
            fu = FU_MUL;
          end
          {
            Funct7Muldiv, 3'b010
          } : begin
            op = OP_MULHSU;
            fu = FU_MUL;
          end
          {
            Funct7Muldiv, 3'b011
          } : begin
            op = OP_MULHU;
            fu = FU_MUL;
          end
          {
            Funct7Muldiv, 3'b100
          } : begin
            op = OP_DIV;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b101
          } : begin
            op = OP_DIVU;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b110
          } : begin
            op = OP_REM;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b111
          } : begin
            op = OP_REMU;
            fu = FU_DIV;
          end
          default: legal = 1'b0;
        endcase
      end

      OpcOp32: begin
        fu = FU_ALU;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        rs2_type = REG_INT;
        case ({
          funct7, funct3
        })
          {Funct7Base, 3'b000} : op = OP_ADDW;
          {Funct7Base, 3'b001} : op = OP_SLLW;
          {Funct7Base, 3'b101} : op = OP_SRLW;
          {Funct7Alt, 3'b000} : op = OP_SUBW;
          {Funct7Alt, 3'b101} : op = OP_SRAW;
          {
            Funct7Muldiv, 3'b000
          } : begin
            op = OP_MULW;
            fu = FU_MUL;
          end
          {
            Funct7Muldiv, 3'b100
          } : begin
            op = OP_DIVW;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b101
          } : begin
            op = OP_DIVUW;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b110
          } : begin
            op = OP_REMW;
            fu = FU_DIV;
          end
          {
            Funct7Muldiv, 3'b111
          } : begin
            op = OP_REMUW;
            fu = FU_DIV;
          end
          default: legal = 1'b0;
        endcase
      end

      OpcMiscMem: begin
        fu = FU_FENCE;
        case (funct3)
          3'b000: begin
            op = OP_FENCE;
            imm_sel = ImmFence;
          end
          3'b001:  op = OP_FENCE_I;
          default: legal = 1'b0;
        endcase
      end

      OpcSystem: begin
        case (funct3)
          3'b000: begin
            fu = FU_SYSTEM;
            if (inst_i == InstEcall) begin
              op = OP_ECALL;
            end else if (inst_i == InstEbreak) begin
              op = OP_EBREAK;
            end else if (inst_i == InstMret) begin
              op = OP_MRET;
            end else if (inst_i == InstSret) begin
              op = OP_SRET;
            end else if (inst_i == InstWfi) begin
              op = OP_WFI;
            end else begin
              op = OP_SFENCE_VMA;
              fu = FU_FENCE;
              rs1_type = REG_INT;
              rs2_type = REG_INT;
              legal = (funct7 == Funct7SfenceVma) && (rd == 5'd0);
            end
          end
          3'b001: begin
            op = OP_CSRRW;
            rs1_type = REG_INT;
          end
          3'b010: begin
            op = OP_CSRRS;
            rs1_type = REG_INT;
          end
          3'b011: begin
            op = OP_CSRRC;
            rs1_type = REG_INT;
          end
          3'b101:  op = OP_CSRRWI;
          3'b110:  op = OP_CSRRSI;
          3'b111:  op = OP_CSRRCI;
          default: legal = 1'b0;
        endcase
        if (funct3 != 3'b000) begin
          fu = FU_CSR;
          rd_type = REG_INT;
          imm_sel = ImmCsr;
        end
      end

      OpcAmo: begin
        fu = FU_AMO;
        rd_type = REG_INT;
        rs1_type = REG_INT;
        rs2_type = REG_INT;
        atomic = 1'b1;
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        case (funct5)
          5'b00010: begin
            op = funct3[0] ? OP_LR_D : OP_LR_W;
            fu = FU_LOAD;
            rs2_type = REG_NONE;
            legal = legal && (rs2 == 5'd0);
          end
          5'b00011: op = funct3[0] ? OP_SC_D : OP_SC_W;
          5'b00001: op = funct3[0] ? OP_AMOSWAP_D : OP_AMOSWAP_W;
          5'b00000: op = funct3[0] ? OP_AMOADD_D : OP_AMOADD_W;
          5'b00100: op = funct3[0] ? OP_AMOXOR_D : OP_AMOXOR_W;
          5'b01100: op = funct3[0] ? OP_AMOAND_D : OP_AMOAND_W;
          5'b01000: op = funct3[0] ? OP_AMOOR_D : OP_AMOOR_W;
          5'b10000: op = funct3[0] ? OP_AMOMIN_D : OP_AMOMIN_W;
          5'b10100: op = funct3[0] ? OP_AMOMAX_D : OP_AMOMAX_W;
          5'b11000: op = funct3[0] ? OP_AMOMINU_D : OP_AMOMINU_W;
          5'b11100: op = funct3[0] ? OP_AMOMAXU_D : OP_AMOMAXU_W;
          default:  legal = 1'b0;
        endcase
      end

      OpcMadd, OpcMsub, OpcNmsub, OpcNmadd: begin
        fu = FU_FMA;
        rd_type = REG_FP;
        rs1_type = REG_FP;
        rs2_type = REG_FP;
        rs3_type = REG_FP;
        has_rm = 1'b1;
        fp_opcode = 1'b1;
        legal = fmt_valid;
        case (opcode[3:2])
          2'b00:   op = is_double ? OP_FMADD_D : OP_FMADD_S;
          2'b01:   op = is_double ? OP_FMSUB_D : OP_FMSUB_S;
          2'b10:   op = is_double ? OP_FNMSUB_D : OP_FNMSUB_S;
          default: op = is_double ? OP_FNMADD_D : OP_FNMADD_S;
        endcase
      end

      OpcOpFp: begin
        fu = FU_FPU;
        rd_type = REG_FP;
        rs1_type = REG_FP;
        rs2_type = REG_FP;
        fp_opcode = 1'b1;
        legal = fmt_valid;
        case (funct5)
          5'b00000: begin
            op = is_double ? OP_FADD_D : OP_FADD_S;
            has_rm = 1'b1;
          end
          5'b00001: begin
            op = is_double ? OP_FSUB_D : OP_FSUB_S;
            has_rm = 1'b1;
          end
          5'b00010: begin
            op = is_double ? OP_FMUL_D : OP_FMUL_S;
            has_rm = 1'b1;
          end
          5'b00011: begin
            op = is_double ? OP_FDIV_D : OP_FDIV_S;
            fu = FU_FDIV;
            has_rm = 1'b1;
          end
          5'b01011: begin
            op = is_double ? OP_FSQRT_D : OP_FSQRT_S;
            fu = FU_FDIV;
            rs2_type = REG_NONE;
            has_rm = 1'b1;
            legal = fmt_valid && (rs2 == 5'd0);
          end
          5'b00100: begin
            case (funct3)
              3'b000:  op = is_double ? OP_FSGNJ_D : OP_FSGNJ_S;
              3'b001:  op = is_double ? OP_FSGNJN_D : OP_FSGNJN_S;
              3'b010:  op = is_double ? OP_FSGNJX_D : OP_FSGNJX_S;
              default: legal = 1'b0;
            endcase
          end
          5'b00101: begin
            case (funct3)
              3'b000:  op = is_double ? OP_FMIN_D : OP_FMIN_S;
              3'b001:  op = is_double ? OP_FMAX_D : OP_FMAX_S;
              default: legal = 1'b0;
            endcase
          end
          5'b01000: begin
            op = is_double ? OP_FCVT_D_S : OP_FCVT_S_D;
            rs2_type = REG_NONE;
            has_rm = 1'b1;
            legal = fmt_valid && (rs2 == {4'b0000, !is_double});
          end
          5'b10100: begin
            rd_type = REG_INT;
            case (funct3)
              3'b000:  op = is_double ? OP_FLE_D : OP_FLE_S;
              3'b001:  op = is_double ? OP_FLT_D : OP_FLT_S;
              3'b010:  op = is_double ? OP_FEQ_D : OP_FEQ_S;
              default: legal = 1'b0;
            endcase
          end
          5'b11000: begin
            rd_type = REG_INT;
            rs2_type = REG_NONE;
            has_rm = 1'b1;
            legal = fmt_valid && (rs2[4:2] == 3'b000);
            case (rs2[1:0])
              2'b00:   op = is_double ? OP_FCVT_W_D : OP_FCVT_W_S;
              2'b01:   op = is_double ? OP_FCVT_WU_D : OP_FCVT_WU_S;
              2'b10:   op = is_double ? OP_FCVT_L_D : OP_FCVT_L_S;
              default: op = is_double ? OP_FCVT_LU_D : OP_FCVT_LU_S;
            endcase
          end
          5'b11010: begin
            rs1_type = REG_INT;
            rs2_type = REG_NONE;
            has_rm = 1'b1;
            legal = fmt_valid && (rs2[4:2] == 3'b000);
            case (rs2[1:0])
              2'b00:   op = is_double ? OP_FCVT_D_W : OP_FCVT_S_W;
              2'b01:   op = is_double ? OP_FCVT_D_WU : OP_FCVT_S_WU;
              2'b10:   op = is_double ? OP_FCVT_D_L : OP_FCVT_S_L;
              default: op = is_double ? OP_FCVT_D_LU : OP_FCVT_S_LU;
            endcase
          end
          5'b11100: begin
            rd_type = REG_INT;
            rs2_type = REG_NONE;
            legal = fmt_valid && (rs2 == 5'd0) && (funct3[2:1] == 2'b00);
            op = funct3[0] ? (is_double ? OP_FCLASS_D : OP_FCLASS_S) :
                (is_double ? OP_FMV_X_D : OP_FMV_X_W);
          end
          5'b11110: begin
            rs1_type = REG_INT;
            rs2_type = REG_NONE;
            legal = fmt_valid && (rs2 == 5'd0) && (funct3 == 3'b000);
            op = is_double ? OP_FMV_D_X : OP_FMV_W_X;
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase

    // Reject the reserved static rounding modes
    if (has_rm && (funct3 == RmReserved5 || funct3 == RmReserved6)) begin
      legal = 1'b0;
    end
  end

  // Build the immediate
  logic [31:0] imm;

  always_comb begin
    case (imm_sel)
      ImmI: imm = {{20{inst_i[31]}}, inst_i[31:20]};
      ImmS: imm = {{20{inst_i[31]}}, inst_i[31:25], inst_i[11:7]};
      ImmB: imm = {{20{inst_i[31]}}, inst_i[7], inst_i[30:25], inst_i[11:8], 1'b0};
      ImmU: imm = {inst_i[31:12], 12'b0};
      ImmJ: imm = {{12{inst_i[31]}}, inst_i[19:12], inst_i[20], inst_i[30:21], 1'b0};
      ImmShift: imm = {26'b0, inst_i[25:20]};
      ImmCsr: imm = {15'b0, funct3[2] ? rs1 : 5'd0, inst_i[31:20]};
      ImmFence: imm = {20'b0, inst_i[31:20]};
      default: imm = '0;
    endcase
  end

  // Classify control transfers by link registers
  br_kind_e br_kind;

  always_comb begin
    case (op)
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU: br_kind = BR_COND;
      OP_JAL: br_kind = is_link(rd) ? BR_CALL : BR_JUMP;
      OP_JALR: begin
        if (is_link(rd) && is_link(rs1) && rd != rs1) begin
          br_kind = BR_SWAP;
        end else if (is_link(rd)) begin
          br_kind = BR_ICALL;
        end else if (is_link(rs1)) begin
          br_kind = BR_RET;
        end else begin
          br_kind = BR_IJUMP;
        end
      end
      default: br_kind = BR_NONE;
    endcase
  end

  function automatic logic is_link(logic [4:0] register);
    return (register == 5'd1) || (register == 5'd5);
  endfunction

  // Drop writes to x0
  assign rd_type_final = (rd_type == REG_INT && rd == 5'd0) ? REG_NONE : rd_type;

  // Drive the exception form for illegal encodings
  always_comb begin
    dec_o = '0;
    dec_o.op = OP_EXCEPTION;
    dec_o.fu = FU_NONE;
    dec_o.rd_type = REG_NONE;
    dec_o.rs1_type = REG_NONE;
    dec_o.rs2_type = REG_NONE;
    dec_o.rs3_type = REG_NONE;
    dec_o.br_kind = BR_NONE;
    dec_o.illegal = 1'b1;
    if (legal) begin
      dec_o.op = op;
      dec_o.fu = fu;
      dec_o.rd_type = rd_type_final;
      dec_o.rd = (rd_type_final == REG_NONE) ? 5'd0 : rd;
      dec_o.rs1_type = rs1_type;
      dec_o.rs1 = (rs1_type == REG_NONE) ? 5'd0 : rs1;
      dec_o.rs2_type = rs2_type;
      dec_o.rs2 = (rs2_type == REG_NONE) ? 5'd0 : rs2;
      dec_o.rs3_type = rs3_type;
      dec_o.rs3 = (rs3_type == REG_NONE) ? 5'd0 : rs3;
      dec_o.imm = imm;
      dec_o.rm = fp_opcode ? funct3 : 3'b000;
      dec_o.aq = atomic && inst_i[26];
      dec_o.rl = atomic && inst_i[25];
      dec_o.br_kind = br_kind;
      dec_o.illegal = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Check that a known encoding gives known fields
  always_comb begin
    if (!$isunknown(inst_i)) begin
      DecodeKnown_A :
      assert final (!$isunknown(dec_o))
      else $error("%m: DecodeKnown_A");
      ExceptionForm_A :
      assert final (!dec_o.illegal || dec_o.op == OP_EXCEPTION)
      else $error("%m: ExceptionForm_A");
    end
  end
`endif

  // Assertions
  function automatic logic operand_ok(reg_type_e kind, logic [4:0] index, logic [4:0] field);
    return kind inside {REG_NONE, REG_INT, REG_FP} && index == (kind == REG_NONE ? 5'd0 : field);
  endfunction

  `DIF_ASSERT(DecodeKnownSampled_A, !$isunknown(inst_i) |-> !$isunknown(dec_o), clk_i, rst_ni)
  `DIF_ASSERT(DecodeOneOutcome_A, $onehot({dec_o.illegal, dec_o.op != OP_EXCEPTION}), clk_i, rst_ni)
  `DIF_ASSERT(DecodeUnit_A, dec_o.illegal == (dec_o.fu == FU_NONE), clk_i, rst_ni)
  `DIF_ASSERT(DecodeBranchUnit_A,
              (dec_o.br_kind != BR_NONE) == (dec_o.fu inside {FU_BRANCH, FU_JUMP}), clk_i, rst_ni)
  `DIF_ASSERT(DecodeRdField_A, operand_ok(dec_o.rd_type, dec_o.rd, rd), clk_i, rst_ni)
  `DIF_ASSERT(DecodeRs1Field_A, operand_ok(dec_o.rs1_type, dec_o.rs1, rs1), clk_i, rst_ni)
  `DIF_ASSERT(DecodeRs2Field_A, operand_ok(dec_o.rs2_type, dec_o.rs2, rs2), clk_i, rst_ni)
  `DIF_ASSERT(DecodeRs3Field_A, operand_ok(dec_o.rs3_type, dec_o.rs3, rs3), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(DecodeWritesX0_A, dec_o.rd_type == REG_INT && dec_o.rd == 5'd0, clk_i, rst_ni)
  `DIF_ASSERT(DecodeThirdSource_A, dec_o.rs3_type != REG_NONE |-> dec_o.fu == FU_FMA, clk_i, rst_ni)
  `DIF_ASSERT(DecodeRoundingMode_A,
              dec_o.rm != 3'b000 |-> dec_o.fu inside {FU_FPU, FU_FMA, FU_FDIV}, clk_i, rst_ni)
  `DIF_ASSERT(DecodeOrdering_A, dec_o.aq || dec_o.rl |-> dec_o.fu inside {FU_AMO, FU_LOAD}, clk_i,
              rst_ni)

endmodule
