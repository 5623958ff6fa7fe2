// Loop shape rates

// Every member is static, because constructing an object would draw a seed from the
// environment's thread and change the random stream of every other test
class dif_loop_shapes;

  typedef enum int {
    SHAPE_WAIT,
    SHAPE_WARM,
    SHAPE_WINDOW,
    SHAPE_RESET,
    SHAPE_DONE
  } phase_e;

  // Why a cycle of the window carried fewer than eight micro-ops
  typedef enum int {
    SHORT_BLOCKS,
    SHORT_SPLIT,
    SHORT_LATE,
    SHORT_EMPTY,
    SHORT_DECODE,
    SHORT_REDIRECT,
    SHORT_CAUSES
  } short_e;

  static int errors;
  static int max_blocks_shown = 5;
  static dif_cfg cfg;
  static dif_program oracle;

  // Running shape and its measurement
  static int shape;
  static int first_block;
  static phase_e phase;
  static longint unsigned warm_cycle;
  static longint unsigned window_start;
  static longint unsigned window_end;
  static longint unsigned window_uops;
  static longint unsigned window_decoded;
  static longint unsigned window_blocks;
  static longint unsigned window_lookups;
  static longint unsigned window_hits;
  static longint unsigned window_commits;
  static longint unsigned window_cached_commits;
  static longint unsigned window_redirects;
  static longint unsigned redirect_cycle;
  static longint unsigned idle_resp;
  static longint unsigned idle_alloc;
  static bit lookup_last_cycle;
  static int shape_errors;
  static int bad_blocks;

  // Block on the bus, and the position of the block before it
  static bit in_block;
  static bit [FTQ_IDX_W-1:0] block_idx;
  static bit [63:0] block_start;
  static int block_uops;
  static int block_cached;
  static bit block_in_window;
  static int last_position;

  // Cycles below eight by cause, resolved one cycle later
  static longint unsigned short_cycles[SHORT_CAUSES];
  static longint unsigned short_uops[SHORT_CAUSES];
  static bit short_pending;
  static int short_taken;
  static bit short_block_open;
  static longint unsigned short_first;
  static longint unsigned short_last;

  // Results of every shape
  static longint unsigned result_uops[$];
  static bit result_passed[$];

  static function void init(dif_cfg test_cfg, dif_program test_oracle);
    cfg = test_cfg;
    oracle = test_oracle;
    shape = 0;
    first_block = 0;
    phase = cfg.uc_shape_blocks.size() > 0 ? SHAPE_WAIT : SHAPE_DONE;
    clear();
  endfunction

  static function void fail(longint unsigned cycle, string message);
    errors++;
    shape_errors++;
    $display("ERROR [%0d] loop_shapes: shape %0d: %s", cycle, shape + 1, message);
  endfunction

  // A block of the window that differs from the shape fails the shape once, at its end
  static function void bad_block(longint unsigned cycle, string message);
    bad_blocks++;
    if (bad_blocks <= max_blocks_shown)
      $display("[%0d] loop_shapes: shape %0d: %s", cycle, shape + 1, message);
  endfunction

  static function void clear();
    window_uops = 0;
    window_decoded = 0;
    window_blocks = 0;
    window_lookups = 0;
    window_hits = 0;
    window_commits = 0;
    window_cached_commits = 0;
    window_redirects = 0;
    redirect_cycle = 0;
    idle_resp = 0;
    idle_alloc = 0;
    lookup_last_cycle = 1'b0;
    shape_errors = 0;
    bad_blocks = 0;
    in_block = 1'b0;
    block_in_window = 1'b0;
    last_position = -1;
    short_pending = 1'b0;
    short_first = 0;
    short_last = 0;
    foreach (short_cycles[cause]) begin
      short_cycles[cause] = 0;
      short_uops[cause] = 0;
    end
  endfunction

  static function string shape_name(int index);
    string name;
    int first;
    first = 0;
    for (int i = 0; i < index; i++) first += cfg.uc_shape_blocks[i];
    name = "";
    for (int block = 0; block < cfg.uc_shape_blocks[index]; block++)
      name = {name, block == 0 ? "" : " ", $sformatf("%0d", cfg.uc_shape_uops[first + block])};
    return name;
  endfunction

  static function real shape_average(int index);
    int first;
    int total;
    first = 0;
    for (int i = 0; i < index; i++) first += cfg.uc_shape_blocks[i];
    total = 0;
    for (int block = 0; block < cfg.uc_shape_blocks[index]; block++)
      total += cfg.uc_shape_uops[first + block];
    return real'(total) / real'(cfg.uc_shape_blocks[index]);
  endfunction

  static function string short_name(short_e cause);
    case (cause)
      SHORT_BLOCKS: return "bus part full, next cached block in the next cycle";
      SHORT_SPLIT: return "bus part full, rest of its block in the next cycle";
      SHORT_LATE: return "bus part full, bus empty in the next cycle";
      SHORT_EMPTY: return "bus empty";
      SHORT_DECODE: return "next micro-op from decode";
      default: return "redirect or override in the window";
    endcase
  endfunction

  // The environment resets the block when this is set, and starts the next shape from its entry
  static function bit reset_due();
    return phase == SHAPE_RESET;
  endfunction

  static function bit [63:0] next_entry();
    first_block += cfg.uc_shape_blocks[shape];
    shape++;
    clear();
    phase = SHAPE_WAIT;
    return oracle.shape_entries[shape];
  endfunction

  static function bit finished();
    return phase == SHAPE_DONE;
  endfunction

  static function bit in_window(longint unsigned cycle);
    return phase == SHAPE_WINDOW && cycle >= window_start && cycle < window_end;
  endfunction

  // One cycle that ended, sampled after the clock edge
  static function void step(virtual dif_ifu_if vif);
    trace_t tr;
    perf_events_t events;
    longint unsigned cycle;
    int taken;
    bit window;
    bit first_cached;
    bit first_continues;
    bit after_redirect;
    if (phase inside {SHAPE_DONE, SHAPE_RESET} || !vif.rst_n) return;
    tr = vif.trace;
    events = vif.events;
    cycle = vif.cycle;

    // Open the warm-up when rename takes the first micro-op of the shape
    taken = 0;
    if (vif.uop_ready)
      for (int slot = 0; slot < BUS_SLOTS; slot++) taken += vif.uop_valid[slot];
    if (phase == SHAPE_WAIT && taken > 0 && 64'(vif.uop[0].pc) == oracle.shape_entries[shape]) begin
      phase = SHAPE_WARM;
      warm_cycle = cycle;
      window_start = cycle + longint'(cfg.uc_shape_warmup);
      window_end = window_start + longint'(cfg.uc_shape_window);
      $display("[%0d] loop_shapes: shape %0d (%s) on the bus, window from cycle %0d to %0d",
               cycle, shape + 1, shape_name(shape), window_start, window_end);
    end
    if (phase == SHAPE_WAIT) return;
    if (phase == SHAPE_WARM && cycle >= window_start) phase = SHAPE_WINDOW;
    window = in_window(cycle);

    // Resolve the short cycle before this one by what this cycle carries. A cycle up to eight
    // cycles after a redirect or override is given to it.
    if (tr.redirect_valid) redirect_cycle = cycle;
    after_redirect = redirect_cycle != 0 && cycle <= redirect_cycle + 8;
    first_cached = taken > 0 && tr.bus_cached[0];
    first_continues = taken > 0 && in_block && vif.uop[0].ftq_idx == block_idx;
    if (short_pending) begin
      short_e cause;
      if (after_redirect) cause = SHORT_REDIRECT;
      else if (taken == 0) cause = SHORT_LATE;
      else if (!first_cached) cause = SHORT_DECODE;
      else if (short_block_open && first_continues) cause = SHORT_SPLIT;
      else cause = SHORT_BLOCKS;
      count_short(cause, short_taken);
      short_pending = 1'b0;
    end

    // Follow the blocks on the bus
    for (int slot = 0; slot < taken; slot++)
      take(vif.uop[slot], tr.bus_cached[slot], window, cycle);

    if (window) begin
      window_uops += taken;
      if (events.uop_cache_access) window_lookups++;
      if (events.uop_cache_hit && lookup_last_cycle) window_hits++;
      if (vif.commit_valid) begin
        window_commits++;
        window_cached_commits += events.uop_cache_committed;
      end
      if (tr.redirect_valid) window_redirects++;
      idle_resp += !tr.resp_valid;
      idle_alloc += !tr.alloc_valid;

      // Count a cycle below eight now when the bus was empty, or one cycle later by what follows
      if (taken == 0) begin
        count_short(after_redirect ? SHORT_REDIRECT : SHORT_EMPTY, 0);
      end else if (taken < BUS_SLOTS) begin
        short_pending = 1'b1;
        short_taken = taken;
        short_block_open = in_block;
      end
      if (taken < BUS_SLOTS) begin
        if (short_first == 0) short_first = cycle;
        short_last = cycle;
      end
    end else if (events.uop_cache_hit && lookup_last_cycle) begin
      window_hits++;
    end
    lookup_last_cycle = window && events.uop_cache_access;

    // Close the window, report the shape and ask for the reset that starts the next one
    if (phase == SHAPE_WINDOW && cycle >= window_end) finish_shape(cycle);
  endfunction

  static function void count_short(short_e cause, int taken);
    short_cycles[cause]++;
    short_uops[cause] += BUS_SLOTS - taken;
  endfunction

  // One micro-op that rename took
  static function void take(uop_t uop, bit cached, bit window, longint unsigned cycle);
    if (in_block && uop.ftq_idx != block_idx) begin
      if (block_in_window)
        bad_block(cycle, $sformatf("block %0d at %h left the bus without block_last",
                                   block_idx, block_start));
      in_block = 1'b0;
    end
    if (!in_block) begin
      in_block = 1'b1;
      block_idx = uop.ftq_idx;
      block_start = 64'(uop.pc);
      block_uops = 0;
      block_cached = 0;
      block_in_window = 1'b0;
    end
    block_uops++;
    block_cached += cached;
    block_in_window |= window;
    if (window && !cached) window_decoded++;
    if (uop.block_last) begin
      finish_block(cycle);
      in_block = 1'b0;
    end
  endfunction

  // Check a block that had a micro-op in the window against the shape
  static function void finish_block(longint unsigned cycle);
    int position;
    int expected;
    if (!oracle.shape_block_uops.exists(block_start)) begin
      if (block_in_window)
        bad_block(cycle, $sformatf("block %0d at %h is not a block of the shape", block_idx,
                                   block_start));
      last_position = -1;
      return;
    end
    position = oracle.shape_block_position[block_start];
    expected = oracle.shape_block_uops[block_start];
    if (block_in_window) begin
      window_blocks++;
      if (block_uops != expected)
        bad_block(cycle, $sformatf("block %0d at %h (position %0d) carried %0d micro-ops, %0d expected",
                                   block_idx, block_start, position + 1, block_uops, expected));
      if (block_cached != block_uops)
        bad_block(cycle, $sformatf("block %0d at %h took %0d of its %0d micro-ops from the micro-op cache",
                                   block_idx, block_start, block_cached, block_uops));
      if (last_position >= 0 && position != (last_position + 1) % cfg.uc_shape_blocks[shape])
        bad_block(cycle, $sformatf("block %0d at %h is position %0d, after position %0d",
                                   block_idx, block_start, position + 1, last_position + 1));
    end
    last_position = position;
  endfunction

  static function void finish_shape(longint unsigned cycle);
    longint unsigned target;
    longint unsigned below;
    target = longint'(BUS_SLOTS) * longint'(cfg.uc_shape_window);
    below = 0;
    foreach (short_cycles[cause]) below += short_cycles[cause];

    // Require eight micro-ops in every cycle of the window, all of them from the cache
    if (window_uops != target)
      fail(cycle, $sformatf("%0d micro-ops in the %0d cycles of the window, %0d expected",
                            window_uops, cfg.uc_shape_window, target));
    if (window_decoded != 0)
      fail(cycle, $sformatf("%0d micro-ops of the window came from decode", window_decoded));
    if (window_blocks == 0) fail(cycle, "no block of the shape in the window");
    if (bad_blocks > 0)
      fail(cycle, $sformatf("%0d blocks of the window differ from the shape or its source",
                            bad_blocks));
    if (window_lookups == 0 || window_hits != window_lookups)
      fail(cycle, $sformatf("%0d of the %0d lookups of the window hit", window_hits,
                            window_lookups));
    if (window_commits == 0 || window_cached_commits != window_commits)
      fail(cycle, $sformatf("%0d of the %0d commits of the window came from the micro-op cache",
                            window_cached_commits, window_commits));

    // Print the rate, the short cycles by cause and what the fetch side did
    $display("loop_shapes: shape %0d (%s, %0.2f micro-ops per block): %0d micro-ops in %0d cycles from cycle %0d, %0.2f per cycle (%0d and 8.00 expected)",
             shape + 1, shape_name(shape), shape_average(shape), window_uops,
             cfg.uc_shape_window, window_start, real'(window_uops) / real'(cfg.uc_shape_window),
             target);
    $display("loop_shapes: shape %0d: %0d cycles below eight, first in %0d, last in %0d", shape + 1,
             below, short_first, short_last);
    for (int cause = 0; cause < SHORT_CAUSES; cause++)
      if (short_cycles[cause] > 0)
        $display("loop_shapes: shape %0d: %7d cycles %7d micro-ops short: %s", shape + 1,
                 short_cycles[cause], short_uops[cause], short_name(short_e'(cause)));
    $display("loop_shapes: shape %0d: %0d blocks, %0d of %0d lookups hit, %0d of %0d commits from the cache, %0d micro-ops from decode",
             shape + 1, window_blocks, window_hits, window_lookups, window_cached_commits,
             window_commits, window_decoded);
    $display("loop_shapes: shape %0d: delivery took no block in %0d cycles, P1 allocated no block in %0d, %0d redirects and overrides",
             shape + 1, idle_resp, idle_alloc, window_redirects);
    $display("loop_shapes: shape %0d %s", shape + 1, shape_errors == 0 ? "passed" : "FAILED");
    result_uops.push_back(window_uops);
    result_passed.push_back(shape_errors == 0);
    phase = shape + 1 < cfg.uc_shape_blocks.size() ? SHAPE_RESET : SHAPE_DONE;
  endfunction

  // Every shape must have been measured
  static function void report();
    if (cfg == null || cfg.uc_shape_blocks.size() == 0) return;
    foreach (result_uops[i])
      $display("loop_shapes: shape %0d (%s): %0.2f per cycle, %s", i + 1, shape_name(i),
               real'(result_uops[i]) / real'(cfg.uc_shape_window),
               result_passed[i] ? "passed" : "FAILED");
    if (result_uops.size() != cfg.uc_shape_blocks.size()) begin
      errors++;
      $display("ERROR loop_shapes: %0d of %0d shapes measured", result_uops.size(),
               cfg.uc_shape_blocks.size());
    end
  endfunction

endclass
