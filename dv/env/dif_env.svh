// Test environment: models, reset, watchdog and verdict

class dif_env;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_mem_image mem;
  dif_program oracle;
  dif_axi_model axi;
  dif_tlb_model tlb;
  dif_backend backend;
  dif_pred_model pred;
  dif_cost_checker cost;
  dif_cover cover_monitor;
  dif_rule_monitor rules;
  dif_train_monitor train;
  dif_uop_cache_monitor uc;
  dif_sweep_check sweep;

  int errors;
  int reset_cycles_left;
  int resets_done;
  bit active;
  bit reset_sampled;
  longint unsigned next_report;

  // Event counts
  longint unsigned event_count[string];

  function new(virtual dif_ifu_if vif);
    this.vif = vif;
    cfg = new();
    mem = new();
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR [%0d] env: %s", vif.cycle, message);
  endfunction

  // Plusargs: TEST, SEED, TRACE, IMAGE, DUMP
  function bit configure();
    string test;
    string dump;
    int unsigned seed;
    test = "smoke";
    seed = 1;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("SEED=%d", seed));
    if ($value$plusargs("TRACE=%s", cfg.trace_file)) test = "replay";
    void'($value$plusargs("IMAGE=%s", cfg.image_file));
    if ($value$plusargs("DUMP=%s", dump)) cfg.dump_ftq = dump == "ftq";
    cfg.seed = seed;
    void'($urandom(seed));
    if (!cfg.apply_test(test)) begin
      cfg.name = test;
      fail($sformatf("unknown test %s", test));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit build();
    oracle = new(cfg, mem);
    if (cfg.name == "replay") begin
      int count;
      if (cfg.image_file == "" || cfg.trace_file == "") begin
        fail("replay needs +IMAGE and +TRACE");
        return 1'b0;
      end
      count = mem.load_hex(cfg.image_file);
      if (count <= 0) begin
        fail($sformatf("image %s not read", cfg.image_file));
        return 1'b0;
      end
      cfg.instructions = oracle.load_trace(cfg.trace_file);
      if (cfg.instructions <= 0) begin
        fail($sformatf("trace %s not read", cfg.trace_file));
        return 1'b0;
      end
      cfg.watchdog_cycles = 20000;
      cfg.max_cycles = 200 * cfg.instructions + 50000;
      $display("env: replay of %0d instructions from %s, %0d image bytes", cfg.instructions,
               cfg.trace_file, count);
    end else begin
      oracle.generate_image();
      $display("env: test %s seed %0d, oracle at %h, %0d image bytes", cfg.name, cfg.seed,
               oracle.start_pc, mem.bytes.size());
    end
    axi = new(vif, cfg, mem, oracle);
    axi.choose_error_lines();
    tlb = new(vif, cfg, mem);
    backend = new(vif, cfg, oracle, mem, axi, tlb);
    pred = new(vif, mem);
    pred.faults = oracle;
    pred.seed = cfg.seed;
    pred.u_reset_period = u_reset_period;
    pred.dump = cfg.dump_ftq;
    cost = new(vif, mem);
    cost.seed = cfg.seed;
    cost.pred = pred;
    cover_monitor = new(vif);
    cover_monitor.pred = pred;
    rules = new(vif, cfg, oracle, backend);
    train = new(vif, cfg, oracle, backend, pred);
    backend.rules = rules;
    uc = new(vif, cfg);
    uc.backend = backend;
    backend.uc = uc;
    cover_monitor.uc = uc;
    backend.cover_monitor = cover_monitor;
    dif_loop_shapes::init(cfg, oracle);
    sweep = new(vif);
    return 1'b1;
  endfunction

  task drive_idle();
    vif.rst_n <= 1'b0;
    vif.hart_id <= 64'(cfg.seed % 8);
    vif.reset_vector <= oracle.start_pc[VADDR_W-1:0];
    vif.uop_ready <= 1'b0;
    vif.redirect_valid <= 1'b0;
    vif.redirect <= '0;
    vif.commit_valid <= 1'b0;
    vif.commit <= '0;
    vif.axi_ar_ready <= 1'b0;
    vif.axi_r_valid <= 1'b0;
    vif.axi_r <= '0;
    vif.tlb_req_ready <= 1'b0;
    vif.tlb_resp_valid <= 1'b0;
    vif.tlb_resp <= '0;
    vif.priv <= cfg.regimes[0].priv;
    vif.satp <= '0;
  endtask

  // Change the reset shortly after the clock edge, as a reset synchronizer would, so that no
  // simulator can order it before the flops that sample this edge
  task automatic drive_reset(bit level);
    fork
      begin
        #0.1;
        vif.rst_n = level;
      end
    join_none
  endtask

  // Outputs that must stay low while the block is in reset
  function void check_quiet();
    if (vif.uop_valid !== '0) fail($sformatf("uop_valid %b in reset", vif.uop_valid));
    if (vif.redirect_ready !== 1'b0) fail("redirect_ready not low in reset");
    if (vif.axi_ar_valid !== 1'b0) fail("axi_ar_valid not low in reset");
    if (vif.axi_r_ready !== 1'b0) fail("axi_r_ready not low in reset");
    if (vif.tlb_req_valid !== 1'b0) fail("tlb_req_valid not low in reset");
  endfunction

  function void count_events();
    perf_events_t events;
    events = vif.events;
    if (events.uop_cache_access) event_count["uop_cache_access"]++;
    if (events.uop_cache_hit) event_count["uop_cache_hit"]++;
    if (events.icache_access) event_count["icache_access"]++;
    if (events.icache_miss) event_count["icache_miss"]++;
    if (events.itlb_access) event_count["itlb_access"]++;
    if (events.itlb_miss) event_count["itlb_miss"]++;
    if (events.fill_issued) event_count["fill_issued"]++;
    if (events.prefetch_issued) event_count["prefetch_issued"]++;
    if (events.override_p2) event_count["override_p2"]++;
    if (events.override_p3) event_count["override_p3"]++;
    if (events.override_p4) event_count["override_p4"]++;
    if (events.l2_read_lost) event_count["l2_read_lost"]++;
    if (events.ras_full) event_count["ras_full"]++;
    if (events.redirect_predecode) event_count["redirect_predecode"]++;
    if (events.redirect_backend) event_count["redirect_backend"]++;
    if (events.ftq_full) event_count["ftq_full"]++;
    if (events.bus_stall) event_count["bus_stall"]++;
    if (events.bus_empty) event_count["bus_empty"]++;
  endfunction

  // Bit of each event in events_o, as the interface numbers them
  function void check_event_bits();
    perf_events_t events;
    if ($bits(perf_events_t) != 21)
      fail($sformatf("events_o has %0d bits, 21 expected", $bits(perf_events_t)));
    events = '0;
    events.uop_cache_committed = 1'b1;
    check_event_bit(events, 20, "uop_cache_committed");
    events = '0;
    events.block_predicted = 1'b1;
    check_event_bit(events, 19, "block_predicted");
    events = '0;
    events.override_p2 = 1'b1;
    check_event_bit(events, 18, "override_p2");
    events = '0;
    events.override_p3 = 1'b1;
    check_event_bit(events, 17, "override_p3");
    events = '0;
    events.override_p4 = 1'b1;
    check_event_bit(events, 16, "override_p4");
    events = '0;
    events.redirect_backend = 1'b1;
    check_event_bit(events, 15, "redirect_backend");
    events = '0;
    events.redirect_predecode = 1'b1;
    check_event_bit(events, 14, "redirect_predecode");
    events = '0;
    events.ftq_full = 1'b1;
    check_event_bit(events, 13, "ftq_full");
    events = '0;
    events.ras_full = 1'b1;
    check_event_bit(events, 12, "ras_full");
    events = '0;
    events.l2_read_lost = 1'b1;
    check_event_bit(events, 11, "l2_read_lost");
    events = '0;
    events.icache_access = 1'b1;
    check_event_bit(events, 10, "icache_access");
    events = '0;
    events.icache_miss = 1'b1;
    check_event_bit(events, 9, "icache_miss");
    events = '0;
    events.itlb_access = 1'b1;
    check_event_bit(events, 8, "itlb_access");
    events = '0;
    events.itlb_miss = 1'b1;
    check_event_bit(events, 7, "itlb_miss");
    events = '0;
    events.fill_issued = 1'b1;
    check_event_bit(events, 6, "fill_issued");
    events = '0;
    events.prefetch_issued = 1'b1;
    check_event_bit(events, 5, "prefetch_issued");
    events = '0;
    events.uop_cache_access = 1'b1;
    check_event_bit(events, 4, "uop_cache_access");
    events = '0;
    events.uop_cache_hit = 1'b1;
    check_event_bit(events, 3, "uop_cache_hit");
    events = '0;
    events.bus_stall = 1'b1;
    check_event_bit(events, 2, "bus_stall");
    events = '0;
    events.bus_empty = 1'b1;
    check_event_bit(events, 1, "bus_empty");
    events = '0;
    events.block_committed = 1'b1;
    check_event_bit(events, 0, "block_committed");
  endfunction

  function void check_event_bit(perf_events_t events, int position, string name);
    if (events != perf_events_t'(1 << position))
      fail($sformatf("event %s is not bit %0d of events_o", name, position));
  endfunction

  function longint unsigned count_of(string name);
    return event_count.exists(name) ? event_count[name] : 0;
  endfunction

  // Reset sequencing: the level that rst_n takes for the coming cycle
  function bit next_active();
    int step;
    if (reset_cycles_left > 0) begin
      reset_cycles_left--;
      return reset_cycles_left == 0;
    end
    // Hold the reset for a burst that stays open past the reset edge, or give up after a
    // quarter of a step and reset anyway
    step = cfg.instructions / (cfg.mid_resets + 1);
    if (resets_done < cfg.mid_resets && backend.checked >= longint'(step * (resets_done + 1)) &&
        (axi.burst_waiting(2) || backend.checked >= longint'(step * (resets_done + 1) + step / 4))) begin
      resets_done++;
      reset_cycles_left = $urandom_range(2, 6);
      $display("[%0d] env: reset %0d of %0d in mid-traffic for %0d cycles, %0d bursts open", vif.cycle,
               resets_done, cfg.mid_resets, reset_cycles_left, axi.bursts.size());
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void print_statistics();
    longint unsigned instructions;
    $display("stats: %0d instructions on the correct path in %0d cycles", backend.checked,
             vif.cycle);
    instructions = backend.checked > 0 ? backend.checked : 1;
    $display("stats: %0d mispredicts, %0.2f MPKI", backend.mispredicts_total,
             1000.0 * backend.mispredicts_total / instructions);
    foreach (backend.mispredicts[provider])
      $display("stats:   %s %6d mispredicts, %0.2f MPKI", provider,
               backend.mispredicts[provider], 1000.0 * backend.mispredicts[provider] / instructions);
    pred.print_mpki();
    cost.print_override_bubbles();
    for (int i = 0; i < 6; i++) begin
      if (backend.bubble_count[i] > 0)
        $display("stats: %s redirects %6d, first micro-op %0.2f cycles after (min %0d, max %0d)",
                 dif_backend::cause_name(i), backend.redirects_by_cause[i],
                 real'(backend.bubble_sum[i]) / backend.bubble_count[i], backend.bubble_min[i],
                 backend.bubble_max[i]);
    end
    $display("cover: split_branch_itlb_miss %0d", backend.split_branch_itlb_miss);
    cover_monitor.report();
    if (count_of("uop_cache_access") == 0)
      $display("stats: micro-op cache not built (no lookup event)");
    else
      $display("stats: micro-op cache tag hit rate %0.1f%% of %0d lookups",
               100.0 * count_of("uop_cache_hit") / count_of("uop_cache_access"),
               count_of("uop_cache_access"));
    $display("stats: icache %0d lookups %0d misses, itlb %0d lookups %0d misses, %0d P2 overrides, %0d predecode redirects",
             count_of("icache_access"), count_of("icache_miss"), count_of("itlb_access"),
             count_of("itlb_miss"), count_of("override_p2"), count_of("redirect_predecode"));
    $display("stats: %0d demand fills, %0d prefetch fills", count_of("fill_issued"),
             count_of("prefetch_issued"));
    $display("stats: %0d P3 overrides, %0d cycles of P1 waiting on a full return stack buffer",
             count_of("override_p3"), count_of("ras_full"));
    $display("stats: %0d P4 overrides, %0d lost L2 reads", count_of("override_p4"),
             count_of("l2_read_lost"));
    uc.print_statistics(backend.checked, backend.commits);
  endfunction

  task run();
    bit finished;
    check_event_bits();
    if (!configure() || !build()) begin
      finish_test();
      return;
    end
    drive_idle();

    // Give the reset a falling edge after time zero, so that no process misses it
    vif.rst_n <= 1'b1;
    #0.2;
    vif.rst_n <= 1'b0;
    fork
      pred.run();
      cost.run();
      cover_monitor.run();
      rules.run();
      train.run();
      sweep.run();
    join_none

    // Run the cycle loop from the reset at time zero
    reset_cycles_left = 10;
    active = 1'b0;
    next_report = 2000;
    finished = 1'b0;
    while (!finished) begin
      @(posedge vif.clk);
      // Check that the rename bus stays empty in the first cycle after reset
      if (reset_sampled && vif.rst_n && vif.uop_valid !== '0)
        fail($sformatf("uop_valid %b in the first cycle after reset", vif.uop_valid));
      reset_sampled = !vif.rst_n;
      if (reset_sampled) check_quiet();
      else count_events();
      dif_loop_shapes::step(vif);

      // Reset the block before each loop shape after the first, and start it from the shape
      if (dif_loop_shapes::reset_due()) begin
        oracle.start_pc = dif_loop_shapes::next_entry();
        vif.reset_vector <= oracle.start_pc[VADDR_W-1:0];
        reset_cycles_left = 5;
        $display("[%0d] env: reset for the next loop shape at %h", vif.cycle, oracle.start_pc);
      end
      active = next_active();
      if (active != vif.rst_n) drive_reset(active);
      uc.sample();
      axi.step(active);
      tlb.step(active);
      backend.step(active);
      dif_decode_rate::step(cfg, backend.checked, vif.cycle);
      dif_decode_rate::port_step(cfg, vif, axi);

      if (vif.cycle >= next_report) begin
        $display("[%0d] env: %0d of %0d instructions checked, %0d errors", vif.cycle,
                 backend.checked, cfg.instructions, total_errors());
        next_report += 5000;
      end
      if (backend.checked >= cfg.instructions && cfg.instructions > 0) finished = 1'b1;
      if (oracle.done_replay()) finished = 1'b1;
      if (cfg.uc_shape_blocks.size() > 0 && dif_loop_shapes::finished()) finished = 1'b1;
      if (active && vif.cycle > backend.last_progress + cfg.watchdog_cycles) begin
        path_entry_t expected;
        expected = oracle.peek();
        fail($sformatf("no progress for %0d cycles at %0d of %0d instructions, expected pc %h",
                       cfg.watchdog_cycles, backend.checked, cfg.instructions, expected.pc));
        finished = 1'b1;
      end
      if (vif.cycle >= cfg.max_cycles) begin
        fail($sformatf("cycle limit %0d reached", cfg.max_cycles));
        finished = 1'b1;
      end
      if (total_errors() >= cfg.max_errors) begin
        $display("[%0d] env: stopping after %0d errors", vif.cycle, total_errors());
        finished = 1'b1;
      end
    end

    // Let the last commits and responses through
    uc.measuring = 1'b0;
    repeat (20) begin
      @(posedge vif.clk);
      uc.sample();
      axi.step(1'b1);
      tlb.step(1'b1);
      backend.step(1'b1);
    end
    finish_test();
  endtask

  function int total_errors();
    int total;
    total = errors;
    if (axi != null) total += axi.errors;
    if (tlb != null) total += tlb.errors;
    if (backend != null) total += backend.errors;
    if (pred != null) total += pred.errors;
    if (cost != null) total += cost.errors;
    if (cover_monitor != null) total += cover_monitor.errors;
    if (rules != null) total += rules.errors;
    if (train != null) total += train.errors;
    if (uc != null) total += uc.errors;
    if (sweep != null) total += sweep.errors;
    total += dif_decode_rate::errors;
    total += dif_loop_shapes::errors;
    return total;
  endfunction

  function void finish_test();
    int total;
    if (backend != null) begin
      axi.report();
      tlb.report();
      backend.report();
      pred.report();
      cost.report();
      rules.report();
      train.report();
      uc.report();
      sweep.report();
      print_statistics();
      if (oracle.replay) $display("replay: %0d micro-ops checked", backend.checked);
      dif_decode_rate::report(cfg);
      dif_loop_shapes::report();
      dif_decode_rate::port_report(cfg);
      if (cover_monitor.p4_after_override < longint'(cfg.min_p4_after_override))
        fail($sformatf("%0d P4 overrides of a block that P2 or P3 overrode, at least %0d expected",
                       cover_monitor.p4_after_override, cfg.min_p4_after_override));
      if (cover_monitor.p4_stale_after_override < longint'(cfg.min_p4_stale_after_override))
        fail($sformatf("%0d P4 overrides from the block's own stale L2 entry after a P2 or P3 override, at least %0d expected",
                       cover_monitor.p4_stale_after_override, cfg.min_p4_stale_after_override));
      if (cover_monitor.fault_branch_seen < longint'(cfg.min_fault_branch_seen))
        fail($sformatf("%0d blocks trained with a branch behind the fault micro-op that rename took, at least %0d expected",
                       cover_monitor.fault_branch_seen, cfg.min_fault_branch_seen));
      if (cover_monitor.fault_branch_withdrawn < longint'(cfg.min_fault_branch_withdrawn))
        fail($sformatf("%0d blocks trained with a branch behind a withdrawn fetch fault, at least %0d expected",
                       cover_monitor.fault_branch_withdrawn, cfg.min_fault_branch_withdrawn));
      if (cover_monitor.l2_fault_branch_seen < longint'(cfg.min_l2_fault_branch_seen))
        fail($sformatf("%0d blocks trained with a branch behind an L2 error whose fault micro-op rename took, at least %0d expected",
                       cover_monitor.l2_fault_branch_seen, cfg.min_l2_fault_branch_seen));
      if (cover_monitor.l2_fault_branch_withdrawn < longint'(cfg.min_l2_fault_branch_withdrawn))
        fail($sformatf("%0d blocks trained with a branch behind a withdrawn L2 error, at least %0d expected",
                       cover_monitor.l2_fault_branch_withdrawn, cfg.min_l2_fault_branch_withdrawn));
      if (cover_monitor.reset_on_cached_bus < longint'(cfg.min_cached_bus_resets))
        fail($sformatf("%0d resets while cached micro-ops were on the bus, at least %0d expected",
                       cover_monitor.reset_on_cached_bus, cfg.min_cached_bus_resets));
      if (pred.epoch_allocs < longint'(cfg.min_epoch_allocs))
        fail($sformatf("%0d TAGE allocations placed by the block epoch, at least %0d expected",
                       pred.epoch_allocs, cfg.min_epoch_allocs));
      if (pred.stale_allocs < longint'(cfg.min_stale_allocs))
        fail($sformatf("%0d TAGE allocations placed by a stale forwarded write, at least %0d expected",
                       pred.stale_allocs, cfg.min_stale_allocs));
      if (count_of("prefetch_issued") < cfg.min_prefetches)
        fail($sformatf("%0d prefetch fills, at least %0d expected while fetch waits on long fills",
                       count_of("prefetch_issued"), cfg.min_prefetches));
      if (cfg.measure_rate) begin
        real rate;
        rate = 0.0;
        if (backend.rate_end_cycle > backend.rate_start_cycle)
          rate = real'(backend.rate_end_count - backend.rate_start_count) /
                 real'(backend.rate_end_cycle - backend.rate_start_cycle);
        $display("rate: %0.2f instructions per cycle on straight-line code (target %0.1f)", rate,
                 cfg.rate_target);
        if (rate < cfg.rate_target)
          fail($sformatf("rate %0.2f below the target %0.1f", rate, cfg.rate_target));
      end
    end
    total = total_errors();
    if (total == 0) begin
      $display("TEST PASSED %s seed %0d", cfg.name, cfg.seed);
    end else begin
      $display("TEST FAILED %s seed %0d (%0d errors)", cfg.name, cfg.seed, total);
      $fatal(1, "%0d errors", total);
    end
  endfunction

endclass
