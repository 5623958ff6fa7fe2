// Commit outputs of BTB training for ITTAGE and the return stack

module itttrain_commit_tb;
  timeunit 1ns; timeprecision 1ps;

  import dif_pkg::*;

  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_STEP = 5000;

  typedef enum int {
    EVENT_IJUMP,
    EVENT_ICALL,
    EVENT_SECOND_SLOT,
    EVENT_PAST_END,
    EVENT_NOT_INDIRECT,
    EVENT_NO_PREDECODE,
    EVENT_PUSH,
    EVENT_POP,
    EVENT_SWAP,
    EVENT_REPLAY_UNTRAINED
  } event_e;

  localparam int EVENTS = 10;

  logic                       clk;
  logic                       rst_n;
  logic                       commit_fire;
  commit_t                    commit;
  logic                       retire_valid;
  ftq_retire_t                retire;
  itt_train_t                 itt_train;
  logic                       ras_commit;
  ras_op_e                    ras_commit_op;
  logic                       sweep_busy;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                       l0_wr_valid;
  l0_entry_t                  l0_wr_entry;
  logic                       l1_wr_valid;
  logic        [L1_SET_W-1:0] l1_wr_set;
  l1_line_t                   l1_wr_line;
  logic                       l1_wr_way_known;
  logic        [L1_WAY_W-1:0] l1_wr_way;
  logic                       t0_wr_valid;
  logic        [T0_ROW_W-1:0] t0_wr_row;
  logic        [   SLOTS-1:0] t0_wr_mask;
  t0_row_t                    t0_wr_ctr;
  tage_train_t                tage_train;
  logic                       sweep_last;
  logic                       l1_sweep;
  logic        [T0_ROW_W-1:0] sweep_row;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #1 clk = !clk;

  dif_bpu_train dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .commit_fire_i    (commit_fire),
      .commit_i         (commit),
      .retire_valid_i   (retire_valid),
      .retire_i         (retire),
      .l0_wr_valid_o    (l0_wr_valid),
      .l0_wr_entry_o    (l0_wr_entry),
      .l1_wr_valid_o    (l1_wr_valid),
      .l1_wr_set_o      (l1_wr_set),
      .l1_wr_line_o     (l1_wr_line),
      .l1_wr_way_known_o(l1_wr_way_known),
      .l1_wr_way_o      (l1_wr_way),
      .l1_wr_way_i      ('0),
      .t0_wr_valid_o    (t0_wr_valid),
      .t0_wr_row_o      (t0_wr_row),
      .t0_wr_mask_o     (t0_wr_mask),
      .t0_wr_ctr_o      (t0_wr_ctr),
      .tage_train_o     (tage_train),
      .itt_train_o      (itt_train),
      .ras_commit_o     (ras_commit),
      .ras_commit_op_o  (ras_commit_op),
      .sweep_busy_o     (sweep_busy),
      .sweep_last_o     (sweep_last),
      .l1_sweep_o       (l1_sweep),
      .sweep_row_o      (sweep_row)
  );

  int unsigned     seed;
  int unsigned     cycles;
  longint unsigned rng_state;
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     commits;
  int unsigned     events         [EVENTS];

  // Commit of the previous cycle, retired in this one
  bit              pending;
  commit_t         pending_commit;
  ftq_retire_t     pending_record;

  // Stack step expected in the next cycle
  bit              expected_ras;
  ras_op_e         expected_op;

  // Draw from a 64-bit xorshift so that both simulators see the same stimulus
  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic void mismatch(string what, string expected, string seen);
    if (errors < REPORT_LIMIT)
      $display(
          "itttrain_commit: cycle %0d mismatch %s expected %s seen %s", cycle, what, expected, seen
      );
    errors++;
  endfunction

  function automatic br_kind_e random_kind();
    int unsigned pick;
    pick = below(10);
    case (pick)
      0, 1, 2, 3: return BR_COND;
      4: return BR_JUMP;
      5: return BR_CALL;
      6: return BR_IJUMP;
      7: return BR_ICALL;
      default: return BR_RET;
    endcase
  endfunction

  // Draw a block's predecode record, its commit and the FTQ's stack operation
  function automatic void random_block(output commit_t block_commit, output ftq_retire_t record);
    int unsigned last;
    int unsigned offset;
    int unsigned pick;
    bit          ends;
    bit          place;

    block_commit = '0;
    record = '0;
    record.start = VADDR_W'(random32()) << 5;
    record.pd_valid = !chance(5);
    record.meta.ittage.row[0] = ITTAGE_ROW_W'(random32());
    record.meta.ittage.provider = ITTAGE_SRC_W'(below(8));
    record.meta.ittage.used_address = (VADDR_W - 1)'(random32());
    pick = below(4);
    record.ras_op = ras_op_e'(pick);

    // Place up to three branches in parcel order
    offset = below(6);
    ends = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      place = chance(85);
      if (!ends && offset < PARCELS && place) begin
        record.pd_info.first[slot].valid = 1'b1;
        record.pd_info.first[slot].kind = random_kind();
        record.pd_info.first[slot].offset = OFFSET_W'(offset);
        record.pd_info.first[slot].target = VADDR_W'(random32());
        ends = record.pd_info.first[slot].kind != BR_COND;
        pick = below(5);
        offset += 1 + pick;
      end else begin
        ends = 1;
      end
    end
    place = chance(50);
    record.pd_info.more = !ends && offset < PARCELS && place;

    // End the commit at a random parcel, and take the branches that end it
    last = below(PARCELS);
    for (int parcel = 0; parcel <= int'(last); parcel++) block_commit.committed[parcel] = 1'b1;
    place = chance(3);
    if (place) block_commit.committed = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pd_branch_t branch;
      branch = record.pd_info.first[slot];
      place  = chance(50);
      if (branch.valid && branch.offset <= OFFSET_W'(last)) begin
        if (branch.kind != BR_COND || place) begin
          block_commit.taken[branch.offset] = 1'b1;
          break;
        end
      end
    end
    block_commit.target  = VADDR_W'(random32()) << 1;
    block_commit.ftq_idx = FTQ_IDX_W'(below(FTQ_ENTRIES));
  endfunction

  // Work out the ITTAGE hand-off of a retired block by the training rules
  function automatic itt_train_t expected_itt(commit_t block_commit, ftq_retire_t record);
    itt_train_t       result;
    int               last;
    bit         [1:0] slot_in;
    result = '0;
    result.target = block_commit.target;
    result.meta = record.meta.ittage;
    last = -1;
    for (int parcel = 0; parcel < PARCELS; parcel++)
    if (block_commit.committed[parcel]) last = parcel;
    if (last < 0 || !record.pd_valid) begin
      events[EVENT_NO_PREDECODE]++;
      return result;
    end
    slot_in[0] = record.pd_info.first[0].valid && int'(record.pd_info.first[0].offset) <= last;
    slot_in[1] = slot_in[0] && record.pd_info.first[0].kind == BR_COND &&
        record.pd_info.first[1].valid && int'(record.pd_info.first[1].offset) <= last;
    if (record.pd_info.first[0].valid && !slot_in[0]) events[EVENT_PAST_END]++;
    for (int slot = 0; slot < SLOTS; slot++) begin
      pd_branch_t branch;
      branch = record.pd_info.first[slot];
      if (slot_in[slot] && block_commit.taken[branch.offset]) begin
        if (branch.kind == BR_IJUMP || branch.kind == BR_ICALL) begin
          result.valid = 1'b1;
          events[branch.kind==BR_IJUMP?EVENT_IJUMP : EVENT_ICALL]++;
          if (slot == 1) events[EVENT_SECOND_SLOT]++;
        end else begin
          events[EVENT_NOT_INDIRECT]++;
        end
        return result;
      end
    end
    return result;
  endfunction

  // Run one cycle: check the last stack step, retire the last commit, commit a new one
  task automatic step(bit busy);
    commit_t     block_commit;
    ftq_retire_t record;
    itt_train_t  want;

    @(negedge clk);
    cycle++;
    if (ras_commit !== expected_ras || (expected_ras && ras_commit_op !== expected_op))
      mismatch("ras_commit_o/ras_commit_op_o", $sformatf("%0b/%s", expected_ras, expected_op.name()
               ), $sformatf("%0b/%s", ras_commit, ras_commit_op.name()));

    random_block(block_commit, record);
    retire_valid = pending;
    retire = pending_record;
    commit_fire = chance(80);
    commit_fire &= busy;
    commit = block_commit;
    #0.1;

    // Check the hand-off in T2
    expected_ras = 1'b0;
    expected_op  = RAS_NONE;
    if (pending) begin
      commits++;
      want = expected_itt(pending_commit, pending_record);
      if (itt_train.valid !== want.valid)
        mismatch("itt_train_o.valid", $sformatf("%0b", want.valid), $sformatf("%0b", itt_train.valid
                 ));
      if (want.valid && itt_train.target !== want.target)
        mismatch("itt_train_o.target", $sformatf("%h", want.target), $sformatf(
                 "%h", itt_train.target));
      if (want.valid && itt_train.meta !== want.meta)
        mismatch("itt_train_o.meta", "retire meta", "other");
      expected_ras = pending_record.ras_op != RAS_NONE;
      expected_op  = pending_record.ras_op;
      if (pending_record.ras_op == RAS_PUSH) events[EVENT_PUSH]++;
      if (pending_record.ras_op == RAS_POP) events[EVENT_POP]++;
      if (pending_record.ras_op == RAS_SWAP) events[EVENT_SWAP]++;
      if (expected_ras && (!pending_record.pd_valid || pending_commit.committed == '0))
        events[EVENT_REPLAY_UNTRAINED]++;
    end else if (itt_train.valid !== 1'b0) begin
      mismatch("itt_train_o.valid without a retired block", "0", $sformatf("%0b", itt_train.valid));
    end
    pending = commit_fire;
    pending_commit = block_commit;
    pending_record = record;
  endtask

  string event_names[EVENTS] = '{
      "indirect jump handed over",
      "indirect call handed over",
      "indirect in slot 1",
      "branch past the commit",
      "taken slot not indirect",
      "nothing trained",
      "push replayed",
      "pop replayed",
      "swap replayed",
      "step of untrained block"
  };

  initial begin
    int unsigned missing;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20_000;
    rng_state = {32'(seed), 32'h2545_f491} ^ 64'hbf58_476d_1ce4_e5b9;
    repeat (4) void'(random32());
    $display("itttrain_commit: itttrain_commit seed %0d", seed);

    errors = 0;
    commits = 0;
    cycle = 0;
    pending = 0;
    pending_record = '0;
    expected_ras = 0;
    expected_op = RAS_NONE;
    rst_n = 1'b0;
    commit_fire = 1'b0;
    commit = '0;
    retire_valid = 1'b0;
    retire = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Let the sweep finish, then commit at once
    $display("itttrain_commit: waiting for the sweep");
    while (sweep_busy) step(1'b0);
    $display("itttrain_commit: %0d cycles of commits", cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      step(1'b1);
      if ((count + 1) % PROGRESS_STEP == 0)
        $display(
            "itttrain_commit: %0d cycles, %0d commits, %0d errors", count + 1, commits, errors
        );
    end
    repeat (3) step(1'b0);

    missing = 0;
    for (int index = 0; index < EVENTS; index++) begin
      $display("itttrain_commit: %s %0d", event_names[index], events[index]);
      if (events[index] == 0) begin
        $display("itttrain_commit: %s never happened", event_names[index]);
        missing++;
      end
    end
    errors += missing;

    if (errors == 0) begin
      $display("TEST PASSED itttrain_commit seed %0d", seed);
      $finish;
    end else begin
      $display("TEST FAILED itttrain_commit seed %0d (%0d errors, %0d commits)", seed, errors,
               commits);
      $fatal(1);
    end
  end

endmodule
