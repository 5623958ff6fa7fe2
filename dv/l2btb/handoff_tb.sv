// Training hand-off testbench

module handoff_tb;
  import dif_pkg::*;

  localparam int unsigned Starts = 6;
  localparam int unsigned Recent = 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                       commit_fire;
  commit_t                    commit;
  logic                       retire_valid;
  ftq_retire_t                retire;
  logic                       l0_wr_valid;
  l0_entry_t                  l0_wr_entry;
  logic                       l1_wr_valid;
  logic        [L1_SET_W-1:0] l1_wr_set;
  l1_line_t                   l1_wr_line;
  logic                       l1_wr_way_known;
  logic        [L1_WAY_W-1:0] l1_wr_way;
  logic        [L1_WAY_W-1:0] l1_wr_way_in;
  logic                       t0_wr_valid;
  logic        [T0_ROW_W-1:0] t0_wr_row;
  logic        [   SLOTS-1:0] t0_wr_mask;
  t0_row_t                    t0_wr_ctr;
  tage_train_t                tage_train;
  itt_train_t                 itt_train;
  sc_train_t                  sc_train;
  l2_train_t                  l2_train;
  loop_train_t                loop_train;
  logic                       ras_commit;
  ras_op_e                    ras_commit_op;
  logic                       sweep_busy;
  logic                       sweep_last;
  logic                       l1_sweep;
  logic        [T0_ROW_W-1:0] sweep_row;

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
      .l1_wr_way_i      (l1_wr_way_in),
      .t0_wr_valid_o    (t0_wr_valid),
      .t0_wr_row_o      (t0_wr_row),
      .t0_wr_mask_o     (t0_wr_mask),
      .t0_wr_ctr_o      (t0_wr_ctr),
      .tage_train_o     (tage_train),
      .itt_train_o      (itt_train),
      .sc_train_o       (sc_train),
      .l2_train_o       (l2_train),
      .loop_train_o     (loop_train),
      .ras_commit_o     (ras_commit),
      .ras_commit_op_o  (ras_commit_op),
      .sweep_busy_o     (sweep_busy),
      .sweep_last_o     (sweep_last),
      .l1_sweep_o       (l1_sweep),
      .sweep_row_o      (sweep_row)
  );

  // Recent L1 writes of the training rules, newest first
  typedef struct {
    logic [7:0]  set;
    logic [15:0] tag;
    btb_entry_t  entry;
  } l1_write_t;

  // What the bench expects of a retired block
  typedef struct {
    bit                               writes;
    bit                               l1_found;
    bit                               l1_holds;
    logic [SLOTS-1:0]                 mask;
    btb_entry_t                       entry;
    btb_entry_t                       used;
    logic [SLOTS-1:0]                 train;
    logic [SLOTS-1:0]                 outcome;
    logic [SLOTS-1:0]                 wrong;
    int                               sums[SLOTS];
    logic [LOOP_KEY_W-1:0]            loop_start;
    logic [PARCELS-1:0]               loop_committed;
    logic [PARCELS-1:0]               loop_branch_end;
    logic [PARCELS-1:0]               loop_taken;
    logic [SLOTS-1:0]                 loop_slot;
    logic [SLOTS-1:0]                 loop_outcome;
    logic [SLOTS-1:0]                 loop_wrong;
    logic [SLOTS-1:0][LOOP_KEY_W-1:0] key;
  } expect_t;

  l1_write_t recent[$];
  logic [VADDR_W-1:0] start_pool[Starts];
  pd_info_t pool_info[Starts];

  // Commit of the previous cycle, retired in this one
  bit pending;
  commit_t pending_commit;
  ftq_retire_t pending_record;

  // Expectations of the L1 write (one cycle on) and of loop training (two on)
  bit l1_expected[2];
  expect_t l1_expect[2];
  bit loop_expected[3];
  expect_t loop_expect[3];

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_messages = 20;

  // Cover counts
  int unsigned retired;
  int unsigned writes;
  int unsigned trained_slots;
  int unsigned wrong_slots;
  int unsigned non_branch_slots;
  int unsigned from_l2_indirect;
  int unsigned forwarded_indirect;
  int unsigned merged_slots;
  int unsigned kept_ends;
  int unsigned kept_indirect;
  int unsigned held_by_l1;
  int unsigned missed_l1;
  int unsigned tagged_terms;
  int unsigned base_terms;

  function automatic void fail(string text);
    errors++;
    if (errors <= max_messages) $display("ERROR: handoff_tb cycle %0d: %s", cycle, text);
    if (errors == max_messages + 1) $display("ERROR: handoff_tb: further failures counted only");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic br_kind_e random_kind();
    case ($urandom_range(
        7
    ))
      0, 1, 2: return BR_COND;
      3: return BR_JUMP;
      4: return BR_CALL;
      5: return BR_IJUMP;
      6: return BR_ICALL;
      default: return BR_RET;
    endcase
  endfunction

  function automatic logic [VADDR_W-1:0] random_address();
    return {$urandom(), $urandom()} & {{(VADDR_W - 1) {1'b1}}, 1'b0};
  endfunction

  // Build an entry whose slots sit where predecode found the branches, with other targets
  function automatic btb_entry_t entry_like(pd_info_t info);
    btb_entry_t entry;
    entry = {$urandom(), $urandom(), $urandom(), $urandom()};
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (chance(80)) begin
        entry.slots[slot].valid  = info.first[slot].valid;
        entry.slots[slot].offset = info.first[slot].offset;
        entry.slots[slot].kind   = info.first[slot].kind;
      end
    end
    if (chance(50)) entry.end_offset = entry.slots[1].offset;
    return entry;
  endfunction

  // Draw a committed block and its FTQ record
  function automatic void random_block(output commit_t block_commit, output ftq_retire_t record);
    int unsigned offset;
    int unsigned last;
    int unsigned pool;
    bit          ends;

    block_commit = '0;
    record = '0;
    for (int unsigned word = 0; word < $bits(ftq_retire_t) / 32 + 1; word++) begin
      record = (record << 32) | ftq_retire_t'($urandom());
    end
    pool = $urandom_range(Starts - 1);
    record.start = chance(70) ? start_pool[pool] : random_address();
    record.pd_valid = chance(95);
    record.pd_info.first = '0;

    // Place up to two branches in parcel order
    offset = $urandom_range(5);
    ends = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!ends && offset < PARCELS && chance(85)) begin
        record.pd_info.first[slot].valid  = 1'b1;
        record.pd_info.first[slot].kind   = random_kind();
        record.pd_info.first[slot].offset = OFFSET_W'(offset);
        record.pd_info.first[slot].rvc    = 1'($urandom());
        record.pd_info.first[slot].target = random_address();
        ends = record.pd_info.first[slot].kind != BR_COND;
        offset += 1 + $urandom_range(4);
      end else begin
        ends = 1'b1;
      end
    end
    record.pd_info.more = chance(50);

    // Keep most blocks of a pooled start alike, so that forwarded entries match
    if (record.start == start_pool[pool] && chance(80)) record.pd_info = pool_info[pool];

    // Prediction-time entries and the final slots, often matching predecode
    if (chance(60)) record.meta.entry = entry_like(record.pd_info);
    record.final_meta.from_l2  = chance(30);
    record.final_meta.l2_entry = entry_like(record.pd_info);

    // Stop predecode after the first branch now and then, as a block that ends there does
    if (record.pd_info.first[0].kind == BR_COND && record.pd_info.first[1].valid && chance(30)) begin
      record.pd_info.first[1] = '0;
      record.pd_info.more = 1'b0;
      record.pd_info.inst_end &= PARCELS'((2 << record.pd_info.first[0].offset) - 1);
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (chance(75)) begin
        record.final_meta.slots[slot].valid  = record.pd_info.first[slot].valid;
        record.final_meta.slots[slot].kind   = record.pd_info.first[slot].kind;
        record.final_meta.slots[slot].offset = record.pd_info.first[slot].offset;
      end
      if (chance(50)) begin
        record.meta.tage.slots[slot].provider = dir_src_e'($urandom_range(9));
        record.meta.tage.slots[slot].alt = dir_src_e'($urandom_range(9));
      end
    end

    // Slots of the prediction that the entry holds at commit, in parcel order
    record.slots = '0;
    offset = $urandom_range(7);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (chance(60) && record.pd_info.first[slot].valid &&
          record.pd_info.first[slot].offset >= offset) begin
        offset = record.pd_info.first[slot].offset;
      end
      if (offset < PARCELS && chance(80)) begin
        record.slots[slot].valid  = 1'b1;
        record.slots[slot].kind   = chance(70) ? BR_COND : random_kind();
        record.slots[slot].offset = OFFSET_W'(offset);
        record.slots[slot].taken  = 1'($urandom());
      end
      offset += 1 + $urandom_range(5);
    end

    // End the commit at a random parcel, and take the branch that ends it
    last = $urandom_range(PARCELS - 1);
    for (int unsigned parcel = 0; parcel <= last; parcel++) block_commit.committed[parcel] = 1'b1;
    if (chance(3)) block_commit.committed = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      pd_branch_t branch;
      branch = record.pd_info.first[slot];
      if (branch.valid && branch.offset <= OFFSET_W'(last)) begin
        if (branch.kind != BR_COND || chance(50)) begin
          block_commit.taken[branch.offset] = 1'b1;
          break;
        end
      end
    end
    block_commit.target  = random_address();
    block_commit.ftq_idx = FTQ_IDX_W'($urandom());
  endfunction

  // Sum of one slot as the corrector rules define it
  function automatic int corrector_sum(ftq_retire_t record, int unsigned slot);
    tage_slot_meta_t slot_meta;
    dir_src_e        source;
    int              total;
    int              term;
    slot_meta = record.meta.tage.slots[slot];
    total = 0;
    for (int unsigned table_index = 0; table_index < SC_TABLES; table_index++) begin
      total += 2 * int'($signed(record.meta.sc.ctr[table_index][slot])) + 1;
    end
    source = slot_meta.alt_used ? slot_meta.alt : slot_meta.provider;
    if (source >= DIR_T1 && source <= DIR_T8) begin
      term = 2 * int'($signed(slot_meta.ctr[int'(source)-int'(DIR_T1)])) + 1;
      tagged_terms++;
    end else begin
      term = 2 * int'(record.meta.t0_ctr[slot]) - 3;
      base_terms++;
    end
    return total + 8 * term;
  endfunction

  // Work out what the training rules give for a retired block
  function automatic expect_t expected_of(commit_t block_commit, ftq_retire_t record);
    expect_t    result;
    int         last;
    bit         branch  [SLOTS];
    pd_branch_t found   [SLOTS];
    btb_entry_t old;
    int         forward;
    logic [7:0] set;
    logic [15:0] tag;
    bit         in_entry[SLOTS];
    bit         merge;

    result.writes = 1'b0;
    result.mask = '0;
    result.entry = '0;
    result.train = '0;
    result.outcome = '0;
    result.wrong = '0;
    result.key = '0;
    last = -1;
    for (int parcel = 0; parcel < PARCELS; parcel++) begin
      if (block_commit.committed[parcel]) last = parcel;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) found[slot] = record.pd_info.first[slot];
    branch[0] = last >= 0 && record.pd_valid && found[0].valid && int'(found[0].offset) <= last;
    branch[1] = branch[0] && found[0].kind == BR_COND && found[1].valid &&
        int'(found[1].offset) <= last;

    // Entry used at prediction, replaced by the newest L1 write of the same set and tag
    set = record.start[12:5] ^ {record.start[4:1], 4'd0};
    tag = record.start[28:13] ^ record.start[44:29] ^ {record.start[4:1], 12'd0};
    result.used = record.final_meta.from_l2 ? record.final_meta.l2_entry : record.meta.entry;
    old = result.used;
    forward = -1;
    foreach (recent[index]) begin
      if (recent[index].set == set && recent[index].tag == tag) begin
        forward = index;
        old = recent[index].entry;
        break;
      end
    end

    // New entry: slot 1 may lie past the committed end, or come from the old entry
    result.writes = branch[0];
    result.entry.end_offset = OFFSET_W'(PARCELS - 1);
    in_entry[0] = branch[0];
    in_entry[1] = branch[0] && found[0].kind == BR_COND && found[1].valid;
    merge = branch[0] && found[0].kind == BR_COND && !found[1].valid && old.slots[0].valid &&
        old.slots[0].offset == found[0].offset && old.slots[0].kind == BR_COND &&
        old.slots[1].valid && (record.pd_info.inst_end >> old.slots[1].offset) == '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      bit taken;
      bit same;
      if (!in_entry[slot]) continue;
      taken = branch[slot] && block_commit.taken[found[slot].offset];
      same = old.slots[slot].valid && old.slots[slot].offset == found[slot].offset;
      result.entry.slots[slot].valid  = 1'b1;
      result.entry.slots[slot].kind   = found[slot].kind;
      result.entry.slots[slot].offset = found[slot].offset;
      result.entry.slots[slot].rvc    = found[slot].rvc;
      if (taken) begin
        result.entry.slots[slot].target = block_commit.target;
      end else if (found[slot].kind inside {BR_COND, BR_JUMP, BR_CALL}) begin
        result.entry.slots[slot].target = found[slot].target;
      end else if (same) begin
        result.entry.slots[slot].target = old.slots[slot].target;
        if (forward >= 0) forwarded_indirect++;
        else if (record.final_meta.from_l2) from_l2_indirect++;
      end
    end
    if (merge) begin
      result.entry.slots[1] = old.slots[1];
      merged_slots++;
    end

    // ITTAGE owns the target of an indirect slot when it had one for the block
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (result.entry.slots[slot].valid &&
          result.entry.slots[slot].kind inside {BR_IJUMP, BR_ICALL} &&
          record.meta.ittage.used != ITTAGE_SRC_NONE) begin
        result.mask[slot] = 1'b1;
        kept_indirect++;
      end
    end
    if (result.entry.slots[1].valid) begin
      if (record.pd_info.more) begin
        result.entry.end_offset = result.entry.slots[1].offset;
      end else if (old.slots[1].valid && old.slots[1].offset == result.entry.slots[1].offset &&
                   old.end_offset == result.entry.slots[1].offset) begin
        result.entry.end_offset = result.entry.slots[1].offset;
        kept_ends++;
      end
    end
    begin
      btb_entry_t masked_old;
      btb_entry_t masked_new;
      masked_old = old;
      masked_new = result.entry;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (result.mask[slot]) begin
          masked_old.slots[slot].target = '0;
          masked_new.slots[slot].target = '0;
        end
      end
      result.l1_found = forward >= 0 || record.meta.l1_hit;
      result.l1_holds = result.l1_found && masked_old == masked_new;
    end

    // Slots that TAGE, the corrector and the loop predictor train
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_pred_t final_slot;
      final_slot = record.final_meta.slots[slot];
      result.outcome[slot] = block_commit.taken[found[slot].offset];
      result.train[slot] = branch[slot] && found[slot].kind == BR_COND && final_slot.valid &&
          final_slot.kind == BR_COND && final_slot.offset == found[slot].offset;
      result.wrong[slot] = final_slot.taken != result.outcome[slot];
      result.sums[slot] = corrector_sum(record, slot);
    end

    // Loop training takes the committed ends and the predecode branch ends,
    // and a conditional slot of the held prediction at a committed branch end
    // is marked when it was mispredicted
    result.loop_start = 18'(record.start >> 1);
    result.loop_committed = block_commit.committed;
    result.loop_branch_end = record.pd_valid ? record.pd_info.br_end : '0;
    result.loop_taken = block_commit.taken;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_pred_t held;
      held = record.slots[slot];
      result.loop_slot[slot] = held.valid && held.kind == BR_COND &&
          block_commit.committed[held.offset] && result.loop_branch_end[held.offset];
      if (held.valid && held.kind == BR_COND && block_commit.committed[held.offset] &&
          !result.loop_branch_end[held.offset] && held.taken != block_commit.taken[held.offset])
        non_branch_slots++;
      result.loop_outcome[slot] = block_commit.taken[held.offset];
      result.loop_wrong[slot] = result.loop_slot[slot] && held.taken != result.loop_outcome[slot];
      result.key[slot] = 18'((record.start + 2 * held.offset) >> 1);
    end

    // Record this block's L1 write for later blocks
    if (branch[0]) begin
      recent.push_front('{set: set, tag: tag, entry: result.entry});
      if (recent.size() > Recent) void'(recent.pop_back());
    end
    return result;
  endfunction

  // Check the T2 hand-off of the block retired in this cycle
  function automatic void check_t2(expect_t want);
    logic [SLOTS-1:0][SC_SUM_W-1:0] seen_sums;
    check(l2_train.valid === want.writes, $sformatf(
          "l2_train.valid %b, expected %b", l2_train.valid, want.writes));
    if (want.writes) begin
      writes++;
      check(l2_train.start === pending_record.start, "l2_train.start");
      check(l2_train.meta === pending_record.meta.l2, "l2_train.meta");
      check(l2_train.used === want.used, $sformatf(
            "l2_train.used %h, expected %h", l2_train.used, want.used));
      check(l2_train.entry === want.entry, $sformatf(
            "l2_train.entry %h, expected %h", l2_train.entry, want.entry));
      check(l2_train.l1_found === want.l1_found, $sformatf(
            "l2_train.l1_found %b, expected %b", l2_train.l1_found, want.l1_found));
      check(l2_train.l1_holds === want.l1_holds, $sformatf(
            "l2_train.l1_holds %b, expected %b", l2_train.l1_holds, want.l1_holds));
      check(l2_train.l2_same === ((want.mask == '0) ? pending_record.final_meta.l2_same :
                                  |(want.mask & pending_record.final_meta.l2_same_but)),
            "l2_train.l2_same");
      check(l2_train.mask === want.mask, $sformatf(
            "l2_train.mask %b, expected %b", l2_train.mask, want.mask));
      if (want.l1_holds) held_by_l1++;
      if (!want.l1_found) missed_l1++;
    end
    check(sc_train.valid === 1'b1, "sc_train.valid clear for a retired block");
    check(sc_train.train === want.train, $sformatf(
          "sc_train.train %b, expected %b", sc_train.train, want.train));
    check(tage_train.train === want.train, $sformatf(
          "tage_train.train %b, expected %b", tage_train.train, want.train));
    check(sc_train.meta === pending_record.meta.sc, "sc_train.meta");
    seen_sums = sc_train.sum;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      check(int'($signed(seen_sums[slot])) == want.sums[slot], $sformatf(
            "corrector sum of slot %0d is %0d, expected %0d",
            slot,
            $signed(
                seen_sums[slot]
            ),
            want.sums[slot]
            ));
      if (want.train[slot]) begin
        trained_slots++;
        check(sc_train.outcome[slot] === want.outcome[slot], $sformatf(
              "sc_train.outcome[%0d] %b", slot, sc_train.outcome[slot]));
      end
    end
  endfunction

  // Check loop training two cycles after T2
  function automatic void check_loop(bit valid, expect_t want);
    check(loop_train.valid === valid, $sformatf(
          "loop_train.valid %b, expected %b", loop_train.valid, valid));
    if (!valid) return;
    check(loop_train.start === want.loop_start, $sformatf(
          "loop_train.start %h, expected %h", loop_train.start, want.loop_start));
    check(loop_train.committed === want.loop_committed && loop_train.taken === want.loop_taken,
          $sformatf("loop_train committed %h taken %h, expected %h %h", loop_train.committed,
                    loop_train.taken, want.loop_committed, want.loop_taken));
    check(loop_train.branch_end === want.loop_branch_end, $sformatf(
          "loop_train.branch_end %h, expected %h", loop_train.branch_end, want.loop_branch_end));
    check(loop_train.wrong === want.loop_wrong, $sformatf(
          "loop_train.wrong %b, expected %b", loop_train.wrong, want.loop_wrong));
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!want.loop_slot[slot]) continue;
      if (want.loop_wrong[slot]) wrong_slots++;
      check(
          loop_train.outcome[slot] === want.loop_outcome[slot] &&
            loop_train.wrong[slot] === want.loop_wrong[slot] &&
            loop_train.key[slot] === want.key[slot],
          $sformatf(
          "loop_train slot %0d outcome %b wrong %b key %h, expected %b %b %h",
          slot,
          loop_train.outcome[slot],
          loop_train.wrong[slot],
          loop_train.key[slot],
          want.loop_outcome[slot],
          want.loop_wrong[slot],
          want.key[slot]
          ));
    end
  endfunction

  // Run one cycle: retire the last commit and commit a new one
  task automatic step(bit allow_commit);
    commit_t     block_commit;
    ftq_retire_t record;
    expect_t     want;

    @(negedge clk);
    cycle++;
    random_block(block_commit, record);
    retire_valid = pending;
    retire = pending_record;
    commit_fire = allow_commit && chance(80);
    commit = block_commit;
    l1_wr_way_in = L1_WAY_W'($urandom());
    #1;

    // Shift the delayed expectations
    loop_expected[2] = loop_expected[1];
    loop_expect[2]   = loop_expect[1];
    loop_expected[1] = loop_expected[0];
    loop_expect[1]   = loop_expect[0];
    l1_expected[1]   = l1_expected[0];
    l1_expect[1]     = l1_expect[0];

    check_loop(loop_expected[2], loop_expect[2]);
    check(l1_wr_valid === l1_expected[1], $sformatf(
          "l1_wr_valid %b, expected %b", l1_wr_valid, l1_expected[1]));
    if (l1_expected[1]) begin
      check(l1_wr_line.entry === l1_expect[1].entry, $sformatf(
            "L1 write entry %h, expected %h", l1_wr_line.entry, l1_expect[1].entry));
    end

    loop_expected[0] = pending;
    l1_expected[0]   = 1'b0;
    if (pending) begin
      retired++;
      want = expected_of(pending_commit, pending_record);
      check_t2(want);
      loop_expect[0] = want;
      l1_expected[0] = want.writes;
      l1_expect[0]   = want;
    end else begin
      check(l2_train.valid === 1'b0 && sc_train.valid === 1'b0, $sformatf(
            "T2 hand-off valid without a block, L2 %b corrector %b", l2_train.valid, sc_train.valid
            ));
    end
    pending = commit_fire;
    pending_commit = block_commit;
    pending_record = record;
  endtask

  initial begin
    seed = 1;
    test_name = "handoff_unit";
    cycles = 20000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed);
    $display("handoff_tb: test %s seed %0d, %0d cycles", test_name, seed, cycles);

    for (int unsigned index = 0; index < Starts; index++) begin
      commit_t     unused_commit;
      ftq_retire_t record;
      start_pool[index] = random_address();

      // Draw again when the block took this start, whose predecode record is not set yet
      do random_block(unused_commit, record); while (record.start == start_pool[index]);
      pool_info[index] = record.pd_info;

      // Give two starts a branch followed by an indirect slot, which keeps an old target
      if (index < 2) begin
        pool_info[index].first[0].valid  = 1'b1;
        pool_info[index].first[0].kind   = BR_COND;
        pool_info[index].first[0].offset = OFFSET_W'(1);
        pool_info[index].first[1].valid  = 1'b1;
        pool_info[index].first[1].kind   = (index == 0) ? BR_IJUMP : BR_RET;
        pool_info[index].first[1].offset = OFFSET_W'(4);
      end
    end
    pending = 1'b0;
    loop_expected = '{default: 1'b0};
    l1_expected = '{default: 1'b0};
    rst_n = 1'b0;
    commit_fire = 1'b0;
    commit = '0;
    retire_valid = 1'b0;
    retire = '0;
    l1_wr_way_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("handoff_tb: waiting for the sweep");
    do step(1'b0); while (sweep_busy);
    $display("handoff_tb: cycle %0d, commits start", cycle);
    for (int unsigned count = 0; count < cycles; count++) begin
      step(1'b1);
      if ((count + 1) % 5000 == 0) begin
        $display("handoff_tb: cycle %0d, %0d blocks, %0d checks, %0d errors", cycle, retired,
                 checks, errors);
      end
    end
    repeat (4) step(1'b0);

    $display("handoff_tb: %0d checks, %0d blocks retired, %0d wrote an entry, %0d trained slots",
             checks, retired, writes, trained_slots);
    $display(
        "handoff_tb: wrong final directions %0d, indirect targets from the L2 entry %0d, from a forwarded L1 write %0d, tagged terms %0d, base terms %0d",
        wrong_slots, from_l2_indirect, forwarded_indirect, tagged_terms, base_terms);
    $display(
        "handoff_tb: merged slots %0d, ends kept from the old entry %0d, indirect targets ITTAGE owns %0d, entries the L1 holds %0d, blocks the L1 missed %0d",
        merged_slots, kept_ends, kept_indirect, held_by_l1, missed_l1);
    $display("handoff_tb: mispredicted slots at a committed end that is not a branch %0d",
             non_branch_slots);

    // Fail a run that missed a case it is meant to reach
    if (writes == 0 || trained_slots == 0 || wrong_slots == 0) fail("no write or no trained slot");
    if (non_branch_slots == 0) fail("mispredicted slot at a non-branch end not reached");
    if (from_l2_indirect == 0 || forwarded_indirect == 0) fail("indirect target rule not reached");
    if (tagged_terms == 0 || base_terms == 0) fail("corrector sum of one kind not reached");
    if (merged_slots == 0 || kept_ends == 0 || kept_indirect == 0 || held_by_l1 == 0 ||
        missed_l1 == 0) begin
      fail("merge, kept end, kept indirect target, L1-held entry or L1 miss not reached");
    end

    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
