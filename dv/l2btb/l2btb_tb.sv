// L2 BTB unit testbench

module l2btb_tb;
  import dif_pkg::*;
  import l2btb_tb_pkg::*;

  localparam int unsigned HotSets = 6;
  localparam int unsigned TagsPerSet = 12;
  localparam int unsigned Variants = 3;
  localparam int unsigned Predictions = 32;
  localparam int unsigned SweepCycles = 4096;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                      rd_en;
  logic       [ VADDR_W-1:0] rd_start;
  logic                      rd_lost;
  logic                      p2_hit;
  logic       [L2_WAY_W-1:0] p2_way;
  btb_entry_t                p2_entry;
  l2_train_t                 train;
  logic                      write;
  logic                      sweep;
  logic       [L2_SET_W-1:0] sweep_set;

  dif_btb_l2 dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_en_i    (rd_en),
      .rd_start_i (rd_start),
      .rd_lost_o  (rd_lost),
      .p2_hit_o   (p2_hit),
      .p2_way_o   (p2_way),
      .p2_entry_o (p2_entry),
      .train_i    (train),
      .write_o    (write),
      .sweep_i    (sweep),
      .sweep_set_i(sweep_set)
  );

  // Probe the RAM ports of every way, to see the sweep and the written way
  logic [Ways-1:0] ram_enable;
  logic [Ways-1:0] ram_write;
  logic [Ways-1:0][L2_SET_W-1:0] ram_address;
  l2_line_t [Ways-1:0] ram_data;

  for (genvar way = 0; way < Ways; way++) begin : gen_probe
    assign ram_enable[way]  = dut.gen_way[way].u_ram.en_i;
    assign ram_write[way]   = dut.gen_way[way].u_ram.we_i;
    assign ram_address[way] = dut.gen_way[way].u_ram.addr_i;
    assign ram_data[way]    = dut.gen_way[way].u_ram.wdata_i;
  end

  l2btb_ref model;

  // Block starts that share a few sets, so that ways fill and pointers turn
  int unsigned hot_set[HotSets];
  logic [15:0] hot_tag[HotSets][TagsPerSet];
  btb_entry_t hot_entry[HotSets][TagsPerSet][Variants];

  // Lookups of recent P1 cycles, which training takes as its prediction
  typedef struct {
    logic [VADDR_W-1:0] start;
    bit                 lost;
    lookup_t            result;
  } prediction_t;

  prediction_t predictions[$];

  // Lookup in flight to P2
  bit pending_read;
  lookup_t expected;

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_messages = 20;

  // Cover counts
  int unsigned decisions[DecideCount];
  int unsigned hits;
  int unsigned lost_reads;
  int unsigned dropped_sweep_reads;
  int unsigned resets_checked;
  int unsigned sweeps_checked;

  function automatic void fail(string text);
    errors++;
    if (errors <= max_messages) $display("ERROR: l2btb_tb cycle %0d: %s", cycle, text);
    if (errors == max_messages + 1) begin
      $display("ERROR: l2btb_tb: further failures counted only");
    end
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic logic [VADDR_W-1:0] random_address();
    return {$urandom(), $urandom()} & {{(VADDR_W - 1) {1'b1}}, 1'b0};
  endfunction

  function automatic btb_entry_t random_entry();
    btb_entry_t entry;
    entry = {$urandom(), $urandom(), $urandom(), $urandom()};
    return entry;
  endfunction

  // Build a block start with the given set and tag, and random other bits
  function automatic logic [VADDR_W-1:0] start_of(int unsigned set, logic [15:0] tag);
    logic [VADDR_W-1:0] start;
    start = random_address();
    start[14:5] = 10'(set) ^ {start[4:1], 6'd0};
    start[30:15] = tag ^ start[46:31] ^ {start[4:1], 12'd0};
    return start;
  endfunction

  function automatic void pick_start(output logic [VADDR_W-1:0] start, output int hot,
                                     output int unsigned tag_index);
    if ($urandom_range(9) == 0) begin
      start = random_address();
      hot = -1;
      tag_index = 0;
    end else begin
      hot = $urandom_range(HotSets - 1);
      tag_index = $urandom_range(TagsPerSet - 1);
      start = start_of(hot_set[hot], hot_tag[hot][tag_index]);
    end
  endfunction

  function automatic btb_entry_t pick_entry(int hot, int unsigned tag_index);
    if (hot < 0) return random_entry();
    return hot_entry[hot][tag_index][$urandom_range(Variants-1)];
  endfunction

  // Find the pool place of a start, or -1 for a cold start
  function automatic void place_of(logic [VADDR_W-1:0] start, output int hot,
                                   output int unsigned tag_index);
    hot = -1;
    tag_index = 0;
    for (int unsigned set = 0; set < HotSets; set++) begin
      for (int unsigned tag = 0; tag < TagsPerSet; tag++) begin
        if (model.set_of(start) == hot_set[set] && model.tag_of(start) == hot_tag[set][tag]) begin
          hot = set;
          tag_index = tag;
        end
      end
    end
  endfunction

  // Draw a committed block, mostly one whose lookup the bench has seen
  function automatic l2_train_t random_train();
    l2_train_t   block;
    prediction_t seen;
    int          hot;
    int unsigned tag_index;

    block = '0;
    block.valid = 1'b1;
    if (predictions.size() > 0 && $urandom_range(9) < 7) begin
      seen = predictions[$urandom_range(predictions.size()-1)];
      block.start = seen.start;
      block.meta.lost = seen.lost;
      block.meta.hit = seen.result.hit;
      block.meta.way = L2_WAY_W'(seen.result.way);
      place_of(seen.start, hot, tag_index);
      if (seen.result.hit && $urandom_range(4) != 0) block.used = seen.result.entry;
      else block.used = pick_entry(hot, tag_index);
      block.l2_same = seen.result.hit && block.used == seen.result.entry;
    end else begin
      pick_start(block.start, hot, tag_index);
      block.meta.lost = $urandom_range(9) == 0;
      block.meta.hit = !block.meta.lost && $urandom_range(2) == 0;
      block.meta.way = L2_WAY_W'($urandom_range(Ways - 1));
      block.used = pick_entry(hot, tag_index);
      block.l2_same = block.meta.hit && $urandom_range(1);
    end
    block.entry = pick_entry(hot, tag_index);

    // Let ITTAGE own a target now and then, changed from the stored one
    if ($urandom_range(3) == 0) begin
      int unsigned slot = $urandom_range(1);
      block.mask[slot] = 1'b1;
      if ($urandom_range(1)) block.entry.slots[slot].target = random_entry().slots[slot].target;
    end
    block.l1_found = $urandom_range(3) != 0;
    block.l1_holds = block.l1_found && block.used == block.entry && $urandom_range(3) != 0;
    return block;
  endfunction

  // Drive idle inputs
  task automatic drive_idle();
    rd_en = 1'b0;
    rd_start = random_address();
    train = '0;
    train.start = random_address();
    sweep = 1'b0;
    sweep_set = '0;
  endtask

  // Compare P2 with the lookup of the cycle before
  function automatic void check_p2();
    if (!pending_read) begin
      check(p2_hit === 1'b0, $sformatf("P2 hit %b without a lookup", p2_hit));
      return;
    end
    check(p2_hit === expected.hit, $sformatf("P2 hit %b, expected %b", p2_hit, expected.hit));
    if (expected.hit) begin
      hits++;
      check(p2_way === L2_WAY_W'(expected.way), $sformatf(
            "P2 way %0d, expected %0d", p2_way, expected.way));
      check(p2_entry === expected.entry, $sformatf(
            "P2 entry %h, expected %h", p2_entry, expected.entry));
    end
  endfunction

  // Compare the port use of this cycle with the model's update
  function automatic void check_update(bit reading, bit made, update_t update);
    check(write === made, $sformatf("write_o %b, expected %b", write, made));
    check(rd_lost === model.busy(), $sformatf("rd_lost_o %b, expected %b", rd_lost, model.busy()));
    for (int unsigned way = 0; way < Ways; way++) begin
      bit expect_write = made && update.way == way;
      if (reading) begin
        check(ram_enable[way] === 1'b1 && ram_write[way] === 1'b0 &&
                ram_address[way] === L2_SET_W'(update.set),
              $sformatf("way %0d update read en %b we %b set %0d, expected set %0d", way,
                        ram_enable[way], ram_write[way], ram_address[way], update.set));
        continue;
      end
      check(ram_write[way] === expect_write && (!expect_write || ram_enable[way] === 1'b1),
            $sformatf("way %0d RAM write %b, expected %b", way, ram_write[way], expect_write));
      if (expect_write) begin
        check(
            ram_address[way] === L2_SET_W'(update.set) && ram_data[way].valid === 1'b1 &&
              ram_data[way].round === update.round && ram_data[way].tag === update.tag &&
              ram_data[way].entry === update.entry,
            $sformatf(
            "way %0d RAM write of set %0d tag %h round %b, expected set %0d tag %h round %b",
            way,
            ram_address[way],
            ram_data[way].tag,
            ram_data[way].round,
            update.set,
            update.tag,
            update.round
            ));
        check(model.copies(update.set, update.tag) == 1,
              $sformatf("tag %h in %0d ways of set %0d", update.tag,
                        model.copies(update.set, update.tag), update.set));
      end
    end
  endfunction

  // Sweep after reset, reading now and then to see the read dropped
  task automatic run_sweep();
    update_t unused_update;
    bit made;
    $display("l2btb_tb: cycle %0d, sweep of %0d cycles", cycle, SweepCycles);
    for (int unsigned row = 0; row < SweepCycles; row++) begin
      @(negedge clk);
      cycle++;
      made = model.write_cycle(unused_update);
      model.compare_cycle();
      model.step(1'b0);
      drive_idle();
      sweep = row < Sets;
      sweep_set = L2_SET_W'(row);
      rd_en = $urandom_range(1);
      rd_start = start_of(row % Sets, 16'($urandom()));
      #1;
      check_p2();
      check(write === 1'b0 && !made, $sformatf("write_o %b in the sweep", write));
      if (sweep) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          check(
              ram_enable[way] === 1'b1 && ram_write[way] === 1'b1 &&
                ram_address[way] === sweep_set && ram_data[way] === '0,
              $sformatf(
              "way %0d sweep write en %b we %b set %0d, expected set %0d",
              way,
              ram_enable[way],
              ram_write[way],
              ram_address[way],
              sweep_set
              ));
        end
        model.sweep_set(row);
        if (rd_en) dropped_sweep_reads++;
        pending_read = 1'b0;
      end else begin
        pending_read = rd_en;
        if (rd_en) expected = model.lookup(rd_start);
      end
    end
    sweeps_checked++;
  endtask

  // One cycle of random traffic
  task automatic traffic_cycle();
    update_t     update;
    bit          made;
    bit          reading;
    bit          busy;
    bit          accepted;
    decide_e     decision;
    prediction_t seen;
    int          hot;
    int unsigned tag_index;

    @(negedge clk);
    cycle++;
    busy = model.busy();
    reading = model.read_q;
    made = model.write_cycle(update);
    if (reading) update = model.update_q;
    model.compare_cycle();
    drive_idle();

    rd_en = $urandom_range(19) != 0;
    pick_start(rd_start, hot, tag_index);
    if ($urandom_range(9) < 7) train = random_train();
    #1;
    check_p2();
    check_update(reading, made, update);

    accepted = 1'b0;
    if (train.valid) begin
      decision = model.decide(train, accepted);
      decisions[decision]++;
    end
    model.step(accepted);

    pending_read = rd_en && !busy;
    if (rd_en) begin
      seen.start  = rd_start;
      seen.lost   = busy;
      seen.result = model.lookup(rd_start);
      if (busy) begin
        lost_reads++;
        seen.result = '{hit: 1'b0, way: 0, entry: '0};
      end
      expected = seen.result;
      predictions.push_front(seen);
      if (predictions.size() > Predictions) void'(predictions.pop_back());
    end
  endtask

  // Reset in mid-traffic, with a lookup in the first cycle after it
  task automatic reset_in_traffic();
    $display("l2btb_tb: cycle %0d, reset in traffic", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      check(write === 1'b0 && rd_lost === 1'b0 && p2_hit === 1'b0, $sformatf(
            "outputs in reset: write %b lost %b hit %b", write, rd_lost, p2_hit));
    end
    rst_n = 1'b1;
    model.reset();
    pending_read = 1'b0;
    predictions.delete();
    resets_checked++;
  endtask

  initial begin
    seed = 1;
    test_name = "l2btb_unit";
    cycles = 60000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed);
    $display("l2btb_tb: test %s seed %0d, %0d cycles", test_name, seed, cycles);

    model = new();
    for (int unsigned set = 0; set < HotSets; set++) begin
      hot_set[set] = $urandom_range(Sets - 1);
      for (int unsigned tag = 0; tag < TagsPerSet; tag++) begin
        // Give some sets the tag of a swept line, which only the valid bits tell apart
        hot_tag[set][tag] = (tag == 0 && set % 2 == 0) ? '0 : 16'($urandom());
        for (int unsigned variant = 0; variant < Variants; variant++) begin
          hot_entry[set][tag][variant] = random_entry();
        end
      end
    end

    // Reset and sweep
    rst_n = 1'b0;
    drive_idle();
    pending_read = 1'b0;
    model.reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_sweep();

    // Random traffic, with a reset and a second sweep halfway
    while (cycle < cycles) begin
      traffic_cycle();
      if (cycle == cycles / 2) begin
        reset_in_traffic();
        run_sweep();
      end
      if (cycle % 10000 == 0) begin
        $display("l2btb_tb: cycle %0d, %0d checks, %0d errors", cycle, checks, errors);
      end
    end

    // Check the last P2 cycle
    @(negedge clk);
    cycle++;
    drive_idle();
    #1;
    check_p2();

    $display("l2btb_tb: %0d checks, %0d hits, %0d lost reads, %0d reads dropped in the sweep",
             checks, hits, lost_reads, dropped_sweep_reads);
    $display(
        "l2btb_tb: requests after a recent update %0d (%0d equal), lost %0d (%0d held by the L1, %0d missing from the L1), missed %0d, hit %0d (%0d equal), dropped %0d",
        decisions[DecideRecentRequest], decisions[DecideRecentSame], decisions[DecideLostRequest],
        decisions[DecideLostHeld], decisions[DecideLostMissed], decisions[DecideMissRequest],
        decisions[DecideHitRequest], decisions[DecideHitSame], model.dropped);
    $display("l2btb_tb: %0d updates accepted in the compare cycle before them, %0d window entries marked by a replacement",
             model.compare_accepts, model.window_marks);
    $display("l2btb_tb: %0d requests forced by a mark where the lookup agreed with the entry, %0d by any mark",
             model.forced_requests, decisions[DecideRecentReplaced]);
    $display("l2btb_tb: %0d writes into the pointer's way of a full set whose tag hit there",
             model.pointer_hits);
    $display(
        "l2btb_tb: updates already holding the entry %0d, to the hit way %0d, to an invalid way %0d, to the pointer's way %0d",
        model.outcomes[UpdateSame], model.outcomes[UpdateHitWay], model.outcomes[UpdateInvalidWay],
        model.outcomes[UpdatePointerWay]);

    // Fail a run that missed a case it is meant to reach
    for (int unsigned kind = 0; kind < DecideCount; kind++) begin
      if (decisions[kind] == 0) fail($sformatf("no request decision of kind %0d", kind));
    end
    for (int unsigned kind = 0; kind < UpdateCount; kind++) begin
      if (model.outcomes[kind] == 0) fail($sformatf("no update outcome of kind %0d", kind));
    end
    if (model.dropped == 0) fail("no request dropped");
    if (model.compare_accepts == 0) fail("no update accepted in a compare cycle");
    if (model.window_marks == 0) fail("no window entry marked");
    if (model.forced_requests == 0) fail("no request forced by a mark over an agreeing lookup");
    if (model.pointer_hits == 0) fail("no write into the pointer's way whose tag hit there");
    if (hits == 0 || lost_reads == 0) fail("no hit or no lost read");
    if (dropped_sweep_reads == 0 || sweeps_checked < 2) fail("sweep not checked twice");
    if (resets_checked == 0) fail("no reset in traffic");

    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
