  // ---------------------------------------------------------------------------
  // Segments of the L2 update, ITTAGE and loop training tests
  // ---------------------------------------------------------------------------

  localparam bit [63:0] QUIET_BASE = 64'h0000_0000_0052_0000;
  localparam bit [63:0] QUIET_AREA_BYTES = 64'h0000_0000_0001_0000;
  localparam int QUIET_AREAS = 2;
  localparam bit [63:0] QUIET_STRIDE = 64'h0000_0000_0000_2000;
  localparam bit [63:0] GROUP_BASE = 64'h0000_0000_004a_0000;
  localparam bit [63:0] GROUP_STRIDE = 64'h0000_0000_0000_8000;
  localparam bit [63:0] GROUP_HELPERS = 64'h0000_0000_0000_4000;
  localparam int GROUP_SLOTS = 16;
  localparam bit [63:0] GAP_BASE = 64'h0000_0000_004f_0000;
  localparam bit [63:0] GAP_AREA_BYTES = 64'h0000_0000_0000_c000;
  localparam int GAP_AREAS = 2;
  localparam int GAP_MATES = 5;
  localparam int GAP_FILLER_SETS = 4;

  // Blocks and branches that the training checks follow
  bit quiet_blocks[bit [63:0]];
  bit gap_branches[bit [63:0]];
  int next_quiet;
  int next_group;
  int next_gap;

  // Loop through an entry block and 40 blocks, five in each of eight L1 BTB sets, each ending in a
  // jump to the next. The five blocks of a set lie 8 KiB apart, so they share an L1 set and no
  // L2 set, and the loop holds more blocks than the L0 BTB. Every block but the entry block thus
  // misses the L0 and L1 BTBs on every pass and is predicted from the L2 in P4, while no entry
  // ever changes. The entry block has an L1 set of its own, because a mispredicted back edge
  // restarts fetch there.
  function void seg_l2_quiet_loop();
    bit [63:0] base;
    bit [63:0] top;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    int latch;
    int next;
    if (next_quiet >= QUIET_AREAS) begin
      seg_straight();
      return;
    end
    base = QUIET_BASE + QUIET_AREA_BYTES * next_quiet + 64'd2 * $urandom_range(0, 15);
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

    // Emit the entry block, then the blocks set by set
    cursor = base + 64'd32 * 10;
    place(next);
    next = new_label();
    emit_plain();
    emit_jump(next, 1'b0);
    for (int set = 0; set < 8; set++) begin
      for (int way = 0; way < 5; way++) begin
        cursor = base + 64'd32 * set + QUIET_STRIDE * way;
        quiet_blocks[cursor] = 1'b1;
        place(next);
        next = new_label();
        emit_plain();
        if (set == 7 && way == 4) emit_jump(latch, 1'b0);
        else emit_jump(next, 1'b0);
      end
    end
    cursor = main_cursor;
  endfunction

  // Nine blocks of one L2 set, 32 KiB apart, and a function A among them whose branch is taken on
  // every fourth call. After reset the set is empty. A's first call ends at its branch and takes
  // way 0, and B1 to B7 take ways 1 to 7, so the pointer still names way 0. The second call runs
  // to the return, changes A's entry and rewrites way 0 in place, and C then replaces way 0. The
  // third call finds A's update dropped from the window and writes A again, and the fourth finds
  // it in the L2. Helper blocks between C and the third call keep its lookup after C's write while
  // the window still holds A's update. The helpers and A's alignment keep bit 9 of the set apart,
  // so no helper falls in a group's set.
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

    // Function A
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

    // Steps in order: call, B1 to B7, call, C, three helpers, call, two helpers, call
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

  // Set of the L1 BTB that a block start falls in, and a start 8 KiB on per mate with that set
  static function bit [63:0] l1_mate(bit [63:0] area, int set, int mate);
    return area + 64'h2000 * mate + 64'd32 * set;
  endfunction

  // Loop whose back edge LB is the third branch of a window W, behind a never-taken branch and a
  // branch of random outcome that jumps to LB. W is entered from a block whose branch of random
  // outcome jumps to it, and the loop walks blocks five to a set in the L1 sets of W, of LB's
  // two block starts and of the loop top, and in four more sets. Every block then misses the L0
  // and L1 BTBs, and a mispredict of either random branch restarts fetch at a start whose
  // prediction has no BTB entry, so an instance of LB, an exit among them, lies in no slot.
  function void seg_loop_gaps();
    bit [63:0] area;
    bit [63:0] window;
    bit [63:0] top;
    bit [63:0] feeder;
    bit [63:0] offset;
    bit [63:0] main_cursor;
    bit [63:0] lb_pc;
    bit [63:0] fall_pc;
    int sets[$];
    int chain[$];
    int w_label;
    int lb_label;
    int skip;
    int exit_label;
    int top_label;
    int feed_label;
    int next;
    cond_rule_t rule;
    if (next_gap >= GAP_AREAS) begin
      seg_nested_loops();
      return;
    end
    area = GAP_BASE + GAP_AREA_BYTES * next_gap;
    next_gap++;
    window = area + 64'h100 + 64'd2 * $urandom_range(0, 15);
    top = area + 64'h180;
    feeder = area + 64'h200;
    w_label = new_label();
    lb_label = new_label();
    exit_label = new_label();
    top_label = new_label();
    feed_label = new_label();

    // Enter the loop and leave it back to the main code
    emit_jump(top_label, 1'b0);
    main_cursor = cursor;

    // Window W: a never-taken branch, the random branch to LB and LB itself
    cursor = window;
    place(w_label);
    skip = new_label();
    emit_cond_forward(skip, fixed_rule(DIR_NEVER, 1), 1'b1);
    emit_plain();
    place(skip);
    rule = fixed_rule(DIR_BIAS, 1);
    rule.bias = 50;
    emit_cond_forward(lb_label, rule, 1'b1);
    fall_pc = cursor;
    emit_plain();
    place(lb_label);
    lb_pc = cursor;
    loop_sites[cursor] = 1'b1;
    gap_branches[cursor] = 1'b1;
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(cfg.inner_trip_min,
                                                                   cfg.inner_trip_max));
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    emit_jump(exit_label, 1'b0);

    // Sets to flood: W, both starts of LB's block, the loop top and four more
    sets.push_back(btb_l1_set(window));
    if (!(btb_l1_set(fall_pc) inside {sets})) sets.push_back(btb_l1_set(fall_pc));
    if (!(btb_l1_set(lb_pc) inside {sets})) sets.push_back(btb_l1_set(lb_pc));
    if (!(btb_l1_set(top) inside {sets})) sets.push_back(btb_l1_set(top));
    while (sets.size() < 8) begin
      int set;
      set = $urandom_range(0, L1_SETS - 1);
      if (!(set inside {sets}) && set != btb_l1_set(feeder)) sets.push_back(set);
    end

    // Loop top, then the flood blocks, then the feeder with its random branch into W
    cursor = top;
    place(top_label);
    next = new_label();
    emit_plain();
    emit_jump(next, 1'b0);
    foreach (sets[i]) begin
      for (int mate = 1; mate <= GAP_MATES; mate++) begin
        cursor = l1_mate(area, sets[i], mate);
        place(next);
        next = new_label();
        emit_plain();
        emit_jump(next, 1'b0);
      end
    end
    cursor = feeder;
    place(next);
    emit_cond_forward(w_label, rule, 1'b1);
    emit_jump(w_label, 1'b0);
    cursor = main_cursor;
    place(exit_label);
  endfunction
