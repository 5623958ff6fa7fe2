// Predecode correction testbench

`include "dif_assert.svh"

module pdcorrect_tb;
  import dif_pkg::*;

  localparam logic [VADDR_W-1:0] START = 48'h0000_0058_4400;
  localparam int RANDOM_CASES = 20_000;
  localparam int PROGRESS_STEP = 5_000;
  localparam int REPORT_LIMIT = 20;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  valid;
  block_pred_t                           pred;
  br_kind_e    [PARCELS-1:0]             end_kind;
  logic        [PARCELS-1:0][VADDR_W-1:0] end_target;
  logic        [PARCELS-1:0]             end_rvc;
  logic        [PARCELS-1:0]             checked;
  logic                                  correct;
  block_pred_t                           corr;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dif_pd_correct dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .start_i     (START),
      .pred_i      (pred),
      .end_kind_i  (end_kind),
      .end_target_i(end_target),
      .end_rvc_i   (end_rvc),
      .checked_i   (checked),
      .correct_o   (correct),
      .corr_o      (corr)
  );

  // Instructions of one block, by the parcel where each ends
  typedef struct {
    bit                 ends  [PARCELS];
    bit                 rvc   [PARCELS];
    br_kind_e           kind  [PARCELS];
    logic [VADDR_W-1:0] target[PARCELS];
    bit                 check [PARCELS];
  } layout_t;

  // Outcome that the correction rule gives
  typedef struct {
    bit                 corrected;
    int                 end_offset;
    bit                 taken;
    logic [VADDR_W-1:0] target;
  } outcome_t;

  layout_t     layout;
  int unsigned errors;
  int unsigned cases;
  int unsigned corrected_cases;
  int unsigned both_wrong_cases;
  int unsigned seed;

  function automatic void report(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR [%0t] pdcorrect: %s", $time, text);
  endfunction

  function automatic bit is_jump(br_kind_e kind);
    return kind == BR_JUMP || kind == BR_CALL;
  endfunction

  function automatic bit is_direct(br_kind_e kind);
    return kind == BR_COND || is_jump(kind);
  endfunction

  function automatic logic [VADDR_W-1:0] next_parcel(int offset);
    return START + VADDR_W'(2 * (offset + 1));
  endfunction

  function automatic br_kind_e kind_at(int e);
    return layout.ends[e] ? layout.kind[e] : BR_NONE;
  endfunction

  // Start an empty layout with every parcel checked
  function automatic void clear_layout();
    foreach (layout.ends[e]) begin
      layout.ends[e]   = 1'b0;
      layout.rvc[e]    = 1'b0;
      layout.kind[e]   = BR_NONE;
      layout.target[e] = '0;
      layout.check[e]  = 1'b1;
    end
  endfunction

  // Place one instruction that ends at parcel e
  function automatic void place(int e, bit rvc, br_kind_e kind, logic [VADDR_W-1:0] target);
    layout.ends[e]   = 1'b1;
    layout.rvc[e]    = rvc;
    layout.kind[e]   = kind;
    layout.target[e] = is_direct(kind) ? target : '0;
  endfunction

  function automatic slot_pred_t slot(br_kind_e kind, int offset, bit taken);
    slot_pred_t value;
    value.valid  = 1'b1;
    value.kind   = kind;
    value.offset = OFFSET_W'(offset);
    value.rvc    = layout.rvc[offset];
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
    value.dir_src[0] = first.valid && first.kind == BR_COND ? DIR_BASE : DIR_NONE;
    return value;
  endfunction

  function automatic outcome_t outcome(bit corrected, int end_offset, bit taken,
                                       logic [VADDR_W-1:0] target);
    outcome_t value;
    value.corrected  = corrected;
    value.end_offset = end_offset;
    value.taken      = taken;
    value.target     = target;
    return value;
  endfunction

  // Count the slots where no instruction of the slot's kind ends, up to the end
  function automatic int wrong_slots(block_pred_t p);
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (p.slots[s].valid && int'(p.slots[s].offset) <= int'(p.end_offset) &&
          layout.check[p.slots[s].offset] && kind_at(p.slots[s].offset) != p.slots[s].kind)
        count++;
    end
    return count;
  endfunction

  // Tell whether the prediction shows any of the three errors of the rule
  function automatic bit needs_correction(block_pred_t p);
    int taken_slot;
    int final_end;
    final_end  = int'(p.end_offset);
    taken_slot = -1;
    for (int s = 0; s < SLOTS; s++)
      if (p.taken && p.slots[s].valid && p.slots[s].taken && int'(p.slots[s].offset) == final_end)
        taken_slot = s;

    // Check for a missed direct jump or call
    for (int e = 0; e <= final_end; e++) begin
      if (layout.check[e] && is_jump(kind_at(e)) &&
          !(taken_slot >= 0 && e == final_end && p.slots[taken_slot].kind == kind_at(e)))
        return 1'b1;
    end

    // Check the direct target of the taken slot
    if (taken_slot >= 0 && layout.check[final_end] &&
        p.slots[taken_slot].kind == kind_at(final_end) && is_direct(kind_at(final_end)) &&
        layout.target[final_end] != p.target)
      return 1'b1;

    return wrong_slots(p) > 0;
  endfunction

  // Check that a corrected block keeps every instruction up to its end
  function automatic void check_result(string name, block_pred_t p, block_pred_t c);
    int taken_count;
    int final_end;
    final_end = int'(c.end_offset);
    if (c.btb_src != SRC_PREDECODE) report($sformatf("%s: corrected block not marked", name));
    if (c.slots[1].valid && !(c.slots[0].valid && c.slots[0].offset < c.slots[1].offset))
      report($sformatf("%s: corrected slots out of order", name));

    // Check the end of a taken block against the instruction there
    taken_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!c.slots[s].valid || !c.slots[s].taken) continue;
      taken_count++;
      if (!c.taken || int'(c.slots[s].offset) != final_end)
        report($sformatf("%s: taken slot at %0d in a block ending at %0d taken %0b", name,
                         c.slots[s].offset, final_end, c.taken));
      else if (layout.check[final_end] && c.slots[s].kind != kind_at(final_end))
        report($sformatf("%s: taken slot of kind %s where %s ends", name, c.slots[s].kind.name(),
                         kind_at(final_end).name()));
    end
    // A faulting instruction ends the block itself, so nothing past it is checked
    if (c.taken) begin
      if (taken_count != 1) report($sformatf("%s: %0d taken slots in a taken block", name, taken_count));
      if (layout.check[final_end] && kind_at(final_end) == BR_NONE)
        report($sformatf("%s: taken end %0d where no transfer ends, so the instruction there is lost",
                         name, final_end));
      else if (layout.check[final_end] && is_direct(kind_at(final_end)) &&
               c.target != layout.target[final_end])
        report($sformatf("%s: taken end %0d predicts %h, decoded target %h", name, final_end,
                         c.target, layout.target[final_end]));
    end else if (final_end != PARCELS - 1 || c.target != START + VADDR_W'(BLOCK_BYTES)) begin
      report($sformatf("%s: not taken block ends at %0d with target %h", name, final_end, c.target));
    end

    // Check every kept slot that lies within the checked end
    for (int s = 0; s < SLOTS; s++) begin
      if (c.slots[s].valid && int'(c.slots[s].offset) <= int'(p.end_offset) &&
          layout.check[c.slots[s].offset] && kind_at(c.slots[s].offset) != c.slots[s].kind)
        report($sformatf("%s: kept slot %0d at %0d has kind %s where %s ends", name, s,
                         c.slots[s].offset, c.slots[s].kind.name(), kind_at(c.slots[s].offset).name()));
    end
  endfunction

  function automatic string describe_slots(block_pred_t p);
    string text;
    text = "slots";
    for (int s = 0; s < SLOTS; s++)
      if (p.slots[s].valid)
        text = {text, $sformatf(" %s@%0d%s", p.slots[s].kind.name(), p.slots[s].offset,
                                p.slots[s].taken ? " taken" : "")};
    return text;
  endfunction

  // Apply one block and check detection and result
  task automatic run_block(string name, block_pred_t p, output block_pred_t result,
                           output bit raised);
    cases++;
    @(negedge clk);
    valid = 1'b1;
    pred  = p;
    for (int e = 0; e < PARCELS; e++) begin
      end_kind[e]   = kind_at(e);
      end_target[e] = layout.target[e];
      end_rvc[e]    = layout.ends[e] && layout.rvc[e];
      checked[e]    = layout.check[e];
    end
    #1;
    raised = correct;
    result = corr;
    if (correct != needs_correction(p))
      report($sformatf("%s: correction %0b, expected %0b", name, correct, needs_correction(p)));
    if (correct) begin
      int previous;
      previous = errors;
      corrected_cases++;
      check_result(name, p, corr);
      if (errors != previous && errors <= REPORT_LIMIT) begin
        $display("  predicted end %0d taken %0b, %s", p.end_offset, p.taken, describe_slots(p));
        $display("  corrected end %0d taken %0b, %s", corr.end_offset, corr.taken,
                 describe_slots(corr));
        $display("  checked %p, kinds %p", layout.check, layout.kind);
      end
    end
    if (wrong_slots(p) == SLOTS) both_wrong_cases++;
  endtask

  // Apply one block and compare with the expected outcome
  task automatic run_case(string name, block_pred_t p, outcome_t expected);
    block_pred_t result;
    bit          raised;
    run_block(name, p, result, raised);
    if (raised != expected.corrected)
      report($sformatf("%s: correction %0b, expected %0b", name, raised, expected.corrected));
    else if (raised && (int'(result.end_offset) != expected.end_offset ||
                        result.taken != expected.taken || result.target != expected.target))
      report($sformatf("%s: corrected to end %0d taken %0b target %h, expected %0d %0b %h", name,
                       result.end_offset, result.taken, result.target, expected.end_offset,
                       expected.taken, expected.target));
    $display("pdcorrect: %s: %s", name, raised ? "corrected" : "kept");
  endtask

  // Draw a random layout, with a carry-in and a fault now and then
  function automatic void random_layout();
    int       p;
    int       roll;
    br_kind_e kind;
    clear_layout();
    p = 0;
    if ($urandom_range(0, 7) == 0) begin
      place(0, 1'b0, $urandom_range(0, 5) == 0 ? BR_COND : BR_NONE, START + 48'($urandom_range(0, 'hfff)));
      p = 1;
    end
    while (p < PARCELS) begin
      roll = $urandom_range(0, 99);
      kind = roll < 70 ? BR_NONE : roll < 85 ? BR_COND : roll < 89 ? BR_JUMP : roll < 91 ? BR_CALL :
             roll < 94 ? BR_IJUMP : roll < 96 ? BR_ICALL : roll < 98 ? BR_RET : BR_NONE;
      if ($urandom_range(0, 1) == 0) begin
        place(p, 1'b1, kind, START + 48'($urandom_range(0, 'h3fff)) - 48'h2000);
        p += 1;
      end else if (p < PARCELS - 1) begin
        place(p + 1, 1'b0, kind, START + 48'($urandom_range(0, 'h3fff)) - 48'h2000);
        p += 2;
      end else begin
        p += 1;
      end
    end

    // Stop the checks at a faulting instruction, whose parcels decode as nothing
    if ($urandom_range(0, 9) == 0) begin
      int fault;
      fault = $urandom_range(0, PARCELS - 1);
      for (int e = fault; e < PARCELS; e++) begin
        layout.check[e] = 1'b0;
        layout.kind[e]  = BR_NONE;
        layout.target[e] = '0;
      end
    end
  endfunction

  // Draw a well-formed prediction, often from an aliased entry
  function automatic block_pred_t random_prediction();
    int         count;
    int         offsets[SLOTS];
    br_kind_e   kinds[SLOTS];
    bit         taken;
    int         taken_slot;
    int         final_end;
    logic [VADDR_W-1:0] target;
    slot_pred_t slots[SLOTS];
    int         roll;

    count = $urandom_range(0, SLOTS);
    offsets[0] = $urandom_range(0, PARCELS - 1);
    offsets[1] = $urandom_range(0, PARCELS - 1);
    if (count == SLOTS) begin
      while (offsets[1] == offsets[0]) offsets[1] = $urandom_range(0, PARCELS - 1);
      if (offsets[1] < offsets[0]) begin
        int swap;
        swap       = offsets[0];
        offsets[0] = offsets[1];
        offsets[1] = swap;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      roll = $urandom_range(0, 99);
      if (roll < 60 && layout.ends[offsets[s]] && kind_at(offsets[s]) != BR_NONE)
        kinds[s] = kind_at(offsets[s]);
      else
        kinds[s] = roll < 70 ? BR_COND : br_kind_e'($urandom_range(int'(BR_COND), int'(BR_RET)));
    end

    // An unconditional slot can only be the last one used
    if (count == SLOTS && kinds[0] != BR_COND) kinds[0] = BR_COND;
    taken_slot = -1;
    if (count > 0) begin
      if (kinds[count-1] != BR_COND || $urandom_range(0, 1) == 0) taken_slot = count - 1;
      else if (count == SLOTS && $urandom_range(0, 3) == 0) taken_slot = 0;
    end
    taken = taken_slot >= 0;
    for (int s = 0; s < SLOTS; s++) begin
      slots[s] = '0;
      if (s < count) slots[s] = slot(kinds[s], offsets[s], s == taken_slot);
    end
    if (taken) begin
      final_end = offsets[taken_slot];
      target = ($urandom_range(0, 1) == 0 && is_direct(kinds[taken_slot]))
             ? layout.target[final_end] : START + 48'($urandom_range(0, 'h3fff)) - 48'h2000;
    end else begin
      final_end = count > 0 && $urandom_range(0, 1) == 0
                ? $urandom_range(offsets[count-1], PARCELS - 1) : PARCELS - 1;
      target = next_parcel(final_end);
    end
    return prediction(final_end, taken, target, slots[0], slots[1]);
  endfunction

  // Run the directed cases, from the failures seen at the top level first
  task automatic run_directed();
    logic [VADDR_W-1:0] wrong;
    logic [VADDR_W-1:0] jump_target;
    logic [VADDR_W-1:0] branch_target;
    slot_pred_t         none;
    none          = '0;
    wrong         = 48'h0000_0058_247a;
    jump_target   = START + 48'h60;
    branch_target = START - 48'h1c0;

    // Aliased entry with a conditional slot at 0 and a jump at 2, both inside 32-bit instructions
    clear_layout();
    place(1, 1'b0, BR_NONE, '0);
    place(3, 1'b0, BR_NONE, '0);
    for (int e = 4; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("both slots wrong, no jump after",
             prediction(2, 1'b1, wrong, slot(BR_COND, 0, 1'b0), slot(BR_JUMP, 2, 1'b1)),
             outcome(1'b1, PARCELS - 1, 1'b0, START + VADDR_W'(BLOCK_BYTES)));

    // Both slots wrong with a C.J further on, which now ends the block
    clear_layout();
    place(0, 1'b1, BR_NONE, '0);
    place(2, 1'b0, BR_NONE, '0);
    place(3, 1'b1, BR_JUMP, jump_target);
    for (int e = 4; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("both slots wrong, jump after",
             prediction(1, 1'b1, wrong, slot(BR_COND, 0, 1'b0), slot(BR_JUMP, 1, 1'b1)),
             outcome(1'b1, 3, 1'b1, jump_target));

    // Wrong taken slot before the next JAL, with a real branch between
    clear_layout();
    place(1, 1'b0, BR_NONE, '0);
    for (int e = 2; e < 8; e++) place(e, 1'b1, BR_NONE, '0);
    place(9, 1'b0, BR_NONE, '0);
    place(10, 1'b1, BR_COND, START + 48'h100);
    place(12, 1'b0, BR_JUMP, jump_target);
    for (int e = 13; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("both slots wrong, taken slot before a JAL",
             prediction(8, 1'b1, wrong, slot(BR_COND, 0, 1'b0), slot(BR_JUMP, 8, 1'b1)),
             outcome(1'b1, 12, 1'b1, jump_target));

    // Conditional slot on a carried-in instruction, with a C.J at offset 1
    clear_layout();
    place(0, 1'b0, BR_NONE, '0);
    place(1, 1'b1, BR_JUMP, jump_target);
    for (int e = 2; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("conditional slot on a carried-in instruction",
             prediction(0, 1'b1, wrong, slot(BR_COND, 0, 1'b1), none),
             outcome(1'b1, 1, 1'b1, jump_target));

    // One wrong slot before a correct taken branch, which keeps the end
    clear_layout();
    place(1, 1'b0, BR_NONE, '0);
    place(2, 1'b1, BR_NONE, '0);
    place(4, 1'b0, BR_COND, branch_target);
    for (int e = 5; e < 11; e++) place(e, 1'b1, BR_NONE, '0);
    place(12, 1'b0, BR_JUMP, jump_target);
    for (int e = 13; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("wrong slot before a correct branch",
             prediction(4, 1'b1, branch_target, slot(BR_COND, 0, 1'b0), slot(BR_COND, 4, 1'b1)),
             outcome(1'b1, 4, 1'b1, branch_target));
    run_case("wrong slot before a branch with a stale target",
             prediction(4, 1'b1, wrong, slot(BR_COND, 0, 1'b0), slot(BR_COND, 4, 1'b1)),
             outcome(1'b1, 4, 1'b1, branch_target));

    // Correct conditional slot kept when the taken slot is wrong
    clear_layout();
    place(0, 1'b1, BR_NONE, '0);
    place(2, 1'b0, BR_COND, START + 48'h80);
    for (int e = 3; e < 9; e++) place(e, 1'b1, BR_NONE, '0);
    place(10, 1'b0, BR_JUMP, jump_target);
    for (int e = 11; e < PARCELS; e++) place(e, 1'b1, BR_NONE, '0);
    run_case("correct branch kept, wrong jump removed",
             prediction(6, 1'b1, wrong, slot(BR_COND, 2, 1'b0), slot(BR_CALL, 6, 1'b1)),
             outcome(1'b1, 10, 1'b1, jump_target));

    // Missed jump, stale target and a clean block on the same layout
    run_case("missed jump",
             prediction(PARCELS - 1, 1'b0, START + VADDR_W'(BLOCK_BYTES), slot(BR_COND, 2, 1'b0), none),
             outcome(1'b1, 10, 1'b1, jump_target));
    run_case("stale jump target",
             prediction(10, 1'b1, wrong, slot(BR_COND, 2, 1'b0), slot(BR_JUMP, 10, 1'b1)),
             outcome(1'b1, 10, 1'b1, jump_target));
    run_case("clean block",
             prediction(10, 1'b1, jump_target, slot(BR_COND, 2, 1'b0), slot(BR_JUMP, 10, 1'b1)),
             outcome(1'b0, 10, 1'b1, jump_target));
  endtask

  // Run random blocks and check every correction against the rule's guarantees
  task automatic run_random();
    block_pred_t result;
    bit          raised;
    for (int n = 0; n < RANDOM_CASES; n++) begin
      random_layout();
      run_block($sformatf("random block %0d", n), random_prediction(), result, raised);
      if ((n + 1) % PROGRESS_STEP == 0)
        $display("pdcorrect: %0d random blocks, %0d corrected, %0d errors", n + 1, corrected_cases,
                 errors);
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("pdcorrect: seed %0d", seed);
    rst_n = 1'b0;
    valid = 1'b0;
    pred  = '0;
    end_kind   = '0;
    end_target = '0;
    end_rvc    = '0;
    checked    = '0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    run_directed();
    $display("pdcorrect: %0d directed cases, %0d errors", cases, errors);
    run_random();

    @(negedge clk);
    valid = 1'b0;
    repeat (2) @(negedge clk);
    $display("pdcorrect: %0d blocks, %0d corrected, %0d with both slots wrong", cases,
             corrected_cases, both_wrong_cases);
    if (both_wrong_cases == 0) report("no random block had both slots wrong");
    if (errors == 0) begin
      $display("TEST PASSED pdcorrect_unit seed %0d (%0d cases)", seed, cases);
      $finish;
    end else begin
      $display("TEST FAILED pdcorrect_unit seed %0d (%0d errors in %0d cases)", seed, errors, cases);
      $fatal(1);
    end
  end

endmodule
