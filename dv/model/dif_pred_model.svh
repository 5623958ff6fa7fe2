// Predictor reference model

class dif_pred_model;

  virtual dif_ifu_if vif;
  dif_mem_pkg::dif_mem_image mem;
  dif_fault_map faults;
  dif_block_starts starts;

  int errors;
  int max_messages = 40;
  int messages;
  bit verbose;
  bit dump;
  int unsigned seed;
  int unsigned u_reset_period = U_RESET_PERIOD_DEFAULT;

  // L0 BTB, both views
  model_l0_t l0_pred[L0_ENTRIES];
  model_l0_t l0_train[L0_ENTRIES];
  int       l0_rr;

  // L1 BTB, prediction view and the training view of valid bits and pointers
  model_l1_t l1_pred[L1_SETS][L1_WAYS];
  bit       l1_valid_train[L1_SETS][L1_WAYS];
  bit [1:0] l1_rr[L1_SETS];

  // Bimodal T0
  bit [1:0] t0_pred[T0_ROWS][SLOTS];

  // Tagged tables as predictions see them
  byte      tage_ctr[TAGE_TABLES][TAGE_ROW_COUNT][SLOTS];
  shortint  tage_tag[TAGE_TABLES][TAGE_ROW_COUNT][SLOTS];
  byte      tage_u[TAGE_TABLES][TAGE_ROW_COUNT][SLOTS];
  bit       tage_valid[TAGE_TABLES][TAGE_ROW_COUNT][SLOTS];
  bit       tage_flag[TAGE_TABLES][TAGE_ROW_COUNT];
  int       use_alt_pred;
  bit       epoch_pred;

  // Training state of TAGE
  int              use_alt_train;
  bit              epoch_train;
  bit [15:0]       lfsr;
  int unsigned     update_count;
  tage_row_write_t tage_forward[TAGE_TABLES][$];
  tage_update_t    tage_pending[$];
  tage_update_t    tage_expected[$];

  // Return stack: committed stack, in-flight buffer and speculative state
  bit [RAS_ADDR_W-1:0] ras_cs[RAS_SLOTS];
  int                  ras_cpos;
  int                  ras_cd;
  bit [RAS_SEQ_W-1:0]  ras_cseq;
  bit [RAS_ADDR_W-1:0] ras_ib_addr[RAS_INFLIGHT];
  ras_ref_t            ras_ib_below[RAS_INFLIGHT];
  ras_ckpt_t           ras_spec;
  ras_commit_t         ras_commits[$];

  // ITTAGE as predictions see it, with the start that wrote each target
  itt_entry_t       itt_pred[ITT_TABLES][ITT_ROW_COUNT];
  bit [VADDR_W-1:0] itt_writer_pred[ITT_TABLES][ITT_ROW_COUNT];
  itt_region_t      regions_pred[REGIONS];

  // Training state of ITTAGE
  itt_region_t    regions_train[REGIONS];
  int             region_rr;
  itt_row_write_t itt_forward[ITT_TABLES][$];
  itt_update_t    itt_pending[$];
  itt_update_t    itt_expected[$];
  longint unsigned itt_last_update[bit [VADDR_W-1:0]];

  // Corrector as predictions see it, and its training state
  byte           sc_pred[SC_TABLES][SC_ROWS][SLOTS];
  int            theta_pred;
  int            theta_train;
  int            tc_train;
  sc_row_write_t sc_forward[SC_TABLES][$];
  sc_update_t    sc_pending[$];

  // Loop entries as predictions and training see them, and the trackers
  loop_entry_t  loop_pred[LOOP_SETS][LOOP_WAYS];
  loop_entry_t  loop_table[LOOP_SETS][LOOP_WAYS];
  loop_update_t loop_pending[$];
  loop_ckpt_t   trackers;

  // L2 BTB words, the requests waiting for their check, the updates in flight and the window of
  // the last accepted updates
  bit                l2_valid_pred[L2_SETS][L2_WAYS];
  bit                l2_round[L2_SETS][L2_WAYS];
  bit [L2_TAG_W-1:0] l2_tag_pred[L2_SETS][L2_WAYS];
  model_entry_t      l2_entry_pred[L2_SETS][L2_WAYS];
  bit [VADDR_W-1:0]  l2_writer_pred[L2_SETS][L2_WAYS];
  l2_request_t       l2_waiting[$];
  l2_update_t        l2_updates[$];
  l2_update_t        l2_forward[$];
  bit                l2_rewrite_watch[bit [VADDR_W-1:0]];

  // The next block to take an entry is the first after a back-end redirect
  bit backend_first;
  bit l2_busy_now;

  // Global history, head and path history
  bit [GHIST_BITS-1:0]  ghist;
  bit [GHIST_PTR_W-1:0] ghead;
  bit [PHIST_W-1:0]     phist;

  // Writes waiting to become visible to P1
  pending_write_t pending[$];

  // Last writes of training, newest last
  l1_forward_t l1_forward[$];
  t0_forward_t t0_forward[$];

  // Blocks by FTQ index, the blocks in P2 and P3 and a registered override
  block_record_t blocks[FTQ_ENTRIES];
  bit  in_p2, in_p3;
  int  p2_idx, p3_idx;
  bit  override_pending;
  int  override_idx;
  bit  p3_override_pending;
  int  p3_override_idx;
  bit  in_p4;
  int  p4_idx;
  bit  p4_override_pending;
  int  p4_override_idx;

  // Expected start of the next block
  bit               next_known;
  bit [VADDR_W-1:0] next_start;
  block_record_t    last_block;
  bit               have_last;

  // Committed blocks waiting to be printed
  dump_entry_t dumps[$];

  // L2 bursts by AXI ID
  bit [PADDR_W-1:0] burst_line[1 << AXI_ID_W];
  bit               burst_open[1 << AXI_ID_W];
  bit               burst_error[1 << AXI_ID_W];
  bit               burst_prefetch[1 << AXI_ID_W];
  bit               burst_discarded[1 << AXI_ID_W];
  bit               burst_labelled[1 << AXI_ID_W];
  bit               ar_last_valid;
  int               ar_last_id;

  // Last beats by physical line, of bursts that no FENCE.I discarded
  longint unsigned  line_error_end[bit [PADDR_W-1:0]];
  longint unsigned  line_demand_error_end[bit [PADDR_W-1:0]];
  longint unsigned  line_good_end[bit [PADDR_W-1:0]];

  // Statistics
  longint unsigned blocks_predicted;
  longint unsigned blocks_final;
  longint unsigned blocks_committed;
  longint unsigned insts_committed;
  longint unsigned overrides_p2;
  longint unsigned overrides_dropped;
  longint unsigned repairs[6];
  longint unsigned tage_updates;
  longint unsigned tage_allocs[TAGE_TABLES];
  longint unsigned tage_decays;
  longint unsigned useful_resets;
  longint unsigned epoch_u_cleared;
  longint unsigned stale_u_cleared;
  longint unsigned epoch_allocs;
  longint unsigned stale_allocs;
  longint unsigned overrides_p3;
  longint unsigned overrides_p3_dropped;
  longint unsigned overrides_p2_lost;
  longint unsigned overrides_p3_after_p2;
  longint unsigned last_p2_cycle;
  int              last_p2_idx;
  longint unsigned ras_full_cycles;
  longint unsigned ras_pushes;
  longint unsigned ras_pops;
  longint unsigned ras_empty_pops;
  longint unsigned ras_swaps;
  longint unsigned fetch_faults;
  longint unsigned early_corrections;
  longint unsigned faulted_branches;
  longint unsigned l2_error_blocks;
  longint unsigned itt_updates;
  longint unsigned itt_allocs[ITT_TABLES];
  longint unsigned itt_decays;
  longint unsigned region_replacements;
  longint unsigned itt_region_aliases;
  longint unsigned returns_committed;
  longint unsigned returns_wrong[3];
  longint unsigned indirects_committed;
  longint unsigned indirects_wrong[3];
  longint unsigned itt_timed[2];
  longint unsigned itt_timed_wrong[2];
  longint unsigned itt_aliased_wrong;
  longint unsigned targets_wrong_other;
  longint unsigned mispredicts_by_src[5];
  longint unsigned overrides_p4;
  longint unsigned overrides_p4_dropped;
  longint unsigned overrides_p3_by_cause[COST_CLASSES];
  longint unsigned sc_updates;
  longint unsigned sc_theta_changes;
  longint unsigned loop_decisions;
  longint unsigned loop_allocs;
  longint unsigned loop_ages;
  longint unsigned loop_drops;
  longint unsigned tracker_allocs;
  longint unsigned loop_unlisted;
  longint unsigned loop_not_taken_no_slot;
  longint unsigned loop_taken_after_slot1;
  longint unsigned loop_first_runs;
  longint unsigned loop_confirmed;
  loop_confirm_t   loop_confirms[$];
  longint unsigned l2_writes;
  longint unsigned l2_lost;
  longint unsigned l2_finals;
  longint unsigned l2_targets_wrong;
  longint unsigned l2_forwarded;
  longint unsigned l2_requests;
  longint unsigned l2_dropped;
  longint unsigned l2_unchanged;
  longint unsigned l2_window_marks;
  longint unsigned l2_replaced_found;
  longint unsigned l2_rewrite_hits;
  longint unsigned l2_lost_missed_l1;
  longint unsigned slots_merged;
  longint unsigned ittage_targets_masked;
  longint unsigned p4_loop_slots;
  longint unsigned mispredicts_by_dir[13];
  longint unsigned branches_by_dir[13];

  function new(virtual dif_ifu_if bus, dif_mem_pkg::dif_mem_image image);
    vif = bus;
    mem = image;
    starts = new();
    errors = 0;
    messages = 0;
    seed = 0;
    verbose = $test$plusargs("PRED_TRACE");
    dump = 0;
    clear_stats();
    reset_state();
  endfunction

  function void clear_stats();
    blocks_predicted = 0;
    blocks_final = 0;
    blocks_committed = 0;
    insts_committed = 0;
    overrides_p2 = 0;
    overrides_dropped = 0;
    tage_updates = 0;
    tage_decays = 0;
    useful_resets = 0;
    epoch_u_cleared = 0;
    stale_u_cleared = 0;
    epoch_allocs = 0;
    stale_allocs = 0;
    overrides_p3 = 0;
    overrides_p3_dropped = 0;
    overrides_p2_lost = 0;
    overrides_p3_after_p2 = 0;
    last_p2_cycle = 0;
    last_p2_idx = -1;
    ras_full_cycles = 0;
    ras_pushes = 0;
    ras_pops = 0;
    ras_empty_pops = 0;
    ras_swaps = 0;
    fetch_faults = 0;
    faulted_branches = 0;
    l2_error_blocks = 0;
    itt_updates = 0;
    itt_decays = 0;
    region_replacements = 0;
    itt_region_aliases = 0;
    returns_committed = 0;
    indirects_committed = 0;
    targets_wrong_other = 0;
    foreach (itt_allocs[i]) itt_allocs[i] = 0;
    foreach (returns_wrong[i]) returns_wrong[i] = 0;
    foreach (indirects_wrong[i]) indirects_wrong[i] = 0;
    foreach (itt_timed[i]) itt_timed[i] = 0;
    foreach (itt_timed_wrong[i]) itt_timed_wrong[i] = 0;
    itt_aliased_wrong = 0;
    foreach (repairs[i]) repairs[i] = 0;
    foreach (tage_allocs[i]) tage_allocs[i] = 0;
    foreach (mispredicts_by_src[i]) mispredicts_by_src[i] = 0;
    foreach (overrides_p3_by_cause[i]) overrides_p3_by_cause[i] = 0;
    overrides_p4 = 0;
    overrides_p4_dropped = 0;
    sc_updates = 0;
    sc_theta_changes = 0;
    loop_decisions = 0;
    loop_allocs = 0;
    loop_ages = 0;
    loop_drops = 0;
    tracker_allocs = 0;
    loop_unlisted = 0;
    loop_not_taken_no_slot = 0;
    loop_taken_after_slot1 = 0;
    loop_first_runs = 0;
    loop_confirmed = 0;
    l2_writes = 0;
    l2_lost = 0;
    l2_finals = 0;
    l2_targets_wrong = 0;
    l2_forwarded = 0;
    l2_requests = 0;
    l2_dropped = 0;
    l2_unchanged = 0;
    l2_window_marks = 0;
    l2_replaced_found = 0;
    l2_rewrite_hits = 0;
    l2_lost_missed_l1 = 0;
    slots_merged = 0;
    ittage_targets_masked = 0;
    p4_loop_slots = 0;
    foreach (mispredicts_by_dir[i]) mispredicts_by_dir[i] = 0;
    foreach (branches_by_dir[i]) branches_by_dir[i] = 0;
  endfunction

  function void reset_state();
    foreach (burst_open[i]) begin
      burst_open[i] = 0;
      burst_error[i] = 0;
      burst_prefetch[i] = 0;
      burst_discarded[i] = 0;
      burst_labelled[i] = 0;
    end
    ar_last_valid = 0;
    ar_last_id = 0;
    line_error_end.delete();
    line_demand_error_end.delete();
    line_good_end.delete();
    foreach (l0_pred[i]) begin
      l0_pred[i] = '0;
      l0_train[i] = '0;
    end
    l0_rr = 0;
    for (int s = 0; s < L1_SETS; s++) begin
      for (int w = 0; w < L1_WAYS; w++) begin
        l1_pred[s][w] = '0;
        l1_valid_train[s][w] = 0;
      end
      l1_rr[s] = '0;
    end
    for (int r = 0; r < T0_ROWS; r++) begin
      t0_pred[r][0] = 2'd1;
      t0_pred[r][1] = 2'd1;
    end

    // Swept tagged tables and cleared TAGE registers
    for (int t = 0; t < TAGE_TABLES; t++) begin
      for (int r = 0; r < TAGE_ROW_COUNT; r++) begin
        for (int s = 0; s < SLOTS; s++) begin
          tage_ctr[t][r][s] = 0;
          tage_tag[t][r][s] = 0;
          tage_u[t][r][s] = 0;
          tage_valid[t][r][s] = 0;
        end
        tage_flag[t][r] = 0;
      end
      tage_forward[t].delete();
    end
    use_alt_pred = 0;
    epoch_pred = 0;
    use_alt_train = 0;
    epoch_train = 0;
    update_count = 0;
    lfsr = LFSR_SEED ^ {8'h00, vif.hart_id[7:0]};
    tage_pending.delete();
    tage_expected.delete();
    dumps.delete();

    ghist = '0;
    ghead = '0;
    phist = '0;

    // Empty return stack
    foreach (ras_cs[i]) ras_cs[i] = '0;
    foreach (ras_ib_addr[i]) begin
      ras_ib_addr[i] = '0;
      ras_ib_below[i] = '0;
    end
    ras_cpos = 0;
    ras_cd = 0;
    ras_cseq = '0;
    ras_spec = '0;
    ras_commits.delete();

    // Swept ITTAGE tables and cleared region table
    for (int t = 0; t < ITT_TABLES; t++) begin
      for (int r = 0; r < ITT_ROW_COUNT; r++) begin
        itt_pred[t][r] = '0;
        itt_writer_pred[t][r] = '0;
      end
      itt_forward[t].delete();
    end
    itt_last_update.delete();
    foreach (regions_pred[i]) begin
      regions_pred[i] = '0;
      regions_train[i] = '0;
    end
    region_rr = 0;
    itt_pending.delete();
    itt_expected.delete();

    // Swept corrector tables and reset thresholds
    for (int t = 0; t < SC_TABLES; t++) begin
      for (int r = 0; r < SC_ROWS; r++) begin
        sc_pred[t][r][0] = 0;
        sc_pred[t][r][1] = 0;
      end
      sc_forward[t].delete();
    end
    theta_pred = int'(SC_THETA_RESET);
    theta_train = int'(SC_THETA_RESET);
    tc_train = 0;
    sc_pending.delete();

    // Loop entries and trackers are cleared by the reset itself
    for (int set = 0; set < LOOP_SETS; set++) begin
      for (int way = 0; way < LOOP_WAYS; way++) begin
        loop_pred[set][way] = '0;
        loop_table[set][way] = '0;
      end
    end
    loop_pending.delete();
    trackers = '0;

    // Swept L2 with cleared valid bits and pointers
    for (int set = 0; set < L2_SETS; set++) begin
      for (int way = 0; way < L2_WAYS; way++) begin
        l2_valid_pred[set][way] = 0;
        l2_tag_pred[set][way] = '0;
        l2_entry_pred[set][way] = '0;
        l2_writer_pred[set][way] = '0;
        l2_round[set][way] = 0;
      end
    end
    l2_waiting.delete();
    l2_forward.delete();
    l2_updates.delete();
    l2_rewrite_watch.delete();
    backend_first = 0;
    l2_busy_now = 0;

    pending.delete();
    l1_forward.delete();
    t0_forward.delete();
    foreach (blocks[i]) blocks[i].valid = 0;
    in_p2 = 0;
    in_p3 = 0;
    in_p4 = 0;
    override_pending = 0;
    p3_override_pending = 0;
    p4_override_pending = 0;
    next_known = 0;
    have_last = 0;
  endfunction

  function void fail(longint unsigned cycle, string text);
    errors++;
    if (messages < max_messages)
      $error("pred_model seed %0d cycle %0d: %s", seed, cycle, text);
    else if (messages == max_messages) $error("pred_model: further mismatches counted only");
    messages++;
  endfunction

  // Predictions of one block start

  function automatic bit l0_lookup(bit [VADDR_W-1:0] start, output int hit);
    hit = -1;
    for (int i = 0; i < L0_ENTRIES; i++) begin
      if (l0_pred[i].valid && l0_pred[i].tag == start[VADDR_W-1:1]) begin
        hit = i;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit l1_lookup(bit [VADDR_W-1:0] start, output int way);
    int set;
    set = l1_set(start);
    way = -1;
    for (int w = 0; w < L1_WAYS; w++) begin
      if (l1_pred[set][w].valid && l1_pred[set][w].tag == l1_tag(start)) begin
        way = w;
        return 1;
      end
    end
    return 0;
  endfunction

  // Work out one block's prediction from a BTB entry and slot directions
  static function automatic block_pred_t make_pred(bit [VADDR_W-1:0] start, bit has_entry,
                                                   model_entry_t entry, bit [SLOTS-1:0] dirs,
                                                   btb_src_e src,
                                                   dir_src_e [SLOTS-1:0] cond_src);
    block_pred_t p;
    p = '0;
    p.start = start;
    p.btb_src = has_entry ? src : SRC_NONE;
    p.tgt_src = TGT_BTB;
    p.end_offset = OFFSET_W'(PARCELS - 1);
    p.taken = 0;
    p.target = start + VADDR_W'(BLOCK_BYTES);
    if (!has_entry) return p;

    // Fill the slots up to the first taken one
    p.end_offset = entry.end_offset;
    p.target = start + {{(VADDR_W - OFFSET_W - 1) {1'b0}}, entry.end_offset, 1'b0} + VADDR_W'(2);
    for (int i = 0; i < SLOTS; i++) begin
      if (!entry.slots[i].valid) continue;
      p.slots[i].valid = 1;
      p.slots[i].kind = entry.slots[i].kind;
      p.slots[i].offset = entry.slots[i].offset;
      p.slots[i].rvc = entry.slots[i].rvc;
      if (entry.slots[i].kind == BR_COND) begin
        p.slots[i].taken = dirs[i];
        p.dir_src[i] = cond_src[i];
      end else begin
        p.slots[i].taken = 1;
      end
      if (p.slots[i].taken) begin
        p.end_offset = p.slots[i].offset;
        p.taken = 1;
        p.target = entry.slots[i].target;
        break;
      end
    end
    return p;
  endfunction

  // Describe the differences between two predictions, empty when equal
  static function automatic string diff_pred(block_pred_t expected, block_pred_t seen);
    string text;
    int last_slot;
    text = "";
    if (expected.start != seen.start)
      text = {text, $sformatf(" start %h/%h", expected.start, seen.start)};
    if (expected.end_offset != seen.end_offset)
      text = {text, $sformatf(" end %0d/%0d", expected.end_offset, seen.end_offset)};
    if (expected.taken != seen.taken)
      text = {text, $sformatf(" taken %0d/%0d", expected.taken, seen.taken)};
    if (expected.target != seen.target)
      text = {text, $sformatf(" target %h/%h", expected.target, seen.target)};
    if (expected.btb_src != seen.btb_src)
      text = {text, $sformatf(" btb_src %s/%s", expected.btb_src.name(), seen.btb_src.name())};

    // Compare slots up to the taken one
    last_slot = SLOTS - 1;
    for (int i = 0; i < SLOTS; i++) begin
      if (expected.slots[i].valid && expected.slots[i].taken) begin
        last_slot = i;
        break;
      end
    end
    if (expected.tgt_src != seen.tgt_src)
      text = {text, $sformatf(" tgt_src %s/%s", expected.tgt_src.name(), seen.tgt_src.name())};
    for (int i = last_slot + 1; i < SLOTS; i++)
      if (seen.slots[i] != '0 || seen.dir_src[i] != DIR_NONE)
        text = {text, $sformatf(" slot%0d after the taken slot not zero", i)};
    for (int i = 0; i <= last_slot; i++) begin
      if (expected.slots[i].valid != seen.slots[i].valid) begin
        text = {text, $sformatf(" slot%0d.valid %0d/%0d", i, expected.slots[i].valid,
                                seen.slots[i].valid)};
        continue;
      end
      if (!expected.slots[i].valid) continue;
      if (expected.slots[i] != seen.slots[i])
        text = {text, $sformatf(" slot%0d %s@%0d rvc%0d t%0d/%s@%0d rvc%0d t%0d", i,
                                expected.slots[i].kind.name(), expected.slots[i].offset,
                                expected.slots[i].rvc, expected.slots[i].taken,
                                seen.slots[i].kind.name(), seen.slots[i].offset,
                                seen.slots[i].rvc, seen.slots[i].taken)};
      if (expected.dir_src[i] != seen.dir_src[i])
        text = {text, $sformatf(" slot%0d.dir_src %s/%s", i, expected.dir_src[i].name(),
                                seen.dir_src[i].name())};
    end
    return text;
  endfunction

  // History bits and path bits that a prediction adds, older slot in bit 0
  static function automatic model_hist_update_t history_of(block_pred_t p);
    model_hist_update_t update;
    bit [VADDR_W-1:0] last_parcel;
    update.count = 0;
    update.bits = '0;
    update.taken = p.taken;
    update.path_bits = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!p.slots[i].valid) continue;
      if (p.taken && p.slots[i].offset > p.end_offset) break;
      if (p.slots[i].kind == BR_COND) begin
        update.bits[update.count] = p.slots[i].taken;
        update.count++;
      end
      if (p.slots[i].taken) break;
    end
    if (p.taken) begin
      last_parcel = p.start + {{(VADDR_W - OFFSET_W - 1) {1'b0}}, p.end_offset, 1'b0};
      update.path_bits = last_parcel[2:1];
    end
    return update;
  endfunction

  static function automatic bit history_differs(model_hist_update_t a, model_hist_update_t b);
    if (a.count != b.count || a.taken != b.taken) return 1;
    for (int m = 0; m < a.count; m++) if (a.bits[m] != b.bits[m]) return 1;
    return a.taken && a.path_bits != b.path_bits;
  endfunction

  static function automatic string describe_history(model_hist_update_t u);
    string text;
    text = $sformatf("%0d bits", u.count);
    for (int m = 0; m < u.count; m++) text = {text, $sformatf(" %0d", u.bits[m])};
    if (u.taken) text = {text, $sformatf(" path %0d", u.path_bits)};
    return text;
  endfunction

  // A stage overrides when the end, the target, the added history or the stack operation differ
  static function automatic bit pred_differs(block_pred_t a, block_pred_t b);
    if (a.end_offset != b.end_offset || a.taken != b.taken || a.target != b.target) return 1;
    if (ras_op_of(a) != ras_op_of(b)) return 1;
    return history_differs(history_of(a), history_of(b));
  endfunction

  // Global history

  // Add a block's bits at the head and shift its path bits in
  function void add_history(model_hist_update_t update);
    for (int m = 0; m < update.count; m++) begin
      ghist[ghead] = update.bits[m];
      ghead = ghead + 1'b1;
    end
    if (update.taken) phist = {phist[PHIST_W-3:0], update.path_bits};
  endfunction

  // Fold the newest bits of the buffer directly, as the true history gives them
  function automatic hist_ckpt_t checkpoint();
    hist_ckpt_t ckpt;
    ckpt = '0;
    ckpt.head = ghead;
    ckpt.path = phist;
    for (int k = 0; k < HIST_LENGTHS; k++) begin
      int length, width;
      int a, b, c, d;
      bit [TAGE_ROW_W-1:0] index_fold;
      bit [SMALL_ROW_W-1:0] small_fold;
      bit [TAGE_TAG_MAX_W-1:0] tag_fold;
      bit [TAGE_TAG_MAX_W-2:0] short_fold;
      length = TAGE_LENGTH[k];
      width = TAGE_TAG_WIDTH[k];
      index_fold = '0;
      tag_fold = '0;
      short_fold = '0;
      small_fold = '0;
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      for (int j = 0; j < length; j++) begin
        bit [GHIST_PTR_W-1:0] position;
        position = ghead - GHIST_PTR_W'(unsigned'(j)) - 1'b1;
        if (ghist[position]) begin
          index_fold[a] = !index_fold[a];
          tag_fold[b] = !tag_fold[b];
          short_fold[c] = !short_fold[c];
          small_fold[d] = !small_fold[d];
        end
        a = (a == TAGE_ROW_W - 1) ? 0 : a + 1;
        d = (d == SMALL_ROW_W - 1) ? 0 : d + 1;
        b = (b == width - 1) ? 0 : b + 1;
        c = (c == width - 2) ? 0 : c + 1;
      end
      ckpt.folds[k].index = index_fold;
      ckpt.folds[k].tag = tag_fold;
      ckpt.folds[k].tag_short = short_fold;
      ckpt.folds[k].index_small = small_fold;
      for (int m = 0; m < LEAVE_BITS; m++) begin
        bit [GHIST_PTR_W-1:0] position;
        position = ghead - GHIST_PTR_W'(unsigned'(length - m));
        ckpt.leave[k][m] = ghist[position];
      end
    end
    return ckpt;
  endfunction

  static function automatic string diff_checkpoint(hist_ckpt_t expected, hist_ckpt_t seen);
    string text;
    text = "";
    if (expected.head != seen.head)
      text = {text, $sformatf(" head %0d/%0d", expected.head, seen.head)};
    if (expected.path != seen.path)
      text = {text, $sformatf(" path %h/%h", expected.path, seen.path)};
    for (int k = 0; k < HIST_LENGTHS; k++) begin
      if (expected.folds[k].index != seen.folds[k].index)
        text = {text, $sformatf(" L%0d index fold %h/%h", TAGE_LENGTH[k],
                                expected.folds[k].index, seen.folds[k].index)};
      if (expected.folds[k].tag != seen.folds[k].tag)
        text = {text, $sformatf(" L%0d tag fold %h/%h", TAGE_LENGTH[k], expected.folds[k].tag,
                                seen.folds[k].tag)};
      if (expected.folds[k].tag_short != seen.folds[k].tag_short)
        text = {text, $sformatf(" L%0d short fold %h/%h", TAGE_LENGTH[k],
                                expected.folds[k].tag_short, seen.folds[k].tag_short)};
      if (expected.folds[k].index_small != seen.folds[k].index_small)
        text = {text, $sformatf(" L%0d small index fold %h/%h", TAGE_LENGTH[k],
                                expected.folds[k].index_small, seen.folds[k].index_small)};
      if (expected.leave[k] != seen.leave[k])
        text = {text, $sformatf(" L%0d leaving %b/%b", TAGE_LENGTH[k], expected.leave[k],
                                seen.leave[k])};
    end
    return text;
  endfunction

  // Rebuild the history from a block's checkpoint and its corrected bits
  function void repair(int idx, model_hist_update_t update, redirect_src_e src);
    ghead = blocks[idx].ckpt_head;
    phist = blocks[idx].ckpt_path;
    add_history(update);
    repairs[src]++;
    if (verbose)
      $display("pred_repair %s idx %0d start %h head %0d: %s", src.name(), idx,
               blocks[idx].start, blocks[idx].ckpt_head, describe_history(update));
  endfunction

  // Return stack

  function automatic bit ras_in_flight(bit [RAS_SEQ_W-1:0] seq);
    bit [RAS_SEQ_W-1:0] age, count;
    age = seq - ras_cseq;
    count = ras_spec.nseq - ras_cseq;
    return age < count;
  endfunction

  function automatic int ras_pushes_in_flight();
    bit [RAS_SEQ_W-1:0] count;
    count = ras_spec.nseq - ras_cseq;
    return int'(count);
  endfunction

  function automatic bit ras_full();
    return ras_pushes_in_flight() >= RAS_INFLIGHT;
  endfunction

  function automatic bit [VADDR_W-1:0] ras_top_address();
    bit [RAS_ADDR_W-1:0] addr;
    if (ras_spec.top.valid && ras_in_flight(ras_spec.top.seq))
      addr = ras_ib_addr[ras_spec.top.seq % RAS_INFLIGHT];
    else addr = ras_cs[ras_spec.pos];
    return {addr, 1'b0};
  endfunction

  // Operation of a prediction's taken slot, with the return address of a call
  static function automatic ras_op_e ras_op_of(block_pred_t p);
    return kind_op(taken_kind(p));
  endfunction

  static function automatic br_kind_e taken_kind(block_pred_t p);
    if (!p.taken) return BR_NONE;
    for (int i = 0; i < SLOTS; i++)
      if (p.slots[i].valid && p.slots[i].taken && p.slots[i].offset == p.end_offset)
        return p.slots[i].kind;
    return BR_NONE;
  endfunction

  static function automatic bit [VADDR_W-1:0] after_offset(bit [VADDR_W-1:0] start,
                                                           bit [OFFSET_W-1:0] offset);
    return start + {{(VADDR_W - OFFSET_W - 2) {1'b0}}, {1'b0, offset} + 5'd1, 1'b0};
  endfunction

  // Apply one operation to the speculative state
  function void ras_apply(ras_op_e op, bit [VADDR_W-1:0] return_addr);
    case (op)
      RAS_PUSH: begin
        ras_ib_addr[ras_spec.nseq % RAS_INFLIGHT] = return_addr[VADDR_W-1:1];
        ras_ib_below[ras_spec.nseq % RAS_INFLIGHT] = ras_spec.top;
        ras_spec.top.valid = 1;
        ras_spec.top.seq = ras_spec.nseq;
        ras_spec.pos = RAS_POS_W'((int'(ras_spec.pos) + 1) % RAS_SLOTS);
        if (ras_spec.depth < RAS_DEPTH) ras_spec.depth++;
        ras_spec.nseq++;
        ras_pushes++;
      end
      RAS_SWAP: begin
        if (ras_spec.depth == 0) begin
          ras_empty_pops++;
          ras_apply(RAS_PUSH, return_addr);
        end else begin
          ras_ref_t below;
          below = '0;
          if (ras_spec.top.valid && ras_in_flight(ras_spec.top.seq))
            below = ras_ib_below[ras_spec.top.seq % RAS_INFLIGHT];
          if (below.valid && !ras_in_flight(below.seq)) below.valid = 0;
          ras_ib_addr[ras_spec.nseq % RAS_INFLIGHT] = return_addr[VADDR_W-1:1];
          ras_ib_below[ras_spec.nseq % RAS_INFLIGHT] = below;
          ras_spec.top.valid = 1;
          ras_spec.top.seq = ras_spec.nseq;
          ras_spec.nseq++;
          ras_swaps++;
        end
      end
      RAS_POP: begin
        if (ras_spec.depth == 0) begin
          ras_empty_pops++;
        end else begin
          ras_ref_t below;
          below = '0;
          if (ras_spec.top.valid && ras_in_flight(ras_spec.top.seq))
            below = ras_ib_below[ras_spec.top.seq % RAS_INFLIGHT];
          if (below.valid && !ras_in_flight(below.seq)) below.valid = 0;
          ras_spec.top = below;
          ras_spec.pos = RAS_POS_W'((int'(ras_spec.pos) + RAS_SLOTS - 1) % RAS_SLOTS);
          ras_spec.depth--;
          ras_pops++;
        end
      end
      default: ;
    endcase
  endfunction

  // Reload a block's checkpoint and apply its corrected operation
  function void ras_repair(int idx, ras_op_e op, bit [VADDR_W-1:0] return_addr);
    ras_spec = blocks[idx].ras_ckpt;
    if (ras_spec.top.valid && !ras_in_flight(ras_spec.top.seq)) ras_spec.top.valid = 0;
    ras_apply(op, return_addr);
    blocks[idx].ras_op = op;
    if (verbose)
      $display("pred_ras repair idx %0d %s pos %0d depth %0d nseq %0d top %0d/%0d", idx, op.name(),
               ras_spec.pos, ras_spec.depth, ras_spec.nseq, ras_spec.top.valid,
               ras_spec.top.seq);
  endfunction

  // Commit step at the end of cycle c + 2
  function void ras_commit_step(ras_op_e op);
    case (op)
      RAS_PUSH: begin
        ras_cs[(ras_cpos + 1) % RAS_SLOTS] = ras_ib_addr[ras_cseq % RAS_INFLIGHT];
        if (ras_spec.top.valid && ras_spec.top.seq == ras_cseq) ras_spec.top.valid = 0;
        ras_cpos = (ras_cpos + 1) % RAS_SLOTS;
        ras_cseq++;
        if (ras_cd < RAS_DEPTH) ras_cd++;
      end
      RAS_SWAP: begin
        if (ras_cd == 0) begin
          ras_commit_step(RAS_PUSH);
        end else begin
          ras_cs[ras_cpos] = ras_ib_addr[ras_cseq % RAS_INFLIGHT];
          if (ras_spec.top.valid && ras_spec.top.seq == ras_cseq) ras_spec.top.valid = 0;
          ras_cseq++;
        end
      end
      RAS_POP: begin
        if (ras_cd > 0) begin
          ras_cpos = (ras_cpos + RAS_SLOTS - 1) % RAS_SLOTS;
          ras_cd--;
        end
      end
      default: ;
    endcase
  endfunction

  // The sequence number of an invalid top reference carries no meaning
  static function automatic string diff_ras(ras_ckpt_t expected, ras_ckpt_t seen);
    string text;
    text = "";
    if (expected.top.valid != seen.top.valid ||
        (expected.top.valid && expected.top.seq != seen.top.seq))
      text = {text, $sformatf(" top %0d/%0d seq %0d/%0d", expected.top.valid, seen.top.valid,
                              expected.top.seq, seen.top.seq)};
    if (expected.pos != seen.pos) text = {text, $sformatf(" pos %0d/%0d", expected.pos, seen.pos)};
    if (expected.depth != seen.depth)
      text = {text, $sformatf(" depth %0d/%0d", expected.depth, seen.depth)};
    if (expected.nseq != seen.nseq)
      text = {text, $sformatf(" nseq %0d/%0d", expected.nseq, seen.nseq)};
    return text;
  endfunction

  // ITTAGE

  static function automatic int itt_base_row(bit [VADDR_W-1:0] start);
    bit [ITTAGE_ROW_W-1:0] row;
    row = start[9:1] ^ start[18:10];
    return int'(row);
  endfunction

  // Table Ik takes the folds of history length k + 1 of the series
  static function automatic int itt_row_of(bit [VADDR_W-1:0] start, hist_ckpt_t ckpt, int k);
    bit [ITTAGE_ROW_W-1:0] row;
    int length;
    length = k + ITTAGE_FIRST_LENGTH - 1;
    row = start[9:1] ^ start[18:10] ^ ckpt.folds[length].index_small ^ ckpt.path[8:0];
    return int'(row);
  endfunction

  static function automatic int itt_tag_of(bit [VADDR_W-1:0] start, hist_ckpt_t ckpt, int k);
    bit [ITTAGE_TAG_MAX_W-1:0] tag;
    bit [ITTAGE_TAG_MAX_W-1:0] mask;
    int length;
    length = k + ITTAGE_FIRST_LENGTH - 1;
    mask = ITTAGE_TAG_MAX_W'((1 << ittage_tag_w(k - 1)) - 1);
    tag = ITTAGE_TAG_MAX_W'(start >> 10) ^ ITTAGE_TAG_MAX_W'({start[8:1], start[9]}) ^
          ckpt.folds[length].tag ^ {ckpt.folds[length].tag_short, 1'b0};
    return int'(tag & mask);
  endfunction

  function automatic bit [VADDR_W-1:0] itt_address(itt_target_t target);
    return {regions_pred[target.region].high, target.offset, 1'b0};
  endfunction

  // Read every table in P1, and the region table as the block's P2 cycle sees it
  function void itt_predict(ref block_record_t b, input hist_ckpt_t ckpt);
    itt_read_t r;
    r.row[0] = itt_base_row(b.start);
    r.tag[0] = 0;
    r.entry[0] = itt_pred[0][r.row[0]];
    r.hit[0] = 0;
    for (int k = 1; k < ITT_TABLES; k++) begin
      r.row[k] = itt_row_of(b.start, ckpt, k);
      r.tag[k] = itt_tag_of(b.start, ckpt, k);
      r.entry[k] = itt_pred[k][r.row[k]];
      r.hit[k] = r.entry[k].valid && int'(r.entry[k].tag) == r.tag[k];
    end
    for (int k = 0; k < ITT_TABLES; k++) r.address[k] = itt_address(r.entry[k].target);

    // Provider, then altpred below it
    r.provider = -1;
    r.alt = -1;
    for (int k = ITT_TABLES - 1; k >= 1; k--) begin
      if (!r.hit[k]) continue;
      if (r.provider < 0) r.provider = k;
      else if (r.alt < 0) r.alt = k;
    end
    if (r.provider >= 1 && r.alt < 0 && r.entry[0].valid) r.alt = 0;

    // A provider with ctr 0 yields to altpred
    if (r.provider >= 1) r.used = (r.entry[r.provider].ctr == 0 && r.alt >= 0) ? r.alt : r.provider;
    else r.used = r.entry[0].valid ? 0 : -1;
    r.used_target = r.used >= 0 ? r.entry[r.used].target : '0;
    r.target = r.used >= 0 ? itt_address(r.used_target) : '0;
    b.itt = r;
    b.itt_writer = r.used >= 0 ? itt_writer_pred[r.used][r.row[r.used]] : '0;
  endfunction

  // ITTAGE's target at an indirect jump or call that ends the prediction
  static function automatic int take_ittage(ref block_pred_t p, input block_record_t b);
    if (!(taken_kind(p) inside {BR_IJUMP, BR_ICALL})) return ITT_NONE;
    if (b.itt.used < 0) return ITT_NONE;
    p.target = b.itt.target;
    p.tgt_src = TGT_ITTAGE;
    return b.itt.used;
  endfunction

  function automatic string describe_itt(block_record_t b);
    string text;
    text = $sformatf("; ittage provider %0d alt %0d used %0d target %h", b.itt.provider,
                     b.itt.alt, b.itt.used, b.itt.target);
    for (int k = 0; k < ITT_TABLES; k++)
      if (k == 0 ? b.itt.entry[0].valid : b.itt.hit[k])
        text = {text, $sformatf(" I%0d row %0d ctr %0d u %0d region %0d offset %h", k,
                                b.itt.row[k], b.itt.entry[k].ctr, b.itt.entry[k].u,
                                b.itt.entry[k].target.region, b.itt.entry[k].target.offset)};
    return text;
  endfunction

  // Tagged tables

  static function automatic int tage_row_of(bit [VADDR_W-1:0] start, hist_ckpt_t ckpt, int t);
    bit [TAGE_ROW_W-1:0] row;
    bit [PHIST_W-1:0] path;
    path = ckpt.path & PHIST_W'((1 << TAGE_PATH_BITS[t]) - 1);
    row = start[10:1] ^ start[20:11] ^ ckpt.folds[t].index ^ path[TAGE_ROW_W-1:0];
    return int'(row);
  endfunction

  static function automatic int tage_tag_of(bit [VADDR_W-1:0] start, hist_ckpt_t ckpt, int t);
    bit [TAGE_TAG_MAX_W-1:0] tag;
    bit [TAGE_TAG_MAX_W-1:0] mask;
    mask = TAGE_TAG_MAX_W'((1 << TAGE_TAG_WIDTH[t]) - 1);
    tag = TAGE_TAG_MAX_W'(start >> 11) ^ ckpt.folds[t].tag ^
          {ckpt.folds[t].tag_short, 1'b0};
    return int'(tag & mask);
  endfunction

  static function automatic dir_src_e table_src(int t);
    return t < 0 ? DIR_BASE : dir_src_e'(int'(DIR_T1) + t);
  endfunction

  static function automatic bit fresh_ctr(int ctr);
    return ctr == 0 || ctr == -1;
  endfunction

  // Read T1 to T8 in P1 and decide each slot index as P2 does
  function void tage_predict(ref block_record_t b, input hist_ckpt_t ckpt);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      b.tage_row[t] = tage_row_of(b.start, ckpt, t);
      b.tage_tag[t] = tage_tag_of(b.start, ckpt, t);
    end
    b.tage_epoch = epoch_pred;
    b.tage_use_alt = use_alt_pred;
    for (int s = 0; s < SLOTS; s++) begin
      tage_slot_read_t r;
      bit base_taken;
      bit alt_taken;
      r.provider = -1;
      r.alt = -1;
      for (int t = TAGE_TABLES - 1; t >= 0; t--) begin
        int row;
        row = b.tage_row[t];
        r.ctr[t] = tage_ctr[t][row][s];
        r.u[t] = tage_flag[t][row] ? 0 : tage_u[t][row][s];
        r.hit[t] = tage_valid[t][row][s] && tage_tag[t][row][s] == b.tage_tag[t];
        if (r.hit[t]) begin
          if (r.provider < 0) r.provider = t;
          else if (r.alt < 0) r.alt = t;
        end
      end
      base_taken = b.t0_ctr[s] >= 2;
      alt_taken = r.alt >= 0 ? r.ctr[r.alt] >= 0 : base_taken;
      r.alt_used = 0;
      if (r.provider < 0) begin
        r.taken = base_taken;
        r.dir_src = DIR_BASE;
      end else if (fresh_ctr(r.ctr[r.provider]) && r.u[r.provider] == 0 && use_alt_pred >= 0) begin
        r.taken = alt_taken;
        r.dir_src = table_src(r.alt);
        r.alt_used = 1;
      end else begin
        r.taken = r.ctr[r.provider] >= 0;
        r.dir_src = table_src(r.provider);
      end
      b.tage[s] = r;
    end
  endfunction

  // Statistical corrector

  static function automatic int sc_row_of(bit [VADDR_W-1:0] start, hist_ckpt_t ckpt, int t);
    bit [SC_ROW_W-1:0] row;
    row = start[9:1] ^ start[18:10];
    if (t > 0) row = row ^ ckpt.folds[t-1].index_small;
    return int'(row);
  endfunction

  // TAGE term of the sum, from the counter that gave TAGE's direction
  static function automatic int sc_tage_value(tage_slot_read_t r, bit [1:0] t0_ctr);
    int source;
    source = r.alt_used ? r.alt : r.provider;
    if (source >= 0) return 8 * (2 * r.ctr[source] + 1);
    return 8 * (2 * int'(t0_ctr) - 3);
  endfunction

  static function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  // Read the four tables in P1 and form both banks' sums and decisions
  function void sc_predict(ref block_record_t b, input hist_ckpt_t ckpt);
    b.sc_theta = theta_pred;
    for (int t = 0; t < SC_TABLES; t++) begin
      b.sc_row[t] = sc_row_of(b.start, ckpt, t);
      for (int s = 0; s < SLOTS; s++) b.sc_ctr[t][s] = sc_pred[t][b.sc_row[t]][s];
    end
    for (int s = 0; s < SLOTS; s++) begin
      int sum;
      sum = sc_tage_value(b.tage[s], b.t0_ctr[s]);
      for (int t = 0; t < SC_TABLES; t++) sum += 2 * b.sc_ctr[t][s] + 1;
      b.sc_sum[s] = sum;
      b.sc_taken[s] = sum >= 0;
      b.sc_override[s] = b.sc_taken[s] != b.tage[s].taken && magnitude(sum) >= b.sc_theta;
    end
  endfunction

  // Loop predictor

  function automatic int loop_way_of(bit [LOOP_KEY_W-1:0] key, bit training);
    int set;
    set = int'(loop_set(key));
    for (int way = 0; way < LOOP_WAYS; way++) begin
      loop_entry_t e;
      e = training ? loop_table[set][way] : loop_pred[set][way];
      if (e.valid && e.tag == loop_tag(key)) return way;
    end
    return -1;
  endfunction

  // P2 lookup of both conditional slots of the entry that P2 used, whatever their direction
  function void loop_lookup(ref block_record_t b);
    for (int s = 0; s < SLOTS; s++) begin
      loop_read_t r;
      int way;
      r = '{default: 0};
      if (b.p2_has_entry && b.used_entry.slots[s].valid && b.used_entry.slots[s].kind == BR_COND)
      begin
        r.looked_up = 1;
        r.key = loop_key(b.start, b.used_entry.slots[s].offset);
        way = loop_way_of(r.key, 0);
        if (way >= 0) begin
          loop_entry_t e;
          e = loop_pred[loop_set(r.key)][way];
          r.hit = 1;
          r.dir = e.dir;
          r.trip = int'(e.trip);
          r.confident = e.conf == 2'd3;
        end
      end
      b.loop[s] = r;
    end
  endfunction

  function automatic int tracker_of(bit [LOOP_KEY_W-1:0] key);
    for (int i = 0; i < LOOP_TRACKERS; i++)
      if (trackers.trk[i].valid && trackers.trk[i].key == key) return i;
    return -1;
  endfunction

  // Count one outcome of a tracked branch against the tracker's own direction
  function void tracker_step(int i, bit taken);
    if (taken == trackers.trk[i].dir) begin
      if (trackers.trk[i].count != '1) trackers.trk[i].count++;
    end else begin
      trackers.trk[i].count = '0;
      trackers.trk[i].begun = 1;
    end
  endfunction

  // Direction of slot s without the loop predictor: the corrector's when it overrides, else TAGE's
  static function automatic void plain_direction(block_record_t b, int s, output bit taken,
                                                 output dir_src_e source);
    if (b.sc_override[s]) begin
      taken = b.sc_taken[s];
      source = DIR_SC;
    end else begin
      taken = b.tage[s].taken;
      source = b.tage[s].dir_src;
    end
  endfunction

  // P3 prediction from the entry that P2 used, then the tracker update of the block
  function void p3_stage(ref block_record_t b);
    bit [SLOTS-1:0] dirs;
    dir_src_e [SLOTS-1:0] srcs;
    bit [SLOTS-1:0] plain;
    block_pred_t without_loop;
    for (int s = 0; s < SLOTS; s++) begin
      bit taken;
      dir_src_e source;
      plain_direction(b, s, taken, source);
      plain[s] = taken;
      dirs[s] = taken;
      srcs[s] = source;
      if (b.loop[s].hit && b.loop[s].confident) begin
        int i;
        i = tracker_of(b.loop[s].key);
        if (i >= 0 && trackers.trk[i].begun) begin
          dirs[s] = int'(trackers.trk[i].count) == b.loop[s].trip ? !b.loop[s].dir : b.loop[s].dir;
          srcs[s] = DIR_LOOP;
          if (verbose)
            $display("pred_loop idx %0d start %h slot %0d key %h count %0d trip %0d dir %0d: %0d",
                     b.idx, b.start, s, b.loop[s].key, trackers.trk[i].count, b.loop[s].trip,
                     b.loop[s].dir, dirs[s]);
        end
      end
    end
    b.p3 = make_pred(b.start, b.p2_has_entry, b.used_entry, dirs, b.p2_src, srcs);
    take_return(b, b.p3);
    b.it_provider = take_ittage(b.p3, b);
    for (int s = 0; s < SLOTS; s++)
      if (listed_cond(b.p3, s) && b.p3.dir_src[s] == DIR_LOOP) loop_decisions++;

    // Name the cause of a P3 override after the first source that changes the prediction
    without_loop = make_pred(b.start, b.p2_has_entry, b.used_entry, plain, b.p2_src, srcs);
    take_return(b, without_loop);
    void'(take_ittage(without_loop, b));
    if (pred_differs(without_loop, b.p3)) b.p3_cause = COST_P3_LOOP;
    else if (b.p3.dir_src[0] == DIR_SC || b.p3.dir_src[1] == DIR_SC) b.p3_cause = COST_P3_SC;
    else b.p3_cause = COST_P3_ITTAGE;

    // Trackers before and after the block's own update. Only a confident entry takes a tracker.
    b.loop_ckpt = trackers;
    b.loop_ckpt_valid = 1;
    for (int s = 0; s < SLOTS; s++) begin
      int i;
      if (!listed_cond(b.p3, s) || !b.loop[s].hit) continue;
      i = tracker_of(b.loop[s].key);
      if (i < 0) begin
        if (!b.loop[s].confident) continue;
        i = int'(trackers.ptr);
        trackers.trk[i].valid = 1;
        trackers.trk[i].key = b.loop[s].key;
        trackers.trk[i].dir = b.loop[s].dir;
        trackers.trk[i].count = '0;
        trackers.trk[i].begun = 0;
        trackers.ptr++;
        tracker_allocs++;
      end
      tracker_step(i, b.p3.slots[s].taken);
      if (verbose)
        $display("pred_loop idx %0d start %h slot %0d key %h update %0d: count %0d begun %0d", b.idx,
                 b.start, s, b.loop[s].key, b.p3.slots[s].taken, trackers.trk[i].count,
                 trackers.trk[i].begun);
    end
  endfunction

  // P4 prediction from the L2 entry. A slot that P3 lists at the same offset keeps its P3
  // direction, and any other takes its slot index's direction without the loop predictor.
  function void p4_stage(ref block_record_t b);
    bit [SLOTS-1:0] dirs;
    dir_src_e [SLOTS-1:0] srcs;
    b.from_l2 = 1;
    for (int s = 0; s < SLOTS; s++) begin
      bit taken;
      dir_src_e source;
      plain_direction(b, s, taken, source);
      for (int k = 0; k < SLOTS; k++) begin
        if (listed_cond(b.p3, k) && b.l2_entry.slots[s].valid &&
            b.p3.slots[k].offset == b.l2_entry.slots[s].offset) begin
          if (b.p3.dir_src[k] == DIR_LOOP) p4_loop_slots++;
          taken = b.p3.slots[k].taken;
          source = b.p3.dir_src[k];
        end
      end
      dirs[s] = taken;
      srcs[s] = source;
    end
    b.p4 = make_pred(b.start, 1, b.l2_entry, dirs, SRC_L2, srcs);
    take_return(b, b.p4);
    b.p4_it_provider = take_ittage(b.p4, b);
  endfunction

  // Load a block's tracker checkpoint and count its corrected outcomes, without allocation
  function void loop_repair(int idx, int count, int offsets[SLOTS], bit taken[SLOTS]);
    block_record_t b;
    b = blocks[idx];
    if (!b.loop_ckpt_valid) return;
    trackers = b.loop_ckpt;
    for (int m = 0; m < count; m++) begin
      int i;
      i = tracker_of(loop_key(b.start, OFFSET_W'(offsets[m])));
      if (i >= 0) tracker_step(i, taken[m]);
      if (verbose && i >= 0)
        $display("pred_loop repair idx %0d start %h offset %0d key %h outcome %0d: count %0d begun %0d",
                 idx, b.start, offsets[m], trackers.trk[i].key, taken[m], trackers.trk[i].count,
                 trackers.trk[i].begun);
    end
  endfunction

  // Conditional slots of a prediction that add a history bit
  static function automatic int history_slots(block_pred_t p, output int offsets[SLOTS],
                                              output bit taken[SLOTS]);
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      offsets[s] = 0;
      taken[s] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!listed_cond(p, s)) continue;
      offsets[count] = int'(p.slots[s].offset);
      taken[count] = p.slots[s].taken;
      count++;
    end
    return count;
  endfunction

  // Slots behind the corrected history of a back-end cut, as backend_history counts them
  static function automatic int backend_slots(block_record_t b, redirect_t r,
                                              output int offsets[SLOTS], output bit taken[SLOTS]);
    block_pred_t p;
    int count;
    p = b.ftq_pred;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      offsets[s] = 0;
      taken[s] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!p.slots[s].valid || p.slots[s].kind != BR_COND) continue;
      if (p.slots[s].offset < r.offset) begin
        offsets[count] = int'(p.slots[s].offset);
        taken[count] = 0;
        count++;
      end else if (r.cause == CAUSE_MISPREDICT && p.slots[s].offset == r.offset) begin
        offsets[count] = int'(p.slots[s].offset);
        taken[count] = r.taken;
        count++;
      end
    end
    return count;
  endfunction

  static function automatic string diff_loop(loop_ckpt_t expected, loop_ckpt_t seen);
    string text;
    text = "";
    if (expected.ptr != seen.ptr)
      text = {text, $sformatf(" ptr %0d/%0d", expected.ptr, seen.ptr)};
    for (int i = 0; i < LOOP_TRACKERS; i++) begin
      loop_tracker_t e, v;
      e = expected.trk[i];
      v = seen.trk[i];
      if (e.valid != v.valid)
        text = {text, $sformatf(" trk%0d.valid %0d/%0d (key %h dir %0d count %0d begun %0d/key %h dir %0d count %0d begun %0d)",
                                i, e.valid, v.valid, e.key, e.dir, e.count, e.begun, v.key, v.dir,
                                v.count, v.begun)};
      else if (e.valid && e != v)
        text = {text, $sformatf(" trk%0d key %h dir %0d count %0d begun %0d/key %h dir %0d count %0d begun %0d",
                                i, e.key, e.dir, e.count, e.begun, v.key, v.dir, v.count, v.begun)};
    end
    return text;
  endfunction

  // L2 BTB

  function void l2_lookup(ref block_record_t b, input longint unsigned cycle);
    int set;
    bit [L2_TAG_W-1:0] tag;
    b.l2_lost = l2_busy_now;
    if (b.l2_lost) l2_lost++;
    set = l2_set_of(b.start);
    tag = l2_tag_of(b.start);
    b.l2_hit = 0;
    b.l2_way = 0;
    b.l2_entry = '0;
    b.l2_writer = '0;
    if (b.l2_lost) return;
    for (int way = 0; way < L2_WAYS; way++) begin
      if (l2_valid_pred[set][way] && l2_tag_pred[set][way] == tag) begin
        b.l2_hit = 1;
        b.l2_way = way;
        b.l2_entry = l2_entry_pred[set][way];
        b.l2_writer = l2_writer_pred[set][way];
        break;
      end
    end
    if (b.l2_hit && l2_rewrite_watch.exists(b.start)) begin
      l2_rewrite_hits++;
      l2_rewrite_watch.delete(b.start);
    end
  endfunction

  // Instruction boundaries and branches of one block

  function automatic void scan_block(ref block_record_t b);
    bit [PARCEL_W-1:0] parcel[PARCELS];
    int i;
    for (int n = 0; n < PARCELS; n++)
      parcel[n] = mem.read_parcel_held(b.start_full + 64'(2 * n));
    b.inst_end = '0;
    b.inst_start = '0;
    b.wide_start = '0;
    b.dangling = 0;
    for (int n = 0; n < PARCELS; n++) begin
      b.br_kind[n] = BR_NONE;
      b.br_rvc[n] = 0;
      b.br_target[n] = '0;
    end

    // Finish a carried instruction in parcel 0
    i = 0;
    if (b.carry_in) begin
      bit [15:0] low;
      low = mem.read_parcel_held(b.start_full - 64'd2);
      record_inst(b, 0, {parcel[0], low}, 0, b.start - VADDR_W'(2));
      i = 1;
    end

    // Walk the parcels
    while (i < PARCELS) begin
      b.inst_start[i] = 1;
      if (parcel[i][1:0] == 2'b11) begin
        b.wide_start[i] = 1;
        if (i == PARCELS - 1) begin
          b.dangling = 1;
          break;
        end
        record_inst(b, i + 1, {parcel[i+1], parcel[i]}, 0, b.start + VADDR_W'(2 * i));
        i += 2;
      end else begin
        record_inst(b, i, {16'h0, parcel[i]}, 1, b.start + VADDR_W'(2 * i));
        i += 1;
      end
    end
    b.scanned = 1;
  endfunction

  static function automatic void record_inst(ref block_record_t b, input int end_parcel,
                                             input bit [31:0] raw, input bit rvc,
                                             input bit [VADDR_W-1:0] pc);
    br_kind_e kind;
    bit [VADDR_W-1:0] target;
    dif_decode_model::branch_info(raw, rvc, pc, kind, target);
    b.inst_end[end_parcel] = 1;
    b.br_kind[end_parcel] = kind;
    b.br_rvc[end_parcel] = rvc;
    b.br_target[end_parcel] = target;
  endfunction

  // A block continues the previous one when it starts right after its end and
  // the previous one left a 32-bit instruction unfinished there.
  function automatic bit carries_in(bit [VADDR_W-1:0] start);
    block_record_t prev;
    bit [VADDR_W-1:0] distance;
    int end_parcel;
    if (!have_last) return 0;
    prev = last_block;
    if (!prev.valid || !prev.scanned) return 0;
    distance = start - prev.start;
    if (distance == 0 || distance > VADDR_W'(BLOCK_BYTES) || distance[0]) return 0;
    end_parcel = int'(distance >> 1) - 1;
    return prev.inst_start[end_parcel] && prev.wide_start[end_parcel];
  endfunction

  static function automatic block_record_t empty_record();
    block_record_t b;
    b.valid = 0;
    b.idx = 0;
    b.start = '0;
    b.p1_cycle = 0;
    b.f1_cycle = 0;
    b.carry_in = 0;
    b.l0_hit = 0;
    b.l0_entry = '0;
    b.l1_hit = 0;
    b.l1_way = 0;
    b.l1_entry = '0;
    b.used_entry = '0;
    b.t0_ctr[0] = '0;
    b.t0_ctr[1] = '0;
    b.p1 = '0;
    b.p2 = '0;
    b.final_got = 0;
    b.final_seen = '0;
    b.backend_cut = 0;
    b.cut_end = '0;
    b.scanned = 0;
    b.inst_end = '0;
    b.inst_start = '0;
    b.wide_start = '0;
    b.dangling = 0;
    for (int n = 0; n < PARCELS; n++) begin
      b.br_kind[n] = BR_NONE;
      b.br_rvc[n] = 0;
      b.br_target[n] = '0;
    end
    b.ftq_pred = '0;
    b.ckpt_head = '0;
    b.ckpt_path = '0;
    b.tage_epoch = 0;
    b.tage_use_alt = 0;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      b.tage_row[t] = 0;
      b.tage_tag[t] = 0;
    end
    b.ras_ckpt = '0;
    b.ras_op = RAS_NONE;
    b.ras_top_valid = 0;
    b.ras_top = '0;
    for (int t = 0; t < ITT_TABLES; t++) begin
      b.itt.row[t] = 0;
      b.itt.tag[t] = 0;
      b.itt.entry[t] = '0;
      b.itt.hit[t] = 0;
    end
    b.itt.provider = -1;
    b.itt.alt = -1;
    b.itt.used = -1;
    b.itt.used_target = '0;
    b.itt.target = '0;
    b.p3 = '0;
    b.it_provider = ITT_NONE;
    b.p2_src = SRC_NONE;
    b.p2_has_entry = 0;
    for (int t = 0; t < SC_TABLES; t++) begin
      b.sc_row[t] = 0;
      b.sc_ctr[t][0] = 0;
      b.sc_ctr[t][1] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      b.sc_sum[s] = 0;
      b.sc_taken[s] = 0;
      b.sc_override[s] = 0;
      b.loop[s] = '{default: 0};
    end
    b.sc_theta = 0;
    b.loop_ckpt = '0;
    b.loop_ckpt_valid = 0;
    b.first_after_backend = 0;
    b.l2_lost = 0;
    b.l2_hit = 0;
    b.l2_way = 0;
    b.l2_entry = '0;
    b.l2_writer = '0;
    b.itt_writer = '0;
    b.fault_end = PARCELS;
    b.fault_seen = 0;
    b.l2_fault = 0;
    b.early_seen = 0;
    b.early_end = -1;
    b.early_taken = 0;
    b.early_target = '0;
    b.to_p4 = 0;
    b.p4 = '0;
    b.p4_it_provider = ITT_NONE;
    b.from_l2 = 0;
    b.p3_cause = COST_P3_ITTAGE;
    return b;
  endfunction

  // Find the last parcel that predecode records. Predecode information covers the block up to
  // its corrected end, so the final prediction is corrected here first.
  static function automatic int predecode_end(block_record_t b);
    block_pred_t p;
    int final_end;
    if (!b.final_got) return PARCELS - 1;
    p = b.final_seen;
    final_end = int'(p.end_offset);

    // Find the first error in parcel order, before the first fetch fault
    for (int e = 0; e <= final_end && e < b.fault_end; e++) begin
      br_kind_e decoded;
      int slot;
      decoded = b.inst_end[e] ? b.br_kind[e] : BR_NONE;
      slot = -1;
      for (int i = 0; i < SLOTS; i++)
        if (p.slots[i].valid && int'(p.slots[i].offset) == e) slot = i;

      // Missed direct jump or call
      if (decoded inside {BR_JUMP, BR_CALL} &&
          !(slot >= 0 && p.taken && e == final_end && p.slots[slot].kind == decoded))
        return e;

      // Wrong slot, removed
      if (slot >= 0 && p.slots[slot].kind != decoded) begin
        bit keeps_taken;
        keeps_taken = p.taken && final_end > e && taken_slot_passes(b, p);
        for (int n = e + 1; n < PARCELS; n++) begin
          if (keeps_taken && n > final_end) return final_end;
          if (n < b.fault_end && b.inst_end[n] && b.br_kind[n] inside {BR_JUMP, BR_CALL})
            return n;
        end
        if (keeps_taken) return final_end;
        return PARCELS - 1;
      end
    end

    // A wrong target keeps the end
    return final_end;
  endfunction


  // Check a slot against the instruction that ends at its offset, up to the final end
  static function automatic bit slot_passes(block_record_t b, block_pred_t p, int i);
    int o;
    o = int'(p.slots[i].offset);
    if (o > int'(p.end_offset)) return 1;
    return p.slots[i].kind == (b.inst_end[o] ? b.br_kind[o] : BR_NONE);
  endfunction

  static function automatic bit taken_slot_passes(block_record_t b, block_pred_t p);
    for (int i = 0; i < SLOTS; i++)
      if (p.slots[i].valid && p.slots[i].taken && int'(p.slots[i].offset) == int'(p.end_offset))
        return slot_passes(b, p, i);
    return 0;
  endfunction

  // Correction that predecode raises for a block, against its final prediction
  function automatic bit predecode_correct(block_record_t b, output block_pred_t fixed);
    block_pred_t p;
    int final_end;
    p = b.final_seen;
    fixed = p;
    fixed.btb_src = SRC_PREDECODE;
    final_end = int'(p.end_offset);
    for (int e = 0; e <= final_end && e < b.fault_end; e++) begin
      br_kind_e decoded;
      int slot;
      decoded = b.inst_end[e] ? b.br_kind[e] : BR_NONE;
      slot = -1;
      for (int i = 0; i < SLOTS; i++)
        if (p.slots[i].valid && int'(p.slots[i].offset) == e) slot = i;

      // Cut after a direct jump or call that is not the taken slot
      if (decoded inside {BR_JUMP, BR_CALL} &&
          !(slot >= 0 && p.taken && e == final_end && p.slots[slot].kind == decoded)) begin
        cut_taken(fixed, b, p, e);
        return 1;
      end

      // Replace a wrong direct target of the taken slot
      if (slot >= 0 && p.taken && e == final_end && p.slots[slot].kind == decoded &&
          decoded inside {BR_COND, BR_JUMP, BR_CALL}) begin
        if (b.br_target[e] == p.target) return 0;
        fixed.target = b.br_target[e];
        return 1;
      end

      // Remove a slot where no instruction of its kind ends
      if (slot >= 0 && p.slots[slot].kind != decoded) begin
        remove_slot(fixed, b, p, slot, e);
        return 1;
      end
    end
    return 0;
  endfunction

  // An early hit whose micro-ops ended before the final end on the bus is cut at the last parcel
  // of its lines. It ends taken at a direct jump or call there, else not taken at the next parcel.
  function automatic bit early_correct(block_record_t b, output block_pred_t fixed);
    block_pred_t p;
    int e;
    int n;
    p = b.final_seen;
    fixed = p;
    fixed.btb_src = SRC_PREDECODE;
    e = b.early_end;
    if (e < 0 || e >= int'(p.end_offset) || !b.inst_end[e]) return 0;

    // Take a correction that predecode would make there anyway, and none that ends before the cut
    if (predecode_correct(b, fixed)) begin
      if (int'(fixed.end_offset) == e && fixed.taken == b.early_taken &&
          fixed.target == b.early_target)
        return 1;
      if (int'(fixed.end_offset) < e) return 0;
    end
    fixed = p;
    fixed.btb_src = SRC_PREDECODE;

    // End taken at a direct jump or call
    if (b.br_kind[e] inside {BR_JUMP, BR_CALL}) begin
      cut_taken(fixed, b, p, e);
      return b.early_taken && b.early_target == fixed.target;
    end

    // Run on to the next parcel, keeping the checked conditional slots up to the cut
    for (int i = 0; i < SLOTS; i++) fixed.slots[i] = '0;
    fixed.dir_src = '0;
    n = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!p.slots[i].valid || p.slots[i].kind != BR_COND || int'(p.slots[i].offset) > e) continue;
      if (!slot_passes(b, p, i)) continue;
      fixed.slots[n] = p.slots[i];
      fixed.slots[n].taken = 0;
      fixed.dir_src[n] = p.dir_src[i];
      n++;
    end
    fixed.end_offset = OFFSET_W'(e);
    fixed.taken = 0;
    fixed.target = p.start + VADDR_W'(2 * (e + 1));
    return !b.early_taken && b.early_target == fixed.target;
  endfunction

  // An early hit of more than eight micro-ops is corrected while its last micro-op still waits
  // behind the first bus group. Take its end from the corrected target then, as an instruction
  // end before the final end that ends taken at a direct jump or call or runs on not taken. The
  // back-end model checks the block's last micro-op against the same correction.
  static function automatic void early_end_from_target(ref block_record_t b,
                                                       input bit [VADDR_W-1:0] target);
    block_pred_t p;
    if (b.early_end >= 0 || !b.early_seen) return;
    p = b.final_seen;
    for (int e = 0; e < int'(p.end_offset); e++) begin
      if (!b.inst_end[e]) continue;
      if (b.br_kind[e] inside {BR_JUMP, BR_CALL} ? b.br_target[e] == target :
                                                   b.start + VADDR_W'(2 * (e + 1)) == target) begin
        b.early_end = e;
        b.early_taken = b.br_kind[e] inside {BR_JUMP, BR_CALL};
        b.early_target = target;
        return;
      end
    end
  endfunction

  // End taken at the jump in offset e, which takes the slot after the conditional slots before
  // it. With two of those, the second has no slot left and adds no history.
  static function automatic void cut_taken(ref block_pred_t fixed, input block_record_t b,
                                           input block_pred_t p, input int e);
    int n;
    n = 0;
    for (int i = 0; i < SLOTS; i++) fixed.slots[i] = '0;
    fixed.dir_src = '0;
    for (int i = 0; i < SLOTS && n < SLOTS - 1; i++) begin
      if (p.slots[i].valid && p.slots[i].kind == BR_COND && int'(p.slots[i].offset) < e) begin
        fixed.slots[n] = p.slots[i];
        fixed.slots[n].taken = 0;
        fixed.dir_src[n] = p.dir_src[i];
        n++;
      end
    end
    fixed.slots[n].valid = 1;
    fixed.slots[n].kind = b.br_kind[e];
    fixed.slots[n].offset = OFFSET_W'(e);
    fixed.slots[n].rvc = b.br_rvc[e];
    fixed.slots[n].taken = 1;
    fixed.end_offset = OFFSET_W'(e);
    fixed.taken = 1;
    fixed.target = b.br_target[e];
  endfunction

  // Drop one slot and run on to the taken slot, the next direct jump or call, or parcel 15
  function automatic void remove_slot(ref block_pred_t fixed, input block_record_t b,
                                      input block_pred_t p, input int slot, input int e);
    int final_end;
    int new_end;
    bit ends_taken;
    bit [VADDR_W-1:0] target;
    int n;
    bit keeps_taken;
    final_end = int'(p.end_offset);
    new_end = PARCELS - 1;
    ends_taken = 0;
    target = p.start + VADDR_W'(BLOCK_BYTES);

    // Keep the taken slot only when it passes its own check
    keeps_taken = p.taken && final_end > e && taken_slot_passes(b, p);
    for (int k = e + 1; k < PARCELS; k++) begin
      if (keeps_taken && k > final_end) begin
        new_end = final_end;
        ends_taken = 1;
        target = kept_target(b, p);
        break;
      end
      if (k < b.fault_end && b.inst_end[k] && b.br_kind[k] inside {BR_JUMP, BR_CALL}) begin
        new_end = k;
        ends_taken = 1;
        target = b.br_target[k];
        break;
      end
    end
    if (!ends_taken && keeps_taken) begin
      new_end = final_end;
      ends_taken = 1;
      target = kept_target(b, p);
    end

    // Keep the other slot up to the new end when it is conditional or the predicted taken slot
    for (int i = 0; i < SLOTS; i++) fixed.slots[i] = '0;
    fixed.dir_src = '0;
    n = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i == slot || !p.slots[i].valid || int'(p.slots[i].offset) > new_end) continue;
      if (p.slots[i].kind != BR_COND && !(p.taken && int'(p.slots[i].offset) == final_end))
        continue;
      if (!slot_passes(b, p, i)) continue;
      fixed.slots[n] = p.slots[i];
      fixed.slots[n].taken = ends_taken && int'(p.slots[i].offset) == new_end &&
                             p.slots[i].taken;
      fixed.dir_src[n] = p.dir_src[i];
      n++;
    end

    // A direct jump or call that the block now runs to takes the free slot
    if (ends_taken && !(n > 0 && fixed.slots[n-1].taken)) begin
      fixed.slots[n].valid = 1;
      fixed.slots[n].kind = b.br_kind[new_end];
      fixed.slots[n].offset = OFFSET_W'(new_end);
      fixed.slots[n].rvc = b.br_rvc[new_end];
      fixed.slots[n].taken = 1;
      fixed.dir_src[n] = DIR_NONE;
    end
    fixed.end_offset = OFFSET_W'(new_end);
    fixed.taken = ends_taken;
    fixed.target = target;
  endfunction

  // A kept taken slot with a direct kind takes its decoded target
  static function automatic bit [VADDR_W-1:0] kept_target(block_record_t b, block_pred_t p);
    int o;
    o = int'(p.end_offset);
    if (b.inst_end[o] && b.br_kind[o] inside {BR_COND, BR_JUMP, BR_CALL}) return b.br_target[o];
    return p.target;
  endfunction

  // Writes become visible to P1 three cycles after their commit
  function void apply_pending(longint unsigned cycle);
    while (pending.size() > 0 && pending[0].cycle + 3 <= cycle) begin
      pending_write_t w;
      w = pending.pop_front();
      case (w.target)
        WRITE_L0: l0_pred[w.index] = w.l0;
        WRITE_L1: l1_pred[w.index][w.way] = w.l1;
        WRITE_T0: begin
          if (w.mask[0]) t0_pred[w.index][0] = w.t0[0];
          if (w.mask[1]) t0_pred[w.index][1] = w.t0[1];
        end
        default: ;
      endcase
    end
    while (tage_pending.size() > 0 && tage_pending[0].cycle + 3 <= cycle)
      apply_tage(tage_pending.pop_front());
    while (itt_pending.size() > 0 && itt_pending[0].cycle + 3 <= cycle)
      apply_itt(itt_pending.pop_front());
    while (sc_pending.size() > 0 && sc_pending[0].cycle + 3 <= cycle)
      apply_sc(sc_pending.pop_front());
    while (loop_pending.size() > 0 && loop_pending[0].cycle + 3 <= cycle) begin
      loop_update_t update;
      update = loop_pending.pop_front();
      for (int m = 0; m < update.count; m++)
        for (int way = 0; way < LOOP_WAYS; way++)
          loop_pred[update.set[m]][way] = update.ways[m][way];
    end
  endfunction

  function void apply_sc(sc_update_t update);
    for (int t = 0; t < SC_TABLES; t++) begin
      sc_row_write_t w;
      w = update.writes[t];
      if (!w.valid) continue;
      for (int s = 0; s < SLOTS; s++) if (w.we[s]) sc_pred[t][w.row][s] = byte'(w.ctr[s]);
    end
    theta_pred = update.theta;
  endfunction

  // Corrector threshold, and the L2 updates: each write of this cycle, the compare of the update
  // accepted two cycles back, the request of the last commit, then the port
  function void check_later_trace(longint unsigned cycle, trace_t tr);
    bit write;
    bit mark;
    l2_update_t written;
    l2_update_t compared;
    if (int'(tr.sc_theta) != theta_pred)
      fail(cycle, $sformatf("sc_theta %0d, expected %0d", tr.sc_theta, theta_pred));

    // Write and compare
    write = 0;
    mark = 0;
    foreach (l2_updates[n]) begin
      if (l2_updates[n].cycle + 4 == cycle && l2_updates[n].write) begin
        written = l2_updates[n];
        l2_write_way(written);
        write = 1;
      end
    end
    foreach (l2_updates[n]) begin
      if (l2_updates[n].cycle + 3 == cycle) begin
        compared = l2_updates[n];
        l2_compare(compared);
        l2_updates[n] = compared;
        mark = compared.replace;
      end
    end

    // A request sees the marks made up to the end of the cycle before its check, so a
    // replacement marks the window after the request of this cycle
    while (l2_waiting.size() > 0 && l2_waiting[0].cycle < cycle)
      l2_check_request(cycle, l2_waiting.pop_front());
    if (mark) begin
      foreach (l2_forward[n]) begin
        if (l2_forward[n].set == compared.set && l2_forward[n].tag == compared.replaced_tag &&
            !l2_forward[n].marked) begin
          l2_forward[n].marked = 1;
          l2_window_marks++;
        end
      end
    end

    // Hold the port in every read cycle and in each write cycle
    l2_busy_now = 0;
    foreach (l2_updates[n])
      if (l2_updates[n].cycle + 2 == cycle || (l2_updates[n].cycle + 4 == cycle && l2_updates[n].write))
        l2_busy_now = 1;
    while (l2_updates.size() > 0 && l2_updates[0].cycle + 4 <= cycle) void'(l2_updates.pop_front());
    if (tr.l2_busy != l2_busy_now)
      fail(cycle, $sformatf("l2_busy %0d, expected %0d", tr.l2_busy, l2_busy_now));
    if (tr.l2_write != write)
      fail(cycle, write ? $sformatf("no l2_write for idx %0d start %h committed in %0d (set %0d way %0d)",
                                    written.idx, written.start, written.cycle, written.set,
                                    written.way) :
                          "l2_write without an L2 update that writes in this cycle");
  endfunction

  // Compare cycle of an L2 update: the way that holds the tag, else the lowest invalid way, else the
  // pointer's way. A way that matches the entry is not written.
  function void l2_compare(ref l2_update_t u);
    int pointer;
    u.way = -1;
    u.write = 0;
    u.replace = 0;
    for (int way = 0; way < L2_WAYS; way++)
      if (l2_valid_pred[u.set][way] && l2_tag_pred[u.set][way] == u.tag) u.way = way;
    if (u.way >= 0 && entries_match(l2_entry_pred[u.set][u.way], u.entry, u.mask)) begin
      l2_unchanged++;
      return;
    end
    u.write = 1;
    if (u.way < 0) begin
      for (int way = L2_WAYS - 1; way >= 0; way--) if (!l2_valid_pred[u.set][way]) u.way = way;
    end
    if (u.way < 0) begin
      pointer = 0;
      for (int way = L2_WAYS - 1; way >= 1; way--)
        if (l2_round[u.set][way] != l2_round[u.set][0]) pointer = way;
      u.way = pointer;
      u.replace = 1;
      u.replaced_tag = l2_tag_pred[u.set][pointer];
    end
  endfunction

  // Write cycle of an L2 update. A write to the pointer's way flips its round bit.
  function void l2_write_way(l2_update_t u);
    l2_valid_pred[u.set][u.way] = 1;
    l2_tag_pred[u.set][u.way] = u.tag;
    l2_entry_pred[u.set][u.way] = u.entry;
    l2_writer_pred[u.set][u.way] = u.start;
    if (u.replace) l2_round[u.set][u.way] = !l2_round[u.set][u.way];
    l2_writes++;
    if (verbose)
      $display("pred_l2 %0d idx %0d start %h set %0d way %0d%s", u.cycle, u.idx, u.start, u.set,
               u.way, u.replace ? $sformatf(" replaced tag %h", u.replaced_tag) : "");
  endfunction

  // Tagged table writes, the row flag rule, then the useful reset
  function void apply_tage(tage_update_t update);
    for (int t = 0; t < TAGE_TABLES; t++) begin
      tage_row_write_t w;
      w = update.writes[t];
      if (!w.valid) continue;
      for (int s = 0; s < SLOTS; s++) begin
        if (w.ctr_we[s]) tage_ctr[t][w.row][s] = byte'(w.ctr[s]);
        if (w.tag_we[s]) begin
          tage_tag[t][w.row][s] = shortint'(w.tag[s]);
          tage_valid[t][w.row][s] = 1;
        end
        if (w.u_we[s]) tage_u[t][w.row][s] = byte'(w.u[s]);
        else if (tage_flag[t][w.row]) tage_u[t][w.row][s] = 0;
      end
      tage_flag[t][w.row] = 0;
    end
    if (update.u_reset)
      for (int t = 0; t < TAGE_TABLES; t++)
        for (int r = 0; r < TAGE_ROW_COUNT; r++) tage_flag[t][r] = 1;
    use_alt_pred = update.use_alt;
    epoch_pred = update.epoch;
  endfunction

  // P1 of a block: the L0 result, and the P2 result read in the same cycle
  function void on_alloc(longint unsigned cycle, trace_t tr);
    block_record_t b;
    int l0_hit_idx, l1_way;
    bit l0_hit, l1_hit;
    bit [SLOTS-1:0] dirs;
    dir_src_e [SLOTS-1:0] srcs;
    string text;
    int row;
    hist_ckpt_t ckpt;

    blocks_predicted++;
    if (next_known && tr.alloc_pred.start != next_start)
      fail(cycle, $sformatf("alloc idx %0d start %h, expected %h", tr.alloc_idx,
                            tr.alloc_pred.start, next_start));
    if (blocks[tr.alloc_idx].valid)
      fail(cycle, $sformatf("alloc idx %0d start %h into an entry that holds start %h",
                            tr.alloc_idx, tr.alloc_pred.start, blocks[tr.alloc_idx].start));

    b = empty_record();
    b.valid = 1;
    b.idx = int'(tr.alloc_idx);
    b.start = tr.alloc_pred.start;
    b.start_full = starts.start[tr.alloc_idx];
    b.p1_cycle = cycle;
    b.f1_cycle = cycle;
    b.carry_in = carries_in(b.start);

    // Checkpoint before the block's own bits
    ckpt = checkpoint();
    b.ckpt_head = ghead;
    b.ckpt_path = phist;
    text = diff_checkpoint(ckpt, tr.alloc_hist);
    if (text != "")
      fail(cycle, $sformatf("alloc_hist of idx %0d start %h (expected/seen):%s", b.idx, b.start,
                            text));

    // Return stack state before the block's own operation
    b.ras_ckpt = ras_spec;
    b.ras_top_valid = ras_spec.depth != 0;
    b.ras_top = ras_top_address();
    text = diff_ras(ras_spec, tr.alloc_ras);
    if (text != "")
      fail(cycle, $sformatf("alloc_ras of idx %0d start %h (expected/seen):%s", b.idx, b.start,
                            text));
    if (ras_full())
      fail(cycle, $sformatf("alloc idx %0d start %h with all %0d return stack buffer entries in flight",
                            b.idx, b.start, RAS_INFLIGHT));

    // P1 from the L0 hints
    l0_hit = l0_lookup(b.start, l0_hit_idx);
    b.l0_hit = l0_hit;
    if (l0_hit) begin
      b.l0_entry = l0_pred[l0_hit_idx].entry;
      dirs = l0_pred[l0_hit_idx].hint;
    end else begin
      dirs = '0;
    end
    srcs = {DIR_L0, DIR_L0};
    b.p1 = make_pred(b.start, l0_hit, b.l0_entry, dirs, SRC_L0, srcs);
    take_return(b, b.p1);

    // P2 from the L1, T0 and the tagged tables
    l1_hit = l1_lookup(b.start, l1_way);
    b.l1_hit = l1_hit;
    b.l1_way = l1_hit ? l1_way : 0;
    if (l1_hit) b.l1_entry = l1_pred[l1_set(b.start)][l1_way].entry;
    row = t0_row(b.start);
    b.t0_ctr[0] = t0_pred[row][0];
    b.t0_ctr[1] = t0_pred[row][1];
    tage_predict(b, ckpt);
    for (int s = 0; s < SLOTS; s++) begin
      dirs[s] = b.tage[s].taken;
      srcs[s] = b.tage[s].dir_src;
    end
    if (l1_hit) begin
      b.used_entry = b.l1_entry;
      b.p2_src = SRC_L1;
    end else if (l0_hit) begin
      b.used_entry = b.l0_entry;
      b.p2_src = SRC_L0;
    end else begin
      b.used_entry = '0;
      b.p2_src = SRC_NONE;
    end
    b.p2_has_entry = l1_hit || l0_hit;
    b.p2 = make_pred(b.start, b.p2_has_entry, b.used_entry, dirs, b.p2_src, srcs);
    take_return(b, b.p2);
    itt_predict(b, ckpt);

    // Corrector sums, loop lookups and the L2 read of the same cycle
    sc_predict(b, ckpt);
    loop_lookup(b);
    l2_lookup(b, cycle);
    b.first_after_backend = backend_first;
    backend_first = 0;
    b.to_p4 = !b.l1_hit && b.l2_hit && !b.l2_lost && !b.first_after_backend;
    if (tr.alloc_l2_lost != b.l2_lost)
      fail(cycle, $sformatf("alloc idx %0d start %h alloc_l2_lost %0d, expected %0d", b.idx,
                            b.start, tr.alloc_l2_lost, b.l2_lost));
    b.ftq_pred = b.p1;

    text = diff_pred(b.p1, tr.alloc_pred);
    if (text != "")
      fail(cycle, $sformatf("alloc idx %0d start %h (expected/seen):%s", b.idx, b.start, text));

    scan_block(b);
    limit_to_fault(b);
    blocks[b.idx] = b;
    last_block = b;
    have_last = 1;
    next_start = b.p1.target;
    next_known = 1;

    // History and stack operation of the P1 prediction
    add_history(history_of(b.p1));
    blocks[b.idx].ras_op = ras_op_of(b.p1);
    ras_apply(ras_op_of(b.p1), after_offset(b.start, b.p1.end_offset));
  endfunction

  // A return takes the top that the block's P1 cycle read, when the stack was not empty
  static function automatic void take_return(ref block_record_t b, ref block_pred_t p);
    if (!(taken_kind(p) inside {BR_RET, BR_SWAP}) || !b.ras_top_valid) return;
    p.target = b.ras_top;
    p.tgt_src = TGT_RAS;
  endfunction

  // A winner in this cycle frees every block younger than the one it names
  function automatic bit freed_now(trace_t tr, int idx);
    if (!tr.redirect_valid || tr.redirect_src == RSRC_RESET) return 0;
    return ftq_age(FTQ_IDX_W'(idx), tr.head) > ftq_age(tr.redirect_idx, tr.head);
  endfunction

  // P2 of the block allocated in the previous cycle
  function void check_p2(longint unsigned cycle, trace_t tr);
    block_record_t b;
    if (!in_p2) return;
    in_p2 = 0;
    b = blocks[p2_idx];
    if (!b.valid || freed_now(tr, p2_idx)) return;

    // P2 writes its prediction to the entry whether or not it overrides
    blocks[p2_idx].ftq_pred = b.p2;
    in_p3 = 1;
    p3_idx = p2_idx;
    if (!pred_differs(b.p1, b.p2)) return;
    if (tr.redirect_valid && tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE}) begin
      overrides_dropped++;
      return;
    end
    override_pending = 1;
    override_idx = p2_idx;
  endfunction

  // Overrides registered in the previous cycle request now. A P4 override wins over a P3
  // override, which wins over a P2 override, and a back-end or predecode redirect drops them all.
  function void check_override(longint unsigned cycle, trace_t tr);
    bit lost;
    int expected_idx;
    redirect_src_e expected_src;
    block_record_t b;
    lost = tr.redirect_valid && tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE};

    // Oldest request first
    expected_idx = -1;
    expected_src = RSRC_RESET;
    if (p4_override_pending) begin
      expected_idx = p4_override_idx;
      expected_src = RSRC_P4;
    end else if (p3_override_pending) begin
      expected_idx = p3_override_idx;
      expected_src = RSRC_P3;
    end else if (override_pending) begin
      expected_idx = override_idx;
      expected_src = RSRC_P2;
    end

    // Requests that the winner leaves out
    if (p4_override_pending && lost) overrides_p4_dropped++;
    if (p3_override_pending && (lost || expected_src == RSRC_P4)) overrides_p3_dropped++;
    if (override_pending && lost) overrides_dropped++;
    else if (override_pending && expected_src != RSRC_P2) overrides_p2_lost++;
    p4_override_pending = 0;
    p3_override_pending = 0;
    override_pending = 0;

    if (tr.redirect_valid && tr.redirect_src inside {RSRC_P2, RSRC_P3, RSRC_P4}) begin
      if (expected_idx < 0) begin
        fail(cycle, $sformatf("%s override of idx %0d target %h, but no block differed in its stage in cycle %0d",
                              tr.redirect_src.name(), tr.redirect_idx, tr.redirect_target,
                              cycle - 1));
        return;
      end
      if (tr.redirect_src != expected_src) begin
        fail(cycle, $sformatf("%s override of idx %0d won, expected the %s override of idx %0d",
                              tr.redirect_src.name(), tr.redirect_idx, expected_src.name(),
                              expected_idx));
        return;
      end
      b = blocks[expected_idx];
      if (int'(tr.redirect_idx) != expected_idx) begin
        fail(cycle, $sformatf("%s override names idx %0d, expected idx %0d start %h",
                              expected_src.name(), tr.redirect_idx, expected_idx, b.start));
        return;
      end
      case (expected_src)
        RSRC_P4: begin
          overrides_p4++;
          if (tr.redirect_target != b.p4.target)
            fail(cycle, $sformatf("P4 override of idx %0d start %h target %h, expected %h",
                                  expected_idx, b.start, tr.redirect_target, b.p4.target));
        end
        RSRC_P3: begin
          overrides_p3++;
          overrides_p3_by_cause[b.p3_cause]++;
          if (last_p2_cycle + 1 == cycle && last_p2_idx == expected_idx) overrides_p3_after_p2++;
          if (tr.redirect_target != b.p3.target)
            fail(cycle, $sformatf("P3 override of idx %0d start %h target %h, expected %h",
                                  expected_idx, b.start, tr.redirect_target, b.p3.target));
        end
        default: begin
          overrides_p2++;
          last_p2_cycle = cycle;
          last_p2_idx = expected_idx;
          if (tr.redirect_target != b.p2.target)
            fail(cycle, $sformatf("P2 override of idx %0d start %h target %h, expected %h",
                                  expected_idx, b.start, tr.redirect_target, b.p2.target));
        end
      endcase
      return;
    end
    if (expected_idx >= 0 && !lost) begin
      b = blocks[expected_idx];
      case (expected_src)
        RSRC_P4:
          fail(cycle, $sformatf("missing P4 override of idx %0d start %h (P3 end %0d taken %0d %h, P4 end %0d taken %0d %h)%s",
                                expected_idx, b.start, b.p3.end_offset, b.p3.taken, b.p3.target,
                                b.p4.end_offset, b.p4.taken, b.p4.target, describe_later(b)));
        RSRC_P3:
          fail(cycle, $sformatf("missing P3 override of idx %0d start %h (P2 end %0d taken %0d %h %s, P3 end %0d taken %0d %h %s)%s%s",
                                expected_idx, b.start, b.p2.end_offset, b.p2.taken, b.p2.target,
                                b.p2.tgt_src.name(), b.p3.end_offset, b.p3.taken, b.p3.target,
                                b.p3.tgt_src.name(), describe_later(b), describe_itt(b)));
        default:
          fail(cycle, $sformatf("missing P2 override of idx %0d start %h (P1 end %0d taken %0d %h %s, P2 end %0d taken %0d %h %s)",
                                expected_idx, b.start, b.p1.end_offset, b.p1.taken, b.p1.target,
                                describe_history(history_of(b.p1)), b.p2.end_offset, b.p2.taken,
                                b.p2.target, describe_history(history_of(b.p2))));
      endcase
    end
  endfunction

  // Final prediction of one block against one final group of the trace
  function void compare_final(longint unsigned cycle, string group, int idx, block_pred_t expected,
                              int it_provider, block_pred_t seen, dir_src_e [SLOTS-1:0] seen_alt,
                              bit [SLOTS-1:0] seen_alt_used, int seen_provider,
                              loop_ckpt_t seen_loop);
    string text;
    text = diff_pred(expected, seen);
    if (seen_provider != it_provider)
      text = {text, $sformatf(" it_provider %0d/%0d", it_provider, seen_provider)};

    // Altpred of each listed conditional slot
    for (int s = 0; s < SLOTS; s++) begin
      dir_src_e alt;
      bit alt_used;
      alt = DIR_NONE;
      alt_used = 0;
      if (listed_cond(expected, s)) begin
        alt = table_src(blocks[idx].tage[s].alt);
        alt_used = blocks[idx].tage[s].alt_used;
      end
      if (seen_alt[s] != alt)
        text = {text, $sformatf(" slot%0d.alt %s/%s", s, alt.name(), seen_alt[s].name())};
      if (seen_alt_used[s] != alt_used)
        text = {text, $sformatf(" slot%0d.alt_used %0d/%0d", s, alt_used, seen_alt_used[s])};
    end
    if (text != "")
      fail(cycle, $sformatf("%s idx %0d start %h (expected/seen):%s%s%s%s", group, idx,
                            blocks[idx].start, text, describe_tage(blocks[idx]),
                            describe_later(blocks[idx]), describe_itt(blocks[idx])));
    text = diff_loop(blocks[idx].loop_ckpt, seen_loop);
    if (text != "")
      fail(cycle, $sformatf("%s loop checkpoint of idx %0d start %h (expected/seen):%s", group,
                            idx, blocks[idx].start, text));
  endfunction

  // Mark a block final with the prediction that the trace reported
  function void make_final(int idx, block_pred_t p, block_pred_t seen);
    blocks_final++;
    blocks[idx].final_seen = seen;
    blocks[idx].final_got = 1;
    blocks[idx].ftq_pred = p;
    if (blocks[idx].from_l2) begin
      blocks[idx].used_entry = blocks[idx].l2_entry;
      l2_finals++;
    end
  endfunction

  // P4 of the block that left P3 last cycle, then P3 of the block that left P2 last cycle.
  // Each group of the trace reports its own stage's final block.
  function void later_stages(longint unsigned cycle, trace_t tr);
    int final3, final4;
    int p4_next;
    bit p4_due;

    // P4, whose override only a back-end or predecode redirect can stop by freeing the block
    final4 = -1;
    if (in_p4) begin
      int idx;
      in_p4 = 0;
      idx = p4_idx;
      if (blocks[idx].valid && !freed_now(tr, idx)) begin
        p4_stage(blocks[idx]);
        final4 = idx;
        if (pred_differs(blocks[idx].p3, blocks[idx].p4)) begin
          p4_override_pending = 1;
          p4_override_idx = idx;
        end
      end
    end

    // P3
    final3 = -1;
    p4_due = 0;
    p4_next = 0;
    if (in_p3) begin
      int idx;
      in_p3 = 0;
      idx = p3_idx;
      if (blocks[idx].valid && !freed_now(tr, idx)) begin
        p3_stage(blocks[idx]);
        blocks[idx].ftq_pred = blocks[idx].p3;

        // Train a block without an L1 or L0 entry from its L2 hit
        if (!blocks[idx].p2_has_entry && blocks[idx].l2_hit)
          blocks[idx].used_entry = blocks[idx].l2_entry;
        if (blocks[idx].to_p4) begin
          p4_due = 1;
          p4_next = idx;
        end else begin
          final3 = idx;
        end
        if (pred_differs(blocks[idx].p2, blocks[idx].p3)) begin
          if (tr.redirect_valid && !(tr.redirect_src == RSRC_P2 && int'(tr.redirect_idx) == idx))
          begin
            overrides_p3_dropped++;
          end else begin
            p3_override_pending = 1;
            p3_override_idx = idx;
          end
        end
      end
    end
    in_p4 = p4_due;
    p4_idx = p4_next;

    // Final groups of the trace
    if (final3 < 0 && tr.final_valid)
      fail(cycle, $sformatf("final idx %0d start %h without a block final in P3", tr.final_idx,
                            tr.final_pred.start));
    if (final4 < 0 && tr.final4_valid)
      fail(cycle, $sformatf("final4 idx %0d start %h without a block in P4", tr.final4_idx,
                            tr.final4_pred.start));
    if (final3 >= 0) begin
      if (!tr.final_valid || int'(tr.final_idx) != final3) begin
        fail(cycle, $sformatf("final %s, expected idx %0d start %h%s",
                              tr.final_valid ? $sformatf("idx %0d", tr.final_idx) : "missing",
                              final3, blocks[final3].start, describe_later(blocks[final3])));
        make_final(final3, blocks[final3].p3, blocks[final3].p3);
      end else begin
        compare_final(cycle, "final", final3, blocks[final3].p3, blocks[final3].it_provider,
                      tr.final_pred, tr.final_alt, tr.final_alt_used, int'(tr.final_it_provider),
                      tr.final_loop);
        make_final(final3, blocks[final3].p3, tr.final_pred);
      end
    end
    if (final4 >= 0) begin
      if (!tr.final4_valid || int'(tr.final4_idx) != final4) begin
        fail(cycle, $sformatf("final4 %s, expected idx %0d start %h%s",
                              tr.final4_valid ? $sformatf("idx %0d", tr.final4_idx) : "missing",
                              final4, blocks[final4].start, describe_later(blocks[final4])));
        make_final(final4, blocks[final4].p4, blocks[final4].p4);
      end else begin
        compare_final(cycle, "final4", final4, blocks[final4].p4, blocks[final4].p4_it_provider,
                      tr.final4_pred, tr.final4_alt, tr.final4_alt_used,
                      int'(tr.final4_it_provider), tr.final4_loop);
        make_final(final4, blocks[final4].p4, tr.final4_pred);
      end
    end
  endfunction

  // Corrector, loop and L2 state behind a block's later stages, for messages
  function automatic string describe_later(block_record_t b);
    string text;
    text = $sformatf("; theta %0d", b.sc_theta);
    for (int s = 0; s < SLOTS; s++) begin
      text = {text, $sformatf("; bank%0d sum %0d sc %0d tage %0d%s", s, b.sc_sum[s],
                              b.sc_taken[s], b.tage[s].taken, b.sc_override[s] ? " override" : "")};
      if (b.loop[s].hit)
        text = {text, $sformatf(" loop key %h dir %0d trip %0d conf %0d", b.loop[s].key,
                                b.loop[s].dir, b.loop[s].trip, b.loop[s].confident)};
    end
    text = {text, $sformatf("; l1 %0d first %0d l2 lost %0d hit %0d way %0d", b.l1_hit,
                            b.first_after_backend, b.l2_lost, b.l2_hit, b.l2_way)};
    return text;
  endfunction

  // A conditional slot that the prediction lists, up to the taken one
  static function automatic bit listed_cond(block_pred_t p, int s);
    for (int i = 0; i < s; i++) if (p.slots[i].valid && p.slots[i].taken) return 0;
    return p.slots[s].valid && p.slots[s].kind == BR_COND;
  endfunction

  // Hits and counters behind a block's TAGE decision, for messages
  function automatic string describe_tage(block_record_t b);
    string text;
    text = $sformatf("; epoch %0d use_alt %0d", b.tage_epoch, b.tage_use_alt);
    for (int s = 0; s < SLOTS; s++) begin
      if (!listed_cond(b.p2, s)) continue;
      text = {text, $sformatf("; slot%0d t0 %0d", s, b.t0_ctr[s])};
      for (int t = 0; t < TAGE_TABLES; t++)
        if (b.tage[s].hit[t])
          text = {text, $sformatf(" T%0d row %0d ctr %0d u %0d", t + 1, b.tage_row[t],
                                  b.tage[s].ctr[t], b.tage[s].u[t])};
    end
    return text;
  endfunction

  // Winner of redirect arbitration
  function void on_redirect(longint unsigned cycle, trace_t tr);
    bit empty;
    int idx;
    next_start = tr.redirect_target;
    next_known = 1;
    backend_first = tr.redirect_src == RSRC_BACKEND;

    // Blocks after a back-end redirect are fetched from the patched code
    if (tr.redirect_src inside {RSRC_BACKEND, RSRC_RESET}) mem.release_held();
    if (tr.redirect_src == RSRC_BACKEND) begin
      if (!(vif.redirect_valid && vif.redirect_ready))
        fail(cycle, "back-end redirect won without an accepted redirect");
      else if (vif.redirect.target != tr.redirect_target)
        fail(cycle, $sformatf("back-end redirect target %h, port target %h",
                              tr.redirect_target, vif.redirect.target));
    end
    if (tr.redirect_src == RSRC_RESET) begin
      have_last = 0;
      return;
    end

    // Free the younger blocks
    empty = 1;
    foreach (blocks[i]) if (blocks[i].valid) empty = 0;
    idx = int'(tr.redirect_idx);
    if (!empty) free_younger(cycle, tr);
    if (!empty && !blocks[idx].valid) begin
      fail(cycle, $sformatf("%s redirect names idx %0d, which the model does not hold",
                            tr.redirect_src.name(), idx));
      have_last = 0;
      return;
    end

    // Repair the history from the named block
    case (tr.redirect_src)
      RSRC_BACKEND: begin
        if (!empty && !tr.sweep_busy) begin
          repair(idx, backend_history(blocks[idx], vif.redirect), RSRC_BACKEND);
          if (verbose)
            $display("pred_backend idx %0d %s offset %0d taken %0d entry %s slots %s@%0d %s@%0d%s",
                     idx, vif.redirect.cause.name(), vif.redirect.offset, vif.redirect.taken,
                     blocks[idx].ftq_pred.btb_src.name(), blocks[idx].ftq_pred.slots[0].kind.name(),
                     blocks[idx].ftq_pred.slots[0].offset, blocks[idx].ftq_pred.slots[1].kind.name(),
                     blocks[idx].ftq_pred.slots[1].offset, describe_branches(blocks[idx]));
          ras_repair(idx, backend_ras_op(blocks[idx], vif.redirect),
                     after_offset(blocks[idx].start, vif.redirect.offset));
          begin
            int offsets[SLOTS];
            bit taken[SLOTS];
            int count;
            count = backend_slots(blocks[idx], vif.redirect, offsets, taken);
            loop_repair(idx, count, offsets, taken);
          end
          rewrite_backend(idx);
        end
      end
      RSRC_PREDECODE: begin
        block_pred_t fixed;
        if (blocks[idx].final_got) early_end_from_target(blocks[idx], tr.redirect_target);
        if (!blocks[idx].final_got) begin
          fail(cycle, $sformatf("predecode redirect of idx %0d start %h before its final prediction",
                                idx, blocks[idx].start));
        end else if (early_correct(blocks[idx], fixed)) begin
          early_corrections++;
          if (fixed.target != tr.redirect_target)
            fail(cycle, $sformatf("predecode redirect of early hit idx %0d start %h to %h, expected %h (end %0d taken %0d)",
                                  idx, blocks[idx].start, tr.redirect_target, fixed.target,
                                  fixed.end_offset, fixed.taken));
        end else if (!predecode_correct(blocks[idx], fixed)) begin
          fail(cycle, $sformatf("predecode redirect of idx %0d start %h to %h, where the model finds no correction",
                                idx, blocks[idx].start, tr.redirect_target));
        end else if (fixed.target != tr.redirect_target) begin
          fail(cycle, $sformatf("predecode redirect of idx %0d start %h to %h, expected %h (end %0d taken %0d)",
                                idx, blocks[idx].start, tr.redirect_target, fixed.target,
                                fixed.end_offset, fixed.taken));
        end
        blocks[idx].ftq_pred = fixed;
        repair(idx, history_of(fixed), RSRC_PREDECODE);
        ras_repair(idx, ras_op_of(fixed), after_offset(fixed.start, fixed.end_offset));
        begin
          int offsets[SLOTS];
          bit taken[SLOTS];
          int count;
          count = history_slots(fixed, offsets, taken);
          loop_repair(idx, count, offsets, taken);
        end
      end
      RSRC_P2: begin
        repair(idx, history_of(blocks[idx].p2), RSRC_P2);
        ras_repair(idx, ras_op_of(blocks[idx].p2),
                   after_offset(blocks[idx].start, blocks[idx].p2.end_offset));
      end
      RSRC_P3: begin
        repair(idx, history_of(blocks[idx].p3), RSRC_P3);
        ras_repair(idx, ras_op_of(blocks[idx].p3),
                   after_offset(blocks[idx].start, blocks[idx].p3.end_offset));
      end
      RSRC_P4: begin
        repair(idx, history_of(blocks[idx].p4), RSRC_P4);
        ras_repair(idx, ras_op_of(blocks[idx].p4),
                   after_offset(blocks[idx].start, blocks[idx].p4.end_offset));
        begin
          int offsets[SLOTS];
          bit taken[SLOTS];
          int count;
          count = history_slots(blocks[idx].p4, offsets, taken);
          loop_repair(idx, count, offsets, taken);
        end
      end
      default: fail(cycle, $sformatf("redirect from %s, which no built stage raises",
                                     tr.redirect_src.name()));
    endcase

    if (blocks[idx].valid) begin
      last_block = blocks[idx];
      have_last = 1;
    end else begin
      have_last = 0;
    end
  endfunction

  // Drop the blocks younger than the winner's
  function void free_younger(longint unsigned cycle, trace_t tr);
    foreach (blocks[i]) begin
      if (!blocks[i].valid || !freed_now(tr, i)) continue;
      if (dump && blocks[i].final_got)
        $display("[%0d] ftq block %0d start %h flushed by %s of %0d%s", cycle, i, blocks[i].start,
                 tr.redirect_src.name(), tr.redirect_idx, describe_block(blocks[i]));
      blocks[i].valid = 0;
    end
  endfunction

  // Corrected history of a block cut by the back end at its named instruction
  static function automatic model_hist_update_t backend_history(block_record_t b, redirect_t r);
    model_hist_update_t update;
    block_pred_t p;
    bit keeps;
    bit [VADDR_W-1:0] last_parcel;
    p = b.ftq_pred;
    keeps = r.cause == CAUSE_MISPREDICT;
    update.count = 0;
    update.bits = '0;
    update.taken = 0;
    update.path_bits = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!p.slots[i].valid || p.slots[i].kind != BR_COND) continue;
      if (p.slots[i].offset < r.offset) begin
        update.bits[update.count] = 0;
        update.count++;
      end else if (keeps && p.slots[i].offset == r.offset) begin
        update.bits[update.count] = r.taken;
        update.count++;
      end
    end
    if (keeps && r.taken) begin
      update.taken = 1;
      last_parcel = b.start + {{(VADDR_W - OFFSET_W - 1) {1'b0}}, r.offset, 1'b0};
      update.path_bits = last_parcel[2:1];
    end
    return update;
  endfunction

  // A mispredict taken at a slot of the FTQ entry's prediction applies that slot's operation, and
  // without one that of a call or return that predecode found at the offset
  static function automatic ras_op_e backend_ras_op(block_record_t b, redirect_t r);
    block_pred_t p;
    p = b.ftq_pred;
    if (r.cause != CAUSE_MISPREDICT || !r.taken) return RAS_NONE;
    for (int i = 0; i < SLOTS; i++)
      if (p.slots[i].valid && p.slots[i].offset == r.offset) return kind_op(p.slots[i].kind);
    if (b.inst_end[r.offset] && int'(r.offset) < b.fault_end) return kind_op(b.br_kind[r.offset]);
    return RAS_NONE;
  endfunction

  static function automatic string describe_branches(block_record_t b);
    string text;
    text = " branches";
    for (int n = 0; n < PARCELS; n++)
      if (b.inst_end[n] && b.br_kind[n] != BR_NONE)
        text = {text, $sformatf(" %s@%0d", b.br_kind[n].name(), n)};
    return text;
  endfunction

  static function automatic ras_op_e kind_op(br_kind_e kind);
    case (kind)
      BR_CALL, BR_ICALL: return RAS_PUSH;
      BR_RET: return RAS_POP;
      BR_SWAP: return RAS_SWAP;
      default: return RAS_NONE;
    endcase
  endfunction

  // A back-end redirect cuts its block at the named instruction
  function void rewrite_backend(int idx);
    redirect_t r;
    r = vif.redirect;
    blocks[idx].backend_cut = 1;
    if (r.cause inside {CAUSE_MISPREDICT, CAUSE_FENCE_I, CAUSE_SFENCE_VMA}) begin
      blocks[idx].cut_end = r.offset;
    end else if (r.offset == 0) begin
      blocks[idx].valid = 0;
    end else begin
      blocks[idx].cut_end = r.offset - 1'b1;
    end
  endfunction

  // Training

  function automatic int find_l1_forward(int set, bit [L1_TAG_BITS-1:0] tag);
    for (int n = l1_forward.size() - 1; n >= 0; n--)
      if (l1_forward[n].set == set && l1_forward[n].tag == tag) return n;
    return -1;
  endfunction

  function automatic int find_t0_forward(int row, int slot);
    for (int n = t0_forward.size() - 1; n >= 0; n--)
      if (t0_forward[n].row == row && t0_forward[n].mask[slot]) return n;
    return -1;
  endfunction

  function void on_commit(longint unsigned cycle, commit_t c);
    block_record_t b;
    int last_parcel;
    int pd_last, pd_count;
    int pd_first[SLOTS];
    int seen_end;
    bit merged;
    bit [SLOTS-1:0] committed_slot;
    model_entry_t old_entry, new_entry;
    bit old_hit;
    int old_way, fwd;
    int set;
    bit [L1_TAG_BITS-1:0] tag;
    int row;
    bit [1:0] old_ctr[SLOTS];
    bit [1:0] new_ctr[SLOTS];
    bit [SLOTS-1:0] t0_mask;
    pending_write_t w;

    b = blocks[c.ftq_idx];
    if (dump) note_dump(cycle, b);
    if (!b.valid) begin
      fail(cycle, $sformatf("commit of idx %0d, which the model does not hold", c.ftq_idx));
      return;
    end
    blocks[c.ftq_idx].valid = 0;
    blocks_committed++;

    // Replay the stack operation last applied for the block
    if (b.ras_op != RAS_NONE) begin
      ras_commit_t step;
      step.cycle = cycle;
      step.idx = b.idx;
      step.start = b.start;
      step.op = b.ras_op;
      ras_commits.push_back(step);
    end

    insts_committed += $countones(c.committed);
    if (c.committed == '0) return;

    // Highest committed parcel
    last_parcel = 0;
    for (int n = 0; n < PARCELS; n++) if (c.committed[n]) last_parcel = n;

    // Check the commit port rule for a taken transfer
    if (c.taken != '0 && (!$onehot(c.taken) || !c.taken[last_parcel]))
      fail(cycle, $sformatf("commit of idx %0d start %h with taken %b after committed %b, which must end at its taken transfer",
                            c.ftq_idx, b.start, c.taken, c.committed));

    count_mispredicts(b, c, last_parcel);
    loop_train(cycle, b, c);

    // Predecode information up to the corrected end and the first fetch fault. A cached block
    // gives its stored information cut at the end it delivered, which is the end of its lines for
    // an early hit cut there. The zeroed parcels from the fault on read as compressed
    // instructions, so inst_end runs on to the corrected end.
    pd_last = predecode_end(b);
    if (b.early_seen && b.early_end >= 0 && b.early_end < pd_last) pd_last = b.early_end;
    seen_end = b.fault_end <= pd_last ? pd_last : last_inst_end(b, pd_last);
    if (b.fault_end - 1 < pd_last) pd_last = b.fault_end - 1;
    pd_count = 0;
    for (int n = 0; n <= pd_last; n++) begin
      if (!(b.inst_end[n] && b.br_kind[n] != BR_NONE)) continue;
      if (pd_count < SLOTS) pd_first[pd_count] = n;
      pd_count++;
    end
    if (pd_count == 0 || pd_first[0] > last_parcel) return;

    set = l1_set(b.start);
    tag = l1_tag(b.start);

    // Old entry and way, newest forwarded write first
    old_hit = b.l1_hit;
    old_way = b.l1_way;
    old_entry = b.used_entry;
    fwd = find_l1_forward(set, tag);
    if (fwd >= 0) begin
      old_hit = 1;
      old_way = l1_forward[fwd].way;
      old_entry = l1_forward[fwd].entry;
    end

    // Slots from predecode, and slot 1 merged from the old entry when predecode stopped before it
    new_entry = '0;
    merged = 0;
    put_slot(new_entry, b, 0, pd_first[0]);
    if (new_entry.slots[0].kind == BR_COND) begin
      if (pd_count > 1) begin
        put_slot(new_entry, b, 1, pd_first[1]);
      end else if (old_entry.slots[0].valid && old_entry.slots[1].valid &&
                   old_entry.slots[0].offset == new_entry.slots[0].offset &&
                   old_entry.slots[0].kind == new_entry.slots[0].kind &&
                   int'(old_entry.slots[1].offset) > seen_end) begin
        new_entry.slots[1] = old_entry.slots[1];
        merged = 1;
        slots_merged++;
      end
    end

    // Slot targets
    for (int i = 0; i < SLOTS; i++) begin
      bit [OFFSET_W-1:0] o;
      bit same_old;
      if (!new_entry.slots[i].valid || (i == 1 && merged)) continue;
      o = new_entry.slots[i].offset;
      same_old = old_entry.slots[i].valid && old_entry.slots[i].offset == o;
      if (int'(o) <= last_parcel && c.taken[o]) begin
        new_entry.slots[i].target = c.target;
      end else if (new_entry.slots[i].kind inside {BR_COND, BR_JUMP, BR_CALL}) begin
        new_entry.slots[i].target = b.br_target[o];
      end else if (same_old) begin
        new_entry.slots[i].target = old_entry.slots[i].target;
      end
    end

    // End after slot 1 once a third branch has been seen, on this pass or an earlier one
    new_entry.end_offset = OFFSET_W'(PARCELS - 1);
    if (new_entry.slots[1].valid &&
        (pd_count > SLOTS || (old_entry.slots[1].valid &&
                              old_entry.slots[1].offset == new_entry.slots[1].offset &&
                              old_entry.end_offset == new_entry.slots[1].offset)))
      new_entry.end_offset = new_entry.slots[1].offset;

    // Slots up to the last committed parcel train the counters and the other predictors
    for (int i = 0; i < SLOTS; i++)
      committed_slot[i] = new_entry.slots[i].valid &&
                          int'(new_entry.slots[i].offset) <= last_parcel;

    // Pick the L1 way
    if (!old_hit) begin
      old_way = -1;
      for (int wy = 0; wy < L1_WAYS; wy++) begin
        if (!l1_valid_train[set][wy]) begin
          old_way = wy;
          break;
        end
      end
      if (old_way < 0) begin
        old_way = int'(l1_rr[set]);
        l1_rr[set] = l1_rr[set] + 1'b1;
      end
    end
    l1_valid_train[set][old_way] = 1;
    w = '0;
    w.cycle = cycle;
    w.target = WRITE_L1;
    w.index = set;
    w.way = old_way;
    w.l1.valid = 1;
    w.l1.tag = tag;
    w.l1.entry = new_entry;
    pending.push_back(w);
    l1_forward.push_back('{set: set, tag: tag, way: old_way, entry: new_entry});
    if (l1_forward.size() > 8) void'(l1_forward.pop_front());
    l2_request(cycle, b, new_entry, old_entry, old_hit, l2_mask(b, new_entry));

    // Bimodal counters of the conditional slots
    row = t0_row(b.start);
    old_ctr[0] = b.t0_ctr[0];
    old_ctr[1] = b.t0_ctr[1];
    for (int i = 0; i < SLOTS; i++) begin
      fwd = find_t0_forward(row, i);
      if (fwd >= 0) old_ctr[i] = t0_forward[fwd].ctr[i];
    end
    t0_mask = '0;
    new_ctr = old_ctr;
    for (int i = 0; i < SLOTS; i++) begin
      bit outcome;
      bit matched;
      if (!(committed_slot[i] && new_entry.slots[i].kind == BR_COND)) continue;
      outcome = c.taken[new_entry.slots[i].offset];
      matched = b.final_got && b.final_seen.slots[i].valid &&
                b.final_seen.slots[i].kind == BR_COND &&
                b.final_seen.slots[i].offset == new_entry.slots[i].offset;
      if (matched) begin
        if (outcome && old_ctr[i] != 2'd3) new_ctr[i] = old_ctr[i] + 1'b1;
        if (!outcome && old_ctr[i] != 2'd0) new_ctr[i] = old_ctr[i] - 1'b1;
      end else begin
        new_ctr[i] = outcome ? 2'd2 : 2'd1;
      end
      t0_mask[i] = 1;
    end
    if (verbose)
      $display("pred_train %0d idx %0d start %h row %0d old %0d/%0d new %0d/%0d mask %b fwd %0d final_got %0d l1 way %0d hit %0d slots %s@%0d %s@%0d",
               cycle, c.ftq_idx, b.start, row, old_ctr[0], old_ctr[1], new_ctr[0], new_ctr[1],
               t0_mask, fwd, b.final_got, old_way, old_hit, new_entry.slots[0].kind.name(),
               new_entry.slots[0].offset, new_entry.slots[1].kind.name(),
               new_entry.slots[1].offset);
    if (t0_mask != '0) begin
      w = '0;
      w.cycle = cycle;
      w.target = WRITE_T0;
      w.index = row;
      w.mask = t0_mask;
      w.t0[0] = new_ctr[0];
      w.t0[1] = new_ctr[1];
      pending.push_back(w);
      begin
        t0_forward_t f;
        f.row = row;
        f.mask = t0_mask;
        f.ctr[0] = new_ctr[0];
        f.ctr[1] = new_ctr[1];
        t0_forward.push_back(f);
      end
      if (t0_forward.size() > 8) void'(t0_forward.pop_front());
    end

    // Tagged tables, for the slots whose final prediction was conditional at the same offset
    begin
      bit [SLOTS-1:0] train;
      bit [SLOTS-1:0] outcome;
      bit tage_attempt;
      bit itt_attempt;
      br_kind_e kind;
      train = '0;
      outcome = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (!(committed_slot[i] && new_entry.slots[i].kind == BR_COND)) continue;
        train[i] = b.final_got && b.final_seen.slots[i].valid &&
                   b.final_seen.slots[i].kind == BR_COND &&
                   b.final_seen.slots[i].offset == new_entry.slots[i].offset;
        outcome[i] = c.taken[new_entry.slots[i].offset];
      end
      tage_attempt = 0;
      if (train != '0) tage_attempt = tage_train(cycle, b, train, outcome, old_ctr);

      // The corrector trains the same slots as TAGE
      if (train != '0) sc_train(cycle, b, train, outcome);

      // ITTAGE follows the new entry's taken slot
      kind = BR_NONE;
      for (int i = 0; i < SLOTS; i++)
        if (committed_slot[i] && c.taken[new_entry.slots[i].offset]) begin
          kind = new_entry.slots[i].kind;
          break;
        end
      itt_attempt = 0;
      if (kind inside {BR_IJUMP, BR_ICALL}) itt_attempt = itt_train(cycle, b, c.target);

      // Step the LFSR once when TAGE or ITTAGE made an allocation attempt
      if (tage_attempt || itt_attempt) lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    end

    // L0 entry with this commit's outcomes as hints
    begin
      int slot_l0;
      model_l0_t line;
      slot_l0 = -1;
      for (int i = 0; i < L0_ENTRIES; i++) begin
        if (l0_train[i].valid && l0_train[i].tag == b.start[VADDR_W-1:1]) begin
          slot_l0 = i;
          break;
        end
      end
      if (slot_l0 < 0) begin
        for (int i = 0; i < L0_ENTRIES; i++) begin
          if (!l0_train[i].valid) begin
            slot_l0 = i;
            break;
          end
        end
      end
      if (slot_l0 < 0) begin
        slot_l0 = l0_rr;
        l0_rr = (l0_rr + 1) % L0_ENTRIES;
      end
      line = '0;
      line.valid = 1;
      line.tag = b.start[VADDR_W-1:1];
      line.entry = new_entry;
      for (int i = 0; i < SLOTS; i++)
        line.hint[i] = (new_entry.slots[i].kind == BR_COND) ?
            c.taken[new_entry.slots[i].offset] : 1'b1;
      l0_train[slot_l0] = line;
      w = '0;
      w.cycle = cycle;
      w.target = WRITE_L0;
      w.index = slot_l0;
      w.l0 = line;
      pending.push_back(w);
    end
  endfunction

  // Slot of a new entry from the branch that predecode found ending at parcel o
  static function automatic void put_slot(ref model_entry_t entry, input block_record_t b,
                                          input int i, input int o);
    entry.slots[i].valid = 1;
    entry.slots[i].kind = b.br_kind[o];
    entry.slots[i].offset = OFFSET_W'(o);
    entry.slots[i].rvc = b.br_rvc[o];
    entry.slots[i].target = '0;
  endfunction

  // Highest parcel at which predecode saw an instruction end, -1 for none
  static function automatic int last_inst_end(block_record_t b, int pd_last);
    for (int n = pd_last; n >= 0; n--) if (b.inst_end[n]) return n;
    return -1;
  endfunction

  // Newest forwarded corrector write of a table, row and bank, -1 when none
  function automatic int sc_forwarded(int t, int row, int s);
    for (int n = sc_forward[t].size() - 1; n >= 0; n--)
      if (sc_forward[t][n].row == row && sc_forward[t][n].we[s]) return n;
    return -1;
  endfunction

  // Corrector update of the slots that TAGE trains, slot 0 first
  function void sc_train(longint unsigned cycle, block_record_t b, bit [SLOTS-1:0] train,
                         bit [SLOTS-1:0] outcome);
    sc_update_t update;
    int theta_before;
    update.cycle = cycle;
    for (int t = 0; t < SC_TABLES; t++) begin
      update.writes[t].valid = 0;
      update.writes[t].row = b.sc_row[t];
      update.writes[t].we = '0;
      update.writes[t].ctr[0] = 0;
      update.writes[t].ctr[1] = 0;
    end
    theta_before = theta_train;
    for (int s = 0; s < SLOTS; s++) begin
      bit wrong;
      bit below_theta;
      if (!train[s]) continue;
      wrong = b.sc_taken[s] != outcome[s];
      below_theta = magnitude(b.sc_sum[s]) < theta_train;

      // Counters move towards the outcome from their newest value
      if (wrong || below_theta) begin
        for (int t = 0; t < SC_TABLES; t++) begin
          int ctr, n;
          ctr = b.sc_ctr[t][s];
          n = sc_forwarded(t, b.sc_row[t], s);
          if (n >= 0) ctr = sc_forward[t][n].ctr[s];
          update.writes[t].valid = 1;
          update.writes[t].we[s] = 1;
          update.writes[t].ctr[s] = saturate(ctr + (outcome[s] ? 1 : -1), -32, 31);
        end
      end

      // Threshold adaptation
      if (wrong) begin
        tc_train++;
        if (tc_train == 31) begin
          tc_train = 0;
          if (theta_train < int'(SC_THETA_MAX)) theta_train++;
        end
      end else if (below_theta) begin
        tc_train--;
        if (tc_train == -32) begin
          tc_train = 0;
          if (theta_train > int'(SC_THETA_MIN)) theta_train--;
        end
      end
    end
    if (theta_train != theta_before) sc_theta_changes++;
    for (int t = 0; t < SC_TABLES; t++) begin
      if (!update.writes[t].valid) continue;
      sc_forward[t].push_back(update.writes[t]);
      if (sc_forward[t].size() > TRAIN_FWD_DEPTH) void'(sc_forward[t].pop_front());
    end
    update.theta = theta_train;
    sc_updates++;
    if (verbose)
      $display("pred_sc %0d idx %0d start %h train %b outcome %b sums %0d/%0d theta %0d tc %0d",
               cycle, b.idx, b.start, train, outcome, b.sc_sum[0], b.sc_sum[1], theta_train,
               tc_train);
    sc_pending.push_back(update);
  endfunction

  // Loop training of a committed block. Every valid entry keyed by a committed branch end that
  // predecode recorded counts its outcome, whether or not a slot holds the branch. Then the
  // conditional slots of the FTQ entry's prediction at such an end allocate, slot 0 first, when
  // their direction was wrong and no valid entry held their key before this block.
  function void loop_train(longint unsigned cycle, block_record_t b, commit_t c);
    loop_update_t update;
    block_pred_t p;
    bit touched[LOOP_SETS];
    bit held[SLOTS];
    bit [PARCELS-1:0] ends;
    int pd_last;
    update.cycle = cycle;
    update.count = 0;
    p = b.ftq_pred;
    foreach (touched[i]) touched[i] = 0;

    // Mark the committed branch ends up to the corrected end and the first fetch fault
    pd_last = predecode_end(b);
    if (b.fault_end - 1 < pd_last) pd_last = b.fault_end - 1;
    for (int o = 0; o < PARCELS; o++)
      ends[o] = c.committed[o] && o <= pd_last && b.inst_end[o] && b.br_kind[o] != BR_NONE;

    // Find the keys held before the block trains
    for (int s = 0; s < SLOTS; s++)
      held[s] = p.slots[s].valid && loop_way_of(loop_key(b.start, p.slots[s].offset), 1) >= 0;

    // Count every committed instance of a branch that holds an entry
    for (int o = 0; o < PARCELS; o++) begin
      bit [LOOP_KEY_W-1:0] key;
      int set, way;
      bit t;
      loop_entry_t e;
      if (!ends[o]) continue;
      key = loop_key(b.start, OFFSET_W'(o));
      way = loop_way_of(key, 1);
      if (way < 0) continue;
      set = int'(loop_set(key));
      t = c.taken[o];
      e = loop_table[set][way];
      if (t == e.dir) begin
        if (e.count != '1) e.count++;
        if (e.trip != '0 && e.count > e.trip) e.conf = '0;
        if (e.count == '1) begin
          e.trip = '0;
          e.conf = '0;
        end
      end else if (e.trip != '0 && e.count == e.trip) begin
        if (e.conf != '1) e.conf++;
        e.age = 3'd7;
        e.count = '0;
        if (e.conf == '1) note_loop_confirm(cycle, b, o, e);
      end else begin

        // A failed run ages an entry that was not confident, except its first learned run, and
        // drops it at age 0
        if (e.conf != '1 && !(e.trip == '0 && e.count != '0)) begin
          if (e.age == '0) begin
            e.valid = 0;
            loop_drops++;
          end else begin
            e.age--;
          end
        end
        if (e.conf != '1 && e.trip == '0 && e.count != '0) loop_first_runs++;
        e.trip = e.count;
        e.conf = '0;
        e.count = '0;
      end
      loop_table[set][way] = e;
      touched[set] = 1;
      if (!slot_holds(p, o)) begin
        loop_unlisted++;
        if (!t) loop_not_taken_no_slot++;
        else if (p.slots[1].valid && p.slots[1].kind == BR_COND && ends[p.slots[1].offset])
          loop_taken_after_slot1++;
      end
      if (verbose)
        $display("pred_loop_train %0d idx %0d start %h offset %0d key %h outcome %0d: count %0d trip %0d conf %0d age %0d valid %0d",
                 cycle, b.idx, b.start, o, key, t, e.count, e.trip, e.conf, e.age, e.valid);
    end

    // Allocate for the conditional slots whose direction was wrong
    for (int s = 0; s < SLOTS; s++) begin
      bit [LOOP_KEY_W-1:0] key;
      int set, victim;
      bit t;
      if (!(p.slots[s].valid && p.slots[s].kind == BR_COND && ends[p.slots[s].offset])) continue;
      t = c.taken[p.slots[s].offset];
      if (p.slots[s].taken == t || held[s]) continue;
      key = loop_key(b.start, p.slots[s].offset);
      set = int'(loop_set(key));
      victim = -1;
      for (int w = 0; w < LOOP_WAYS; w++) begin
        if (!loop_table[set][w].valid || loop_table[set][w].age == '0) begin
          victim = w;
          break;
        end
      end
      if (victim >= 0) begin
        loop_entry_t e;
        e = '0;
        e.valid = 1;
        e.tag = loop_tag(key);
        e.dir = !t;
        e.age = 3'd3;
        loop_table[set][victim] = e;
        loop_allocs++;
      end else begin
        for (int w = 0; w < LOOP_WAYS; w++)
          if (loop_table[set][w].age != '0) loop_table[set][w].age--;
        loop_ages++;
      end
      touched[set] = 1;
    end

    // Copy the written sets into the prediction view
    for (int set = 0; set < LOOP_SETS; set++) begin
      if (!touched[set]) continue;
      update.set[update.count] = set;
      for (int w = 0; w < LOOP_WAYS; w++) update.ways[update.count][w] = loop_table[set][w];
      update.count++;
    end
    if (update.count > 0) loop_pending.push_back(update);
  endfunction

  // A slot of the prediction ends at the offset
  static function automatic bit slot_holds(block_pred_t p, int offset);
    for (int s = 0; s < SLOTS; s++)
      if (p.slots[s].valid && int'(p.slots[s].offset) == offset) return 1;
    return 0;
  endfunction

  // Keep each entry that becomes confident, with the branch address and trip, for the test's check
  // of the trips that training confirms
  function void note_loop_confirm(longint unsigned cycle, block_record_t b, int offset,
                                  loop_entry_t e);
    loop_confirm_t confirm;
    confirm.cycle = cycle;
    confirm.last_parcel = b.start_full + 64'(2 * offset);
    confirm.dir = e.dir;
    confirm.trip = int'(e.trip);
    loop_confirms.push_back(confirm);
    loop_confirmed++;
  endfunction

  // The L2 leaves the target of the entry's indirect jump or call to ITTAGE when ITTAGE had one for
  // the block, taken or not. Return the index of that slot, -1 for none.
  static function automatic int l2_mask(block_record_t b, model_entry_t entry);
    if (b.itt.used < 0) return -1;
    for (int i = 0; i < SLOTS; i++)
      if (entry.slots[i].valid && entry.slots[i].kind inside {BR_IJUMP, BR_ICALL}) return i;
    return -1;
  endfunction

  // Entries match when they are equal outside the masked slot's target
  static function automatic bit entries_match(model_entry_t a, model_entry_t b, int mask);
    if (mask >= 0) begin
      a.slots[mask].target = '0;
      b.slots[mask].target = '0;
    end
    return a == b;
  endfunction

  // Request rule in its order: an update in the window with the set and tag, a lost read, a miss,
  // a hit. A lost read requests only when the L1 held the block and its entry changed.
  function automatic bit l2_requests_update(l2_request_t r, int forward, int mask);
    if (forward >= 0) return !entries_match(l2_forward[forward].entry, r.entry, mask);
    if (r.lost) return r.l1_found && !entries_match(r.old_entry, r.entry, mask);
    if (!r.hit) return 1;
    return !entries_match(r.hit_entry, r.used_entry, mask) ||
           !entries_match(r.entry, r.used_entry, mask);
  endfunction

  // L2 update request of a block that writes a BTB entry, checked in the cycle after its commit
  function void l2_request(longint unsigned cycle, block_record_t b, model_entry_t entry,
                           model_entry_t old_entry, bit l1_found, int mask);
    l2_request_t r;
    r.cycle = cycle;
    r.idx = b.idx;
    r.start = b.start;
    r.lost = b.l2_lost;
    r.hit = b.l2_hit;
    r.hit_entry = b.l2_entry;
    r.used_entry = b.used_entry;
    r.entry = entry;
    r.old_entry = old_entry;
    r.l1_found = l1_found;
    r.mask = mask;
    l2_waiting.push_back(r);
  endfunction

  // Check a request against the window, then accept it unless an update was accepted in the last
  // cycle or the one accepted the cycle before writes, whose write would meet this read
  function void l2_check_request(longint unsigned cycle, l2_request_t r);
    l2_update_t u;
    int forward;
    bit replaced;
    bit request;
    u.cycle = r.cycle;
    u.idx = r.idx;
    u.start = r.start;
    u.set = l2_set_of(r.start);
    u.tag = l2_tag_of(r.start);
    u.way = -1;
    u.entry = r.entry;
    u.mask = r.mask;
    u.write = 0;
    u.replace = 0;
    u.replaced_tag = '0;
    u.marked = 0;
    forward = -1;
    for (int n = l2_forward.size() - 1; n >= 0; n--) begin
      if (l2_forward[n].set == u.set && l2_forward[n].tag == u.tag) begin
        forward = n;
        break;
      end
    end

    // A marked update forces a request, because the lookup may predate the replacement
    replaced = forward >= 0 && l2_forward[forward].marked;
    request = replaced || l2_requests_update(r, forward, r.mask);
    if (forward >= 0) l2_forwarded++;
    if (replaced) l2_replaced_found++;
    if (r.lost && !r.l1_found) l2_lost_missed_l1++;
    if (!request && r.mask >= 0 && l2_requests_update(r, forward, -1)) ittage_targets_masked++;
    if (!request) return;
    l2_requests++;
    foreach (l2_updates[n]) begin
      if (l2_updates[n].cycle + 1 == r.cycle || (l2_updates[n].cycle + 2 == r.cycle &&
                                                  l2_updates[n].write)) begin
        l2_dropped++;
        return;
      end
    end
    if (replaced) l2_rewrite_watch[r.start] = 1;
    l2_updates.push_back(u);
    l2_forward.push_back(u);
    if (l2_forward.size() > L2_FWD_DEPTH) void'(l2_forward.pop_front());
  endfunction

  // Newest forwarded write of one field of a table row and bank, -1 when none
  function automatic int forwarded_ctr(int t, int row, int s);
    for (int n = tage_forward[t].size() - 1; n >= 0; n--)
      if (tage_forward[t][n].row == row && tage_forward[t][n].ctr_we[s])
        return n;
    return -1;
  endfunction

  function automatic int forwarded_u(int t, int row, int s);
    for (int n = tage_forward[t].size() - 1; n >= 0; n--)
      if (tage_forward[t][n].row == row && tage_forward[t][n].u_we[s])
        return n;
    return -1;
  endfunction

  static function automatic int saturate(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Table that an allocation attempt above provider p takes with LFSR bits z, -1 for none
  static function automatic int tage_alloc_table(int p, int z, int u[TAGE_TABLES]);
    int candidates[TAGE_TABLES];
    int count;
    int pick;
    count = 0;
    for (int k = p + 1; k < TAGE_TABLES; k++) begin
      if (u[k] != 0) continue;
      candidates[count] = k;
      count++;
    end
    if (count == 0) return -1;
    pick = z < 2 ? 0 : z - 1;
    if (pick > count - 1) pick = count - 1;
    return candidates[pick];
  endfunction

  // TAGE update of one committed block
  function bit tage_train(longint unsigned cycle, block_record_t b, bit [SLOTS-1:0] train,
                          bit [SLOTS-1:0] outcome, bit [1:0] t0_ctr[SLOTS]);
    tage_update_t update;
    bit attempt;
    update.cycle = cycle;
    update.idx = b.idx;
    update.start = b.start;
    update.u_reset = 0;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      update.writes[t] = '{default: 0};
      update.writes[t].row = b.tage_row[t];
      update.writes[t].stale = 0;
    end
    attempt = 0;

    for (int s = 0; s < SLOTS; s++) begin
      tage_slot_read_t r;
      int ctr[TAGE_TABLES];
      int u[TAGE_TABLES];
      int u_no_epoch[TAGE_TABLES];
      int u_no_stale[TAGE_TABLES];
      int p, a;
      bit t;
      bit provider_taken, alt_taken;
      update.alloc[s] = 0;
      update.decay[s] = 0;
      if (!train[s]) continue;
      r = b.tage[s];
      t = outcome[s];
      p = r.provider;
      a = r.alt;

      // Values read at prediction, then forwarded, then cleared by a later useful reset
      for (int k = 0; k < TAGE_TABLES; k++) begin
        int n;
        ctr[k] = r.ctr[k];
        n = forwarded_ctr(k, b.tage_row[k], s);
        if (n >= 0) ctr[k] = tage_forward[k][n].ctr[s];
        n = forwarded_u(k, b.tage_row[k], s);
        if (n >= 0) begin
          u[k] = tage_forward[k][n].stale ? 0 : tage_forward[k][n].u[s];
          if (tage_forward[k][n].stale && tage_forward[k][n].u[s] != 0) stale_u_cleared++;
          u_no_epoch[k] = u[k];
          u_no_stale[k] = tage_forward[k][n].u[s];
        end else begin
          u[k] = b.tage_epoch == epoch_train ? r.u[k] : 0;
          if (b.tage_epoch != epoch_train && r.u[k] != 0) epoch_u_cleared++;
          u_no_epoch[k] = r.u[k];
          u_no_stale[k] = u[k];
        end
      end
      alt_taken = a >= 0 ? ctr[a] >= 0 : t0_ctr[s] >= 2;

      // Provider counter, useful counter and USE_ALT
      if (p >= 0) begin
        provider_taken = ctr[p] >= 0;
        update.writes[p].valid = 1;
        update.writes[p].ctr_we[s] = 1;
        update.writes[p].ctr[s] = saturate(ctr[p] + (t ? 1 : -1), -4, 3);
        if (provider_taken != alt_taken) begin
          update.writes[p].u_we[s] = 1;
          update.writes[p].u[s] = saturate(u[p] + (provider_taken == t ? 1 : -1), 0, 3);
          if (fresh_ctr(ctr[p]) && u[p] == 0)
            use_alt_train = saturate(use_alt_train + (alt_taken == t ? 1 : -1), -8, 7);
        end
      end

      // Allocate above the provider on a wrong TAGE direction
      if (r.taken != t && p < int'(TAGE_TABLES) - 1) begin
        int z;
        int chosen;
        attempt = 1;
        z = s == 0 ? int'(lfsr[1:0]) : int'(lfsr[3:2]);
        chosen = tage_alloc_table(p, z, u);

        // Count the allocations that would go elsewhere, or nowhere, without each reset rule
        if (chosen >= 0 && chosen != tage_alloc_table(p, z, u_no_epoch)) epoch_allocs++;
        if (chosen >= 0 && chosen != tage_alloc_table(p, z, u_no_stale)) stale_allocs++;

        if (chosen >= 0) begin
          update.writes[chosen].valid = 1;
          update.writes[chosen].ctr_we[s] = 1;
          update.writes[chosen].tag_we[s] = 1;
          update.writes[chosen].u_we[s] = 1;
          update.writes[chosen].ctr[s] = t ? 0 : -1;
          update.writes[chosen].tag[s] = b.tage_tag[chosen];
          update.writes[chosen].u[s] = 0;
          update.alloc[s] = chosen + 1;
          tage_allocs[chosen]++;
        end else begin
          for (int k = p + 1; k < TAGE_TABLES; k++) begin
            update.writes[k].valid = 1;
            update.writes[k].u_we[s] = 1;
            update.writes[k].u[s] = saturate(u[k] - 1, 0, 3);
          end
          update.decay[s] = 1;
          tage_decays++;
        end
      end
    end

    // Keep the last 8 writes of each table
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if (!update.writes[t].valid) continue;
      tage_forward[t].push_back(update.writes[t]);
      if (tage_forward[t].size() > TAGE_FORWARD_DEPTH) void'(tage_forward[t].pop_front());
    end

    // Count the update and reset the useful counters every N
    tage_updates++;
    update_count++;
    if (update_count >= u_reset_period) begin
      update_count = 0;
      update.u_reset = 1;
      epoch_train = !epoch_train;
      useful_resets++;

      // Every buffered write goes stale, this update's own included
      for (int t = 0; t < TAGE_TABLES; t++)
        foreach (tage_forward[t][n]) tage_forward[t][n].stale = 1;
    end
    update.use_alt = use_alt_train;
    update.epoch = epoch_train;
    if (verbose)
      $display("pred_tage %0d idx %0d start %h train %b outcome %b alloc %0d/%0d decay %b lfsr %h use_alt %0d count %0d%s",
               cycle, b.idx, b.start, train, outcome, update.alloc[0], update.alloc[1],
               {update.decay[1], update.decay[0]}, lfsr, use_alt_train, update_count,
               update.u_reset ? " u_reset" : "");
    tage_pending.push_back(update);
    tage_expected.push_back(update);
    return attempt;
  endfunction

  // Newest forwarded write of one ITTAGE row and field, -1 when none
  function automatic int itt_forwarded(int t, int row, int field);
    for (int n = itt_forward[t].size() - 1; n >= 0; n--) begin
      itt_row_write_t w;
      w = itt_forward[t][n];
      if (w.row != row) continue;
      case (field)
        0: if (w.target_we) return n;
        1: if (w.ctr_we) return n;
        2: if (w.u_we) return n;
        default: if (t == 0 && (w.target_we || w.ctr_we)) return n;
      endcase
    end
    return -1;
  endfunction

  // Entry as read at prediction, each field replaced by its newest forwarded write
  function automatic itt_entry_t itt_training_view(block_record_t b, int t);
    itt_entry_t e;
    int n;
    e = b.itt.entry[t];
    n = itt_forwarded(t, b.itt.row[t], 0);
    if (n >= 0) e.target = itt_forward[t][n].data.target;
    n = itt_forwarded(t, b.itt.row[t], 1);
    if (n >= 0) e.ctr = itt_forward[t][n].data.ctr;
    n = itt_forwarded(t, b.itt.row[t], 2);
    if (n >= 0) e.u = itt_forward[t][n].data.u;
    n = itt_forwarded(t, b.itt.row[t], 3);
    if (n >= 0) e.valid = 1;
    return e;
  endfunction

  // Full address of a table's target for training: the one formed in P2 for a target that the block
  // read, the committed target of the writing update for a forwarded one
  function automatic bit [VADDR_W-1:0] itt_training_address(block_record_t b, int t);
    int n;
    n = itt_forwarded(t, b.itt.row[t], 0);
    if (n >= 0) return itt_forward[t][n].address;
    return b.itt.address[t];
  endfunction

  // ITTAGE update of a block whose new entry ends at an indirect jump or call
  function bit itt_train(longint unsigned cycle, block_record_t b, bit [VADDR_W-1:0] target);
    itt_update_t update;
    itt_entry_t view[ITT_TABLES];
    itt_target_t stored;
    bit [VADDR_W-1:0] address;
    itt_region_t earlier[REGIONS];
    int pointer;
    int found;
    int p, upd, alt;
    bit right, current, wrong, attempt;

    update.cycle = cycle;
    update.idx = b.idx;
    update.start = b.start;
    update.region_we = 0;
    update.region_idx = 0;
    update.region = '0;
    update.alloc = 0;
    for (int t = 0; t < ITT_TABLES; t++) begin
      update.writes[t] = '{default: 0};
      update.writes[t].row = b.itt.row[t];
      update.writes[t].data = '0;
      update.writes[t].address = target;
    end

    // Region of the committed target
    earlier = regions_train;
    pointer = -1;
    for (int i = 0; i < REGIONS; i++) begin
      if (regions_train[i].valid && regions_train[i].high == target[VADDR_W-1:REGION_LOW]) begin
        pointer = i;
        break;
      end
    end
    found = pointer;
    if (pointer < 0) begin
      pointer = region_rr;
      region_rr = (region_rr + 1) % REGIONS;
      regions_train[pointer].valid = 1;
      regions_train[pointer].high = target[VADDR_W-1:REGION_LOW];
      update.region_we = 1;
      update.region_idx = pointer;
      update.region = regions_train[pointer];
      region_replacements++;
    end
    stored.region = REGION_PTR_W'(pointer);
    stored.offset = target[REGION_LOW-1:1];

    for (int t = 0; t < ITT_TABLES; t++) view[t] = itt_training_view(b, t);
    p = b.itt.provider;
    upd = p >= 1 ? p : 0;

    // Provider, or the base entry without one, judged by its full address. A base entry that is
    // not valid for training is never right.
    address = itt_training_address(b, upd);
    right = address[VADDR_W-1:1] == target[VADDR_W-1:1] && (upd != 0 || view[0].valid);
    current = right && found >= 0 && int'(view[upd].target.region) == found;

    // Count the updates that a compare through the region table would judge otherwise
    if (right != (view[upd].target.offset == target[REGION_LOW-1:1] &&
                  earlier[view[upd].target.region].valid &&
                  earlier[view[upd].target.region].high == target[VADDR_W-1:REGION_LOW] &&
                  (upd != 0 || view[0].valid)))
      itt_region_aliases++;
    // The counter steps up only while the stored pointer still names the committed region
    update.writes[upd].valid = 1;
    update.writes[upd].data = view[upd];
    if (current) begin
      update.writes[upd].ctr_we = 1;
      if (view[upd].ctr != 2'd3) update.writes[upd].data.ctr = view[upd].ctr + 1'b1;
    end else if (view[upd].ctr != 0) begin
      update.writes[upd].ctr_we = 1;
      update.writes[upd].data.ctr = view[upd].ctr - 1'b1;
    end else begin
      update.writes[upd].target_we = 1;
      update.writes[upd].data.target = stored;
    end
    if (upd == 0) update.writes[0].data.valid = 1;

    // Useful bit when altpred differs from the provider as stored, or is missing. A base altpred
    // counts only when the base entry is valid for training.
    alt = -1;
    if (b.itt.alt >= 1) alt = b.itt.alt;
    else if (view[0].valid) alt = 0;
    if (p >= 1 && (alt < 0 || view[p].target != view[alt].target)) begin
      update.writes[p].u_we = 1;
      update.writes[p].data.u = right;
    end

    // Allocate above the provider when ITTAGE's full target was wrong or missing
    wrong = b.itt.used < 0 || b.itt.target != target;
    attempt = 0;
    if (wrong && p != ITT_TABLES - 1) begin
      int candidates[$];
      attempt = 1;
      for (int k = (p >= 1 ? p + 1 : 1); k < ITT_TABLES; k++)
        if (view[k].u == 0) candidates.push_back(k);
      if (candidates.size() > 0) begin
        int z, pick, chosen;
        z = int'(lfsr[5:4]);
        pick = z < 2 ? 0 : z - 1;
        if (pick > candidates.size() - 1) pick = candidates.size() - 1;
        chosen = candidates[pick];
        update.writes[chosen].valid = 1;
        update.writes[chosen].tag_we = 1;
        update.writes[chosen].target_we = 1;
        update.writes[chosen].ctr_we = 1;
        update.writes[chosen].u_we = 1;
        update.writes[chosen].data = '0;
        update.writes[chosen].data.valid = 1;
        update.writes[chosen].data.tag = ITTAGE_TAG_MAX_W'(b.itt.tag[chosen]);
        update.writes[chosen].data.target = stored;
        update.alloc = chosen;
        itt_allocs[chosen]++;
      end else begin
        for (int k = (p >= 1 ? p + 1 : 1); k < ITT_TABLES; k++) begin
          update.writes[k].valid = 1;
          update.writes[k].u_we = 1;
          update.writes[k].data.u = 0;
        end
        itt_decays++;
      end
    end

    // Keep the last 8 writes of each table
    for (int t = 0; t < ITT_TABLES; t++) begin
      if (!update.writes[t].valid) continue;
      itt_forward[t].push_back(update.writes[t]);
      if (itt_forward[t].size() > ITT_FORWARD_DEPTH) void'(itt_forward[t].pop_front());
    end
    itt_updates++;
    itt_last_update[b.start] = cycle;
    if (verbose)
      $display("pred_itt %0d idx %0d start %h target %h region %0d provider %0d used %0d right %0d wrong %0d alloc %0d lfsr %h",
               cycle, b.idx, b.start, target, pointer, p, b.itt.used, right, wrong, update.alloc,
               lfsr);
    itt_pending.push_back(update);
    itt_expected.push_back(update);
    return attempt;
  endfunction

  // ITTAGE writes and the region table change, seen from P1 in c + 3
  function void apply_itt(itt_update_t update);
    for (int t = 0; t < ITT_TABLES; t++) begin
      itt_row_write_t w;
      w = update.writes[t];
      if (!w.valid) continue;
      if (w.tag_we) begin
        itt_pred[t][w.row].tag = w.data.tag;
        itt_pred[t][w.row].valid = 1;
      end
      if (w.target_we) begin
        itt_pred[t][w.row].target = w.data.target;
        itt_writer_pred[t][w.row] = update.start;
      end
      if (w.ctr_we) itt_pred[t][w.row].ctr = w.data.ctr;
      if (w.u_we) itt_pred[t][w.row].u = w.data.u;
      if (t == 0 && (w.target_we || w.ctr_we)) itt_pred[t][w.row].valid = 1;
    end
    if (update.region_we) regions_pred[update.region_idx] = update.region;
  endfunction

  // ITTAGE and return stack results of the commit two cycles back
  function void check_late_trace(longint unsigned cycle, trace_t tr);
    itt_update_t update;
    ras_commit_t step;
    bit itt_due, ras_due;
    while (itt_expected.size() > 0 && itt_expected[0].cycle + 2 < cycle) begin
      update = itt_expected.pop_front();
      fail(cycle, $sformatf("ITTAGE update of idx %0d start %h committed in %0d was not checked",
                            update.idx, update.start, update.cycle));
    end
    itt_due = itt_expected.size() > 0 && itt_expected[0].cycle + 2 == cycle;
    if (itt_due) update = itt_expected.pop_front();
    if (tr.train_it_valid != itt_due)
      fail(cycle, itt_due ?
           $sformatf("no train_it_valid for idx %0d start %h committed in %0d", update.idx,
                     update.start, update.cycle) :
           "train_it_valid without an ITTAGE update two cycles back");
    else if (itt_due && int'(tr.train_it_alloc) != update.alloc)
      fail(cycle, $sformatf("ITTAGE update of idx %0d start %h committed in %0d: alloc %0d, seen %0d",
                            update.idx, update.start, update.cycle, update.alloc,
                            tr.train_it_alloc));

    // Commit step of the return stack, made at the end of this cycle
    while (ras_commits.size() > 0 && ras_commits[0].cycle + 2 < cycle) begin
      step = ras_commits.pop_front();
      fail(cycle, $sformatf("return stack %s of idx %0d committed in %0d was not checked",
                            step.op.name(), step.idx, step.cycle));
    end
    ras_due = ras_commits.size() > 0 && ras_commits[0].cycle + 2 == cycle;
    if (ras_due) step = ras_commits[0];
    if (tr.ras_commit != ras_due)
      fail(cycle, ras_due ?
           $sformatf("no ras_commit for the %s of idx %0d start %h committed in %0d",
                     step.op.name(), step.idx, step.start, step.cycle) :
           $sformatf("ras_commit %s without a call or return committed two cycles back",
                     tr.ras_commit_op.name()));
    else if (ras_due && tr.ras_commit_op != step.op)
      fail(cycle, $sformatf("ras_commit_op %s for idx %0d start %h committed in %0d, expected %s",
                            tr.ras_commit_op.name(), step.idx, step.start, step.cycle,
                            step.op.name()));
  endfunction

  // Apply the commit step that is due, after P1's own operation of this cycle
  function void ras_commit_due(longint unsigned cycle);
    if (ras_commits.size() > 0 && ras_commits[0].cycle + 2 == cycle) begin
      ras_commit_t step;
      step = ras_commits.pop_front();
      ras_commit_step(step.op);
    end
  endfunction

  // Training results of the commit two cycles back
  function void check_train_trace(longint unsigned cycle, trace_t tr);
    bit expected_valid;
    bit expected_reset;
    tage_update_t update;
    expected_valid = 0;
    expected_reset = 0;
    while (tage_expected.size() > 0 && tage_expected[0].cycle + 2 < cycle) begin
      update = tage_expected.pop_front();
      fail(cycle, $sformatf("TAGE update of idx %0d start %h committed in %0d was not checked",
                            update.idx, update.start, update.cycle));
    end
    if (tage_expected.size() > 0 && tage_expected[0].cycle + 2 == cycle) begin
      update = tage_expected.pop_front();
      expected_valid = 1;
      expected_reset = update.u_reset;
    end
    if (tr.train_tage_valid != expected_valid) begin
      fail(cycle, expected_valid ?
           $sformatf("no train_tage_valid for idx %0d start %h committed in %0d", update.idx,
                     update.start, update.cycle) :
           "train_tage_valid without a TAGE update two cycles back");
    end else if (expected_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (int'(tr.train_alloc[s]) != update.alloc[s] || tr.train_decay[s] != update.decay[s])
          fail(cycle, $sformatf("TAGE update of idx %0d start %h committed in %0d slot %0d: alloc %0d decay %0d, seen alloc %0d decay %0d",
                                update.idx, update.start, update.cycle, s, update.alloc[s],
                                update.decay[s], tr.train_alloc[s], tr.train_decay[s]));
      end
    end
    if (tr.u_reset != expected_reset)
      fail(cycle, $sformatf("u_reset %0d, expected %0d (update %0d of period %0d)", tr.u_reset,
                            expected_reset, update_count, u_reset_period));
  endfunction

  // Outcome of the committed block against its final prediction
  // The prediction that reached the back end, after any predecode correction
  function void count_mispredicts(block_record_t b, commit_t c, int last_parcel);
    bit actual_taken;
    block_pred_t p;
    if (!b.final_got) return;
    p = b.ftq_pred;
    actual_taken = c.taken != '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (p.slots[i].valid && p.slots[i].kind == BR_COND && int'(p.slots[i].offset) <= last_parcel &&
          c.committed[p.slots[i].offset]) begin
        branches_by_dir[p.dir_src[i]]++;
        if (p.slots[i].taken != c.taken[p.slots[i].offset]) mispredicts_by_dir[p.dir_src[i]]++;
      end
    end


    // A right end with a wrong target is charged to the target's source
    if (actual_taken && p.taken && p.end_offset == OFFSET_W'(last_parcel)) begin
      br_kind_e kind;
      kind = taken_kind(p);
      if (kind inside {BR_RET, BR_SWAP}) returns_committed++;
      if (kind inside {BR_IJUMP, BR_ICALL}) indirects_committed++;
      if (kind inside {BR_IJUMP, BR_ICALL} && p.tgt_src == TGT_ITTAGE)
        count_itt_timing(b, p.target == c.target);
      if (p.target == c.target) return;
      if (p.btb_src == SRC_L2 && p.tgt_src == TGT_BTB) l2_targets_wrong++;
      if (kind inside {BR_RET, BR_SWAP}) returns_wrong[p.tgt_src]++;
      else if (kind inside {BR_IJUMP, BR_ICALL}) indirects_wrong[p.tgt_src]++;
      else targets_wrong_other++;
      return;
    end
    if (actual_taken != p.taken || (actual_taken && p.end_offset != OFFSET_W'(last_parcel)))
      mispredicts_by_src[p.btb_src]++;
  endfunction

  // Split ITTAGE targets by whether their P1 saw the last update of the same start, and count
  // the wrong ones whose entry another start wrote
  function void count_itt_timing(block_record_t b, bit right);
    bit hidden;
    hidden = itt_last_update.exists(b.start) && itt_last_update[b.start] + 3 > b.p1_cycle;
    itt_timed[hidden]++;
    if (right) return;
    itt_timed_wrong[hidden]++;
    if (b.itt_writer != b.start) itt_aliased_wrong++;
  endfunction

  // Sample every cycle
  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    longint unsigned cycle;
    trace_t tr;
    if (!vif.rst_n) begin
      reset_state();
      starts.reset(vif.reset_vector);
      return;
    end
    cycle = vif.cycle;
    tr = vif.trace;

    // Full start of each block by the rule of bits 63 to 48
    if (!starts.sample(tr, vif.redirect))
      fail(cycle, starts.problem);
    if (tr.sweep_busy) lfsr = LFSR_SEED ^ {8'h00, vif.hart_id[7:0]};
    apply_pending(cycle);
    if (verbose) print_trace(cycle, tr);
    check_train_trace(cycle, tr);
    check_late_trace(cycle, tr);
    check_later_trace(cycle, tr);
    if (dump) print_dumps(cycle, tr);

    // Overrides registered last cycle, P4 and P3 of the blocks that passed P3 and P2 last cycle,
    // then P2 of the block allocated last cycle
    check_override(cycle, tr);
    later_stages(cycle, tr);
    check_p2(cycle, tr);

    // Take the L2 bursts and the fetch response before a flush of this cycle frees their blocks
    note_l2_errors(cycle);

    // The winner frees and repairs before P1 allocates the corrected successor
    if (tr.redirect_valid) on_redirect(cycle, tr);
    check_ras_full(cycle, tr);
    if (tr.alloc_valid) begin
      if (tr.redirect_valid && !(tr.redirect_src inside {RSRC_P2, RSRC_P3, RSRC_P4})) begin
        fail(cycle, $sformatf("alloc idx %0d start %h in a cycle that %s wins", tr.alloc_idx,
                              tr.alloc_pred.start, tr.redirect_src.name()));
      end else begin
        if (tr.redirect_valid && tr.alloc_idx != ftq_next(tr.redirect_idx))
          fail(cycle, $sformatf("alloc idx %0d after the %s override of idx %0d", tr.alloc_idx,
                                tr.redirect_src.name(), tr.redirect_idx));
        on_alloc(cycle, tr);
        in_p2 = 1;
        p2_idx = int'(tr.alloc_idx);
      end
    end
    ras_commit_due(cycle);
    note_fetch_request(cycle);

    // Fetch faults on the bus and from the L2 limit the predecode information of their blocks
    note_fetch_faults();
    note_cached_ends(tr);

    // Training sees the commit in the cycle it is taken
    if (tr.train_valid != vif.commit_valid)
      fail(cycle, $sformatf("train_valid %0d with commit_valid %0d", tr.train_valid,
                            vif.commit_valid));
    else if (tr.train_valid && tr.train_idx != vif.commit.ftq_idx)
      fail(cycle, $sformatf("train_idx %0d, commit names idx %0d", tr.train_idx,
                            vif.commit.ftq_idx));
    if (vif.commit_valid) on_commit(cycle, vif.commit);
  endfunction

  // Predecode treats a faulting part as zero, so its information stops at the block's first fetch
  // fault whether or not the exception micro-op reaches rename. Take the fault from the memory
  // when the block is allocated, because an earlier redirect of the block can withdraw the
  // micro-op.
  function void limit_to_fault(ref block_record_t b);
    int first;
    if (faults == null) return;
    first = faults.first_fault(b.start_full);
    if (first >= b.fault_end) return;
    for (int n = first; n < b.fault_end; n++)
      if (b.inst_end[n] && b.br_kind[n] != BR_NONE) faulted_branches++;
    b.fault_end = first;
  endfunction

  // Take a fault that the memory does not show, such as an injected L2 error, from the exception
  // micro-op that rename accepts, which the back-end model checks against the program oracle.
  function void note_fetch_faults();
    if (!vif.uop_ready) return;
    for (int i = 0; i < BUS_SLOTS; i++) begin
      uop_t uop;
      int idx;
      if (!vif.uop_valid[i]) continue;
      uop = vif.uop[i];
      if (!uop.exc_valid || !(uop.exc_cause inside {EXC_FETCH_ACCESS, EXC_FETCH_PAGE})) continue;
      idx = int'(uop.ftq_idx);
      if (!blocks[idx].valid) continue;
      if (!blocks[idx].fault_seen) fetch_faults++;
      blocks[idx].fault_seen = 1;
      if (int'(uop.offset) >= blocks[idx].fault_end) continue;
      for (int n = int'(uop.offset); n < blocks[idx].fault_end; n++)
        if (blocks[idx].inst_end[n] && blocks[idx].br_kind[n] != BR_NONE) faulted_branches++;
      blocks[idx].fault_end = int'(uop.offset);
    end
  endfunction

  // Take a fault that the L2 injects from the fetch response, which names the block. An error line
  // serves only the parts of the F2 block, and a later block on the line can wait behind an older
  // one in F2 until the line is freed, then miss again and get a good burst. The AXI port cannot
  // tell these cases apart.
  function void note_l2_errors(longint unsigned cycle);
    axi_r_t beat;
    bit [PADDR_W-1:0] line;

    // Label last cycle's burst by its registered event
    if (ar_last_valid) begin
      burst_prefetch[ar_last_id] = vif.events.prefetch_issued;
      burst_labelled[ar_last_id] = 1;
    end
    ar_last_valid = 0;

    // Follow each burst from its address to its last beat
    beat = vif.axi_r;
    if (vif.axi_r_valid && vif.axi_r_ready) begin
      if (beat.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR}) burst_error[beat.id] = 1;
      if (beat.last && !burst_discarded[beat.id]) begin
        line = burst_line[beat.id];
        if (!burst_labelled[beat.id])
          fail(cycle, $sformatf("last beat of id %0d before its fill event", beat.id));
        if (!burst_error[beat.id]) line_good_end[line] = cycle;
        else begin
          line_error_end[line] = cycle;
          if (!burst_prefetch[beat.id]) line_demand_error_end[line] = cycle;
        end
      end
      if (beat.last) burst_open[beat.id] = 0;
    end
    if (vif.axi_ar_valid && vif.axi_ar_ready) begin
      burst_line[vif.axi_ar.id] = {vif.axi_ar.addr[PADDR_W-1:6], 6'd0};
      burst_open[vif.axi_ar.id] = 1;
      burst_error[vif.axi_ar.id] = 0;
      burst_prefetch[vif.axi_ar.id] = 0;
      burst_labelled[vif.axi_ar.id] = 0;
      burst_discarded[vif.axi_ar.id] = 0;
      ar_last_valid = 1;
      ar_last_id = int'(vif.axi_ar.id);
    end

    // Discard the open bursts at a FENCE.I
    if (vif.redirect_valid && vif.redirect_ready && vif.redirect.cause == CAUSE_FENCE_I)
      foreach (burst_open[i]) if (burst_open[i]) burst_discarded[i] = 1;

    if (fetch_resp_taken) note_fetch_response(cycle, fetch_resp);
  endfunction

  // Note when F1 takes a block. Take it after the flush and the allocation of this cycle, because
  // a request that the flush drops belongs to a freed block, and F1 can take the block that P1
  // allocates in the same cycle.
  function void note_fetch_request(longint unsigned cycle);
    int idx;
    if (!fetch_req_taken) return;
    idx = int'(fetch_req.ftq_idx);
    if (blocks[idx].valid && blocks[idx].start == fetch_req.start) blocks[idx].f1_cycle = cycle;
  endfunction

  function void note_fetch_response(longint unsigned cycle, fetch_resp_t resp);
    int idx;
    int memory_fault;
    int split;
    idx = int'(resp.ftq_idx);
    if (!blocks[idx].valid || blocks[idx].start != resp.start) begin
      fail(cycle, $sformatf("fetch response idx %0d start %h, the model holds %0d %h", idx,
                            resp.start, blocks[idx].valid, blocks[idx].start));
      return;
    end

    // Skip an early micro-op cache hit, which carries no bytes and is used as its lines hold it
    if (!resp.parcels_valid) return;

    memory_fault = faults == null ? PARCELS : faults.first_fault(blocks[idx].start_full);
    split = (resp.start[5] && resp.start[4:1] != 0) ? PARCELS - int'(resp.start[4:1]) : PARCELS;
    check_l2_part(cycle, idx, 0, resp.fault_lo, memory_fault);
    if (split < PARCELS && !resp.fault_lo.valid)
      check_l2_part(cycle, idx, split, resp.fault_hi, memory_fault);
  endfunction

  // A part can meet an error line from the cycle before F1 takes its block, because a lookup also
  // takes the line from a Full or Last buffer
  function void check_l2_part(longint unsigned cycle, int idx, int part, fetch_fault_t fault,
                              int memory_fault);
    longint unsigned error_end;
    bit [63:0] address;
    bit [PADDR_W-1:0] pa;
    bit [PADDR_W-1:0] line;
    if (memory_fault <= part) return;
    address = blocks[idx].start_full;
    if (part > 0) address = {address[63:6], 6'd0} + 64'd64;
    if (!mem.to_pa(address, pa)) return;
    line = {pa[PADDR_W-1:6], 6'd0};

    // Fail a good part after a demand error on its line, unless a good burst of the line followed
    if (!fault.valid) begin
      if (!line_demand_error_end.exists(line)) return;
      error_end = line_demand_error_end[line];
      if (error_end + 1 >= blocks[idx].f1_cycle &&
          !(line_good_end.exists(line) && line_good_end[line] > error_end))
        fail(cycle, $sformatf("idx %0d start %h part %0d good after the error of line %h in %0d",
                              idx, blocks[idx].start, part, line, error_end));
      return;
    end

    // Take an access fault as an L2 error when an error burst on the line can have served the
    // part. Other faults come from the page tables and the address, as on the bus.
    if (fault.cause != EXC_FETCH_ACCESS || !line_error_end.exists(line)) return;
    if (line_error_end[line] + 1 < blocks[idx].f1_cycle) return;
    if (verbose)
      $display("pred_l2_error %0d idx %0d start %h line %h part %0d", cycle, idx,
               blocks[idx].start, line, part);
    l2_error_blocks++;
    blocks[idx].l2_fault = 1;
    if (part >= blocks[idx].fault_end) return;
    for (int k = part; k < blocks[idx].fault_end; k++)
      if (blocks[idx].inst_end[k] && blocks[idx].br_kind[k] != BR_NONE) faulted_branches++;
    blocks[idx].fault_end = part;
  endfunction

  // Record where a block from the micro-op cache ends on the bus. Take it while rename stalls as
  // well, because the correction of an early hit follows its first cycle on the bus.
  function void note_cached_ends(trace_t tr);
    for (int i = 0; i < BUS_SLOTS; i++) begin
      uop_t uop;
      int idx;
      if (!vif.uop_valid[i] || !tr.bus_cached[i]) continue;
      uop = vif.uop[i];
      idx = int'(uop.ftq_idx);
      if (!blocks[idx].valid) continue;
      blocks[idx].early_seen = 1;
      if (!uop.block_last || uop.exc_valid) continue;
      blocks[idx].early_end = int'(uop.offset);
      blocks[idx].early_taken = uop.pred_taken;
      blocks[idx].early_target = uop.pred_target;
    end
  endfunction

  // P1 waits exactly while every buffer entry is in flight. The state of a back-end or predecode
  // win is already repaired here, one cycle before the pipeline repairs it, so that cycle is skipped.
  function void check_ras_full(longint unsigned cycle, trace_t tr);
    bit full;
    bit late_repair;
    full = ras_full();
    late_repair = tr.redirect_valid && tr.redirect_src inside {RSRC_BACKEND, RSRC_PREDECODE};
    if (vif.events.ras_full) ras_full_cycles++;
    if (late_repair || tr.sweep_busy) return;
    if (vif.events.ras_full && !full)
      fail(cycle, $sformatf("ras_full with %0d of %0d buffer entries in flight",
                            ras_pushes_in_flight(), RAS_INFLIGHT));
    else if (!vif.events.ras_full && full)
      fail(cycle, $sformatf("no ras_full with all %0d buffer entries in flight", RAS_INFLIGHT));
  endfunction

  // Fetch block log

  static function automatic string direction_name(bit taken);
    if (taken) return "taken";
    return "not-taken";
  endfunction

  function automatic string describe_block(block_record_t b);
    string text;
    block_pred_t p;
    p = b.final_seen;
    text = $sformatf(" end %0d taken %0d target %h %s", p.end_offset, p.taken, p.target,
                     p.btb_src.name());
    for (int s = 0; s < SLOTS; s++) begin
      if (!listed_cond(p, s)) continue;
      text = {text, $sformatf(" | slot%0d @%0d %s by %s provider %s alt %s%s", s,
                              p.slots[s].offset, direction_name(p.slots[s].taken),
                              p.dir_src[s].name(), table_src(b.tage[s].provider).name(),
                              table_src(b.tage[s].alt).name(),
                              b.tage[s].alt_used ? " used" : "")};
    end
    return text;
  endfunction

  function void note_dump(longint unsigned cycle, block_record_t b);
    dump_entry_t entry;
    if (!b.valid) return;
    entry.cycle = cycle;
    entry.idx = b.idx;
    entry.pred = b.final_seen;
    for (int s = 0; s < SLOTS; s++) begin
      entry.provider[s] = table_src(b.tage[s].provider);
      entry.alt[s] = table_src(b.tage[s].alt);
      entry.alt_used[s] = b.tage[s].alt_used;
    end
    entry.it_provider = b.it_provider;
    dumps.push_back(entry);
  endfunction

  // Print each committed block with the allocation that its training reports
  function void print_dumps(longint unsigned cycle, trace_t tr);
    while (dumps.size() > 0 && dumps[0].cycle + 2 <= cycle) begin
      dump_entry_t entry;
      block_pred_t p;
      string text;
      entry = dumps.pop_front();
      p = entry.pred;
      text = $sformatf("[%0d] ftq block %0d start %h committed %0d end %0d taken %0d target %h %s",
                       cycle, entry.idx, p.start, entry.cycle, p.end_offset, p.taken, p.target,
                       p.btb_src.name());
      for (int s = 0; s < SLOTS; s++) begin
        if (!listed_cond(p, s)) continue;
        text = {text, $sformatf(" | slot%0d @%0d %s by %s provider %s alt %s%s", s,
                                p.slots[s].offset, direction_name(p.slots[s].taken),
                                p.dir_src[s].name(), entry.provider[s].name(),
                                entry.alt[s].name(), entry.alt_used[s] ? " used" : "")};
        if (entry.cycle + 2 == cycle && tr.train_tage_valid) begin
          if (tr.train_alloc[s] != 0) text = {text, $sformatf(" alloc T%0d", tr.train_alloc[s])};
          else if (tr.train_decay[s]) text = {text, " decay"};
        end
      end
      if (p.taken && p.tgt_src != TGT_BTB)
        text = {text, $sformatf(" | %s target by %s", taken_kind(p).name(), p.tgt_src.name())};
      if (entry.it_provider != ITT_NONE)
        text = {text, $sformatf(" provider %s", entry.it_provider == 0 ? "base" :
                                                $sformatf("I%0d", entry.it_provider))};
      if (entry.cycle + 2 == cycle && tr.train_it_valid && tr.train_it_alloc != 0)
        text = {text, $sformatf(" | ITTAGE alloc I%0d", tr.train_it_alloc)};
      if (entry.cycle + 2 == cycle && tr.ras_commit)
        text = {text, $sformatf(" | stack %s", tr.ras_commit_op == RAS_PUSH ? "push" :
                                              tr.ras_commit_op == RAS_POP ? "pop" : "swap")};
      if (entry.cycle + 2 == cycle && tr.u_reset) text = {text, " | useful reset"};
      $display("%s", text);
    end
  endfunction

  // One line per cycle of trace activity, for debugging a mismatch
  function void print_trace(longint unsigned cycle, trace_t tr);
    string text;
    text = "";
    if (tr.alloc_valid)
      text = {text, $sformatf(" alloc %0d %h end %0d t%0d %h %s head %0d", tr.alloc_idx,
                              tr.alloc_pred.start, tr.alloc_pred.end_offset, tr.alloc_pred.taken,
                              tr.alloc_pred.target, tr.alloc_pred.btb_src.name(),
                              tr.alloc_hist.head)};
    if (tr.final_valid)
      text = {text, $sformatf(" final %0d %h end %0d t%0d %h %s %s/%s", tr.final_idx,
                              tr.final_pred.start, tr.final_pred.end_offset, tr.final_pred.taken,
                              tr.final_pred.target, tr.final_pred.btb_src.name(),
                              tr.final_pred.dir_src[0].name(), tr.final_pred.dir_src[1].name())};
    if (tr.redirect_valid)
      text = {text, $sformatf(" redirect %s %0d %h", tr.redirect_src.name(), tr.redirect_idx,
                              tr.redirect_target)};
    if (tr.train_valid) text = {text, $sformatf(" train %0d", tr.train_idx)};
    if (tr.train_tage_valid)
      text = {text, $sformatf(" tage alloc %0d/%0d decay %b", tr.train_alloc[0],
                              tr.train_alloc[1], tr.train_decay)};
    if (tr.u_reset) text = {text, " u_reset"};
    if (vif.events.ftq_full) text = {text, " ftq_full"};
    if (text != "") $display("pred_trace %0d head %0d%s", cycle, tr.head, text);
  endfunction

  function void report();
    $display("pred_model: %0d blocks predicted, %0d final, %0d committed, %0d P2 overrides (%0d dropped), %0d errors",
             blocks_predicted, blocks_final, blocks_committed, overrides_p2, overrides_dropped,
             errors);
    $display("pred_model: history repairs: %0d back-end, %0d predecode, %0d P2, %0d P3, %0d P4",
             repairs[RSRC_BACKEND], repairs[RSRC_PREDECODE], repairs[RSRC_P2], repairs[RSRC_P3],
             repairs[RSRC_P4]);
    $display("pred_model: %0d TAGE updates, allocations T1..T8 %0d %0d %0d %0d %0d %0d %0d %0d, %0d decays, %0d useful resets",
             tage_updates, tage_allocs[0], tage_allocs[1], tage_allocs[2], tage_allocs[3],
             tage_allocs[4], tage_allocs[5], tage_allocs[6], tage_allocs[7], tage_decays,
             useful_resets);
    $display("pred_model: nonzero useful counters cleared at training: %0d by the block epoch, %0d by a stale forwarded write",
             epoch_u_cleared, stale_u_cleared);
    $display("pred_model: allocations placed by the reset rules: %0d by the block epoch, %0d by a stale forwarded write",
             epoch_allocs, stale_allocs);
    $display("pred_model: %0d P3 overrides (%0d dropped, %0d right after the block's own P2 override), %0d P2 overrides lost to a P3 override",
             overrides_p3, overrides_p3_dropped, overrides_p3_after_p2, overrides_p2_lost);
    $display("pred_model: return stack %0d pushes, %0d pops, %0d swaps, %0d pops of an empty stack, %0d cycles full",
             ras_pushes, ras_pops, ras_swaps, ras_empty_pops, ras_full_cycles);
    $display("pred_model: %0d ITTAGE updates, allocations I1..I6 %0d %0d %0d %0d %0d %0d, %0d decays, %0d region writes",
             itt_updates, itt_allocs[1], itt_allocs[2], itt_allocs[3], itt_allocs[4],
             itt_allocs[5], itt_allocs[6], itt_decays, region_replacements);
    $display("pred_model: %0d ITTAGE updates whose provider the region table alone would judge otherwise",
             itt_region_aliases);
    $display("pred_model: P3 overrides by cause: %0d ITTAGE, %0d corrector, %0d loop predictor",
             overrides_p3_by_cause[COST_P3_ITTAGE], overrides_p3_by_cause[COST_P3_SC],
             overrides_p3_by_cause[COST_P3_LOOP]);
    $display("pred_model: %0d P4 overrides (%0d dropped), %0d blocks final from the L2 BTB, %0d P4 slots with the loop predictor's P3 direction",
             overrides_p4, overrides_p4_dropped, l2_finals, p4_loop_slots);
    $display("pred_model: %0d corrector updates, %0d theta changes, theta %0d, TC %0d",
             sc_updates, sc_theta_changes, theta_train, tc_train);
    $display("pred_model: %0d loop decisions, %0d loop allocations, %0d age decays, %0d entries dropped after failed runs, %0d tracker allocations",
             loop_decisions, loop_allocs, loop_ages, loop_drops, tracker_allocs);
    $display("pred_model: %0d loop entry updates of a branch in no slot (%0d not taken, %0d taken behind a trained slot 1), %0d first learned runs kept their age, %0d entries confirmed",
             loop_unlisted, loop_not_taken_no_slot, loop_taken_after_slot1, loop_first_runs,
             loop_confirmed);
    $display("pred_model: %0d L2 writes, %0d lost L2 reads, %0d update requests (%0d dropped, %0d found the entry in place), %0d blocks checked against an accepted update",
             l2_writes, l2_lost, l2_requests, l2_dropped, l2_unchanged, l2_forwarded);
    $display("pred_model: %0d L2 window entries marked by a replacement, %0d requests that found their update marked, %0d of those blocks hit the L2 again, %0d lost reads without an L1 hit",
             l2_window_marks, l2_replaced_found, l2_rewrite_hits, l2_lost_missed_l1);
    $display("pred_model: %0d second slots merged from the old entry, %0d L2 requests saved by the ITTAGE target mask",
             slots_merged, ittage_targets_masked);
    $display("pred_model: %0d early hits corrected at the end of their lines", early_corrections);
    $display("pred_model: %0d blocks with a fetch fault on the bus, %0d blocks served an L2 error, %0d branches dropped behind fetch faults",
             fetch_faults, l2_error_blocks, faulted_branches);
    $display("pred_model: %0d instructions committed", insts_committed);
  endfunction

  // Mispredicts per thousand committed instructions, by the table that gave each direction
  function void print_mpki();
    longint unsigned tage_branches, tage_wrong;
    $display("stats: MPKI by predictor over %0d committed instructions", insts_committed);
    for (int s = 0; s < 5; s++) begin
      btb_src_e src;
      src = btb_src_e'(s);
      if (mispredicts_by_src[s] != 0)
        $display("stats:   end or target by %s %0d wrong, %6.2f MPKI", src.name(),
                 mispredicts_by_src[s], mpki(mispredicts_by_src[s]));
    end
    $display("stats:   return targets %0d of %0d wrong, %6.2f MPKI (from the stack %0d, from the BTB %0d)",
             returns_wrong[TGT_RAS] + returns_wrong[TGT_BTB], returns_committed,
             mpki(returns_wrong[TGT_RAS] + returns_wrong[TGT_BTB]), returns_wrong[TGT_RAS],
             returns_wrong[TGT_BTB]);
    $display("stats:   indirect targets %0d of %0d wrong, %6.2f MPKI (from ITTAGE %0d, from the BTB %0d)",
             indirects_wrong[TGT_ITTAGE] + indirects_wrong[TGT_BTB], indirects_committed,
             mpki(indirects_wrong[TGT_ITTAGE] + indirects_wrong[TGT_BTB]),
             indirects_wrong[TGT_ITTAGE], indirects_wrong[TGT_BTB]);
    $display("stats:     ITTAGE targets %0d of %0d wrong with the last update of their start seen at P1, %0d of %0d with it not yet seen, %0d wrong from an entry that another start wrote",
             itt_timed_wrong[0], itt_timed[0], itt_timed_wrong[1], itt_timed[1],
             itt_aliased_wrong);
    if (targets_wrong_other != 0)
      $display("stats:   other targets %0d wrong, %6.2f MPKI", targets_wrong_other,
               mpki(targets_wrong_other));
    $display("stats:   direction by bimodal T0  %6d of %6d wrong, %6.2f MPKI",
             mispredicts_by_dir[DIR_BASE], branches_by_dir[DIR_BASE],
             mpki(mispredicts_by_dir[DIR_BASE]));
    tage_branches = 0;
    tage_wrong = 0;
    for (int d = DIR_T1; d <= DIR_T8; d++) begin
      tage_branches += branches_by_dir[d];
      tage_wrong += mispredicts_by_dir[d];
    end
    $display("stats:   direction by TAGE T1..T8 %6d of %6d wrong, %6.2f MPKI", tage_wrong,
             tage_branches, mpki(tage_wrong));
    for (int d = DIR_T1; d <= DIR_T8; d++)
      if (branches_by_dir[d] != 0)
        $display("stats:     T%0d %6d of %6d wrong, %6.2f MPKI", d - DIR_T1 + 1,
                 mispredicts_by_dir[d], branches_by_dir[d], mpki(mispredicts_by_dir[d]));
    $display("stats:   direction by corrector %6d of %6d wrong, %6.2f MPKI",
             mispredicts_by_dir[DIR_SC], branches_by_dir[DIR_SC], mpki(mispredicts_by_dir[DIR_SC]));
    $display("stats:   direction by loop      %6d of %6d wrong, %6.2f MPKI",
             mispredicts_by_dir[DIR_LOOP], branches_by_dir[DIR_LOOP],
             mpki(mispredicts_by_dir[DIR_LOOP]));
    $display("stats:   end or target by L2 BTB %5d wrong, %6.2f MPKI (%0d blocks final from it)",
             mispredicts_by_src[SRC_L2] + l2_targets_wrong,
             mpki(mispredicts_by_src[SRC_L2] + l2_targets_wrong), l2_finals);
    if (branches_by_dir[DIR_L0] != 0)
      $display("stats:   direction by DIR_L0 %0d of %6d wrong, %6.2f MPKI",
               mispredicts_by_dir[DIR_L0], branches_by_dir[DIR_L0], mpki(mispredicts_by_dir[DIR_L0]));
  endfunction

  function real mpki(longint unsigned count);
    if (insts_committed == 0) return 0.0;
    return 1000.0 * real'(count) / real'(insts_committed);
  endfunction

endclass
