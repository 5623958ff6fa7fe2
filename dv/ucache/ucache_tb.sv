// Micro-op cache unit testbench

module ucache_tb;
  import dif_pkg::*;
  import ucache_tb_pkg::*;

  localparam int unsigned HotSets = 4;
  localparam int unsigned BlocksPerSet = 14;
  localparam int unsigned LineBits = $bits(uc_line_t);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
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

  // Probe the RAM port of every way
  logic [Ways-1:0] ram_enable;
  logic [Ways-1:0] ram_write;
  logic [Ways-1:0][UC_SET_W-1:0] ram_address;
  uc_line_t [Ways-1:0] ram_data;
  logic [Ways-1:0] ram_pad_zero;

  for (genvar way = 0; way < Ways; way++) begin : gen_probe
    assign ram_enable[way]   = dut.gen_way[way].u_lines.en_i;
    assign ram_write[way]    = dut.gen_way[way].u_lines.we_i;
    assign ram_address[way]  = dut.gen_way[way].u_lines.addr_i;
    assign ram_data[way]     = dut.gen_way[way].u_lines.wdata_i[LineBits-1:0];
    assign ram_pad_zero[way] = dut.gen_way[way].u_lines.wdata_i[UC_ROW_W-1:LineBits] == '0;
  end

  // Blocks that share a few sets, some of them with the signature of another
  typedef struct {
    logic [VADDR_W-1:0] start;
    logic [PPN_W-1:0]   ppn[2];
    bit                 carry_in;
  } block_t;

  block_t      blocks            [HotSets][BlocksPerSet];

  ucache_ref   model;
  lookup_t     pending_look;
  bit          pending;
  uc_hit_t     held;

  string       test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_messages = 20;
  int unsigned hits;
  int unsigned lookups;
  int unsigned writes;
  int unsigned resets_checked;
  int unsigned fences;

  function automatic void fail(string text);
    errors++;
    if (errors <= max_messages) $display("ERROR: ucache_tb cycle %0d: %s", cycle, text);
    if (errors == max_messages + 1) $display("ERROR: ucache_tb: further failures counted only");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic logic [VADDR_W-1:0] random_address();
    return {$urandom(), $urandom()} & {{(VADDR_W - 1) {1'b1}}, 1'b0};
  endfunction

  function automatic logic [PPN_W-1:0] random_ppn();
    return PPN_W'({$urandom(), $urandom()});
  endfunction

  // Change the second tag byte of a start so that its signature equals a given one
  function automatic logic [VADDR_W-1:0] start_with_sig(logic [VADDR_W-1:0] start, logic [7:0] sig);
    start[22:15] = 8'h00;
    start[22:15] = model.signature(start) ^ sig;
    return start;
  endfunction

  function automatic void make_blocks();
    for (int unsigned hot = 0; hot < HotSets; hot++) begin
      int unsigned set = $urandom_range(Sets - 1);
      for (int unsigned index = 0; index < BlocksPerSet; index++) begin
        block_t block;
        block.start = random_address();
        block.start[10:5] = 6'(set);
        block.ppn[0] = random_ppn();
        block.ppn[1] = random_ppn();
        block.carry_in = $urandom_range(3) == 0;
        // Collide with the first block of the set
        if (index >= 1 && index <= 2) begin
          block.start = start_with_sig(block.start, model.signature(blocks[hot][0].start));
        end
        // Same start as the first block, other carry-in
        if (index == 3) begin
          block.start = blocks[hot][0].start;
          block.ppn = blocks[hot][0].ppn;
          block.carry_in = !blocks[hot][0].carry_in;
        end
        blocks[hot][index] = block;
      end
    end
  endfunction

  function automatic uc_uop_t random_uop();
    uc_uop_t uop;
    uop = {$urandom(), $urandom(), $urandom(), $urandom()};
    return uop;
  endfunction

  // Build a consistent decoded block
  function automatic uc_fill_t random_fill(block_t block, bit other_page);
    uc_fill_t result;
    int unsigned count;
    int unsigned placed;
    int unsigned parcel;

    result = '0;
    result.start = block.start;
    result.carry_in = ($urandom_range(9) == 0) ? !block.carry_in : block.carry_in;
    result.ppn = block.ppn[other_page];
    result.end_offset = OFFSET_W'($urandom_range(15));
    count = $urandom_range(result.end_offset + 1);
    if (result.end_offset == 15 && $urandom_range(1)) count = $urandom_range(9, 16);
    result.count = UC_COUNT_W'(count);

    // Choose distinct end parcels, in order
    placed = 0;
    parcel = 0;
    while (placed < count) begin
      int unsigned left = count - placed;
      int unsigned room = result.end_offset + 1 - parcel;
      if (room == left || $urandom_range(room - 1) < left) begin
        result.uops[placed] = random_uop();
        result.uops[placed].offset = OFFSET_W'(parcel);
        result.pd_info.inst_end[parcel] = 1'b1;
        placed++;
      end
      parcel++;
    end
    for (int unsigned slot = count; slot < BlockUops; slot++) begin
      if ($urandom_range(1)) result.uops[slot] = random_uop();
    end

    result.pd_info.br_end = PARCELS'($urandom()) & result.pd_info.inst_end;
    result.pd_info.call_end = PARCELS'($urandom()) & result.pd_info.br_end;
    result.pd_info.first[0] = {$urandom(), $urandom()};
    result.pd_info.more = $urandom_range(1);
    if (!result.pd_info.inst_end[result.end_offset] && $urandom_range(1)) begin
      result.carry_out.valid  = 1'b1;
      result.carry_out.parcel = PARCEL_W'($urandom());
    end
    return result;
  endfunction

  // A fill for a block that is never cached
  function automatic uc_fill_t never_cached_fill();
    uc_fill_t result;
    block_t   block;
    block.start = random_address();
    block.ppn[0] = random_ppn();
    block.ppn[1] = block.ppn[0];
    block.carry_in = 1'b1;
    if ($urandom_range(1)) begin
      block.start[11:5] = 7'h7f;
      block.start[4:1]  = 4'($urandom_range(1, 15));
    end else begin
      block.start[11:1] = '0;
    end
    result = random_fill(block, 1'b0);
    if (block.start[11:1] == 0) result.carry_in = 1'b1;
    return result;
  endfunction

  task automatic drive_idle();
    lookup = 1'b0;
    lookup_start = random_address();
    cmp = 1'b0;
    cmp_ok = 1'b0;
    cmp_ppn = random_ppn();
    cmp_first = 1'b0;
    fill_valid = 1'b0;
    fill = '0;
    fill_hold = 1'b0;
    fence = 1'b0;
  endtask

  // Compare the row written to a way with the model's line
  function automatic void check_row(int unsigned way, line_t line, int unsigned set);
    uc_line_t row;
    row = ram_data[way];
    check(ram_address[way] === UC_SET_W'(set), $sformatf(
          "way %0d written at set %0d, expected %0d", way, ram_address[way], set));
    check(
        row.tag === {line.start[47:11], line.start[4:1]} && row.ppn === line.ppn &&
          row.carry_in === line.carry_in && row.second === line.second &&
          row.end_offset === line.end_offset && row.count === UC_COUNT_W'(line.count),
        $sformatf("way %0d row key differs", way));
    for (int unsigned slot = 0; slot < LineUops; slot++) begin
      check(row.uops[slot] === line.uops[slot], $sformatf("way %0d uop %0d differs", way, slot));
    end
    check(row.pd_info === line.pd_info && row.carry_out === line.carry_out, $sformatf(
          "way %0d block information differs", way));
    check(ram_pad_zero[way] === 1'b1, $sformatf("way %0d spare row bits not zero", way));
  endfunction

  // Check the RAM ports against the model's write of this edge
  function automatic void check_rams(bit go, write_t write);
    for (int unsigned way = 0; way < Ways; way++) begin
      bit expect_write = go && (way == write.first_way || (write.two && way == write.second_way));
      bit written = ram_enable[way] === 1'b1 && ram_write[way] === 1'b1;
      check(written == expect_write, $sformatf(
            "way %0d written %b, expected %b", way, written, expect_write));
      if (lookup) begin
        check(
            ram_enable[way] === 1'b1 && ram_write[way] === 1'b0 &&
              ram_address[way] === UC_SET_W'(model.set_of(
            lookup_start)), $sformatf("way %0d not read for the lookup", way));
      end
      if (expect_write && written) begin
        check_row(way, model.lines_q[write.set][way], write.set);
      end
    end
  endfunction

  function automatic void pick_block(output block_t block, output int unsigned hot);
    hot   = $urandom_range(HotSets - 1);
    block = blocks[hot][$urandom_range(BlocksPerSet-1)];
  endfunction

  // One cycle of random traffic
  task automatic traffic_cycle(int unsigned fence_rate, int unsigned hold_rate);
    block_t block;
    int unsigned hot;
    bit want_lookup;
    bit go;
    write_t write;
    uc_hit_t expected;

    @(negedge clk);
    cycle++;
    drive_idle();

    fence = $urandom_range(fence_rate - 1) == 0;
    fill_hold = $urandom_range(hold_rate - 1) == 0;
    if ($urandom_range(2) == 0) begin
      fill_valid = 1'b1;
      if ($urandom_range(30) == 0) begin
        fill = never_cached_fill();
      end else begin
        pick_block(block, hot);
        fill = random_fill(block, $urandom_range(7) == 0);
      end
    end

    // Compare the lookup of the cycle before, most of the time
    if (pending && $urandom_range(9) != 0) begin
      cmp = 1'b1;
      cmp_ok = $urandom_range(11) != 0;
      cmp_first = $urandom_range(4) == 0;
      cmp_ppn = random_ppn();
      for (int unsigned way = 0; way < Ways; way++) begin
        line_t line = pending_look.lines[way];
        if (model.same_tag(line.start, pending_look.start) && $urandom_range(5) != 0) begin
          cmp_ppn = line.ppn;
        end
      end
    end else if ($urandom_range(9) == 0) begin
      cmp = 1'b1;
    end
    #1;

    go = model.fill_go(fill_hold);
    check(fill_go === go, $sformatf("fill_go_o %b, expected %b", fill_go, go));

    // Look up only where no fill writes, as F1 does
    want_lookup = $urandom_range(3) != 0;
    if (want_lookup && !fill_go) begin
      lookup = 1'b1;
      pick_block(block, hot);
      lookup_start = $urandom_range(15) == 0 ? random_address() : block.start;
    end
    #1;

    if (cmp) begin
      expected = model.compare(pending_look, cmp_ok, cmp_ppn, cmp_first);
      held = expected;
    end else begin
      expected = held;
    end
    check(hit === expected.hit, $sformatf("hit_o %b, expected %b", hit, expected.hit));
    check(rec === expected, $sformatf(
          "record differs, hit %b count %0d, expected hit %b count %0d",
          rec.hit,
          rec.count,
          expected.hit,
          expected.count
          ));
    if (cmp && expected.hit) hits++;

    pending = lookup;
    if (lookup) begin
      pending_look = model.lookup(lookup_start, fence);
      lookups++;
    end

    go = model.clock(fill_hold, fence, fill_valid, fill, write);
    if (go) writes++;
    if (fence) fences++;
    check_rams(go, write);
  endtask

  // One cycle of directed traffic, checked against the reference like the random cycles
  task automatic directed_cycle(bit fill_on, uc_fill_t fill_in, bit lookup_on,
                                logic [VADDR_W-1:0] start, bit cmp_on, logic [PPN_W-1:0] ppn,
                                bit first, output bit written, output uc_hit_t seen);
    write_t  write;
    uc_hit_t expected;

    @(negedge clk);
    cycle++;
    drive_idle();
    fill_valid = fill_on;
    if (fill_on) fill = fill_in;
    cmp = cmp_on;
    cmp_ok = cmp_on;
    cmp_ppn = ppn;
    cmp_first = first;
    #1;

    written = model.fill_go(1'b0);
    check(fill_go === written, $sformatf("fill_go_o %b, expected %b", fill_go, written));
    if (lookup_on && !fill_go) begin
      lookup = 1'b1;
      lookup_start = start;
    end
    check(lookup === lookup_on, "directed lookup met a fill write");
    #1;

    if (cmp) begin
      expected = model.compare(pending_look, cmp_ok, cmp_ppn, cmp_first);
      held = expected;
    end else begin
      expected = held;
    end
    check(rec === expected, $sformatf(
          "record differs, hit %b count %0d, expected hit %b count %0d",
          rec.hit,
          rec.count,
          expected.hit,
          expected.count
          ));
    seen = rec;

    pending = lookup;
    if (lookup) pending_look = model.lookup(lookup_start, 1'b0);
    written = model.clock(1'b0, 1'b0, fill_valid, fill, write);
    if (written) writes++;
    check_rams(written, write);
  endtask

  // Offer a fill and wait for its write
  task automatic directed_fill(uc_fill_t fill_in);
    bit written;
    uc_hit_t seen;
    directed_cycle(1'b1, fill_in, 1'b0, '0, 1'b0, '0, 1'b0, written, seen);
    for (int unsigned wait_cycles = 0; wait_cycles < 4; wait_cycles++) begin
      directed_cycle(1'b0, '0, 1'b0, '0, 1'b0, '0, 1'b0, written, seen);
      if (written) return;
    end
    fail($sformatf("directed fill of %h was not written", fill_in.start));
  endtask

  // Look a start up and compare it on one page in the next cycle
  task automatic directed_lookup(logic [VADDR_W-1:0] start, logic [PPN_W-1:0] ppn, bit first,
                                 output uc_hit_t seen);
    bit written;
    directed_cycle(1'b0, '0, 1'b1, start, 1'b0, '0, 1'b0, written, seen);
    directed_cycle(1'b0, '0, 1'b0, '0, 1'b1, ppn, first, written, seen);
  endtask

  // Hit record that one fill alone gives
  function automatic uc_hit_t record_of(uc_fill_t fill_in);
    uc_hit_t result;
    result = '0;
    result.hit = 1'b1;
    result.carry_in = fill_in.carry_in;
    result.end_offset = fill_in.end_offset;
    result.count = fill_in.count;
    result.pd_info = fill_in.pd_info;
    result.carry_out = fill_in.carry_out;
    for (int unsigned slot = 0; slot < BlockUops; slot++) begin
      if (slot < fill_in.count) result.uops[slot] = fill_in.uops[slot];
    end
    for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
      result.covered[parcel] = parcel == fill_in.end_offset ||
          (parcel < fill_in.end_offset && fill_in.pd_info.inst_end[parcel]);
    end
    return result;
  endfunction

  // Every fill clears the lines of its start, so only the newest fill of a start can hit, on its
  // own page, and a hit must be its whole record rather than a mix of two fills.
  function automatic void check_whole(string name, uc_hit_t seen, uc_fill_t round_fills[$],
                                      logic [PPN_W-1:0] ppn, bit first);
    uc_fill_t newest;
    bit expect_hit;
    int equal_fill;

    newest = round_fills[$];
    expect_hit = newest.ppn == ppn && !(first && newest.carry_in);
    check(seen.hit === expect_hit, $sformatf(
          "%s: hit %b on page %h first %b, expected %b", name, seen.hit, ppn, first, expect_hit));
    if (!seen.hit) return;

    // Name the fill that the record equals, or -1 for a mix
    equal_fill = -1;
    foreach (round_fills[index]) begin
      if (seen === record_of(round_fills[index])) equal_fill = index;
    end
    check(seen === record_of(newest), $sformatf(
          "%s: hit on page %h is not the newest fill's whole record (equals fill %0d of %0d)",
          name,
          ppn,
          equal_fill,
          round_fills.size()
          ));
  endfunction

  // Build a fill of one start with a given page, carry-in and size
  function automatic uc_fill_t sized_fill(logic [VADDR_W-1:0] start, logic [PPN_W-1:0] ppn,
                                          bit carry_in, bit two_lines);
    block_t   block;
    uc_fill_t result;
    block.start = start;
    block.ppn[0] = ppn;
    block.ppn[1] = ppn;
    block.carry_in = carry_in;
    do begin
      result = random_fill(block, 1'b0);
    end while ((result.count > LineUops) != two_lines || result.count == 0);
    result.carry_in = carry_in;
    return result;
  endfunction

  // Two fills of one start in one set: two pages, two carry-ins and two ends. The way select
  // works on the tag alone, so a second line of the tag left valid would give a mixed record.
  task automatic directed_same_tag();
    logic [VADDR_W-1:0] start;
    logic [PPN_W-1:0] page_a;
    logic [PPN_W-1:0] page_b;
    uc_fill_t fills[$];
    uc_fill_t round_fills[$];
    uc_hit_t seen;
    int unsigned hits_before;

    for (int unsigned round = 0; round < 8; round++) begin
      start = random_address();
      // Stay off set 63, where a start can cross a page and is never cached
      start[10:5] = 6'(round * 8 + 1);
      page_a = random_ppn();
      do begin
        page_b = random_ppn();
      end while (page_b == page_a);
      hits_before = hits;
      round_fills.delete();
      $display("ucache_tb: cycle %0d, directed round %0d, start %h in set %0d", cycle, round,
               start, start[10:5]);

      // Same start on two pages, the first with two lines and the second with one
      fills.delete();
      fills.push_back(sized_fill(start, page_a, 1'b0, 1'b1));
      fills.push_back(sized_fill(start, page_b, 1'b0, 1'b0));
      foreach (fills[index]) begin
        directed_fill(fills[index]);
        round_fills.push_back(fills[index]);
      end
      directed_lookup(start, page_a, 1'b0, seen);
      check_whole("two pages", seen, round_fills, page_a, 1'b0);
      if (seen.hit) hits++;
      directed_lookup(start, page_b, 1'b0, seen);
      check_whole("two pages", seen, round_fills, page_b, 1'b0);
      if (seen.hit) hits++;

      // Same start and page with two carry-ins, then a first block that must skip the carry-in
      fills.delete();
      fills.push_back(sized_fill(start, page_a, 1'b0, round[0]));
      fills.push_back(sized_fill(start, page_a, 1'b1, !round[0]));
      foreach (fills[index]) begin
        directed_fill(fills[index]);
        round_fills.push_back(fills[index]);
      end
      directed_lookup(start, page_a, 1'b0, seen);
      check_whole("two carry-ins", seen, round_fills, page_a, 1'b0);
      if (seen.hit) hits++;
      directed_lookup(start, page_a, 1'b1, seen);
      check_whole("two carry-ins", seen, round_fills, page_a, 1'b1);

      // Same start and page decoded to two ends, two lines before one
      fills.delete();
      fills.push_back(sized_fill(start, page_a, 1'b0, 1'b1));
      fills.push_back(sized_fill(start, page_a, 1'b0, 1'b0));
      foreach (fills[index]) begin
        directed_fill(fills[index]);
        round_fills.push_back(fills[index]);
      end
      directed_lookup(start, page_a, 1'b0, seen);
      check_whole("two ends", seen, round_fills, page_a, 1'b0);
      if (seen.hit) hits++;
      directed_lookup(start, page_b, 1'b0, seen);
      check_whole("two ends", seen, round_fills, page_b, 1'b0);
      if (seen.hit) hits++;

      check(hits > hits_before, $sformatf("directed round %0d made no hit", round));
    end
  endtask

  // Reset in mid-traffic, with a lookup and a fill in the first cycle after it
  task automatic reset_in_traffic();
    block_t block;
    int unsigned hot;
    write_t write;
    bit go;

    $display("ucache_tb: cycle %0d, reset in traffic", cycle);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      #1;
      check(hit === 1'b0 && fill_go === 1'b0, $sformatf(
            "outputs in reset: hit %b fill_go %b", hit, fill_go));
    end
    rst_n = 1'b1;
    model.reset();
    held = '0;
    pending = 1'b0;

    @(negedge clk);
    cycle++;
    drive_idle();
    pick_block(block, hot);
    lookup = 1'b1;
    lookup_start = block.start;
    fill_valid = 1'b1;
    fill = random_fill(block, 1'b0);
    #1;
    check(hit === 1'b0 && fill_go === 1'b0, "hit or fill write in the first cycle after reset");
    pending_look = model.lookup(lookup_start, 1'b0);
    pending = 1'b1;
    go = model.clock(1'b0, 1'b0, 1'b1, fill, write);
    check_rams(go, write);
    resets_checked++;
  endtask

  initial begin
    seed = 1;
    test_name = "ucache_unit";
    cycles = 60000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed);
    $display("ucache_tb: test %s seed %0d, %0d cycles", test_name, seed, cycles);

    model = new();
    model.reset();
    make_blocks();
    held = '0;
    pending = 1'b0;

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Lines of one tag in one set
    directed_same_tag();
    $display("ucache_tb: cycle %0d, directed rounds done, %0d hits, %0d errors", cycle, hits,
             errors);

    // Random traffic in phases of rare and frequent fences, with a reset halfway
    while (cycle < cycles) begin
      automatic int unsigned phase = (cycle / 5000) % 3;
      traffic_cycle(phase == 2 ? 40 : 2000, phase == 1 ? 3 : 12);
      if (cycle == cycles / 2) reset_in_traffic();
      if (cycle % 10000 == 0) begin
        $display(
            "ucache_tb: cycle %0d, %0d checks, %0d hits of %0d lookups, %0d writes, %0d errors",
            cycle, checks, hits, lookups, writes, errors);
      end
    end

    $display("ucache_tb: %0d checks, %0d hits of %0d lookups, %0d writes, %0d fences", checks,
             hits, lookups, writes, fences);
    $display("ucache_tb: hits of one line %0d, of two lines %0d", model.covers[CoverHitOne],
             model.covers[CoverHitTwo]);
    $display(
        "ucache_tb: misses without the second line %0d, for a carry-in first block %0d, on the page %0d",
        model.covers[CoverMissNoSecond], model.covers[CoverMissCarryFirst],
        model.covers[CoverMissPage]);
    $display("ucache_tb: copies cleared %0d, other blocks cleared by their signature %0d",
             model.covers[CoverClearSame], model.covers[CoverClearOther]);
    $display("ucache_tb: first lines to an invalid way %0d, to the pointer's way %0d",
             model.covers[CoverWayInvalid], model.covers[CoverWayPointer]);
    $display(
        "ucache_tb: fills dropped busy %0d, by a fence %0d, never cached %0d, buffered at a fence %0d, written after a hold %0d",
        model.covers[CoverFillBusy], model.covers[CoverFillFence],
        model.covers[CoverFillNeverCached], model.covers[CoverFenceBuffered],
        model.covers[CoverGoAfterHold]);

    // Fail a run that missed a case it is meant to reach
    for (int unsigned kind = 0; kind < CoverCount; kind++) begin
      if (model.covers[kind] == 0) fail($sformatf("cover point %s not reached", cover_e'(kind)));
    end
    if (resets_checked == 0) fail("no reset in traffic");

    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
