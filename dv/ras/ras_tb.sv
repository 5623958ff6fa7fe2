// Return stack unit testbench

module ras_tb;
  timeunit 1ns; timeprecision 1ps;

  import dif_pkg::*;
  import ras_tb_pkg::*;

  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_STEP = 20_000;
  localparam int PHASE_MIN = 200;
  localparam int PHASE_SPAN = 800;

  logic                         clk;
  logic                         rst_n;
  logic                         repair;
  ras_ckpt_t                    repair_ckpt;
  ras_update_t                  repair_update;
  logic                         p1_fire;
  ras_update_t                  p1_update;
  logic                         commit;
  ras_op_e                      commit_op;
  logic                         top_valid;
  logic        [RAS_ADDR_W-1:0] top_addr;
  ras_ckpt_t                    ckpt;
  logic                         full;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dif_ras dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .repair_i       (repair),
      .repair_ckpt_i  (repair_ckpt),
      .repair_update_i(repair_update),
      .p1_fire_i      (p1_fire),
      .p1_update_i    (p1_update),
      .commit_i       (commit),
      .commit_op_i    (commit_op),
      .top_valid_o    (top_valid),
      .top_addr_o     (top_addr),
      .ckpt_o         (ckpt),
      .full_o         (full)
  );

  // Reference state
  ras_state        spec;
  ras_block        blocks              [$];
  int              cseq;

  int unsigned     seed;
  int unsigned     cycles;
  longint unsigned rng_state;
  ras_profile      profiles            [$];
  ras_profile      profile;

  // Counts of what the run reached
  int unsigned     checks;
  int unsigned     errors;
  int unsigned     fires;
  int unsigned     pushes;
  int unsigned     pops;
  int unsigned     repairs;
  int unsigned     commits;
  int unsigned     full_cycles;
  int unsigned     overflow_pushes;
  int unsigned     empty_pops;
  int unsigned     committed_tops;
  int unsigned     dropped_tops;
  int unsigned     repair_push_p1_push;
  int unsigned     repair_push_p1_pop;
  int unsigned     repair_top_commits;
  int unsigned     oldest_repairs;
  int unsigned     resets;
  int unsigned     max_depth;
  int unsigned     swaps;
  int unsigned     empty_swaps;
  int unsigned     repair_swaps;
  int unsigned     repair_swap_p1_swap;
  int unsigned     commit_swaps;

  // Coroutine swaps take a small share of every operation mix
  localparam int unsigned SwapPct = 8;

  // A push and a swap both take a buffer entry, which commit retires
  function automatic bit pushes_stack(ras_op_e op);
    return (op == RAS_PUSH) || (op == RAS_SWAP);
  endfunction

  // Draw from a 64-bit xorshift so that both simulators see the same traffic
  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic bit chance(int unsigned percent);
    return (random32() % 100) < percent;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'({random32(), random32()});
  endfunction

  function automatic ras_update_t random_update(int unsigned push_pct, int unsigned pop_pct);
    ras_update_t update;
    int unsigned roll;
    roll        = below(100);
    update.addr = random_addr();
    if (roll < push_pct) update.op = RAS_PUSH;
    else if (roll < push_pct + pop_pct) update.op = RAS_POP;
    else if (roll < push_pct + pop_pct + SwapPct) update.op = RAS_SWAP;
    else update.op = RAS_NONE;
    return update;
  endfunction

  function automatic ras_ckpt_t random_ckpt();
    logic [63:0] raw;
    raw = {random32(), random32()};
    return raw[$bits(ras_ckpt_t)-1:0];
  endfunction

  // Print one of the first mismatches
  function automatic void mismatch(string field, string expected, string seen);
    if (errors < REPORT_LIMIT) begin
      $display("ras: mismatch at cycle %0d (%0t) in %s: expected %s, seen %s", cycles, $time,
               field, expected, seen);
    end
    errors++;
  endfunction

  // Compare the outputs with the reference state before the P1 operation
  task automatic check_outputs();
    ras_ckpt_t expected;
    expected = spec.ckpt(cseq);
    checks++;
    if (top_valid !== (spec.depth() != 0)) begin
      mismatch("top_valid", $sformatf("%0b", spec.depth() != 0), $sformatf("%0b", top_valid));
    end
    if (spec.depth() != 0 && top_addr !== spec.addrs[$]) begin
      mismatch("top_addr", $sformatf("%h", spec.addrs[$]), $sformatf("%h", top_addr));
    end
    if (ckpt.pos !== expected.pos) begin
      mismatch("ckpt pos", $sformatf("%0d", expected.pos), $sformatf("%0d", ckpt.pos));
    end
    if (ckpt.depth !== expected.depth) begin
      mismatch("ckpt depth", $sformatf("%0d", expected.depth), $sformatf("%0d", ckpt.depth));
    end
    if (ckpt.nseq !== expected.nseq) begin
      mismatch("ckpt nseq", $sformatf("%0d", expected.nseq), $sformatf("%0d", ckpt.nseq));
    end
    if (ckpt.top.valid !== expected.top.valid) begin
      mismatch("ckpt top valid", $sformatf("%0b", expected.top.valid), $sformatf(
               "%0b", ckpt.top.valid));
    end else if (expected.top.valid && ckpt.top.seq !== expected.top.seq) begin
      mismatch("ckpt top seq", $sformatf("%0d", expected.top.seq), $sformatf("%0d", ckpt.top.seq));
    end
    if (full !== spec.full(cseq)) begin
      mismatch("full", $sformatf("%0b", spec.full(cseq)), $sformatf("%0b", full));
    end
  endtask

  task automatic idle_inputs();
    repair        = 1'b0;
    repair_ckpt   = random_ckpt();
    repair_update = random_update(34, 33);
    p1_fire       = 1'b0;
    p1_update     = random_update(34, 33);
    commit        = 1'b0;
    commit_op     = ras_op_e'(below(3));
  endtask

  task automatic reset_model();
    spec = new();
    blocks.delete();
    cseq = 0;
  endtask

  // Hold reset for a few cycles, starting and ending between clock edges
  task automatic apply_reset();
    idle_inputs();
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  function automatic void add_profile(string name, int unsigned fire_pct, int unsigned push_pct,
                                      int unsigned pop_pct, int unsigned repair_pct,
                                      int unsigned commit_pct);
    ras_profile added;
    added = new(name, fire_pct, push_pct, pop_pct, repair_pct, commit_pct);
    profiles.push_back(added);
  endfunction

  function automatic void pick_profile();
    profile = profiles[below(profiles.size())];
  endfunction

  // One cycle: repair, P1 operation and commit, in the order the unit applies them
  task automatic step();
    int          target;
    int          first_target;
    bit          do_commit;
    bit          do_repair;
    ras_update_t correction;
    ras_update_t update;
    ras_block    block;
    ras_block    committed;

    idle_inputs();

    // Choose the commit and the repair
    do_commit    = (blocks.size() != 0) && chance(profile.commit_pct);
    first_target = do_commit ? 1 : 0;
    do_repair    = (blocks.size() > first_target) && chance(profile.repair_pct);
    target       = 0;
    if (do_repair) begin
      if (chance(50)) target = first_target + below(2);
      else target = first_target + below(blocks.size() - first_target);
      if (target >= blocks.size()) target = blocks.size() - 1;
    end

    if (do_commit) begin
      commit    = 1'b1;
      commit_op = blocks[0].op;
    end

    // Repair to the target's checkpoint and drop the younger blocks
    if (do_repair) begin
      correction    = random_update(40, 35);
      repair        = 1'b1;
      repair_ckpt   = blocks[target].ckpt;
      repair_update = correction;
      spec          = blocks[target].saved.copy();
      if (blocks[target].ckpt.top.valid && spec.seqs[$] < cseq) dropped_tops++;
      if (target == 0) oldest_repairs++;
      if (do_commit && pushes_stack(blocks[0].op) && spec.depth() != 0 &&
          spec.seqs[$] == cseq) begin
        repair_top_commits++;
      end
      if (correction.op == RAS_SWAP && spec.depth() != 0) repair_swaps++;
      spec.apply(correction.op, correction.addr);
      blocks[target].op   = correction.op;
      blocks[target].addr = correction.addr;
      while (blocks.size() > target + 1) void'(blocks.pop_back());
      repairs++;
    end

    // Fire P1 unless the reference is full
    if (spec.full(cseq)) full_cycles++;
    if (!spec.full(cseq) && chance(profile.fire_pct)) begin
      update    = random_update(profile.push_pct, profile.pop_pct);
      p1_fire   = 1'b1;
      p1_update = update;
    end

    #1;
    check_outputs();
    if (spec.depth() != 0 && spec.seqs[$] < cseq) committed_tops++;

    // Apply the P1 operation
    if (p1_fire) begin
      block           = new();
      block.saved     = spec.copy();
      block.ckpt      = spec.ckpt(cseq);
      block.op        = p1_update.op;
      block.addr      = p1_update.addr;
      block.first_seq = spec.nseq;
      blocks.push_back(block);
      fires++;
      if (p1_update.op == RAS_PUSH) begin
        pushes++;
        if (spec.depth() == RAS_DEPTH) overflow_pushes++;
        if (repair && repair_update.op == RAS_PUSH) repair_push_p1_push++;
      end else if (p1_update.op == RAS_POP) begin
        pops++;
        if (spec.depth() == 0) empty_pops++;
        if (repair && repair_update.op == RAS_PUSH) repair_push_p1_pop++;
      end else if (p1_update.op == RAS_SWAP) begin
        swaps++;
        if (spec.depth() == 0) empty_swaps++;
        if (repair && repair_update.op == RAS_SWAP) repair_swap_p1_swap++;
      end
      spec.apply(p1_update.op, p1_update.addr);
      if (spec.depth() > max_depth) max_depth = spec.depth();
    end

    // Commit the oldest block
    if (do_commit) begin
      committed = blocks.pop_front();
      if (committed.op == RAS_SWAP) commit_swaps++;
      if (pushes_stack(committed.op)) begin
        if (committed.first_seq != cseq) begin
          mismatch("bench commit order", $sformatf("%0d", cseq), $sformatf(
                   "%0d", committed.first_seq));
        end
        cseq++;
      end
      commits++;
    end

    @(negedge clk);
  endtask

  // Require that the run reached the cases that the traffic aims at
  function automatic void require(string what, int unsigned count);
    $display("ras: %s %0d", what, count);
    if (count == 0) begin
      $display("ras: the run never reached: %s", what);
      errors++;
    end
  endfunction

  initial begin
    int unsigned phase_left;
    int unsigned reset_at;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200_000;
    rng_state = {32'(seed), 32'h7f4a_7c15} ^ 64'h9e37_79b9_7f4a_7c15;
    repeat (4) void'(random32());
    $display("ras: ras_unit seed %0d, %0d cycles", seed, cycles);

    add_profile("balanced", 70, 35, 30, 8, 60);
    add_profile("calls", 80, 60, 10, 3, 75);
    add_profile("returns", 80, 10, 60, 5, 70);
    add_profile("stall", 85, 50, 20, 5, 10);
    add_profile("storm", 60, 40, 40, 40, 50);

    rst_n = 1'b0;
    idle_inputs();
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_at = cycles / 3 + below(cycles / 3);

    // Run phases of traffic, with a reset in the middle of one
    pick_profile();
    phase_left = PHASE_MIN + below(PHASE_SPAN);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle == reset_at) begin
        $display("ras: reset at cycle %0d with %0d blocks in flight", cycle, blocks.size());
        apply_reset();
      end
      if (phase_left == 0) begin
        pick_profile();
        phase_left = PHASE_MIN + below(PHASE_SPAN);
      end
      phase_left--;
      step();
      if ((cycle + 1) % PROGRESS_STEP == 0) begin
        $display("ras: cycle %0d, phase %s, depth %0d, %0d in flight, %0d checks, %0d errors",
                 cycle + 1, profile.name, spec.depth(), spec.nseq - cseq, checks, errors);
      end
    end
    idle_inputs();

    // Summarize
    require("checked cycles", checks);
    require("P1 pushes", pushes);
    require("P1 pops", pops);
    require("repairs", repairs);
    require("commits", commits);
    require("cycles with the buffer full", full_cycles);
    require("pushes on a full stack", overflow_pushes);
    require("pops on an empty stack", empty_pops);
    require("tops read from the committed stack", committed_tops);
    require("repairs dropping a committed top", dropped_tops);
    require("repair push with a P1 push", repair_push_p1_push);
    require("repair push with a P1 pop", repair_push_p1_pop);
    require("repairs whose top commits", repair_top_commits);
    require("repairs of the oldest block", oldest_repairs);
    require("P1 swaps", swaps);
    require("swaps on an empty stack", empty_swaps);
    require("repair swaps on a stack that is not empty", repair_swaps);
    require("repair swap with a P1 swap", repair_swap_p1_swap);
    require("committed swaps", commit_swaps);
    require("resets in traffic", resets);
    $display("ras: deepest stack %0d", max_depth);

    if (errors == 0) begin
      $display("TEST PASSED ras_unit seed %0d", seed);
      $finish;
    end else begin
      $display("TEST FAILED ras_unit seed %0d (%0d errors)", seed, errors);
      $fatal(1);
    end
  end

endmodule
