// Micro-op cache monitor

typedef class dif_backend;

class dif_uop_cache_monitor;

  localparam int PATH_DECODE = 0;
  localparam int PATH_CACHE = 1;

  // Cycles from a block's lookup to its first micro-op on the bus, at the least
  localparam int CACHE_TO_BUS = 1;

  // Cycles after a decode-path block leaves the bus in which its fill may still wait
  localparam int FILL_WINDOW = 4;

  typedef struct {
    bit               start_known;
    bit [VADDR_W-1:0] start;
    bit               looked_up;
    bit               hit;
    longint unsigned  lookup_cycle;
    int               uops;
    longint unsigned  first_bus;
    longint unsigned  last_bus;
    bit               carried_in;
    bit               fault;
    bit               complete;
    int               end_offset;
    bit [ASID_W-1:0]  asid;
    bit               after_backend;
    longint unsigned  backend_cycle;
    bit               on_correct_path;
    bit               on_bus;
    int               cached_uops;
    longint unsigned  interval;
    bit               exact;
  } block_t;

  // What the last delivery of a block start looked like
  typedef struct {
    int              path;
    int              end_offset;
    longint unsigned epoch;
    bit [ASID_W-1:0] asid;
    bit              fault;
  } history_t;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_backend backend;
  int errors;
  bit verbose;
  int max_messages = 20;

  // Lookups in FTQ order
  block_t             blocks[FTQ_ENTRIES];
  bit                 lookup_known;
  bit [FTQ_IDX_W-1:0] lookup_next;
  bit                 await_alloc;
  bit                 any_alloc;
  longint unsigned    backend_cycle;
  bit [FTQ_IDX_W-1:0] head;
  longint unsigned    lookups;
  longint unsigned    hits;
  bit [FTQ_IDX_W-1:0] last_access_idx;
  longint unsigned    last_access_cycle;
  bit                 last_access_placed;
  longint unsigned    accesses_since_winner;
  longint unsigned    blocks_since_winner;
  bit                 lost_seen;
  longint unsigned    interval;
  longint unsigned    unplaced_lookups;

  // Deliveries by block start and fence epoch
  history_t        last_delivery[bit [VADDR_W:0]];
  bit [ASID_W-1:0] carry_asid[bit [VADDR_W-1:0]];
  longint unsigned epoch;
  bit              hit_since_fence;
  bit              correct_seen[bit [VADDR_W-1:0]];
  longint unsigned last_decode_bus;

  // Rate by path over the cycles where rename is ready and the path delivers
  longint unsigned path_uops[2];
  longint unsigned path_cycles[2];
  longint unsigned window_uops[2];
  longint unsigned window_cycles[2];
  longint unsigned window_lookups;
  longint unsigned window_hits;
  bit              window_open;
  bit              window_closed;

  // Cover counts
  longint unsigned hit_blocks;
  longint unsigned two_line_hits;
  longint unsigned end_grows;
  longint unsigned lookups_lost;
  longint unsigned placement_misses;
  longint unsigned first_hits_decoded;
  longint unsigned first_hits_decoded_covered;
  longint unsigned fence_after_miss;
  longint unsigned backend_hits;
  longint unsigned hit_behind_decode;
  longint unsigned carry_to_miss;
  longint unsigned hit_after_wrong_path;
  longint unsigned carry_page_asid;
  longint unsigned carry_page_asid_any;
  longint unsigned page_cross_again;
  longint unsigned fault_again;
  longint unsigned fence_from_cache;
  bit              sfence_form_after_hit[4];

  // Returns at the end of a called loop's exit block, and fences replayed into the cache
  longint unsigned exit_returns;
  longint unsigned exit_returns_late;
  longint unsigned exit_returns_late_missed;
  longint unsigned exit_returns_from_cache;
  int              exit_return_runs[bit [63:0]];
  longint unsigned fence_replays;

  // Blocks checked against the rules of the cache
  longint unsigned page_cross_blocks;
  longint unsigned page_carry_blocks;
  longint unsigned carry_hits;
  longint unsigned fault_blocks;

  function new(virtual dif_ifu_if vif, dif_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    verbose = $test$plusargs("UC_TRACE");
    clear_state();
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= max_messages) $display("ERROR [%0d] uop_cache: %s", vif.cycle, message);
  endfunction

  function void clear_state();
    foreach (blocks[i]) blocks[i] = '{default: 0};
    lookup_known = 1'b0;
    await_alloc = 1'b1;
    any_alloc = 1'b0;
    epoch++;
    last_delivery.delete();
    carry_asid.delete();
  endfunction

  // Some micro-op of the block came from the micro-op cache, as bus_cached shows
  function bit from_cache(bit [FTQ_IDX_W-1:0] idx);
    return blocks[idx].cached_uops > 0;
  endfunction

  // Key of a block start together with its carry-in
  static function bit [VADDR_W:0] key(bit [VADDR_W-1:0] start, bit carried_in);
    return {carried_in, start};
  endfunction

  // Called by the environment before the back end, so that the back end sees this cycle's hits
  function void sample();
    trace_t tr;
    perf_events_t events;
    if (!vif.rst_n) begin
      clear_state();
      return;
    end
    tr = vif.trace;
    events = vif.events;
    head = tr.head;

    // Take the hit of the last lookup, then this cycle's lookup, because both belong to blocks
    // allocated before this cycle
    if (verbose && (events.uop_cache_hit || events.uop_cache_access || tr.alloc_valid ||
                    tr.redirect_valid))
      $display("uc_trace %0d access %0d hit %0d alloc %0d idx %0d start %h winner %0d %s idx %0d",
               vif.cycle, events.uop_cache_access, events.uop_cache_hit, tr.alloc_valid,
               tr.alloc_idx, tr.alloc_pred.start, tr.redirect_valid, tr.redirect_src.name(),
               tr.redirect_idx);
    if (events.uop_cache_hit) place_hit();
    if (events.uop_cache_access) place_lookup();
    if (tr.alloc_valid) allocate(tr);
    if (tr.redirect_valid) winner(tr);
    watch_port();
    watch_bus();
    if (backend != null && cfg.uc_measure_rate) window(backend.checked);
  endfunction

  // Give the lookup of this cycle to the next block in fetch order. A lookup lost to a fill write
  // gives no event, so the order holds exactly only until a block reaches the bus ahead of the
  // lookups counted since the last winner.
  function void place_lookup();
    lookups++;
    accesses_since_winner++;
    if (window_open && !window_closed) window_lookups++;
    last_access_cycle = vif.cycle;
    last_access_placed = 1'b0;
    if (!lookup_known || !blocks[lookup_next].start_known || blocks[lookup_next].looked_up) begin
      unplaced_lookups++;
      return;
    end
    blocks[lookup_next].looked_up = 1'b1;
    blocks[lookup_next].lookup_cycle = vif.cycle;
    last_access_idx = lookup_next;
    last_access_placed = 1'b1;
    lookup_next = ftq_next(lookup_next);
  endfunction

  // A hit is reported in the cycle after its lookup
  function void place_hit();
    hits++;
    if (window_open && !window_closed) window_hits++;
    if (last_access_cycle + 1 != vif.cycle) begin
      fail("uop_cache_hit not in the cycle after a uop_cache_access");
      return;
    end
    if (last_access_placed) blocks[last_access_idx].hit = 1'b1;
  endfunction

  function void allocate(trace_t tr);
    block_t fresh;
    fresh = '{default: 0};
    fresh.start_known = 1'b1;
    fresh.start = tr.alloc_pred.start;
    fresh.asid = vif.satp[59:44];
    fresh.interval = interval;
    blocks[tr.alloc_idx] = fresh;
    if (await_alloc || !any_alloc) begin
      fresh.after_backend = await_alloc && any_alloc;
      fresh.backend_cycle = backend_cycle;
      blocks[tr.alloc_idx] = fresh;
      lookup_next = tr.alloc_idx;
      lookup_known = 1'b1;
      await_alloc = 1'b0;
    end
    any_alloc = 1'b1;
  endfunction

  // A back-end winner empties the fetch side, and any other winner keeps the blocks up to the
  // one it names
  function void winner(trace_t tr);
    bit [FTQ_IDX_W-1:0] successor;
    if (tr.redirect_src == RSRC_BACKEND || tr.redirect_src == RSRC_RESET) begin
      await_alloc = 1'b1;
      interval++;
      backend_cycle = tr.redirect_src == RSRC_BACKEND ? vif.cycle : 0;
      accesses_since_winner = 0;
      blocks_since_winner = 0;
      lost_seen = 1'b0;
      return;
    end
    successor = ftq_next(tr.redirect_idx);
    if (lookup_known && ftq_age(lookup_next, head) > ftq_age(successor, head))
      lookup_next = successor;
  endfunction

  // Fences clear the cache
  function void watch_port();
    redirect_t redirect;
    if (!(vif.redirect_valid && vif.redirect_ready)) return;
    redirect = vif.redirect;
    if (!(redirect.cause inside {CAUSE_FENCE_I, CAUSE_SFENCE_VMA})) return;
    if (last_decode_bus != 0 && vif.cycle <= last_decode_bus + FILL_WINDOW)
      fence_after_miss++;
    if (redirect.cause == CAUSE_SFENCE_VMA && hit_since_fence)
      sfence_form_after_hit[{redirect.sfence_asid_valid, redirect.sfence_addr_valid}] = 1'b1;
    hit_since_fence = 1'b0;
    epoch++;
  endfunction

  function void watch_bus();
    int count[2];
    trace_t tr;
    tr = vif.trace;
    count = '{0, 0};
    for (int slot = 0; slot < BUS_SLOTS; slot++) begin
      uop_t uop;
      int path;
      if (!vif.uop_valid[slot]) continue;
      uop = vif.uop[slot];
      if (!blocks[uop.ftq_idx].on_bus) first_uop(uop, blocks[uop.ftq_idx]);
      path = tr.bus_cached[slot] ? PATH_CACHE : PATH_DECODE;
      if (vif.uop_ready) begin
        count[path]++;
        note_uop(uop, tr.bus_cached[slot]);
      end
    end
    for (int path = 0; path < 2; path++) begin
      if (count[path] == 0) continue;
      path_uops[path] += count[path];
      path_cycles[path]++;
      if (window_open && !window_closed) begin
        window_uops[path] += count[path];
        window_cycles[path]++;
      end
    end
  endfunction

  // One micro-op taken by rename, on either path
  function void note_uop(uop_t uop, bit cached);
    block_t b;
    b = blocks[uop.ftq_idx];
    if (b.complete) return;
    b.uops++;
    b.cached_uops += cached;
    if (cached) hit_since_fence = 1'b1;
    if (cached && uop.exc_valid && uop.exc_cause inside {EXC_FETCH_PAGE, EXC_FETCH_ACCESS})
      fail($sformatf("fetch-fault micro-op at %h of block %0d came from the micro-op cache", uop.pc,
                     uop.ftq_idx));
    if (cached && uop.op == OP_FENCE_I) fence_from_cache++;
    b.last_bus = vif.cycle;
    if (uop.exc_valid && uop.exc_cause inside {EXC_FETCH_PAGE, EXC_FETCH_ACCESS}) b.fault = 1'b1;
    if (uop.block_last) begin
      b.complete = 1'b1;
      b.end_offset = int'(uop.offset);
    end
    blocks[uop.ftq_idx] = b;
    if (b.complete) finish_block(uop.ftq_idx);
  endfunction

  // The first block after a back-end redirect is placed exactly: its lookup is the first one in
  // t+2, its hit is reported in t+3, and a used hit puts it on the bus in t+3. Later blocks of the
  // same interval are counted until one reaches the bus ahead of the lookups.
  function void first_uop(uop_t uop, ref block_t b);
    b.on_bus = 1'b1;
    b.first_bus = vif.cycle;
    if (verbose)
      $display("uc_trace %0d block %0d at %h first on the bus, lookup %0d in %0d, hit %0d", vif.cycle,
               uop.ftq_idx, b.start, b.looked_up, b.lookup_cycle, b.hit);
    b.carried_in = b.start_known && uop.offset == 0 && uop.pc == b.start - VADDR_W'(2);
    b.exact = b.after_backend && b.looked_up && b.lookup_cycle == b.backend_cycle + 2;
    if (b.after_backend && b.looked_up && b.hit && vif.cycle == b.backend_cycle + 3) backend_hits++;
    if (b.start_known && b.interval == interval) begin
      blocks_since_winner++;
      if (blocks_since_winner > accesses_since_winner && !lost_seen) begin
        lost_seen = 1'b1;
        lookups_lost++;
      end
    end
  endfunction

  // Rules of the cache for one block that left the bus whole
  function void finish_block(bit [FTQ_IDX_W-1:0] idx);
    block_t b;
    block_t previous;
    bit [VADDR_W-1:0] last_byte;
    bit hit;
    bit cached;
    bit page_cross;
    bit page_carry;
    bit [VADDR_W:0] block_key;
    history_t earlier;
    bit seen_before;
    b = blocks[idx];
    if (!b.start_known) return;
    hit = b.looked_up && b.hit;
    cached = b.cached_uops > 0;
    last_byte = b.start + VADDR_W'(2 * b.end_offset + 1);
    page_cross = last_byte[VADDR_W-1:PAGE_OFFSET_W] != b.start[VADDR_W-1:PAGE_OFFSET_W];
    page_carry = b.carried_in && b.start[PAGE_OFFSET_W-1:0] == '0;
    page_cross_blocks += page_cross;
    page_carry_blocks += page_carry;
    fault_blocks += b.fault;
    carry_hits += cached && b.carried_in;

    // Check the blocks that are never cached
    if (cached && page_cross)
      fail($sformatf("block %0d at %h crosses a page to offset %0d but came from the micro-op cache",
                     idx, b.start, b.end_offset));
    if (cached && page_carry)
      fail($sformatf("carry-in block %0d at page start %h came from the micro-op cache", idx,
                     b.start));
    if (cached && b.cached_uops != b.uops)
      fail($sformatf("block %0d at %h took %0d of its %0d micro-ops from the micro-op cache", idx,
                     b.start, b.cached_uops, b.uops));

    // Check the first block after a back-end redirect, whose lookup is placed exactly. A hit may
    // go through decode when its lines end before the block's final end, which the ports do not
    // show, so such blocks are counted with the end of the last decode of their start.
    if (b.exact && cached && !hit)
      fail($sformatf("first block %0d at %h after the back-end redirect of cycle %0d came from the micro-op cache without a hit",
                     idx, b.start, b.backend_cycle));
    if (b.exact && hit && !cached) begin
      first_hits_decoded++;
      if (seen_before_key(b) && last_delivery[key(b.start, b.carried_in)].path == PATH_DECODE &&
          last_delivery[key(b.start, b.carried_in)].epoch == epoch &&
          last_delivery[key(b.start, b.carried_in)].end_offset >= b.end_offset) begin
        first_hits_decoded_covered++;
        if (first_hits_decoded_covered <= 5)
          $display("uop_cache: first block %0d at %h after the back-end redirect of cycle %0d hit, went through decode to end %0d, and its start was last decoded to end %0d",
                   idx, b.start, b.backend_cycle, b.end_offset,
                   last_delivery[key(b.start, b.carried_in)].end_offset);
      end
    end
    if (b.looked_up && cached && !hit && !lost_seen && b.interval == interval)
      placement_misses++;

    // Count the cases around this block
    block_key = key(b.start, b.carried_in);
    seen_before = last_delivery.exists(block_key);
    if (seen_before) earlier = last_delivery[block_key];
    previous = blocks[ftq_prev(idx)];
    if (cached) begin
      hit_blocks++;
      if (b.uops > UC_LINE_UOPS) two_line_hits++;
      if (previous.on_bus && previous.cached_uops == 0 && previous.complete &&
          previous.last_bus + 1 >= b.first_bus && b.first_bus > b.lookup_cycle + CACHE_TO_BUS)
        hit_behind_decode++;
    end else begin
      last_decode_bus = vif.cycle;
      if (b.carried_in && previous.cached_uops > 0) carry_to_miss++;
      if (hit && seen_before && earlier.epoch == epoch && earlier.path == PATH_CACHE &&
          earlier.end_offset < b.end_offset)
        end_grows++;
    end
    if (seen_before && page_carry && earlier.asid != b.asid) carry_page_asid_any++;
    if (seen_before && page_cross && earlier.epoch == epoch) page_cross_again++;
    if (seen_before && b.fault && earlier.fault && earlier.epoch == epoch) fault_again++;
    last_delivery[block_key] = '{cached ? PATH_CACHE : PATH_DECODE, b.end_offset, epoch, b.asid,
                                 b.fault};
  endfunction

  function bit seen_before_key(block_t b);
    return last_delivery.exists(key(b.start, b.carried_in));
  endfunction

  static function bit [FTQ_IDX_W-1:0] ftq_prev(bit [FTQ_IDX_W-1:0] idx);
    return idx == '0 ? FTQ_IDX_W'(FTQ_ENTRIES - 1) : idx - 1'b1;
  endfunction

  // Correct-path micro-op from the back end: blocks first met on the correct path, and returns at
  // the end of a called loop
  function void correct_path(uop_t uop, path_entry_t expected, bit [63:0] predicted,
                             bit return_site);
    block_t b;
    b = blocks[uop.ftq_idx];
    if (b.start_known && !b.on_correct_path) begin
      if (!correct_seen.exists(b.start) && from_cache(uop.ftq_idx)) hit_after_wrong_path++;
      correct_seen[b.start] = 1'b1;
      blocks[uop.ftq_idx].on_correct_path = 1'b1;
    end

    // Count carried instructions at a page start on the correct path under a new ASID. Wrong-path
    // blocks are left out, because the oracle never checks their micro-ops.
    if (b.start_known && uop.offset == 0 && uop.pc == b.start - VADDR_W'(2) &&
        b.start[PAGE_OFFSET_W-1:0] == '0) begin
      if (carry_asid.exists(b.start) && carry_asid[b.start] != b.asid) carry_page_asid++;
      carry_asid[b.start] = b.asid;
    end
    if (!return_site) return;
    exit_returns++;
    if (from_cache(uop.ftq_idx)) exit_returns_from_cache++;
    exit_return_runs[expected.pc] = (exit_return_runs.exists(expected.pc) ?
                                     exit_return_runs[expected.pc] : 0) + 1;
    if (exit_return_runs[expected.pc] <= 2) return;
    exit_returns_late++;
    if (predicted != expected.next_pc) begin
      exit_returns_late_missed++;
      if (cfg.uc_check_returns)
        fail($sformatf("return at %h in block %0d (%s) predicted to %h on its run %0d, expected %h",
                       expected.pc, uop.ftq_idx, from_cache(uop.ftq_idx) ? "micro-op cache" : "decode",
                       predicted, exit_return_runs[expected.pc], expected.next_pc));
    end
  endfunction

  // Rate window of the rate test, opened and closed by the back end's count
  function void window(longint unsigned checked);
    if (!window_open && checked >= longint'(cfg.instructions / 3)) window_open = 1'b1;
    if (window_open && checked >= longint'(cfg.instructions)) window_closed = 1'b1;
  endfunction

  static function real ratio(longint unsigned count, longint unsigned cycles);
    return cycles == 0 ? 0.0 : real'(count) / real'(cycles);
  endfunction

  function void print_statistics(longint unsigned checked, longint unsigned commits);
    $display("stats: micro-op cache %0d lookups, %0d hits (%0.1f%%, target 85%% on loop kernels), %0d not placed in fetch order",
             lookups, hits, lookups == 0 ? 0.0 : 100.0 * hits / lookups, unplaced_lookups);
    $display("stats: %0d intervals after a back-end redirect lost a lookup to a fill, %0d blocks from the cache placed on a lookup without a hit",
             lookups_lost, placement_misses);
    $display("stats: SFENCE.VMA forms after a hit (address, ASID, both, neither): %0d %0d %0d %0d",
             sfence_form_after_hit[1], sfence_form_after_hit[2], sfence_form_after_hit[3],
             sfence_form_after_hit[0]);
    $display("stats: %0d first blocks after a back-end redirect hit and went through decode, %0d of them with a start last decoded to their end or beyond",
             first_hits_decoded, first_hits_decoded_covered);
    $display("stats: micro-ops per cycle from the micro-op cache %0.2f (%0d in %0d cycles, target 8 on loop kernels that fit)",
             ratio(path_uops[PATH_CACHE], path_cycles[PATH_CACHE]), path_uops[PATH_CACHE],
             path_cycles[PATH_CACHE]);
    $display("stats: micro-ops per cycle from decode %0.2f (%0d in %0d cycles)",
             ratio(path_uops[PATH_DECODE], path_cycles[PATH_DECODE]), path_uops[PATH_DECODE],
             path_cycles[PATH_DECODE]);
    $display("stats: %0.2f correct-path micro-ops per committed block (%0d in %0d)",
             ratio(checked, commits), checked, commits);
    $display("stats: %0d blocks across a page, %0d carry-in blocks at a page start, %0d with a fetch fault, none of them from the cache",
             page_cross_blocks, page_carry_blocks, fault_blocks);
  endfunction

  // Checks at the end of a test
  function void report();
    if (cfg.uc_min_hits > 0 && hit_blocks < longint'(cfg.uc_min_hits))
      fail($sformatf("%0d blocks delivered from the micro-op cache, at least %0d expected",
                     hit_blocks, cfg.uc_min_hits));

    // Carry-in blocks away from a page start are cached like any other block
    $display("uop_cache: %0d carry-in blocks delivered from the micro-op cache", carry_hits);
    if (cfg.uc_min_carry_hits > 0 && carry_hits < longint'(cfg.uc_min_carry_hits))
      fail($sformatf("%0d carry-in blocks delivered from the micro-op cache, at least %0d expected",
                     carry_hits, cfg.uc_min_carry_hits));
    // Carry-in blocks at a page start under a new ASID
    $display("uop_cache: %0d carry-in blocks at a page start delivered on the correct path under another ASID than the last time, %0d on any path",
             carry_page_asid, carry_page_asid_any);
    if (carry_page_asid < longint'(cfg.uc_min_carry_asid))
      fail($sformatf("%0d carry-in blocks at a page start under a new ASID, at least %0d expected",
                     carry_page_asid, cfg.uc_min_carry_asid));
    if (cfg.uc_check_returns) begin
      $display("uop_cache: %0d exit-block returns, %0d from the cache, %0d of %0d after their second run mispredicted",
               exit_returns, exit_returns_from_cache, exit_returns_late_missed, exit_returns_late);
      if (hit_after_wrong_path == 0)
        fail("no block first decoded on a wrong path hit on the correct path");
      if (exit_returns_from_cache == 0) fail("no exit-block return came from the micro-op cache");
      if (exit_returns_late < 20)
        fail($sformatf("%0d exit-block returns after their second run, 20 needed", exit_returns_late));
    end
    if (cfg.uc_check_fences) begin
      $display("uop_cache: %0d fences delivered from the micro-op cache, %0d replays to reach it, %0d fences right after a decode-path block",
               fence_from_cache, fence_replays, fence_after_miss);
      if (fence_from_cache == 0) fail("no FENCE.I came from the micro-op cache");
    end
    if (cfg.uc_check_end) begin
      $display("uop_cache: %0d blocks grew past the end their start was last delivered from the cache with",
               end_grows);
      if (end_grows == 0) fail("no block grew past the end of its cached lines");
    end
    if (cfg.uc_measure_rate) begin
      real rate;
      real hit_rate;
      rate = ratio(window_uops[PATH_CACHE], window_cycles[PATH_CACHE]);
      hit_rate = window_lookups == 0 ? 0.0 : 100.0 * window_hits / window_lookups;
      $display("rate: %0.2f micro-ops per cycle from the micro-op cache in the kernel (target %0.1f), %0.2f from decode, hit rate %0.1f%% (target %0d%%)",
               rate, cfg.uc_rate_target, ratio(window_uops[PATH_DECODE], window_cycles[PATH_DECODE]),
               hit_rate, cfg.uc_hit_target);
      if (rate < cfg.uc_rate_target)
        fail($sformatf("micro-op cache rate %0.2f below the target %0.1f", rate, cfg.uc_rate_target));
      if (hit_rate < real'(cfg.uc_hit_target))
        fail($sformatf("hit rate %0.1f%% below the target %0d%%", hit_rate, cfg.uc_hit_target));
    end
    $display("uop_cache: %0d errors", errors);
  endfunction

endclass
