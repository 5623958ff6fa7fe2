// Loop predictor unit testbench

module loop_tb;
  import dif_pkg::*;
  import loop_tb_pkg::*;

  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_STEP = 20_000;
  localparam int SAVED_LIMIT = 48;
  localparam int HOT_SETS = 4;
  localparam int KEYS_PER_SET = 6;
  localparam int SPREAD_LOOPS = 10;
  localparam int CLUSTER_LOOPS = 6;
  localparam int FIRST_CLUSTER = 1 + HOT_SETS * KEYS_PER_SET + SPREAD_LOOPS;
  localparam int LOOPS = FIRST_CLUSTER + CLUSTER_LOOPS;
  localparam int LONG_LOOP = 0;
  localparam int LONG_TRIP = 1100;
  localparam int LONG_FIRST_TRIP = 6;

  logic                                      clk;
  logic                                      rst_n;
  logic          [SLOTS-1:0]                 p2_cond;
  logic          [SLOTS-1:0][LOOP_KEY_W-1:0] p2_key;
  loop_hit_t     [SLOTS-1:0]                 p2_hit;
  logic          [SLOTS-1:0][LOOP_KEY_W-1:0] p3_key;
  loop_hit_t     [SLOTS-1:0]                 p3_hit;
  logic          [SLOTS-1:0]                 p3_valid;
  logic          [SLOTS-1:0]                 p3_dir;
  logic                                      p3_fire;
  loop_outcome_t [SLOTS-1:0]                 p3_outcome;
  loop_ckpt_t                                ckpt;
  logic                                      repair;
  loop_ckpt_t                                repair_ckpt;
  loop_outcome_t [SLOTS-1:0]                 repair_outcome;
  loop_train_t                               train;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dif_loop_pred dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .p2_cond_i       (p2_cond),
      .p2_key_i        (p2_key),
      .p2_hit_o        (p2_hit),
      .p3_key_i        (p3_key),
      .p3_hit_i        (p3_hit),
      .p3_valid_o      (p3_valid),
      .p3_dir_o        (p3_dir),
      .p3_fire_i       (p3_fire),
      .p3_outcome_i    (p3_outcome),
      .ckpt_o          (ckpt),
      .repair_i        (repair),
      .repair_ckpt_i   (repair_ckpt),
      .repair_outcome_i(repair_outcome),
      .train_i         (train)
  );

  // Traffic profile of one phase
  typedef struct {
    string       name;
    int unsigned active;
    int unsigned train_pct;
    int unsigned wrong_pct;
    int unsigned fire_pct;
    int unsigned repair_pct;
    int unsigned synthetic_pct;
    int unsigned span;
  } profile_t;

  // Checkpoint kept for a later repair
  typedef struct {
    loop_ckpt_t    packed_ckpt;
    ref_trackers_t state;
  } saved_t;

  loop_ref         model;
  saved_t          saved                [    $];

  // Loops that the traffic runs, each with its own committed and speculative iteration
  int              loop_key             [LOOPS];
  bit              loop_dir             [LOOPS];
  int              loop_trip            [LOOPS];
  int              train_iter           [LOOPS];
  int              p3_iter              [LOOPS];
  int              active               [    $];

  profile_t        profiles             [    $];
  profile_t        profile;
  int unsigned     seed;
  int unsigned     cycles;
  int unsigned     cycle;
  longint unsigned rng_state;

  // Lookups of the previous cycle, as the pipeline registers them
  int              last_p2_key          [SLOTS];
  ref_hit_t        last_p2_hit          [SLOTS];

  // Repair to check against its checkpoint in the next cycle
  bit              restore_pending;
  loop_ckpt_t      restore_expected;

  int unsigned     checks;
  int unsigned     restore_checks;
  int unsigned     errors;
  int unsigned     lookups;
  int unsigned     lookup_hits;
  int unsigned     decisions;
  int unsigned     exits_predicted;
  int unsigned     fires;
  int unsigned     repairs;
  int unsigned     plain_restores;
  int unsigned     trains;
  int unsigned     unslotted_hits;
  int              train_slots;
  int unsigned     resets;
  int unsigned     first_cycle_accesses;

  // Draw from a 64-bit xorshift so that both simulators see the same traffic
  function automatic bit [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic bit chance(int unsigned percent);
    return (random32() % 100) < percent;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic int random_key();
    return int'(random32() & 32'h3ffff);
  endfunction

  function automatic int pick_loop();
    return active[below(active.size())];
  endfunction

  function automatic int loop_of(int key);
    for (int index = 0; index < LOOPS; index++) begin
      if (loop_key[index] == key) return index;
    end
    return -1;
  endfunction

  // Next outcome of a loop: its direction for trip iterations, then the exit
  function automatic bit loop_outcome(int index, int iter);
    return (iter < loop_trip[index]) ? loop_dir[index] : !loop_dir[index];
  endfunction

  function automatic int loop_next(int index, int iter);
    return (iter < loop_trip[index]) ? iter + 1 : 0;
  endfunction

  function automatic bit next_train_outcome(int index);
    bit outcome = loop_outcome(index, train_iter[index]);
    train_iter[index] = loop_next(index, train_iter[index]);
    return outcome;
  endfunction

  function automatic bit next_p3_outcome(int index);
    bit outcome = loop_outcome(index, p3_iter[index]);
    p3_iter[index] = loop_next(index, p3_iter[index]);
    return outcome;
  endfunction

  function automatic void mismatch(string field, string expected, string seen);
    if (errors < REPORT_LIMIT) begin
      $display("loop: mismatch at cycle %0d (%0t) in %s: expected %s, seen %s", cycle, $time,
               field, expected, seen);
    end
    errors++;
  endfunction

  function automatic ref_trackers_t unpack_ckpt(loop_ckpt_t packed_ckpt);
    ref_trackers_t state;
    for (int index = 0; index < Trackers; index++) begin
      state.trk[index].valid = packed_ckpt.trk[index].valid;
      state.trk[index].key   = int'(packed_ckpt.trk[index].key);
      state.trk[index].dir   = packed_ckpt.trk[index].dir;
      state.trk[index].count = int'(packed_ckpt.trk[index].count);
      state.trk[index].begun = packed_ckpt.trk[index].begun;
    end
    state.ptr = int'(packed_ckpt.ptr);
    return state;
  endfunction

  function automatic string tracker_text(ref_tracker_t tracker);
    return $sformatf(
        "valid %0b key %h dir %0b count %0d begun %0b",
        tracker.valid,
        tracker.key,
        tracker.dir,
        tracker.count,
        tracker.begun
    );
  endfunction

  // Compare every tracker field by field
  function automatic void compare_trackers(string what, ref_trackers_t expected,
                                           ref_trackers_t seen);
    for (int index = 0; index < Trackers; index++) begin
      if (seen.trk[index].valid !== expected.trk[index].valid ||
          seen.trk[index].key != expected.trk[index].key ||
          seen.trk[index].dir !== expected.trk[index].dir ||
          seen.trk[index].count != expected.trk[index].count ||
          seen.trk[index].begun !== expected.trk[index].begun) begin
        mismatch($sformatf("%s tracker %0d", what, index), tracker_text(expected.trk[index]),
                 tracker_text(seen.trk[index]));
      end
    end
    if (seen.ptr != expected.ptr) begin
      mismatch($sformatf("%s pointer", what), $sformatf("%0d", expected.ptr), $sformatf(
               "%0d", seen.ptr));
    end
  endfunction

  function automatic loop_hit_t pack_hit(ref_hit_t hit);
    loop_hit_t packed_hit;
    packed_hit.hit       = hit.hit;
    packed_hit.dir       = hit.dir;
    packed_hit.trip      = LOOP_CNT_W'(hit.trip);
    packed_hit.confident = hit.confident;
    return packed_hit;
  endfunction

  function automatic ref_hit_t unpack_hit(loop_hit_t packed_hit);
    ref_hit_t hit;
    hit.hit       = packed_hit.hit;
    hit.dir       = packed_hit.dir;
    hit.trip      = int'(packed_hit.trip);
    hit.confident = packed_hit.confident;
    return hit;
  endfunction

  task automatic idle_inputs();
    p2_cond        = '0;
    p2_key         = {random32(), random32()};
    p3_key         = {random32(), random32()};
    p3_hit         = '0;
    p3_fire        = 1'b0;
    p3_outcome     = {random32(), random32()};
    repair         = 1'b0;
    repair_ckpt    = {random32(), random32(), random32(), random32()};
    repair_outcome = {random32(), random32()};
    train          = {random32(), random32(), random32(), random32()};
    train.valid    = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      p3_outcome[slot].valid     = 1'b0;
      repair_outcome[slot].valid = 1'b0;
    end
  endtask

  task automatic reset_model();
    model.reset();
    saved.delete();
    restore_pending = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      last_p2_key[slot] = 0;
      last_p2_hit[slot] = '{hit: 0, dir: 0, trip: 0, confident: 0};
    end
    for (int index = 0; index < LOOPS; index++) begin
      train_iter[index] = 0;
      p3_iter[index]    = 0;
    end
  endtask

  // Build the loops: one that turns long, crowded sets and loops spread over the rest
  task automatic build_loops();
    int index;
    int hot_set[HOT_SETS];
    loop_key[LONG_LOOP]  = random_key();
    loop_dir[LONG_LOOP]  = 1'b1;
    loop_trip[LONG_LOOP] = LONG_TRIP;
    index                = 1;
    for (int set = 0; set < HOT_SETS; set++) begin
      hot_set[set] = (set * 5 + int'(below(3))) % Sets;
      for (int key = 0; key < KEYS_PER_SET; key++) begin
        loop_key[index]  = key_for(hot_set[set], int'(random32() & 32'h3fff));
        loop_dir[index]  = chance(75);
        loop_trip[index] = 1 + below(9);
        index++;
      end
    end
    for (int spread = 0; spread < SPREAD_LOOPS; spread++) begin
      loop_key[index]  = random_key();
      loop_dir[index]  = chance(75);
      loop_trip[index] = below(14);
      index++;
    end

    // Nest loops in pairs whose branches share a block
    for (int pair = 0; pair < CLUSTER_LOOPS / 2; pair++) begin
      loop_key[index]    = random_key();
      loop_key[index+1]  = (loop_key[index] + 1 + int'(below(14))) & 'h3ffff;
      loop_dir[index]    = 1'b1;
      loop_dir[index+1]  = 1'b1;
      loop_trip[index]   = 1 + below(6);
      loop_trip[index+1] = 1 + below(6);
      index += 2;
    end
  endtask

  function automatic void add_profile(string name, int unsigned active_loops,
                                      int unsigned train_pct, int unsigned wrong_pct,
                                      int unsigned fire_pct, int unsigned repair_pct,
                                      int unsigned synthetic_pct, int unsigned span);
    profile_t added;
    added = '{name, active_loops, train_pct, wrong_pct, fire_pct, repair_pct, synthetic_pct, span};
    profiles.push_back(added);
  endfunction

  // Choose a profile, or the named one, and the loops that it runs
  task automatic pick_profile(string name = "");
    profile = profiles[below(profiles.size())];
    foreach (profiles[index]) if (profiles[index].name == name) profile = profiles[index];
    active.delete();
    if (profile.name == "long") begin
      active.push_back(LONG_LOOP);
      loop_trip[LONG_LOOP] = LONG_FIRST_TRIP;
    end else if (profile.name == "cluster") begin
      for (int index = FIRST_CLUSTER; index < LOOPS; index++) active.push_back(index);
    end else if (profile.name == "one_set") begin
      int first = 1 + int'(below(HOT_SETS)) * KEYS_PER_SET;
      for (int key = 0; key < KEYS_PER_SET; key++) active.push_back(first + key);
    end else begin
      while (active.size() < profile.active) begin
        int candidate = 1 + int'(below(LOOPS - 1));
        bit present = 0;
        foreach (active[index]) present |= active[index] == candidate;
        if (!present) active.push_back(candidate);
      end
    end
  endtask

  // Compare the outputs with the reference before this cycle's updates
  task automatic check_outputs();
    for (int slot = 0; slot < SLOTS; slot++) begin
      ref_hit_t expected;
      bit       expected_valid;
      bit       expected_dir;

      expected = p2_cond[slot] ?
          model.lookup(int'(p2_key[slot])) : '{hit: 0, dir: 0, trip: 0, confident: 0};
      checks++;
      if (p2_hit[slot].hit !== expected.hit) begin
        mismatch($sformatf("P2 slot %0d hit", slot), $sformatf("%0b", expected.hit), $sformatf(
                 "%0b", p2_hit[slot].hit));
      end else if (expected.hit && (p2_hit[slot].dir !== expected.dir ||
                                    p2_hit[slot].trip != LOOP_CNT_W'(expected.trip) ||
                                    p2_hit[slot].confident !== expected.confident)) begin
        mismatch($sformatf("P2 slot %0d entry", slot), $sformatf(
                 "dir %0b trip %0d confident %0b", expected.dir, expected.trip, expected.confident),
                 $sformatf(
                 "dir %0b trip %0d confident %0b",
                 p2_hit[slot].dir,
                 p2_hit[slot].trip,
                 p2_hit[slot].confident
                 ));
      end
      if (p2_cond[slot]) lookups++;
      if (expected.hit) lookup_hits++;

      model.decide(int'(p3_key[slot]), unpack_hit(p3_hit[slot]), expected_valid, expected_dir);
      checks++;
      if (p3_valid[slot] !== expected_valid) begin
        mismatch($sformatf("P3 slot %0d valid", slot), $sformatf("%0b", expected_valid), $sformatf(
                 "%0b", p3_valid[slot]));
      end else if (expected_valid && p3_dir[slot] !== expected_dir) begin
        mismatch($sformatf("P3 slot %0d dir", slot), $sformatf("%0b", expected_dir), $sformatf(
                 "%0b", p3_dir[slot]));
      end
      if (expected_valid) begin
        decisions++;
        if (expected_dir != p3_hit[slot].dir) exits_predicted++;
      end
    end

    checks++;
    compare_trackers("checkpoint", model.trackers, unpack_ckpt(ckpt));

    // Check the repaired trackers against the checkpoint entry for entry
    if (restore_pending) begin
      restore_checks++;
      compare_trackers("restore", unpack_ckpt(restore_expected), unpack_ckpt(ckpt));
      restore_pending = 0;
    end
  endtask

  // Drive one cycle, check the outputs, then advance the reference
  task automatic step(bit force_traffic);
    bit       do_repair;
    bit       do_fire;
    saved_t   chosen;
    bit       repair_valid[    2];
    int       repair_key  [    2];
    bit       repair_taken[    2];
    ref_hit_t p2_expected [SLOTS];

    idle_inputs();

    // Lengthen the long loop once its short runs have made the entry confident
    if (profile.name == "long" && loop_trip[LONG_LOOP] != LONG_TRIP && model.lookup(
            loop_key[LONG_LOOP]
        ).confident) begin
      loop_trip[LONG_LOOP] = LONG_TRIP;
    end

    // Choose the P2 lookups
    for (int slot = 0; slot < SLOTS; slot++) begin
      int key;
      key           = (profile.name == "long" || chance(85)) ? loop_key[pick_loop()] : random_key();
      p2_key[slot]  = LOOP_KEY_W'(key);
      p2_cond[slot] = force_traffic || chance(85);
      if (profile.name == "long" && slot != 0) p2_cond[slot] = chance(5);
    end

    // Take the registered lookups of the last cycle, or drive made-up ones
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (chance(profile.synthetic_pct)) begin
        int            key;
        int            index;
        ref_trackers_t state;
        state = model.trackers;
        index = below(Trackers);
        key = (chance(60) && state.trk[index].valid) ? state.trk[index].key : loop_key[pick_loop()];
        p3_key[slot] = LOOP_KEY_W'(key);
        p3_hit[slot].hit = chance(85);
        p3_hit[slot].dir = chance(50);
        p3_hit[slot].confident = chance(70);
        if (chance(40) && model.tracker_of(state, key) >= 0) begin
          p3_hit[slot].trip = LOOP_CNT_W'(state.trk[model.tracker_of(state, key)].count);
        end else begin
          p3_hit[slot].trip = LOOP_CNT_W'(below(12));
        end
      end else begin
        p3_key[slot] = LOOP_KEY_W'(last_p2_key[slot]);
        p3_hit[slot] = pack_hit(last_p2_hit[slot]);
      end
    end

    // Choose a repair or a P3 update, never both
    do_repair = !force_traffic && saved.size() != 0 && chance(profile.repair_pct);
    do_fire   = !do_repair && (force_traffic || chance(profile.fire_pct));

    if (do_repair) begin
      int pick;
      pick = chance(50) ? saved.size() - 1 - int'(below(saved.size() < 4 ? saved.size() : 4)) :
          int'(below(saved.size()));
      chosen = saved[pick];
      repair = 1'b1;
      repair_ckpt = chosen.packed_ckpt;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int index;
        index              = below(Trackers);
        repair_valid[slot] = chance(65);
        if (chance(60) && chosen.state.trk[index].valid)
          repair_key[slot] = chosen.state.trk[index].key;
        else repair_key[slot] = chance(80) ? loop_key[pick_loop()] : random_key();
        repair_taken[slot]         = chance(50);
        repair_outcome[slot].valid = repair_valid[slot];
        repair_outcome[slot].key   = LOOP_KEY_W'(repair_key[slot]);
        repair_outcome[slot].taken = repair_taken[slot];
      end
    end

    if (do_fire) begin
      p3_fire = 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        int index;
        if (!p3_hit[slot].hit || !(profile.name == "long" || chance(85))) continue;
        index = loop_of(int'(p3_key[slot]));
        p3_outcome[slot].valid = 1'b1;
        p3_outcome[slot].key = p3_key[slot];
        p3_outcome[slot].taken = (index >= 0 && (profile.name == "long" || chance(95))) ?
            next_p3_outcome(index) : chance(50);
      end
    end

    // Choose the training of an earlier commit: a block around a loop
    // branch, its committed ends and the slots that its prediction held
    if (force_traffic || chance(profile.train_pct)) begin
      int primary;
      int primary_offset;
      int start;
      int slot_count;
      bit stop;
      primary        = (profile.name == "long") ? LONG_LOOP : (chance(90) ? pick_loop() : -1);
      primary_offset = below(16);
      start          = (primary >= 0) ? (loop_key[primary] - primary_offset) & 'h3ffff : random_key();
      slot_count     = 0;
      stop           = 0;
      train.valid    = 1'b1;
      train.start    = LOOP_KEY_W'(start);
      train.committed = '0;
      train.branch_end = '0;
      train.taken    = '0;
      train.wrong    = '0;
      for (int offset = 0; offset < 16 && !stop && !chance(2); offset++) begin
        int key;
        int index;
        bit outcome;
        bit branch;
        key   = (start + offset) & 'h3ffff;
        index = loop_of(key);
        if (!((index >= 0 && (index == primary || chance(85))) || (index < 0 && chance(30)))) begin
          train.branch_end[offset] = chance(20);
          continue;
        end

        // Let some ends at a loop key be another instruction that aliases it,
        // which must neither train the entry nor take the loop's iteration
        branch = (index >= 0) ? !(profile.name != "long" && chance(6)) : chance(50);
        if (index >= 0 && branch) begin
          outcome = next_train_outcome(index);
          if (profile.name != "long" && chance(2)) outcome = !outcome;
        end else if (branch) begin
          outcome = (primary < 0 || offset > primary_offset) && chance(8);
        end else begin
          outcome = 1'b0;
        end
        train.committed[offset]  = 1'b1;
        train.branch_end[offset] = branch;
        train.taken[offset]      = outcome;
        stop                     = outcome;

        // Give a branch end a slot, most often a loop branch. Mark most exits
        // as mispredicted, as TAGE would miss them.
        if (branch && slot_count < SLOTS && chance(index >= 0 ? 70 : 25)) begin
          train.key[slot_count]     = LOOP_KEY_W'(key);
          train.outcome[slot_count] = outcome;
          if (index >= 0) begin
            train.wrong[slot_count] = (outcome != loop_dir[index]) ? chance(90) :
                chance(profile.wrong_pct);
          end else begin
            train.wrong[slot_count] = chance(50);
          end
          slot_count++;
        end
      end
      train_slots = slot_count;
    end

    #1;
    check_outputs();
    for (int slot = 0; slot < SLOTS; slot++) begin
      p2_expected[slot] = p2_cond[slot] ?
          model.lookup(int'(p2_key[slot])) : '{hit: 0, dir: 0, trip: 0, confident: 0};
    end

    // Keep the checkpoint of a P3 block
    if (p3_fire) begin
      saved_t kept;
      kept.packed_ckpt = ckpt;
      kept.state       = model.trackers;
      saved.push_back(kept);
      if (saved.size() > SAVED_LIMIT) void'(saved.pop_front());
      fires++;
    end

    // Advance the trackers
    if (do_repair) begin
      int applied_before = model.events.repair_applied;
      model.repair(chosen.state, repair_valid, repair_key, repair_taken);
      repairs++;
      if (model.events.repair_applied == applied_before) begin
        restore_pending  = 1;
        restore_expected = chosen.packed_ckpt;
        plain_restores++;
      end
    end else if (do_fire) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (p3_outcome[slot].valid) begin
          model.p3_update(int'(p3_outcome[slot].key), p3_outcome[slot].taken, unpack_hit(
                          p3_hit[slot]));
        end
      end
    end

    // Train the block's entries, then allocate for its slots
    if (train.valid) begin
      bit committed[16];
      bit branch   [16];
      bit taken    [16];
      bit wrong    [2];
      bit outcome  [2];
      int key      [2];
      int hit_keys [$];
      for (int offset = 0; offset < 16; offset++) begin
        committed[offset] = train.committed[offset];
        branch[offset]    = train.branch_end[offset];
        taken[offset]     = train.taken[offset];
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        wrong[slot]   = train.wrong[slot];
        outcome[slot] = train.outcome[slot];
        key[slot]     = int'(train.key[slot]);
      end
      model.train_block(int'(train.start), committed, branch, taken, wrong, outcome, key,
                        hit_keys);
      foreach (hit_keys[index]) begin
        bit slotted = 0;
        for (int slot = 0; slot < train_slots; slot++) slotted |= key[slot] == hit_keys[index];
        if (!slotted) unslotted_hits++;
      end
      trains++;
    end

    // Register the P2 lookups for the next cycle
    for (int slot = 0; slot < SLOTS; slot++) begin
      last_p2_key[slot] = int'(p2_key[slot]);
      last_p2_hit[slot] = p2_expected[slot];
    end

    @(negedge clk);
  endtask

  // Hold reset for a few cycles in the middle of traffic
  task automatic apply_reset();
    idle_inputs();
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  function automatic void require(string what, int unsigned count);
    $display("loop: %s %0d", what, count);
    if (count == 0) begin
      $display("loop: the run never reached: %s", what);
      errors++;
    end
  endfunction

  initial begin
    int unsigned phase_left;
    int unsigned reset_at    [2];
    bit          after_reset;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 150_000;
    rng_state = {32'(seed), 32'h5bd1_e995} ^ 64'h9e37_79b9_7f4a_7c15;
    repeat (4) void'(random32());
    $display("loop: loop_unit seed %0d, %0d cycles", seed, cycles);

    model = new();
    build_loops();

    add_profile("steady", 4, 80, 10, 80, 5, 10, 1500);
    add_profile("crowd", 16, 80, 30, 75, 8, 15, 800);
    add_profile("one_set", 6, 90, 30, 70, 5, 10, 800);
    add_profile("repair_storm", 6, 60, 15, 50, 45, 20, 600);
    add_profile("made_up", 8, 60, 15, 70, 10, 70, 600);
    add_profile("long", 1, 95, 0, 95, 0, 0, 6000);
    add_profile("cluster", CLUSTER_LOOPS, 85, 10, 70, 5, 10, 1200);

    rst_n = 1'b0;
    idle_inputs();
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_at[0] = cycles / 4 + below(cycles / 4);
    reset_at[1] = cycles / 2 + below(cycles / 3);

    // Start with a long loop so that every seed saturates the counts
    pick_profile("long");
    phase_left  = profile.span / 2 + below(profile.span);
    after_reset = 1;
    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle == reset_at[0] || cycle == reset_at[1]) begin
        $display("loop: reset at cycle %0d in phase %s", cycle, profile.name);
        apply_reset();
        after_reset = 1;
      end
      if (phase_left == 0) begin
        pick_profile();
        phase_left = profile.span / 2 + below(profile.span);
      end
      phase_left--;
      if (after_reset) first_cycle_accesses++;
      step(after_reset);
      after_reset = 0;
      if ((cycle + 1) % PROGRESS_STEP == 0) begin
        $display("loop: cycle %0d, phase %s, %0d checks, %0d decisions, %0d errors", cycle + 1,
                 profile.name, checks, decisions, errors);
      end
    end
    idle_inputs();

    require("checks", checks);
    require("restore checks", restore_checks);
    require("P2 lookups", lookups);
    require("P2 hits", lookup_hits);
    require("P3 decisions", decisions);
    require("P3 exits predicted", exits_predicted);
    require("P3 updates", fires);
    require("repairs", repairs);
    require("repairs without an applied outcome", plain_restores);
    require("repair outcomes applied", model.events.repair_applied);
    require("repair outcomes without a tracker", model.events.repair_no_tracker);
    require("tracker allocations", model.events.tracker_allocs);
    require("allocations refused for entries not confident", model.events.tracker_refused);
    require("trackers begun", model.events.tracker_begun);
    require("tracker counts saturated", model.events.tracker_saturated);
    require("trainings", trains);
    require("entry allocations", model.events.entry_allocs);
    require("age decays", model.events.age_decays);
    require("trips learned", model.events.trip_learned);
    require("confidence raised", model.events.conf_raised);
    require("entries made confident", model.events.conf_full);
    require("confidence dropped", model.events.conf_dropped);
    require("entry counts saturated", model.events.entry_saturated);
    require("trips forgotten at a saturated count", model.events.trip_forgotten);
    require("two allocations in one set", model.events.same_set_allocs);
    require("allocations beside a trained entry of the set", model.events.alloc_beside_hit);
    require("blocks that trained several entries", model.events.multi_hit_blocks);
    require("entries trained past the 32-byte boundary", model.events.far_hits);
    require("entries trained at an end without a slot", unslotted_hits);
    require("entries left alone at an aliasing end that is not a branch",
            model.events.non_branch_skips);
    require("first learned runs that did not age", model.events.first_runs_kept);
    require("failed runs that aged an entry", model.events.failed_runs_aged);
    require("entries aged out by failed runs", model.events.entries_aged_out);
    require("resets in traffic", resets);
    require("accesses in the first cycle after reset", first_cycle_accesses);

    if (errors == 0) begin
      $display("TEST PASSED loop_unit seed %0d (%0d checks)", seed, checks + restore_checks);
      $finish;
    end else begin
      $display("TEST FAILED loop_unit seed %0d (%0d errors in %0d checks)", seed, errors,
               checks + restore_checks);
      $fatal(1);
    end
  end

endmodule
