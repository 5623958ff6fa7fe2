  // ---------------------------------------------------------------------------
  // Segments of the L2 update, ITTAGE and loop training tests
  // ---------------------------------------------------------------------------

  localparam bit [63:0] QUIET_BASE = 64'h0000_0000_0054_0000;
  localparam bit [63:0] GROUP_BASE = 64'h0000_0000_004a_0000;
  localparam bit [63:0] GROUP_STRIDE = 64'h0000_0000_0000_8000;
  localparam bit [63:0] GROUP_HELPERS = 64'h0000_0000_0000_4000;
  localparam int GROUP_SLOTS = 16;
  localparam bit [63:0] GAP_BASE = 64'h0000_0000_004f_0000;
  localparam int FLOOD_SETS = 16;
  localparam int GAP_SETS = 4;
  localparam int GAP_AREAS = 2;
  localparam bit [63:0] GAP_AREA_BYTES = 64'h0000_0000_0000_8000;
  localparam int SET_BLOCKS = 9;
  localparam bit [63:0] ALIAS_REGIONS_BASE = 64'h0000_0001_0200_0000;
  localparam int ALIAS_POOL = 16;

  // Blocks and branches that the training checks follow
  bit quiet_blocks[bit [63:0]];
  bit gap_branches[bit [63:0]];
  typedef bit [63:0] start_list_t[$];

  bit used_parcels[bit [63:0]];
  int next_quiet;
  int next_group;
  int next_gap;

  // Claim the parcels of a block in an area that the segments below share, unless one is taken
  function bit claim_block(bit [63:0] start, int bytes);
    for (int i = 0; i < bytes; i += 2) if (used_parcels.exists(start + 64'(i))) return 1'b0;
    for (int i = 0; i < bytes; i += 2) used_parcels[start + 64'(i)] = 1'b1;
    return 1'b1;
  endfunction

  // Starts of up to count blocks in one L1 BTB set within an 8 KiB area. Each takes its own
  // alignment a, with bits 12 to 9 of the start equal to the set's top bits XOR a, so the
  // blocks also spread over the instruction cache sets and the L2 sets.
  function start_list_t l1_set_blocks(bit [63:0] area, int set, int count, int bytes = 8);
    start_list_t starts;
    for (int a = 0; a < 16 && starts.size() < count; a++) begin
      bit [63:0] start;
      start = area + (64'(((set >> 4) ^ a) & 15) << 9) + (64'(set & 15) << 5) + 64'(2 * a);
      if (claim_block(start, bytes)) starts.push_back(start);
    end
    return starts;
  endfunction

  // Emit a block of plain instructions and a jump to the next label, and return that label
  function int emit_hop(bit [63:0] start, int here, int plains = 1);
    int next;
    cursor = start;
    place(here);
    next = new_label();
    emit_plains(plains);
    emit_jump(next, 1'b0);
    return next;
  endfunction

  // Loop through 28 blocks of one L1 BTB set, each of six plain instructions and a jump to the
  // next, at 16 alignments in one 8 KiB area and 12 in the next. The loop holds fewer blocks than
  // the L0 BTB, so fetch follows it without a bubble, while round-robin replacement keeps none of
  // 28 blocks that take the set's four ways in turn, even when prediction runs 20 blocks ahead of
  // commit. Every block thus misses the L1 BTB and is predicted from the L2 in P4, while no entry
  // ever changes. Each P1 cycle holds a block of the correct path, and the blocks commit a cycle or
  // more apart, so a read that an update takes away would leave a request that is accepted.
  function void seg_l2_quiet_loop();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    start_list_t blocks;
    start_list_t more;
    int set;
    int latch;
    int next;
    if (next_quiet > 0) begin
      seg_straight();
      return;
    end
    next_quiet++;
    latch = new_label();
    next = new_label();

    // Enter the blocks from the loop top
    top = cursor;
    emit_plains($urandom_range(1, 2));
    emit_jump(next, 1'b0);

    // Close the loop in a window of its own
    fill_to((cursor + 31) & ~64'd31);
    place(latch);
    loop_sites[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(cfg.inner_trip_min,
                                                                   cfg.inner_trip_max));
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    main_cursor = cursor;

    // Emit the blocks, the last one jumping to the back edge
    set = $urandom_range(0, L1_SETS - 1);
    blocks = l1_set_blocks(QUIET_BASE, set, 16, 32);
    more = l1_set_blocks(QUIET_BASE + 64'h2000, set, 12, 32);
    foreach (more[i]) blocks.push_back(more[i]);
    blocks.shuffle();
    foreach (blocks[i]) begin
      quiet_blocks[blocks[i]] = 1'b1;
      next = emit_hop(blocks[i], next, 6);
    end
    labels[next] = labels[latch];
    cursor = main_cursor;
  endfunction

  // Nine blocks of one L2 set, 32 KiB apart, and a function A among them whose branch is taken on
  // every fourth call. After reset the set is empty. A's first call ends at its branch and takes
  // way 0, and B1 to B7 take ways 1 to 7, so the pointer still names way 0. The second call runs to
  // the return, changes A's entry and rewrites way 0 in place, and C then replaces way 0, which
  // marks A's updates in the window. The third call finds its newest update marked and writes A
  // again, and the fourth finds it in the L2. Helper blocks between C and the third call keep that
  // call's check after C's compare while the window still holds A's update. The helpers and A's
  // alignment keep bit 9 of the set apart, so no helper falls in a group's set.
  function void seg_l2_window_group();
    bit [63:0] base;
    bit [63:0] helper;
    bit [63:0] main_cursor;
    int steps[$];
    int func;
    int back;
    int skip;
    cond_rule_t rule;
    if (next_group >= GROUP_SLOTS) begin
      seg_straight();
      return;
    end
    base = GROUP_BASE + 64'h40 * next_group + 64'd2 * $urandom_range(0, 7);
    helper = GROUP_BASE + GROUP_HELPERS + 64'h400 * next_group;
    next_group++;
    func = new_label();
    back = new_label();
    for (int i = 0; i < 17; i++) steps.push_back(new_label());
    emit_jump(steps[0], 1'b0);
    main_cursor = cursor;

    // Emit function A
    cursor = base;
    place(func);
    skip = new_label();
    rule = fixed_rule(DIR_PATTERN, 1);
    rule.pattern = 32'h1111_1111;
    rule.period = 4;
    emit_cond_forward(skip, rule, 1'b1);
    emit_plain();
    place(skip);
    emit_return(1'b0);

    // Emit the steps: call, B1 to B7, call, C, three helpers, call, two helpers, call
    for (int i = 0; i < 17; i++) begin
      bit call;
      case (i)
        0: cursor = helper;
        1, 2, 3, 4, 5, 6, 7: cursor = base + GROUP_STRIDE * i;
        8: cursor = helper + 64'h40;
        9: cursor = base + GROUP_STRIDE * 8;
        default: cursor = helper + 64'h40 * (i - 8);
      endcase
      call = i inside {0, 8, 13, 16};
      place(steps[i]);
      if (call) emit_ref(func, FIX_JAL, dif_isa::enc_jal(5'd1, 21'd0));
      else emit_plain();
      if (i == 16) emit_jump(back, 1'b0);
      else if (i < 16) emit_jump(steps[i + 1], 1'b0);
    end
    cursor = main_cursor;
    place(back);
  endfunction

  // Loop of 16 indirect calls, each to a new region on every pass: the calls alternate between two
  // pools of 16 regions, so each pass writes all 16 region entries in the same order. A call J
  // right behind call k targets the region that k has just written, at an offset of its own. J's
  // entries name entry k, which held the other pool's region when J read it, and k's update writes
  // J's region there before J trains. Every J after the second pass therefore has a provider whose
  // pointer names the committed region at training although it gave another address. Returns
  // bring each call back, so no other update writes a region.
  function void seg_region_alias();
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] site;
    bit [63:0] no_targets[$];
    int cases[2][ALIAS_POOL + 1];
    int j;
    j = $urandom_range(4, ALIAS_POOL - 5);
    foreach (cases[p, k]) cases[p][k] = new_label();

    // Emit the calls and the back edge
    fill_to((cursor + 31) & ~64'd31);
    top = cursor;
    for (int k = 0; k < ALIAS_POOL; k++) begin
      int targets[$];
      targets.push_back(cases[0][k]);
      targets.push_back(cases[1][k]);
      site = cursor;
      emit_indirect(no_targets, 1'b1, 1'b0);
      indirect_labels[site] = targets;
      if (k == j) begin
        int follower[$];
        follower.push_back(cases[0][ALIAS_POOL]);
        follower.push_back(cases[1][ALIAS_POOL]);
        site = cursor;
        emit_indirect(no_targets, 1'b1, 1'b0);
        indirect_labels[site] = follower;
      end
    end
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, cfg.switch_trips);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    main_cursor = cursor;

    // Place the cases, J's at its own offset in the regions of call j
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < ALIAS_POOL; k++) begin
        cursor = ALIAS_REGIONS_BASE + REGION_BYTES * (ALIAS_POOL * p + k) + 64'h100;
        place(cases[p][k]);
        emit_plains($urandom_range(0, 1));
        emit_return(1'b0);
      end
      cursor = ALIAS_REGIONS_BASE + REGION_BYTES * (ALIAS_POOL * p + j) + 64'h200;
      place(cases[p][ALIAS_POOL]);
      emit_plains($urandom_range(0, 1));
      emit_return(1'b0);
    end
    cursor = main_cursor;
  endfunction

  // Reach the partner of window W through an indirect jump from a block at the given start, and
  // return the label that the partner's jump back goes to. The partner starts at W with bits 1,
  // 11 and 27 flipped, which cancel in the L2 set and tag, so the two share one L2 entry. It holds
  // W's two branches at their offsets and no third branch in its 32 bytes, so its entry keeps
  // the end at parcel 15. When W misses the L1 and finds that entry in the L2, it runs on past
  // its second slot to LB, which then lies in no slot behind a trained slot 1.
  function int emit_partner(bit [63:0] start, bit [63:0] window, int here);
    bit [63:0] partner;
    bit [63:0] site;
    bit [63:0] no_targets[$];
    int targets[$];
    int back[$];
    int skip;
    int merge;
    cond_rule_t rule;
    partner = window ^ 64'h0000_0000_0800_0802;
    while (!claim_block(start, 8)) start += 64'd32;
    targets.push_back(new_label());
    back.push_back(new_label());

    // Jump to the partner
    cursor = start;
    place(here);
    site = cursor;
    emit_indirect(no_targets, 1'b0, 1'b0);
    indirect_labels[site] = targets;

    // Repeat W's never-taken branch and random branch, then run past the window and jump back
    cursor = partner;
    place(targets[0]);
    skip = new_label();
    merge = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b0);
    emit32(dif_isa::random_plain32());
    place(skip);
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_cond_forward(merge, rule, 1'b0);
    emit32(dif_isa::random_plain32());
    place(merge);
    fill_to(partner + 64'd32);
    site = cursor;
    emit_indirect(no_targets, 1'b0, 1'b0);
    indirect_labels[site] = back;
    return back[0];
  endfunction

  // Loop whose back edge LB is the third branch of a window W, behind a never-taken branch and a
  // branch of random outcome that jumps to LB. W is entered from a feeder block whose branch of
  // random outcome jumps to it. The loop walks nine blocks in each L1 set of W, of LB's two block
  // starts and of the loop top, a set at a time, so these blocks keep missing the L1 BTB (see
  // seg_l2_quiet_loop), and the loop holds more blocks than the L0 BTB. A mispredict of a random
  // branch then often restarts fetch at a start whose prediction has no BTB entry, so an instance
  // of LB, an exit among them, lies in no slot. Seven more blocks share W's L2 set, and an eighth
  // lies on the not-taken path of the feeder's branch, so W misses the L2 now and then. Such a
  // visit trains an entry without W's end, and when the next visit finds it in the L2 and LB is
  // taken behind both slots, LB lies in no slot with slot 1 trained. The flooded blocks come from
  // the L2 in P4, which looks up no loop entry, so a second copy of the loop floods only two sets.
  // Its blocks mostly hit the L0 BTB, and its loop entries show in the trackers and the decisions.
  function void seg_loop_gaps();
    bit [63:0] area;
    bit [63:0] window;
    bit [63:0] top;
    bit [63:0] feeder;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] lb_pc;
    bit [63:0] fall_pc;
    start_list_t blocks[GAP_SETS];
    int flood_sets;
    bit [63:0] l2_mates[$];
    int sets[$];
    int own[$];
    int spare[$];
    int w_label;
    int lb_label;
    int skip;
    int exit_label;
    int top_label;
    int next;
    cond_rule_t rule;
    if (next_gap >= GAP_AREAS) begin
      seg_nested_loops();
      return;
    end
    area = GAP_BASE + GAP_AREA_BYTES * next_gap;
    flood_sets = next_gap == 0 ? GAP_SETS : GAP_SETS / 2;
    next_gap++;
    feeder = area + 64'h80;
    window = area + 64'h100 + 64'd2 * $urandom_range(0, 7);
    top = area + 64'h180;
    void'(claim_block(feeder, 8));
    void'(claim_block(window, 40));
    void'(claim_block(top, 8));
    w_label = new_label();
    lb_label = new_label();
    exit_label = new_label();
    top_label = new_label();

    // Enter the loop, and come back to the main code after it
    emit_jump(top_label, 1'b0);
    main_cursor = cursor;

    // Emit W with a never-taken branch, the random branch to LB and LB itself, all 32-bit so that
    // the partner below can repeat their offsets
    cursor = window;
    place(w_label);
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b0);
    emit32(dif_isa::random_plain32());
    place(skip);
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_cond_forward(lb_label, rule, 1'b0);
    fall_pc = cursor;
    emit32(dif_isa::random_plain32());
    place(lb_label);
    lb_pc = cursor;
    loop_sites[cursor] = 1'b1;
    gap_branches[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(cfg.inner_trip_min,
                                                                   cfg.inner_trip_max));
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));

    // Leave the loop from the next window, so that predecode finds no jump to add to W
    fill_to(window + 64'd32);
    emit_jump(exit_label, 1'b0);

    // Choose the sets to flood: W's, the loop top's and others in the loop with the partner, so
    // that LB's two block starts keep their L1 entries, else W's and the first start of LB's block
    own.push_back(btb_l1_set(window));
    if (flood_sets == GAP_SETS) begin
      own.push_back(btb_l1_set(top));
      spare = '{btb_l1_set(fall_pc), btb_l1_set(lb_pc), btb_l1_set(feeder)};
    end else begin
      own.push_back(btb_l1_set(fall_pc));
      spare.push_back(btb_l1_set(feeder));
    end
    foreach (own[i])
      if (!(own[i] inside {sets}) && sets.size() < flood_sets) sets.push_back(own[i]);
    while (sets.size() < flood_sets) begin
      int set;
      set = $urandom_range(0, L1_SETS - 1);
      if (!(set inside {sets}) && !(set inside {spare})) sets.push_back(set);
    end
    foreach (sets[g])
      blocks[g] = l1_set_blocks(area, sets[g], sets[g] inside {own} ? SET_BLOCKS - 1 : SET_BLOCKS);

    // Place eight starts in W's L2 set at other alignments, with bits 14 to 11 following each
    for (int a = 0; a < 16 && l2_mates.size() < SET_BLOCKS - 1; a++) begin
      bit [63:0] start;
      bit [3:0] high;
      if (a == int'(window[4:1])) continue;
      high = window[14:11] ^ window[4:1] ^ 4'(a);
      start = (area & ~64'h7fff) + (64'(high) << 11) + (64'(window[10:5]) << 5) + 64'(2 * a);
      if (claim_block(start, 8)) l2_mates.push_back(start);
    end

    // Emit the loop top, the flood a set at a time with seven of W's L2 mates, then the feeder
    next = emit_hop(top, top_label);
    if (flood_sets == GAP_SETS) next = emit_partner(area + 64'h200, window, next);
    for (int m = 0; m < SET_BLOCKS; m++) begin
      foreach (blocks[g]) if (m < blocks[g].size()) next = emit_hop(blocks[g][m], next);
      if (m < l2_mates.size() - 1) next = emit_hop(l2_mates[m], next);
    end
    cursor = feeder;
    place(next);
    emit_cond_forward(w_label, rule, 1'b1);
    if (l2_mates.size() > 0) begin
      next = new_label();
      emit_jump(next, 1'b0);
      cursor = l2_mates[l2_mates.size() - 1];
      place(next);
      emit_plain();
    end
    emit_jump(w_label, 1'b0);
    cursor = main_cursor;
    place(exit_label);
  endfunction
