// Micro-op queue testbench from the delivery chapter

module uopq_spec_tb;
  import dif_pkg::*;

  localparam int REPORT_LIMIT = 12;
  localparam int PROGRESS_STEP = 5_000;
  localparam int RATE_WARMUP = 600;
  localparam int RATE_WINDOW = 1200;
  localparam int LIVE_LIMIT = 56;
  localparam int FOLLOW_CYCLES = 20_000;

  // Queue depth behind the bus register, the fullest queue that decode may write, and the largest
  // deficit of a cached loop that must keep the bus full
  localparam int QUEUE_ENTRIES = 80;
  localparam int DECODE_READY_MAX = 74;
  localparam int DEFICIT_BOUND = 65;

  typedef struct packed {
    uop_t uop;
    logic cached;
  } item_t;

  // Rename readiness and traffic of one spell
  typedef enum int {
    SPELL_READY,
    SPELL_MOSTLY_READY,
    SPELL_SPARSE,
    SPELL_STALL
  } spell_e;

  class queue_block;
    int unsigned idx;
    bit          cached;
    int unsigned count;
    uop_t        uops  [$];
    int unsigned sent;
  endclass

  logic                                           clk;
  logic                                           rst_n;
  flush_t                                         flush;
  logic                 [        FTQ_IDX_W-1:0]   ftq_head;
  logic                 [     DECODE_WIDTH-1:0]   dec_valid;
  uop_t                 [     DECODE_WIDTH-1:0]   dec_uops;
  logic                                           dec_ready;
  logic                                           hit_valid;
  logic                                           hit_drop;
  logic                 [    UOPQ_IN_LANES-1:0]   hit_mask;
  uop_t                 [    UOPQ_IN_LANES-1:0]   hit_uops;
  logic                 [       UC_COUNT_W-1:0]   hit_count;
  logic                                           hit_ready;
  logic                 [        BUS_SLOTS-1:0]   uop_valid;
  uop_t                 [        BUS_SLOTS-1:0]   uops;
  logic                                           uop_ready;
  logic                 [        BUS_SLOTS-1:0]   uop_cached;

  dif_uop_queue dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .ftq_head_i  (ftq_head),
      .dec_valid_i (dec_valid),
      .dec_uops_i  (dec_uops),
      .dec_ready_o (dec_ready),
      .hit_valid_i (hit_valid),
      .hit_drop_i  (hit_drop),
      .hit_mask_i  (hit_mask),
      .hit_uops_i  (hit_uops),
      .hit_count_i (hit_count),
      .hit_ready_o (hit_ready),
      .uop_valid_o (uop_valid),
      .uop_o       (uops),
      .uop_ready_i (uop_ready),
      .uop_cached_o(uop_cached)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Bus register and queue
  item_t       bus_q      [$];
  item_t       queue_q    [$];

  // Blocks still to be offered, in FTQ order
  queue_block  pending    [$];
  int unsigned next_idx;
  int unsigned head;
  longint unsigned serial;

  bit   [63:0] rng_state;
  string       test;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned taken_uops;
  int unsigned bus_uops;
  bit          hit_taken;

  // Cover counts
  int unsigned cover_bypass;
  int unsigned cover_bypass_stalled;
  int unsigned cover_hit_wait;
  int unsigned cover_decode_wait;
  int unsigned cover_queue_full;
  int unsigned cover_mixed_group;
  int unsigned cover_three_blocks;
  int unsigned cover_withdraw;
  int unsigned cover_flush_bus;
  int unsigned cover_hit_drop;
  int unsigned cover_hit_cut;
  int unsigned cover_reset_traffic;
  int unsigned cover_first_access;
  int unsigned cover_reset_hit;
  int unsigned cover_first_hit;
  int unsigned cover_rate_runs;
  int unsigned cover_flush_group_part;
  int unsigned cover_flush_block_part;
  int unsigned cover_flush_input_older;
  int unsigned cover_flush_all_input;
  int unsigned cover_refill_input;
  int unsigned cover_filling_run;
  int unsigned cover_input_after_flush;
  int unsigned cover_full_refused;
  int unsigned cover_flush_holes;

  // Input taken at the last edge, by pc, for the cases of the cycle after it
  bit          last_input [longint unsigned];
  int unsigned last_input_blocks [$];
  int unsigned last_input_size;
  bit          last_input_cached;
  bit          last_input_holes;
  bit          last_input_filling;
  bit          last_flush;

  // Stimulus knobs of the current spell
  spell_e      spell;
  int unsigned spell_left;
  int unsigned cached_percent;
  int unsigned flush_percent;
  int unsigned decode_percent;
  int unsigned hole_percent;
  int unsigned follow_percent;
  bit          rate_mode;
  bit          first_after_reset;
  bit          in_reset;
  int unsigned resets_applied;

  // Draw from a splitmix64 stream, so both simulators see the same traffic
  `include "bench_random.svh"

  function automatic uop_t random_uop();
    logic [$bits(uop_t)-1:0] bits;
    bits = '0;
    for (int chunk = 0; chunk < ($bits(uop_t) + 63) / 64; chunk++) bits = {bits, rng_next()};
    return uop_t'(bits);
  endfunction

  function automatic int unsigned age(int unsigned idx);
    return int'(ftq_age(FTQ_IDX_W'(idx), FTQ_IDX_W'(head)));
  endfunction

  function automatic int unsigned step_idx(int unsigned idx, int unsigned steps);
    return (idx + steps) % FTQ_ENTRIES;
  endfunction

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR uopq: seed %0d cycle %0d %s", seed, cycle, what);
  endfunction

  // Build a block with a unique pc per micro-op, so a misplaced one shows
  function automatic queue_block new_block(bit cached, int unsigned count, int unsigned delivered);
    queue_block block;
    block = new();
    block.idx = next_idx;
    block.cached = cached;
    block.count = count;
    block.sent = 0;
    for (int unsigned lane = 0; lane < delivered; lane++) begin
      uop_t value;
      value = random_uop();
      value.pc = VADDR_W'(serial);
      value.ftq_idx = FTQ_IDX_W'(block.idx);
      value.offset = OFFSET_W'(lane);
      value.block_last = (lane == delivered - 1);
      serial++;
      block.uops.push_back(value);
    end
    next_idx = step_idx(next_idx, 1);
    return block;
  endfunction

  // Find the oldest block in flight
  function automatic int oldest_live();
    if (bus_q.size() > 0) return int'(bus_q[0].uop.ftq_idx);
    if (queue_q.size() > 0) return int'(queue_q[0].uop.ftq_idx);
    if (pending.size() > 0) return int'(pending[0].idx);
    return -1;
  endfunction

  // Add random blocks while the FTQ window has room
  function automatic void top_up();
    while (pending.size() < 6 && age(next_idx) < LIVE_LIMIT) begin
      bit cached;
      int unsigned count;
      int unsigned delivered;
      cached = chance(cached_percent);
      if (cached) begin
        count = 1 + below(16);
        delivered = chance(70) ? count : 1 + below(count);
      end else begin
        count = 1 + below(chance(30) ? 16 : 6);
        delivered = count;
      end
      pending.push_back(new_block(cached, count, delivered));
    end
  endfunction

  // Start a spell of rename readiness and traffic
  function automatic void new_spell();
    spell = spell_e'(below(4));
    spell_left = 20 + below(200);
    if (spell == SPELL_STALL) spell_left = 10 + below(50);
    cached_percent = below(5) == 0 ? 100 : (below(4) == 0 ? 0 : 20 + below(60));
    flush_percent = chance(30) ? 0 : 1 + below(6);
    decode_percent = 50 + below(51);
  endfunction

  function automatic bit rename_ready();
    case (spell)
      SPELL_READY: return 1'b1;
      SPELL_MOSTLY_READY: return chance(80);
      SPELL_SPARSE: return chance(25);
      default: return 1'b0;
    endcase
  endfunction

  // Find the group on the bus in this cycle
  function automatic void visible_group(output item_t group[$], output bit bypass);
    group = {};
    bypass = 1'b0;
    if (bus_q.size() > 0) begin
      group = bus_q;
    end else if (queue_q.size() == 0 && hit_valid && !hit_drop && hit_ready_model()) begin
      bypass = 1'b1;
      for (int lane = 0; lane < UOPQ_IN_LANES && group.size() < BUS_SLOTS; lane++)
        if (hit_mask[lane]) group.push_back('{uop: hit_uops[lane], cached: 1'b1});
    end
  endfunction

  function automatic bit dec_ready_model();
    return queue_q.size() <= DECODE_READY_MAX;
  endfunction

  // Take no cached block in reset or in the first cycle after it
  function automatic bit hit_ready_model();
    if (in_reset || first_after_reset) return 1'b0;
    return queue_q.size() + int'(hit_count) <= QUEUE_ENTRIES;
  endfunction

  // Find an invalid lane between two valid ones
  function automatic bit has_holes(logic [DECODE_WIDTH-1:0] mask);
    if (mask == '0) return 1'b0;
    while (!mask[0]) mask = mask >> 1;
    return (mask & (mask + 1'b1)) != '0;
  endfunction

  function automatic bit flush_drops(int unsigned idx);
    if (!flush.valid) return 1'b0;
    if (flush.all) return 1'b1;
    return age(idx) > age(flush.ftq_idx);
  endfunction

  // Compare the bus and the readies with the reference
  function automatic void check_outputs(bit out_of_reset);
    item_t group[$];
    bit bypass;
    logic [BUS_SLOTS-1:0] expected_valid;
    if (!out_of_reset) begin
      checks++;
      if (uop_valid !== '0) report($sformatf("bus valid %b in reset", uop_valid));
      if (hit_valid) begin
        checks++;
        cover_reset_hit++;
        if (hit_ready !== 1'b0) report($sformatf("hit ready %0d in reset", hit_ready));
      end
      return;
    end
    visible_group(group, bypass);
    expected_valid = '0;
    foreach (group[slot]) expected_valid[slot] = 1'b1;
    checks++;
    if (uop_valid !== expected_valid) begin
      report($sformatf("bus valid expected %b seen %b (bus register %0d, queue %0d, straight %0d)",
                       expected_valid, uop_valid, bus_q.size(), queue_q.size(), bypass));
    end else begin
      foreach (group[slot]) begin
        checks++;
        if (uops[slot] !== group[slot].uop)
          report($sformatf("slot %0d expected pc %0h ftq %0d seen pc %0h ftq %0d%s", slot,
                           group[slot].uop.pc, group[slot].uop.ftq_idx, uops[slot].pc,
                           uops[slot].ftq_idx,
                           uops[slot].pc == group[slot].uop.pc ? " (other fields differ)" : ""));
        if (uop_cached[slot] !== group[slot].cached)
          report($sformatf("slot %0d cached expected %0d seen %0d", slot, group[slot].cached,
                           uop_cached[slot]));
      end
    end
    checks++;
    if (dec_ready !== dec_ready_model())
      report($sformatf("decode ready expected %0d seen %0d with %0d queued", dec_ready_model(),
                       dec_ready, queue_q.size()));
    if (hit_valid) begin
      checks++;
      if (hit_ready !== hit_ready_model())
        report($sformatf("hit ready expected %0d seen %0d with %0d queued and count %0d",
                         hit_ready_model(), hit_ready, queue_q.size(), hit_count));
    end

    // Count the cases of the cover table
    if (bypass) begin
      cover_bypass++;
      if (!uop_ready) cover_bypass_stalled++;
    end
    if (hit_valid && !hit_drop && !hit_ready_model()) cover_hit_wait++;
    if (!dec_ready_model()) cover_decode_wait++;
    if (queue_q.size() == QUEUE_ENTRIES) cover_queue_full++;
    if (last_input_size > 0) begin
      if (hit_valid && !hit_drop && queue_q.size() + int'(hit_count) == QUEUE_ENTRIES + 1)
        cover_full_refused++;
      else if (!hit_valid && pending.size() > 0 && !pending[0].cached &&
               queue_q.size() == DECODE_READY_MAX + 1)
        cover_full_refused++;
    end
    if (group.size() > 0) begin
      int unsigned blocks;
      bit has_cached;
      bit has_decoded;
      blocks = 1;
      has_cached = 1'b0;
      has_decoded = 1'b0;
      foreach (group[slot]) begin
        if (slot > 0 && group[slot].uop.ftq_idx != group[slot-1].uop.ftq_idx) blocks++;
        if (group[slot].cached) has_cached = 1'b1;
        else has_decoded = 1'b1;
      end
      if (has_cached && has_decoded) cover_mixed_group++;
      if (blocks >= 3) cover_three_blocks++;
    end
  endfunction

  // Follow one clock edge in the reference
  function automatic void step_model();
    item_t incoming[$];
    item_t group[$];
    item_t ordered[$];
    bit bypass;
    bit taken;
    bit refilled;
    bit filling;
    int unsigned last_held;
    int unsigned last_dropped;

    visible_group(group, bypass);
    taken = uop_ready && group.size() > 0;
    if (taken) taken_uops += group.size();

    // Gather the input that the queue takes
    hit_taken = hit_valid && !hit_drop && hit_ready_model();
    if (hit_taken) begin
      for (int lane = 0; lane < UOPQ_IN_LANES; lane++)
        if (hit_mask[lane]) incoming.push_back('{uop: hit_uops[lane], cached: 1'b1});
    end
    for (int lane = 0; lane < DECODE_WIDTH; lane++)
      if (dec_valid[lane] && !flush_drops(dec_uops[lane].ftq_idx))
        incoming.push_back('{uop: dec_uops[lane], cached: 1'b0});

    // Refill the bus register first from the queue, then from the input
    refilled = !(bus_q.size() > 0 && !taken);
    filling = !refilled && incoming.size() > 0;
    if (!refilled) begin
      foreach (incoming[index]) queue_q.push_back(incoming[index]);
    end else begin
      ordered = queue_q;
      foreach (incoming[index]) ordered.push_back(incoming[index]);
      if (bypass && taken) repeat (group.size()) void'(ordered.pop_front());
      bus_q = {};
      queue_q = {};
      foreach (ordered[index])
        if (bus_q.size() < BUS_SLOTS) bus_q.push_back(ordered[index]);
        else queue_q.push_back(ordered[index]);
    end

    // Count what the flush takes from the input of the last edge
    last_held = 0;
    last_dropped = 0;
    foreach (bus_q[index])
      if (last_input.exists(bus_q[index].uop.pc)) begin
        last_held++;
        if (flush_drops(bus_q[index].uop.ftq_idx)) last_dropped++;
      end
    foreach (queue_q[index])
      if (last_input.exists(queue_q[index].uop.pc)) begin
        last_held++;
        if (flush_drops(queue_q[index].uop.ftq_idx)) last_dropped++;
      end

    // Apply the flush to both
    if (flush.valid) begin
      int unsigned earlier;
      earlier = bus_q.size();
      if (flush.all && earlier > 0 && !taken) cover_withdraw++;
      for (int index = bus_q.size() - 1; index >= 0; index--)
        if (flush_drops(bus_q[index].uop.ftq_idx)) bus_q.delete(index);
      for (int index = queue_q.size() - 1; index >= 0; index--)
        if (flush_drops(queue_q[index].uop.ftq_idx)) queue_q.delete(index);
      if (!flush.all && bus_q.size() > 0 && bus_q.size() < earlier) cover_flush_bus++;
    end

    // Count the cases of the cycle after an input
    if (flush.valid && last_dropped > 0) begin
      if (last_dropped < last_input_size) begin
        if (!last_input_cached) cover_flush_group_part++;
        else if (last_input_size > BUS_SLOTS) cover_flush_block_part++;
      end
      if (flush.all) cover_flush_all_input++;
      else if (last_dropped == last_input_size && queue_q.size() > 0) cover_flush_input_older++;
      if (last_input_holes) cover_flush_holes++;
    end
    if (refilled) begin
      foreach (bus_q[index])
        if (last_input.exists(bus_q[index].uop.pc)) begin
          cover_refill_input++;
          break;
        end
    end
    if (filling && last_input_filling) cover_filling_run++;
    if (last_flush && incoming.size() > 0) cover_input_after_flush++;

    // Keep this edge's input for the next one
    last_input.delete();
    last_input_blocks = {};
    foreach (incoming[index]) begin
      last_input[incoming[index].uop.pc] = 1'b1;
      if (index == 0 || incoming[index].uop.ftq_idx != incoming[index-1].uop.ftq_idx)
        last_input_blocks.push_back(incoming[index].uop.ftq_idx);
    end
    last_input_size = incoming.size();
    last_input_cached = hit_taken;
    last_input_holes = !hit_taken && has_holes(dec_valid);
    last_input_filling = filling;
    last_flush = flush.valid;
  endfunction

  // Drop what the flush removes from the blocks still to be offered
  function automatic void flush_pending();
    if (!flush.valid) return;
    for (int index = pending.size() - 1; index >= 0; index--)
      if (flush_drops(pending[index].idx)) pending.delete(index);
    next_idx = step_idx(flush.ftq_idx, 1);
    if (pending.size() > 0) next_idx = step_idx(pending[$].idx, 1);
  endfunction

  // Flush the input of the last edge in part, in whole behind older micro-ops, or with all
  function automatic void draw_follow_flush();
    int unsigned choice;
    int unsigned first;
    first = last_input_blocks[0];
    choice = below(100);
    flush.valid = 1'b1;
    if (choice < 40 && last_input_blocks.size() > 1) begin
      flush.ftq_idx = FTQ_IDX_W'(last_input_blocks[below(last_input_blocks.size() - 1)]);
    end else if (choice < 75 && age(first) > 0) begin
      flush.ftq_idx = FTQ_IDX_W'(step_idx(first, FTQ_ENTRIES - 1));
    end else begin
      flush.all = 1'b1;
      flush.ftq_idx = FTQ_IDX_W'(first);
    end
  endfunction

  // Pick a flush among the blocks in flight
  function automatic void draw_flush();
    int unsigned candidates[$];
    flush = '0;
    if (!rate_mode && follow_percent > 0 && last_input_size > 0 && chance(follow_percent)) begin
      draw_follow_flush();
      return;
    end
    if (rate_mode || !chance(flush_percent)) return;
    foreach (bus_q[index]) candidates.push_back(bus_q[index].uop.ftq_idx);
    foreach (queue_q[index]) candidates.push_back(queue_q[index].uop.ftq_idx);
    foreach (pending[index]) candidates.push_back(pending[index].idx);
    candidates.push_back(head);
    flush.valid = 1'b1;
    flush.all = chance(40);
    flush.ftq_idx = FTQ_IDX_W'(candidates[below(candidates.size())]);
  endfunction

  // Offer the oldest block that is still to be sent
  function automatic void drive_inputs();
    dec_valid = '0;
    hit_valid = 1'b0;
    hit_drop = 1'b0;
    hit_mask = '0;
    hit_count = '0;
    for (int lane = 0; lane < DECODE_WIDTH; lane++) dec_uops[lane] = random_uop();
    for (int lane = 0; lane < UOPQ_IN_LANES; lane++) hit_uops[lane] = random_uop();
    if (pending.size() == 0) return;
    if (pending[0].cached) begin
      if (!first_after_reset && !rate_mode && !chance(85)) return;
      hit_valid = 1'b1;
      hit_count = UC_COUNT_W'(pending[0].count);
      foreach (pending[0].uops[lane]) begin
        hit_mask[lane] = 1'b1;
        hit_uops[lane] = pending[0].uops[lane];
      end
      hit_drop = flush_drops(pending[0].idx);
      if (hit_drop) cover_hit_drop++;
      if (pending[0].uops.size() < pending[0].count) cover_hit_cut++;
    end else if (dec_ready_model() && (rate_mode || first_after_reset || chance(decode_percent))) begin
      int unsigned lanes;
      int unsigned lane;
      lanes = rate_mode ? DECODE_WIDTH : 1 + below(DECODE_WIDTH);
      lane = 0;
      foreach (pending[index]) begin
        if (pending[index].cached || lane == lanes) break;
        for (int unsigned uop = pending[index].sent; uop < pending[index].uops.size() && lane < lanes;
             uop++) begin
          dec_valid[lane] = 1'b1;
          dec_uops[lane] = pending[index].uops[uop];
          lane++;
        end
      end

      // Spread a short group over the lanes, as decode leaves lanes empty behind an illegal
      // instruction
      if (hole_percent > 0 && lane < DECODE_WIDTH && chance(hole_percent)) begin
        uop_t group[$];
        logic [DECODE_WIDTH-1:0] mask;
        for (int unsigned slot = 0; slot < lane; slot++) group.push_back(dec_uops[slot]);
        mask = '0;
        while ($countones(mask) < lane) mask[below(DECODE_WIDTH)] = 1'b1;
        dec_valid = mask;
        for (int slot = 0; slot < DECODE_WIDTH; slot++)
          dec_uops[slot] = mask[slot] ? group.pop_front() : random_uop();
      end
    end
  endfunction

  // Retire from the pending list what the edge has taken
  function automatic void consume_inputs();
    int unsigned lanes;
    if (hit_valid && (hit_drop || hit_taken)) void'(pending.pop_front());
    lanes = $countones(dec_valid);
    while (lanes > 0) begin
      int unsigned left;
      left = pending[0].uops.size() - pending[0].sent;
      if (lanes >= left) begin
        lanes -= left;
        void'(pending.pop_front());
      end else begin
        pending[0].sent += lanes;
        lanes = 0;
      end
    end
  endfunction

  // Move the FTQ head up to the oldest block still in flight
  function automatic void advance_head();
    int oldest;
    oldest = oldest_live();
    if (oldest < 0) begin
      if (age(next_idx) > 0 && chance(60)) head = step_idx(head, 1);
    end else if (age(oldest) > 0 && chance(60)) begin
      head = step_idx(head, 1 + below(age(oldest)));
    end
  endfunction

  function automatic void clear_reference();
    bus_q = {};
    queue_q = {};
    pending = {};
    last_input.delete();
    last_input_blocks = {};
    last_input_size = 0;
    last_input_cached = 1'b0;
    last_input_holes = 1'b0;
    last_input_filling = 1'b0;
    last_flush = 1'b0;
  endfunction

  // Drive, check and follow one cycle
  task automatic run_cycle(bit out_of_reset);
    @(negedge clk);
    if (out_of_reset) begin
      advance_head();
      if (!rate_mode) top_up();
      draw_flush();
      drive_inputs();
    end else begin
      flush = '0;
      drive_inputs();
    end
    ftq_head = FTQ_IDX_W'(head);
    uop_ready = rate_mode ? 1'b1 : rename_ready();
    #1;
    check_outputs(out_of_reset);
    if (out_of_reset && uop_ready) bus_uops += $countones(uop_valid);
    @(posedge clk);
    cycle++;
    if (out_of_reset) begin
      step_model();
      consume_inputs();
      flush_pending();
    end
  endtask

  // Hold reset with traffic offered, decode groups and cached blocks, and offer a decode group or a
  // cached block in the first cycle after it. The bus stays empty in both, a cached block waits
  // until the second cycle, and a decode group is taken as in any other cycle.
  task automatic apply_reset(int unsigned length);
    int unsigned count;
    int unsigned spell_cached;
    bit cached;
    if (bus_q.size() + queue_q.size() > 0) cover_reset_traffic++;
    @(negedge clk);
    #2 rst_n = 1'b0;
    in_reset = 1'b1;
    clear_reference();
    spell_cached = cached_percent;
    cached_percent = 50;
    top_up();
    repeat (length) run_cycle(1'b0);
    cached_percent = spell_cached;
    #2 rst_n = 1'b1;
    in_reset = 1'b0;
    clear_reference();
    cached = resets_applied % 2 == 1;
    resets_applied++;
    count = 1 + below(cached ? 16 : DECODE_WIDTH);
    pending.push_back(new_block(cached, count, count));
    first_after_reset = 1'b1;
    run_cycle(1'b1);
    if (dec_valid != '0) cover_first_access++;
    if (hit_valid) cover_first_hit++;
    first_after_reset = 1'b0;
  endtask

  // Deficit of a loop: the largest shortfall from eight per block of any run of its blocks,
  // runs across the end of the loop included
  function automatic int loop_deficit(int unsigned sizes[$]);
    int largest;
    largest = 0;
    foreach (sizes[first]) begin
      int run;
      run = 0;
      for (int unsigned length = 0; length < sizes.size(); length++) begin
        run += BUS_SLOTS - int'(sizes[(first + length) % sizes.size()]);
        if (run > largest) largest = run;
      end
    end
    return largest;
  endfunction

  function automatic string sizes_text(int unsigned sizes[$]);
    string text;
    text = "";
    foreach (sizes[index]) text = {text, index == 0 ? "" : " ", $sformatf("%0d", sizes[index])};
    return text;
  endfunction

  // Offer a loop of blocks in order, one block per cycle, and count what rename takes from the
  // queue's bus over the window. A cached loop must keep the bus full when its blocks average
  // eight or more and its deficit is within the bound, and decode groups of six must keep six
  // on it.
  task automatic rate_phase(bit cached, int unsigned sizes[$]);
    int unsigned earlier;
    int unsigned total;
    int unsigned position;
    int unsigned sum;
    int deficit;
    bit required;
    int unsigned expected;
    string kind;
    sum = 0;
    foreach (sizes[index]) sum += sizes[index];
    deficit = loop_deficit(sizes);
    required = !cached || (sum >= BUS_SLOTS * sizes.size() && deficit <= DEFICIT_BOUND);
    expected = (cached ? BUS_SLOTS : DECODE_WIDTH) * RATE_WINDOW;
    apply_reset(2);
    rate_mode = 1'b1;
    total = 0;
    position = 0;
    for (int unsigned index = 0; index < RATE_WARMUP + RATE_WINDOW; index++) begin
      while (pending.size() < 4) begin
        pending.push_back(new_block(cached, sizes[position], sizes[position]));
        position = (position + 1) % sizes.size();
      end
      if (age(next_idx) > LIVE_LIMIT) head = step_idx(next_idx, FTQ_ENTRIES - LIVE_LIMIT);
      earlier = bus_uops;
      run_cycle(1'b1);
      if (index >= RATE_WARMUP) total += bus_uops - earlier;
    end
    rate_mode = 1'b0;
    kind = cached ? "cached" : "decoded";
    $display("uopq: %s blocks of %s, %0.2f per block, deficit %0d, %0d micro-ops in %0d cycles%s",
             kind, sizes_text(sizes), real'(sum) / real'(sizes.size()), deficit, total,
             RATE_WINDOW, required ? $sformatf(", %0d required", expected) : ", beyond the bound");
    if (!required) return;
    if (total != expected)
      report($sformatf("%s blocks of %s gave %0d micro-ops in %0d cycles, expected %0d", kind,
                       sizes_text(sizes), total, RATE_WINDOW, expected));
    else cover_rate_runs++;
  endtask

  function automatic void floor_check(string name, int unsigned count, int unsigned floor);
    $display("cover: %s %0d", name, count);
    if (count < floor) report($sformatf("cover point %s reached %0d times, floor %0d", name, count, floor));
  endfunction

  initial begin
    int unsigned next_reset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "uopq_spec";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
    rng_state = {32'(seed), 32'h7571_0001} ^ 64'h2545_f491_4f6c_dd1d;
    $display("uopq: seed %0d, %0d random cycles", seed, cycles);

    rst_n = 1'b0;
    flush = '0;
    ftq_head = '0;
    dec_valid = '0;
    hit_valid = 1'b0;
    uop_ready = 1'b0;
    head = 0;
    next_idx = 0;
    serial = 1;
    rate_mode = 1'b0;
    first_after_reset = 1'b0;
    in_reset = 1'b0;
    resets_applied = 0;
    hole_percent = 0;
    follow_percent = 0;
    new_spell();

    // Run the loops of the throughput table, then loops at the bound, one with its longest run
    // across the end of the loop, and decode groups of six
    rate_phase(1'b1, '{16, 1});
    rate_phase(1'b1, '{12, 5});
    rate_phase(1'b1, '{8, 8});
    rate_phase(1'b1, '{16, 16, 3, 3});
    rate_phase(1'b1, '{16, 16, 1, 1});
    rate_phase(1'b1, '{16, 16, 16, 1, 1, 1});
    rate_phase(1'b1, '{16, 16, 16, 2, 2, 2, 2});
    rate_phase(1'b1, '{16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1});
    rate_phase(1'b1, '{16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1,
                       1, 1, 1, 1, 1, 1, 1, 1, 1});
    rate_phase(1'b1, '{16, 16, 16, 16, 16, 16, 16, 16, 9, 1, 1, 1, 1, 1, 1, 1, 1, 1, 6});
    rate_phase(1'b1, '{16, 16, 16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1, 1, 6});
    rate_phase(1'b1, '{1, 1, 1, 1, 1, 16, 16, 16, 16, 16, 16, 16, 16, 9, 1, 1, 1, 1, 6});
    rate_phase(1'b1, '{16, 16, 16, 16, 16, 16, 16, 16, 9, 2, 1, 3, 1, 1, 2, 1, 1, 1, 2});
    rate_phase(1'b0, '{6, 6});

    // Run random traffic with a few resets in the middle of it
    apply_reset(1 + below(4));
    next_reset = cycles / 4 + below(cycles / 4);
    for (int unsigned index = 0; index < cycles; index++) begin
      if (spell_left == 0) new_spell();
      spell_left--;
      if (index == next_reset) begin
        apply_reset(1 + below(4));
        next_reset += cycles / 4 + below(cycles / 4);
      end
      run_cycle(1'b1);
      if (index % PROGRESS_STEP == PROGRESS_STEP - 1)
        $display("uopq: cycle %0d, %0d checks, %0d micro-ops taken, %0d errors", cycle, checks,
                 taken_uops, errors);
    end

    // Flush often in the cycle after an input, and spread decode groups over the lanes
    $display("uopq: %0d cycles of flushes that follow the input", FOLLOW_CYCLES);
    hole_percent = 30;
    follow_percent = 20;
    for (int unsigned index = 0; index < FOLLOW_CYCLES; index++) begin
      if (spell_left == 0) new_spell();
      spell_left--;
      run_cycle(1'b1);
      if (index % PROGRESS_STEP == PROGRESS_STEP - 1)
        $display("uopq: cycle %0d, %0d checks, %0d micro-ops taken, %0d errors", cycle, checks,
                 taken_uops, errors);
    end
    hole_percent = 0;
    follow_percent = 0;

    // Require every cover point and a check in every cycle
    floor_check("uq_bus_straight", cover_bypass, 20);
    floor_check("uq_bus_straight_stalled", cover_bypass_stalled, 5);
    floor_check("uq_hit_wait", cover_hit_wait, 20);
    floor_check("uq_decode_wait", cover_decode_wait, 20);
    floor_check("uq_queue_full", cover_queue_full, 5);
    floor_check("uq_mixed_group", cover_mixed_group, 20);
    floor_check("uq_three_blocks", cover_three_blocks, 20);
    floor_check("uq_withdraw", cover_withdraw, 5);
    floor_check("uq_flush_bus_part", cover_flush_bus, 3);
    floor_check("uq_hit_drop", cover_hit_drop, 5);
    floor_check("uq_hit_cut", cover_hit_cut, 20);
    floor_check("uq_reset_traffic", cover_reset_traffic, 2);
    floor_check("uq_first_cycle_access", cover_first_access, 4);
    floor_check("uq_reset_hit_offered", cover_reset_hit, 2);
    floor_check("uq_first_cycle_hit", cover_first_hit, 2);
    floor_check("uq_rate", cover_rate_runs, 13);
    floor_check("uq_flush_group_part", cover_flush_group_part, 33);
    floor_check("uq_flush_block_part", cover_flush_block_part, 66);
    floor_check("uq_flush_input_older", cover_flush_input_older, 220);
    floor_check("uq_flush_all_input", cover_flush_all_input, 300);
    floor_check("uq_refill_input", cover_refill_input, 5400);
    floor_check("uq_filling_run", cover_filling_run, 3400);
    floor_check("uq_input_after_flush", cover_input_after_flush, 1300);
    floor_check("uq_full_refused", cover_full_refused, 230);
    floor_check("uq_flush_holes", cover_flush_holes, 30);
    if (checks < 2 * cycles) report($sformatf("%0d checks, below the floor of %0d", checks, 2 * cycles));
    $display("uopq: %0d checks, %0d micro-ops taken, %0d errors", checks, taken_uops, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d (%0d checks)", test, seed, checks);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d (%0d errors in %0d checks)", test, seed, errors, checks);
      $fatal(1);
    end
  end

endmodule
