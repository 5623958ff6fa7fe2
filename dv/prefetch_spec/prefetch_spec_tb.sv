// Prefetcher testbench from the fetch chapter

module prefetch_spec_tb;
  import dif_pkg::*;

  localparam int REPORT_LIMIT = 12;
  localparam int PROGRESS_STEP = 10_000;
  localparam int LIVE_LIMIT = 48;
  localparam int POOL_LINES = 12;
  localparam int COMMIT_DELAY = 8;

  // Queue shape of the Prefetch section
  localparam int DEPTH = 4;
  localparam int REQ_ENTRIES = 2;
  localparam int WAIT_LIMIT = 8;
  localparam int AHEAD_LINES = 3;
  localparam int RECENT_LINES = 3;

  localparam int LINE_W = XLEN - IC_OFFSET_W;
  localparam int PAGE_W = XLEN - PAGE_OFFSET_W;

  typedef logic [LINE_W-1:0] vline_t;

  typedef struct packed {
    vline_t               line;
    logic                 restart;
    logic                 passed;
    logic [FTQ_IDX_W-1:0] idx;
  } entry_t;

  // Why a candidate lane was not written
  typedef enum int {
    LANE_WRITTEN,
    LANE_RECENT,
    LANE_SAME_CYCLE,
    LANE_FULL
  } lane_fate_e;

  logic                   clk;
  logic                   rst_n;
  logic                   req_valid;
  logic                   req_ready;
  logic [  FTQ_IDX_W-1:0] req_idx;
  logic [    VADDR_W-1:0] req_start;
  logic [ VADDR_HI_W-1:0] req_start_hi;
  logic                   flush;
  logic [  FTQ_IDX_W-1:0] ftq_head;
  logic                   fetch_valid;
  logic [  FTQ_IDX_W-1:0] fetch_idx;
  logic                   fetch_restart;
  logic [    VADDR_W-1:0] fetch_start;
  logic [ VADDR_HI_W-1:0] fetch_start_hi;
  logic [            1:0] room;
  logic                   probe_req;
  logic                   probe_force;
  logic                   probe_go;
  logic [     PAGE_W-1:0] probe_page;
  logic [   IC_SET_W-1:0] probe_set;
  xlat_t                  probe_xlat;
  logic [   IC_TAG_W-1:0] check_ppn;
  logic                   check_hit;
  logic                   miss_valid;
  logic [  IC_LINE_W-1:0] miss_line;

  dif_prefetch #(
      .DEPTH      (DEPTH),
      .REQ_ENTRIES(REQ_ENTRIES),
      .WAIT_LIMIT (WAIT_LIMIT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_idx_i       (req_idx),
      .req_start_i     (req_start),
      .req_start_hi_i  (req_start_hi),
      .flush_i         (flush),
      .ftq_head_i      (ftq_head),
      .fetch_valid_i   (fetch_valid),
      .fetch_idx_i     (fetch_idx),
      .fetch_restart_i (fetch_restart),
      .fetch_start_i   (fetch_start),
      .fetch_start_hi_i(fetch_start_hi),
      .room_i          (room),
      .probe_req_o     (probe_req),
      .probe_force_o   (probe_force),
      .probe_go_i      (probe_go),
      .probe_page_o    (probe_page),
      .probe_set_o     (probe_set),
      .probe_xlat_i    (probe_xlat),
      .check_ppn_o     (check_ppn),
      .check_hit_i     (check_hit),
      .miss_valid_o    (miss_valid),
      .miss_line_o     (miss_line)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference state
  entry_t      queue_q       [$];
  vline_t      recent_q      [$];
  int unsigned wait_cycles;
  bit          probed_last;
  vline_t      probed_line;
  bit          flush_last;

  // Expected outputs of the current cycle
  bit          exp_ready;
  bit          exp_probe;
  bit          exp_force;
  bit          exp_miss;

  // FTQ stand-in with block starts by index and four pointers
  logic [63:0] block_start   [FTQ_ENTRIES];
  int unsigned accept_cycle  [FTQ_ENTRIES];
  int unsigned head;
  int unsigned fetch_ptr;
  int unsigned prefetch_ptr;
  int unsigned tail;
  logic [63:0] last_start;
  bit          restart_due;
  vline_t      pool          [POOL_LINES];

  bit   [63:0] rng_state;
  string       test;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned lines_queued;
  int unsigned probes_made;
  bit          in_reset;
  bit          first_after_reset;
  int unsigned watchdog_limit;
  int unsigned trace_from;
  int unsigned trace_to;

  // Cover counts
  int unsigned cover_restart_queued;
  int unsigned cover_recent_skip;
  int unsigned cover_same_cycle_skip;
  int unsigned cover_full_drop;
  int unsigned cover_stale_drop;
  int unsigned cover_restart_flush;
  int unsigned cover_passed_probe;
  int unsigned cover_forced_probe;
  int unsigned cover_probe_tlb_miss;
  int unsigned cover_probe_fault;
  int unsigned cover_prefetch_miss;
  int unsigned cover_compare_flush;
  int unsigned cover_back_to_back;
  int unsigned cover_ahead_with_request;
  int unsigned cover_reset_traffic;
  int unsigned cover_first_access;

  // Stimulus knobs of the current spell
  int unsigned spell_left;
  int unsigned flush_percent;
  int unsigned restart_flush_percent;
  int unsigned req_percent;
  int unsigned fetch_percent;
  int unsigned restart_percent;
  int unsigned go_percent;
  int unsigned room_percent;
  int unsigned jump_percent;
  int unsigned pool_percent;

  // Draw from a splitmix64 stream, so both simulators see the same traffic
  `include "bench_random.svh"

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display("ERROR prefetch: seed %0d cycle %0d %s", seed, cycle, what);
  endfunction

  function automatic int unsigned age(int unsigned idx);
    return int'(ftq_age(FTQ_IDX_W'(idx), ftq_head));
  endfunction

  function automatic int unsigned step_idx(int unsigned idx, int unsigned steps);
    return (idx + steps) % FTQ_ENTRIES;
  endfunction

  function automatic vline_t line_of(logic [63:0] address);
    return address[XLEN-1:IC_OFFSET_W];
  endfunction

  // Last line of a block, which is the next line when the block has a second part
  function automatic vline_t last_line(logic [63:0] start);
    if (start[5] && start[4:1] != '0) return line_of(start) + 1'b1;
    return line_of(start);
  endfunction

  function automatic string line_text(vline_t line);
    return $sformatf("%0h", {line, 6'b0});
  endfunction

  function automatic xlat_t random_xlat();
    logic [$bits(xlat_t)-1:0] bits;
    bits = $bits(xlat_t)'(rng_next());
    return xlat_t'(bits);
  endfunction

  // Pick a fall-through, a short step, or a jump to a pool line or a fresh line
  function automatic logic [63:0] next_block_start();
    logic [63:0] start;
    if (chance(jump_percent)) begin
      if (chance(pool_percent)) start = {pool[below(POOL_LINES)], 6'b0};
      else start = {rng_next()} & 64'h0000_0000_00ff_ffc0;
      start[5:1] = 5'(below(32));
    end else if (chance(85)) begin
      start = last_start + 64'd32;
    end else begin
      start = last_start + 64'(2 * (1 + below(15)));
    end
    start[0] = 1'b0;
    last_start = start;
    return start;
  endfunction

  // Fill the line pool with recurring lines, and lines at the carry into bit 48, at the wrap of
  // the address space and at page ends
  function automatic void fill_pool();
    for (int index = 0; index < POOL_LINES; index++)
      pool[index] = line_of(64'h0000_0000_8000_0000 + 64'(below(24)) * 64'd64);
    pool[0] = line_of(64'h0000_ffff_ffff_ff80);
    pool[1] = line_of(64'hffff_ffff_ffff_ff80);
    pool[2] = line_of(64'h0000_0000_8000_0fc0);
    pool[3] = line_of(64'hffff_8000_0000_0fc0);
  endfunction

  function automatic void ftq_reset();
    head = 0;
    fetch_ptr = 0;
    prefetch_ptr = 0;
    tail = 0;
    restart_due = 1'b1;
    last_start = {pool[below(POOL_LINES)], 6'b0};
    last_start[5:1] = 5'(below(32));
    last_start -= 64'd32;
  endfunction

  function automatic void clear_reference();
    queue_q = {};
    recent_q = {};
    wait_cycles = 0;
    probed_last = 1'b0;
    flush_last = 1'b0;
  endfunction

  // Start a spell of traffic
  function automatic void new_spell();
    spell_left = 50 + below(300);
    flush_percent = chance(20) ? 0 : 1 + below(8);
    restart_flush_percent = chance(50) ? 0 : 10 + below(40);
    req_percent = chance(20) ? 100 : 30 + below(71);
    fetch_percent = 10 + below(80);
    restart_percent = 15 + below(76);
    go_percent = chance(25) ? below(8) : 20 + below(81);
    room_percent = chance(20) ? 100 : 40 + below(61);
    jump_percent = 5 + below(30);
    pool_percent = 50 + below(51);
  endfunction

  // Allocate blocks while the FTQ window has room
  function automatic void top_up();
    while (ftq_age(FTQ_IDX_W'(tail), FTQ_IDX_W'(head)) < LIVE_LIMIT && chance(70)) begin
      block_start[tail] = next_block_start();
      tail = step_idx(tail, 1);
    end
  endfunction

  function automatic int unsigned ftq_pos(int unsigned idx);
    return int'(ftq_age(FTQ_IDX_W'(idx), FTQ_IDX_W'(head)));
  endfunction

  // Retire blocks from the head once they have gone through delivery
  function automatic void advance_head();
    int unsigned done;
    done = 0;
    while (done < ftq_pos(fetch_ptr) && cycle >= accept_cycle[step_idx(head, done)] + COMMIT_DELAY)
      done++;
    if (done > 0 && chance(50)) head = step_idx(head, 1 + below(done));
  endfunction

  // Compute the expected outputs from the reference and this cycle's inputs
  function automatic void expect_outputs();
    bit room_ok;
    exp_ready = queue_q.size() < REQ_ENTRIES;
    room_ok = probed_last ? (room == 2'b11) : room[0];
    exp_probe = queue_q.size() > 0 && room_ok && !flush;
    exp_force = exp_probe && wait_cycles >= WAIT_LIMIT;
    exp_miss = probed_last && !probe_xlat.miss && !probe_xlat.fault.valid && !check_hit;
  endfunction

  function automatic void compare_bit(string name, logic seen, bit expected);
    checks++;
    if (seen !== expected) report($sformatf("%s expected %0d seen %0d", name, expected, seen));
  endfunction

  // Compare every output with the reference
  function automatic void check_outputs();
    if (in_reset) begin
      compare_bit("probe_req_o in reset", probe_req, 1'b0);
      compare_bit("probe_force_o in reset", probe_force, 1'b0);
      compare_bit("miss_valid_o in reset", miss_valid, 1'b0);
      compare_bit("req_ready_o in reset", req_ready, 1'b1);
      return;
    end
    compare_bit($sformatf("req_ready_o with %0d queued", queue_q.size()), req_ready, exp_ready);

    // Skip the probe request in a flush cycle, because fetch control never grants it there
    if (!flush)
      compare_bit($sformatf("probe_req_o with %0d queued, room %b, probe last cycle %0d",
                            queue_q.size(), room, probed_last), probe_req, exp_probe);

    // Check the force only with a request, which it qualifies
    if (exp_probe)
      compare_bit($sformatf("probe_force_o after %0d waiting cycles", wait_cycles), probe_force,
                  exp_force);
    if (exp_probe) begin
      checks++;
      if (probe_page !== queue_q[0].line[LINE_W-1:IC_SET_W] ||
          probe_set !== queue_q[0].line[IC_SET_W-1:0])
        report($sformatf("probe line expected %s (%0d queued) seen %s", line_text(queue_q[0].line),
                         queue_q.size(), line_text({probe_page, probe_set})));
    end
    if (probed_last) begin
      checks++;
      if (check_ppn !== probe_xlat.ppn)
        report($sformatf("check_ppn_o expected %0h seen %0h", probe_xlat.ppn, check_ppn));
    end
    compare_bit($sformatf("miss_valid_o after probe %0d (tlb miss %0d, fault %0d, hit %0d)",
                          probed_last, probe_xlat.miss, probe_xlat.fault.valid, check_hit),
                miss_valid, exp_miss);
    if (exp_miss) begin
      checks++;
      if (miss_line !== {probe_xlat.ppn, probed_line[IC_SET_W-1:0]})
        report($sformatf("miss_line_o expected %0h seen %0h", {probe_xlat.ppn,
                         probed_line[IC_SET_W-1:0]}, miss_line));
    end
  endfunction

  // Write the candidate lanes of one cycle in order and note what became of each
  function automatic void write_lanes(vline_t lanes[$], bit restart_lanes[$], int unsigned idx,
                                     int unsigned held);
    vline_t recent_before[$];
    int unsigned room_left;
    recent_before = recent_q;
    room_left = DEPTH - held;
    foreach (lanes[lane]) begin
      lane_fate_e fate;
      bit earlier;
      bit recent;
      earlier = 1'b0;
      for (int other = 0; other < lane; other++) if (lanes[other] == lanes[lane]) earlier = 1'b1;

      // Check the lines queued last before the cycle, then the earlier lanes
      recent = 1'b0;
      foreach (recent_before[slot]) if (recent_before[slot] == lanes[lane]) recent = 1'b1;
      if (recent) fate = LANE_RECENT;
      else if (earlier) fate = LANE_SAME_CYCLE;
      else fate = room_left == 0 ? LANE_FULL : LANE_WRITTEN;

      case (fate)
        LANE_WRITTEN: begin
          queue_q.push_back('{line: lanes[lane], restart: restart_lanes[lane], passed: 1'b0,
                              idx: FTQ_IDX_W'(idx)});
          room_left--;
          recent_q.push_back(lanes[lane]);
          if (recent_q.size() > RECENT_LINES) void'(recent_q.pop_front());
          lines_queued++;
          if (restart_lanes[lane]) cover_restart_queued++;
        end
        LANE_RECENT: cover_recent_skip++;
        LANE_SAME_CYCLE: cover_same_cycle_skip++;
        default: cover_full_drop++;
      endcase
    end
  endfunction

  function automatic void add_ahead(ref vline_t lanes[$], ref bit restart_lanes[$],
                                   input logic [63:0] start);
    vline_t last;
    last = last_line(start);
    for (int step = 1; step <= AHEAD_LINES; step++) begin
      lanes.push_back(last + vline_t'(step));
      restart_lanes.push_back(1'b1);
    end
  endfunction

  // Follow one clock edge in the reference
  function automatic void step_model();
    bit probe_made;
    bit restart_accept;
    int unsigned held;
    vline_t lanes[$];
    bit restart_lanes[$];
    logic [63:0] start;

    held = queue_q.size();
    probe_made = exp_probe && probe_go;
    if (probe_made) begin
      probed_line = queue_q[0].line;
      probes_made++;
      if (exp_force) cover_forced_probe++;
      if (probed_last) cover_back_to_back++;
      if (queue_q[0].passed) cover_passed_probe++;
    end
    if (exp_probe && !probe_go) wait_cycles++;
    else wait_cycles = 0;
    if (exp_miss) cover_prefetch_miss++;
    if (probed_last && probe_xlat.miss) cover_probe_tlb_miss++;
    if (probed_last && probe_xlat.fault.valid) cover_probe_fault++;
    if (probed_last && flush) cover_compare_flush++;
    probed_last = probe_made;

    // Empty the queue and the lines queued last on a flush, which also drops this cycle's lines
    flush_last = flush;
    if (flush) begin
      if (fetch_valid && fetch_restart) cover_restart_flush++;
      queue_q = {};
      recent_q = {};
      return;
    end

    // Mark the request lines behind the oldest that fetch passes, which stay
    if (fetch_valid)
      for (int index = 1; index < queue_q.size(); index++)
        if (!queue_q[index].restart && age(queue_q[index].idx) <= age(fetch_idx))
          queue_q[index].passed = 1'b1;

    // Take out the probed line, or the oldest request line once fetch reaches its block
    if (probe_made) begin
      void'(queue_q.pop_front());
    end else if (fetch_valid && queue_q.size() > 0 && !queue_q[0].restart &&
                 age(queue_q[0].idx) <= age(fetch_idx)) begin
      void'(queue_q.pop_front());
      wait_cycles = 0;
      cover_stale_drop++;
    end

    // Gather the request's lines, then the lines ahead of a restart accepted in this cycle
    if (req_valid && exp_ready) begin
      start = {req_start_hi, req_start};
      lanes.push_back(line_of(start));
      restart_lanes.push_back(1'b0);
      if (last_line(start) != line_of(start)) begin
        lanes.push_back(last_line(start));
        restart_lanes.push_back(1'b0);
      end
    end
    restart_accept = fetch_valid && fetch_restart;
    if (restart_accept) add_ahead(lanes, restart_lanes, {fetch_start_hi, fetch_start});
    if (restart_lanes.size() > 0 && !restart_lanes[0] && restart_lanes[$])
      cover_ahead_with_request++;
    write_lanes(lanes, restart_lanes, req_idx, held);
  endfunction

  // Offer the next block ahead of fetch, accept the block at the fetch pointer, and answer a
  // probe of the last cycle
  function automatic void drive_inputs();
    bit offer;
    req_valid = 1'b0;
    req_idx = FTQ_IDX_W'(below(FTQ_ENTRIES));
    {req_start_hi, req_start} = rng_next();
    fetch_valid = 1'b0;
    fetch_idx = FTQ_IDX_W'(below(FTQ_ENTRIES));
    fetch_restart = chance(50);
    {fetch_start_hi, fetch_start} = rng_next();
    probe_go = 1'b0;
    check_hit = chance(50);
    probe_xlat = random_xlat();
    room = 2'b00;
    if (in_reset) return;

    // Keep the prefetch pointer ahead of the block that fetch takes next
    if (ftq_pos(prefetch_ptr) <= ftq_pos(fetch_ptr)) prefetch_ptr = step_idx(fetch_ptr, 1);
    if (ftq_pos(prefetch_ptr) >= ftq_pos(tail)) prefetch_ptr = tail;
    offer = prefetch_ptr != tail && (first_after_reset || chance(req_percent));
    if (offer) begin
      req_valid = 1'b1;
      req_idx = FTQ_IDX_W'(prefetch_ptr);
      {req_start_hi, req_start} = block_start[prefetch_ptr];
    end

    // Drive random accept fields in a flush cycle, which the prefetcher must ignore. Half of
    // those due a restart carry the real restart block, whose lines the flush must drop.
    if (flush) begin
      fetch_valid = chance(50);
      if (restart_due && fetch_ptr != tail && chance(50)) begin
        fetch_valid = 1'b1;
        fetch_idx = FTQ_IDX_W'(fetch_ptr);
        fetch_restart = 1'b1;
        {fetch_start_hi, fetch_start} = block_start[fetch_ptr];
      end
    end else if (fetch_ptr != tail &&
                 (first_after_reset || chance(restart_due ? restart_percent : fetch_percent))) begin
      fetch_valid = 1'b1;
      fetch_idx = FTQ_IDX_W'(fetch_ptr);
      fetch_restart = restart_due;
      {fetch_start_hi, fetch_start} = block_start[fetch_ptr];
    end

    // Drive room_i to 00, 01 or 11 only. These read the same whether its bits are the two
    // thresholds or a count of free buffers above two.
    if (chance(room_percent)) room = chance(60) ? 2'b11 : 2'b01;

    // Answer the probe of the last cycle with a hit, a TLB miss or a fault
    if (probed_last) begin
      int unsigned draw;
      draw = below(100);
      probe_xlat.miss = draw < 15;
      probe_xlat.fault.valid = draw >= 15 && draw < 27;
      probe_xlat.fault.cause = chance(50) ? EXC_FETCH_PAGE : EXC_FETCH_ACCESS;
    end
  endfunction

  // Grant the probe as the fetch side does. It grants none in a flush cycle or the cycle after
  // one, a forced probe in most cycles, and others at the rate of the spell.
  function automatic void drive_grant();
    if (in_reset || flush || flush_last || !exp_probe) return;
    probe_go = exp_force ? chance(85) : chance(go_percent);
  endfunction

  // Decide the flush of the cycle
  function automatic void draw_flush();
    flush = 1'b0;
    if (in_reset) return;
    if (restart_due && !first_after_reset && chance(restart_flush_percent)) flush = 1'b1;
    else if (chance(flush_percent)) flush = 1'b1;
  endfunction

  // Move the FTQ pointers past what the edge took, and start a new path after a flush
  function automatic void consume_inputs();
    if (flush) begin
      int unsigned back;
      back = below(ftq_pos(fetch_ptr) + 1);
      fetch_ptr = step_idx(head, back);
      prefetch_ptr = fetch_ptr;
      tail = fetch_ptr;
      restart_due = 1'b1;
      last_start = next_jump();
      return;
    end
    if (req_valid && exp_ready) prefetch_ptr = step_idx(int'(req_idx), 1);
    if (fetch_valid) begin
      accept_cycle[fetch_ptr] = cycle;
      fetch_ptr = step_idx(fetch_ptr, 1);
      restart_due = 1'b0;
    end
  endfunction

  // Target of a redirect, placed so that the next block falls through to it
  function automatic logic [63:0] next_jump();
    logic [63:0] target;
    target = {pool[below(POOL_LINES)], 6'b0};
    if (chance(30)) target = {rng_next()} & 64'h0000_0000_00ff_ffc0;
    target[5:1] = 5'(below(32));
    return target - 64'd32;
  endfunction

  // Print the inputs, outputs and reference of one cycle
  function automatic void trace_cycle();
    string text;
    text = "";
    foreach (queue_q[index]) begin
      text = {text, $sformatf(" %s/%0d", line_text(queue_q[index].line), queue_q[index].idx)};
      if (queue_q[index].restart) text = {text, "r"};
      if (queue_q[index].passed) text = {text, "p"};
    end
    $display({"trace %0d: rst %0d flush %0d head %0d req %0d/%0d idx %0d %0h",
              " fetch %0d idx %0d r %0d %0h"}, cycle, !rst_n, flush, ftq_head, req_valid,
             req_ready, req_idx, {req_start_hi, req_start}, fetch_valid, fetch_idx, fetch_restart,
             {fetch_start_hi, fetch_start});
    $display("trace %0d: room %b probe %0d force %0d go %0d line %s miss %0d | queue%s | wait %0d",
             cycle, room, probe_req, probe_force, probe_go, line_text({probe_page, probe_set}),
             miss_valid, text, wait_cycles);
  endfunction

  // Drive, check and follow one cycle
  task automatic run_cycle();
    @(negedge clk);
    if (!in_reset) begin
      advance_head();
      top_up();
    end
    ftq_head = FTQ_IDX_W'(head);
    draw_flush();
    drive_inputs();
    #1;
    expect_outputs();
    drive_grant();
    #1;
    check_outputs();
    if (cycle >= trace_from && cycle < trace_to) trace_cycle();
    @(posedge clk);
    cycle++;
    if (!in_reset) begin
      step_model();
      consume_inputs();
    end
  endtask

  // Hold reset for a few cycles in traffic, then offer a block and accept a restart in the
  // first cycle after it
  task automatic apply_reset(int unsigned length);
    if (queue_q.size() > 0 || probed_last) cover_reset_traffic++;
    @(negedge clk);
    #2 rst_n = 1'b0;
    in_reset = 1'b1;
    clear_reference();
    repeat (length) run_cycle();
    #2 rst_n = 1'b1;
    in_reset = 1'b0;
    ftq_reset();
    repeat (4) begin
      block_start[tail] = next_block_start();
      tail = step_idx(tail, 1);
    end
    first_after_reset = 1'b1;
    run_cycle();
    if (req_valid && fetch_valid) cover_first_access++;
    first_after_reset = 1'b0;
  endtask

  function automatic void floor_check(string name, int unsigned count, int unsigned floor);
    $display("cover: %s %0d", name, count);
    if (count < floor)
      report($sformatf("cover point %s reached %0d times, floor %0d", name, count, floor));
  endfunction

  // Stop a run that overstays its cycles
  initial begin
    int unsigned edges;
    edges = 0;
    wait (watchdog_limit > 0);
    forever begin
      @(posedge clk);
      edges++;
      if (edges > watchdog_limit) begin
        $display("ERROR prefetch: seed %0d watchdog after %0d clock edges at cycle %0d", seed,
                 edges, cycle);
        $display("TEST FAILED %s seed %0d (watchdog)", test, seed);
        $fatal(1);
      end
    end
  end

  initial begin
    int unsigned next_reset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "prefetch_spec";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 60_000;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 0;
    rng_state = {32'(seed), 32'h7066_0001} ^ 64'h2545_f491_4f6c_dd1d;
    watchdog_limit = cycles + cycles / 4 + 1_000;
    $display("prefetch: seed %0d, %0d random cycles", seed, cycles);

    rst_n = 1'b0;
    in_reset = 1'b1;
    first_after_reset = 1'b0;
    flush = 1'b0;
    ftq_head = '0;
    req_valid = 1'b0;
    fetch_valid = 1'b0;
    probe_go = 1'b0;
    room = '0;
    check_hit = 1'b0;
    probe_xlat = '0;
    fill_pool();
    new_spell();
    clear_reference();
    ftq_reset();

    // Run random traffic with resets in the middle of it
    apply_reset(2);
    next_reset = cycles / 10 + below(cycles / 10);
    for (int unsigned index = 0; index < cycles; index++) begin
      if (spell_left == 0) new_spell();
      spell_left--;
      if (index >= next_reset && (queue_q.size() > 0 || index >= next_reset + 50)) begin
        apply_reset(1 + below(4));
        next_reset = index + cycles / 10 + below(cycles / 10);
      end
      run_cycle();
      if (index % PROGRESS_STEP == PROGRESS_STEP - 1)
        $display("prefetch: cycle %0d, %0d checks, %0d lines queued, %0d probes, %0d errors", cycle,
                 checks, lines_queued, probes_made, errors);
    end

    // Require every cover point and the checks of every cycle
    floor_check("pf_restart_lines_queued", cover_restart_queued, 1500);
    floor_check("pf_recent_repeat", cover_recent_skip, 6000);
    floor_check("pf_same_cycle_repeat", cover_same_cycle_skip, 120);
    floor_check("pf_full_drop", cover_full_drop, 100);
    floor_check("pf_stale_drop", cover_stale_drop, 2000);
    floor_check("pf_restart_accept_flush", cover_restart_flush, 150);
    floor_check("pf_passed_line_probed", cover_passed_probe, 200);
    floor_check("pf_forced_probe", cover_forced_probe, 60);
    floor_check("pf_probe_tlb_miss", cover_probe_tlb_miss, 700);
    floor_check("pf_probe_fault", cover_probe_fault, 550);
    floor_check("pf_prefetch_miss", cover_prefetch_miss, 1600);
    floor_check("pf_compare_in_flush", cover_compare_flush, 150);
    floor_check("pf_back_to_back_probe", cover_back_to_back, 700);
    floor_check("pf_ahead_with_request", cover_ahead_with_request, 250);
    floor_check("pf_reset_traffic", cover_reset_traffic, 3);
    floor_check("pf_first_cycle_access", cover_first_access, 4);
    if (checks < 3 * cycles)
      report($sformatf("%0d checks, below the floor of %0d", checks, 3 * cycles));
    $display("prefetch: %0d checks, %0d lines queued, %0d probes, %0d errors", checks, lines_queued,
             probes_made, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d (%0d checks)", test, seed, checks);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d (%0d errors in %0d checks)", test, seed, errors, checks);
      $fatal(1);
    end
  end

endmodule
