// Encoders and control-flow classification

class dif_isa;

  // Link registers x1 and x5
  static function bit link_reg(bit [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // Format encoders
  static function bit [31:0] enc_i(bit [6:0] opcode, bit [2:0] funct3, bit [4:0] rd,
                                   bit [4:0] rs1, bit [11:0] imm);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  static function bit [31:0] enc_r(bit [6:0] opcode, bit [2:0] funct3, bit [6:0] funct7,
                                   bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  static function bit [31:0] enc_s(bit [6:0] opcode, bit [2:0] funct3, bit [4:0] rs1,
                                   bit [4:0] rs2, bit [11:0] imm);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  static function bit [31:0] enc_b(bit [2:0] funct3, bit [4:0] rs1, bit [4:0] rs2,
                                   bit [12:0] offset);
    return {offset[12], offset[10:5], rs2, rs1, funct3, offset[4:1], offset[11], 7'b1100011};
  endfunction

  static function bit [31:0] enc_jal(bit [4:0] rd, bit [20:0] offset);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'b1101111};
  endfunction

  static function bit [31:0] enc_jalr(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return enc_i(7'b1100111, 3'b000, rd, rs1, imm);
  endfunction

  static function bit [15:0] enc_cj(bit [11:0] offset);
    return {3'b101, offset[11], offset[4], offset[9:8], offset[10], offset[6], offset[7],
            offset[3:1], offset[5], 2'b01};
  endfunction

  static function bit [15:0] enc_cb(bit bnez, bit [2:0] rs1_short, bit [8:0] offset);
    return {2'b11, bnez, offset[8], offset[4:3], rs1_short, offset[7:6], offset[2:1], offset[5],
            2'b01};
  endfunction

  static function bit [15:0] enc_cjr(bit [4:0] rs1, bit link);
    return {3'b100, link, rs1, 5'd0, 2'b10};
  endfunction

  // Immediates of control transfers
  static function bit [63:0] imm_b(bit [31:0] raw);
    return {{52{raw[31]}}, raw[7], raw[30:25], raw[11:8], 1'b0};
  endfunction

  static function bit [63:0] imm_j(bit [31:0] raw);
    return {{44{raw[31]}}, raw[19:12], raw[20], raw[30:21], 1'b0};
  endfunction

  static function bit [63:0] imm_cj(bit [15:0] raw);
    return {{53{raw[12]}}, raw[8], raw[10:9], raw[6], raw[7], raw[2], raw[11], raw[5:3], 1'b0};
  endfunction

  static function bit [63:0] imm_cb(bit [15:0] raw);
    return {{56{raw[12]}}, raw[6:5], raw[2], raw[11:10], raw[4:3], 1'b0};
  endfunction

  static function bit is_rvc(bit [15:0] parcel);
    return parcel[1:0] != 2'b11;
  endfunction

  // Control-flow class and direct target of one instruction
  static function inst_kind_e classify(bit [31:0] raw, bit rvc, bit [63:0] pc,
                                       output bit [63:0] target);
    bit [4:0] rd;
    bit [4:0] rs1;
    target = pc + (rvc ? 64'd2 : 64'd4);
    if (rvc) begin
      rs1 = raw[11:7];
      case ({raw[15:13], raw[1:0]})
        5'b101_01: begin
          target = pc + imm_cj(raw[15:0]);
          return K_JUMP;
        end
        5'b110_01, 5'b111_01: begin
          target = pc + imm_cb(raw[15:0]);
          return K_COND;
        end
        5'b100_10: begin
          if (raw[6:2] == 5'd0 && rs1 != 5'd0) begin
            if (raw[12]) return K_ICALL;
            return link_reg(rs1) ? K_RET : K_IJUMP;
          end
          if (raw[12] && raw[6:2] == 5'd0 && rs1 == 5'd0) return K_TRAP;
          return K_PLAIN;
        end
        default: return K_PLAIN;
      endcase
    end
    rd = raw[11:7];
    rs1 = raw[19:15];
    case (raw[6:0])
      7'b1100011: begin
        target = pc + imm_b(raw);
        return K_COND;
      end
      7'b1101111: begin
        target = pc + imm_j(raw);
        return link_reg(rd) ? K_CALL : K_JUMP;
      end
      7'b1100111: begin
        if (link_reg(rd)) return K_ICALL;
        return link_reg(rs1) ? K_RET : K_IJUMP;
      end
      7'b0001111: return raw[14:12] == 3'b001 ? K_FENCE_I : K_PLAIN;
      7'b1110011: begin
        if (raw[14:12] != 3'b000) return raw[31:20] == 12'h180 ? K_SATP : K_PLAIN;
        if (raw[31:25] == 7'b0001001) return K_SFENCE;
        if (raw == 32'h0000_0073 || raw == 32'h0010_0073) return K_TRAP;
        if (raw == 32'h3020_0073 || raw == 32'h1020_0073) return K_TRAP_RETURN;
        return K_PLAIN;
      end
      default: return K_PLAIN;
    endcase
  endfunction

  // JALR whose rd and rs1 are both link registers and differ, which pops and then pushes
  static function bit coroutine_swap(bit [31:0] raw, bit rvc);
    bit [4:0] rd;
    bit [4:0] rs1;
    if (rvc) begin
      if ({raw[15:12], raw[6:0]} != {4'b1001, 5'd0, 2'b10}) return 1'b0;
      rd = 5'd1;
      rs1 = raw[11:7];
    end else begin
      if (raw[6:0] != 7'b1100111) return 1'b0;
      rd = raw[11:7];
      rs1 = raw[19:15];
    end
    return link_reg(rd) && link_reg(rs1) && rd != rs1;
  endfunction

  // Random legal instruction without control flow
  static function bit [31:0] random_plain32();
    bit [4:0] rd;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [11:0] imm;
    rd = 5'($urandom_range(6, 31));
    rs1 = 5'($urandom_range(0, 31));
    rs2 = 5'($urandom_range(0, 31));
    imm = 12'($urandom);
    case ($urandom_range(0, 15))
      0: return enc_i(7'b0010011, 3'b000, rd, rs1, imm);
      1: return enc_r(7'b0110011, 3'($urandom_range(0, 7)), 7'b0000000, rd, rs1, rs2);
      2: return enc_r(7'b0110011, 3'b000, 7'b0100000, rd, rs1, rs2);
      3: return enc_i(7'b0000011, 3'($urandom_range(0, 6)), rd, rs1, imm);
      4: return enc_s(7'b0100011, 3'($urandom_range(0, 3)), rs1, rs2, imm);
      5: return {imm, rs1[2:0], 5'd0, rd, 7'b0110111};
      6: return {imm, rs1[2:0], 5'd0, rd, 7'b0010111};
      7: return enc_r(7'b0110011, 3'($urandom_range(0, 7)), 7'b0000001, rd, rs1, rs2);
      8: return enc_i(7'b0011011, 3'b000, rd, rs1, imm);
      9: return enc_r(7'b0010011, 3'b001, {6'b000000, imm[0]}, rd, rs1, rs2);
      10: return enc_r(7'b1010011, 3'($urandom_range(0, 4)), 7'b0000001, rd, rs1, rs2);
      11: return enc_i(7'b0000111, 3'b011, rd, rs1, imm);
      12: return enc_s(7'b0100111, 3'b010, rs1, rs2, imm);
      13: return {rs2, 2'b01, rs2, rs1, 3'b111, rd, 7'b1000011};
      14: return enc_r(7'b0101111, 3'b010, 7'b0000000, rd, rs1, rs2);
      default: return enc_r(7'b0111011, 3'b000, 7'b0000000, rd, rs1, rs2);
    endcase
  endfunction

  static function bit [15:0] random_plain16();
    bit [4:0] rd;
    bit [4:0] rs2;
    bit [2:0] rd_short;
    bit [2:0] rs_short;
    bit [5:0] imm;
    rd = 5'($urandom_range(8, 31));
    rs2 = 5'($urandom_range(6, 31));
    rd_short = 3'($urandom);
    rs_short = 3'($urandom);
    imm = 6'($urandom_range(1, 31));
    case ($urandom_range(0, 11))
      0: return {3'b000, imm[5], rd, imm[4:0], 2'b01};
      1: return {3'b010, imm[5], rd, imm[4:0], 2'b01};
      2: return {3'b100, 1'b0, rd, rs2, 2'b10};
      3: return {3'b100, 1'b1, rd, rs2, 2'b10};
      4: return {3'b010, imm[2:0], rs_short, imm[4:3], rd_short, 2'b00};
      5: return {3'b110, imm[2:0], rs_short, imm[4:3], rd_short, 2'b00};
      6: return {3'b011, imm[2:0], rs_short, imm[4:3], rd_short, 2'b00};
      7: return {3'b000, 1'b0, rd, imm[4:0], 2'b10};
      8: return {6'b100011, rd_short, 2'b00, rs_short, 2'b01};
      9: return {3'b001, imm[5], rd, imm[4:0], 2'b01};
      10: return {3'b111, imm[2:0], imm[5:3], rs2, 2'b10};
      default: return 16'h0001;
    endcase
  endfunction

endclass
