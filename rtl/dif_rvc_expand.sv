// Compressed instruction expander

`include "dif_assert.svh"

module dif_rvc_expand (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [15:0] parcel_i,
    output logic [31:0] inst_o,
    output logic        illegal_o
);

  localparam logic [6:0] OpcLoad = 7'b0000011;
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcOpImm = 7'b0010011;
  localparam logic [6:0] OpcOpImm32 = 7'b0011011;
  localparam logic [6:0] OpcStore = 7'b0100011;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcOp = 7'b0110011;
  localparam logic [6:0] OpcLui = 7'b0110111;
  localparam logic [6:0] OpcOp32 = 7'b0111011;
  localparam logic [6:0] OpcBranch = 7'b1100011;
  localparam logic [6:0] OpcJalr = 7'b1100111;
  localparam logic [6:0] OpcJal = 7'b1101111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [ 1:0] quadrant;
  logic [ 4:0] selector;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_prime;
  logic [ 4:0] rs1_prime;
  logic [ 4:0] rs2_prime;
  logic [ 5:0] imm6;
  logic [11:0] imm6_sext;
  logic [11:0] addi4spn_imm;
  logic [11:0] lw_imm;
  logic [11:0] ld_imm;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] jump_imm;
  logic [12:1] branch_imm;
  logic [11:0] lwsp_imm;
  logic [11:0] ldsp_imm;
  logic [11:0] swsp_imm;
  logic [11:0] sdsp_imm;
  logic [31:0] inst;
  logic        illegal;

  // Split the parcel into fields
  assign quadrant = parcel_i[1:0];
  assign selector = {quadrant, parcel_i[15:13]};
  assign rd = parcel_i[11:7];
  assign rs2 = parcel_i[6:2];
  assign rd_prime = {2'b01, parcel_i[4:2]};
  assign rs1_prime = {2'b01, parcel_i[9:7]};
  assign rs2_prime = {2'b01, parcel_i[4:2]};

  // Unscramble immediates
  assign imm6 = {parcel_i[12], parcel_i[6:2]};
  assign imm6_sext = {{6{parcel_i[12]}}, imm6};
  assign addi4spn_imm = {2'b00, parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b00};
  assign lw_imm = {5'b0, parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b00};
  assign ld_imm = {4'b0, parcel_i[6:5], parcel_i[12:10], 3'b000};
  assign addi16sp_imm = {
    {3{parcel_i[12]}}, parcel_i[4:3], parcel_i[5], parcel_i[2], parcel_i[6], 4'b0000
  };
  assign lui_imm = {{14{parcel_i[12]}}, imm6};
  assign jump_imm = {
    {10{parcel_i[12]}},
    parcel_i[8],
    parcel_i[10:9],
    parcel_i[6],
    parcel_i[7],
    parcel_i[2],
    parcel_i[11],
    parcel_i[5:3]
  };
  assign branch_imm = {
    {5{parcel_i[12]}}, parcel_i[6:5], parcel_i[2], parcel_i[11:10], parcel_i[4:3]
  };
  assign lwsp_imm = {4'b0, parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b00};
  assign ldsp_imm = {3'b0, parcel_i[4:2], parcel_i[12], parcel_i[6:5], 3'b000};
  assign swsp_imm = {4'b0, parcel_i[8:7], parcel_i[12:9], 2'b00};
  assign sdsp_imm = {3'b0, parcel_i[9:7], parcel_i[12:10], 3'b000};

  always_comb begin
    inst = '0;
    illegal = 1'b0;

    case (selector)
      // Quadrant 0
      5'b00_000: begin
        inst = {addi4spn_imm, RegSp, 3'b000, rd_prime, OpcOpImm};
        illegal = (parcel_i[12:5] == '0);
      end
      5'b00_001: inst = {ld_imm, rs1_prime, 3'b011, rd_prime, OpcLoadFp};
      5'b00_010: inst = {lw_imm, rs1_prime, 3'b010, rd_prime, OpcLoad};
      5'b00_011: inst = {ld_imm, rs1_prime, 3'b011, rd_prime, OpcLoad};
      5'b00_101: inst = {ld_imm[11:5], rs2_prime, rs1_prime, 3'b011, ld_imm[4:0], OpcStoreFp};
      5'b00_110: inst = {lw_imm[11:5], rs2_prime, rs1_prime, 3'b010, lw_imm[4:0], OpcStore};
      5'b00_111: inst = {ld_imm[11:5], rs2_prime, rs1_prime, 3'b011, ld_imm[4:0], OpcStore};

      // Quadrant 1
      5'b01_000: inst = {imm6_sext, rd, 3'b000, rd, OpcOpImm};
      5'b01_001: begin
        inst = {imm6_sext, rd, 3'b000, rd, OpcOpImm32};
        illegal = (rd == RegZero);
      end
      5'b01_010: inst = {imm6_sext, RegZero, 3'b000, rd, OpcOpImm};
      5'b01_011: begin
        if (rd == RegSp) begin
          inst = {addi16sp_imm, RegSp, 3'b000, RegSp, OpcOpImm};
        end else begin
          inst = {lui_imm, rd, OpcLui};
        end
        illegal = (imm6 == '0);
      end
      5'b01_100: begin
        case (parcel_i[11:10])
          2'b00: inst = {6'b000000, imm6, rs1_prime, 3'b101, rs1_prime, OpcOpImm};
          2'b01: inst = {6'b010000, imm6, rs1_prime, 3'b101, rs1_prime, OpcOpImm};
          2'b10: inst = {imm6_sext, rs1_prime, 3'b111, rs1_prime, OpcOpImm};
          default: begin
            case ({
              parcel_i[12], parcel_i[6:5]
            })
              3'b000:  inst = {7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OpcOp};
              3'b001:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b100, rs1_prime, OpcOp};
              3'b010:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b110, rs1_prime, OpcOp};
              3'b011:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b111, rs1_prime, OpcOp};
              3'b100:  inst = {7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OpcOp32};
              3'b101:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OpcOp32};
              default: illegal = 1'b1;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        inst = {jump_imm[20], jump_imm[10:1], jump_imm[11], jump_imm[19:12], RegZero, OpcJal};
      end
      5'b01_110: begin
        inst = {
          branch_imm[12],
          branch_imm[10:5],
          RegZero,
          rs1_prime,
          3'b000,
          branch_imm[4:1],
          branch_imm[11],
          OpcBranch
        };
      end
      5'b01_111: begin
        inst = {
          branch_imm[12],
          branch_imm[10:5],
          RegZero,
          rs1_prime,
          3'b001,
          branch_imm[4:1],
          branch_imm[11],
          OpcBranch
        };
      end

      // Quadrant 2
      5'b10_000: inst = {6'b000000, imm6, rd, 3'b001, rd, OpcOpImm};
      5'b10_001: inst = {ldsp_imm, RegSp, 3'b011, rd, OpcLoadFp};
      5'b10_010: begin
        inst = {lwsp_imm, RegSp, 3'b010, rd, OpcLoad};
        illegal = (rd == RegZero);
      end
      5'b10_011: begin
        inst = {ldsp_imm, RegSp, 3'b011, rd, OpcLoad};
        illegal = (rd == RegZero);
      end
      5'b10_100: begin
        if (!parcel_i[12]) begin
          if (rs2 == RegZero) begin
            inst = {12'b0, rd, 3'b000, RegZero, OpcJalr};
            illegal = (rd == RegZero);
          end else begin
            inst = {7'b0000000, rs2, RegZero, 3'b000, rd, OpcOp};
          end
        end else begin
          if (rs2 == RegZero && rd == RegZero) begin
            inst = {12'd1, RegZero, 3'b000, RegZero, OpcSystem};
          end else if (rs2 == RegZero) begin
            inst = {12'b0, rd, 3'b000, RegRa, OpcJalr};
          end else begin
            inst = {7'b0000000, rs2, rd, 3'b000, rd, OpcOp};
          end
        end
      end
      5'b10_101: inst = {sdsp_imm[11:5], rs2, RegSp, 3'b011, sdsp_imm[4:0], OpcStoreFp};
      5'b10_110: inst = {swsp_imm[11:5], rs2, RegSp, 3'b010, swsp_imm[4:0], OpcStore};
      5'b10_111: inst = {sdsp_imm[11:5], rs2, RegSp, 3'b011, sdsp_imm[4:0], OpcStore};

      // Reserved slot of quadrant 0 and every 32-bit parcel
      default: illegal = 1'b1;
    endcase
  end

  // Hand on zero for illegal parcels
  // Zero is itself illegal, so a decoder that misses illegal_o still raises the exception.
  assign inst_o = illegal ? '0 : inst;
  assign illegal_o = illegal;

`ifndef SYNTHESIS
  // Check that a legal expansion is a known 32-bit encoding
  always_comb begin
    if (!$isunknown(parcel_i)) begin
      ExpandKnown_A :
      assert final (!$isunknown({inst_o, illegal_o}))
      else $error("%m: ExpandKnown_A");
      ExpandWide_A :
      assert final (illegal_o || inst_o[1:0] == 2'b11)
      else $error("%m: ExpandWide_A");
    end
  end
`endif

  // Assertions
  function automatic logic expanded_opcode(logic [6:0] opcode);
    return opcode inside {OpcLoad, OpcLoadFp, OpcOpImm, OpcOpImm32, OpcStore, OpcStoreFp, OpcOp,
                          OpcLui, OpcOp32, OpcBranch, OpcJalr, OpcJal, OpcSystem};
  endfunction

  logic expanded_store;

  assign expanded_store = inst_o[6:0] inside {OpcStore, OpcStoreFp};

  `DIF_ASSERT(ExpandKnownSampled_A, !$isunknown(parcel_i) |-> !$isunknown({inst_o, illegal_o}),
              clk_i, rst_ni)
  `DIF_ASSERT(ExpandFullParcel_A, quadrant == 2'b11 |-> illegal_o, clk_i, rst_ni)
  `DIF_ASSERT(ExpandIllegalZero_A, illegal_o |-> inst_o == '0, clk_i, rst_ni)
  `DIF_ASSERT(ExpandOpcode_A, !illegal_o |-> expanded_opcode(inst_o[6:0]), clk_i, rst_ni)
  `DIF_ASSERT(ExpandPrimeDest_A,
              quadrant == 2'b00 && !illegal_o && !expanded_store |-> inst_o[11:10] == 2'b01, clk_i,
              rst_ni)
  `DIF_ASSERT(ExpandPrimeSource_A,
              quadrant == 2'b00 && !illegal_o && expanded_store |-> inst_o[24:23] == 2'b01, clk_i,
              rst_ni)
  `DIF_ASSERT(
      ExpandStackBase_A,
      quadrant == 2'b10 && parcel_i[14:13] != 2'b00 && !illegal_o |-> inst_o[19:15] == RegSp,
      clk_i, rst_ni)

endmodule
