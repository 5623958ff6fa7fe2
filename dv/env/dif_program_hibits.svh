  // ---------------------------------------------------------------------------
  // Segments of the upper-bits tests
  // ---------------------------------------------------------------------------

  // Pages at either side of zero, pages of the jumps between the halves of Sv48, and a target that
  // is not canonical
  localparam bit [63:0] TOP_PAGE = 64'hffff_ffff_ffff_f000;
  localparam bit [63:0] ZERO_PAGE = 64'h0000_0000_0000_0000;
  localparam bit [63:0] LOW_HALF_PAGE = 64'h0000_7fff_0000_0000;
  localparam bit [63:0] HIGH_HALF_PAGE = 64'hffff_8000_0000_0000;
  localparam bit [63:0] TIE_PAGE = 64'h0000_4000_0000_0000;
  localparam bit [63:0] TIE_TARGET_PAGE = 64'hffff_c000_0000_0000;
  localparam bit [63:0] NON_CANONICAL = 64'h0000_8000_0000_1000;

  // Control transfers that the back end counts by kind
  typedef enum int {
    HB_JUMP_ACROSS,
    HB_COND_ACROSS,
    HB_INDIRECT_ACROSS,
    HB_FAR,
    HB_TIE,
    HB_NON_CANONICAL
  } hb_site_e;

  hb_site_e hb_sites[bit [63:0]];
  bit [63:0] zero_entries[$];
  bit [63:0] zero_aligned_entries[$];
  bit [63:0] edge_entries[$];
  bit [63:0] far_entry;
  bit [63:0] far_target;
  bit [63:0] tie_entry;

  // Emit plain instructions up to an address at or after the cursor, also across zero
  function void fill_up_to(bit [63:0] address);
    while (address - cursor >= 4) emit_plain();
    if (address != cursor) emit16(dif_isa::random_plain16());
  endfunction

  // Map the pages of the upper-bits tests that translation needs
  function void map_hibits_pages(bit user);
    if (cfg.zero_region) begin
      mem.map_page(TOP_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
      mem.map_page(ZERO_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
    end
    if (cfg.w_hb_far > 0) begin
      mem.map_page(LOW_HALF_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
      mem.map_page(HIGH_HALF_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
      mem.map_page(TIE_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
      mem.map_page(TIE_TARGET_PAGE, alloc_page(), 0, 1'b1, user, 1'b0);
    end
    if (cfg.edge_address != 0)
      mem.map_page(cfg.edge_address - 64'h1000, alloc_page(), 0, 1'b1, user, 1'b0);
  endfunction

  // Straight code from the top page across zero into page zero, two nested loops whose bodies
  // hold the wrap, jumps and indirect jumps between the halves, and a return. The instruction at the last
  // parcel of the top page is 32 bits wide, so it is split across zero.
  function void emit_zero_region();
    bit [63:0] loop_top;
    bit [63:0] outer_top;
    bit [63:0] site;
    bit [63:0] target;
    bit [63:0] offset;
    bit [63:0] targets[$];
    int back_jump;
    int forward_jump;
    back_jump = new_label();
    forward_jump = new_label();

    // Run to the wrap
    cursor = TOP_PAGE + 64'ha00 + 2 * $urandom_range(0, 15);
    while (cursor < TOP_PAGE + 64'hf80) begin
      zero_entries.push_back(cursor);
      if (cursor[4:0] == 5'd0) zero_aligned_entries.push_back(cursor);
      emit_plain();
    end

    // Align the inner loop top, so that every pass of the inner loop carries the split instruction
    // into the block at zero. Every pass of the outer loop starts at an unaligned instruction and
    // splits it inside one block.
    foreach (zero_entries[i]) if (zero_entries[i][4:0] != 5'd0) outer_top = zero_entries[i];
    if (cursor[4:0] != 5'd0) fill_up_to({cursor[63:5], 5'd0} + 64'd32);
    loop_top = cursor;
    fill_up_to(TOP_PAGE + 64'hffe);
    emit32(dif_isa::random_plain32());

    // Close both loops in page zero, then jump back into the top page
    emit_plains($urandom_range(2, 8));
    site = cursor;
    cond_rules[site] = fixed_rule(DIR_LOOP_FIXED, $urandom_range(2, 3));
    hb_sites[site] = HB_COND_ACROSS;
    offset = loop_top - site;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
    emit_plains($urandom_range(1, 4));
    site = cursor;
    cond_rules[site] = fixed_rule(DIR_LOOP_FIXED, 2);
    hb_sites[site] = HB_COND_ACROSS;
    offset = outer_top - site;
    emit32(dif_isa::enc_b(3'b001, 5'd9, 5'd0, offset[12:0]));
    emit_plains($urandom_range(2, 8));
    hb_sites[cursor] = HB_JUMP_ACROSS;
    emit_ref(back_jump, FIX_JAL, dif_isa::enc_jal(5'd0, 21'd0));

    // Jump forward into page zero
    cursor = TOP_PAGE + 64'h400 + 2 * $urandom_range(0, 15);
    place(back_jump);
    emit_plains($urandom_range(2, 8));
    seg_cond();
    hb_sites[cursor] = HB_JUMP_ACROSS;
    emit_ref(forward_jump, FIX_JAL, dif_isa::enc_jal(5'd0, 21'd0));
    cursor = ZERO_PAGE + 64'h400 + 2 * $urandom_range(0, 15);
    place(forward_jump);
    emit_plains($urandom_range(2, 8));

    // Jump indirectly to the top page and back, then return
    target = TOP_PAGE + 64'h200 + 2 * $urandom_range(0, 15);
    targets.push_back(target);
    hb_sites[cursor] = HB_INDIRECT_ACROSS;
    emit_indirect(targets, 1'b0, 1'b0);
    cursor = target;
    emit_plains($urandom_range(2, 8));
    target = ZERO_PAGE + 64'h600 + 2 * $urandom_range(0, 15);
    targets.delete();
    targets.push_back(target);
    hb_sites[cursor] = HB_INDIRECT_ACROSS;
    emit_indirect(targets, 1'b0, 1'b0);
    cursor = target;
    emit_plains($urandom_range(2, 6));
    emit_return(1'b0);
  endfunction

  // Jump from the top of the low half to the bottom of the high half of Sv48, 2^47 or more away,
  // then on into the code before zero. A return lies in a block whose start is exactly 2^47 above
  // its target, which the rule counts as negative, so that one is predicted.
  function void emit_far_region();
    bit [63:0] targets[$];
    bit [63:0] site;
    bit [63:0] tie_return;
    indirect_rule_t rule;
    far_entry = LOW_HALF_PAGE + 64'h100 + 2 * $urandom_range(0, 63);
    far_target = HIGH_HALF_PAGE + 64'h200 + 2 * $urandom_range(0, 63);
    cursor = far_entry;
    emit_plains($urandom_range(2, 8));
    targets.push_back(far_target);
    hb_sites[cursor] = HB_FAR;
    emit_indirect(targets, 1'b0, 1'b0);
    cursor = far_target;
    emit_plains($urandom_range(2, 8));
    targets.delete();
    targets.push_back(zero_entries[$urandom_range(0, zero_entries.size() - 1)]);
    emit_indirect(targets, 1'b0, 1'b0);

    // Call a return whose block starts exactly 2^47 above its return address. The call itself
    // is 2^47 or more away.
    tie_entry = TIE_TARGET_PAGE + 64'h800 + 64'h20 * $urandom_range(0, 15);
    cursor = tie_entry;
    emit_plains($urandom_range(1, 4));
    site = cursor;
    tie_return = site + 64'd4 + 64'h0000_8000_0000_0000;
    rule.count = 1;
    rule.random_order = 1'b0;
    rule.selector_count = 0;
    rule.targets[0] = tie_return;
    indirect_rules[site] = rule;
    hb_sites[site] = HB_FAR;
    emit32(dif_isa::enc_jalr(5'd1, 5'($urandom_range(6, 15)), 12'd0));

    // Keep branches out of the first block after the return, whose start aliases the return's
    // block start in every BTB tag because the two differ in bit 47 alone
    fill_up_to(cursor + 64'h40 + 2 * $urandom_range(0, 15));
    emit_return(1'b0);
    cursor = tie_return;
    hb_sites[cursor] = HB_TIE;
    emit_return(1'b0);
  endfunction

  // Straight code in the page below the edge, up to the edge. With an odd seed its last
  // instruction is 32 bits wide and starts in the last parcel, so its second half lies past the
  // edge.
  function void emit_edge_code();
    bit [63:0] edge_address;
    edge_address = cfg.edge_address;
    cursor = edge_address - 64'h1000 + 2 * $urandom_range(0, 15);
    while (cursor + 4 <= edge_address - 6) begin
      edge_entries.push_back(cursor);
      emit_plain();
    end
    if (cfg.seed % 2 == 1) begin
      fill_up_to(edge_address - 2);
      emit32(dif_isa::random_plain32());
    end else begin
      fill_up_to(edge_address);
    end
  endfunction

  // Call the code across zero from the main loop
  function void seg_hb_zero();
    bit [63:0] targets[$];
    if (zero_aligned_entries.size() > 0 && $urandom_range(0, 1))
      targets.push_back(zero_aligned_entries[$urandom_range(0, zero_aligned_entries.size() - 1)]);
    else targets.push_back(zero_entries[$urandom_range(0, zero_entries.size() - 1)]);
    emit_plains($urandom_range(0, 3));
    hb_sites[cursor] = HB_INDIRECT_ACROSS;
    emit_indirect(targets, 1'b1, 1'b0);
    emit_plains($urandom_range(1, 3));
  endfunction

  // Call both jumps between the halves, which return through the code across zero
  function void seg_hb_far();
    bit [63:0] targets[$];
    targets.push_back(far_entry);
    emit_plains($urandom_range(0, 3));
    emit_indirect(targets, 1'b1, 1'b0);
    targets.delete();
    targets.push_back(tie_entry);
    emit_plains($urandom_range(1, 3));
    emit_indirect(targets, 1'b1, 1'b0);
    emit_plains($urandom_range(1, 3));
  endfunction

  // Jump to a target whose path faults, resume after the jump, and repeat four times in a loop
  function void emit_fault_loop(bit [63:0] target, bit non_canonical);
    bit [63:0] targets[$];
    bit [63:0] site;
    bit [63:0] top;
    bit [63:0] offset;
    targets.push_back(target);
    top = cursor;
    emit_plains($urandom_range(0, 3));
    site = cursor;
    if (non_canonical) hb_sites[site] = HB_NON_CANONICAL;
    emit_indirect(targets, 1'b0, 1'b0);
    resume_after[site] = cursor;
    emit_plains($urandom_range(1, 3));
    cond_rules[cursor] = fixed_rule(DIR_LOOP_FIXED, 4);
    offset = top - cursor;
    emit32(dif_isa::enc_b(3'b001, 5'd8, 5'd0, offset[12:0]));
  endfunction

  // Run sequentially into the edge from one of its last 32 windows
  function void seg_hb_edge();
    bit [63:0] entry;
    do entry = edge_entries[$urandom_range(0, edge_entries.size() - 1)];
    while (entry < cfg.edge_address - 64'h400);
    emit_fault_loop(entry, 1'b0);
  endfunction

  // Jump to an address that is not canonical, whose bits 63 to 48 are zero and bit 47 is set
  function void seg_hb_non_canonical();
    emit_fault_loop(NON_CANONICAL + 2 * $urandom_range(0, 100), 1'b1);
  endfunction

  // Place the code that the main loop reaches through these segments
  function void emit_hibits_regions();
    if (cfg.zero_region) emit_zero_region();
    if (cfg.w_hb_far > 0) emit_far_region();
    if (cfg.edge_address != 0) emit_edge_code();
  endfunction
