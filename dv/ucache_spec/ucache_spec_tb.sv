// Micro-op cache testbench from the fetch chapter

module ucache_spec_tb;
  import dif_pkg::*;

  localparam int REPORT_LIMIT = 12;
  localparam int PROGRESS_STEP = 5_000;
  localparam int HOT_SETS = 4;
  localparam int BLOCKS_PER_SET = 14;
  localparam int TWINS_PER_SET = 2;
  localparam int POOL_SIZE = HOT_SETS * (BLOCKS_PER_SET + TWINS_PER_SET);

  typedef logic [UC_SIG_W-1:0] sig_t;

  logic                   clk;
  logic                   rst_n;
  logic                   lookup;
  logic     [VADDR_W-1:0] lookup_start;
  logic                   cmp;
  logic                   cmp_ok;
  logic     [  PPN_W-1:0] cmp_ppn;
  logic                   cmp_first;
  logic                   hit;
  uc_hit_t                rec;
  logic                   fill_valid;
  uc_fill_t               fill;
  logic                   fill_hold;
  logic                   fill_go;
  logic                   fence;

  dif_uop_cache dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_i      (lookup),
      .lookup_start_i(lookup_start),
      .cmp_i         (cmp),
      .cmp_ok_i      (cmp_ok),
      .cmp_ppn_i     (cmp_ppn),
      .cmp_first_i   (cmp_first),
      .hit_o         (hit),
      .rec_o         (rec),
      .fill_valid_i  (fill_valid),
      .fill_i        (fill),
      .fill_hold_i   (fill_hold),
      .fill_go_o     (fill_go),
      .fence_i       (fence)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference arrays
  uc_line_t                  lines       [UC_SETS][UC_WAYS];
  bit                        valid       [UC_SETS][UC_WAYS];
  sig_t                      signature   [UC_SETS][UC_WAYS];
  int unsigned               pointer     [UC_SETS];

  // Fill buffer, and the cycles it has spent there
  bit                        buffered;
  uc_fill_t                  buffer;
  int unsigned               buffer_cycles;

  // Lookup made in the cycle before, as the compare sees it
  bit                        snap_made;
  uc_line_t                  snap_lines  [UC_WAYS];
  bit                        snap_valid  [UC_WAYS];
  logic     [  VADDR_W-1:0]  snap_start;

  // Result of the last compare
  bit                        result_known;
  logic                      last_hit;
  uc_hit_t                   last_rec;

  // Block pool
  logic     [  VADDR_W-1:0]  pool_start  [POOL_SIZE];
  logic     [    PPN_W-1:0]  pool_ppn    [POOL_SIZE];

  // Environment state
  bit                        fence_before;
  bit                        held;
  bit                        read_before;
  int unsigned               read_block;
  bit                        lookup_before;
  bit                        fill_wrote_before;
  int unsigned               written_set;
  int unsigned               fence_percent;
  int unsigned               fill_percent;
  int unsigned               read_percent;
  int unsigned               spell_left;

  bit       [         63:0]  rng_state;
  string                     test;
  int unsigned               seed;
  int unsigned               cycles;
  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               hits;
  int unsigned               compares;
  int unsigned               writes;
  int unsigned               trace_first;
  int unsigned               trace_last;

  // Cover counts
  int unsigned               cover_hit_one;
  int unsigned               cover_hit_two;
  int unsigned               cover_miss_page;
  int unsigned               cover_miss_second;
  int unsigned               cover_first_carry;
  int unsigned               cover_replace_full;
  int unsigned               cover_twin_clear;
  int unsigned               cover_refill_clear;
  int unsigned               cover_drop_busy;
  int unsigned               cover_drop_fence;
  int unsigned               cover_held;
  int unsigned               cover_fence_lookup;
  int unsigned               cover_result_held;
  int unsigned               cover_fault;
  int unsigned               cover_reset_traffic;
  int unsigned               cover_read_after_write;
  int unsigned               cover_page_replace;
  int unsigned               cover_first_access;
  int unsigned               cover_ignored;

  // Draw from a splitmix64 stream, so both simulators see the same traffic
  `include "bench_random.svh"

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR ucache: seed %0d cycle %0d %s", seed, cycle, what);
  endfunction

  // Fold {7'b0, tag} into one byte
  // The page takes no part, so a fill also clears a line of its start on another page.
  function automatic sig_t signature_of(logic [VADDR_W-1:0] start);
    logic [47:0] packed_key;
    sig_t value;
    packed_key = {7'b0, uc_tag_of(start)};
    value = '0;
    for (int byte_index = 0; byte_index < 6; byte_index++)
      value ^= packed_key[byte_index*8+:8];
    return value;
  endfunction

  function automatic logic [VADDR_W-1:0] start_in_set(int unsigned set);
    logic [VADDR_W-1:0] start;
    start = VADDR_W'(rng_next());
    start[0] = 1'b0;
    start[UC_SET_LSB+:UC_SET_W] = UC_SET_W'(set);
    if (chance(20)) start[4:1] = '0;
    return start;
  endfunction

  // Fill the pool. Each hot set gets more blocks than ways, some starts in two pages, and two
  // blocks with the signature of another block of the set.
  function automatic void build_pool();
    int unsigned sets[HOT_SETS];
    int unsigned entry;
    logic [PPN_W-1:0] pages[4];
    foreach (pages[index]) pages[index] = PPN_W'(rng_next());
    foreach (sets[index]) sets[index] = (index == 0) ? 0 : (index == 1) ? UC_SETS - 1 : below(UC_SETS);
    entry = 0;
    foreach (sets[index]) begin
      int unsigned first;
      first = entry;
      for (int block = 0; block < BLOCKS_PER_SET; block++) begin
        if (block > 0 && chance(25)) begin
          pool_start[entry] = pool_start[entry-1];
        end else begin
          pool_start[entry] = start_in_set(sets[index]);
        end
        if (block == 0) begin
          pool_start[entry][11] = (index == 1);
          pool_start[entry][4:1] = (index == 1) ? 4'(1 + below(15)) : '0;
        end
        pool_ppn[entry] = pages[below(4)];
        if (block > 0 && pool_start[entry] == pool_start[entry-1])
          while (pool_ppn[entry] == pool_ppn[entry-1]) pool_ppn[entry] = PPN_W'(rng_next());
        entry++;
      end
      for (int twin = 0; twin < TWINS_PER_SET; twin++) begin
        int unsigned model;
        sig_t target;
        model = first + below(BLOCKS_PER_SET);
        target = signature_of(pool_start[model]);
        do begin
          pool_start[entry] = start_in_set(sets[index]);
          pool_ppn[entry] = pages[below(4)];
        end while (signature_of(pool_start[entry]) != target
                   || uc_tag_of(pool_start[entry]) == uc_tag_of(pool_start[model]));
        entry++;
      end
    end
  endfunction

  function automatic uc_uop_t random_stored_uop();
    logic [$bits(uc_uop_t)-1:0] bits;
    bits = '0;
    for (int chunk = 0; chunk < ($bits(uc_uop_t) + 63) / 64; chunk++) bits = {bits, rng_next()};
    return uc_uop_t'(bits);
  endfunction

  function automatic bit crosses_page(logic [VADDR_W-1:0] start);
    return start[11:5] == '1 && start[4:1] != '0;
  endfunction

  // The fetch side ignores a fill that crosses a page or takes a carry-in at a page start
  function automatic bit ignored_fill(uc_fill_t value);
    return crosses_page(value.start) || (value.carry_in && value.start[11:1] == '0);
  endfunction

  // Build a decoded block that keeps the rules of the fill port
  function automatic uc_fill_t random_fill(int unsigned block);
    uc_fill_t value;
    int unsigned end_offset;
    int unsigned available;
    int unsigned wanted;
    int unsigned placed;
    logic [PARCELS-1:0] ends;
    logic [$bits(pd_info_t)-1:0] info_bits;

    value = '0;
    value.start = pool_start[block];
    value.ppn = pool_ppn[block];
    value.carry_in = chance(25);
    end_offset = chance(50) ? PARCELS - 1 : below(PARCELS);
    value.end_offset = OFFSET_W'(end_offset);
    value.carry_out.valid = end_offset > 0 && chance(20);
    value.carry_out.parcel = PARCEL_W'(rng_next());
    available = end_offset + (value.carry_out.valid ? 0 : 1);
    wanted = chance(50) ? available : 1 + below(available);

    // Place the instruction ends, always one at the end unless a carry leaves
    ends = '0;
    placed = 0;
    if (!value.carry_out.valid) begin
      ends[end_offset] = 1'b1;
      placed = 1;
    end
    while (placed < wanted) begin
      int unsigned position;
      position = below(end_offset);
      if (!ends[position]) begin
        ends[position] = 1'b1;
        placed++;
      end
    end

    for (int lane = 0; lane < UC_BLOCK_UOPS; lane++) value.uops[lane] = random_stored_uop();
    placed = 0;
    for (int position = 0; position < PARCELS; position++)
      if (ends[position]) begin
        value.uops[placed].offset = OFFSET_W'(position);
        placed++;
      end
    value.count = UC_COUNT_W'(placed);

    for (int chunk = 0; chunk < ($bits(pd_info_t) + 63) / 64; chunk++)
      info_bits = {info_bits, rng_next()};
    value.pd_info = pd_info_t'(info_bits);
    value.pd_info.inst_end = ends;
    value.pd_info.br_end &= ends;
    value.pd_info.call_end &= ends;
    value.pd_info.ret_end &= ends;
    return value;
  endfunction

  function automatic logic [PARCELS-1:0] covered_of(uc_line_t line);
    logic [PARCELS-1:0] mask;
    mask = '0;
    for (int position = 0; position < PARCELS; position++)
      mask[position] = (position == line.end_offset)
          || (position < line.end_offset && line.pd_info.inst_end[position]);
    return mask;
  endfunction

  // Compare by the rules of the lookup, from the lines and valid bits seen in F1
  function automatic void expected_result(output logic expected_hit, output uc_hit_t expected_rec);
    int first_way;
    int second_way;
    logic [UC_TAG_W-1:0] tag;
    expected_hit = 1'b0;
    expected_rec = '0;
    if (!cmp_ok || !snap_made) return;
    tag = uc_tag_of(snap_start);
    first_way = -1;
    second_way = -1;
    for (int way = 0; way < UC_WAYS; way++) begin
      if (!snap_valid[way] || snap_lines[way].tag != tag || snap_lines[way].ppn != cmp_ppn) continue;
      if (!snap_lines[way].second && first_way < 0) first_way = way;
      if (snap_lines[way].second && second_way < 0) second_way = way;
    end
    if (first_way < 0) return;
    if (snap_lines[first_way].count > UC_LINE_UOPS && second_way < 0) return;
    if (cmp_first && snap_lines[first_way].carry_in) return;
    expected_hit = 1'b1;
    expected_rec.hit = 1'b1;
    expected_rec.carry_in = snap_lines[first_way].carry_in;
    expected_rec.end_offset = snap_lines[first_way].end_offset;
    expected_rec.covered = covered_of(snap_lines[first_way]);
    expected_rec.count = snap_lines[first_way].count;
    expected_rec.pd_info = snap_lines[first_way].pd_info;
    expected_rec.carry_out = snap_lines[first_way].carry_out;
    for (int lane = 0; lane < UC_BLOCK_UOPS; lane++)
      if (lane < snap_lines[first_way].count)
        expected_rec.uops[lane] = (lane < UC_LINE_UOPS) ? snap_lines[first_way].uops[lane] :
            snap_lines[second_way].uops[lane-UC_LINE_UOPS];
  endfunction

  // Name the fields of a record that differ
  function automatic string record_difference(uc_hit_t expected, uc_hit_t seen);
    string text;
    text = "";
    if (expected.hit !== seen.hit) text = {text, " hit"};
    if (expected.no_fill !== seen.no_fill) text = {text, " no_fill"};
    if (expected.carry_in !== seen.carry_in) text = {text, " carry_in"};
    if (expected.end_offset !== seen.end_offset) text = {text, " end_offset"};
    if (expected.covered !== seen.covered)
      text = {text, $sformatf(" covered %h/%h", expected.covered, seen.covered)};
    if (expected.count !== seen.count)
      text = {text, $sformatf(" count %0d/%0d", expected.count, seen.count)};
    for (int lane = 0; lane < UC_BLOCK_UOPS; lane++)
      if (expected.uops[lane] !== seen.uops[lane]) text = {text, $sformatf(" uop%0d", lane)};
    if (expected.pd_info !== seen.pd_info) text = {text, " pd_info"};
    if (expected.carry_out !== seen.carry_out) text = {text, " carry_out"};
    return text;
  endfunction

  function automatic bit fill_go_model();
    return buffered && buffer_cycles >= 1 && !fill_hold;
  endfunction

  // Write the buffered fill
  function automatic void write_fill();
    int unsigned set;
    int first_way;
    int second_way;
    int unsigned lines_written;
    sig_t key;
    uc_line_t line;
    bit full;

    set = uc_set_of(buffer.start);
    key = signature_of(buffer.start);
    for (int way = 0; way < UC_WAYS; way++)
      if (valid[set][way] && signature[set][way] == key) begin
        valid[set][way] = 1'b0;
        if (lines[set][way].tag != uc_tag_of(buffer.start)) cover_twin_clear++;
        else if (lines[set][way].ppn == buffer.ppn) cover_refill_clear++;
        else cover_page_replace++;
      end
    first_way = -1;
    second_way = -1;
    full = 1'b1;
    for (int step = 0; step < UC_WAYS; step++) begin
      int unsigned way;
      way = (pointer[set] + step) % UC_WAYS;
      if (!valid[set][way]) full = 1'b0;
      if (!valid[set][way] && first_way < 0) first_way = way;
    end
    if (first_way < 0) first_way = pointer[set];
    if (full) cover_replace_full++;
    lines_written = 1;
    if (buffer.count > UC_LINE_UOPS) begin
      for (int step = 0; step < UC_WAYS; step++) begin
        int unsigned way;
        way = (pointer[set] + step) % UC_WAYS;
        if (way != first_way && !valid[set][way] && second_way < 0) second_way = way;
      end
      if (second_way < 0) second_way = (pointer[set] == first_way) ? (pointer[set] + 1) % UC_WAYS :
          pointer[set];
      lines_written = 2;
    end

    line = '0;
    line.tag = uc_tag_of(buffer.start);
    line.carry_in = buffer.carry_in;
    line.ppn = buffer.ppn;
    line.end_offset = buffer.end_offset;
    line.count = buffer.count;
    line.pd_info = buffer.pd_info;
    line.carry_out = buffer.carry_out;
    for (int lane = 0; lane < UC_LINE_UOPS; lane++) line.uops[lane] = buffer.uops[lane];
    lines[set][first_way] = line;
    valid[set][first_way] = 1'b1;
    signature[set][first_way] = key;
    if (lines_written == 2) begin
      line.second = 1'b1;
      for (int lane = 0; lane < UC_LINE_UOPS; lane++) line.uops[lane] = buffer.uops[lane+UC_LINE_UOPS];
      lines[set][second_way] = line;
      valid[set][second_way] = 1'b1;
      signature[set][second_way] = key;
    end
    pointer[set] = (pointer[set] + lines_written) % UC_WAYS;
    writes++;
  endfunction

  function automatic void reset_reference();
    foreach (valid[set, way]) valid[set][way] = 1'b0;
    foreach (pointer[set]) pointer[set] = 0;
    buffered = 1'b0;
    snap_made = 1'b0;
    result_known = 1'b0;
    fence_before = 1'b0;
    held = 1'b1;
    read_before = 1'b0;
    lookup_before = 1'b0;
    fill_wrote_before = 1'b0;
  endfunction

  function automatic void new_spell();
    spell_left = 100 + below(900);
    fence_percent = chance(40) ? 0 : 1 + below(3);
    fill_percent = 20 + below(70);
    read_percent = 40 + below(60);
  endfunction

  // Drive one cycle of fetch traffic
  function automatic void drive_inputs();
    bit flush;
    bit read;

    // Take the compare of the block read in the cycle before
    cmp = read_before && chance(85);
    cmp_ok = cmp && lookup_before && chance(92);
    cmp_ppn = chance(95) ? pool_ppn[read_block] : PPN_W'(rng_next());
    cmp_first = chance(15);
    if (cmp && lookup_before && !cmp_ok) cover_fault++;

    // Flush, fence and the hold of the buffered fill
    fence = chance(fence_percent) && !fence_before;
    flush = fence || chance(3);
    fill_hold = held || fence_before || chance(5);

    // Read a block in F1, without a lookup in a write cycle
    read = chance(read_percent);
    if (read) read_block = below(POOL_SIZE);
    lookup = read && !fill_go_model();
    lookup_start = pool_start[read_block];
    if (lookup && fill_wrote_before && uc_set_of(lookup_start) == written_set) cover_read_after_write++;
    read_before = read && !flush;

    // Offer a fill of a pool block
    fill_valid = chance(fill_percent);
    fill = random_fill(below(POOL_SIZE));

    if (flush) held = 1'b1;
    else if (read) held = 1'b0;
  endfunction

  // Compare the outputs of the cycle with the reference
  function automatic void check_outputs();
    logic expected_hit;
    uc_hit_t expected_rec;

    checks++;
    if (fill_go !== fill_go_model())
      report($sformatf("fill_go expected %0d seen %0d (buffered %0d for %0d cycles, hold %0d)",
                       fill_go_model(), fill_go, buffered, buffer_cycles, fill_hold));

    if (cmp) begin
      expected_result(expected_hit, expected_rec);
      result_known = 1'b1;
      last_hit = expected_hit;
      last_rec = expected_rec;
      compares++;
      if (expected_hit) begin
        hits++;
        if (expected_rec.count > UC_LINE_UOPS) cover_hit_two++;
        else cover_hit_one++;
      end
    end else if (result_known && lookup_before) begin
      cover_result_held++;
    end
    if (!result_known) return;
    checks++;
    if (hit !== last_hit) begin
      report($sformatf("hit expected %0d seen %0d for start %h ppn %h%s", last_hit, hit,
                       snap_start, cmp_ppn, cmp ? "" : " (held result)"));
    end else if (rec !== last_rec) begin
      report($sformatf("record of start %h differs in%s%s", snap_start,
                       record_difference(last_rec, rec), cmp ? "" : " (held result)"));
    end
  endfunction

  // Count the misses that the cover table names
  function automatic void classify_miss();
    logic [UC_TAG_W-1:0] tag;
    bit tag_seen;
    bit first_seen;
    if (!cmp || last_hit || !snap_made) return;
    tag = uc_tag_of(snap_start);
    tag_seen = 1'b0;
    first_seen = 1'b0;
    for (int way = 0; way < UC_WAYS; way++)
      if (snap_valid[way] && snap_lines[way].tag == tag) begin
        tag_seen = 1'b1;
        if (snap_lines[way].ppn == cmp_ppn && !snap_lines[way].second) begin
          first_seen = 1'b1;
          if (cmp_ok && cmp_first && snap_lines[way].carry_in) cover_first_carry++;
          else if (cmp_ok) cover_miss_second++;
        end
      end
    if (tag_seen && !first_seen && cmp_ok) cover_miss_page++;
  endfunction

  // Follow one clock edge in the reference
  function automatic void step_model();
    bit went;
    int unsigned set;

    went = fill_go_model();
    classify_miss();

    // Take the lookup of this cycle, which finds no line in a fence cycle or the one after
    snap_made = lookup;
    if (lookup) begin
      set = uc_set_of(lookup_start);
      snap_start = lookup_start;
      for (int way = 0; way < UC_WAYS; way++) begin
        snap_lines[way] = lines[set][way];
        snap_valid[way] = valid[set][way] && !fence && !fence_before;
        if (valid[set][way] && fence_before && lines[set][way].tag == uc_tag_of(lookup_start))
          cover_fence_lookup++;
      end
    end
    lookup_before = lookup;

    // Write the buffered fill, then take or drop the offered one
    fill_wrote_before = went;
    if (went) begin
      written_set = uc_set_of(buffer.start);
      write_fill();
      buffered = 1'b0;
    end else if (buffered) begin
      buffer_cycles++;
      if (fill_hold && buffer_cycles >= 1) cover_held++;
    end
    if (fill_valid && ignored_fill(fill)) begin
      cover_ignored++;
    end else if (fill_valid) begin
      if (fence_before) begin
        cover_drop_fence++;
      end else if (buffered) begin
        cover_drop_busy++;
      end else begin
        buffered = 1'b1;
        buffer = fill;
        buffer_cycles = 0;
      end
    end

    // Clear every line one cycle after a fence, with the fill still buffered
    if (fence_before) begin
      foreach (valid[index, way]) valid[index][way] = 1'b0;
      if (buffered) cover_drop_fence++;
      buffered = 1'b0;
    end
    fence_before = fence;
  endfunction

  task automatic run_cycle();
    @(negedge clk);
    if (spell_left == 0) new_spell();
    spell_left--;
    drive_inputs();
    #1;
    if (cycle >= trace_first && cycle <= trace_last)
      $display("trace %0d: rst %0d lookup %0d set %0d cmp %0d ok %0d first %0d | fill %0d set %0d count %0d hold %0d go %0d/%0d buffered %0d | fence %0d/%0d hit %0d",
               cycle, rst_n, lookup, uc_set_of(lookup_start), cmp, cmp_ok, cmp_first, fill_valid,
               uc_set_of(fill.start), fill.count, fill_hold, fill_go_model(), fill_go, buffered,
               fence, fence_before, hit);
    check_outputs();
    @(posedge clk);
    cycle++;
    step_model();
  endtask

  // Hold reset with traffic offered and check that no fill goes to the arrays
  task automatic apply_reset(int unsigned length);
    if (writes > 0) cover_reset_traffic++;
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      fill_valid = chance(50);
      fill = random_fill(below(POOL_SIZE));
      fill_hold = chance(50);
      lookup = 1'b0;
      cmp = 1'b0;
      fence = 1'b0;
      #1;
      checks++;
      if (fill_go !== 1'b0) report("fill_go in reset");
      @(posedge clk);
      cycle++;
    end
    #2 rst_n = 1'b1;
    reset_reference();

    // Offer a fill and a lookup in the first cycle after reset
    @(negedge clk);
    drive_inputs();
    fill_valid = 1'b1;
    lookup = !fill_go_model();
    read_before = 1'b1;
    if (lookup) cover_first_access++;
    #1;
    check_outputs();
    @(posedge clk);
    cycle++;
    step_model();
  endtask

  function automatic void floor_check(string name, int unsigned count, int unsigned floor);
    $display("cover: %s %0d", name, count);
    if (count < floor) report($sformatf("cover point %s reached %0d times, floor %0d", name, count, floor));
  endfunction

  initial begin
    int unsigned next_reset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "ucache_spec";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 60_000;
    if (!$value$plusargs("TRACE_FIRST=%d", trace_first)) trace_first = 1;
    if (!$value$plusargs("TRACE_LAST=%d", trace_last)) trace_last = 0;
    rng_state = {32'(seed), 32'h7563_0001} ^ 64'h2545_f491_4f6c_dd1d;
    $display("ucache: seed %0d, %0d random cycles on %0d blocks in %0d sets", seed, cycles,
             POOL_SIZE, HOT_SETS);

    rst_n = 1'b0;
    lookup = 1'b0;
    cmp = 1'b0;
    fill_valid = 1'b0;
    fill_hold = 1'b1;
    fence = 1'b0;
    build_pool();
    new_spell();
    apply_reset(3);

    // Run random traffic with a few resets in the middle of it
    next_reset = cycles / 4 + below(cycles / 4);
    for (int unsigned index = 0; index < cycles; index++) begin
      if (index == next_reset) begin
        apply_reset(1 + below(4));
        next_reset += cycles / 4 + below(cycles / 4);
      end
      run_cycle();
      if (index % PROGRESS_STEP == PROGRESS_STEP - 1)
        $display("ucache: cycle %0d, %0d checks, %0d compares, %0d hits, %0d fills written, %0d errors",
                 cycle, checks, compares, hits, writes, errors);
    end

    // Require every cover point and a check in every cycle
    floor_check("ucs_hit_one_line", cover_hit_one, 50);
    floor_check("ucs_hit_two_lines", cover_hit_two, 50);
    floor_check("ucs_miss_page", cover_miss_page, 10);
    floor_check("ucs_miss_second_line", cover_miss_second, 5);
    floor_check("ucs_first_carry_in", cover_first_carry, 10);
    floor_check("ucs_replace_full", cover_replace_full, 50);
    floor_check("ucs_twin_clear", cover_twin_clear, 5);
    floor_check("ucs_refill_clear", cover_refill_clear, 50);
    floor_check("ucs_fill_drop_busy", cover_drop_busy, 20);
    floor_check("ucs_fill_drop_fence", cover_drop_fence, 5);
    floor_check("ucs_fill_held", cover_held, 20);
    floor_check("ucs_fence_lookup", cover_fence_lookup, 3);
    floor_check("ucs_result_held", cover_result_held, 20);
    floor_check("ucs_fault", cover_fault, 10);
    floor_check("ucs_read_after_write", cover_read_after_write, 5);
    floor_check("ucs_page_replace", cover_page_replace, 10);
    floor_check("ucs_reset_traffic", cover_reset_traffic, 2);
    floor_check("ucs_first_cycle_access", cover_first_access, 3);
    floor_check("ucs_fill_ignored", cover_ignored, 20);
    if (checks < cycles) report($sformatf("%0d checks, below the floor of %0d", checks, cycles));
    $display("ucache: %0d checks, %0d compares, %0d hits, %0d fills written, %0d errors", checks,
             compares, hits, writes, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d (%0d checks)", test, seed, checks);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d (%0d errors in %0d checks)", test, seed, errors, checks);
      $fatal(1);
    end
  end

endmodule
