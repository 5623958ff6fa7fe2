// Program generator and control-flow oracle

class dif_program extends dif_fault_map;

  localparam bit [63:0] MAIN_BASE = 64'h0000_0000_0058_0000;
  localparam bit [63:0] FUNC_BASE = 64'h0000_0000_0060_0000;
  localparam bit [63:0] PROBE_BASE = 64'h0000_0000_0090_0000;
  localparam bit [63:0] FAR_BASE = 64'h0000_0000_4000_0000;
  localparam bit [63:0] HUGE_BASE = 64'h0000_0080_0000_0000;
  localparam int MAIN_PAGES = 128;
  localparam int PROBE_PAGES = 16;
  localparam bit [63:0] FAULT_LINE_PAGE = PROBE_BASE + 64'h9000;
  localparam int FAULT_PAGE_SITES = 3;
  localparam int FAULT_LINE_SITES = 32;
  localparam bit [63:0] L2_ERROR_PAGE = PROBE_BASE + 64'hc000;
  localparam int L2_ERROR_SITES = 32;
  localparam int DECAY_SOURCES = 2;
  localparam int DECAY_PAIR_GAP = 10;
  localparam int DECAY_COPY_GAP = 600;
  localparam int ITT_FILLER_BITS = 30;
  localparam bit [63:0] REGION_BASE = 64'h0000_0001_0000_0000;
  localparam bit [63:0] REGION_BYTES = 64'h0000_0000_0010_0000;
  localparam int TARGET_REGIONS = 24;
  localparam bit [63:0] PAIR_BASE = 64'h0000_0000_0064_0000;
  localparam bit [63:0] PAIR_PARTNER = 64'h0000_0000_0000_2002;
  localparam int PAIR_STATIONS = 120;
  localparam bit [63:0] FLOOD_BASE = 64'h0000_0000_0066_0000;
  localparam int FLOOD_AREAS = 32;
  localparam int FLOOD_BLOCKS = 6;
  localparam bit [63:0] SHARED_BASE = 64'h0000_0000_0070_0000;
  localparam bit [63:0] SHARED_PARTNER = 64'h0000_0000_0800_0802;
  localparam bit [63:0] SHARED_STRIDE = 64'h0000_0000_0000_2000;
  localparam int SHARED_BLOCKS = 9;
  localparam bit [63:0] STALE_BASE = 64'h0000_0000_0074_0000;
  localparam bit [63:0] STALE_STRIDE = 64'h0000_0000_0000_2000;
  localparam int STALE_BLOCKS = 9;

  typedef enum int {
    FIX_B,
    FIX_CB,
    FIX_JAL,
    FIX_CJ
  } fix_form_e;

  typedef struct {
    bit [63:0] pc;
    int        label;
    fix_form_e form;
  } fixup_t;

  dif_cfg cfg;
  dif_mem_image mem;

  bit [63:0] start_pc;
  bit [63:0] cursor;
  bit [PADDR_W-1:0] next_free_page;

  // Rules and side tables keyed by instruction address
  cond_rule_t cond_rules[bit [63:0]];
  indirect_rule_t indirect_rules[bit [63:0]];
  int indirect_labels[bit [63:0]][$];
  bit [63:0] resume_after[bit [63:0]];
  bit [63:0] pending_resume;
  bit resume_armed;
  patch_t patches[$];
  int fence_patch[bit [63:0]];
  bit bad_lines[bit [PADDR_W-1:0]];
  bit l2_error_lines[bit [PADDR_W-1:0]];

  // Labels and forward references
  bit [63:0] labels[int];
  int label_count;
  fixup_t fixups[$];
  int function_labels[$];
  bit [63:0] far_functions[$];

  // Copied branches and the tables that their distance needs
  bit [63:0] copy_pcs[$];
  int copy_tables[$];
  int chain_length;

  // Indirect jumps whose target follows branch outcomes, and the ITTAGE table of each copy
  bit correlated_sites[bit [63:0]];
  bit [63:0] itt_copy_pcs[$];
  int itt_copy_tables[$];

  // Back edges of the nested loops, biased branches with their bias, and the blocks of the
  // wide chains
  bit loop_sites[bit [63:0]];
  int biased_sites[bit [63:0]];
  int wide_blocks;
  int next_pair;
  int next_flood;
  int loop_fences;
  int next_fault_site;
  int next_l2_error_site;
  bit stale_placed;

  // Code placed in the 1 MiB regions of the region-table test
  bit [63:0] region_cursor[TARGET_REGIONS];
  int next_region;

  // Oracle state
  bit [63:0] pc;
  bit last_outcome[bit [63:0]];
  bit [63:0] return_stack[$];
  int ras_depth;
  int cond_count[bit [63:0]];
  int loop_iteration[bit [63:0]];
  int loop_trip[bit [63:0]];
  int loop_entries[bit [63:0]];
  int indirect_count[bit [63:0]];
  bit have_peek;
  path_entry_t peeked;

  // Replayed path
  bit replay;
  bit [63:0] replay_pc[$];
  bit [31:0] replay_raw[$];
  int replay_index;

  function new(dif_cfg cfg, dif_mem_image mem);
    this.cfg = cfg;
    this.mem = mem;
    next_free_page = 56'h00_0100_0000_0000 >> 12;
  endfunction

  static function bit [31:0] mix(bit [63:0] a, bit [31:0] b);
    bit [63:0] h;
    h = a ^ (64'(b) * 64'h9e37_79b9_7f4a_7c15);
    h = (h ^ (h >> 29)) * 64'hbf58_476d_1ce4_e5b9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  // Code memory access through the test's mapping
  function bit [PADDR_W-1:0] code_pa(bit [63:0] va);
    leaf_t leaf;
    bit [63:0] mask;
    if (mem.find_leaf(va, 1'b1, leaf)) begin
      mask = (64'd1 << (12 + 9 * leaf.level)) - 1;
      return leaf.pbase | va[PADDR_W-1:0] & mask[PADDR_W-1:0];
    end
    return va[PADDR_W-1:0];
  endfunction

  function void put16(bit [63:0] va, bit [15:0] parcel);
    mem.write_parcel_pa(code_pa(va), parcel);
  endfunction

  function void put32(bit [63:0] va, bit [31:0] word);
    put16(va, word[15:0]);
    put16(va + 2, word[31:16]);
  endfunction

  function bit [15:0] get16(bit [63:0] va);
    return mem.read_parcel_pa(code_pa(va));
  endfunction

  function void emit16(bit [15:0] parcel);
    put16(cursor, parcel);
    cursor += 2;
  endfunction

  function void emit32(bit [31:0] word);
    put32(cursor, word);
    cursor += 4;
  endfunction

  function void emit_plain();
    if ($urandom_range(0, 99) < cfg.rvc_percent) emit16(dif_isa::random_plain16());
    else emit32(dif_isa::random_plain32());
  endfunction

  function void emit_plains(int count);
    repeat (count) emit_plain();
  endfunction

  function int new_label();
    label_count++;
    return label_count;
  endfunction

  function void place(int label);
    labels[label] = cursor;
  endfunction

  function void emit_ref(int label, fix_form_e form, bit [31:0] base);
    fixup_t fix;
    fix.pc = cursor;
    fix.label = label;
    fix.form = form;
    fixups.push_back(fix);
    if (form == FIX_CB || form == FIX_CJ) emit16(base[15:0]);
    else emit32(base);
  endfunction

  // Direction rules
  function cond_rule_t random_cond_rule();
    cond_rule_t rule;
    rule.pattern = $urandom;
    rule.period = $urandom_range(1, 12);
    rule.bias = $urandom_range(0, 100);
    rule.trip_min = 1;
    rule.trip_max = 1;
    rule.depth = 0;
    case ($urandom_range(0, 5))
      0: rule.rule = DIR_ALWAYS;
      1: rule.rule = DIR_NEVER;
      2, 3: rule.rule = DIR_PATTERN;
      default: rule.rule = DIR_BIAS;
    endcase
    if ($urandom_range(0, 99) < cfg.random_cond_percent) begin
      rule.rule = DIR_BIAS;
      rule.bias = 50;
    end
    return rule;
  endfunction

  function void emit_cond_forward(int label, cond_rule_t rule, bit short_form);
    bit [2:0] funct3;
    cond_rules[cursor] = rule;
    if (short_form && $urandom_range(0, 1)) begin
      emit_ref(label, FIX_CB, 32'(dif_isa::enc_cb($urandom_range(0, 1), 3'($urandom), 9'd0)));
    end else begin
      funct3 = 3'($urandom_range(0, 5));
      if (funct3 == 3'd2 || funct3 == 3'd3) funct3 = 3'd0;
      emit_ref(label, FIX_B, dif_isa::enc_b(funct3, 5'($urandom_range(8, 31)),
                                            5'($urandom_range(0, 31)), 13'd0));
    end
  endfunction

  function void emit_jump(int label, bit short_form);
    if (short_form) emit_ref(label, FIX_CJ, 32'(dif_isa::enc_cj(12'd0)));
    else emit_ref(label, FIX_JAL, dif_isa::enc_jal(5'd0, 21'd0));
  endfunction

  function void emit_return(bit link_x5);
    if (link_x5) emit32(dif_isa::enc_jalr(5'd0, 5'd5, 12'd0));
    else if ($urandom_range(0, 1)) emit16(dif_isa::enc_cjr(5'd1, 1'b0));
    else emit32(dif_isa::enc_jalr(5'd0, 5'd1, 12'd0));
  endfunction

  function void emit_indirect(bit [63:0] targets[$], bit call, bit random_order);
    indirect_rule_t rule;
    bit [4:0] base_reg;
    rule.count = targets.size();
    rule.random_order = random_order;
    foreach (targets[i]) if (i < 8) rule.targets[i] = targets[i];
    if (rule.count > 8) rule.count = 8;
    indirect_rules[cursor] = rule;
    base_reg = 5'($urandom_range(6, 15));
    if ($urandom_range(0, 2) == 0) emit16(dif_isa::enc_cjr(base_reg, call));
    else emit32(dif_isa::enc_jalr(call ? 5'd1 : 5'd0, base_reg, 12'd0));
  endfunction

  // Segments of the main loop
  function void seg_straight();
    emit_plains($urandom_range(cfg.straight_min, cfg.straight_max));
  endfunction

  function void seg_cond();
    int skip;
    int body;
    skip = new_label();
    body = $urandom_range(1, 8);
    emit_cond_forward(skip, random_cond_rule(), body < 6);
    emit_plains(body);
    place(skip);
    emit_plains($urandom_range(0, 3));
  endfunction

  // Two short forward branches, so that a block can add two history bits
  function void seg_cond_pair();
    int first_skip;
    int second_skip;
    first_skip = new_label();
    second_skip = new_label();
    emit_cond_forward(first_skip, random_cond_rule(), 1'b1);
    emit_plains($urandom_range(1, 2));
    place(first_skip);
    emit_cond_forward(second_skip, random_cond_rule(), 1'b1);
    emit_plains($urandom_range(1, 3));
    place(second_skip);
    emit_plains($urandom_range(0, 2));
  endfunction

  function cond_rule_t fixed_rule(dir_rule_e kind, int trip);
    cond_rule_t rule;
    rule = random_cond_rule();
    rule.rule = kind;
    rule.trip_min = trip;
    rule.trip_max = trip;
    return rule;
  endfunction

  // One conditional branch in a window of its own, followed by a jump to the end of the window.
  // Both paths start the next block at the window end.
  function void emit_window_branch(cond_rule_t rule);
    bit [63:0] window_end;
    int next;
    window_end = cursor + 32;
    next = new_label();
    emit_cond_forward(next, rule, 1'b1);
    emit_jump(next, 1'b1);
    fill_to(window_end);
    place(next);
    chain_length += 2;
  endfunction

  // Branches with fixed outcomes that add exactly the given number of history bits. Each loop
  // holds a never-taken branch and its back edge, alone in one window, because a third branch in
  // the window would make the trained end offset, and so the history bits, change between passes.
  function void emit_filler(int bits);
    while (bits >= 2) begin
      int trip;
      int next;
      bit [63:0] top;
      bit [63:0] offset;
      trip = bits / 2 > 40 ? 40 : bits / 2;
      top = cursor;
      next = new_label();
      emit_cond_forward(next, fixed_rule(DIR_NEVER, 1), 1'b1);
      cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, trip);
      offset = top - cursor;
      if ($urandom_range(0, 1)) emit16(dif_isa::enc_cb(1'b1, 3'd1, offset[8:0]));
      else emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
      fill_to(top + 32);
      place(next);
      bits -= 2 * trip;
      chain_length += 2 * trip + 8;
    end
    if (bits > 0) emit_window_branch(fixed_rule(DIR_NEVER, 1));
  endfunction

  // A random branch and four copies of its outcome, each one further from the copy before it
  // in history bits than the table below its target covers, so that only T5, T6, T7 and T8
  // can learn them
  function void seg_chain();
    int gaps[4];
    cond_rule_t rule;
    bit [63:0] source;
    gaps = '{80, 170, 350, 700};
    source = cursor;
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_window_branch(rule);
    foreach (gaps[i]) begin
      emit_filler(gaps[i] - 1);
      rule = fixed_rule(DIR_COPY, 1);
      rule.source = source;
      copy_pcs.push_back(cursor);
      copy_tables.push_back(5 + i);
      emit_window_branch(rule);
    end
    emit_filler(60);
  endfunction

  // Two random branches, each followed by a copy DECAY_PAIR_GAP history bits later, and a far
  // copy of the second one DECAY_COPY_GAP bits after the last. At the far copy all four random
  // bits lie beyond T7 and fold onto one bit of the 10-bit row fold, where each pair cancels,
  // but onto four bits of the 11-bit tag fold. Its four contexts therefore share one T8 row and
  // bank under four tags. T8 holds one of them, and T7 cannot tell the other three apart, so they
  // keep mispredicting while the held entry stays useful.
  function void seg_decay();
    cond_rule_t rule;
    bit [63:0] source;

    // Start on a window boundary
    fill_to((cursor + 31) & ~64'd31);

    // Emit each source and its near copy
    for (int pair = 0; pair < DECAY_SOURCES; pair++) begin
      if (pair > 0) emit_filler(DECAY_PAIR_GAP - 1);
      source = cursor;
      rule = fixed_rule(DIR_BIAS, 1);
      rule.bias = 50;
      emit_window_branch(rule);
      emit_filler(DECAY_PAIR_GAP - 1);
      rule = fixed_rule(DIR_COPY, 1);
      rule.source = source;
      emit_window_branch(rule);
    end

    // Copy the last source past T7
    emit_filler(DECAY_COPY_GAP);
    emit_window_branch(rule);
  endfunction

  // Two random branches 22 and 23 history bits before a copy of the second one, and copies of
  // both 12 and 13 bits before it. T3 is the shortest table that sees them, and in its 10-bit row
  // fold each pair cancels, so the four contexts of the copy share one T3 row and bank under four
  // tags. T3 holds one context and gains useful counters while T2 guesses the others, which then
  // allocate above T3 until a useful reset frees the row. The filler in front keeps bits 24 to 27
  // of the copy's history fixed.
  function void seg_useful_alias();
    cond_rule_t rule;
    bit [63:0] sources[2];
    fill_to((cursor + 31) & ~64'd31);
    emit_filler(4);
    foreach (sources[i]) begin
      sources[i] = cursor;
      rule = fixed_rule(DIR_BIAS, 1);
      rule.bias = 50;
      emit_window_branch(rule);
    end
    emit_filler(8);
    foreach (sources[i]) begin
      rule = fixed_rule(DIR_COPY, 1);
      rule.source = sources[i];
      emit_window_branch(rule);
    end
    emit_filler(12);
    emit_window_branch(rule);
  endfunction

  function void seg_loop();
    cond_rule_t rule;
    bit [63:0] top;
    bit [63:0] offset;
    int inner;
    rule = random_cond_rule();
    rule.rule = $urandom_range(0, 1) ? DIR_LOOP_FIXED : DIR_LOOP_VARYING;
    rule.trip_min = $urandom_range(1, 24);
    rule.trip_max = rule.trip_min + $urandom_range(0, 16);
    top = cursor;
    emit_plains($urandom_range(1, 12));
    inner = $urandom_range(0, 3);
    if (inner == 0) begin
      cond_rule_t inner_rule;
      bit [63:0] inner_top;
      inner_rule = rule;
      inner_rule.rule = DIR_LOOP_FIXED;
      inner_rule.trip_min = $urandom_range(2, 6);
      inner_top = cursor;
      emit_plains($urandom_range(1, 4));
      cond_rules[cursor] = inner_rule;
      offset = inner_top - cursor;
      emit32(dif_isa::enc_b(3'b001, 5'd9, 5'd0, offset[12:0]));
    end
    cond_rules[cursor] = rule;
    offset = top - cursor;
    if (offset >= 64'hffff_ffff_ffff_ff00 && $urandom_range(0, 1))
      emit16(dif_isa::enc_cb(1'b1, 3'd1, offset[8:0]));
    else emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  function void seg_call();
    int callee;
    callee = function_labels[$urandom_range(0, function_labels.size() - 1)];
    emit_plains($urandom_range(0, 3));
    emit_ref(callee, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    if (far_functions.size() > 0 && $urandom_range(0, 2) == 0) begin
      bit [63:0] targets[$];
      int count;
      count = $urandom_range(1, far_functions.size());
      for (int i = 0; i < count; i++) targets.push_back(far_functions[i]);
      emit_indirect(targets, 1'b1, $urandom_range(0, 1));
    end
  endfunction

  function void seg_call_return_window();
    int leaf;
    int over;
    leaf = new_label();
    over = new_label();
    emit_ref(leaf, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    emit_jump(over, 1'b1);
    place(leaf);
    emit_plains($urandom_range(0, 2));
    emit_return(1'b0);
    place(over);
    // Leaf called through x5
    if ($urandom_range(0, 1)) begin
      leaf = new_label();
      over = new_label();
      emit_ref(leaf, FIX_JAL, dif_isa::enc_jal(5'd5, 21'd0));
      emit_jump(over, 1'b1);
      place(leaf);
      emit_return(1'b1);
      place(over);
    end
  endfunction

  function void seg_recursion();
    cond_rule_t rule;
    int entry;
    int done;
    int over;
    entry = new_label();
    done = new_label();
    over = new_label();
    emit_ref(entry, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    emit_jump(over, 1'b0);
    place(entry);
    emit_plains($urandom_range(0, 3));
    rule = random_cond_rule();
    rule.rule = DIR_RECURSE;
    rule.depth = $urandom_range(cfg.recursion_min, cfg.recursion_max);
    if (cfg.recursion_branches) emit_random_skip();
    emit_cond_forward(done, rule, 1'b0);
    emit_ref(entry, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    place(done);
    emit_plains($urandom_range(0, 2));
    if (cfg.recursion_branches) emit_random_skip();
    emit_return(1'b0);
    place(over);
  endfunction

  // Short forward branch with a random outcome over one compressed instruction
  function void emit_random_skip();
    cond_rule_t rule;
    int skip;
    skip = new_label();
    rule = random_cond_rule();
    if ($urandom_range(0, 3) != 0) begin
      rule.rule = DIR_BIAS;
      rule.bias = 50;
    end
    emit_cond_forward(skip, rule, 1'b1);
    emit16(dif_isa::random_plain16());
    place(skip);
  endfunction

  // A call and a return in one 32-byte window, in either address order, with a random branch
  // before each of them in the window and one after the window. In the last two forms the return
  // or an indirect call is the third branch of its window, behind two random branches.
  function void seg_call_return_branch();
    int leaf;
    int over;
    int call_site;
    fill_to((cursor + 31) & ~64'd31);
    leaf = new_label();
    over = new_label();
    case ($urandom_range(0, 3))
      0: begin
        emit_random_skip();
        emit_ref(leaf, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
        emit_jump(over, 1'b1);
        place(leaf);
        emit_random_skip();
        emit_return(1'b0);
      end
      1: begin
        call_site = new_label();
        emit_jump(call_site, 1'b1);
        place(leaf);
        emit_random_skip();
        emit_return(1'b0);
        place(call_site);
        emit_random_skip();
        emit_ref(leaf, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
      end
      2: begin
        emit_ref(leaf, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
        emit_jump(over, 1'b1);
        place(leaf);
        emit_random_skip();
        emit_random_skip();
        emit_return(1'b0);
      end
      default: begin
        bit [63:0] site;
        int cases[$];
        bit [63:0] no_targets[$];
        emit_random_skip();
        emit_random_skip();
        site = cursor;
        cases.push_back(leaf);
        emit_indirect(no_targets, 1'b1, 1'b0);
        indirect_labels[site] = cases;
        emit_jump(over, 1'b1);
        place(leaf);
        emit_return(1'b0);
      end
    endcase
    place(over);
    emit_random_skip();
    emit_plains($urandom_range(0, 3));
  endfunction

  // Indirect jump or call whose target index is made of the last outcomes of the given branches
  function void emit_correlated(bit [63:0] selectors[$], int cases[$], bit call);
    bit [63:0] site;
    bit [63:0] no_targets[$];
    indirect_rule_t rule;
    site = cursor;
    emit_indirect(no_targets, call, 1'b0);
    rule = indirect_rules[site];
    rule.selector_count = selectors.size();
    foreach (selectors[i]) rule.selectors[i] = selectors[i];
    indirect_rules[site] = rule;
    indirect_labels[site] = cases;
    correlated_sites[site] = 1'b1;
  endfunction

  // Loop around a switch or virtual call whose case follows one or two branches before it.
  // A filler longer than the history of I1 opens each pass, so that I1 sees the selector
  // outcomes in front of the same fixed bits every time. Each selector has a window of its own,
  // because a second branch in its block would add a history bit only while the BTB entry holds
  // it, and the entry drops it whenever the selector is taken.
  function void seg_switch(bit call);
    bit [63:0] selectors[$];
    bit [63:0] top;
    bit [63:0] offset;
    int cases[$];
    int count;
    int merge;
    count = $urandom_range(1, 2);
    top = cursor;
    emit_filler(ITT_FILLER_BITS);
    fill_to((cursor + 31) & ~64'd31);
    for (int i = 0; i < count; i++) begin
      cond_rule_t rule;
      rule = fixed_rule(DIR_BIAS, 1);
      rule.bias = 50;
      selectors.push_back(cursor);
      emit_window_branch(rule);
    end

    // Start the jump's block at the window end, where both paths of the last selector meet
    emit_plains($urandom_range(0, 2));
    count = $urandom_range(2, 1 << count);
    for (int i = 0; i < count; i++) cases.push_back(new_label());
    merge = new_label();
    emit_correlated(selectors, cases, call);
    if (call) emit_jump(merge, 1'b0);
    foreach (cases[i]) begin
      place(cases[i]);
      emit_plains($urandom_range(1, 4));
      if (call) emit_return(1'b0);
      else emit_jump(merge, $urandom_range(0, 1));
    end
    place(merge);
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.switch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // A random branch and indirect jumps whose target follows its outcome. Each jump lies further
  // from the branch in history bits than the table below its own covers, so that only I1 to I6
  // in turn can learn them.
  function void seg_itt_chain();
    int gaps[6];
    int added;
    cond_rule_t rule;
    bit [63:0] source[$];
    gaps = '{10, 40, 80, 170, 350, 700};
    fill_to((cursor + 31) & ~64'd31);
    source.push_back(cursor);
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_window_branch(rule);
    added = 0;
    foreach (gaps[i]) begin
      int cases[$];
      int merge;
      emit_filler(gaps[i] - added);
      added = gaps[i];
      cases.push_back(new_label());
      cases.push_back(new_label());
      merge = new_label();
      itt_copy_pcs.push_back(cursor);
      itt_copy_tables.push_back(i + 1);
      emit_correlated(source, cases, 1'b0);
      foreach (cases[c]) begin
        place(cases[c]);
        emit_plains($urandom_range(1, 3));
        emit_jump(merge, 1'b0);
      end
      place(merge);
      chain_length += 6;
    end
    emit_filler(60);
  endfunction

  // Switch or virtual call as in seg_switch, with each case in the next 1 MiB region, so that
  // the targets of all sites together wrap the ITTAGE region table. A jump case comes back
  // through a second indirect jump with one target, because no direct jump reaches that far.
  function void seg_itt_regions(bit call);
    bit [63:0] selectors[$];
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    int cases[$];
    int count;
    int merge;

    // Open the pass with a fixed filler and the selectors
    count = $urandom_range(1, 2);
    top = cursor;
    emit_filler(ITT_FILLER_BITS);
    fill_to((cursor + 31) & ~64'd31);
    for (int i = 0; i < count; i++) begin
      cond_rule_t rule;
      rule = fixed_rule(DIR_BIAS, 1);
      rule.bias = 50;
      selectors.push_back(cursor);
      emit_window_branch(rule);
    end

    // Emit the site
    emit_plains($urandom_range(0, 2));
    count = $urandom_range(2, 1 << count);
    for (int i = 0; i < count; i++) cases.push_back(new_label());
    merge = new_label();
    emit_correlated(selectors, cases, call);
    if (call) emit_jump(merge, 1'b0);
    main_cursor = cursor;

    // Place each case in the next region
    foreach (cases[i]) begin
      int region;
      region = next_region;
      next_region = (next_region + 1) % TARGET_REGIONS;
      cursor = region_cursor[region];
      place(cases[i]);
      emit_plains($urandom_range(1, 4));
      if (call) begin
        emit_return(1'b0);
      end else begin
        bit [63:0] site;
        bit [63:0] no_targets[$];
        int back[$];
        site = cursor;
        back.push_back(merge);
        emit_indirect(no_targets, 1'b0, 1'b0);
        indirect_labels[site] = back;
      end
      region_cursor[region] = (cursor + 64'd63) & ~64'd63;
    end

    // Close the loop
    cursor = main_cursor;
    place(merge);
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.switch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Short loop around an indirect jump with targets in random order, each in the next region.
  // The base entry then names the region that the last commit wrote, and the next pass can read
  // it a few cycles after that commit.
  function void seg_region_spin();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] site;
    bit [63:0] main_cursor;
    bit [63:0] no_targets[$];
    int cases[$];
    int merge;

    // Emit the site
    fill_to((cursor + 31) & ~64'd31);
    top = cursor;
    emit_plains($urandom_range(0, 2));
    for (int i = 0; i < 4; i++) cases.push_back(new_label());
    merge = new_label();
    site = cursor;
    emit_indirect(no_targets, 1'b0, 1'b1);
    indirect_labels[site] = cases;
    main_cursor = cursor;

    // Place each case in the next region, with a jump back
    foreach (cases[i]) begin
      int region;
      int back[$];
      region = next_region;
      next_region = (next_region + 1) % TARGET_REGIONS;
      cursor = region_cursor[region];
      place(cases[i]);
      emit_plains($urandom_range(0, 2));
      site = cursor;
      back.push_back(merge);
      emit_indirect(no_targets, 1'b0, 1'b0);
      indirect_labels[site] = back;
      region_cursor[region] = (cursor + 64'd63) & ~64'd63;
    end

    // Close the loop
    cursor = main_cursor;
    place(merge);
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.switch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loops nested two or three deep, each with a fixed trip count. Each back edge is at least
  // 32 bytes past the one inside it, so that no block holds two of them with a third branch.
  function void seg_nested_loops();
    void'(emit_loop_level($urandom_range(2, cfg.loop_depth_max)));
  endfunction

  // Emit one level and return the address of its back edge
  function bit [63:0] emit_loop_level(int depth);
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] inner_edge;
    bit [63:0] edge_pc;
    int trip;
    top = cursor;
    emit_plains($urandom_range(1, depth > 1 ? 4 : 2));
    if (depth > 1) begin
      if ($urandom_range(0, 99) < cfg.loop_fence_percent) emit_loop_fence();
      inner_edge = emit_loop_level(depth - 1);
      fill_to(inner_edge + 32);
      emit_plains($urandom_range(0, 2));
      trip = $urandom_range(cfg.outer_trip_min, cfg.outer_trip_max);
      if (depth > 2) trip = $urandom_range(cfg.outer_trip_min, cfg.outer_trip_min + 1);
    end else begin
      emit_plains($urandom_range(0, 2));
      trip = $urandom_range(cfg.inner_trip_min, cfg.inner_trip_max);
    end

    // Close the loop
    edge_pc = cursor;
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, trip);
    offset = top - cursor;
    if (offset >= 64'hffff_ffff_ffff_ff00 && $urandom_range(0, 1))
      emit16(dif_isa::enc_cb(1'b1, 3'd1, offset[8:0]));
    else emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    return edge_pc;
  endfunction

  // FENCE.I and SFENCE.VMA take turns. Each FENCE.I patches a jump, so that the next pass finds
  // a BTB entry whose code has changed and predecode corrects it inside the loop.
  function void emit_loop_fence();
    bit [63:0] fence_pc;
    if (loop_fences % 2 == 1) begin
      seg_sfence();
    end else begin
      place_fence();
      fence_pc = cursor;
      emit32(32'h0000_100f);
      add_jump_patch(fence_pc, $urandom_range(0, 1));
      emit_plains($urandom_range(0, 2));
    end
    loop_fences++;
  endfunction

  // Two nested loops whose inner body walks 40 blocks, five in each of eight L1 BTB sets, so
  // that every block misses the four L1 ways and the 32 L0 entries on every pass and takes its
  // prediction from the L2 BTB in P4 while the inner loop's tracker counts. The blocks sit in a
  // flood area, and the last one jumps back to the inner back edge.
  function void seg_flood_loop();
    bit [63:0] outer_top;
    bit [63:0] inner_top;
    bit [63:0] base;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] latch_pc;
    int latch;
    int next;
    if (next_flood >= FLOOD_AREAS) begin
      seg_nested_loops();
      return;
    end
    base = FLOOD_BASE + 64'h1000 * next_flood + 64'd2 * $urandom_range(0, 15);
    next_flood++;
    latch = new_label();
    next = new_label();

    // Open both loops and enter the blocks
    outer_top = cursor;
    emit_plains($urandom_range(1, 2));
    inner_top = cursor;
    emit_plains($urandom_range(1, 2));
    emit_jump(next, 1'b0);

    // Close the inner loop, then the outer one in a window of its own
    place(latch);
    latch_pc = cursor;
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(4, 8));
    offset = inner_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    fill_to(latch_pc + 32);
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(3, 5));
    offset = outer_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    main_cursor = cursor;

    // Emit the blocks, set by set
    for (int set = 0; set < 8; set++) begin
      for (int way = 0; way < 5; way++) begin
        cursor = base + 64'd32 * set + 64'd512 * way;
        place(next);
        next = new_label();
        emit_plain();
        if (set == 7 && way == 4) emit_jump(latch, 1'b0);
        else emit_jump(next, 1'b0);
      end
    end
    cursor = main_cursor;
  endfunction

  // Loop around forward branches whose outcomes follow no history but lean one way per
  // address, with every fourth branch even, so that the tagged tables keep allocating in
  // contexts that never repeat
  function void seg_biased();
    bit [63:0] top;
    bit [63:0] offset;
    int count;
    top = cursor;
    count = $urandom_range(cfg.biased_branches_min, cfg.biased_branches_max);
    for (int i = 0; i < count; i++) begin
      cond_rule_t rule;
      int skip;
      int margin;
      skip = new_label();
      rule = fixed_rule(DIR_BIAS, 1);
      margin = $urandom_range(cfg.bias_margin_min, cfg.bias_margin_max);
      if (i % 4 == 3) begin
        rule.bias = 50;
      end else begin
        rule.bias = $urandom_range(0, 1) ? 100 - margin : margin;
        biased_sites[cursor] = rule.bias;
      end
      emit_cond_forward(skip, rule, 1'b1);
      emit_plains($urandom_range(1, 3));
      place(skip);
      emit_plains($urandom_range(0, 2));
    end

    // Close the loop
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.biased_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Pairs of branches with opposite biases, each opening a block that a jump reaches, so that
  // it is slot 0 of its block. The partner lies 0x2002 bytes on, which flips bit 1 and bit 13 of
  // the block start. Both flips land on bit 0 of the T0 row and cancel, so the pair shares one
  // T0 counter, while the C0 row sees them on bits 0 and 3 and keeps them apart.
  function void seg_biased_pairs();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    int count;
    int next;
    top = cursor;
    count = $urandom_range(cfg.biased_branches_min / 2, cfg.biased_branches_max / 2);
    if (next_pair + count > PAIR_STATIONS) begin
      seg_biased();
      return;
    end
    next = new_label();
    emit_jump(next, 1'b0);
    main_cursor = cursor;

    // Emit each station and its partner
    for (int i = 0; i < count; i++) begin
      bit [63:0] station;
      int margin;
      station = PAIR_BASE + 64'd64 * next_pair;
      next_pair++;
      margin = $urandom_range(cfg.bias_margin_min, cfg.bias_margin_max);
      for (int side = 0; side < 2; side++) begin
        cond_rule_t rule;
        int skip;
        cursor = side == 0 ? station : station + PAIR_PARTNER;
        place(next);
        next = new_label();
        skip = new_label();
        rule = fixed_rule(DIR_BIAS, 1);
        rule.bias = side == 0 ? 100 - margin : margin;
        biased_sites[cursor] = rule.bias;
        emit_cond_forward(skip, rule, 1'b1);
        emit_plain();
        place(skip);
        emit_jump(next, 1'b0);
      end
    end

    // Return to the main loop and close it
    cursor = main_cursor;
    place(next);
    emit_plains($urandom_range(1, 3));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.biased_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loop through six blocks 512 bytes apart, each with a branch over one instruction before its
  // jump. The branches alternate, which TAGE learns but the L0 hint never does, so every visit
  // brings a P2 override. With the hashed BTB sets the blocks no longer share an L1 set, and
  // with merged slots their entries no longer change with the outcomes.
  function void seg_set_flood();
    bit [63:0] top;
    bit [63:0] base;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    int next;
    if (next_flood >= FLOOD_AREAS) begin
      seg_wide();
      return;
    end
    top = cursor;
    base = FLOOD_BASE + 64'h1000 * next_flood + 64'd2 * $urandom_range(0, 31);
    next_flood++;
    next = new_label();
    emit_jump(next, 1'b0);
    main_cursor = cursor;

    // Emit the blocks of one set
    for (int k = 0; k < FLOOD_BLOCKS; k++) begin
      cond_rule_t rule;
      int skip;
      cursor = base + 64'd512 * k;
      place(next);
      next = new_label();
      skip = new_label();
      rule = fixed_rule(DIR_PATTERN, 1);
      rule.pattern = 32'h5555_5555;
      rule.period = 2;
      emit_cond_forward(skip, rule, 1'b1);
      emit_plain();
      place(skip);
      emit_jump(next, 1'b0);
    end

    // Return to the main loop and close it
    cursor = main_cursor;
    place(next);
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.flood_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loop through nine blocks 8 KiB apart, each followed by a partner block at the offset that
  // flips bits 1, 11 and 27 of its start. The flips cancel in the L2 set and tag, so a block and
  // its partner share one L2 entry, which each of them writes in turn, while the L0 BTB keeps all
  // of them apart. The nine blocks share one L1 BTB set, so each misses the L1, finds its
  // partner's entry in the L2, whose indirect jump lies at another offset, and P4 overrides it.
  // Each block's branch alternates, which TAGE learns but the L0 hint never does, so P2
  // overrides the same block. The nine lines also share one instruction cache set, one more
  // than its ways, so that the block's predecode comes after its P4 override cycle. Otherwise
  // predecode's redirect of the same block would win over the override on every pass.
  function void seg_l2_alias();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] blocks[SHARED_BLOCKS];
    bit [63:0] targets[$];
    top = cursor;
    foreach (blocks[k]) blocks[k] = SHARED_BASE + SHARED_STRIDE * k;
    targets = '{blocks[0]};
    emit_indirect(targets, 1'b0, 1'b0);
    main_cursor = cursor;

    // Emit each block and its partner
    foreach (blocks[k]) begin
      cond_rule_t rule;
      int skip;
      cursor = blocks[k];
      skip = new_label();
      rule = fixed_rule(DIR_PATTERN, 1);
      rule.pattern = 32'h5555_5555;
      rule.period = 2;
      emit_cond_forward(skip, rule, 1'b0);
      emit32(dif_isa::random_plain32());
      place(skip);
      targets = '{blocks[k] + SHARED_PARTNER};
      emit_indirect(targets, 1'b0, 1'b0);
      cursor = blocks[k] + SHARED_PARTNER;
      repeat (3) emit32(dif_isa::random_plain32());
      targets = '{k + 1 < SHARED_BLOCKS ? blocks[k + 1] : main_cursor};
      emit_indirect(targets, 1'b0, 1'b0);
    end

    // Return to the main loop and close it
    cursor = main_cursor;
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.flood_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loop through nine blocks 8 KiB apart in one L1 BTB set, each opened by an alternating
  // branch over two instructions before its jump to the next block. A fence in the main loop
  // patches each branch in turn to skip one instruction or two, so every block changes its
  // entry once a pass. In the passes where the branches fall through, the blocks commit back to
  // back, and a block's L2 update is dropped whenever the one before it was accepted. On its
  // next visit the branch is taken, the L0 entry that its last commit wrote gives one target and
  // its stale L2 copy another, and P4 overrides the P2 override that the alternating branch
  // brings. The fences also empty the instruction cache, so predecode comes after the P4
  // override cycle.
  function void seg_l2_stale();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] blocks[STALE_BLOCKS];
    bit [63:0] fences[STALE_BLOCKS];
    bit [63:0] targets[$];
    if (stale_placed) begin
      seg_l2_alias();
      return;
    end
    stale_placed = 1'b1;
    top = cursor;
    foreach (blocks[k]) blocks[k] = STALE_BASE + STALE_STRIDE * k;

    // Emit one fence for each patched branch, then enter the chain
    foreach (fences[k]) begin
      fences[k] = cursor;
      emit32(32'h0000_100f);
    end
    targets = '{blocks[0]};
    emit_indirect(targets, 1'b0, 1'b0);
    main_cursor = cursor;

    // Emit each block with its patched branch and its jump onwards
    foreach (blocks[k]) begin
      cond_rule_t rule;
      patch_t patch;
      bit [63:0] near;
      bit [63:0] far;
      bit [4:0] rs1;
      bit [4:0] rs2;
      cursor = blocks[k];
      rule = fixed_rule(DIR_PATTERN, 1);
      rule.pattern = 32'h5555_5555;
      rule.period = 2;
      cond_rules[cursor] = rule;
      patch.pc = cursor;
      cursor += 4;
      emit32(dif_isa::random_plain32());
      near = cursor;
      emit16(dif_isa::random_plain16());
      far = cursor;
      if (k + 1 < STALE_BLOCKS) begin
        offset = blocks[k + 1] - cursor;
        emit32(dif_isa::enc_jal(5'd0, offset[20:0]));
      end else begin
        targets = '{main_cursor};
        emit_indirect(targets, 1'b0, 1'b0);
      end
      rs1 = 5'($urandom_range(8, 31));
      rs2 = 5'($urandom_range(0, 31));
      patch.variants[0] = dif_isa::enc_b(3'b001, rs1, rs2, 13'(near - patch.pc));
      patch.variants[1] = dif_isa::enc_b(3'b001, rs1, rs2, 13'(far - patch.pc));
      patch.current = 0;
      fence_patch[fences[k]] = patches.size();
      patches.push_back(patch);
      put32(patch.pc, patch.variants[0]);
    end

    // Return to the main loop and close it
    cursor = main_cursor;
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.flood_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // A hop whose next 32 bytes hold a switch. When the hop misses the L1 and L0 BTBs, its P3
  // prediction falls through into the switch, whose ITTAGE target can differ from its BTB
  // target, so the switch's P3 override falls due in the cycle of the hop's P4 override. On
  // the correct path the hop jumps to a branch of random outcome, which then jumps to the
  // switch, and both cases go on to the next hop.
  function void emit_hop_before_switch(int next);
    bit [63:0] hop_start;
    bit [63:0] selectors[$];
    int cases[$];
    int selector;
    int site;
    cond_rule_t rule;
    hop_start = cursor;
    selector = new_label();
    site = new_label();
    emit_plains($urandom_range(0, 2));
    emit_jump(selector, 1'b0);
    fill_to(hop_start + 32);

    // Emit the switch and its cases
    place(site);
    cases.push_back(new_label());
    cases.push_back(new_label());
    selectors.push_back(cursor + 64'd64);
    emit_correlated(selectors, cases, 1'b0);
    foreach (cases[c]) begin
      place(cases[c]);
      emit_plains($urandom_range(1, 2));
      emit_jump(next, 1'b0);
    end

    // Emit the selector in a window of its own, then the jump to the switch
    fill_to(hop_start + 32 + 64);
    place(selector);
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_window_branch(rule);
    emit_jump(site, 1'b0);
  endfunction

  // Chain of short blocks, each ending in a jump to the next. The hops are spaced by a random
  // number of parcels, so that their starts fall in every L1 and L2 BTB set. Some hops put a
  // conditional branch to the next hop in front of the jump.
  function void seg_wide();
    int hops;
    hops = $urandom_range(cfg.wide_hops_min, cfg.wide_hops_max);
    for (int i = 0; i < hops; i++) begin
      int next;
      next = new_label();
      if ($urandom_range(0, 99) < cfg.wide_switch_percent) begin
        emit_hop_before_switch(next);
        place(next);
        wide_blocks++;
        continue;
      end
      emit_plains($urandom_range(0, 3));
      if ($urandom_range(0, 99) < cfg.wide_cond_percent) begin
        cond_rule_t rule;
        if (cfg.wide_mixed_rules) begin
          rule = random_cond_rule();
        end else begin
          rule = fixed_rule(DIR_BIAS, 1);
          rule.bias = 50;
        end
        emit_cond_forward(next, rule, 1'b1);
      end
      emit_jump(next, $urandom_range(0, 1));
      emit_plains($urandom_range(0, 3));
      place(next);
      wide_blocks++;
    end
  endfunction

  function void seg_indirect();
    int merge;
    int cases[$];
    int count;
    bit [63:0] site;
    bit [63:0] no_targets[$];
    merge = new_label();
    count = $urandom_range(2, 6);
    for (int i = 0; i < count; i++) cases.push_back(new_label());
    emit_plains($urandom_range(0, 4));
    site = cursor;
    emit_indirect(no_targets, 1'b0, $urandom_range(0, 2) == 0);
    indirect_labels[site] = cases;
    foreach (cases[i]) begin
      place(cases[i]);
      emit_plains($urandom_range(1, 6));
      emit_jump(merge, 1'b0);
    end
    place(merge);
  endfunction

  // Emit plain instructions up to an address
  function void fill_to(bit [63:0] address);
    while (cursor + 4 <= address) emit_plain();
    if (cursor < address) emit16(dif_isa::random_plain16());
  endfunction

  // Jump to a 32-byte aligned target one or more windows before the next boundary and run
  // straight code up to the given number of bytes before it. Every block on the way then falls
  // through from the aligned target, so an instruction placed in parcel 15 is carried.
  function bit [63:0] approach_boundary(int boundary, int distance, int windows = 3);
    bit [63:0] boundary_end;
    int over;
    boundary_end = (cursor + 4 + 32 * 3 + boundary - 1) / boundary * boundary;
    over = new_label();
    emit_jump(over, 1'b0);
    cursor = boundary_end - 32 * $urandom_range(1, windows);
    place(over);
    fill_to(boundary_end - distance);
    return boundary_end;
  endfunction

  // Place a 32-bit instruction across a window, line or page boundary
  function void seg_split();
    int boundary;
    int skip;
    int split;
    bit [63:0] boundary_end;
    case ($urandom_range(0, 2))
      0: boundary = 32;
      1: boundary = 64;
      default: boundary = 4096;
    endcase
    case ($urandom_range(0, 3))
      // Split conditional branch
      0: begin
        void'(approach_boundary(boundary, 2));
        skip = new_label();
        emit_cond_forward(skip, random_cond_rule(), 1'b0);
        emit_plains($urandom_range(1, 3));
        place(skip);
      end

      // Conditional branch whose target is the split instruction
      1: begin
        boundary_end = approach_boundary(boundary, 18);
        split = new_label();
        emit_cond_forward(split, random_cond_rule(), 1'b1);
        fill_to(boundary_end - 2);
        place(split);
        emit32(dif_isa::random_plain32());
      end

      default: begin
        void'(approach_boundary(boundary, 2));
        emit32(dif_isa::random_plain32());
      end
    endcase
    emit_plains($urandom_range(0, 4));
  endfunction

  // Place a fence at a free offset, carried into offset 0, or ending in parcel 15. The aligned
  // target is the fence's own window, so that few injected redirects fall in between.
  function void place_fence();
    case ($urandom_range(0, 2))
      0: void'(approach_boundary(32, 2, 1));
      1: void'(approach_boundary(32, 4, 1));
      default: emit_plains($urandom_range(0, 4));
    endcase
  endfunction

  function void add_patch(bit [63:0] fence_pc);
    patch_t patch;
    patch.pc = cursor;
    patch.variants[0] = dif_isa::random_plain32();
    patch.variants[1] = dif_isa::random_plain32();
    patch.current = 0;
    fence_patch[fence_pc] = patches.size();
    patches.push_back(patch);
    emit32(patch.variants[0]);
  endfunction

  // Patch a direct jump that a fence turns into a jump elsewhere or a plain instruction, so
  // that the next fetch finds a BTB entry whose code has changed
  function void add_jump_patch(bit [63:0] fence_pc, bit two_targets);
    patch_t patch;
    bit [63:0] near;
    bit [63:0] far;
    patch.pc = cursor;
    cursor += 4;
    emit_plains($urandom_range(1, 2));
    near = cursor;
    emit_plains($urandom_range(1, 3));
    far = cursor;
    patch.variants[0] = dif_isa::enc_jal(5'd0, 21'(far - patch.pc));
    patch.variants[1] = two_targets ? dif_isa::enc_jal(5'd0, 21'(near - patch.pc)) :
                                      dif_isa::random_plain32();
    patch.current = 0;
    fence_patch[fence_pc] = patches.size();
    patches.push_back(patch);
    put32(patch.pc, patch.variants[0]);
  endfunction

  function void seg_fence_i();
    bit [63:0] fence_pc;
    place_fence();
    fence_pc = cursor;
    emit32(32'h0000_100f);
    case ($urandom_range(0, 3))
      0: add_jump_patch(fence_pc, 1'b1);
      1: add_jump_patch(fence_pc, 1'b0);
      default: add_patch(fence_pc);
    endcase
    if (cfg.fence_call) emit_fence_call();
    emit_plains($urandom_range(0, 4));
  endfunction

  // Call a function right behind a fence and its patch, so that the fence's block can end at the
  // call and the fence's redirect drops the push
  function void emit_fence_call();
    emit_ref(function_labels[$urandom_range(0, function_labels.size() - 1)], FIX_JAL,
             dif_isa::enc_jal(5'd1, 21'd0));
  endfunction

  function void seg_sfence();
    bit [63:0] fence_pc;
    bit [4:0] rs1;
    bit [4:0] rs2;
    rs1 = $urandom_range(0, 1) ? 5'd10 : 5'd0;
    rs2 = $urandom_range(0, 1) ? 5'd11 : 5'd0;
    place_fence();
    fence_pc = cursor;
    emit32(dif_isa::enc_r(7'b1110011, 3'b000, 7'b0001001, 5'd0, rs1, rs2));
    add_patch(fence_pc);
    if (cfg.fence_call) emit_fence_call();
    emit_plains($urandom_range(0, 4));
  endfunction

  function void seg_satp();
    emit_plains($urandom_range(0, 4));
    emit32(dif_isa::enc_i(7'b1110011, 3'b001, 5'd0, 5'd12, 12'h180));
    emit_plains($urandom_range(1, 4));
  endfunction

  function void seg_system();
    emit_plains($urandom_range(0, 3));
    case ($urandom_range(0, 5))
      0: emit32(32'h0000_0073);
      1: emit32(32'h0010_0073);
      2: emit16(16'h9002);
      3: emit32(32'h3020_0073);
      4: emit32(32'h1020_0073);
      default: emit32(32'h1050_0073);
    endcase
    emit_plains($urandom_range(0, 3));
  endfunction

  function void seg_illegal();
    emit_plains($urandom_range(0, 3));
    case ($urandom_range(0, 6))
      0: emit16(16'h0000);
      1: emit16(16'h4002);
      2: emit16(16'h8002);
      3: emit32(32'h0200_101b);
      4: emit32(32'h0000_000b);
      5: emit32(32'h0400_0053);
      default: emit32(32'h0000_5053);
    endcase
    emit_plains($urandom_range(0, 3));
  endfunction

  // Jump to a faulting address and resume after the jump
  function void seg_fault();
    bit [63:0] target;
    bit [63:0] targets[$];
    bit [63:0] site;
    int kind;
    if (mem.translating() || !cfg.identity_map) begin
      kind = $urandom_range(0, 9);
      case (kind)
        // Mapped page whose upper bits 63 to 48 alone break the canonical form
        9: target = 64'h0001_0000_0000_0000 | (PROBE_BASE + 64'h5000 + 2 * $urandom_range(0, 100));
        7: target = (cfg.regimes[0].mode == SATP_SV48) ? 64'h0000_8000_0000_1000
                                                       : 64'h0000_0080_0000_1000;
        8: target = PROBE_BASE + 64'h8000 + 64'h40 * $urandom_range(1, 7) + 2 * $urandom_range(0, 3);
        default: target = PROBE_BASE + 64'h1000 * kind + 2 * $urandom_range(0, 100);
      endcase
      if (kind == 5) target = PROBE_BASE + 64'h5ffe;
      if (kind == 6) target = PROBE_BASE + 64'h803e;
    end else begin
      case ($urandom_range(0, 2))
        0: target = 64'h0001_0000_0000_1000 + 2 * $urandom_range(0, 100);
        1: target = PROBE_BASE + 64'h8000 + 64'h40 * $urandom_range(1, 7) + 2 * $urandom_range(0, 3);
        default: target = PROBE_BASE + 64'h803e;
      endcase
    end
    targets.push_back(target);
    emit_plains($urandom_range(0, 3));
    site = cursor;
    emit_indirect(targets, 1'b0, 1'b0);
    resume_after[site] = cursor;
    emit_plains($urandom_range(1, 3));
  endfunction

  // Run a block whose first part holds a branch of random outcome and whose second part, a
  // page without execute permission, a page that the walker faults or an L2 error line, holds
  // branches that fetch never sees. The branch goes back to the main loop, and so does the
  // fault. Most plain instructions are compressed, so that the fault micro-op often comes in a
  // later bus group than the branch and a mispredict of the branch withdraws it.
  function void seg_fault_branch();
    bit [63:0] boundary;
    bit [63:0] start;
    bit [63:0] top;
    bit [63:0] site;
    bit [63:0] resume;
    bit [63:0] offset;
    bit [63:0] targets[$];
    cond_rule_t rule;
    int good_parcels;
    int branch_parcel;
    int back;

    // Take the next boundary from a good part into a faulting one
    if (next_fault_site < FAULT_PAGE_SITES)
      boundary = PROBE_BASE + 64'h1000 * (11 + 2 * next_fault_site);
    else if (next_fault_site < FAULT_PAGE_SITES + FAULT_LINE_SITES)
      boundary = FAULT_LINE_PAGE + 64'h80 * (next_fault_site - FAULT_PAGE_SITES) + 64'h40;
    else begin
      seg_cond();
      return;
    end
    next_fault_site++;
    good_parcels = $urandom_range(2, 15);
    start = boundary - 2 * good_parcels;

    // Jump into the block from the main loop, which resumes after the jump
    top = cursor;
    emit_plains($urandom_range(0, 2));
    site = cursor;
    targets = '{start};
    emit_indirect(targets, 1'b0, 1'b0);
    resume = cursor;
    resume_after[site] = resume;

    // Return from the taken branch through an indirect jump at the start of the good line
    cursor = boundary - 64;
    back = new_label();
    place(back);
    targets = '{resume};
    emit_indirect(targets, 1'b0, 1'b0);

    // Emit the good part with its branch
    cursor = start;
    branch_parcel = $urandom_range(0, good_parcels - 1);
    while (cursor + 4 <= start + 2 * branch_parcel && $urandom_range(0, 99) >= cfg.rvc_percent)
      emit32(dif_isa::random_plain32());
    while (cursor < start + 2 * branch_parcel) emit16(dif_isa::random_plain16());
    rule = random_cond_rule();
    if (rule.rule inside {DIR_ALWAYS, DIR_NEVER}) begin
      rule.rule = DIR_BIAS;
      rule.bias = $urandom_range(30, 70);
    end
    cond_rules[cursor] = rule;
    if (cursor + 4 > boundary || $urandom_range(0, 1))
      emit_ref(back, FIX_CB, 32'(dif_isa::enc_cb($urandom_range(0, 1), 3'($urandom), 9'd0)));
    else
      emit_ref(back, FIX_B, dif_isa::enc_b(3'b001, 5'($urandom_range(8, 31)),
                                           5'($urandom_range(0, 31)), 13'd0));
    while (cursor + 4 <= boundary) begin
      if ($urandom_range(0, 99) < cfg.rvc_percent) emit16(dif_isa::random_plain16());
      else emit32(dif_isa::random_plain32());
    end

    // End the good part with a compressed instruction, or one whose second half faults
    if (cursor < boundary) begin
      if ($urandom_range(0, 1)) emit16(dif_isa::random_plain16());
      else emit32(dif_isa::random_plain32());
    end

    // Fill the faulting part with branches, which only the image holds
    while (cursor < start + 64) emit_unfetched_branch();

    // Close the loop in the main code
    cursor = resume;
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.fault_branch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // A block as in seg_fault_branch whose second line is good code that the L2 answers with an
  // error now and then. The second line holds branches that run whenever the line arrives whole,
  // and both paths out of the block go back to the loop. The random branch lies early in a long
  // good part, so that the fault micro-op often comes in a later bus group and the branch's
  // mispredicts withdraw it.
  function void seg_l2_error_branch();
    bit [63:0] boundary;
    bit [63:0] start;
    bit [63:0] top;
    bit [63:0] site;
    bit [63:0] resume;
    bit [63:0] offset;
    bit [63:0] targets[$];
    cond_rule_t rule;
    int good_parcels;
    int branch_parcel;
    int back;

    // Take the next line of the error page
    if (next_l2_error_site >= L2_ERROR_SITES) begin
      seg_cond();
      return;
    end
    boundary = L2_ERROR_PAGE + 64'h80 * next_l2_error_site + 64'h40;
    next_l2_error_site++;
    l2_error_lines[line_of(code_pa(boundary))] = 1'b1;
    good_parcels = $urandom_range(10, 15);
    start = boundary - 2 * good_parcels;

    // Jump into the block from the main loop, which resumes after the jump
    top = cursor;
    emit_plains($urandom_range(0, 2));
    site = cursor;
    targets = '{start};
    emit_indirect(targets, 1'b0, 1'b0);
    resume = cursor;
    resume_after[site] = resume;

    // Return from the taken branch through an indirect jump at the start of the good line
    cursor = boundary - 64;
    back = new_label();
    place(back);
    targets = '{resume};
    emit_indirect(targets, 1'b0, 1'b0);

    // Emit the good part with its branch
    cursor = start;
    branch_parcel = $urandom_range(0, 3);
    while (cursor + 4 <= start + 2 * branch_parcel && $urandom_range(0, 99) >= cfg.rvc_percent)
      emit32(dif_isa::random_plain32());
    while (cursor < start + 2 * branch_parcel) emit16(dif_isa::random_plain16());
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    cond_rules[cursor] = rule;
    if (cursor + 4 > boundary || $urandom_range(0, 1))
      emit_ref(back, FIX_CB, 32'(dif_isa::enc_cb($urandom_range(0, 1), 3'($urandom), 9'd0)));
    else
      emit_ref(back, FIX_B, dif_isa::enc_b(3'b001, 5'($urandom_range(8, 31)),
                                           5'($urandom_range(0, 31)), 13'd0));
    while (cursor < boundary) begin
      if (cursor + 4 <= boundary && $urandom_range(0, 99) >= cfg.rvc_percent)
        emit32(dif_isa::random_plain32());
      else emit16(dif_isa::random_plain16());
    end

    // Fill the rest of the block with short forward branches, then go back to the loop
    while (cursor < start + 32) begin
      int skip;
      skip = new_label();
      emit_cond_forward(skip, random_cond_rule(), 1'b1);
      emit_plains($urandom_range(0, 2));
      place(skip);
    end
    targets = '{resume};
    emit_indirect(targets, 1'b0, 1'b0);

    // Close the loop in the main code
    cursor = resume;
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.fault_branch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // One instruction of a faulting part, most of them transfers with arbitrary targets
  function void emit_unfetched_branch();
    bit [63:0] offset;
    offset = 64'(2 * $urandom_range(0, 200)) - 64'd200;
    case ($urandom_range(0, 6))
      0: emit32(dif_isa::enc_b(3'b000, 5'($urandom_range(8, 31)), 5'($urandom_range(0, 31)),
                               offset[12:0]));
      1: emit16(dif_isa::enc_cb($urandom_range(0, 1), 3'($urandom), offset[8:0]));
      2: emit32(dif_isa::enc_jal($urandom_range(0, 1) ? 5'd1 : 5'd0, offset[20:0]));
      3: emit16(dif_isa::enc_cj(offset[11:0]));
      4: emit32(dif_isa::enc_jalr($urandom_range(0, 1) ? 5'd1 : 5'd0, 5'($urandom_range(6, 15)),
                                  12'd0));
      5: emit16(dif_isa::enc_cjr(5'($urandom_range(6, 15)), 1'b0));
      default: emit16(dif_isa::random_plain16());
    endcase
  endfunction

  // Probe pages: 0 unmapped, 1 no execute, 2 wrong user bit, 3 walker page fault,
  // 4 walker access fault, 5 good page ending where page 6 (unmapped) begins,
  // 8 good page whose lines are L2 errors
  function void setup_probes(bit user, bit translated);
    for (int i = 0; i < PROBE_PAGES && translated; i++) begin
      bit [63:0] va;
      int kind;
      va = PROBE_BASE + 64'h1000 * i;
      kind = i;
      if (cfg.w_fault_branch > 0)
        case (i)
          11: kind = 1;
          13: kind = 3;
          15: kind = 4;
          default: ;
        endcase
      case (kind)
        0, 6: ;
        1: mem.map_page(va, alloc_page(), 0, 1'b0, user, 1'b0);
        2: mem.map_page(va, alloc_page(), 0, 1'b1, !user, 1'b0);
        3: mem.map_page(va, alloc_page(), 0, 1'b1, user, 1'b0, TLB_PAGE_FAULT);
        4: mem.map_page(va, alloc_page(), 0, 1'b1, user, 1'b0, TLB_ACCESS_FAULT);
        default: mem.map_page(va, cfg.identity_map ? va[PADDR_W-1:0] : alloc_page(), 0, 1'b1, user, 1'b0);
      endcase
    end
    for (int i = 0; i < PROBE_PAGES; i++) begin
      for (int j = 0; j < 4096; j += 4) begin
        bit [63:0] va;
        va = PROBE_BASE + 64'h1000 * i + j;
        if (i != 6 && (i != 5 || j < 4092)) put32(va, dif_isa::random_plain32());
      end
    end
    put16(PROBE_BASE + 64'h5ffe, 16'h0013);
    for (int i = 0; i < 8; i++) bad_lines[line_of(code_pa(PROBE_BASE + 64'h8000 + 64'h40 * i))] = 1'b1;
    bad_lines[line_of(code_pa(PROBE_BASE + 64'h8040))] = 1'b1;
    bad_lines.delete(line_of(code_pa(PROBE_BASE + 64'h8000)));
    if (cfg.w_fault_branch > 0)
      for (int j = 1; j < 64; j += 2)
        bad_lines[line_of(code_pa(FAULT_LINE_PAGE + 64'h40 * j))] = 1'b1;
    put16(PROBE_BASE + 64'h803e, 16'h0013);
  endfunction

  static function bit [PADDR_W-1:0] line_of(bit [PADDR_W-1:0] pa);
    return {pa[PADDR_W-1:6], 6'd0};
  endfunction

  function bit [PADDR_W-1:0] alloc_page();
    bit [PADDR_W-1:0] pa;
    next_free_page += $urandom_range(1, 9);
    pa = next_free_page << 12;
    return pa;
  endfunction

  // Mappings of every region under the test's regime
  function void setup_mappings();
    bit user;
    bit translated;
    translated = 1'b0;
    user = 1'b0;
    foreach (cfg.regimes[i]) begin
      if (cfg.regimes[i].mode != SATP_BARE && cfg.regimes[i].priv != PRIV_M) translated = 1'b1;
      if (cfg.regimes[i].priv == PRIV_U) user = 1'b1;
    end
    if (!translated) begin
      setup_probes(1'b0, 1'b0);
      return;
    end
    for (int i = 0; i < MAIN_PAGES; i++) begin
      bit [63:0] va;
      va = MAIN_BASE + 64'h1000 * i;
      mem.map_page(va, cfg.identity_map ? va[PADDR_W-1:0] : alloc_page(), 0, 1'b1, user,
                   1'b0);
    end
    mem.map_page(FUNC_BASE, cfg.identity_map ? FUNC_BASE[PADDR_W-1:0] : 56'h00_0002_0060_0000,
                 1, 1'b1, user, $urandom_range(0, 1));
    mem.map_page(FAR_BASE, cfg.identity_map ? FAR_BASE[PADDR_W-1:0] : 56'h00_0040_4000_0000, 2,
                 1'b1, user, $urandom_range(0, 1));
    if (cfg.regimes.size() == 1 && cfg.regimes[0].mode == SATP_SV48)
      mem.map_page(HUGE_BASE, 56'h00_0200_0000_0000, 3, 1'b1, user, 1'b1);
    map_hibits_pages(user);
    setup_probes(user, 1'b1);
  endfunction

  function void emit_function(int label, int index);
    place(label);
    emit_plains($urandom_range(1, 10));
    if ($urandom_range(0, 2) == 0) seg_cond();
    if (index + 1 < function_labels.size() && $urandom_range(0, 1))
      emit_ref(function_labels[$urandom_range(index + 1, function_labels.size() - 1)], FIX_JAL,
               dif_isa::enc_jal(5'd1, 21'd0));
    emit_plains($urandom_range(0, 4));
    emit_return(1'b0);
  endfunction

  function void resolve();
    foreach (fixups[i]) begin
      bit [63:0] offset;
      fixup_t fix;
      fix = fixups[i];
      offset = labels[fix.label] - fix.pc;
      case (fix.form)
        FIX_B: put32(fix.pc, get32(fix.pc) | dif_isa::enc_b(3'b000, 5'd0, 5'd0, offset[12:0]) &
                     32'hfe00_0f80);
        FIX_CB: put16(fix.pc, get16(fix.pc) | dif_isa::enc_cb(1'b0, 3'd0, offset[8:0]) &
                      16'h1c7c);
        FIX_JAL: put32(fix.pc, get32(fix.pc) | dif_isa::enc_jal(5'd0, offset[20:0]));
        default: put16(fix.pc, dif_isa::enc_cj(offset[11:0]));
      endcase
    end
    foreach (indirect_labels[site]) begin
      indirect_rule_t rule;
      int cases[$];
      rule = indirect_rules[site];
      cases = indirect_labels[site];
      rule.count = cases.size();
      foreach (cases[i]) rule.targets[i] = labels[cases[i]];
      indirect_rules[site] = rule;
    end
  endfunction

  function bit [31:0] get32(bit [63:0] va);
    return {get16(va + 2), get16(va)};
  endfunction

  function int pick_segment();
    int weights[52];
    int total;
    int draw;
    weights = '{cfg.w_straight, cfg.w_cond, cfg.w_loop, cfg.w_call, cfg.w_call_return_window,
                cfg.w_recursion, cfg.w_indirect, cfg.w_split, cfg.w_fence_i, cfg.w_sfence,
                cfg.w_satp, cfg.w_system, cfg.w_illegal, cfg.w_fault, cfg.w_cond_pair,
                cfg.w_chain, cfg.w_decay, cfg.w_call_return_branch, cfg.w_switch,
                cfg.w_virtual, cfg.w_itt_chain, cfg.w_region_switch, cfg.w_region_virtual,
                cfg.w_region_spin, cfg.w_nested_loop, cfg.w_biased, cfg.w_wide,
                cfg.w_biased_pairs, cfg.w_set_flood, cfg.w_flood_loop, cfg.w_aligned_runs,
                cfg.w_branch_windows, cfg.w_coroutine, cfg.w_indirect_churn, cfg.w_l2_set_flood,
                cfg.w_swept_prologue, cfg.w_itt_same_offset, cfg.w_loop_pair, cfg.w_loop_alias,
                cfg.w_l2_alias, cfg.w_fault_branch, cfg.w_l2_stale, cfg.w_l2_quiet_loop,
                cfg.w_l2_window_group, cfg.w_loop_gaps, cfg.w_region_alias, cfg.w_useful_alias,
                cfg.w_l2_error_branch, cfg.w_hb_zero, cfg.w_hb_far, cfg.w_hb_edge,
                cfg.w_hb_non_canonical};
    total = 0;
    foreach (weights[i]) total += weights[i];
    draw = $urandom_range(0, total - 1);
    foreach (weights[i]) begin
      if (draw < weights[i]) return i;
      draw -= weights[i];
    end
    return 0;
  endfunction

  // Build the whole image
  function void generate_image();
    bit [63:0] main_base;
    if (cfg.uc_shape_blocks.size() > 0) begin
      generate_loop_shapes();
      return;
    end
    main_base = MAIN_BASE + cfg.code_offset;
    setup_mappings();

    // Place far functions for indirect calls
    cursor = FAR_BASE + cfg.code_offset + 64'h100;
    repeat (3) begin
      far_functions.push_back(cursor);
      emit_plains($urandom_range(1, 6));
      emit_return(1'b0);
      cursor += 64'h40 * $urandom_range(0, 8);
    end
    if (mem.leaves.exists(dif_mem_image::leaf_key(HUGE_BASE, 3))) begin
      cursor = HUGE_BASE + 64'h2000;
      far_functions.push_back(cursor);
      emit_plains($urandom_range(1, 6));
      emit_return(1'b0);
    end

    emit_hibits_regions();

    // Stagger the region cursors over the cache sets
    foreach (region_cursor[i]) region_cursor[i] = REGION_BASE + REGION_BYTES * i + 64'h80 * i;
    next_region = 0;

    // Emit the main loop
    repeat ($urandom_range(4, 8)) function_labels.push_back(new_label());
    cursor = main_base + 2 * $urandom_range(cfg.start_parcel_min, cfg.start_parcel_max);
    start_pc = cursor;
    if (cfg.uc_asid_trips > 0) seg_uc_asid_switch();
    for (int i = 0; i < cfg.segments; i++) begin
      if (emit_uop_cache_segment()) begin
        if (cursor > main_base + 64'h1000 * (MAIN_PAGES - 2)) break;
        continue;
      end
      case (pick_segment())
        0: seg_straight();
        1: seg_cond();
        2: seg_loop();
        3: seg_call();
        4: seg_call_return_window();
        5: seg_recursion();
        6: seg_indirect();
        7: seg_split();
        8: seg_fence_i();
        9: seg_sfence();
        10: seg_satp();
        11: seg_system();
        12: seg_illegal();
        13: seg_fault();
        14: seg_cond_pair();
        15: seg_chain();
        16: seg_decay();
        17: seg_call_return_branch();
        18: seg_switch(1'b0);
        19: seg_switch(1'b1);
        20: seg_itt_chain();
        21: seg_itt_regions(1'b0);
        22: seg_itt_regions(1'b1);
        23: seg_region_spin();
        24: seg_nested_loops();
        25: seg_biased();
        26: seg_wide();
        27: seg_biased_pairs();
        28: seg_set_flood();
        29: seg_flood_loop();
        30: seg_aligned_runs();
        31: seg_branch_windows();
        32: seg_coroutine();
        33: seg_indirect_churn();
        34: seg_l2_set_flood();
        35: seg_swept_prologue();
        36: seg_itt_same_offset($urandom_range(0, 1));
        37: seg_loop_pair();
        38: seg_loop_alias();
        39: seg_l2_alias();
        40: seg_fault_branch();
        41: seg_l2_stale();
        42: seg_l2_quiet_loop();
        43: seg_l2_window_group();
        44: seg_loop_gaps();
        45: seg_region_alias();
        46: seg_useful_alias();
        47: seg_l2_error_branch();
        48: seg_hb_zero();
        49: seg_hb_far();
        50: seg_hb_edge();
        default: seg_hb_non_canonical();
      endcase
      if (cursor > main_base + 64'h1000 * (MAIN_PAGES - 2)) break;
    end

    // Clear the micro-op cache before each pass of the main loop
    if (cfg.pass_sfence) emit32(dif_isa::enc_r(7'b1110011, 3'b000, 7'b0001001, 5'd0, 5'd0, 5'd0));

    begin
      bit [63:0] offset;
      offset = start_pc - cursor;
      emit32(dif_isa::enc_jal(5'd0, offset[20:0]));
    end

    // Emit the near functions and resolve labels
    cursor = FUNC_BASE + cfg.code_offset + 2 * $urandom_range(0, 31);
    foreach (function_labels[i]) emit_function(function_labels[i], i);
    resolve();
    reset();

    // Run the chain for a fixed number of passes
    if (cfg.chain_iterations > 0 && chain_length > 0) begin
      cfg.instructions = cfg.chain_iterations * (chain_length + 1);
      cfg.max_cycles = 6 * cfg.instructions + 50000;
    end
  endfunction

  // Load a replayed path of "<pc> <raw>" lines
  function int load_trace(string path);
    int fd;
    string line;
    bit [63:0] trace_pc;
    bit [31:0] trace_raw;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "%h %h", trace_pc, trace_raw) == 2) begin
        replay_pc.push_back(trace_pc);
        replay_raw.push_back(trace_raw);
      end
    end
    $fclose(fd);
    replay = 1'b1;
    if (replay_pc.size() > 0) start_pc = replay_pc[0];
    reset();
    return replay_pc.size();
  endfunction

  function void reset();
    pc = start_pc;
    return_stack.delete();
    ras_depth = 0;
    cond_count.delete();
    loop_iteration.delete();
    loop_trip.delete();
    loop_entries.delete();
    indirect_count.delete();
    last_outcome.delete();
    replay_index = 0;
    resume_armed = 1'b0;
    have_peek = 1'b0;
  endfunction

  function void invalidate();
    have_peek = 1'b0;
  endfunction

  function bit bad_line(bit [PADDR_W-1:0] pa);
    return bad_lines.exists(line_of(pa));
  endfunction

  // Fetch permission of one parcel under the current regime
  function bit fetch_fault(bit [63:0] va, output exc_cause_e cause);
    leaf_t leaf;
    bit sv48;
    bit [PADDR_W-1:0] pa;
    cause = EXC_FETCH_PAGE;
    if (!mem.translating()) begin
      cause = EXC_FETCH_ACCESS;
      if (va[63:48] != '0) return 1'b1;
      return bad_line(va[PADDR_W-1:0]);
    end
    sv48 = mem.satp_mode == SATP_SV48;
    if (sv48 ? (va[63:47] != '0 && va[63:47] != '1) : (va[63:38] != '0 && va[63:38] != '1))
      return 1'b1;
    if (!mem.find_leaf(va, sv48, leaf)) return 1'b1;
    if (leaf.status == TLB_PAGE_FAULT) return 1'b1;
    if (leaf.status == TLB_ACCESS_FAULT) begin
      cause = EXC_FETCH_ACCESS;
      return 1'b1;
    end
    if (!leaf.x || leaf.u != (mem.priv == PRIV_U)) return 1'b1;
    void'(mem.to_pa(va, pa));
    cause = EXC_FETCH_ACCESS;
    return bad_line(pa);
  endfunction

  // First faulting parcel of a block for the predictor model. Check the block start and the
  // start of its second line, because a fault covers a whole line or page.
  virtual function int first_fault(bit [63:0] start);
    exc_cause_e cause;
    int split;
    if (fetch_fault(start, cause)) return 0;
    split = (64 - int'(start[5:0])) / 2;
    if (split < PARCELS && fetch_fault(start + 64'(2 * split), cause)) return split;
    return PARCELS;
  endfunction

  function bit cond_taken(bit [63:0] at, output int trip);
    cond_rule_t rule;
    int count;
    trip = 0;
    if (!cond_rules.exists(at)) return 1'b0;
    rule = cond_rules[at];
    count = cond_count.exists(at) ? cond_count[at] : 0;
    case (rule.rule)
      DIR_ALWAYS: return 1'b1;
      DIR_NEVER: return 1'b0;
      DIR_PATTERN: return rule.pattern[count % rule.period];
      DIR_BIAS: return (mix(at ^ 64'(cfg.seed), count) % 100) < rule.bias;
      DIR_RECURSE: return return_stack.size() >= rule.depth;
      DIR_COPY: return last_outcome.exists(rule.source) ? last_outcome[rule.source] : 1'b0;
      default: begin
        int iteration;
        iteration = loop_iteration.exists(at) ? loop_iteration[at] : 0;
        trip = rule.trip_min;
        if (rule.rule == DIR_LOOP_VARYING) begin
          if (iteration == 0) begin
            int entries;
            entries = loop_entries.exists(at) ? loop_entries[at] : 0;
            trip = rule.trip_min + int'(mix(at, entries) % (rule.trip_max - rule.trip_min + 1));
          end else begin
            trip = loop_trip[at];
          end
        end
        return iteration + 1 < trip;
      end
    endcase
  endfunction

  function bit [63:0] indirect_target(bit [63:0] at);
    indirect_rule_t rule;
    int count;
    if (!indirect_rules.exists(at)) return at + 4;
    rule = indirect_rules[at];
    if (rule.count == 0) return at + 4;
    if (rule.selector_count > 0) begin
      int index;
      index = 0;
      for (int i = 0; i < rule.selector_count; i++)
        if (last_outcome.exists(rule.selectors[i]) && last_outcome[rule.selectors[i]])
          index += 1 << i;
      return rule.targets[index % rule.count];
    end
    count = indirect_count.exists(at) ? indirect_count[at] : 0;
    if (rule.random_order) return rule.targets[mix(at, count) % rule.count];
    return rule.targets[count % rule.count];
  endfunction

  // Next instruction of the correct path, without consuming it
  function path_entry_t peek();
    path_entry_t entry;
    bit [15:0] low;
    bit [63:0] direct;
    int trip;
    exp_decode_t decoded;
    if (have_peek) return peeked;
    entry.pc = pc;
    entry.fault = 1'b0;
    entry.second_half_fault = 1'b0;
    entry.illegal = 1'b0;
    entry.taken = 1'b0;
    entry.kind = K_PLAIN;
    entry.exc_cause = EXC_FETCH_PAGE;
    entry.exc_tval = '0;
    if (replay) begin
      if (replay_index < replay_raw.size()) entry.raw = replay_raw[replay_index];
      else entry.raw = 32'h0000_0013;
      entry.pc = (replay_index < replay_pc.size()) ? replay_pc[replay_index] : pc;
      entry.rvc = dif_isa::is_rvc(entry.raw[15:0]);
      if (entry.rvc) entry.raw[31:16] = '0;
    end else begin
      if (fetch_fault(pc, entry.exc_cause)) begin
        entry.fault = 1'b1;
        entry.exc_tval = pc;
        entry.raw = '0;
        entry.rvc = 1'b0;
        entry.next_pc = resume_armed ? pending_resume : pc + 4;
        peeked = entry;
        have_peek = 1'b1;
        return entry;
      end
      low = mem.read_parcel(pc);
      entry.rvc = dif_isa::is_rvc(low);
      entry.raw = entry.rvc ? {16'h0, low} : {mem.read_parcel(pc + 2), low};
      if (!entry.rvc && fetch_fault(pc + 2, entry.exc_cause)) begin
        entry.fault = 1'b1;
        entry.second_half_fault = 1'b1;
        entry.exc_tval = pc + 2;
        entry.raw = {16'h0, low};
        entry.next_pc = resume_armed ? pending_resume : pc + 4;
        peeked = entry;
        have_peek = 1'b1;
        return entry;
      end
    end
    decoded = dif_decode_model::decode(entry.raw, entry.rvc);
    entry.illegal = decoded.illegal;
    entry.next_pc = entry.pc + (entry.rvc ? 2 : 4);
    if (!entry.illegal) begin
      entry.kind = dif_isa::classify(entry.raw, entry.rvc, entry.pc, direct);
      case (entry.kind)
        K_COND: begin
          if (!replay) entry.taken = cond_taken(entry.pc, trip);
          else entry.taken = next_replay_pc() != entry.next_pc;
          if (entry.taken) entry.next_pc = direct;
        end
        K_JUMP, K_CALL: begin
          entry.taken = 1'b1;
          entry.next_pc = direct;
        end
        K_RET: begin
          entry.taken = 1'b1;
          if (return_stack.size() > 0) entry.next_pc = return_stack[$];
        end
        K_IJUMP, K_ICALL: begin
          entry.taken = 1'b1;
          entry.next_pc = indirect_target(entry.pc);
        end
        default: ;
      endcase
    end
    if (replay) begin
      entry.next_pc = next_replay_pc();
      if (entry.kind == K_PLAIN || entry.illegal) entry.taken = 1'b0;
    end
    peeked = entry;
    have_peek = 1'b1;
    return entry;
  endfunction

  function bit [63:0] next_replay_pc();
    if (replay_index + 1 < replay_pc.size()) return replay_pc[replay_index + 1];
    return pc + (dif_isa::is_rvc(replay_raw[replay_index][15:0]) ? 2 : 4);
  endfunction

  function bit done_replay();
    return replay && replay_index >= replay_pc.size();
  endfunction

  // Advance past the peeked instruction and apply its side effects
  function void consume();
    path_entry_t entry;
    int trip;
    entry = peek();
    if (!entry.fault && !entry.illegal) begin
      case (entry.kind)
        K_COND: begin
          if (cond_rules.exists(entry.pc)) begin
            cond_rule_t rule;
            rule = cond_rules[entry.pc];
            void'(cond_taken(entry.pc, trip));
            if (rule.rule == DIR_LOOP_FIXED || rule.rule == DIR_LOOP_VARYING) begin
              if (!loop_iteration.exists(entry.pc) || loop_iteration[entry.pc] == 0)
                loop_trip[entry.pc] = trip;
              if (entry.taken) begin
                loop_iteration[entry.pc] = (loop_iteration.exists(entry.pc) ?
                                            loop_iteration[entry.pc] : 0) + 1;
              end else begin
                loop_iteration[entry.pc] = 0;
                loop_entries[entry.pc] = (loop_entries.exists(entry.pc) ?
                                          loop_entries[entry.pc] : 0) + 1;
              end
            end
          end
          cond_count[entry.pc] = (cond_count.exists(entry.pc) ? cond_count[entry.pc] : 0) + 1;
          last_outcome[entry.pc] = entry.taken;
        end
        K_CALL: begin
          return_stack.push_back(entry.pc + (entry.rvc ? 2 : 4));
          if (ras_depth < RAS_DEPTH) ras_depth++;
        end
        K_ICALL: begin
          if (dif_isa::coroutine_swap(entry.raw, entry.rvc)) begin
            if (return_stack.size() > 0) void'(return_stack.pop_back());
            if (ras_depth > 0) ras_depth--;
          end
          return_stack.push_back(entry.pc + (entry.rvc ? 2 : 4));
          if (ras_depth < RAS_DEPTH) ras_depth++;
          indirect_count[entry.pc] = (indirect_count.exists(entry.pc) ?
                                      indirect_count[entry.pc] : 0) + 1;
        end
        K_RET: begin
          if (return_stack.size() > 0) void'(return_stack.pop_back());
          if (ras_depth > 0) ras_depth--;
        end
        K_IJUMP: begin
          indirect_count[entry.pc] = (indirect_count.exists(entry.pc) ?
                                      indirect_count[entry.pc] : 0) + 1;
          if (resume_after.exists(entry.pc)) begin
            pending_resume = resume_after[entry.pc];
            resume_armed = 1'b1;
          end
        end
        default: ;
      endcase
    end
    if (entry.fault) resume_armed = 1'b0;
    pc = entry.next_pc;
    replay_index++;
    have_peek = 1'b0;
  endfunction

  // Toggle a patched instruction, optionally in a new copy of its page
  function void apply_patch(bit [63:0] fence_pc, bit remap);
    patch_t patch;
    int index;
    if (!fence_patch.exists(fence_pc)) return;
    index = fence_patch[fence_pc];
    patch = patches[index];
    if (remap && (cfg.identity_map || !mem.translating())) return;
    if (remap) begin
      bit [63:0] page;
      bit [PADDR_W-1:0] old_pa;
      bit [PADDR_W-1:0] new_pa;
      leaf_t leaf;
      page = {patch.pc[63:12], 12'h000};
      if (!mem.find_leaf(page, 1'b1, leaf) || leaf.level != 0) return;
      begin
        old_pa = leaf.pbase;
        new_pa = alloc_page();
        for (int i = 0; i < 4096; i++)
          mem.write_byte_pa(new_pa + i, mem.read_byte_pa(old_pa + i));
        mem.map_page(page, new_pa, 0, leaf.x, leaf.u, 1'b0, leaf.status);
      end
    end
    patch.current ^= 1;
    mem.hold_parcel(patch.pc);
    mem.hold_parcel(patch.pc + 2);
    put32(patch.pc, patch.variants[patch.current]);
    patches[index] = patch;
    have_peek = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Segments of the predictor rule tests
  // ---------------------------------------------------------------------------

  localparam bit [63:0] ALIGNED_BASE = 64'h0000_0000_0061_0000;
  localparam bit [63:0] ALIGNED_AREA_BYTES = 64'h0000_0000_0000_1000;
  localparam int ALIGNED_AREAS = 16;
  localparam bit [63:0] WINDOW_BASE = 64'h0000_0000_0062_0000;
  localparam int WINDOW_SLOTS = 1024;
  localparam bit [63:0] COROUTINE_BASE = 64'h0000_0000_0063_0000;
  localparam bit [63:0] COROUTINE_END = 64'h0000_0000_0063_8000;
  localparam bit [63:0] ALIAS_BASE = 64'h0000_0000_0063_8000;
  localparam bit [63:0] ALIAS_PARTNER = 64'h0000_0000_0000_2002;
  localparam int ALIAS_SLOTS = 32;
  localparam bit [63:0] L2_FLOOD_BASE = 64'h0000_0000_0064_8000;
  localparam bit [63:0] L2_FLOOD_BYTES = 64'h0000_0000_0001_8000;
  localparam bit [63:0] SAME_OFFSET_BASE = 64'h0000_0000_0008_0000;

  // Blocks and sites that the rule checks follow
  bit aligned_blocks[bit [63:0]];
  int stable_end[bit [63:0]];
  int early_alternating[bit [63:0]];
  bit coroutine_swaps[bit [63:0]];
  bit churn_sites[bit [63:0]];
  bit decide_sites[bit [63:0]];
  int next_aligned;
  int next_window;
  int next_alias;
  int next_same_offset;
  bit [63:0] coroutine_cursor;
  bit l2_flood_used[bit [63:0]];

  // BTB sets of a block start as the specification hashes them
  static function int btb_l1_set(bit [63:0] start);
    return int'(start[12:5] ^ {start[4:1], 4'b0000});
  endfunction

  static function int btb_l2_set(bit [63:0] start);
    return int'(start[14:5] ^ {start[4:1], 6'b000000});
  endfunction

  // Straight runs at several alignments, each 32-byte window holding one never-taken branch, so
  // that every block falls through to the block 32 bytes on and keeps a BTB entry
  function void seg_aligned_runs();
    int alignments[$];
    int next;
    if (next_aligned + cfg.aligned_runs > ALIGNED_AREAS) begin
      seg_straight();
      return;
    end
    for (int a = 0; a < 16; a++) alignments.push_back(a);
    alignments.shuffle();
    next = new_label();
    emit_jump(next, 1'b0);

    // Emit the runs, each ending in a jump to the next one
    for (int r = 0; r <= cfg.aligned_runs; r++) begin
      bit [63:0] start;
      bit [63:0] main_cursor;
      if (r == cfg.aligned_runs) begin
        place(next);
        break;
      end
      main_cursor = cursor;
      start = ALIGNED_BASE + ALIGNED_AREA_BYTES * next_aligned + 64'd2 * alignments[r];
      next_aligned++;
      cursor = start;
      place(next);
      next = new_label();
      for (int b = 0; b < cfg.aligned_blocks; b++) begin
        bit [63:0] window;
        int skip;
        window = start + 64'd32 * b;
        aligned_blocks[window] = 1'b1;
        emit_plains($urandom_range(0, 3));
        skip = new_label();
        emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
        emit_plain();
        place(skip);
        if (b + 1 == cfg.aligned_blocks) emit_jump(next, 1'b0);
        fill_to(window + 32);
      end
      cursor = main_cursor;
    end
  endfunction

  // Windows reached by a jump, either with three branches or with an alternating branch that
  // skips the never-taken branch behind it
  function void seg_branch_windows();
    bit [63:0] main_cursor;
    int next;
    if (next_window + cfg.window_count > WINDOW_SLOTS) begin
      seg_straight();
      return;
    end
    next = new_label();
    emit_jump(next, 1'b0);
    main_cursor = cursor;
    for (int w = 0; w < cfg.window_count; w++) begin
      bit [63:0] window;
      window = WINDOW_BASE + 64'd64 * next_window + 64'd2 * $urandom_range(0, 3);
      next_window++;
      cursor = window;
      place(next);
      next = new_label();
      if ($urandom_range(0, 99) < cfg.three_branch_percent)
        emit_three_branch_window(window, next, w + 1 == cfg.window_count);
      else emit_alternating_window(window, next, w + 1 == cfg.window_count);
    end
    cursor = main_cursor;
    place(next);
  endfunction

  // Two never-taken branches and a jump to the next window, all in one window. The last window
  // returns to the main code, which a compressed jump cannot reach.
  function void emit_three_branch_window(bit [63:0] window, int next, bit last);
    int skip;
    emit_plains($urandom_range(0, 1));
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
    emit_plain();
    place(skip);
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
    stable_end[window] = int'((cursor - 2 - window) >> 1);
    emit_plain();
    place(skip);
    emit_jump(next, $urandom_range(0, 1) && !last);
  endfunction

  // A branch that alternates and, when taken, skips a never-taken branch. The jump to the next
  // window lies in the window after it, so the block holds two branches only.
  function void emit_alternating_window(bit [63:0] window, int next, bit last);
    cond_rule_t rule;
    int over;
    int skip;
    emit_plains($urandom_range(0, 1));
    over = new_label();
    rule = fixed_rule(DIR_PATTERN, 1);
    rule.pattern = 32'h5555_5555;
    rule.period = 2;
    emit_cond_forward(over, rule, 1'b1);
    emit_plain();
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
    early_alternating[window] = int'((cursor - 2 - window) >> 1);
    emit_plain();
    place(skip);
    place(over);
    emit_plain();
    fill_to(window + 32);
    emit_jump(next, $urandom_range(0, 1) && !last);
  endfunction

  // JALR through a link register to a label, with rd and rs1 given
  function void emit_link_jump(bit [4:0] rd, bit [4:0] rs1, int label);
    indirect_rule_t rule;
    bit [63:0] site;
    int labels_of_site[$];
    site = cursor;
    rule.count = 1;
    rule.random_order = 1'b0;
    rule.selector_count = 0;
    indirect_rules[site] = rule;
    labels_of_site.push_back(label);
    indirect_labels[site] = labels_of_site;
    if (rd == 5'd1 && rs1 != 5'd1 && $urandom_range(0, 1)) emit16(dif_isa::enc_cjr(rs1, 1'b1));
    else emit32(dif_isa::enc_jalr(rd, rs1, 12'd0));
    if (dif_isa::coroutine_swap(get32(site), dif_isa::is_rvc(get16(site))))
      coroutine_swaps[site] = 1'b1;
  endfunction

  // Call a function that runs two coroutines. The first starts the second with a call through
  // x5, then each resumes the other with a JALR whose rd and rs1 are x1 and x5, which pops the
  // other's resume address and pushes its own. The second ends with a return through x5, and the
  // first returns to the caller. A JALR through x1 into x1 calls a function on the way.
  function void seg_coroutine();
    bit [63:0] main_cursor;
    int first_resume[$];
    int second_resume[$];
    int entry;
    int swaps;
    if (coroutine_cursor == 0) coroutine_cursor = COROUTINE_BASE + 64'd2 * $urandom_range(0, 15);
    if (coroutine_cursor + 64'h400 > COROUTINE_END) begin
      seg_call();
      return;
    end
    entry = new_label();
    emit_ref(entry, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    emit_plains($urandom_range(0, 2));
    main_cursor = cursor;
    cursor = coroutine_cursor;
    swaps = $urandom_range(cfg.coroutine_swaps_min, cfg.coroutine_swaps_max);
    for (int j = 0; j <= swaps; j++) begin
      first_resume.push_back(new_label());
      second_resume.push_back(new_label());
    end

    // Emit the first coroutine
    place(entry);
    emit_plains($urandom_range(1, 3));
    emit_ref(second_resume[0], FIX_JAL, dif_isa::enc_jal(5'd5, 21'd0));
    for (int j = 1; j < swaps; j++) begin
      place(first_resume[j]);
      emit_plains($urandom_range(1, 4));
      if ($urandom_range(0, 3) == 0) emit_random_skip();
      emit_link_jump(5'd5, 5'd1, second_resume[j]);
    end
    place(first_resume[swaps]);
    emit_plains($urandom_range(1, 3));
    if ($urandom_range(0, 1))
      emit_link_jump(5'd1, 5'd1, function_labels[$urandom_range(0, function_labels.size() - 1)]);
    emit_return(1'b0);

    // Emit the second coroutine
    for (int j = 0; j < swaps; j++) begin
      place(second_resume[j]);
      emit_plains($urandom_range(1, 4));
      if ($urandom_range(0, 3) == 0) emit_random_skip();
      if (j + 1 < swaps) emit_link_jump(5'd1, 5'd5, first_resume[j + 1]);
      else emit_return(1'b1);
    end
    coroutine_cursor = (cursor + 64'd63) & ~64'd63;
    cursor = main_cursor;
  endfunction

  // Loop around an indirect jump whose target changes at random among several cases, so that
  // ITTAGE keeps providing the block's target and the committed target keeps changing
  function void seg_indirect_churn();
    bit [63:0] top;
    bit [63:0] site;
    bit [63:0] offset;
    bit [63:0] no_targets[$];
    int cases[$];
    int merge;
    top = cursor;
    merge = new_label();
    repeat ($urandom_range(4, 8)) cases.push_back(new_label());
    emit_plains($urandom_range(1, 3));
    site = cursor;
    emit_indirect(no_targets, 1'b0, 1'b1);
    indirect_labels[site] = cases;
    churn_sites[site] = 1'b1;
    foreach (cases[i]) begin
      place(cases[i]);
      emit_plains($urandom_range(1, 3));
      emit_jump(merge, 1'b0);
    end
    place(merge);
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.churn_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loop through blocks that share one L2 BTB set, and so one L1 BTB set, each with an alternating branch before its jump, so that their entries change
  // and the L2 is written by many blocks of one set in a few cycles
  function void seg_l2_set_flood();
    bit [63:0] top;
    bit [63:0] base;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] starts[$];
    int next;
    top = cursor;
    base = L2_FLOOD_BASE + 64'd2 * $urandom_range(0, 15) + 64'd64 * $urandom_range(0, 31);
    for (bit [63:0] candidate = base; candidate < L2_FLOOD_BASE + L2_FLOOD_BYTES &&
         starts.size() < cfg.l2_flood_blocks; candidate += 64'd32) begin
      if (btb_l2_set(candidate) != btb_l2_set(base)) continue;
      if (l2_flood_used.exists(candidate >> 6) || l2_flood_used.exists((candidate >> 6) + 1))
        continue;
      starts.push_back(candidate);
    end
    if (starts.size() < 9) begin
      seg_wide();
      return;
    end
    foreach (starts[i]) begin
      l2_flood_used[starts[i] >> 6] = 1'b1;
      l2_flood_used[(starts[i] >> 6) + 1] = 1'b1;
    end
    next = new_label();
    emit_jump(next, 1'b0);
    main_cursor = cursor;

    // Emit the blocks
    foreach (starts[k]) begin
      cond_rule_t rule;
      int skip;
      cursor = starts[k];
      place(next);
      next = new_label();
      skip = new_label();
      rule = fixed_rule(DIR_PATTERN, 1);
      rule.pattern = 32'h5555_5555;
      rule.period = 2;
      emit_cond_forward(skip, rule, 1'b1);
      emit_plain();
      place(skip);
      emit_jump(next, 1'b0);
    end

    // Return to the main loop and close it
    cursor = main_cursor;
    place(next);
    emit_plains($urandom_range(1, 2));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.flood_passes);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Code at the program start with never-taken branches and indirect jumps, run four times
  // through an indirect jump, so that the global history stays zero and the tag hashes of the
  // first tagged tables are 0 before any allocation. Mixed code follows.
  function void seg_swept_prologue();
    bit [63:0] site;
    bit [63:0] no_targets[$];
    int loop_targets[$];
    int top;
    int leave;
    top = new_label();
    leave = new_label();
    place(top);
    for (int i = 0; i < cfg.swept_windows; i++) begin
      int skip;
      emit_plains($urandom_range(0, 2));
      skip = new_label();
      emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
      emit_plain();
      place(skip);
      if (i % 3 == 2) begin
        int targets[$];
        targets.push_back(new_label());
        site = cursor;
        emit_indirect(no_targets, 1'b0, 1'b0);
        indirect_labels[site] = targets;
        emit_plains($urandom_range(1, 2));
        place(targets[0]);
      end
    end
    repeat (3) loop_targets.push_back(top);
    loop_targets.push_back(leave);
    site = cursor;
    emit_indirect(no_targets, 1'b0, 1'b0);
    indirect_labels[site] = loop_targets;
    place(leave);

    // Mixed code behind the prologue
    repeat (cfg.swept_tail) begin
      case ($urandom_range(0, 4))
        0: seg_cond();
        1: seg_cond_pair();
        2: seg_loop();
        3: seg_indirect();
        default: seg_call();
      endcase
    end
  endfunction

  // Switch as in seg_itt_regions, with every case at one offset in a different region, so that
  // a region pointer that takes over a replaced region's slot meets an entry with a matching
  // offset
  function void seg_itt_same_offset(bit call);
    bit [63:0] selectors[$];
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] place_offset;
    int cases[$];
    int count;
    int merge;

    // Open the pass with a fixed filler and the selectors
    count = 2;
    top = cursor;
    emit_filler(ITT_FILLER_BITS);
    fill_to((cursor + 31) & ~64'd31);
    for (int i = 0; i < count; i++) begin
      cond_rule_t rule;
      rule = fixed_rule(DIR_BIAS, 1);
      rule.bias = 50;
      selectors.push_back(cursor);
      emit_window_branch(rule);
    end

    // Emit the site
    emit_plains($urandom_range(0, 2));
    for (int i = 0; i < 4; i++) cases.push_back(new_label());
    merge = new_label();
    emit_correlated(selectors, cases, call);
    if (call) emit_jump(merge, 1'b0);
    main_cursor = cursor;

    // Place every case at the same offset of the next regions
    place_offset = SAME_OFFSET_BASE + 64'h100 * next_same_offset;
    next_same_offset++;
    foreach (cases[i]) begin
      int region;
      region = next_region;
      next_region = (next_region + 1) % TARGET_REGIONS;
      cursor = REGION_BASE + REGION_BYTES * region + place_offset;
      place(cases[i]);
      emit_plains($urandom_range(1, 4));
      if (call) begin
        emit_return(1'b0);
      end else begin
        bit [63:0] site;
        bit [63:0] no_targets[$];
        int back[$];
        site = cursor;
        back.push_back(merge);
        emit_indirect(no_targets, 1'b0, 1'b0);
        indirect_labels[site] = back;
      end
    end

    // Close the loop
    cursor = main_cursor;
    place(merge);
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.switch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Three nested loops whose two inner back edges share one 32-byte block with no other branch.
  // The inner body runs past 32 bytes, so the block that holds both edges never holds the
  // random branch of the body. When P3 turns the inner edge not taken at its exit, the middle
  // edge becomes slot 1 of the block.
  function void seg_loop_pair();
    bit [63:0] outer_top;
    bit [63:0] middle_top;
    bit [63:0] inner_top;
    bit [63:0] offset;
    bit [63:0] edge_pc;
    outer_top = cursor;
    emit_plains($urandom_range(1, 2));
    middle_top = cursor;
    emit_plains($urandom_range(1, 2));
    inner_top = cursor;
    emit_random_skip();
    fill_to(inner_top + 32 + 64'd2 * $urandom_range(0, 8));

    // Close the inner and the middle loop back to back
    edge_pc = cursor;
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED,
                                    $urandom_range(cfg.inner_trip_min, cfg.inner_trip_max));
    offset = inner_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    loop_sites[cursor] = 1'b1;
    decide_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED,
                                    $urandom_range(cfg.outer_trip_min, cfg.outer_trip_max));
    offset = middle_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd9, 5'd0, offset[12:0]));

    // Close the outer loop in a window of its own
    fill_to(inner_top + 64);
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(3, 5));
    offset = outer_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // A loop whose back edge opens a block reached by a jump, and a never-taken branch that
  // opens a block 0x2002 bytes away, which the loop body visits. Both are slot 0 of blocks whose
  // starts differ in bits 1 and 13 only, so they share one T0 counter. The never-taken branch
  // pulls the counter down, an iteration of the loop mispredicts, and the loop entry is then
  // allocated with the wrong direction. A random branch in the body keeps TAGE from learning
  // the exit.
  function void seg_loop_alias();
    bit [63:0] outer_top;
    bit [63:0] loop_top;
    bit [63:0] block;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    int station;
    int edge_block;
    int back;
    int enter;
    int skip;
    if (next_alias >= ALIAS_SLOTS) begin
      seg_loop_pair();
      return;
    end
    station = new_label();
    edge_block = new_label();
    back = new_label();
    enter = new_label();

    // Enter the loop out of line, inside an outer loop
    outer_top = cursor;
    emit_plains($urandom_range(1, 2));
    emit_jump(enter, 1'b0);
    fill_to((cursor + 31) & ~64'd31);
    place(back);
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(4, 8));
    offset = outer_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    main_cursor = cursor;

    // Emit the loop top and its jump to the station
    cursor = ALIAS_BASE + 64'h100 * next_alias + 64'd2 * $urandom_range(0, 3);
    next_alias++;
    place(enter);
    loop_top = cursor;
    emit_random_skip();
    emit_plains($urandom_range(0, 1));
    emit_jump(station, 1'b0);

    // Emit the block of the back edge, then the jump out of the loop
    fill_to((cursor + 31) & ~64'd31);
    block = cursor;
    place(edge_block);
    emit_plains($urandom_range(1, 2));
    loop_sites[cursor] = 1'b1;
    decide_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED,
                                    $urandom_range(cfg.inner_trip_min, cfg.inner_trip_max));
    offset = loop_top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    emit_jump(back, 1'b0);

    // Emit the station with the never-taken branch
    cursor = block ^ ALIAS_PARTNER;
    place(station);
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
    emit_plain();
    place(skip);
    emit_jump(edge_block, 1'b0);
    cursor = main_cursor;
  endfunction

  // Micro-op cache segments

  // Page before a carry-in block at a page start, with one copy of it for each of two ASIDs. The
  // copies differ only in the first half of the carried instruction.
  typedef struct {
    bit [63:0]        page;
    bit [63:0]        half_pc;
    bit [15:0]        second_half;
    bit               copied;
    bit               retired;
    bit [PADDR_W-1:0] copies[2];
  } asid_page_t;

  // Fence sites that the back end replays until their block comes from the micro-op cache, and
  // returns that end the exit block of a called loop
  bit uc_fence_sites[bit [63:0]];
  bit uc_return_sites[bit [63:0]];
  asid_page_t uc_asid_pages[$];
  bit [1:0] uc_sfence_sites;

  // Draw a micro-op cache segment for the given share of segments
  function bit emit_uop_cache_segment();
    int weights[5];
    int total;
    int draw;
    if (cfg.uc_percent == 0) return 1'b0;
    if ($urandom_range(0, 99) >= cfg.uc_percent) return 1'b0;
    weights = '{cfg.w_uc_kernel, cfg.w_uc_called_loop, cfg.w_uc_end, cfg.w_uc_fence,
                cfg.w_uc_page_carry};
    total = 0;
    foreach (weights[i]) total += weights[i];
    draw = $urandom_range(0, total - 1);
    foreach (weights[i]) begin
      if (draw < weights[i]) begin
        case (i)
          0: seg_uc_kernel();
          1: seg_uc_called_loop();
          2: seg_uc_end();
          3: seg_uc_fence();
          default: seg_uc_page_carry();
        endcase
        return 1'b1;
      end
      draw -= weights[i];
    end
    return 1'b0;
  endfunction

  function void emit_back_edge(bit [63:0] top, int trip);
    bit [63:0] offset;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, trip);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Loop whose body fills whole 32-byte blocks, so that every block of a trip after the first
  // holds eight micro-ops or more
  function void seg_uc_kernel();
    bit [63:0] top;
    int blocks;
    blocks = $urandom_range(cfg.uc_kernel_blocks_min, cfg.uc_kernel_blocks_max);
    top = cursor;
    fill_to(top + 32 * blocks - 4);
    emit_back_edge(top, $urandom_range(cfg.uc_trip_min, cfg.uc_trip_max));
  endfunction

  // Entry of each loop shape, and the micro-op count and loop position of each of its blocks
  bit [63:0] shape_entries[$];
  int shape_block_uops[bit [63:0]];
  int shape_block_position[bit [63:0]];

  // Fill a 32-byte block exactly with the given number of instructions, compressed and 32-bit in
  // random order
  function void emit_full_block(int uops);
    int wide;
    int narrow;
    wide = 16 - uops;
    narrow = 2 * uops - 16;
    while (wide + narrow > 0) begin
      if (narrow == 0 || (wide > 0 && $urandom_range(1, wide + narrow) <= wide)) begin
        emit32(dif_isa::random_plain32());
        wide--;
      end else begin
        emit16(dif_isa::random_plain16());
        narrow--;
      end
    end
  endfunction

  // Loops of the shape test, each on a page of its own from a random 32-byte window, with every
  // block in a window of its own. A block of eight micro-ops or more that is not the last falls
  // through. Any other block holds compressed instructions and ends with a C.J to the next block,
  // the last one to the first.
  function void generate_loop_shapes();
    int first;
    setup_mappings();
    first = 0;
    foreach (cfg.uc_shape_blocks[shape]) begin
      int entry;
      int blocks;
      blocks = cfg.uc_shape_blocks[shape];
      entry = new_label();
      cursor = MAIN_BASE + 64'h1000 * shape + 32 * $urandom_range(0, 128 - blocks);
      shape_entries.push_back(cursor);
      place(entry);
      for (int block = 0; block < blocks; block++) begin
        bit [63:0] start;
        int uops;
        int next;
        start = cursor;
        uops = cfg.uc_shape_uops[first + block];
        shape_block_uops[start] = uops;
        shape_block_position[start] = block;
        if (uops >= 8 && block < blocks - 1) begin
          emit_full_block(uops);
          continue;
        end
        next = block == blocks - 1 ? entry : new_label();
        repeat (uops - 1) emit16(dif_isa::random_plain16());
        emit_jump(next, 1'b1);
        cursor = start + 32;
        if (block < blocks - 1) place(next);
      end
      first += blocks;
    end
    start_pc = shape_entries[0];
    resolve();
    reset();
  endfunction

  // Called loop of one 32-byte block whose back edge ends in parcel 15, and an exit block that
  // returns. The first trip falls through on the wrong path into the exit block, which is thus
  // decoded before the correct path first reaches it at the loop exit.
  function void seg_uc_called_loop();
    int over;
    int entry;
    bit [63:0] top;
    over = new_label();
    entry = new_label();
    emit_jump(over, 1'b0);
    place(entry);
    top = cursor;
    fill_to(top + 28);
    emit_back_edge(top, $urandom_range(2, 8));
    emit_plains($urandom_range(0, 2));
    uc_return_sites[cursor] = 1'b1;
    emit_return(1'b0);
    place(over);
    repeat ($urandom_range(1, 3)) begin
      emit_plains($urandom_range(0, 3));
      emit_ref(entry, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
    end
  endfunction

  // Loop whose first block holds an early branch that is taken and not taken in long stretches,
  // so that the block is filled while it ends early and later runs to parcel 15
  function void seg_uc_end();
    cond_rule_t rule;
    int skip;
    int stretch;
    bit [63:0] top;
    skip = new_label();
    stretch = $urandom_range(3, 16);
    rule = fixed_rule(DIR_PATTERN, 1);
    rule.period = 2 * stretch;
    rule.pattern = (32'd1 << stretch) - 1;
    top = cursor;
    emit_plains($urandom_range(0, 3));
    emit_cond_forward(skip, rule, 1'b1);
    fill_to(top + 32);
    emit_plains($urandom_range(0, 3));
    place(skip);
    emit_plains($urandom_range(1, 3));
    emit_back_edge(top, $urandom_range(4 * stretch, 8 * stretch));
  endfunction

  // Loop around a FENCE.I or SFENCE.VMA and the code that it patches
  function void seg_uc_fence();
    bit [63:0] top;
    bit [63:0] fence_pc;
    bit [4:0] rs1;
    bit [4:0] rs2;
    top = cursor;
    emit_plains($urandom_range(0, 8));
    fence_pc = cursor;
    if ($urandom_range(0, 99) < cfg.uc_sfence_percent) begin
      // Take the operand forms in turn, so that a few sites give all four
      void'($urandom_range(0, 1));
      void'($urandom_range(0, 1));
      rs1 = uc_sfence_sites[0] ? 5'd10 : 5'd0;
      rs2 = uc_sfence_sites[1] ? 5'd11 : 5'd0;
      uc_sfence_sites++;
      emit32(dif_isa::enc_r(7'b1110011, 3'b000, 7'b0001001, 5'd0, rs1, rs2));
    end else begin
      emit32(32'h0000_100f);
    end
    uc_fence_sites[fence_pc] = 1'b1;
    if ($urandom_range(0, 99) < cfg.uc_jump_patch_percent) add_jump_patch(fence_pc, 1'b1);
    else add_patch(fence_pc);
    emit_plains($urandom_range(0, 8));
    emit_back_edge(top, $urandom_range(cfg.uc_trip_min, cfg.uc_trip_max));
  endfunction

  // Short loops at a page boundary, each of which the cache must never supply: a block that takes
  // a 32-bit instruction carried from the last parcel of the page before, a block that crosses
  // the boundary, and a jump to a faulting address
  function void seg_uc_page_carry();
    bit [63:0] boundary;
    bit [63:0] top;
    if (!cfg.uc_page_loops) begin
      void'(emit_page_carry(3));
      return;
    end
    case ($urandom_range(0, 3))
      0, 1: top = emit_page_carry(1);
      2: begin
        boundary = approach_boundary(4096, 2 * $urandom_range(2, 12), 1);
        top = cursor;
        fill_to(boundary + 2 * $urandom_range(4, 12));
      end
      default: begin
        top = cursor;
        seg_fault();
      end
    endcase
    emit_back_edge(top, $urandom_range(2, 4));
  endfunction

  // Run from an aligned window before a page boundary into a 32-bit instruction carried across
  // it, whose page gets a copy for each ASID, and return the start of the last window
  function bit [63:0] emit_page_carry(int windows);
    bit [63:0] boundary;
    bit [31:0] carried;
    asid_page_t page;
    boundary = approach_boundary(4096, 2, windows);
    carried = dif_isa::enc_i(7'b0010011, 3'b000, 5'd6, 5'($urandom_range(8, 31)),
                             12'($urandom));
    page = '{default: 0};
    page.page = boundary - 64'h1000;
    page.half_pc = cursor;
    page.second_half = carried[15:0] ^ 16'h0080;
    uc_asid_pages.push_back(page);
    emit32(carried);
    emit_plains($urandom_range(1, 6));
    return boundary - 32;
  endfunction

  // Loop over a carry-in block at a page start and a satp write, so that every trip after the
  // first delivers the block under the other ASID
  function void seg_uc_asid_switch();
    bit [63:0] top;
    top = emit_page_carry(1);
    seg_satp();
    emit_back_edge(top, cfg.uc_asid_trips);
  endfunction

  // Map the page before each carry-in block to the copy of the regime. A page that something else
  // has remapped keeps that mapping from then on.
  function void uc_map_regime(int index);
    leaf_t leaf;
    if (!cfg.uc_asid_copies || !mem.translating()) return;
    foreach (uc_asid_pages[i]) begin
      asid_page_t page;
      page = uc_asid_pages[i];
      if (page.retired || !mem.find_leaf(page.page, 1'b1, leaf) || leaf.level != 0) continue;
      if (!page.copied) begin
        page.copies[0] = leaf.pbase;
        page.copies[1] = alloc_page();
        for (int b = 0; b < 4096; b++)
          mem.write_byte_pa(page.copies[1] + b, mem.read_byte_pa(page.copies[0] + b));
        mem.write_parcel_pa(page.copies[1] + page.half_pc[11:0], page.second_half);
        page.copied = 1'b1;
      end else if (leaf.pbase != page.copies[0] && leaf.pbase != page.copies[1]) begin
        page.retired = 1'b1;
        uc_asid_pages[i] = page;
        continue;
      end
      mem.map_page(page.page, page.copies[index % 2], 0, leaf.x, leaf.u, leaf.g, leaf.status);
      uc_asid_pages[i] = page;
    end
    have_peek = 1'b0;
  endfunction

  `include "dif_program_train.svh"
  `include "dif_program_hibits.svh"

endclass
