// Micro-op cache issue testbench

`include "dif_assert.svh"

module uissue_tb;
  import dif_pkg::*;

  localparam logic [VADDR_W-1:0] START = 48'h0000_1000_0040;
  localparam logic [FTQ_IDX_W-1:0] BLOCK_IDX = FTQ_IDX_W'(1);

  logic                                  clk;
  logic                                  rst_n;
  logic                                  resp_load;
  flush_t                                flush;
  fetch_resp_t                           resp;
  logic                                  f3_valid;
  fetch_resp_t                           f3;
  ftq_final_t                            final_rd;
  logic                                  wait_valid;
  logic         [         FTQ_IDX_W-1:0] wait_idx;
  logic                                  hit;
  logic                                  hit_leave;
  logic                                  hit_carry;
  logic         [          PARCEL_W-1:0] hit_carry_parcel;
  logic         [           VADDR_W-1:0] hit_target;
  logic                                  queue_valid;
  logic                                  queue_drop;
  logic         [     UOPQ_IN_LANES-1:0] queue_mask;
  uop_t         [     UOPQ_IN_LANES-1:0] queue_uops;
  logic         [        UC_COUNT_W-1:0] queue_count;
  logic                                  info_valid;
  logic         [         FTQ_IDX_W-1:0] info_idx;
  pd_info_t                              info;
  logic                                  redirect_valid;
  pd_redirect_t                          redirect;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dif_uop_issue dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ftq_head_i         ('0),
      .resp_load_i        (resp_load),
      .resp_i             (resp),
      .f3_valid_i         (f3_valid),
      .f3_i               (f3),
      .f3_carry_in_i      (1'b0),
      .final_rd_i         (final_rd),
      .path_empty_i       (1'b1),
      .path_older_i       (1'b0),
      .wait_valid_o       (wait_valid),
      .wait_idx_o         (wait_idx),
      .hit_o              (hit),
      .hit_leave_o        (hit_leave),
      .hit_carry_o        (hit_carry),
      .hit_carry_parcel_o (hit_carry_parcel),
      .hit_target_o       (hit_target),
      .queue_valid_o      (queue_valid),
      .queue_drop_o       (queue_drop),
      .queue_mask_o       (queue_mask),
      .queue_uops_o       (queue_uops),
      .queue_count_o      (queue_count),
      .queue_ready_i      (1'b1),
      .pd_info_valid_o    (info_valid),
      .pd_info_idx_o      (info_idx),
      .pd_info_o          (info),
      .pd_redirect_valid_o(redirect_valid),
      .pd_redirect_o      (redirect)
  );

  // One stored instruction of a line
  typedef struct {
    int       offset;
    bit       rvc;
    br_kind_e kind;
    int       imm;
    int       rd;
    int       rs1;
  } inst_t;

  // Outcome that the correction rule gives
  typedef struct {
    bit                 used;
    bit                 corrected;
    int                 end_offset;
    bit                 taken;
    logic [VADDR_W-1:0] target;
  } outcome_t;

  inst_t       lines    [$];
  int          line_end;
  int unsigned errors;
  int unsigned cases;
  int unsigned seed;

  function automatic void report(string text);
    errors++;
    $display("ERROR [%0t] uissue: %s", $time, text);
  endfunction

  function automatic logic [VADDR_W-1:0] inst_pc(inst_t inst);
    return START + VADDR_W'(2 * inst.offset) - (inst.rvc ? VADDR_W'(0) : VADDR_W'(2));
  endfunction

  function automatic logic [VADDR_W-1:0] inst_target(inst_t inst);
    return inst_pc(inst) + VADDR_W'(longint'(inst.imm));
  endfunction

  function automatic logic [VADDR_W-1:0] next_parcel(int offset);
    return START + VADDR_W'(2 * (offset + 1));
  endfunction

  // Build the lookup result of the stored lines
  function automatic fetch_resp_t make_resp(bit bytes);
    fetch_resp_t value;
    value                  = '0;
    value.ftq_idx          = BLOCK_IDX;
    value.start            = START;
    value.parcels_valid    = bytes;
    value.split            = (OFFSET_W + 1)'(PARCELS);
    value.uc.hit           = 1'b1;
    value.uc.end_offset    = OFFSET_W'(line_end);
    value.uc.count         = UC_COUNT_W'(lines.size());
    value.uc.covered[line_end] = 1'b1;
    foreach (lines[k]) begin
      value.uc.uops[k].offset  = OFFSET_W'(lines[k].offset);
      value.uc.uops[k].rvc     = lines[k].rvc;
      value.uc.uops[k].br_kind = lines[k].kind;
      value.uc.uops[k].imm     = 32'(lines[k].imm);
      value.uc.uops[k].rd      = 5'(lines[k].rd);
      value.uc.uops[k].rs1     = 5'(lines[k].rs1);
      value.uc.uops[k].raw     = 32'(k + 1);
      value.uc.covered[lines[k].offset] = 1'b1;
      value.uc.pd_info.inst_end[lines[k].offset] = 1'b1;
    end
    return value;
  endfunction

  function automatic slot_pred_t slot(br_kind_e kind, int offset, bit rvc, bit taken);
    slot_pred_t value;
    value.valid  = 1'b1;
    value.kind   = kind;
    value.offset = OFFSET_W'(offset);
    value.rvc    = rvc;
    value.taken  = taken;
    return value;
  endfunction

  function automatic block_pred_t prediction(int end_offset, bit taken, logic [VADDR_W-1:0] target,
                                             slot_pred_t first, slot_pred_t second);
    block_pred_t value;
    value            = '0;
    value.start      = START;
    value.end_offset = OFFSET_W'(end_offset);
    value.taken      = taken;
    value.target     = target;
    value.slots[0]   = first;
    value.slots[1]   = second;
    value.btb_src    = SRC_L1;
    return value;
  endfunction

  // Flush for one cycle while F3 is empty
  task automatic pulse_flush(bit all);
    @(negedge clk);
    f3_valid      = 1'b0;
    flush         = '0;
    flush.valid   = 1'b1;
    flush.all     = all;
    flush.ftq_idx = BLOCK_IDX;
    @(negedge clk);
    flush = '0;
  endtask

  // Offer the block in F2, hold it final in F3, and check what leaves and what is corrected
  task automatic run_case(string name, bit bytes, block_pred_t pred, outcome_t expected);
    int         last;
    int         delivered;
    int         wanted;
    bit         left;
    cases++;
    @(negedge clk);
    resp_load = 1'b1;
    resp      = make_resp(bytes);
    @(negedge clk);
    resp_load           = 1'b0;
    f3_valid            = 1'b1;
    f3                  = make_resp(bytes);
    final_rd.valid      = 1'b1;
    final_rd.final_pred = 1'b1;
    final_rd.pred       = pred;
    #4;
    left = hit_leave;
    if (hit != expected.used)
      report($sformatf("%s: cache path %0b, expected %0b", name, hit, expected.used));
    if (expected.used) begin
      if (!hit_leave || !queue_valid) report($sformatf("%s: block did not enter the queue", name));
      last      = -1;
      delivered = 0;
      for (int k = 0; k < UOPQ_IN_LANES; k++) begin
        if (!queue_mask[k]) continue;
        delivered++;
        last = k;
        if (queue_uops[k].br_kind != lines[k].kind || queue_uops[k].rd != 5'(lines[k].rd) ||
            queue_uops[k].rs1 != 5'(lines[k].rs1))
          report($sformatf("%s: lane %0d kind %s rd x%0d rs1 x%0d, expected %s x%0d x%0d", name, k,
                           queue_uops[k].br_kind.name(), queue_uops[k].rd, queue_uops[k].rs1,
                           lines[k].kind.name(), lines[k].rd, lines[k].rs1));
        if (queue_uops[k].block_last != (queue_uops[k].offset == OFFSET_W'(expected.end_offset)))
          report($sformatf("%s: block_last %0b at offset %0d", name, queue_uops[k].block_last,
                           queue_uops[k].offset));
        if (queue_uops[k].pred_taken != (expected.taken &&
                                         queue_uops[k].offset == OFFSET_W'(expected.end_offset)))
          report($sformatf("%s: pred_taken %0b at offset %0d", name, queue_uops[k].pred_taken,
                           queue_uops[k].offset));
      end
      wanted = 0;
      foreach (lines[k]) wanted += lines[k].offset <= expected.end_offset;
      if (delivered != wanted)
        report($sformatf("%s: %0d micro-ops delivered, expected %0d", name, delivered, wanted));
      if (last >= 0 && expected.taken && queue_uops[last].pred_target != expected.target)
        report($sformatf("%s: last micro-op predicts %h, expected %h", name,
                         queue_uops[last].pred_target, expected.target));
    end else if (hit_leave || queue_valid) begin
      report($sformatf("%s: block left on the cache path", name));
    end

    @(negedge clk);
    f3_valid = 1'b0;
    final_rd = '0;
    #4;
    if (redirect_valid != (expected.used && expected.corrected))
      report($sformatf("%s: correction %0b, expected %0b", name, redirect_valid,
                       expected.used && expected.corrected));
    if (redirect_valid) begin
      if (redirect.ftq_idx != BLOCK_IDX || redirect.pred.end_offset != OFFSET_W'(expected.end_offset) ||
          redirect.pred.taken != expected.taken || redirect.pred.target != expected.target ||
          redirect.pred.btb_src != SRC_PREDECODE)
        report($sformatf("%s: correction ends at %0d taken %0b target %h, expected %0d %0b %h",
                         name, redirect.pred.end_offset, redirect.pred.taken,
                         redirect.pred.target, expected.end_offset, expected.taken,
                         expected.target));
    end
    $display("uissue: %s: %s%s", name, expected.used ? "cache path" : "decode path",
             redirect_valid ? ", corrected" : "");
  endtask

  function automatic outcome_t outcome(bit used, bit corrected, int end_offset, bit taken,
                                       logic [VADDR_W-1:0] target);
    outcome_t value;
    value.used       = used;
    value.corrected  = corrected;
    value.end_offset = end_offset;
    value.taken      = taken;
    value.target     = target;
    return value;
  endfunction

  initial begin
    slot_pred_t none;
    slot_pred_t cond_slot;
    slot_pred_t jump_slot;
    inst_t      branch;
    inst_t      jump;
    logic [VADDR_W-1:0] wrong;
    block_pred_t pred;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("uissue: seed %0d, directed cases", seed);
    none      = '0;
    rst_n     = 1'b0;
    resp_load = 1'b0;
    flush     = '0;
    resp      = '0;
    f3_valid  = 1'b0;
    f3        = '0;
    final_rd  = '0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Line with an ADDI ending at 5, a BEQ at 7 and a JAL at 9
    lines = '{
        '{offset: 1, rvc: 1'b0, kind: BR_NONE, imm: 4, default: 0},
        '{offset: 2, rvc: 1'b1, kind: BR_NONE, imm: 1, default: 0},
        '{offset: 4, rvc: 1'b0, kind: BR_NONE, imm: 8, default: 0},
        '{offset: 5, rvc: 1'b1, kind: BR_NONE, imm: 0, default: 0},
        '{offset: 7, rvc: 1'b0, kind: BR_COND, imm: 'h40, default: 0},
        '{offset: 9, rvc: 1'b0, kind: BR_JUMP, imm: -'h20, default: 0}
    };
    line_end = 9;
    branch = lines[4];
    jump = lines[5];
    wrong = START + VADDR_W'('h400);
    cond_slot = slot(BR_COND, 7, 1'b0, 1'b1);
    jump_slot = slot(BR_JUMP, 9, 1'b0, 1'b1);

    // Alias of another block's entry, taken at the ADDI. The first block after reset takes the
    // cache path with its bytes, the later ones go through predecode.
    pred = prediction(5, 1'b1, wrong, slot(BR_COND, 5, 1'b1, 1'b1), none);
    run_case("alias with bytes after reset", 1'b1, pred,
             outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));
    run_case("alias with bytes", 1'b1, pred, outcome(1'b0, 1'b0, 0, 1'b0, '0));
    pulse_flush(1'b1);
    run_case("alias with bytes after a flush of all", 1'b1, pred,
             outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));
    pulse_flush(1'b1);
    pulse_flush(1'b0);
    run_case("alias with bytes after a partial flush", 1'b1, pred,
             outcome(1'b0, 1'b0, 0, 1'b0, '0));
    run_case("alias early", 1'b0, pred, outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));

    // Not taken to 15 past the JAL that ends the lines
    pred = prediction(15, 1'b0, START + VADDR_W'(BLOCK_BYTES), none, none);
    run_case("missed jump with bytes", 1'b1, pred, outcome(1'b0, 1'b0, 0, 1'b0, '0));
    run_case("missed jump early", 1'b0, pred, outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));

    // Missed jump behind a conditional slot
    pred = prediction(15, 1'b0, START + VADDR_W'(BLOCK_BYTES), slot(BR_COND, 7, 1'b0, 1'b0), none);
    run_case("missed jump behind a branch early", 1'b0, pred,
             outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));

    // Stale and correct direct targets
    pred = prediction(9, 1'b1, wrong, jump_slot, none);
    run_case("stale jump target with bytes", 1'b1, pred, outcome(1'b0, 1'b0, 0, 1'b0, '0));
    run_case("stale jump target early", 1'b0, pred,
             outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));
    pred = prediction(9, 1'b1, inst_target(jump), jump_slot, none);
    run_case("correct jump with bytes", 1'b1, pred,
             outcome(1'b1, 1'b0, 9, 1'b1, inst_target(jump)));
    pred = prediction(7, 1'b1, inst_target(branch), cond_slot, none);
    run_case("correct branch early", 1'b0, pred,
             outcome(1'b1, 1'b0, 7, 1'b1, inst_target(branch)));
    pred = prediction(7, 1'b1, wrong, cond_slot, none);
    run_case("stale branch target early", 1'b0, pred,
             outcome(1'b1, 1'b1, 7, 1'b1, inst_target(branch)));

    // End inside the ADDI at 3 and 4, so the cut runs to the JAL
    pred = prediction(3, 1'b0, next_parcel(3), none, none);
    run_case("end inside an instruction early", 1'b0, pred,
             outcome(1'b1, 1'b1, 9, 1'b1, inst_target(jump)));

    // Coroutine swap JALR x1, 0(x5) ending at 4, behind two ADDIs. Decode stores it as a swap,
    // so a swap slot is kept and an indirect call slot at the same parcel is removed.
    lines = '{
        '{offset: 1, rvc: 1'b0, kind: BR_NONE, imm: 4, rd: 10, rs1: 10},
        '{offset: 2, rvc: 1'b1, kind: BR_NONE, imm: 1, rd: 11, rs1: 11},
        '{offset: 4, rvc: 1'b0, kind: BR_SWAP, imm: 0, rd: 1, rs1: 5}
    };
    line_end = 4;
    wrong = START + VADDR_W'('h300);
    pred = prediction(4, 1'b1, wrong, slot(BR_SWAP, 4, 1'b0, 1'b1), none);
    run_case("swap early", 1'b0, pred, outcome(1'b1, 1'b0, 4, 1'b1, wrong));
    run_case("swap with bytes", 1'b1, pred, outcome(1'b1, 1'b0, 4, 1'b1, wrong));
    pred = prediction(4, 1'b1, wrong, slot(BR_ICALL, 4, 1'b0, 1'b1), none);
    run_case("swap predicted as an indirect call early", 1'b0, pred,
             outcome(1'b1, 1'b1, 4, 1'b0, next_parcel(4)));

    // Line of twelve compressed instructions without a transfer
    lines.delete();
    for (int k = 0; k < 12; k++)
      lines.push_back('{offset: k, rvc: 1'b1, kind: BR_NONE, imm: 0, default: 0});
    line_end = 11;
    pred = prediction(15, 1'b0, START + VADDR_W'(BLOCK_BYTES), none, none);
    run_case("past the lines early", 1'b0, pred, outcome(1'b1, 1'b1, 11, 1'b0, next_parcel(11)));
    pred = prediction(11, 1'b0, next_parcel(11), none, none);
    run_case("covered with bytes", 1'b1, pred, outcome(1'b1, 1'b0, 11, 1'b0, next_parcel(11)));

    repeat (2) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED uissue_unit seed %0d (%0d cases)", seed, cases);
      $finish;
    end else begin
      $display("TEST FAILED uissue_unit seed %0d (%0d errors in %0d cases)", seed, errors, cases);
      $fatal(1);
    end
  end

endmodule
