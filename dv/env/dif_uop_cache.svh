// Micro-op cache monitor

typedef class dif_backend;

// Contents of the micro-op cache as the fill rules of the specification build them, from the fills
// and fill writes on the trace. It keeps, for every block start and page, what last happened to
// it, so that a block that misses can be given the reason why its lines are not there.
class dif_uop_cache_shadow;

  typedef struct {
    bit                valid;
    bit [VADDR_W-1:0]  start;
    bit [PPN_W-1:0]    ppn;
    bit [UC_SIG_W-1:0] sig;
    int                end_offset;
    bit                carry_in;
    bit                second;
    bit                two_lines;
  } line_t;

  typedef struct {
    bit [VADDR_W-1:0] start;
    bit [PPN_W-1:0]   ppn;
    int               end_offset;
    bit               two_lines;
    bit               carry_in;
  } fill_t;

  // What last happened to a block start and page, and when
  typedef struct {
    int              fate;
    longint unsigned cycle;
  } record_t;

  static line_t           lines[UC_SETS][UC_WAYS];
  static int              pointer[UC_SETS];
  static bit              buffered;
  static fill_t           buffer;
  static longint unsigned clear_cycle;
  static record_t         records[bit [VADDR_W+PPN_W-1:0]];
  static int              errors;
  static int              fate_present;
  static int              fate_buffered;
  static int              fate_replaced;
  static int              fate_signature;
  static int              fate_fence;
  static int              fate_reset;
  static int              fate_buffer_busy;

  static function void init(int present, int waiting, int replaced, int signature, int fence,
                            int cleared, int buffer_busy);
    fate_present = present;
    fate_buffered = waiting;
    fate_replaced = replaced;
    fate_signature = signature;
    fate_fence = fence;
    fate_reset = cleared;
    fate_buffer_busy = buffer_busy;
    foreach (pointer[set]) pointer[set] = 0;
  endfunction

  static function bit [VADDR_W+PPN_W-1:0] key(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    return {start, ppn};
  endfunction

  // XOR of the eleven bytes of {3'b0, tag, ppn}
  static function bit [UC_SIG_W-1:0] signature(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    bit [87:0] value;
    bit [UC_SIG_W-1:0] folded;
    value = 88'({uc_tag_of(start), ppn});
    folded = '0;
    for (int index = 0; index < 11; index++) folded ^= value[index*8+:8];
    return folded;
  endfunction

  static function bit never_cached(bit [VADDR_W-1:0] start, bit carry_in);
    bit crosses;
    crosses = start[5] && start[4:1] != '0 && &start[PAGE_OFFSET_W-1:6];
    return crosses || (carry_in && start[PAGE_OFFSET_W-1:1] == '0);
  endfunction

  static function void note(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn, int fate,
                            longint unsigned cycle);
    records[key(start, ppn)] = '{fate, cycle};
  endfunction

  static function bit has_record(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    return records.exists(key(start, ppn));
  endfunction

  static function record_t record_of(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    return records[key(start, ppn)];
  endfunction

  // Way of the block's first line when the block would hit, or -1
  static function int way_of(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    int set;
    int first;
    bit second;
    set = int'(uc_set_of(start));
    first = -1;
    second = 1'b0;
    for (int way = 0; way < UC_WAYS; way++) begin
      if (!lines[set][way].valid || lines[set][way].start != start || lines[set][way].ppn != ppn)
        continue;
      if (lines[set][way].second) second = 1'b1;
      else first = way;
    end
    if (first >= 0 && lines[set][first].two_lines && !second) return -1;
    return first;
  endfunction

  static function int end_of(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    int way;
    way = way_of(start, ppn);
    return way < 0 ? -1 : lines[int'(uc_set_of(start))][way].end_offset;
  endfunction

  static function bit carry_of(bit [VADDR_W-1:0] start, bit [PPN_W-1:0] ppn);
    int way;
    way = way_of(start, ppn);
    return way >= 0 && lines[int'(uc_set_of(start))][way].carry_in;
  endfunction

  // Take one line out of the cache. The other line of a two-line block stays valid and keeps its
  // way, but the block no longer hits.
  static function void lose(int set, int way, int fate, longint unsigned cycle);
    if (!lines[set][way].valid) return;
    lines[set][way].valid = 1'b0;
    note(lines[set][way].start, lines[set][way].ppn, fate, cycle);
  endfunction

  // Write the buffered fill by the way rules of the specification
  static function void write(longint unsigned cycle);
    int set;
    bit [UC_SIG_W-1:0] sig;
    int first;
    int second;
    if (!buffered) begin
      errors++;
      $display("ERROR [%0d] uop_cache: fill write with no fill in the reference buffer", cycle);
      return;
    end
    set = int'(uc_set_of(buffer.start));
    sig = signature(buffer.start, buffer.ppn);
    for (int way = 0; way < UC_WAYS; way++) begin
      if (!lines[set][way].valid || lines[set][way].sig != sig) continue;
      if (lines[set][way].start == buffer.start && lines[set][way].ppn == buffer.ppn)
        lines[set][way].valid = 1'b0;
      else lose(set, way, fate_signature, cycle);
    end
    first = pointer[set];
    for (int step = 0; step < UC_WAYS; step++) begin
      int way;
      way = (pointer[set] + step) % UC_WAYS;
      if (!lines[set][way].valid) begin
        first = way;
        break;
      end
    end
    second = -1;
    if (buffer.two_lines) begin
      for (int step = 0; step < UC_WAYS; step++) begin
        int way;
        way = (pointer[set] + step) % UC_WAYS;
        if (way != first && !lines[set][way].valid) begin
          second = way;
          break;
        end
      end
      if (second < 0) second = (pointer[set] + (first == pointer[set] ? 1 : 0)) % UC_WAYS;
    end
    lose(set, first, fate_replaced, cycle);
    if (second >= 0) lose(set, second, fate_replaced, cycle);
    lines[set][first] = '{1'b1, buffer.start, buffer.ppn, sig, buffer.end_offset, buffer.carry_in,
                          1'b0, buffer.two_lines};
    if (second >= 0)
      lines[set][second] = '{1'b1, buffer.start, buffer.ppn, sig, buffer.end_offset,
                             buffer.carry_in, 1'b1, 1'b1};
    pointer[set] = (pointer[set] + (second >= 0 ? 2 : 1)) % UC_WAYS;
    note(buffer.start, buffer.ppn, fate_present, cycle);
    buffered = 1'b0;
  endfunction

  // One cycle of the fill port: the write, the offer, then the clear of a fence
  static function void step(trace_t tr, longint unsigned cycle);
    bit was_buffered;
    was_buffered = buffered;
    if (tr.uc_fill_go) write(cycle);
    if (tr.uc_fill_valid && !never_cached(tr.uc_fill_start, tr.uc_fill_carry_in)) begin
      if (cycle == clear_cycle) begin
        note(tr.uc_fill_start, tr.uc_fill_ppn, fate_fence, cycle);
      end else if (!was_buffered || tr.uc_fill_go) begin
        buffered = 1'b1;
        buffer = '{tr.uc_fill_start, tr.uc_fill_ppn, int'(tr.uc_fill_end),
                   tr.uc_fill_count > UC_COUNT_W'(UC_LINE_UOPS), tr.uc_fill_carry_in};
        note(tr.uc_fill_start, tr.uc_fill_ppn, fate_buffered, cycle);
      end else begin
        note(tr.uc_fill_start, tr.uc_fill_ppn, fate_buffer_busy, cycle);
      end
    end
    if (cycle == clear_cycle) clear(fate_fence, cycle);
  endfunction

  // A fence accepted in cycle t clears the cache at the end of t+1
  static function void fence(longint unsigned cycle);
    clear_cycle = cycle + 1;
  endfunction

  static function void clear(int fate, longint unsigned cycle);
    for (int set = 0; set < UC_SETS; set++)
      for (int way = 0; way < UC_WAYS; way++) lose(set, way, fate, cycle);
    if (buffered) note(buffer.start, buffer.ppn, fate, cycle);
    buffered = 1'b0;
  endfunction

  static function void reset(longint unsigned cycle);
    clear(fate_reset, cycle);
    foreach (pointer[set]) pointer[set] = 0;
    clear_cycle = 0;
  endfunction

endclass


class dif_uop_cache_monitor;

  localparam int PATH_DECODE = 0;
  localparam int PATH_CACHE = 1;

  // Cycles from a block's lookup to its first micro-op on the bus, at the least
  localparam int CACHE_TO_BUS = 1;

  // Cycles after a decode-path block leaves the bus in which its fill may still wait
  localparam int FILL_WINDOW = 4;

  // Why a committed block did not come from the micro-op cache
  localparam int MISS_FIRST = 0;
  localparam int MISS_COLLECTORS = 1;
  localparam int MISS_BUFFER_BUSY = 2;
  localparam int MISS_PAGE_CROSS = 3;
  localparam int MISS_PAGE_CARRY = 4;
  localparam int MISS_ILLEGAL = 5;
  localparam int MISS_FETCH_FAULT = 6;
  localparam int MISS_FLUSHED = 7;
  localparam int MISS_PENDING = 8;
  localparam int MISS_REPLACED = 9;
  localparam int MISS_SIGNATURE = 10;
  localparam int MISS_FENCE = 11;
  localparam int MISS_RESET = 12;
  localparam int MISS_LOOKUP_LOST = 13;
  localparam int MISS_CARRY = 14;
  localparam int MISS_NOT_COVERED = 15;
  localparam int MISS_CORRECTION = 16;
  localparam int MISS_WITHDRAWN = 17;
  localparam int MISS_OTHER = 18;
  localparam int MISS_CAUSES = 19;

  // Fates of a block start in the reference contents that are not a miss cause
  localparam int FATE_PRESENT = 100;
  localparam int FATE_BUFFERED = 101;

  // Why a cycle on the cached path gave fewer than eight micro-ops
  localparam int SHORT_SHARED = 0;
  localparam int SHORT_BACKEND = 1;
  localparam int SHORT_PREDECODE = 2;
  localparam int SHORT_OVERRIDE = 3;
  localparam int SHORT_RESET = 4;
  localparam int SHORT_DECODE_NEXT = 5;
  localparam int SHORT_BLOCKS = 6;
  localparam int SHORT_LATE = 7;
  localparam int SHORT_END = 8;
  localparam int SHORT_CAUSES = 9;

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
    bit               illegal;
    int               follows;
    int               final_end;
    bit               resp_seen;
    bit               resp_hit;
    bit               resp_no_fill;
    bit               resp_carry_in;
    bit [PARCELS-1:0] resp_covered;
    bit [PPN_W-1:0]   resp_ppn;
    longint unsigned  resp_cycle;
    int               absent_cause;
  } block_t;

  // Last decode-path delivery of a block start and page, and why it left no fill if that is known
  typedef struct {
    longint unsigned resp_cycle;
    int              cause;
  } decoded_t;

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

  // Cleared for the last cycles of a run, which still follow blocks and commits but add nothing
  // to the lookup, hit and bus rates
  bit measuring = 1'b1;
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

  // Hit rate of committed blocks, and why the others missed
  decoded_t            decoded[bit [VADDR_W+PPN_W-1:0]];
  longint unsigned     committed;
  longint unsigned     committed_cached;
  longint unsigned     committed_events;
  longint unsigned     cached_events;
  longint unsigned     miss_count[MISS_CAUSES];
  longint unsigned     window_committed;
  longint unsigned     window_committed_cached;
  int                  winner_pending;

  // Cycles of the cached path below eight micro-ops, by cause
  longint unsigned     short_count[SHORT_CAUSES];
  longint unsigned     short_cycles;
  bit                  short_pending;
  longint unsigned     short_cycle;

  // Blocks checked against the rules of the cache
  longint unsigned page_cross_blocks;
  longint unsigned page_carry_blocks;
  longint unsigned carry_hits;
  longint unsigned fault_blocks;

  function new(virtual dif_ifu_if vif, dif_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    verbose = $test$plusargs("UC_TRACE");

    // The reference is static, because a new object would draw its seed from the thread and
    // shift the stimulus of every test and program run
    dif_uop_cache_shadow::init(FATE_PRESENT, FATE_BUFFERED, MISS_REPLACED, MISS_SIGNATURE,
                               MISS_FENCE, MISS_RESET, MISS_BUFFER_BUSY);
    winner_pending = -1;
    clear_state();
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= max_messages) $display("ERROR [%0d] uop_cache: %s", vif.cycle, message);
  endfunction

  function void clear_state();
    foreach (blocks[i]) blocks[i] = '{default: 0};
    dif_uop_cache_shadow::reset(vif.cycle);
    winner_pending = int'(RSRC_RESET);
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
      if (short_pending) short_count[SHORT_RESET]++;
      short_pending = 1'b0;
      clear_state();
      return;
    end
    tr = vif.trace;
    events = vif.events;
    head = tr.head;

    // Check the commit events against the blocks that rename took, then follow the cache's fills
    check_commit(events);
    if (tr.redirect_valid) winner_pending = int'(tr.redirect_src);
    if (tr.resp_valid) take_response(tr);
    if (tr.uc_busy_skip && blocks[tr.uc_busy_skip_idx].resp_seen)
      dif_uop_cache_shadow::note(blocks[tr.uc_busy_skip_idx].start,
                                 blocks[tr.uc_busy_skip_idx].resp_ppn, MISS_COLLECTORS, vif.cycle);
    dif_uop_cache_shadow::step(tr, vif.cycle);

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
    if (tr.final_valid) blocks[tr.final_idx].final_end = int'(tr.final_pred.end_offset);
    if (tr.final4_valid) blocks[tr.final4_idx].final_end = int'(tr.final4_pred.end_offset);
    if (tr.redirect_valid) winner(tr);
    watch_port();
    watch_bus();
    if (backend != null && cfg.uc_measure_rate) window(backend.checked);
  endfunction

  // Give the lookup of this cycle to the next block in fetch order. A lookup lost to a fill write
  // gives no event, so the order holds exactly only until a block reaches the bus ahead of the
  // lookups counted since the last winner.
  function void place_lookup();
    lookups += measuring;
    accesses_since_winner++;
    last_access_cycle = vif.cycle;
    last_access_placed = 1'b0;
    if (!lookup_known || !blocks[lookup_next].start_known || blocks[lookup_next].looked_up) begin
      unplaced_lookups += measuring;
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
    hits += measuring;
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
    fresh.follows = winner_pending;
    winner_pending = -1;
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
    dif_uop_cache_shadow::fence(vif.cycle);
  endfunction

  function void watch_bus();
    int count[2];
    int first_slot;
    trace_t tr;
    tr = vif.trace;
    count = '{0, 0};
    first_slot = -1;
    for (int slot = 0; slot < BUS_SLOTS; slot++) begin
      uop_t uop;
      int path;
      if (!vif.uop_valid[slot]) continue;
      if (first_slot < 0 && vif.uop_ready) first_slot = slot;
      uop = vif.uop[slot];
      if (!blocks[uop.ftq_idx].on_bus) first_uop(uop, blocks[uop.ftq_idx]);
      path = tr.bus_cached[slot] ? PATH_CACHE : PATH_DECODE;
      if (vif.uop_ready) begin
        count[path]++;
        note_uop(uop, tr.bus_cached[slot]);
      end
    end
    if (!measuring) return;
    if (first_slot >= 0) resolve_short(first_slot);
    if (count[PATH_CACHE] > 0 && count[PATH_CACHE] < BUS_SLOTS) begin
      short_cycles++;
      if (count[PATH_DECODE] > 0) begin
        short_count[SHORT_SHARED]++;
      end else begin
        short_pending = 1'b1;
        short_cycle = vif.cycle;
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
    if (uop.exc_valid && uop.exc_cause == EXC_ILLEGAL) b.illegal = 1'b1;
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
      note_decode(b, page_carry);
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

  // A commit is a correct-path block, counted once. uop_cache_committed must pulse with
  // block_committed exactly when rename took the block's micro-ops from the micro-op cache.
  function void check_commit(perf_events_t events);
    bit [FTQ_IDX_W-1:0] idx;
    bit cached;
    committed_events += events.block_committed;
    cached_events += events.uop_cache_committed;
    if (events.block_committed != vif.commit_valid)
      fail($sformatf("block_committed %0d with commit_valid %0d", events.block_committed,
                     vif.commit_valid));
    if (!vif.commit_valid) begin
      if (events.uop_cache_committed) fail("uop_cache_committed without a commit");
      return;
    end
    idx = vif.commit.ftq_idx;
    cached = from_cache(idx);
    if (events.uop_cache_committed != cached)
      fail($sformatf("uop_cache_committed %0d on the commit of block %0d at %h, whose micro-ops came from %s",
                     events.uop_cache_committed, idx, blocks[idx].start,
                     cached ? "the micro-op cache" : "decode"));
    committed++;
    committed_cached += cached;
    if (window_open && !window_closed) begin
      window_committed++;
      window_committed_cached += cached;
    end
    if (!cached) begin
      int cause;
      cause = miss_cause(idx);
      miss_count[cause]++;
      if (cause == MISS_OTHER && miss_count[cause] <= 5)
        $display("uop_cache: block %0d at %h missed for no cause found, response in %0d, hit %0d, follows %0d, carry-in %0d, lines in the reference to end %0d",
                 idx, blocks[idx].start, blocks[idx].resp_cycle, blocks[idx].resp_hit,
                 blocks[idx].follows, blocks[idx].carried_in,
                 dif_uop_cache_shadow::end_of(blocks[idx].start, blocks[idx].resp_ppn));
    end
  endfunction

  // Keep a block's lookup result as delivery takes it, and what the reference contents say
  function void take_response(trace_t tr);
    block_t b;
    b = blocks[tr.resp_idx];
    b.resp_seen = 1'b1;
    b.resp_hit = tr.resp_uc_hit;
    b.resp_no_fill = tr.resp_no_fill;
    b.resp_carry_in = tr.resp_uc_carry_in;
    b.resp_covered = tr.resp_uc_covered;
    b.resp_ppn = tr.resp_ppn;
    b.resp_cycle = vif.cycle;
    b.absent_cause = absent_cause(b, tr);
    blocks[tr.resp_idx] = b;
  endfunction

  // Why the cache held no line for a block that missed, from the reference contents and the last
  // decode of its start
  function int absent_cause(block_t b, trace_t tr);
    dif_uop_cache_shadow::record_t record;
    bit [VADDR_W+PPN_W-1:0] block_key;
    int line_end;
    block_key = dif_uop_cache_shadow::key(b.start, tr.resp_ppn);
    line_end = dif_uop_cache_shadow::end_of(b.start, tr.resp_ppn);
    if (line_end >= 0) begin
      if (tr.resp_fault_lo || (tr.resp_fault_hi && line_end >= int'(tr.resp_split)))
        return MISS_WITHDRAWN;

      // The lookup read the arrays in F1, a cycle before its event and at the latest a cycle
      // before the response, and a block can wait in F2 while the fill writes
      record = dif_uop_cache_shadow::record_of(b.start, tr.resp_ppn);
      if (record.fate == FATE_PRESENT &&
          record.cycle + 1 >= (b.looked_up ? b.lookup_cycle : b.resp_cycle))
        return MISS_PENDING;

      // The first block after a back-end redirect or reset may not hit a carry-in line
      if (dif_uop_cache_shadow::carry_of(b.start, tr.resp_ppn) &&
          b.follows inside {int'(RSRC_BACKEND), int'(RSRC_RESET)})
        return MISS_CARRY;
      return MISS_OTHER;
    end
    if (!dif_uop_cache_shadow::has_record(b.start, tr.resp_ppn)) begin
      if (decoded.exists(block_key)) return decoded[block_key].cause;
      return MISS_FIRST;
    end
    record = dif_uop_cache_shadow::record_of(b.start, tr.resp_ppn);
    if (decoded.exists(block_key) && record.cycle < decoded[block_key].resp_cycle)
      return decoded[block_key].cause;
    if (record.fate == FATE_BUFFERED) return MISS_PENDING;
    if (record.fate == FATE_PRESENT) return MISS_OTHER;
    return record.fate;
  endfunction

  // Exactly one cause for a committed block that came through decode
  function int miss_cause(bit [FTQ_IDX_W-1:0] idx);
    block_t b;
    b = blocks[idx];
    if (!b.resp_seen || !b.start_known) return MISS_OTHER;
    if (b.resp_no_fill)
      return dif_uop_cache_shadow::never_cached(b.start, 1'b0) ? MISS_PAGE_CROSS : MISS_LOOKUP_LOST;
    if (b.resp_hit) begin
      if (b.illegal) return MISS_ILLEGAL;
      if (b.resp_carry_in != b.carried_in) return MISS_CARRY;
      if (!b.resp_covered[b.final_end]) return MISS_NOT_COVERED;
      return MISS_CORRECTION;
    end
    if (b.absent_cause == MISS_WITHDRAWN) return MISS_WITHDRAWN;
    if (b.fault) return MISS_FETCH_FAULT;
    return b.absent_cause;
  endfunction

  // What the decode of a block leaves behind when no fill follows it
  function void note_decode(block_t b, bit page_carry);
    int cause;
    if (!b.resp_seen) return;
    cause = MISS_FLUSHED;
    if (b.resp_no_fill)
      cause = dif_uop_cache_shadow::never_cached(b.start, 1'b0) ? MISS_PAGE_CROSS :
                                                                  MISS_LOOKUP_LOST;
    else if (page_carry) cause = MISS_PAGE_CARRY;
    else if (b.fault) cause = MISS_FETCH_FAULT;
    else if (b.illegal) cause = MISS_ILLEGAL;
    decoded[dif_uop_cache_shadow::key(b.start, b.resp_ppn)] = '{b.resp_cycle, cause};
  endfunction

  // A cycle of the cached path below eight micro-ops waits for the next delivery to learn its cause
  function void resolve_short(int first_slot);
    uop_t uop;
    block_t next;
    if (!short_pending) return;
    short_pending = 1'b0;
    uop = vif.uop[first_slot];
    next = blocks[uop.ftq_idx];
    if (next.follows == int'(RSRC_BACKEND)) short_count[SHORT_BACKEND]++;
    else if (next.follows == int'(RSRC_PREDECODE)) short_count[SHORT_PREDECODE]++;
    else if (next.follows == int'(RSRC_RESET)) short_count[SHORT_RESET]++;
    else if (next.follows >= 0) short_count[SHORT_OVERRIDE]++;
    else if (!vif.trace.bus_cached[first_slot]) short_count[SHORT_DECODE_NEXT]++;
    else if (vif.cycle == short_cycle + 1) short_count[SHORT_BLOCKS]++;
    else short_count[SHORT_LATE]++;
  endfunction

  static function string miss_name(int cause);
    case (cause)
      MISS_FIRST: return "never filled: first decode of the block";
      MISS_COLLECTORS: return "never filled: both collectors busy";
      MISS_BUFFER_BUSY: return "never filled: fill buffer busy";
      MISS_PAGE_CROSS: return "never filled: page crossing";
      MISS_PAGE_CARRY: return "never filled: carry-in at a page start";
      MISS_ILLEGAL: return "never filled: illegal instruction";
      MISS_FETCH_FAULT: return "never filled: fetch fault";
      MISS_FLUSHED: return "never filled: flushed before its fill";
      MISS_PENDING: return "never filled: fill not yet written";
      MISS_REPLACED: return "filled and lost: replacement";
      MISS_SIGNATURE: return "filled and lost: signature clear";
      MISS_FENCE: return "filled and lost: fence";
      MISS_RESET: return "filled and lost: reset";
      MISS_LOOKUP_LOST: return "lookup lost to a fill write";
      MISS_CARRY: return "hit not used: carry-in";
      MISS_NOT_COVERED: return "hit not used: end not covered";
      MISS_CORRECTION: return "hit not used: correction";
      MISS_WITHDRAWN: return "withdrawn";
      default: return "other";
    endcase
  endfunction

  static function string short_name(int cause);
    case (cause)
      SHORT_SHARED: return "shared with decode";
      SHORT_BACKEND: return "next block after a back-end redirect";
      SHORT_PREDECODE: return "next block after a predecode redirect";
      SHORT_OVERRIDE: return "next block after an override";
      SHORT_RESET: return "next block after reset";
      SHORT_DECODE_NEXT: return "next block from decode";
      SHORT_BLOCKS: return "blocks below eight, one a cycle";
      SHORT_LATE: return "next cached block late";
      default: return "end of the run";
    endcase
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
    $display("stats: micro-op cache hit rate %0.1f%% of %0d committed blocks, %0d from the micro-op cache (uop_cache_committed over block_committed, target 85%% on loop kernels)",
             committed_events == 0 ? 0.0 : 100.0 * cached_events / committed_events,
             committed_events, cached_events);
    $display("stats: micro-op cache %0d lookups, %0d tag hits (%0.1f%%), %0d not placed in fetch order",
             lookups, hits, lookups == 0 ? 0.0 : 100.0 * hits / lookups, unplaced_lookups);
    print_causes();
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

  // Committed blocks that missed and cycles of the cached path below eight, by cause
  function void print_causes();
    longint unsigned total;
    if (short_pending) short_count[SHORT_END]++;
    short_pending = 1'b0;
    total = 0;
    foreach (miss_count[cause]) total += miss_count[cause];
    $display("uc_miss: %0d committed blocks not from the micro-op cache, by cause", total);
    for (int cause = 0; cause < MISS_CAUSES; cause++)
      $display("uc_miss: %-42s %0d", miss_name(cause), miss_count[cause]);
    total = 0;
    foreach (short_count[cause]) total += short_count[cause];
    $display("uc_short: %0d cycles of the cached path below eight micro-ops, by cause", total);
    for (int cause = 0; cause < SHORT_CAUSES; cause++)
      $display("uc_short: %-42s %0d", short_name(cause), short_count[cause]);
  endfunction

  // Checks at the end of a test
  function void report();
    longint unsigned miss_total;
    longint unsigned short_total;
    miss_total = 0;
    foreach (miss_count[cause]) miss_total += miss_count[cause];
    short_total = 0;
    foreach (short_count[cause]) short_total += short_count[cause];
    if (short_pending) short_total++;
    if (committed != committed_events || committed_cached != cached_events)
      fail($sformatf("%0d commits with %0d from the micro-op cache seen, events give %0d and %0d",
                     committed, committed_cached, committed_events, cached_events));
    if (miss_total != committed_events - cached_events)
      fail($sformatf("miss causes add up to %0d, the events give %0d misses", miss_total,
                     committed_events - cached_events));
    if (short_total != short_cycles)
      fail($sformatf("causes of short cycles add up to %0d of %0d", short_total, short_cycles));
    if (dif_uop_cache_shadow::errors > 0)
      fail($sformatf("%0d fill writes with no fill in the reference buffer",
                     dif_uop_cache_shadow::errors));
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
      hit_rate = window_committed == 0 ? 0.0 :
                 100.0 * window_committed_cached / window_committed;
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
