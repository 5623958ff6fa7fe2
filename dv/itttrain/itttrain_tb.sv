// ITTAGE training unit testbench

module itttrain_tb;
  timeunit 1ns; timeprecision 1ps;

  import dif_pkg::*;

  localparam int TABLES = ITTAGE_TABLES + 1;
  localparam int FORWARD_DEPTH = TRAIN_FWD_DEPTH;
  localparam int REGION_POOL = 24;
  localparam int HOT_REGIONS = 12;
  localparam int OFFSET_POOL = 6;
  localparam int ROW_POOL = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_STEP = 5000;
  localparam int SWEEP_CYCLES = 24;
  localparam logic [ITTAGE_CTR_W-1:0] CTR_MAX = '1;

  // Buffered write of one table, as the reference keeps it
  typedef struct {
    logic [ITTAGE_ROW_W-1:0] row;
    bit                      target_we;
    bit                      ctr_we;
    bit                      u_we;
    itt_target_t             target;
    logic [REGION_W-1:0]     high;
    logic [ITTAGE_CTR_W-1:0] ctr;
    logic                    u;
  } buffered_t;

  typedef enum int {
    EVENT_ALLOC,
    EVENT_DECAY,
    EVENT_NO_ATTEMPT,
    EVENT_CTR_UP,
    EVENT_CTR_DOWN,
    EVENT_REPLACE,
    EVENT_U_SET,
    EVENT_U_CLEAR,
    EVENT_BASE,
    EVENT_FORWARD_TARGET,
    EVENT_FORWARD_CTR,
    EVENT_FORWARD_U,
    EVENT_REGION_HIT,
    EVENT_REGION_NEW,
    EVENT_REGION_WRAP,
    EVENT_DRAW_SECOND,
    EVENT_DRAW_THIRD,
    EVENT_RESET,
    EVENT_SWEEP,
    EVENT_ALIASED_WRONG,
    EVENT_REPLACED_RIGHT,
    EVENT_ALT_FORWARDED,
    EVENT_STALE_REPLACED
  } event_e;

  localparam int EVENTS = 23;

  logic clk;
  logic rst_n;
  logic sweep;
  itt_train_t train;
  logic [LFSR_W-1:0] lfsr;
  logic attempt;
  itt_write_t [ITTAGE_TABLES:0] wr;
  itt_region_t [REGIONS-1:0] regions;
  logic [ITTAGE_SRC_W-1:0] alloc;
  logic train_valid;

  initial clk = 1'b0;
  always #1 clk = !clk;

  dif_ittage_train dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sweep_i      (sweep),
      .train_i      (train),
      .lfsr_i       (lfsr),
      .attempt_o    (attempt),
      .wr_o         (wr),
      .regions_o    (regions),
      .alloc_o      (alloc),
      .train_valid_o(train_valid)
  );

  // Reference state
  itt_region_t                           ref_regions    [    REGIONS];
  logic            [   REGION_PTR_W-1:0] ref_pointer;
  buffered_t                             buffers        [     TABLES] [       $];
  itt_region_t                           snapshots      [          4] [ REGIONS];
  itt_write_t      [    ITTAGE_TABLES:0] expected_wr;
  logic            [   ITTAGE_SRC_W-1:0] expected_alloc;
  logic                                  expected_valid;

  int unsigned                           seed;
  int unsigned                           cycles;
  longint unsigned                       rng_state;
  longint unsigned                       cycle;
  int unsigned                           errors;
  int unsigned                           commits;
  int unsigned                           events         [     EVENTS];
  int unsigned                           table_allocs   [     TABLES];
  logic            [       REGION_W-1:0] region_highs   [REGION_POOL];
  logic            [REGION_OFFSET_W-1:0] offsets        [OFFSET_POOL];
  logic            [   ITTAGE_ROW_W-1:0] rows           [     TABLES] [ROW_POOL];

  // Draw from a 64-bit xorshift so that both simulators see the same stimulus
  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic void mismatch(string what, string expected, string seen);
    if (errors < REPORT_LIMIT)
      $display("itttrain: cycle %0d mismatch %s expected %s seen %s", cycle, what, expected, seen);
    errors++;
  endfunction

  // Clear the reference as a reset does
  function automatic void reset_reference();
    for (int region = 0; region < REGIONS; region++) ref_regions[region] = '0;
    ref_pointer = '0;
    for (int table_index = 0; table_index < TABLES; table_index++) buffers[table_index].delete();
    for (int stage = 0; stage < 4; stage++)
    for (int region = 0; region < REGIONS; region++) snapshots[stage][region] = '0;
    expected_wr    = '0;
    expected_alloc = '0;
    expected_valid = 1'b0;
  endfunction

  // Clear the region table as the sweep does
  function automatic void sweep_reference();
    for (int region = 0; region < REGIONS; region++) ref_regions[region] = '0;
    ref_pointer = '0;
    for (int stage = 0; stage < 4; stage++)
    for (int region = 0; region < REGIONS; region++) snapshots[stage][region] = '0;
  endfunction

  // Find the region entry of a target without changing the table
  function automatic void region_lookup(logic [VADDR_W-1:0] target, output bit hit,
                                        output logic [REGION_PTR_W-1:0] pointer);
    hit = 0;
    pointer = ref_pointer;
    for (int region = 0; region < REGIONS; region++) begin
      if (!hit && ref_regions[region].valid &&
          ref_regions[region].high == target[VADDR_W-1:REGION_LOW]) begin
        hit = 1;
        pointer = REGION_PTR_W'(region);
      end
    end
  endfunction

  function automatic itt_target_t stored_form(logic [VADDR_W-1:0] target);
    bit hit;
    logic [REGION_PTR_W-1:0] pointer;
    region_lookup(target, hit, pointer);
    return '{region: pointer, offset: target[REGION_LOW-1:1]};
  endfunction

  function automatic itt_target_t random_stored();
    itt_target_t target;
    target.region = REGION_PTR_W'(below(REGIONS));
    target.offset = offsets[below(OFFSET_POOL)];
    return target;
  endfunction

  // Newest buffered value of one field, or the value read at prediction
  function automatic itt_target_t newest_target(int table_index, logic [ITTAGE_ROW_W-1:0] row,
                                                itt_target_t read);
    for (int index = 0; index < buffers[table_index].size(); index++) begin
      if (buffers[table_index][index].row == row && buffers[table_index][index].target_we) begin
        if (buffers[table_index][index].target != read) events[EVENT_FORWARD_TARGET]++;
        return buffers[table_index][index].target;
      end
    end
    return read;
  endfunction

  // Region of the newest buffered target, or the one the block formed in P2
  function automatic logic [REGION_W-1:0] newest_high(int table_index,
                                                      logic [ITTAGE_ROW_W-1:0] row,
                                                      logic [REGION_W-1:0] read);
    for (int index = 0; index < buffers[table_index].size(); index++) begin
      if (buffers[table_index][index].row == row && buffers[table_index][index].target_we) begin
        return buffers[table_index][index].high;
      end
    end
    return read;
  endfunction

  function automatic logic [ITTAGE_CTR_W-1:0] newest_ctr(
      int table_index, logic [ITTAGE_ROW_W-1:0] row, logic [ITTAGE_CTR_W-1:0] read);
    for (int index = 0; index < buffers[table_index].size(); index++) begin
      if (buffers[table_index][index].row == row && buffers[table_index][index].ctr_we) begin
        if (buffers[table_index][index].ctr != read) events[EVENT_FORWARD_CTR]++;
        return buffers[table_index][index].ctr;
      end
    end
    return read;
  endfunction

  // Any buffered base write of the row leaves the entry valid
  function automatic bit base_written(logic [ITTAGE_ROW_W-1:0] row);
    for (int index = 0; index < buffers[0].size(); index++) begin
      if (buffers[0][index].row == row) return 1;
    end
    return 0;
  endfunction

  function automatic logic newest_u(int table_index, logic [ITTAGE_ROW_W-1:0] row, logic read);
    for (int index = 0; index < buffers[table_index].size(); index++) begin
      if (buffers[table_index][index].row == row && buffers[table_index][index].u_we) begin
        if (buffers[table_index][index].u != read) events[EVENT_FORWARD_U]++;
        return buffers[table_index][index].u;
      end
    end
    return read;
  endfunction

  // Apply one training update to the reference
  function automatic void reference_update(itt_train_t block, logic [LFSR_W-1:0] draw_bits,
                                           output bit attempted);
    bit                             hit;
    logic        [REGION_PTR_W-1:0] pointer;
    itt_target_t                    target;
    int                             provider;
    itt_target_t                    provider_target;
    logic        [    REGION_W-1:0] provider_high;
    logic        [ITTAGE_CTR_W-1:0] provider_ctr;
    bit                             base_valid;
    int                             alt;
    itt_target_t                    alt_target;
    bit                             alt_differs;
    bit                             right;
    bit                             current;
    bit                             wrong;
    int                             candidates      [$];
    int                             draw;
    int                             pick;

    expected_wr = '0;
    expected_alloc = '0;
    expected_valid = block.valid;
    attempted = 0;
    if (!block.valid) return;
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      expected_wr[table_index].row = block.meta.row[table_index];
    end
    commits++;

    // Look up the region, writing a new one at the pointer
    region_lookup(block.target, hit, pointer);
    if (hit) begin
      events[EVENT_REGION_HIT]++;
    end else begin
      events[EVENT_REGION_NEW]++;
      if (ref_pointer == REGION_PTR_W'(REGIONS - 1)) events[EVENT_REGION_WRAP]++;
      ref_regions[ref_pointer] = '{valid: 1'b1, high: block.target[VADDR_W-1:REGION_LOW]};
      ref_pointer++;
    end
    target = '{region: pointer, offset: block.target[REGION_LOW-1:1]};

    // Update the provider, or the base entry without one
    provider = (block.meta.provider >= 1 && block.meta.provider <= ITTAGE_TABLES) ?
        int'(block.meta.provider) : 0;
    if (provider == 0) events[EVENT_BASE]++;
    provider_target =
        newest_target(provider, block.meta.row[provider], block.meta.provider_entry.target);
    provider_high = newest_high(provider, block.meta.row[provider], block.meta.provider_high);
    provider_ctr = newest_ctr(provider, block.meta.row[provider], block.meta.provider_entry.ctr);
    base_valid = block.meta.base_valid || base_written(block.meta.row[0]);

    // Compare the full address that the target gave, whatever region its
    // pointer names in the table now
    right = {provider_high, provider_target.offset} == block.target[VADDR_W-1:1] &&
        (provider != 0 || base_valid);
    if (hit && provider_target == target && !right && (provider != 0 || base_valid))
      events[EVENT_ALIASED_WRONG]++;
    if (right && !(hit && provider_target.region == pointer)) events[EVENT_REPLACED_RIGHT]++;

    // Keep the target only while its pointer names the committed region in
    // the table as this update found it, so a stale pointer is rewritten
    current = right && hit && provider_target.region == pointer;
    if (right && !current && provider_ctr == 0) events[EVENT_STALE_REPLACED]++;
    expected_wr[provider].valid = 1'b1;
    expected_wr[provider].data.valid = provider == 0;
    if (current) begin
      expected_wr[provider].ctr_we   = 1'b1;
      expected_wr[provider].data.ctr = (provider_ctr == CTR_MAX) ? CTR_MAX : provider_ctr + 1'b1;
      events[EVENT_CTR_UP]++;
    end else if (provider_ctr > 0) begin
      expected_wr[provider].ctr_we   = 1'b1;
      expected_wr[provider].data.ctr = provider_ctr - 1'b1;
      events[EVENT_CTR_DOWN]++;
    end else begin
      expected_wr[provider].target_we   = 1'b1;
      expected_wr[provider].data.target = target;
      events[EVENT_REPLACE]++;
    end
    // Recompute alt_differs from altpred's forwarded target
    alt = int'(block.meta.alt);
    alt_target = newest_target(alt, block.meta.row[alt], block.meta.alt_target);
    alt_differs = !(alt != 0 || base_valid) || alt_target != provider_target;
    if (provider != 0 && alt_differs != (!(alt != 0 || block.meta.base_valid) ||
                                         block.meta.alt_target != block.meta.provider_entry.target))
      events[EVENT_ALT_FORWARDED]++;
    if (provider != 0 && alt_differs) begin
      expected_wr[provider].u_we   = 1'b1;
      expected_wr[provider].data.u = right;
      events[right?EVENT_U_SET : EVENT_U_CLEAR]++;
    end

    // Allocate above the provider when ITTAGE was wrong or had no target
    wrong = block.meta.used == ITTAGE_SRC_NONE || block.meta.used_address != block.target[VADDR_W-1:1];
    if (wrong && block.meta.provider != ITTAGE_TABLES) begin
      attempted = 1;
      for (int table_index = provider + 1; table_index < TABLES; table_index++) begin
        if (newest_u(table_index, block.meta.row[table_index], block.meta.u[table_index]) == 0)
          candidates.push_back(table_index);
      end
      if (candidates.size() > 0) begin
        draw = int'(draw_bits[5:4]);
        pick = (draw < 2) ? 0 : draw - 1;
        if (pick > candidates.size() - 1) pick = candidates.size() - 1;
        if (pick == 1) events[EVENT_DRAW_SECOND]++;
        if (pick == 2) events[EVENT_DRAW_THIRD]++;
        pick                          = candidates[pick];
        expected_wr[pick].valid       = 1'b1;
        expected_wr[pick].tag_we      = 1'b1;
        expected_wr[pick].target_we   = 1'b1;
        expected_wr[pick].ctr_we      = 1'b1;
        expected_wr[pick].u_we        = 1'b1;
        expected_wr[pick].data.tag    = block.meta.tag[pick];
        expected_wr[pick].data.target = target;
        expected_wr[pick].data.ctr    = '0;
        expected_wr[pick].data.u      = 1'b0;
        expected_alloc                = ITTAGE_SRC_W'(pick);
        events[EVENT_ALLOC]++;
        table_allocs[pick]++;
      end else begin
        for (int table_index = provider + 1; table_index < TABLES; table_index++) begin
          expected_wr[table_index].valid  = 1'b1;
          expected_wr[table_index].u_we   = 1'b1;
          expected_wr[table_index].data.u = 1'b0;
        end
        events[EVENT_DECAY]++;
      end
    end else begin
      events[EVENT_NO_ATTEMPT]++;
    end

    // Keep the last writes of each table for the next commits
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      if (expected_wr[table_index].valid) begin
        buffered_t entry;
        entry.row       = expected_wr[table_index].row;
        entry.target_we = expected_wr[table_index].target_we;
        entry.ctr_we    = expected_wr[table_index].ctr_we;
        entry.u_we      = expected_wr[table_index].u_we;
        entry.target    = expected_wr[table_index].data.target;
        entry.high      = block.target[VADDR_W-1:REGION_LOW];
        entry.ctr       = expected_wr[table_index].data.ctr;
        entry.u         = expected_wr[table_index].data.u;
        buffers[table_index].push_front(entry);
        if (buffers[table_index].size() > FORWARD_DEPTH) void'(buffers[table_index].pop_back());
      end
    end
  endfunction

  // Draw a committed block with a consistent prediction record. Every draw is
  // its own statement, because simulators order the operands of one
  // expression differently.
  function automatic itt_train_t random_block(int unsigned busy);
    itt_train_t  block;
    int          provider;
    int          used;
    bit          hot;
    bit          pooled;
    bit          drop;
    bit          keep;
    int unsigned pick;
    itt_target_t other;
    logic [REGION_W-1:0] other_high;

    block = '0;
    if (!chance(busy)) return block;
    block.valid = 1'b1;
    hot = chance(85);
    pick = hot ? below(HOT_REGIONS) : below(REGION_POOL);
    block.target[VADDR_W-1:REGION_LOW] = region_highs[pick];
    block.target[REGION_LOW-1:1] = offsets[below(OFFSET_POOL)];
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      pooled = chance(80);
      pick = below(ROW_POOL);
      block.meta.row[table_index] = ITTAGE_ROW_W'(random32());
      if (pooled) block.meta.row[table_index] = rows[table_index][pick];
    end
    for (int table_index = 1; table_index < TABLES; table_index++) begin
      block.meta.tag[table_index] = ITTAGE_TAG_MAX_W'(random32());
      block.meta.tag[table_index] &= ITTAGE_TAG_MAX_W'((1 << ittage_tag_w(table_index - 1)) - 1);
      block.meta.u[table_index] = chance(55);
    end

    // Choose the provider and the hits below it
    provider = below(TABLES);
    drop = chance(8);
    if (drop) provider = ITTAGE_SRC_NONE;
    for (int table_index = 1; table_index < TABLES; table_index++) begin
      keep = chance(40);
      if (provider != ITTAGE_SRC_NONE && table_index < provider) block.meta.hit[table_index] = keep;
      else block.meta.hit[table_index] = table_index == provider;
    end
    block.meta.provider = ITTAGE_SRC_W'(provider);
    keep = chance(70);
    block.meta.base_valid = keep;
    block.meta.provider_entry.valid = provider != 0 || keep;
    block.meta.alt = '0;
    for (int table_index = 1; table_index < TABLES; table_index++) begin
      if (provider != ITTAGE_SRC_NONE && table_index < provider && block.meta.hit[table_index])
        block.meta.alt = ITTAGE_SRC_W'(table_index);
    end
    if (provider inside {[1 : ITTAGE_TABLES]}) begin
      block.meta.provider_entry.tag = block.meta.tag[provider];
      block.meta.provider_entry.u   = block.meta.u[provider];
    end
    keep = chance(45);
    other = random_stored();
    block.meta.provider_entry.target = keep ? stored_form(block.target) : other;
    block.meta.provider_entry.ctr = ITTAGE_CTR_W'(random32());

    // Give the provider the region that its pointer names now, the committed
    // region, or another one that the pointer named at prediction
    pick = below(10);
    other_high = region_highs[below(REGION_POOL)];
    if (pick < 6) block.meta.provider_high = ref_regions[block.meta.provider_entry.target.region].high;
    else if (pick < 8) block.meta.provider_high = block.target[VADDR_W-1:REGION_LOW];
    else block.meta.provider_high = other_high;
    pick = below(3);
    other = random_stored();
    if (pick == 0) block.meta.alt_target = stored_form(block.target);
    else if (pick == 1) block.meta.alt_target = block.meta.provider_entry.target;
    else block.meta.alt_target = other;

    // Choose the table that gave the target and its target
    keep = chance(75);
    drop = chance(20);
    pick = below(TABLES);
    used = keep ? provider : ITTAGE_SRC_NONE;
    if (used != ITTAGE_SRC_NONE && drop) used = pick;
    block.meta.used = ITTAGE_SRC_W'(used);
    pick = below(4);
    other = random_stored();
    if (used == ITTAGE_SRC_NONE) begin
      block.meta.used_address = '0;
    end else if (pick < 2) begin
      block.meta.used_address = block.target[VADDR_W-1:1];
    end else if (pick == 2) begin
      // Same offset in another region
      block.meta.used_address = block.target[VADDR_W-1:1];
      block.meta.used_address[VADDR_W-1:REGION_LOW] = region_highs[below(REGION_POOL)];
    end else begin
      block.meta.used_address = {region_highs[below(REGION_POOL)], other.offset};
    end
    return block;
  endfunction

  // Compare the registered outputs with the reference's update of the last cycle
  function automatic void check_registered();
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      itt_write_t seen;
      itt_write_t want;
      string      name;
      seen = wr[table_index];
      want = expected_wr[table_index];
      name = $sformatf("table %0d", table_index);
      if (seen.valid !== want.valid) begin
        mismatch({name, " write valid"}, $sformatf("%0b", want.valid), $sformatf("%0b", seen.valid
                 ));
        continue;
      end
      if (!want.valid) continue;
      if (seen.row !== want.row)
        mismatch({name, " row"}, $sformatf("%0d", want.row), $sformatf("%0d", seen.row));
      if ({seen.tag_we, seen.target_we, seen.ctr_we, seen.u_we} !==
          {want.tag_we, want.target_we, want.ctr_we, want.u_we})
        mismatch({name, " enables tag/target/ctr/u"}, $sformatf(
                 "%b", {want.tag_we, want.target_we, want.ctr_we, want.u_we}), $sformatf(
                 "%b", {seen.tag_we, seen.target_we, seen.ctr_we, seen.u_we}));
      if (want.tag_we && seen.data.tag !== want.data.tag)
        mismatch({name, " tag"}, $sformatf("%h", want.data.tag), $sformatf("%h", seen.data.tag));
      if (want.target_we && seen.data.target !== want.data.target)
        mismatch({name, " target"}, $sformatf("%h", want.data.target), $sformatf(
                 "%h", seen.data.target));
      if (want.ctr_we && seen.data.ctr !== want.data.ctr)
        mismatch({name, " ctr"}, $sformatf("%0d", want.data.ctr), $sformatf("%0d", seen.data.ctr));
      if (want.u_we && seen.data.u !== want.data.u)
        mismatch({name, " u"}, $sformatf("%0b", want.data.u), $sformatf("%0b", seen.data.u));
      if (table_index == 0 && seen.data.valid !== 1'b1)
        mismatch("base valid bit", "1", $sformatf("%0b", seen.data.valid));
    end
    if (alloc !== expected_alloc)
      mismatch("alloc_o", $sformatf("%0d", expected_alloc), $sformatf("%0d", alloc));
    if (train_valid !== expected_valid)
      mismatch("train_valid_o", $sformatf("%0b", expected_valid), $sformatf("%0b", train_valid));
  endfunction

  // The copy for prediction shows an update three cycles after its T2 cycle
  function automatic void check_regions();
    for (int region = 0; region < REGIONS; region++) begin
      itt_region_t want;
      want = snapshots[(cycle+1)%4][region];
      if (regions[region] !== want)
        mismatch($sformatf("regions_o[%0d]", region), $sformatf("%0b:%h", want.valid, want.high),
                 $sformatf("%0b:%h", regions[region].valid, regions[region].high));
    end
  endfunction

  function automatic void take_snapshot();
    for (int region = 0; region < REGIONS; region++)
    snapshots[cycle%4][region] = ref_regions[region];
  endfunction

  // Check, drive, settle and check attempt_o in the current cycle
  task automatic apply(itt_train_t block, bit sweep_now);
    bit attempted;

    if (rst_n) begin
      check_registered();
      check_regions();
    end
    train = block;
    sweep = sweep_now;
    lfsr  = LFSR_W'(random32());
    #0.1;
    reference_update(block, lfsr, attempted);
    if (sweep_now) sweep_reference();
    if (attempt !== attempted)
      mismatch("attempt_o", $sformatf("%0b", attempted), $sformatf("%0b", attempt));
    take_snapshot();
  endtask

  task automatic step(itt_train_t block, bit sweep_now);
    @(negedge clk);
    cycle++;
    apply(block, sweep_now);
  endtask

  // Hold reset in the middle of traffic. Train in the first cycle after the
  // reset, or after a sweep that starts in that cycle.
  task automatic reset_in_traffic(int unsigned hold, bit sweep_after);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    train = '0;
    sweep = 1'b0;
    reset_reference();
    repeat (hold) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    events[EVENT_RESET]++;
    if (sweep_after) begin
      apply('0, 1'b1);
      repeat (SWEEP_CYCLES - 1) step('0, 1'b1);
      step(random_block(100), 1'b0);
    end else begin
      apply(random_block(100), 1'b0);
    end
  endtask

  task automatic run_phase(string name, int unsigned length, int unsigned busy);
    $display("itttrain: %s, %0d cycles, %0d%% busy", name, length, busy);
    for (int unsigned count = 0; count < length; count++) begin
      step(random_block(busy), 1'b0);
      if ((count + 1) % PROGRESS_STEP == 0)
        $display(
            "itttrain: %s %0d cycles, %0d commits, %0d errors", name, count + 1, commits, errors
        );
    end
  endtask

  string event_names[EVENTS] = '{
      "allocation",
      "decay",
      "no attempt",
      "ctr increment",
      "ctr decrement",
      "target replaced",
      "u set",
      "u cleared",
      "base entry trained",
      "forwarded target",
      "forwarded ctr",
      "forwarded u",
      "region hit",
      "region written",
      "region pointer wrap",
      "second candidate drawn",
      "third candidate drawn",
      "reset in traffic",
      "sweep in traffic",
      "pointer to the committed region trained as wrong after a region change",
      "pointer to a since replaced region trained as right",
      "alt_differs changed by a forwarded target",
      "right target with a stale pointer replaced at ctr 0"
  };

  initial begin
    int unsigned missing;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20_000;
    rng_state = {32'(seed), 32'h85eb_ca6b} ^ 64'h9e37_79b9_7f4a_7c15;
    repeat (4) void'(random32());
    $display("itttrain: itttrain_unit seed %0d", seed);

    // Draw the pools that make regions, targets and rows meet
    for (int index = 0; index < REGION_POOL; index++) begin
      region_highs[index] = REGION_W'(random32()) << 16;
      region_highs[index] ^= REGION_W'(random32());
    end
    for (int index = 0; index < OFFSET_POOL; index++) offsets[index] = REGION_OFFSET_W'(random32());
    for (int table_index = 0; table_index < TABLES; table_index++)
    for (int index = 0; index < ROW_POOL; index++)
    rows[table_index][index] = ITTAGE_ROW_W'(random32());

    // Start from reset and a sweep
    cycle = 0;
    errors = 0;
    commits = 0;
    rst_n = 1'b0;
    train = '0;
    sweep = 1'b0;
    lfsr = '0;
    reset_reference();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (SWEEP_CYCLES) step('0, 1'b1);

    run_phase("dense traffic", cycles / 2, 95);
    run_phase("sparse traffic", cycles / 4, 35);

    $display("itttrain: reset in traffic, then a sweep");
    reset_in_traffic(2 + below(4), 1'b1);
    run_phase("after reset and sweep", cycles / 8, 90);

    $display("itttrain: reset in traffic, training at once");
    reset_in_traffic(1 + below(3), 1'b0);
    run_phase("after reset", cycles / 16, 90);

    $display("itttrain: sweep in traffic");
    events[EVENT_SWEEP]++;
    repeat (SWEEP_CYCLES) step('0, 1'b1);
    step(random_block(100), 1'b0);
    run_phase("after sweep", cycles / 8, 90);
    repeat (4) step('0, 1'b0);

    // Require every rule and every table to have been reached
    missing = 0;
    for (int index = 0; index < EVENTS; index++) begin
      $display("itttrain: %s %0d", event_names[index], events[index]);
      if (events[index] == 0) begin
        $display("itttrain: %s never happened", event_names[index]);
        missing++;
      end
    end
    for (int table_index = 1; table_index < TABLES; table_index++) begin
      $display("itttrain: allocations in I%0d %0d", table_index, table_allocs[table_index]);
      if (table_allocs[table_index] == 0) missing++;
    end
    errors += missing;

    if (errors == 0) begin
      $display("TEST PASSED itttrain_unit seed %0d", seed);
      $finish;
    end else begin
      $display("TEST FAILED itttrain_unit seed %0d (%0d errors, %0d commits)", seed, errors,
               commits);
      $fatal(1);
    end
  end

endmodule
