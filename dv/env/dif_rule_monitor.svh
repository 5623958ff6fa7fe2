// Predictor rule checks

class dif_rule_monitor;

  localparam int IDS = 1 << FTQ_IDX_W;

  // Cycles from a commit to its L2 write, and the commits after which a block must have one
  localparam int L2_WRITE_DELAY = 4;
  localparam int L2_COMMITS_TO_WRITE = 8;

  // Commit waiting for its training cycle
  typedef struct {
    longint unsigned    cycle;
    bit [VADDR_W-1:0]   start;
    hist_ckpt_t         hist;
    block_pred_t        final_pred;
    bit                 final_known;
    bit                 branch;
    bit                 lost;
    bit                 late;
    bit                 l2_written;
  } commit_record_t;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_program oracle;
  dif_backend backend;

  int errors;
  int messages;

  // Blocks in the FTQ as the trace shows them
  hist_ckpt_t  hist_of[IDS];
  block_pred_t alloc_pred_of[IDS];
  block_pred_t final_of[IDS];
  bit          final_known[IDS];
  loop_ckpt_t  loop_of[IDS];
  bit          lost_of[IDS];
  bit          branch_of[IDS];
  bit          first_pending[IDS];
  bit [VADDR_W-1:0] start_of[IDS];
  commit_record_t commits[$];

  // Table entries that an allocation has written since reset
  bit tage_written[int];
  bit itt_written[int];

  // Figures
  longint unsigned l2_writes;
  longint unsigned l2_writes_late;
  longint unsigned l2_writes_unmatched;
  longint unsigned lost_reads;
  longint unsigned lost_reads_late;
  longint unsigned swept_hits;
  longint unsigned tage_tag_zero;
  longint unsigned itt_tag_zero;
  longint unsigned alternating_merged;
  longint unsigned lost_then_written;
  longint unsigned tage_checked;
  longint unsigned itt_checked;
  longint unsigned aligned_late[bit [VADDR_W-1:0]];
  longint unsigned aligned_missed[bit [VADDR_W-1:0]];
  bit              entry_starts[bit [VADDR_W-1:0]];
  longint unsigned window_blocks;
  longint unsigned window_writes;
  longint unsigned stable_checked;
  longint unsigned alternating_checked;
  longint unsigned alternating_p1_checked;
  longint unsigned churn_commits;
  longint unsigned churn_writes;
  int              late_l2_writes[bit [VADDR_W-1:0]];
  int              entry_commits[bit [VADDR_W-1:0]];
  int              entry_lost[bit [VADDR_W-1:0]];
  bit              entry_written[bit [VADDR_W-1:0]];
  longint unsigned pd_window_redirects;
  longint unsigned swaps;
  longint unsigned swaps_known;
  longint unsigned swaps_from_stack;
  longint unsigned swaps_first;
  longint unsigned swaps_cached;
  int              swaps_since_winner;
  bit              run_dirty[bit [63:0]];
  longint unsigned clean_exits[bit [63:0]];
  longint unsigned tracked_exits[bit [63:0]];
  longint unsigned decided_exits[bit [63:0]];

  function new(virtual dif_ifu_if vif, dif_cfg cfg, dif_program oracle, dif_backend backend);
    this.vif = vif;
    this.cfg = cfg;
    this.oracle = oracle;
    this.backend = backend;
    clear_state();
  endfunction

  function void fail(string message);
    errors++;
    messages++;
    if (messages <= 20) $display("ERROR [%0d] rules: %s", vif.cycle, message);
  endfunction

  function void clear_state();
    foreach (final_known[i]) begin
      final_known[i] = 1'b0;
      first_pending[i] = 1'b0;
      branch_of[i] = 1'b0;
    end
    commits.delete();
    tage_written.delete();
    itt_written.delete();
    swaps_since_winner = 0;
  endfunction

  function bit late();
    return backend.checked > longint'(cfg.instructions) * cfg.rule_warmup_percent / 100;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  function void sample();
    trace_t tr;
    if (!vif.rst_n) begin
      clear_state();
      return;
    end
    tr = vif.trace;

    // Match training outputs to their commits
    if (tr.l2_write) begin
      l2_writes++;
      if (late()) l2_writes_late++;
      if (!mark_l2_write()) l2_writes_unmatched++;
    end
    if (tr.train_tage_valid) note_tage_allocations(tr);
    if (tr.train_it_valid && tr.train_it_alloc inside {[1 : ITTAGE_TABLES]}) note_itt_allocation(tr);
    while (commits.size() > 0 && commits[0].cycle + L2_WRITE_DELAY <= vif.cycle)
      close_commit(commits.pop_front());

    // Take the commit before any allocation of the same entry
    if (tr.train_valid) open_commit(int'(tr.train_idx));

    if (tr.final4_valid) begin
      final_of[tr.final4_idx] = tr.final4_pred;
      final_known[tr.final4_idx] = 1'b1;
      loop_of[tr.final4_idx] = tr.final4_loop;
      if (cfg.check_swept) check_swept_p4(tr);
    end
    if (tr.final_valid) begin
      final_of[tr.final_idx] = tr.final_pred;
      final_known[tr.final_idx] = 1'b1;
      loop_of[tr.final_idx] = tr.final_loop;
      if (cfg.check_swept) check_swept_p3(tr);
    end
    if (tr.redirect_valid && tr.redirect_src != RSRC_RESET) swaps_since_winner = 0;
    if (tr.redirect_valid && tr.redirect_src == RSRC_PREDECODE) begin
      final_known[tr.redirect_idx] = 1'b0;
      if (cfg.check_windows && late() && oracle.stable_end.exists(64'(start_of[tr.redirect_idx]))) begin
        pd_window_redirects++;
        fail($sformatf("predecode corrects block %h with three branches after warm-up",
                       start_of[tr.redirect_idx]));
      end
    end
    if (tr.alloc_valid) begin
      int idx;
      idx = int'(tr.alloc_idx);
      start_of[idx] = tr.alloc_pred.start;
      hist_of[idx] = tr.alloc_hist;
      alloc_pred_of[idx] = tr.alloc_pred;
      lost_of[idx] = tr.alloc_l2_lost;
      final_known[idx] = 1'b0;
      branch_of[idx] = 1'b0;
      first_pending[idx] = 1'b1;
      if (tr.alloc_l2_lost) begin
        lost_reads++;
        if (late()) lost_reads_late++;
      end
    end
  endfunction

  function void open_commit(int idx);
    commit_record_t record;
    record.cycle = vif.cycle;
    record.start = start_of[idx];
    record.hist = hist_of[idx];
    record.final_pred = final_of[idx];
    record.final_known = final_known[idx];
    record.branch = branch_of[idx];
    record.lost = lost_of[idx];
    record.late = late();
    record.l2_written = 1'b0;
    if (record.branch) entry_starts[record.start] = 1'b1;
    commits.push_back(record);
  endfunction

  function bit mark_l2_write();
    foreach (commits[i])
      if (commits[i].cycle + L2_WRITE_DELAY == vif.cycle) begin
        commits[i].l2_written = 1'b1;
        return 1'b1;
      end
    return 1'b0;
  endfunction

  function bit find_commit(output commit_record_t record);
    foreach (commits[i])
      if (commits[i].cycle + 2 == vif.cycle) begin
        record = commits[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // Address of the instruction in a slot
  static function bit [63:0] slot_pc(bit [VADDR_W-1:0] start, slot_pred_t slot);
    bit [VADDR_W-1:0] last;
    last = start + VADDR_W'(2 * slot.offset);
    return 64'(slot.rvc ? last : last - VADDR_W'(2));
  endfunction

  // A block may write its L2 copy once after warm-up, to bring a copy that a dropped request or
  // a replacement left behind up to date, and never again while its entry stays the same
  function bit second_late_write(bit [VADDR_W-1:0] start);
    late_l2_writes[start] = late_l2_writes.exists(start) ? late_l2_writes[start] + 1 : 1;
    return late_l2_writes[start] > 1;
  endfunction

  // L2 writes of the commits that the write policy leaves alone
  function void close_commit(commit_record_t record);
    block_pred_t prediction;
    prediction = record.final_pred;

    // Indirect target that ITTAGE provides, in a block predicted from its L1 or L2 entry
    if (cfg.check_churn && record.late && record.final_known && prediction.taken &&
        prediction.tgt_src == TGT_ITTAGE && prediction.btb_src inside {SRC_L1, SRC_L2}) begin
      for (int s = 0; s < SLOTS; s++)
        if (prediction.slots[s].valid && prediction.slots[s].taken &&
            oracle.churn_sites.exists(slot_pc(prediction.start, prediction.slots[s]))) begin
          churn_commits++;
          if (record.l2_written) begin
            churn_writes++;
            if (second_late_write(record.start))
              fail($sformatf("commit of block %h, predicted from %s with a target from ITTAGE, wrote the L2 BTB a second time after warm-up",
                             record.start, prediction.btb_src.name()));
          end
        end
    end

    // Windows whose entry must stay the same. A block predicted without its L1 or L2 entry may
    // write the L2 legitimately, because the entry it used is then not the one it trains.
    if (cfg.check_windows && record.late && record.branch && record.final_known &&
        prediction.btb_src inside {SRC_L1, SRC_L2} &&
        (oracle.stable_end.exists(record.start) || oracle.early_alternating.exists(record.start))) begin
      window_blocks++;
      if (record.l2_written) begin
        window_writes++;
        if (second_late_write(record.start))
          fail($sformatf("commit of window block %h, predicted from %s, wrote the L2 BTB a second time after warm-up",
                         record.start, prediction.btb_src.name()));
      end
    end

    // Count the commits of each block until the L2 holds its entry
    if (cfg.check_l2_first_write && record.branch && !entry_written.exists(record.start)) begin
      entry_commits[record.start] = entry_commits.exists(record.start) ?
                                    entry_commits[record.start] + 1 : 1;
      if (record.lost)
        entry_lost[record.start] = entry_lost.exists(record.start) ? entry_lost[record.start] + 1 : 1;
      if (record.l2_written) begin
        entry_written[record.start] = 1'b1;
        if (entry_lost.exists(record.start)) lost_then_written++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Swept entries: a tagged entry provides only after an allocation wrote it
  // ---------------------------------------------------------------------------

  static function int tage_key(int table_index, int row, int bank);
    return (table_index * TAGE_ROW_COUNT + row) * SLOTS + bank;
  endfunction

  function void note_tage_allocations(trace_t tr);
    commit_record_t record;
    if (!find_commit(record)) begin
      if (tr.train_alloc != '0) fail("TAGE allocation without a commit three cycles before");
      return;
    end
    for (int s = 0; s < SLOTS; s++) begin
      int table_index;
      if (tr.train_alloc[s] == 0) continue;
      table_index = int'(tr.train_alloc[s]) - 1;
      tage_written[tage_key(table_index, dif_pred_model::tage_row_of(record.start, record.hist,
                                                                     table_index), s)] = 1'b1;
    end
  endfunction

  function void note_itt_allocation(trace_t tr);
    commit_record_t record;
    int k;
    if (!find_commit(record)) begin
      fail("ITTAGE allocation without a commit three cycles before");
      return;
    end
    k = int'(tr.train_it_alloc);
    itt_written[k * ITT_ROW_COUNT + dif_pred_model::itt_row_of(record.start, record.hist, k)] = 1'b1;
  endfunction

  function void check_tage_source(int idx, bit [VADDR_W-1:0] start, dir_src_e source, int bank,
                                  string what);
    int table_index;
    int row;
    if (!(source inside {[DIR_T1 : DIR_T8]})) return;
    table_index = int'(source) - int'(DIR_T1);
    row = dif_pred_model::tage_row_of(start, hist_of[idx], table_index);
    tage_checked++;
    if (tage_written.exists(tage_key(table_index, row, bank))) return;
    swept_hits++;
    fail($sformatf("block %h %s T%0d row %0d bank %0d, which no allocation has written", start,
                   what, table_index + 1, row, bank));
  endfunction

  function void check_itt_source(int idx, bit [VADDR_W-1:0] start, int k);
    int row;
    if (k < 1 || k > ITTAGE_TABLES) return;
    row = dif_pred_model::itt_row_of(start, hist_of[idx], k);
    itt_checked++;
    if (itt_written.exists(k * ITT_ROW_COUNT + row)) return;
    swept_hits++;
    fail($sformatf("block %h takes its target from I%0d row %0d, which no allocation has written",
                   start, k, row));
  endfunction

  // Lookups whose tag hash is 0 in a row that no allocation has written
  function void count_tag_zero(int idx, bit [VADDR_W-1:0] start);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      int row;
      if (dif_pred_model::tage_tag_of(start, hist_of[idx], t) != 0) continue;
      row = dif_pred_model::tage_row_of(start, hist_of[idx], t);
      if (!tage_written.exists(tage_key(t, row, 0)) || !tage_written.exists(tage_key(t, row, 1)))
        tage_tag_zero++;
    end
    for (int k = 1; k <= ITTAGE_TABLES; k++) begin
      if (dif_pred_model::itt_tag_of(start, hist_of[idx], k) != 0) continue;
      if (!itt_written.exists(k * ITT_ROW_COUNT + dif_pred_model::itt_row_of(start, hist_of[idx], k)))
        itt_tag_zero++;
    end
  endfunction

  function void check_swept_p3(trace_t tr);
    int idx;
    idx = int'(tr.final_idx);
    count_tag_zero(idx, tr.final_pred.start);
    for (int s = 0; s < SLOTS; s++) begin
      if (!tr.final_pred.slots[s].valid || tr.final_pred.slots[s].kind != BR_COND) continue;
      check_tage_source(idx, tr.final_pred.start, tr.final_pred.dir_src[s], s, "takes its direction from");
      check_tage_source(idx, tr.final_pred.start, tr.final_alt[s], s, "has its altpred in");
    end
    check_itt_source(idx, tr.final_pred.start, int'(tr.final_it_provider));
  endfunction

  function void check_swept_p4(trace_t tr);
    int idx;
    idx = int'(tr.final4_idx);
    for (int s = 0; s < SLOTS; s++)
      check_tage_source(idx, tr.final4_pred.start, tr.final4_alt[s], s, "has its altpred in");
    check_itt_source(idx, tr.final4_pred.start, int'(tr.final4_it_provider));
  endfunction

  // ---------------------------------------------------------------------------
  // Correct path
  // ---------------------------------------------------------------------------

  static function bit is_branch(inst_kind_e kind);
    return kind inside {K_COND, K_JUMP, K_CALL, K_RET, K_IJUMP, K_ICALL};
  endfunction

  // One micro-op of the correct path that the back end commits
  function void take_uop(uop_t uop, path_entry_t expected);
    int idx;
    idx = int'(uop.ftq_idx);
    if (is_branch(expected.kind) && !expected.illegal && !expected.fault) branch_of[idx] = 1'b1;
    if (first_pending[idx]) begin
      first_pending[idx] = 1'b0;
      if (backend.kept_final_known[idx]) first_of_block(idx, backend.kept_final[idx]);
    end
    if (expected.kind == K_ICALL && oracle.coroutine_swaps.exists(expected.pc))
      take_swap(uop, expected);
    if (expected.kind == K_COND && oracle.decide_sites.exists(expected.pc))
      take_decide_site(uop, expected);
  endfunction

  // Entry checks on the first micro-op of a block
  function void first_of_block(int idx, block_pred_t prediction);
    bit [VADDR_W-1:0] start;
    block_pred_t early;
    start = prediction.start;
    if (!late()) return;

    // BTB misses of the aligned runs
    if (oracle.aligned_blocks.exists(64'(start))) begin
      aligned_late[start]++;
      if (prediction.btb_src != SRC_L1) aligned_missed[start]++;
    end

    // The end after slot 1 when a third branch follows
    if (cfg.check_windows && oracle.stable_end.exists(64'(start)) && !prediction.taken) begin
      stable_checked++;
      if (int'(prediction.end_offset) != oracle.stable_end[64'(start)])
        fail($sformatf("block %h with three branches ends at offset %0d, expected %0d after its second branch",
                       start, prediction.end_offset, oracle.stable_end[64'(start)]));
    end

    // The slot behind an alternating branch stays in the L1 and L0 entries
    if (cfg.check_windows && oracle.early_alternating.exists(64'(start))) begin
      if (prediction.slots[0].valid && !prediction.slots[0].taken) begin
        alternating_checked++;
        if (prediction.slots[1].valid) alternating_merged++;
        if (!prediction.slots[1].valid ||
            int'(prediction.slots[1].offset) != oracle.early_alternating[64'(start)])
          fail($sformatf("block %h predicts its alternating branch not taken without the branch at offset %0d (final, %s)",
                         start, oracle.early_alternating[64'(start)], prediction.btb_src.name()));
      end
      early = alloc_pred_of[idx];
      if (early.btb_src == SRC_L0 && early.slots[0].valid && !early.slots[0].taken) begin
        alternating_p1_checked++;
        if (!early.slots[1].valid ||
            int'(early.slots[1].offset) != oracle.early_alternating[64'(start)])
          fail($sformatf("block %h predicts its alternating branch not taken in P1 without the branch at offset %0d",
                         start, oracle.early_alternating[64'(start)]));
      end
    end
  endfunction

  // A coroutine swap known to the BTB takes its target from the stack
  function void take_swap(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    bit first;
    first = swaps_since_winner == 0;
    swaps_since_winner++;
    swaps++;
    if (backend.uop_cached) swaps_cached++;
    if (!backend.kept_final_known[uop.ftq_idx] || !uop.block_last) return;
    prediction = backend.kept_final[uop.ftq_idx];
    if (!prediction.taken || prediction.end_offset != uop.offset) return;
    swaps_known++;
    if (first) swaps_first++;
    if (oracle.ras_depth == 0) return;
    if (prediction.tgt_src == TGT_RAS) swaps_from_stack++;
    if (prediction.tgt_src != TGT_RAS || 64'(prediction.target) != expected.next_pc[VADDR_W-1:0])
      fail($sformatf("coroutine swap at %h%s predicted from %s to %h, expected the stack with %h at depth %0d",
                     expected.pc, first ? ", first after a winner," : "",
                     prediction.tgt_src.name(), prediction.target, expected.next_pc,
                     oracle.ras_depth));
  endfunction

  // Loop key of a branch, bits 18 to 1 of its last parcel
  static function bit [LOOP_KEY_W-1:0] loop_key_of(path_entry_t entry);
    bit [63:0] last;
    last = entry.rvc ? entry.pc : entry.pc + 64'd2;
    return last[LOOP_KEY_W:1];
  endfunction

  // Exits of a loop that the loop predictor must decide in a run the trackers saw whole
  function void take_decide_site(uop_t uop, path_entry_t expected);
    block_pred_t prediction;
    loop_ckpt_t trackers;
    bit [LOOP_KEY_W-1:0] key;
    bit dirty;
    bit tracked;
    bit decided;
    int slot;
    slot = -1;
    if (backend.kept_final_known[uop.ftq_idx]) begin
      prediction = backend.kept_final[uop.ftq_idx];
      slot = dif_backend::slot_at(prediction, uop.offset);
    end
    dirty = slot < 0;
    if (slot >= 0) dirty |= prediction.slots[slot].kind != BR_COND;
    if (!run_dirty.exists(expected.pc)) run_dirty[expected.pc] = 1'b1;
    run_dirty[expected.pc] |= dirty;
    if (expected.taken) return;

    // Judge the run that this exit closes
    if (late() && !run_dirty[expected.pc]) begin
      key = loop_key_of(expected);
      trackers = loop_of[uop.ftq_idx];
      tracked = 1'b0;
      for (int i = 0; i < LOOP_TRACKERS; i++)
        if (trackers.trk[i].valid && trackers.trk[i].key == key && trackers.trk[i].begun)
          tracked = 1'b1;
      decided = prediction.dir_src[slot] == DIR_LOOP;
      clean_exits[expected.pc]++;
      if (tracked) tracked_exits[expected.pc]++;
      if (decided) decided_exits[expected.pc]++;
      if (tracked && !decided)
        fail($sformatf("exit of loop %h (slot %0d of block %h) in a whole run with a begun tracker not decided by the loop predictor",
                       expected.pc, slot, prediction.start));
    end
    run_dirty[expected.pc] = dirty;
  endfunction

  // ---------------------------------------------------------------------------
  // Figures and verdicts
  // ---------------------------------------------------------------------------

  function void report_aligned();
    int sets_l1[int];
    int sets_l2[int];
    int sets_old[int];
    int entries_per_set[int];
    longint unsigned instances;
    longint unsigned missed;
    longint unsigned eligible;
    longint unsigned eligible_missed;
    foreach (oracle.aligned_blocks[start]) begin
      sets_l1[dif_program::btb_l1_set(start)] = 1;
      sets_l2[dif_program::btb_l2_set(start)] = 1;
      sets_old[int'(start[8:1])] = 1;
    end
    foreach (entry_starts[start]) begin
      int set;
      set = dif_program::btb_l1_set(64'(start));
      entries_per_set[set] = entries_per_set.exists(set) ? entries_per_set[set] + 1 : 1;
    end
    instances = 0;
    missed = 0;
    eligible = 0;
    eligible_missed = 0;
    foreach (aligned_late[start]) begin
      int set;
      instances += aligned_late[start];
      missed += aligned_missed.exists(start) ? aligned_missed[start] : 0;
      set = dif_program::btb_l1_set(64'(start));
      if (entries_per_set.exists(set) && entries_per_set[set] <= L1_WAYS) begin
        eligible += aligned_late[start];
        eligible_missed += aligned_missed.exists(start) ? aligned_missed[start] : 0;
      end
    end
    $display("rules: %0d aligned blocks in %0d runs use %0d L1 sets and %0d L2 sets (%0d L1 sets by bits 8 to 1)",
             oracle.aligned_blocks.num(), cfg.aligned_runs, sets_l1.num(), sets_l2.num(),
             sets_old.num());
    $display("rules: %0d block starts with a BTB entry, %0d L1 sets hold them, %0d of those hold more than %0d",
             entry_starts.num(), entries_per_set.num(), count_over(entries_per_set), L1_WAYS);
    $display("rules: after warm-up %0d of %0d aligned blocks missed the L1 BTB, %0d of %0d in sets that hold at most %0d entries (bound 0)",
             missed, instances, eligible_missed, eligible, L1_WAYS);
    if (!cfg.check_aligned) return;
    if (instances == 0) fail("no aligned block predicted after warm-up");
    if (eligible_missed > 0)
      fail($sformatf("%0d aligned blocks missed the L1 BTB in sets that hold at most %0d entries",
                     eligible_missed, L1_WAYS));
  endfunction

  static function int count_over(int counts[int]);
    int over;
    over = 0;
    foreach (counts[i]) if (counts[i] > L1_WAYS) over++;
    return over;
  endfunction

  // Blocks that committed their entry many times and never wrote it to the L2
  function void report_unwritten();
    int unwritten;
    int lost_always;
    unwritten = 0;
    lost_always = 0;
    foreach (entry_commits[start]) begin
      if (entry_written.exists(start) || entry_commits[start] < L2_COMMITS_TO_WRITE) continue;
      unwritten++;
      if (entry_lost.exists(start) && entry_lost[start] == entry_commits[start]) lost_always++;
      if (unwritten <= 10)
        fail($sformatf("block %h committed its entry %0d times, lost its L2 read %0d times, and never wrote the L2",
                       start, entry_commits[start], entry_lost.exists(start) ? entry_lost[start] : 0));
    end
    $display("rules: %0d of %0d blocks with an entry wrote the L2, %0d committed %0d times or more without a write, %0d of those lost every read (bound 0)",
             entry_written.num(), entry_commits.num(), unwritten, L2_COMMITS_TO_WRITE, lost_always);
    if (entry_commits.num() == 0) fail("no block with an entry committed");
  endfunction

  // Corners of the rules that the tests must reach
  function void report_cover();
    longint unsigned decided;
    decided = 0;
    foreach (decided_exits[pc]) decided += decided_exits[pc];
    if (cfg.check_swept) begin
      $display("cover: tage_tag_zero_unwritten %0d", tage_tag_zero);
      $display("cover: ittage_tag_zero_unwritten %0d", itt_tag_zero);
    end
    if (cfg.check_windows) $display("cover: alternating_slot_merged %0d", alternating_merged);
    if (cfg.check_churn) $display("cover: ittage_target_no_l2_write %0d", churn_commits - churn_writes);
    if (cfg.check_l2_first_write) $display("cover: l2_lost_then_written %0d", lost_then_written);
    if (cfg.check_swaps) begin
      $display("cover: swap_after_winner %0d", swaps_first);
      $display("cover: swap_from_uop_cache %0d", swaps_cached);
    end
    if (cfg.check_decided) $display("cover: loop_exit_decided %0d", decided);
  endfunction

  function void report();
    report_cover();
    $display("rules: %0d L2 writes (%0d after warm-up, %0d without a commit four cycles before), %0d lost L2 reads (%0d after warm-up)",
             l2_writes, l2_writes_late, l2_writes_unmatched, lost_reads, lost_reads_late);
    if (cfg.check_swept)
      $display("rules: %0d TAGE and %0d ITTAGE table sources checked, %0d from entries that no allocation wrote (bound 0)",
               tage_checked, itt_checked, swept_hits);
    if (cfg.check_aligned) report_aligned();
    if (cfg.check_windows) begin
      $display("rules: after warm-up %0d three-branch ends checked, %0d alternating blocks checked in the final and %0d in P1, %0d predecode redirects of three-branch blocks (bound 0)",
               stable_checked, alternating_checked, alternating_p1_checked, pd_window_redirects);
      $display("rules: %0d of %0d window block commits after warm-up wrote the L2 BTB (bound one per block)",
               window_writes, window_blocks);
      if (stable_checked + alternating_checked == 0) fail("no window block checked after warm-up");
    end
    if (cfg.check_churn) begin
      $display("rules: %0d of %0d commits with an ITTAGE target after warm-up wrote the L2 BTB (bound one per block)",
               churn_writes, churn_commits);
      if (churn_commits == 0) fail("no commit with an ITTAGE target after warm-up");
    end
    if (cfg.check_l2_first_write) report_unwritten();
    if (cfg.check_swaps) begin
      $display("rules: %0d coroutine swaps, %0d known to the BTB, %0d predicted from the stack, %0d first after a winner, %0d from the micro-op cache",
               swaps, swaps_known, swaps_from_stack, swaps_first, swaps_cached);
      if (swaps_known < cfg.min_swaps || swaps_first < 20)
        fail($sformatf("%0d known swaps and %0d first swaps after a winner, %0d and 20 needed",
                       swaps_known, swaps_first, cfg.min_swaps));
      if (swaps_cached < cfg.min_cached_swaps)
        fail($sformatf("%0d coroutine swaps from the micro-op cache, at least %0d needed",
                       swaps_cached, cfg.min_cached_swaps));
    end
    if (cfg.check_decided) begin
      int sites;
      sites = 0;
      foreach (oracle.decide_sites[pc]) begin
        longint unsigned clean;
        clean = clean_exits.exists(pc) ? clean_exits[pc] : 0;
        $display("rules: loop %h, %0d exits after warm-up in whole runs, %0d with a begun tracker, %0d decided by the loop predictor",
                 pc, clean, tracked_exits.exists(pc) ? tracked_exits[pc] : 0,
                 decided_exits.exists(pc) ? decided_exits[pc] : 0);
        if (clean < cfg.min_decided_exits) continue;
        sites++;
        if (!decided_exits.exists(pc))
          fail($sformatf("loop %h had %0d exits after warm-up in whole runs and the loop predictor decided none",
                         pc, clean));
      end
      if (sites == 0)
        fail($sformatf("no loop of the test had %0d exits after warm-up in whole runs",
                       cfg.min_decided_exits));
    end
  endfunction

endclass
