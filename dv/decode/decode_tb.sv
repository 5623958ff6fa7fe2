// Decoder unit testbench

module decode_tb;
  timeunit 1ns; timeprecision 1ps;

  import dif_pkg::*;
  import dif_model_pkg::*;

  typedef enum int {
    CLASS_COMPRESSED,
    CLASS_SWEEP,
    CLASS_RANDOM
  } check_class_e;

  localparam int CLASSES = 3;
  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_STEP = 100_000;
  localparam int OPCODES = 1 << $bits(uop_op_e);
  localparam int FIELDS = 15;

  // Major opcodes that RV64GC defines, indexed by bits 6:2
  localparam bit [31:0] MAJOR_DEFINED = 32'h1b1f_7b7b;
  localparam bit [31:0] REGISTER_FIELDS = 32'h01ff_8f80;
  localparam bit [31:0] RS1_RD_FIELDS = 32'h000f_8f80;
  localparam bit [4:0] MAJOR_AMO = 5'b01011;
  localparam bit [4:0] MAJOR_OP_FP = 5'b10100;
  localparam bit [4:0] MAJOR_SYSTEM = 5'b11100;

  logic     [15:0] parcel;
  logic     [31:0] word;
  logic            compressed;
  logic     [31:0] expanded;
  logic            expand_illegal;
  logic     [31:0] inst;
  decoded_t        decoded;

  assign inst = compressed ? expanded : word;

  // Clock the units' checks once between two applied encodings
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.5 clk = !clk;

  initial begin
    rst_n = 1'b0;
    #2 rst_n = 1'b1;
  end

  dif_rvc_expand expand (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .parcel_i (parcel),
      .inst_o   (expanded),
      .illegal_o(expand_illegal)
  );

  dif_decoder decoder (
      .clk_i (clk),
      .rst_ni(rst_n),
      .inst_i(inst),
      .dec_o (decoded)
  );

  int unsigned     seed;
  int unsigned     random_words;
  int unsigned     samples;
  longint unsigned rng_state;

  string           class_names  [CLASSES] = '{"compressed", "sweep", "random"};
  int unsigned     checked      [CLASSES];
  int unsigned     legal        [CLASSES];
  int unsigned     mismatched   [CLASSES];
  int unsigned     unknown      [CLASSES];
  bit              op_seen      [OPCODES];
  int unsigned     reported;

  // Draw from a 64-bit xorshift so that both simulators see the same words
  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  // Print one of the first mismatching fields
  function automatic void report(check_class_e check_class, string encoding, string field,
                                 string expected, string seen);
    if (reported < REPORT_LIMIT)
      $display(
          "decode: mismatch %0d %s %s field %s expected %s seen %s",
          reported + 1,
          class_names[check_class],
          encoding,
          field,
          expected,
          seen
      );
    reported++;
  endfunction

  // Name, value and printed form of one decoded field
  function automatic void field_of(exp_decode_t value, int index, output string name,
                                   output logic [31:0] bits, output string text);
    text = "";
    case (index)
      0: begin
        name = "op";
        bits = 32'(value.op);
        text = value.op.name();
      end
      1: begin
        name = "fu";
        bits = 32'(value.fu);
        text = value.fu.name();
      end
      2: begin
        name = "rd_type";
        bits = 32'(value.rd_type);
        text = value.rd_type.name();
      end
      3: begin
        name = "rd";
        bits = 32'(value.rd);
      end
      4: begin
        name = "rs1_type";
        bits = 32'(value.rs1_type);
        text = value.rs1_type.name();
      end
      5: begin
        name = "rs1";
        bits = 32'(value.rs1);
      end
      6: begin
        name = "rs2_type";
        bits = 32'(value.rs2_type);
        text = value.rs2_type.name();
      end
      7: begin
        name = "rs2";
        bits = 32'(value.rs2);
      end
      8: begin
        name = "rs3_type";
        bits = 32'(value.rs3_type);
        text = value.rs3_type.name();
      end
      9: begin
        name = "rs3";
        bits = 32'(value.rs3);
      end
      10: begin
        name = "imm";
        bits = value.imm;
      end
      11: begin
        name = "rm";
        bits = 32'(value.rm);
      end
      12: begin
        name = "aq";
        bits = 32'(value.aq);
      end
      13: begin
        name = "rl";
        bits = 32'(value.rl);
      end
      default: begin
        name = "br_kind";
        bits = 32'(value.br_kind);
        text = value.br_kind.name();
      end
    endcase
    if (text == "") text = $sformatf("0x%0h", bits);
  endfunction

  // Compare the settled outputs with the model
  task automatic check(check_class_e check_class, bit [31:0] encoding, bit rvc);
    exp_decode_t        expected;
    exp_decode_t        seen;
    logic               seen_illegal;
    logic        [31:0] expected_bits;
    logic        [31:0] seen_bits;
    string              expected_text;
    string              seen_text;
    string              name;
    bit                 wrong;
    string              text;

    #1;
    seen = decoded;
    expected = dif_decode_model::decode(encoding, rvc);
    text = rvc ? $sformatf("%04h", encoding[15:0]) : $sformatf("%08h", encoding);
    checked[check_class]++;
    wrong = 1'b0;

    // Flag unknown bits on any output
    if ($isunknown(decoded) || (rvc && $isunknown({expanded, expand_illegal}))) begin
      seen_text = $sformatf("dec_o %h", decoded);
      if (rvc)
        seen_text = $sformatf("inst_o %08h illegal_o %b %s", expanded, expand_illegal, seen_text);
      report(check_class, text, "unknown", "no X", seen_text);
      unknown[check_class]++;
      wrong = 1'b1;
    end

    // Compare legality, then every field of a legal encoding
    seen_illegal = rvc ? (expand_illegal || decoded.illegal) : decoded.illegal;
    if (seen_illegal !== expected.illegal) begin
      if (rvc) text = $sformatf("%s (expanded %08h)", text, expanded);
      expected_text = $sformatf("%b", expected.illegal);
      seen_text = $sformatf("%b", seen_illegal);
      report(check_class, text, "illegal", expected_text, seen_text);
      wrong = 1'b1;
    end else if (!expected.illegal) begin
      legal[check_class]++;
      op_seen[expected.op] = 1'b1;
      if (rvc) text = $sformatf("%s (expanded %08h)", text, expanded);
      for (int index = 0; index < FIELDS; index++) begin
        field_of(expected, index, name, expected_bits, expected_text);
        field_of(seen, index, name, seen_bits, seen_text);
        if (seen_bits !== expected_bits) begin
          report(check_class, text, name, expected_text, seen_text);
          wrong = 1'b1;
        end
      end
    end

    if (wrong) mismatched[check_class]++;
  endtask

  task automatic apply_parcel(bit [15:0] value);
    compressed = 1'b1;
    parcel = value;
    check(CLASS_COMPRESSED, {16'b0, value}, 1'b1);
  endtask

  task automatic apply_word(check_class_e check_class, bit [31:0] value);
    compressed = 1'b0;
    word = value;
    check(check_class, value, 1'b0);
  endtask

  // Assemble an R-type layout
  function automatic bit [31:0] encode(int funct7, int rs2, int rs1, int funct3, int rd, int major);
    return {7'(funct7), 5'(rs2), 5'(rs1), 3'(funct3), 5'(rd), 5'(major), 2'b11};
  endfunction

  // Sweep every 16-bit parcel that is not the start of a wider instruction
  task automatic run_compressed();
    $display("decode: compressed parcels");
    for (int value = 0; value < 65536; value++) if (value[1:0] != 2'b11) apply_parcel(16'(value));
    $display("decode: compressed done, %0d parcels, %0d legal", checked[CLASS_COMPRESSED],
             legal[CLASS_COMPRESSED]);
  endtask

  // Sweep major opcode, funct3 and bits 31:25 with random register fields
  task automatic run_sweep();
    bit [31:0] bits;
    bit        rs2_selects;

    $display("decode: 32-bit sweep, %0d random samples per field combination", samples);
    for (int major = 0; major < 32; major++) begin
      rs2_selects = 5'(major) inside {MAJOR_AMO, MAJOR_OP_FP, MAJOR_SYSTEM};
      for (int funct3 = 0; funct3 < 8; funct3++) begin
        for (int funct7 = 0; funct7 < 128; funct7++) begin
          apply_word(CLASS_SWEEP, encode(funct7, 0, 0, funct3, 0, major));
          for (int draw = 0; draw < samples; draw++) begin
            bits = encode(funct7, 0, 0, funct3, 0, major);
            apply_word(CLASS_SWEEP, bits | (random32() & REGISTER_FIELDS));
          end

          // Walk rs2 where it names the operation, with rd and rs1 zero and random
          if (rs2_selects) begin
            for (int rs2 = 0; rs2 < 32; rs2++) begin
              bits = encode(funct7, rs2, 0, funct3, 0, major);
              apply_word(CLASS_SWEEP, bits);
              apply_word(CLASS_SWEEP, bits | (random32() & RS1_RD_FIELDS));
            end
          end
        end
      end
      $display("decode: sweep major %05b done, %0d words so far", 5'(major), checked[CLASS_SWEEP]);
    end
  endtask

  // Draw random words, half of them on a defined major opcode
  task automatic run_random();
    bit [31:0] bits;

    $display("decode: %0d random 32-bit words", random_words);
    for (int unsigned count = 0; count < random_words; count++) begin
      bits = random32();
      bits[1:0] = 2'b11;
      if (random32() % 2 == 0) begin
        do bits[6:2] = 5'(random32()); while (!MAJOR_DEFINED[bits[6:2]]);
      end
      apply_word(CLASS_RANDOM, bits);
      if ((count + 1) % PROGRESS_STEP == 0)
        $display("decode: %0d random words, %0d mismatches", count + 1, mismatched[CLASS_RANDOM]);
    end
  endtask

  initial begin
    int unsigned errors;
    int unsigned missing;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", random_words)) random_words = 300_000;
    if (!$value$plusargs("SAMPLES=%d", samples)) samples = 3;
    rng_state = {32'(seed), 32'h9e37_79b9} ^ 64'hd1b5_4a32_d192_ed03;
    repeat (4) void'(random32());
    compressed = 1'b0;
    parcel = '0;
    word = '0;
    $display("decode: decode_unit seed %0d", seed);

    run_compressed();
    run_sweep();
    run_random();

    // Summarize by class
    errors = 0;
    for (int index = 0; index < CLASSES; index++) begin
      $display("decode: %s %7d checked %7d legal %5d mismatches %5d unknown", class_names[index],
               checked[index], legal[index], mismatched[index], unknown[index]);
      errors += mismatched[index];
      if (legal[index] == 0) begin
        $display("decode: %s class decoded no legal encoding", class_names[index]);
        errors++;
      end
    end
    if (reported > REPORT_LIMIT)
      $display("decode: %0d mismatching fields, first %0d shown", reported, REPORT_LIMIT);

    // Require every operation to have been decoded legally at least once
    missing = 0;
    for (int op = 0; op < OPCODES; op++) begin
      uop_op_e value;
      value = uop_op_e'(op);
      if (value.name() != "" && value != OP_EXCEPTION && !op_seen[op]) begin
        $display("decode: operation %s never decoded", value.name());
        missing++;
      end
    end
    errors += missing;

    if (errors == 0) begin
      $display("TEST PASSED decode_unit seed %0d", seed);
      $finish;
    end else begin
      $display("TEST FAILED decode_unit seed %0d (%0d errors)", seed, errors);
      $fatal(1);
    end
  end

endmodule
