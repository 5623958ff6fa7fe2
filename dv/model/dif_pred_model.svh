// Predictor reference model

class dif_pred_model;

  virtual dif_ifu_if vif;
  dif_mem_pkg::dif_mem_image mem;

  int errors;
  int max_messages = 40;
  int messages;
  bit verbose;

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

  // Writes waiting to become visible to P1
  pending_write_t pending[$];

  // Last writes of training, newest last
  l1_forward_t l1_forward[$];
  t0_forward_t t0_forward[$];

  // Blocks by FTQ index, and the blocks in P2 and P3
  block_record_t blocks[FTQ_ENTRIES];
  bit  in_p2, in_p3;
  int  p2_idx, p3_idx;

  // Expected start of the next block
  bit               next_known;
  bit [VADDR_W-1:0] next_start;
  block_record_t    last_block;
  bit               have_last;

  // Statistics
  longint unsigned blocks_predicted;
  longint unsigned blocks_final;
  longint unsigned blocks_committed;
  longint unsigned insts_committed;
  longint unsigned overrides_p2;
  longint unsigned mispredicts_by_src[5];
  longint unsigned mispredicts_by_dir[13];
  longint unsigned branches_by_dir[13];

  function new(virtual dif_ifu_if bus, dif_mem_pkg::dif_mem_image image);
    vif = bus;
    mem = image;
    errors = 0;
    messages = 0;
    verbose = $test$plusargs("PRED_TRACE");
    clear_stats();
    reset_state();
  endfunction

  function void clear_stats();
    blocks_predicted = 0;
    blocks_final = 0;
    blocks_committed = 0;
    insts_committed = 0;
    overrides_p2 = 0;
    foreach (mispredicts_by_src[i]) mispredicts_by_src[i] = 0;
    foreach (mispredicts_by_dir[i]) mispredicts_by_dir[i] = 0;
    foreach (branches_by_dir[i]) branches_by_dir[i] = 0;
  endfunction

  function void reset_state();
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
    pending.delete();
    l1_forward.delete();
    t0_forward.delete();
    foreach (blocks[i]) blocks[i].valid = 0;
    in_p2 = 0;
    in_p3 = 0;
    next_known = 0;
    have_last = 0;
  endfunction

  function void fail(longint unsigned cycle, string text);
    errors++;
    if (messages < max_messages) $error("pred_model cycle %0d: %s", cycle, text);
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
                                                   btb_src_e src, dir_src_e cond_src);
    block_pred_t p;
    p = '0;
    p.start = start;
    p.btb_src = has_entry ? src : SRC_NONE;
    p.tgt_src = TGT_BTB;
    p.end_offset = OFFSET_W'(PARCELS - 1);
    p.taken = 0;
    p.target = start + VADDR_W'(BLOCK_BYTES);
    if (!has_entry) return p;

    // Fill the slots
    for (int i = 0; i < SLOTS; i++) begin
      p.slots[i].valid = entry.slots[i].valid;
      p.slots[i].kind = entry.slots[i].kind;
      p.slots[i].offset = entry.slots[i].offset;
      p.slots[i].rvc = entry.slots[i].rvc;
      p.slots[i].taken = 0;
      p.dir_src[i] = DIR_NONE;
      if (entry.slots[i].valid) begin
        if (entry.slots[i].kind == BR_COND) begin
          p.slots[i].taken = dirs[i];
          p.dir_src[i] = cond_src;
        end else begin
          p.slots[i].taken = 1;
        end
      end
    end

    // End at the first taken slot, else at the entry's end
    p.end_offset = entry.end_offset;
    p.target = start + {{(VADDR_W - OFFSET_W - 1) {1'b0}}, entry.end_offset, 1'b0} + VADDR_W'(2);
    for (int i = 0; i < SLOTS; i++) begin
      if (p.slots[i].valid && p.slots[i].taken) begin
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

  static function automatic bit pred_differs(block_pred_t a, block_pred_t b);
    return a.end_offset != b.end_offset || a.taken != b.taken || a.target != b.target;
  endfunction

  // Instruction boundaries and branches of one block

  function automatic bit [63:0] full_address(bit [VADDR_W-1:0] vaddr);
    if (mem.translating()) return {{(XLEN - VADDR_W) {vaddr[VADDR_W-1]}}, vaddr};
    return {{(XLEN - VADDR_W) {1'b0}}, vaddr};
  endfunction

  function automatic void scan_block(ref block_record_t b);
    bit [PARCEL_W-1:0] parcel[PARCELS];
    int i;
    for (int n = 0; n < PARCELS; n++)
      parcel[n] = mem.read_parcel(full_address(b.start + VADDR_W'(2 * n)));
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
      low = mem.read_parcel(full_address(b.start - VADDR_W'(2)));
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

    // Find the first error in parcel order
    for (int e = 0; e <= final_end; e++) begin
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
        for (int n = e + 1; n < PARCELS; n++) begin
          if (p.taken && n > final_end && final_end > e) return final_end;
          if (b.inst_end[n] && b.br_kind[n] inside {BR_JUMP, BR_CALL}) return n;
        end
        if (p.taken && final_end > e) return final_end;
        return PARCELS - 1;
      end
    end

    // A wrong target keeps the end
    return final_end;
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
  endfunction

  // P1 of a block: the L0 result, and the P2 result read in the same cycle
  function void on_alloc(longint unsigned cycle, trace_t tr);
    block_record_t b;
    int l0_hit_idx, l1_way;
    bit l0_hit, l1_hit;
    model_entry_t entry;
    bit [SLOTS-1:0] dirs;
    string text;
    int row;

    blocks_predicted++;
    if (next_known && tr.alloc_pred.start != next_start)
      fail(cycle, $sformatf("alloc idx %0d start %h, expected %h", tr.alloc_idx,
                            tr.alloc_pred.start, next_start));

    b = empty_record();
    b.valid = 1;
    b.idx = int'(tr.alloc_idx);
    b.start = tr.alloc_pred.start;
    b.p1_cycle = cycle;
    b.carry_in = carries_in(b.start);

    // P1 from the L0 hints
    l0_hit = l0_lookup(b.start, l0_hit_idx);
    b.l0_hit = l0_hit;
    if (l0_hit) begin
      b.l0_entry = l0_pred[l0_hit_idx].entry;
      dirs = l0_pred[l0_hit_idx].hint;
    end else begin
      dirs = '0;
    end
    b.p1 = make_pred(b.start, l0_hit, b.l0_entry, dirs, SRC_L0, DIR_L0);

    // P2 from the L1 and T0
    l1_hit = l1_lookup(b.start, l1_way);
    b.l1_hit = l1_hit;
    b.l1_way = l1_hit ? l1_way : 0;
    if (l1_hit) b.l1_entry = l1_pred[l1_set(b.start)][l1_way].entry;
    row = t0_row(b.start);
    b.t0_ctr[0] = t0_pred[row][0];
    b.t0_ctr[1] = t0_pred[row][1];
    dirs = {b.t0_ctr[1][1], b.t0_ctr[0][1]};
    if (l1_hit) begin
      b.used_entry = b.l1_entry;
      b.p2 = make_pred(b.start, 1, b.l1_entry, dirs, SRC_L1, DIR_BASE);
    end else if (l0_hit) begin
      b.used_entry = b.l0_entry;
      b.p2 = make_pred(b.start, 1, b.l0_entry, dirs, SRC_L0, DIR_BASE);
    end else begin
      b.used_entry = '0;
      b.p2 = make_pred(b.start, 0, b.l0_entry, dirs, SRC_NONE, DIR_BASE);
    end

    text = diff_pred(b.p1, tr.alloc_pred);
    if (text != "")
      fail(cycle, $sformatf("alloc idx %0d start %h (expected/seen):%s", b.idx, b.start, text));

    scan_block(b);
    blocks[b.idx] = b;
    last_block = b;
    have_last = 1;
    next_start = b.p1.target;
    next_known = 1;
  endfunction

  // Check the P2 override decision of the block now in P2
  function void check_p2(longint unsigned cycle, trace_t tr);
    block_record_t b;
    bit differs;
    if (!in_p2) return;
    b = blocks[p2_idx];
    differs = pred_differs(b.p1, b.p2);
    in_p3 = 0;
    if (tr.redirect_valid && tr.redirect_src == RSRC_P2) begin
      if (int'(tr.redirect_idx) != b.idx)
        fail(cycle, $sformatf("P2 override names idx %0d, block in P2 is idx %0d start %h",
                              tr.redirect_idx, b.idx, b.start));
      else if (!differs)
        fail(cycle, $sformatf("P2 override of idx %0d start %h where P1 and P2 agree",
                              b.idx, b.start));
      else if (tr.redirect_target != b.p2.target)
        fail(cycle, $sformatf("P2 override of idx %0d start %h target %h, expected %h",
                              b.idx, b.start, tr.redirect_target, b.p2.target));
      overrides_p2++;
      in_p3 = 1;
      p3_idx = b.idx;
    end else if (tr.redirect_valid) begin
      // An older redirect wins and flushes this block
      if (ftq_age(FTQ_IDX_W'(b.idx), tr.head) <= ftq_age(tr.redirect_idx, tr.head)) begin
        in_p3 = 1;
        p3_idx = b.idx;

        // On a tie the back-end and predecode redirects win over the override
        if (differs && int'(tr.redirect_idx) != b.idx)
          fail(cycle, $sformatf("P2 override of idx %0d start %h lost to a younger redirect",
                                b.idx, b.start));
      end
    end else begin
      if (differs)
        fail(cycle, $sformatf("missing P2 override of idx %0d start %h (P1 end %0d taken %0d %h, P2 end %0d taken %0d %h)",
                              b.idx, b.start, b.p1.end_offset, b.p1.taken, b.p1.target,
                              b.p2.end_offset, b.p2.taken, b.p2.target));
      in_p3 = 1;
      p3_idx = b.idx;
    end
    in_p2 = 0;
  endfunction

  // Compare the final prediction of the block now in P3
  function void check_final(longint unsigned cycle, trace_t tr, bit expect_final, int idx);
    string text;
    if (!expect_final) begin
      if (tr.final_valid)
        fail(cycle, $sformatf("final idx %0d start %h without a block in P3", tr.final_idx,
                              tr.final_pred.start));
      return;
    end
    if (!tr.final_valid) begin
      // A block that an older redirect flushes in its P3 cycle may go unreported
      if (!(tr.redirect_valid &&
            ftq_age(FTQ_IDX_W'(idx), tr.head) > ftq_age(tr.redirect_idx, tr.head)))
        fail(cycle, $sformatf("no final prediction for idx %0d start %h", idx, blocks[idx].start));
      return;
    end
    if (int'(tr.final_idx) != idx) begin
      fail(cycle, $sformatf("final idx %0d, expected idx %0d start %h", tr.final_idx, idx,
                            blocks[idx].start));
      return;
    end
    blocks_final++;
    blocks[idx].final_seen = tr.final_pred;
    blocks[idx].final_got = 1;
    text = diff_pred(blocks[idx].p2, tr.final_pred);
    if (text != "")
      fail(cycle, $sformatf("final idx %0d start %h (expected/seen):%s", idx, blocks[idx].start,
                            text));
  endfunction

  // Winner of redirect arbitration
  function void on_redirect(longint unsigned cycle, trace_t tr);
    next_start = tr.redirect_target;
    next_known = 1;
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
    if (blocks[tr.redirect_idx].valid) begin
      if (tr.redirect_src == RSRC_BACKEND) rewrite_backend(int'(tr.redirect_idx));
      last_block = blocks[tr.redirect_idx];
      have_last = blocks[tr.redirect_idx].valid;
    end else begin
      have_last = 0;
    end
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
    int branch_offsets[$];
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
    if (!b.valid) begin
      fail(cycle, $sformatf("commit of idx %0d, which the model does not hold", c.ftq_idx));
      return;
    end
    blocks[c.ftq_idx].valid = 0;
    blocks_committed++;
    insts_committed += $countones(c.committed);
    if (c.committed == '0) return;

    // Highest committed parcel
    last_parcel = 0;
    for (int n = 0; n < PARCELS; n++) if (c.committed[n]) last_parcel = n;

    count_mispredicts(b, c, last_parcel);

    // Branches that predecode finds up to the last committed parcel
    for (int n = 0; n <= last_parcel; n++)
      if (b.inst_end[n] && b.br_kind[n] != BR_NONE) branch_offsets.push_back(n);
    if (branch_offsets.size() == 0) return;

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

    // Build the new entry
    new_entry = '0;
    for (int i = 0; i < SLOTS && i < branch_offsets.size(); i++) begin
      int o;
      o = branch_offsets[i];
      if (i > 0 && new_entry.slots[0].kind != BR_COND) break;
      new_entry.slots[i].valid = 1;
      new_entry.slots[i].kind = b.br_kind[o];
      new_entry.slots[i].offset = OFFSET_W'(o);
      new_entry.slots[i].rvc = b.br_rvc[o];
      if (c.taken[o]) new_entry.slots[i].target = c.target;
      else if (b.br_kind[o] inside {BR_COND, BR_JUMP, BR_CALL})
        new_entry.slots[i].target = b.br_target[o];
      else if (old_entry.slots[i].valid && old_entry.slots[i].offset == OFFSET_W'(o))
        new_entry.slots[i].target = old_entry.slots[i].target;
      else new_entry.slots[i].target = '0;
    end

    // End at slot 1 when predecode recorded any branch after it, committed or not
    new_entry.end_offset = OFFSET_W'(PARCELS - 1);
    if (new_entry.slots[SLOTS-1].valid) begin
      int pd_end;
      pd_end = predecode_end(b);
      for (int n = int'(new_entry.slots[SLOTS-1].offset) + 1; n <= pd_end; n++) begin
        if (b.inst_end[n] && b.br_kind[n] != BR_NONE) begin
          new_entry.end_offset = new_entry.slots[SLOTS-1].offset;
          break;
        end
      end
    end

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
      if (!(new_entry.slots[i].valid && new_entry.slots[i].kind == BR_COND)) continue;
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

  // Outcome of the committed block against its final prediction
  function void count_mispredicts(block_record_t b, commit_t c, int last_parcel);
    bit actual_taken;
    block_pred_t p;
    if (!b.final_got) return;
    p = b.final_seen;
    actual_taken = c.taken != '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (p.slots[i].valid && p.slots[i].kind == BR_COND && int'(p.slots[i].offset) <= last_parcel &&
          c.committed[p.slots[i].offset]) begin
        branches_by_dir[p.dir_src[i]]++;
        if (p.slots[i].taken != c.taken[p.slots[i].offset]) mispredicts_by_dir[p.dir_src[i]]++;
      end
    end
    if (actual_taken != p.taken || (actual_taken && p.target != c.target) ||
        (actual_taken && p.end_offset != OFFSET_W'(last_parcel)))
      mispredicts_by_src[p.btb_src]++;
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
    bit expect_final;
    int final_idx;

    if (!vif.rst_n) begin
      reset_state();
      return;
    end
    cycle = vif.cycle;
    tr = vif.trace;
    apply_pending(cycle);
    if (verbose) print_trace(cycle, tr);

    // P3 final of the block that passed P2 last cycle
    expect_final = in_p3;
    final_idx = p3_idx;
    check_final(cycle, tr, expect_final, final_idx);
    in_p3 = 0;

    // P2 override decision
    check_p2(cycle, tr);

    // New block in P1 moves to P2 unless a redirect wins now
    if (tr.alloc_valid) begin
      on_alloc(cycle, tr);
      if (!tr.redirect_valid) begin
        in_p2 = 1;
        p2_idx = int'(tr.alloc_idx);
      end
    end

    if (tr.redirect_valid) on_redirect(cycle, tr);

    // Training sees the commit in the cycle it is taken
    if (tr.train_valid != vif.commit_valid)
      fail(cycle, $sformatf("train_valid %0d with commit_valid %0d", tr.train_valid,
                            vif.commit_valid));
    else if (tr.train_valid && tr.train_idx != vif.commit.ftq_idx)
      fail(cycle, $sformatf("train_idx %0d, commit names idx %0d", tr.train_idx,
                            vif.commit.ftq_idx));
    if (vif.commit_valid) on_commit(cycle, vif.commit);
  endfunction

  // One line per cycle of trace activity, for debugging a mismatch
  function void print_trace(longint unsigned cycle, trace_t tr);
    string text;
    text = "";
    if (tr.alloc_valid)
      text = {text, $sformatf(" alloc %0d %h end %0d t%0d %h %s", tr.alloc_idx,
                              tr.alloc_pred.start, tr.alloc_pred.end_offset, tr.alloc_pred.taken,
                              tr.alloc_pred.target, tr.alloc_pred.btb_src.name())};
    if (tr.final_valid)
      text = {text, $sformatf(" final %0d %h end %0d t%0d %h %s", tr.final_idx,
                              tr.final_pred.start, tr.final_pred.end_offset, tr.final_pred.taken,
                              tr.final_pred.target, tr.final_pred.btb_src.name())};
    if (tr.redirect_valid)
      text = {text, $sformatf(" redirect %s %0d %h", tr.redirect_src.name(), tr.redirect_idx,
                              tr.redirect_target)};
    if (tr.train_valid) text = {text, $sformatf(" train %0d", tr.train_idx)};
    if (vif.events.ftq_full) text = {text, " ftq_full"};
    if (text != "") $display("pred_trace %0d head %0d%s", cycle, tr.head, text);
  endfunction

  function void report();
    $display("pred_model: %0d blocks predicted, %0d final, %0d committed, %0d P2 overrides, %0d errors",
             blocks_predicted, blocks_final, blocks_committed, overrides_p2, errors);
    $display("pred_model: %0d instructions committed", insts_committed);
    for (int s = 0; s < 5; s++) begin
      btb_src_e src;
      src = btb_src_e'(s);
      if (mispredicts_by_src[s] != 0)
        $display("pred_model: target mispredicts by %s %0d (%.2f MPKI)", src.name(),
                 mispredicts_by_src[s], mpki(mispredicts_by_src[s]));
    end
    for (int d = 0; d < 13; d++) begin
      dir_src_e src;
      src = dir_src_e'(d);
      if (branches_by_dir[d] != 0)
        $display("pred_model: direction by %s %0d of %0d wrong (%.2f MPKI)", src.name(),
                 mispredicts_by_dir[d], branches_by_dir[d], mpki(mispredicts_by_dir[d]));
    end
  endfunction

  function real mpki(longint unsigned count);
    if (insts_committed == 0) return 0.0;
    return 1000.0 * real'(count) / real'(insts_committed);
  endfunction

endclass
