// ITTAGE unit testbench

module ittage_tb;
  import dif_pkg::*;
  import ittage_tb_pkg::*;

  localparam int unsigned Contexts = 24;
  localparam int unsigned TargetPool = 6;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                           rd_en;
  logic        [     VADDR_W-1:0] rd_start;
  hist_ckpt_t                     rd_hist;
  itt_region_t [     REGIONS-1:0] regions;
  logic                           p2_valid;
  logic        [     VADDR_W-1:0] p2_target;
  logic        [ITTAGE_SRC_W-1:0] p2_src;
  itt_meta_t                      p2_meta;
  itt_write_t  [ ITTAGE_TABLES:0] wr;
  logic                           sweep;
  logic        [ITTAGE_ROW_W-1:0] sweep_row;

  dif_ittage dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_en_i    (rd_en),
      .rd_start_i (rd_start),
      .rd_hist_i  (rd_hist),
      .regions_i  (regions),
      .p2_valid_o (p2_valid),
      .p2_target_o(p2_target),
      .p2_src_o   (p2_src),
      .p2_meta_o  (p2_meta),
      .wr_i       (wr),
      .sweep_i    (sweep),
      .sweep_row_i(sweep_row)
  );

  ittage_ref model;

  // Lookups that repeat, so that writes land where reads find them
  logic [VADDR_W-1:0] context_start[Contexts];
  hist_ckpt_t context_hist[Contexts];
  itt_target_t target_pool[TargetPool];

  // Lookup in flight to P2
  bit pending;
  lookup_t expected;

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_messages = 20;

  // Cover counts
  int unsigned source_count[8];
  int unsigned yields;
  int unsigned same_cycle_writes;
  int unsigned next_cycle_reads;
  int unsigned alt_same;
  int unsigned hit_count[1:6];
  int unsigned idle_checks;
  int unsigned resets_checked;
  int unsigned swept_zero_tags;

  // Rows written in the previous cycle, per table
  bit last_written[0:6];
  logic [8:0] last_row[0:6];

  function automatic void fail(string text);
    errors++;
    if (errors <= max_messages) $display("ERROR: ittage_tb cycle %0d: %s", cycle, text);
    else if (errors == max_messages + 1)
      $display("ERROR: ittage_tb: further failures counted only");
  endfunction

  function automatic logic [VADDR_W-1:0] random_address();
    return VADDR_W'({$urandom(), $urandom()});
  endfunction

  function automatic hist_ckpt_t random_hist();
    logic [$bits(hist_ckpt_t)-1:0] bits = '0;
    for (int unsigned i = 0; i < $bits(hist_ckpt_t); i += 32) begin
      bits = (bits << 32) | $bits(hist_ckpt_t)'($urandom());
    end
    return hist_ckpt_t'(bits);
  endfunction

  function automatic itt_target_t random_target();
    if ($urandom_range(3) != 0) return target_pool[$urandom_range(TargetPool-1)];
    return itt_target_t'($urandom());
  endfunction

  // Pick a lookup, mostly from the context pool
  task automatic choose_lookup(output logic [VADDR_W-1:0] start, output hist_ckpt_t hist);
    if ($urandom_range(9) < 8) begin
      int unsigned index = $urandom_range(Contexts - 1);
      start = context_start[index];
      hist  = context_hist[index];
    end else begin
      start = random_address();
      hist  = random_hist();
    end
  endtask

  // Random field write to table t, aimed at a context row or at this cycle's lookup
  function automatic itt_write_t random_write(int unsigned t, logic [VADDR_W-1:0] read_start,
                                              hist_ckpt_t read_hist);
    itt_write_t write_entry;
    logic [VADDR_W-1:0] start;
    hist_ckpt_t hist;
    int unsigned aim = $urandom_range(9);

    write_entry = '0;
    if (aim < 3) begin
      start = read_start;
      hist  = read_hist;
    end else begin
      int unsigned index = $urandom_range(Contexts - 1);
      start = context_start[index];
      hist  = context_hist[index];
    end

    write_entry.valid = 1'b1;
    write_entry.data.target = random_target();
    write_entry.data.ctr = ITTAGE_CTR_W'($urandom());
    write_entry.target_we = 1'($urandom_range(1));
    write_entry.ctr_we = 1'($urandom_range(1));
    if (t == 0) begin
      write_entry.row = model.base_row(start);
      write_entry.data.valid = $urandom_range(4) != 0;
    end else begin
      write_entry.row = model.tagged_row(t, start, hist);
      write_entry.tag_we = 1'($urandom_range(1));
      write_entry.data.valid = 1'b1;
      write_entry.u_we = 1'($urandom_range(1));
      write_entry.data.u = 1'($urandom_range(1));
      write_entry.data.tag = model.tagged_tag(t, start, hist);
      // Miss the tag now and then
      if ($urandom_range(5) == 0) write_entry.data.tag ^= 11'(1 << $urandom_range(TagWidth[t] - 1));
    end
    if (aim == 9) write_entry.row = ITTAGE_ROW_W'($urandom());
    return write_entry;
  endfunction

  function automatic logic [VADDR_W-1:0] expand(itt_target_t target);
    return {regions[target.region].high, target.offset, 1'b0};
  endfunction

  // Compare every P2 output with the reference
  function automatic void check_p2();
    logic [ITTAGE_SRC_W-1:0] src;
    logic [     VADDR_W-1:0] provider_address;
    checks++;
    if (!pending) begin
      idle_checks++;
      if (p2_valid !== 1'b0 || p2_src !== ITTAGE_SRC_NONE) begin
        fail($sformatf("no lookup in P2, valid %b src %0d", p2_valid, p2_src));
      end
      return;
    end

    src = ITTAGE_SRC_W'(expected.used);
    source_count[expected.used]++;
    if (expected.provider != 0 && expected.used != expected.provider) yields++;
    if (expected.provider != 0 && !expected.alt_differs) alt_same++;
    swept_zero_tags += expected.swept_zero_tags;
    for (int unsigned k = 1; k <= 6; k++) if (expected.hit[k]) hit_count[k]++;

    if (p2_valid !== (expected.used != 7)) begin
      fail($sformatf("valid %b, expected %b", p2_valid, expected.used != 7));
    end
    if (p2_src !== src) fail($sformatf("source %0d, expected %0d", p2_src, src));
    if (expected.used != 7 && p2_target !== expand(expected.used_target)) begin
      fail($sformatf("target %h, expected %h", p2_target, expand(expected.used_target)));
    end

    for (int unsigned t = 0; t <= 6; t++) begin
      if (p2_meta.row[t] !== expected.row[t]) begin
        fail($sformatf("row of table %0d %0d, expected %0d", t, p2_meta.row[t], expected.row[t]));
      end
    end
    for (int unsigned k = 1; k <= 6; k++) begin
      if (p2_meta.tag[k] !== expected.tag[k]) begin
        fail($sformatf("tag of I%0d %h, expected %h", k, p2_meta.tag[k], expected.tag[k]));
      end
      if (p2_meta.hit[k] !== expected.hit[k]) begin
        fail($sformatf("hit of I%0d %b, expected %b", k, p2_meta.hit[k], expected.hit[k]));
      end
      if (p2_meta.u[k] !== expected.u[k]) begin
        fail($sformatf("u of I%0d %b, expected %b", k, p2_meta.u[k], expected.u[k]));
      end
    end
    if (p2_meta.provider !== ITTAGE_SRC_W'(expected.provider)) begin
      fail($sformatf("provider %0d, expected %0d", p2_meta.provider, expected.provider));
    end
    if (p2_meta.provider_entry !== expected.provider_entry) begin
      fail($sformatf(
           "provider entry %h, expected %h", p2_meta.provider_entry, expected.provider_entry));
    end
    provider_address = expand(expected.provider_entry.target);
    if (p2_meta.provider_high !== provider_address[VADDR_W-1:REGION_LOW]) begin
      fail($sformatf("provider region %h, expected %h", p2_meta.provider_high,
                     provider_address[VADDR_W-1:REGION_LOW]));
    end
    if (p2_meta.base_valid !== expected.base_valid) begin
      fail($sformatf("base valid %b, expected %b", p2_meta.base_valid, expected.base_valid));
    end
    if (p2_meta.alt !== ITTAGE_SRC_W'(expected.alt)) begin
      fail($sformatf("alt %0d, expected %0d", p2_meta.alt, expected.alt));
    end
    if (p2_meta.alt_target !== expected.alt_target) begin
      fail($sformatf("alt target %h, expected %h", p2_meta.alt_target, expected.alt_target));
    end
    if (p2_meta.used !== src) fail($sformatf("used %0d, expected %0d", p2_meta.used, src));
    if (expected.used != 7 && p2_meta.used_address !== expand(expected.used_target) >> 1) begin
      fail($sformatf("used address %h, expected %h", p2_meta.used_address,
                     expand(expected.used_target) >> 1));
    end
    if (expected.used == 7 && p2_meta.used_address !== '0) begin
      fail($sformatf("used address %h without a target", p2_meta.used_address));
    end
  endfunction

  // Drive idle inputs
  task automatic drive_idle();
    rd_en = 1'b0;
    rd_start = random_address();
    rd_hist = random_hist();
    wr = '0;
    sweep = 1'b0;
    sweep_row = '0;
  endtask

  // Sweep every row, checking that P2 stays idle
  task automatic run_sweep();
    $display("ittage_tb: cycle %0d, sweep of %0d rows", cycle, Rows);
    for (int unsigned row = 0; row < Rows; row++) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      sweep = 1'b1;
      sweep_row = ITTAGE_ROW_W'(row);
      #1;
      check_p2();
      @(posedge clk);
      pending = 1'b0;
      model.sweep_row(row);
    end
    for (int unsigned t = 0; t <= 6; t++) last_written[t] = 1'b0;
  endtask

  // One cycle of random traffic
  task automatic traffic_cycle(bit allow_writes, bit force_read = 1'b0);
    bit read;
    logic [VADDR_W-1:0] start;
    hist_ckpt_t hist;

    @(negedge clk);
    cycle++;
    drive_idle();

    // Change a region now and then
    if ($urandom_range(15) == 0) begin
      regions[$urandom_range(REGIONS-1)] = '{valid: 1'($urandom_range(1)),
                                             high: REGION_W'({$urandom(), $urandom()})};
    end

    read = force_read || ($urandom_range(15) != 0);
    choose_lookup(start, hist);
    rd_en = read;
    rd_start = start;
    rd_hist = hist;

    if (allow_writes) begin
      for (int unsigned t = 0; t <= 6; t++) begin
        if ($urandom_range(2) == 0) wr[t] = random_write(t, start, hist);
      end
    end

    #1;
    check_p2();

    // Count reads that meet a write of the same row in this cycle or the last
    if (read) begin
      for (int unsigned t = 0; t <= 6; t++) begin
        logic [8:0] row = (t == 0) ? model.base_row(start) : model.tagged_row(t, start, hist);
        if (wr[t].valid && wr[t].row == row) same_cycle_writes++;
        if (last_written[t] && last_row[t] == row) next_cycle_reads++;
      end
    end

    // Sample the lookup, then apply the writes
    @(posedge clk);
    pending = read;
    if (read) expected = model.lookup(start, hist);
    for (int unsigned t = 0; t <= 6; t++) begin
      model.write(t, wr[t]);
      last_written[t] = wr[t].valid;
      last_row[t] = wr[t].row;
    end
  endtask

  // Reset in mid-traffic, then look up in the first cycle after it
  task automatic reset_in_traffic();
    $display("ittage_tb: cycle %0d, reset in traffic", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (p2_valid !== 1'b0 || p2_src !== ITTAGE_SRC_NONE) begin
        fail($sformatf("P2 valid in reset, valid %b src %0d", p2_valid, p2_src));
      end
    end
    rst_n   = 1'b1;
    pending = 1'b0;
    for (int unsigned t = 0; t <= 6; t++) last_written[t] = 1'b0;
    resets_checked++;
    traffic_cycle(1'b0, 1'b1);
    traffic_cycle(1'b1);
  endtask

  initial begin
    seed = 1;
    test_name = "ittage_unit";
    cycles = 20000;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed);
    $display("ittage_tb: test %s seed %0d, %0d cycles", test_name, seed, cycles);

    model = new();
    for (int unsigned i = 0; i < Contexts; i++) begin
      context_start[i] = random_address();
      context_hist[i]  = random_hist();
    end

    // Give one context per tagged table a tag hash of zero, which the sweep writes
    for (int unsigned k = 1; k <= 6; k++) begin
      logic [10:0] tag;
      tag = model.tagged_tag(k, context_start[k], context_hist[k]);
      context_start[k][20:10] = context_start[k][20:10] ^ tag;
    end
    for (int unsigned i = 0; i < TargetPool; i++) target_pool[i] = itt_target_t'($urandom());
    for (int unsigned i = 0; i < REGIONS; i++) begin
      regions[i] = '{valid: 1'b1, high: REGION_W'({$urandom(), $urandom()})};
    end

    // Reset and sweep
    rst_n = 1'b0;
    drive_idle();
    pending = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_sweep();

    // Random traffic, with a reset and a second sweep halfway
    while (cycle < cycles) begin
      traffic_cycle(1'b1);
      if (cycle == cycles / 2) begin
        reset_in_traffic();
        run_sweep();
      end
      if (cycle % 5000 == 0) begin
        $display("ittage_tb: cycle %0d, %0d checks, %0d errors", cycle, checks, errors);
      end
    end

    // Check one more P2 cycle
    @(negedge clk);
    cycle++;
    drive_idle();
    #1;
    check_p2();

    $display(
        "ittage_tb: sources base %0d, I1 %0d, I2 %0d, I3 %0d, I4 %0d, I5 %0d, I6 %0d, none %0d",
        source_count[0], source_count[1], source_count[2], source_count[3], source_count[4],
        source_count[5], source_count[6], source_count[7]);
    $display("ittage_tb: hits I1 %0d, I2 %0d, I3 %0d, I4 %0d, I5 %0d, I6 %0d", hit_count[1],
             hit_count[2], hit_count[3], hit_count[4], hit_count[5], hit_count[6]);
    $display("ittage_tb: yields %0d, provider equal to altpred %0d, idle P2 cycles %0d", yields,
             alt_same, idle_checks);
    $display("ittage_tb: %0d lookups met a swept entry with a tag hash of zero", swept_zero_tags);
    $display(
        "ittage_tb: reads with a write of the same row in the same cycle %0d, in the cycle before %0d",
        same_cycle_writes, next_cycle_reads);

    // Fail a run that missed a case it is meant to reach
    for (int unsigned s = 0; s < 8; s++) begin
      if (source_count[s] == 0) fail($sformatf("no P2 result from source %0d", s));
    end
    if (yields == 0) fail("no provider yielded to altpred");
    if (alt_same == 0) fail("no provider agreed with altpred");
    if (same_cycle_writes == 0 || next_cycle_reads == 0) fail("no read met a write of its row");
    if (resets_checked == 0) fail("no reset in traffic");
    if (swept_zero_tags == 0) fail("no lookup met a swept entry with a tag hash of zero");

    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
