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

  // Pick a page whose signature with this start equals a given one
  function automatic logic [PPN_W-1:0] ppn_with_sig(logic [VADDR_W-1:0] start, logic [7:0] sig);
    logic [PPN_W-1:0] ppn;
    ppn = random_ppn();
    ppn[7:0] = 8'h00;
    ppn[7:0] = model.signature(start, ppn) ^ sig;
    return ppn;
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
          block.ppn[0] = ppn_with_sig(block.start,
                                      model.signature(blocks[hot][0].start, blocks[hot][0].ppn[0]));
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
