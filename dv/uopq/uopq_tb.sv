// Micro-op queue unit testbench

`include "dif_assert.svh"

module uopq_tb;
  import dif_pkg::*;

  localparam int CYCLES = 40_000;
  localparam int PROGRESS_STEP = 10_000;
  localparam int REPORT_LIMIT = 20;
  localparam int DRAIN_LIMIT = 200;
  localparam int MIX_WARMUP = 600;
  localparam int MIX_CYCLES = 1200;
  localparam int DEFICIT_BOUND = 65;
  localparam int RANDOM_LOOPS = 6;
  localparam int RESET_STEP = 10_000;

  logic                             clk;
  logic                             rst_n;
  flush_t                           flush;
  logic         [    FTQ_IDX_W-1:0] head;
  logic         [ DECODE_WIDTH-1:0] dec_valid;
  uop_t         [ DECODE_WIDTH-1:0] dec_uops;
  logic                             dec_ready;
  logic                             hit_valid;
  logic                             hit_drop;
  logic         [UOPQ_IN_LANES-1:0] hit_mask;
  uop_t         [UOPQ_IN_LANES-1:0] hit_uops;
  logic         [   UC_COUNT_W-1:0] hit_count;
  logic                             hit_ready;
  logic         [    BUS_SLOTS-1:0] uop_valid;
  uop_t         [    BUS_SLOTS-1:0] uop;
  logic                             uop_ready;
  logic         [    BUS_SLOTS-1:0] uop_cached;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dif_uop_queue dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .ftq_head_i  (head),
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
      .uop_o       (uop),
      .uop_ready_i (uop_ready),
      .uop_cached_o(uop_cached)
  );

  // One micro-op as the reference expects it
  typedef struct {
    int unsigned         serial;
    logic [FTQ_IDX_W-1:0] idx;
    bit                  cached;
  } expected_t;

  // A block still being sent, and the blocks in flight oldest first
  typedef struct {
    logic [FTQ_IDX_W-1:0] idx;
    int                   size;
    int                   sent;
    bit                   cached;
  } block_t;

  expected_t              model[$];
  logic [FTQ_IDX_W-1:0]   flight[$];
  block_t                 current;
  bit                     current_valid;
  logic [FTQ_IDX_W-1:0]   next_idx;
  int unsigned            next_serial;
  int unsigned            seed;
  int unsigned            errors;
  int unsigned            checked;
  int unsigned            direct_groups;
  int unsigned            cached_uops;
  int unsigned            flushes;
  int unsigned            holes;
  int unsigned            stalls;
  int unsigned            offered_drops;
  int                     ready_percent;
  int                     hit_percent;
  bit                     mix_mode;
  int                     mix_sizes      [$];
  int unsigned            mix_blocks;
  int unsigned            mix_waits;
  int unsigned            mix_loops;
  int unsigned            taken_now;
  int unsigned            resets;
  int unsigned            reset_checks;
  int unsigned            ready_checks;
  int unsigned            hit_waits;
  int unsigned            dec_waits;
  int                     max_queued;
  int                     stall_left;
  bit                     first_cycle;

  function automatic void report(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR [%0t] uopq: %s", $time, text);
  endfunction

  function automatic int age(logic [FTQ_IDX_W-1:0] idx);
    return int'(ftq_age(idx, head));
  endfunction

  function automatic uop_t make_uop(logic [FTQ_IDX_W-1:0] idx, int offset, int unsigned serial);
    uop_t value;
    value         = '0;
    value.ftq_idx = idx;
    value.offset  = OFFSET_W'(offset);
    value.raw     = serial;
    value.pc      = VADDR_W'(serial) << 1;
    return value;
  endfunction

  // Start a new block when the ring has room for it
  function automatic void open_block();
    if (current_valid || flight.size() >= FTQ_ENTRIES - 1) return;
    current.idx    = next_idx;
    current.size   = $urandom_range(1, UC_BLOCK_UOPS);
    current.sent   = 0;
    current.cached = $urandom_range(0, 99) < hit_percent;
    if (mix_mode) begin
      current.size   = mix_sizes[mix_blocks%mix_sizes.size()];
      current.cached = 1'b1;
      mix_blocks++;
    end
    current_valid  = 1'b1;
    flight.push_back(next_idx);
    next_idx = ftq_next(next_idx);
  endfunction

  // Drive one cycle of inputs from the block being sent
  task automatic drive();
    int lane;
    dec_valid = '0;
    dec_uops  = '0;
    hit_valid = 1'b0;
    hit_drop  = 1'b0;
    hit_mask  = '0;
    hit_uops  = '0;
    hit_count = '0;
    flush     = '0;
    uop_ready = mix_mode || $urandom_range(0, 99) < ready_percent;

    // Stall rename for a spell now and then, long enough to fill the queue
    if (!mix_mode && stall_left == 0 && $urandom_range(0, 999) == 0)
      stall_left = $urandom_range(20, 60);
    if (stall_left > 0) begin
      uop_ready = 1'b0;
      stall_left--;
    end
    head      = flight.size() > 0 ? flight[0] : next_idx;
    open_block();

    // Flush now and then, by index or all
    if (!mix_mode && $urandom_range(0, 199) == 0 && flight.size() > 0) begin
      flush.valid   = 1'b1;
      flush.all     = $urandom_range(0, 3) == 0;
      flush.ftq_idx = flight[$urandom_range(0, flight.size() - 1)];
    end

    if (!current_valid) return;
    if (current.cached) begin
      if (current.sent == 0 && (mix_mode || $urandom_range(0, 3) != 0)) begin
        hit_valid = 1'b1;
        hit_count = UC_COUNT_W'(current.size);

        // Flush an offered block more often, since that is where the bus may show it early
        if (!mix_mode && !flush.valid && $urandom_range(0, 19) == 0) begin
          flush.valid   = 1'b1;
          flush.all     = $urandom_range(0, 1) == 0;
          flush.ftq_idx = flight[$urandom_range(0, flight.size() - 1)];
        end
        hit_drop = flush_drops(flush, head, current.idx);
        offered_drops += hit_drop;
        for (int k = 0; k < current.size; k++) begin
          hit_mask[k] = 1'b1;
          hit_uops[k] = make_uop(current.idx, k, next_serial + k);
        end
      end
    end else if (dec_ready && $urandom_range(0, 3) != 0) begin
      lane = 0;
      for (int k = 0; k < DECODE_WIDTH && current.sent + k < current.size; k++) begin
        // Leave an invalid lane now and then, as decode does behind an illegal block
        if (lane < DECODE_WIDTH - 1 && $urandom_range(0, 9) == 0) begin
          lane++;
          holes++;
        end
        if (lane < DECODE_WIDTH) begin
          dec_valid[lane] = 1'b1;
          dec_uops[lane]  = make_uop(current.idx, current.sent + k, next_serial + k);
          lane++;
        end
      end
    end
  endtask

  // Follow the inputs into the reference, check what rename takes, then apply the flush
  task automatic sample();
    int taken;
    int queued;
    taken_now = 0;

    // Check both readies against the count behind the bus register at the start of the cycle
    queued = model.size() == 0 ? 0 : model.size() - $countones(uop_valid);
    max_queued = queued > max_queued ? queued : max_queued;
    ready_checks++;
    if (dec_ready !== (queued <= UOPQ_ENTRIES - DECODE_WIDTH))
      report($sformatf("decode ready %0b with %0d queued", dec_ready, queued));
    if (hit_ready !== (!first_cycle && queued + int'(hit_count) <= UOPQ_ENTRIES))
      report($sformatf("cached ready %0b with %0d queued and a block of %0d", hit_ready, queued,
                       hit_count));
    if (!dec_ready) dec_waits++;
    if (hit_valid && !hit_ready) begin
      hit_waits++;
      if (mix_mode) mix_waits++;
    end

    // Append what the queue takes, which rename may take straight from the input
    if (hit_valid && hit_ready) begin
      if (!hit_drop) begin
        for (int k = 0; k < current.size; k++) begin
          model.push_back('{serial: next_serial + k, idx: current.idx, cached: 1'b1});
        end
      end
      next_serial += current.size;
      current_valid = 1'b0;
    end else if (|dec_valid) begin
      taken = 0;
      for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
        if (!dec_valid[lane]) continue;
        if (!flush_drops(flush, head, current.idx))
          model.push_back('{serial: next_serial + taken, idx: current.idx, cached: 1'b0});
        taken++;
      end
      next_serial  += taken;
      current.sent += taken;
      if (current.sent == current.size) current_valid = 1'b0;
    end

    if (uop_ready) begin
      for (int j = 0; j < BUS_SLOTS; j++) begin
        if (!uop_valid[j]) continue;
        if (model.size() == 0) begin
          report($sformatf("slot %0d carries serial %0d with nothing expected", j, uop[j].raw));
          continue;
        end
        if (uop[j].raw != model[0].serial || uop[j].ftq_idx != model[0].idx ||
            uop_cached[j] != model[0].cached)
          report($sformatf("slot %0d: serial %0d block %0d cached %0b, expected %0d block %0d cached %0b",
                           j, uop[j].raw, uop[j].ftq_idx, uop_cached[j], model[0].serial,
                           model[0].idx, model[0].cached));
        cached_uops += uop_cached[j];
        void'(model.pop_front());
        checked++;
        taken_now++;
      end
      if (hit_valid && hit_ready && !hit_drop && uop_cached[0] && uop_valid[0]) direct_groups++;
    end else if (|uop_valid) begin
      stalls++;
    end

    // Drop the flushed blocks from the reference and the ring
    if (flush.valid) begin
      flushes++;
      model = model.find(item) with (!flush_drops(flush, head, item.idx));
      if (current_valid && flush_drops(flush, head, current.idx)) current_valid = 1'b0;
      flight = flight.find(item) with (!flush_drops(flush, head, item));
      next_idx = flight.size() > 0 ? ftq_next(flight[$]) : head;
    end

    // Retire the blocks that have left the reference
    while (flight.size() > 0 && (model.size() == 0 || model[0].idx != flight[0]) &&
           !(current_valid && current.idx == flight[0]))
      void'(flight.pop_front());
  endtask

  // Drain with rename ready and no input
  task automatic drain();
    for (int cycle = 0; cycle < DRAIN_LIMIT && model.size() > 0; cycle++) begin
      @(negedge clk);
      dec_valid = '0;
      hit_valid = 1'b0;
      hit_count = '0;
      flush     = '0;
      uop_ready = 1'b1;
      head      = flight.size() > 0 ? flight[0] : next_idx;
      #4 sample();
    end
    if (model.size() != 0) report($sformatf("%0d micro-ops never reached the bus", model.size()));
  endtask

  // Reset in mid-traffic with a cached block offered in every reset cycle, then offer a decode
  // block in the first cycle after reset. Neither the bus nor the cached input may be active
  // before the second cycle, and the decode block must be taken.
  task automatic reset_in_traffic();
    int length;
    length = $urandom_range(1, 3);
    resets++;
    @(negedge clk);
    rst_n = 1'b0;
    for (int cycle = 0; cycle <= length; cycle++) begin
      if (cycle > 0) @(negedge clk);
      dec_valid = '0;
      dec_uops  = '0;
      flush     = '0;
      hit_valid = 1'b0;
      hit_drop  = 1'b0;
      hit_mask  = '0;
      hit_uops  = '0;
      hit_count = '0;
      uop_ready = $urandom_range(0, 1);
      if (cycle < length) begin
        hit_valid = 1'b1;
        hit_count = UC_COUNT_W'(UC_BLOCK_UOPS);
        for (int k = 0; k < UC_BLOCK_UOPS; k++) begin
          hit_mask[k] = 1'b1;
          hit_uops[k] = make_uop(next_idx, k, next_serial + k);
        end
      end else begin
        // Release reset and start over from an empty reference
        rst_n = 1'b1;
        model.delete();
        flight.delete();
        current.idx = next_idx;
        current.size = $urandom_range(1, DECODE_WIDTH);
        current.sent = 0;
        current.cached = 1'b0;
        current_valid = 1'b1;
        flight.push_back(next_idx);
        next_idx = ftq_next(next_idx);
        head = current.idx;
        for (int k = 0; k < current.size; k++) begin
          dec_valid[k] = 1'b1;
          dec_uops[k]  = make_uop(current.idx, k, next_serial + k);
        end
      end
      #4;
      reset_checks++;
      if (uop_valid != '0)
        report($sformatf("bus valid %b %0d cycles after reset began", uop_valid, cycle));
      if (hit_ready)
        report($sformatf("cached block ready %0d cycles after reset began", cycle));
      if (cycle == length) begin
        if (!dec_ready) report("decode group not ready in the first cycle after reset");
        first_cycle = 1'b1;
        sample();
        first_cycle = 1'b0;
      end
    end
  endtask

  // Offer a loop of cached blocks one per cycle with rename always ready. A loop that averages
  // eight or more micro-ops per block and whose deficit is within the bound must fill the bus
  // in every cycle once warm. Blocks of a loop beyond it must wait, and the scoreboard and the
  // drain still require every micro-op in order.
  task automatic run_mix(input int sizes[$]);
    int unsigned window_uops;
    int          total;
    int          deficit;
    int          run;
    bit          bounded;
    string       shape;
    total   = 0;
    deficit = 0;
    shape   = "";
    foreach (sizes[k]) begin
      total += sizes[k];
      shape = k == 0 ? $sformatf("%0d", sizes[k]) : {shape, $sformatf(" %0d", sizes[k])};
    end

    // Find the largest shortfall from eight per block over runs of up to one pass
    for (int first = 0; first < sizes.size(); first++) begin
      run = 0;
      for (int k = 0; k < sizes.size(); k++) begin
        run += BUS_SLOTS - sizes[(first+k)%sizes.size()];
        deficit = run > deficit ? run : deficit;
      end
    end
    bounded = total >= BUS_SLOTS * sizes.size() && deficit <= DEFICIT_BOUND;

    mix_mode    = 1'b1;
    mix_sizes   = sizes;
    mix_blocks  = 0;
    mix_waits   = 0;
    window_uops = 0;
    for (int cycle = 0; cycle < MIX_WARMUP + MIX_CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #4 sample();
      if (cycle >= MIX_WARMUP) window_uops += taken_now;
    end
    mix_mode = 1'b0;
    drain();
    mix_loops++;
    $display("uopq: loop %0s, %0.2f per block, deficit %0d, %0d micro-ops in %0d cycles (%0.2f per cycle), %0d cycles waiting",
             shape, real'(total) / sizes.size(), deficit, window_uops, MIX_CYCLES,
             real'(window_uops) / MIX_CYCLES, mix_waits);
    if (bounded && window_uops != BUS_SLOTS * MIX_CYCLES)
      report($sformatf("loop %0s gave %0d micro-ops in %0d cycles, expected %0d", shape,
                       window_uops, MIX_CYCLES, BUS_SLOTS * MIX_CYCLES));
    if (!bounded && mix_waits == 0)
      report($sformatf("loop %0s lies beyond the bound, and no block waited", shape));
  endtask

  // Draw a loop of large and small blocks within the bound
  task automatic run_random_mix(input int first_attempt);
    int sizes[$];
    int total;
    int deficit;
    int run;
    for (int attempt = first_attempt; attempt < first_attempt + 1000; attempt++) begin
      sizes.delete();
      total = 0;
      // Keep the large blocks together on odd draws, which gives the largest swings
      if (attempt % 2 == 1) begin
        repeat ($urandom_range(1, 10)) sizes.push_back($urandom_range(9, UC_BLOCK_UOPS));
        repeat ($urandom_range(1, 14)) sizes.push_back($urandom_range(1, BUS_SLOTS));
      end else begin
        repeat ($urandom_range(2, 20)) begin
          sizes.push_back($urandom_range(0, 1) ? $urandom_range(9, UC_BLOCK_UOPS) :
                          $urandom_range(1, BUS_SLOTS));
        end
      end
      foreach (sizes[k]) total += sizes[k];
      deficit = 0;
      for (int first = 0; first < sizes.size(); first++) begin
        run = 0;
        for (int k = 0; k < sizes.size(); k++) begin
          run += BUS_SLOTS - sizes[(first+k)%sizes.size()];
          deficit = run > deficit ? run : deficit;
        end
      end
      if (total >= BUS_SLOTS * sizes.size() && deficit <= DEFICIT_BOUND) begin
        run_mix(sizes);
        return;
      end
    end
    report("no loop within the bound was drawn");
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    ready_percent = $urandom_range(40, 95);
    hit_percent   = $urandom_range(30, 70);
    $display("uopq: seed %0d, rename ready %0d%%, cached blocks %0d%%", seed, ready_percent,
             hit_percent);
    rst_n     = 1'b0;
    flush     = '0;
    head      = '0;
    dec_valid = '0;
    dec_uops  = '0;
    hit_valid = 1'b0;
    hit_drop  = 1'b0;
    hit_mask  = '0;
    hit_uops  = '0;
    hit_count = '0;
    uop_ready = 1'b0;
    next_idx  = '0;
    mix_mode  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      if (cycle % RESET_STEP == RESET_STEP / 2) begin
        reset_in_traffic();
        continue;
      end
      @(negedge clk);
      drive();
      #4 sample();
      if (cycle % PROGRESS_STEP == 0)
        $display("uopq: cycle %0d, %0d micro-ops checked, %0d errors", cycle, checked, errors);
    end

    drain();

    // Check that random traffic filled the queue for both inputs
    if (hit_waits == 0 || dec_waits == 0)
      report($sformatf("random traffic never filled the queue: %0d cached and %0d decode waits",
                       hit_waits, dec_waits));
    $display("uopq: random traffic queued up to %0d micro-ops, %0d cached and %0d decode waits",
             max_queued, hit_waits, dec_waits);

    // Run the loops of the delivery chapter, then loops drawn within the bound
    run_mix('{16, 1});
    run_mix('{12, 5});
    run_mix('{8, 8});
    run_mix('{16, 16, 3, 3});
    run_mix('{16, 16, 1, 1});
    run_mix('{16, 16, 16, 1, 1, 1});
    run_mix('{16, 16, 16, 2, 2, 2, 2});
    run_mix('{16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1});
    run_mix('{16, 16, 16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1, 1, 6});
    run_mix('{16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 1, 1, 1, 1, 1, 1, 1, 1, 1,
              1, 1, 1, 1, 1, 1, 1});
    for (int loop = 0; loop < RANDOM_LOOPS; loop++) run_random_mix(loop);
    if (checked == 0 || direct_groups == 0 || cached_uops == 0 || holes == 0 || flushes == 0 ||
        offered_drops == 0 || resets == 0)
      report($sformatf("traffic missed a case: %0d checked, %0d direct groups, %0d cached, %0d holes, %0d flushes, %0d offered blocks dropped, %0d resets",
                       checked, direct_groups, cached_uops, holes, flushes, offered_drops, resets));

    $display("uopq: %0d micro-ops checked, %0d from cached blocks, %0d groups straight to the bus, %0d decode holes, %0d flushes, %0d offered blocks dropped, %0d stalled cycles",
             checked, cached_uops, direct_groups, holes, flushes, offered_drops, stalls);
    $display("uopq: %0d resets in traffic, %0d cycles checked in or right after them", resets,
             reset_checks);
    $display("uopq: %0d loops of cached blocks, %0d cycles of readies checked", mix_loops,
             ready_checks);
    if (errors == 0) begin
      $display("TEST PASSED uopq_unit seed %0d (%0d checks)", seed, checked);
      $finish;
    end else begin
      $display("TEST FAILED uopq_unit seed %0d (%0d errors in %0d checks)", seed, errors, checked);
      $fatal(1);
    end
  end

endmodule
