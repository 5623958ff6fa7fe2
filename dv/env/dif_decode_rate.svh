// Decode path rate and its short cycles

// Every member is static, because constructing an object would draw a seed from the
// environment's thread and change the random stream of every other test
class dif_decode_rate;

  static int errors;
  static bit opened;
  static bit closed;
  static longint unsigned open_cycle;
  static longint unsigned close_cycle;

  // First pass at the ports, from the instruction that opens the window to the SFENCE.VMA
  typedef enum int {
    PORT_RENAME,
    PORT_DEMAND,
    PORT_PREFETCH,
    PORT_IDLE,
    PORT_CAUSES
  } port_cause_e;

  localparam int SHORT_CYCLES_SHOWN = 20;

  static bit top_seen;
  static longint unsigned top_cycle;
  static longint unsigned top_taken;
  static longint unsigned top_short_cycles;
  static bit pass_opened;
  static bit pass_closed;
  static longint unsigned pass_open_cycle;
  static longint unsigned pass_close_cycle;
  static longint unsigned pass_open_index;
  static longint unsigned pass_close_index;
  static bit [63:0] pass_open_pc;
  static bit [63:0] pass_close_pc;
  static longint unsigned pass_instructions;
  static longint unsigned pass_cached;
  static int cycle_taken;
  static longint unsigned pass_short_cycles;
  static longint unsigned pass_short_instructions;
  static longint unsigned pass_empty_cycles;
  static longint unsigned pass_short_by[PORT_CAUSES];

  static function void fail(string message);
    errors++;
    $display("ERROR decode_rate: %s", message);
  endfunction

  static function string cause_name(decode_cause_e cause);
    case (cause)
      DC_REDIRECT: return "redirect, or refill after one";
      DC_QUEUE: return "micro-op queue full";
      DC_CACHED_WAIT: return "group cut at a waiting cached block";
      DC_FETCH: return "buffer short, fetch late with a request waiting";
      DC_PREDICTION_EMPTY: return "buffer short, no block predicted for fetch";
      DC_PREDICTION: return "buffer short, final prediction late in F3";
      DC_CACHED_F3: return "buffer short, cached block in F3";
      DC_SHORT_BLOCK: return "buffer short, block of fewer than six instructions";
      DC_WRITE_RULE: return "buffer short, write held for free entries";
      DC_ILLEGAL: return "lanes dropped after an illegal instruction";
      default: return "other";
    endcase
  endfunction

  static function string port_cause_name(port_cause_e cause);
    case (cause)
      PORT_RENAME: return "rename not ready";
      PORT_DEMAND: return "a demand fill open on the L2 port";
      PORT_PREFETCH: return "only prefetch fills open on the L2 port";
      default: return "no fill open on the L2 port";
    endcase
  endfunction

  // Print decode's short cycles by cause
  static function void print_decode_causes();
    longint unsigned short_total;
    short_total = 0;
    foreach (decode_short_cycles[cause]) short_total += decode_short_cycles[cause];
    $display("decode_rate: %0d cycles with fewer than %0d from decode", short_total, DECODE_WIDTH);
    for (int cause = 0; cause < DC_CAUSES; cause++) begin
      $display("decode_rate: %7d cycles %7d micro-ops short: %s", decode_short_cycles[cause],
               decode_short_uops[cause], cause_name(decode_cause_e'(cause)));
    end
  endfunction

  // Place each checked instruction of the first pass in the cycle in which rename took it
  static function void take(dif_cfg cfg, longint unsigned index, path_entry_t expected,
                            bit cached, longint unsigned cycle);
    if (!cfg.measure_cold_pass || pass_closed) return;
    if (!top_seen) begin
      top_seen  = 1'b1;
      top_cycle = cycle;
    end
    if (!pass_opened && index >= longint'(cfg.cold_window_start)) begin
      pass_opened = 1'b1;
      pass_open_cycle = cycle;
      pass_open_index = index;
      pass_open_pc = expected.pc;
      $display("[%0d] cold_pass: window opens at instruction %0d (pc %h)", cycle, index,
               expected.pc);
    end
    if (expected.kind == K_SFENCE && pass_opened) begin
      pass_closed = 1'b1;
      pass_close_cycle = cycle;
      pass_close_index = index;
      pass_close_pc = expected.pc;
      $display("[%0d] cold_pass: window closes at the SFENCE.VMA, instruction %0d (pc %h)", cycle,
               index, expected.pc);
      return;
    end
    top_taken++;
    cycle_taken++;
    if (!pass_opened) return;
    pass_instructions++;
    if (cached) pass_cached++;
  endfunction

  // Count the cycle that ended if it lies in the pass, and keep the probe's window with the
  // window of the ports. The cycle in which rename takes the SFENCE.VMA ends the pass and is not
  // counted.
  static function void port_step(dif_cfg cfg, virtual dif_ifu_if vif, dif_axi_model axi);
    port_cause_e cause;
    if (!cfg.measure_cold_pass) return;
    decode_window = pass_opened && !pass_closed;
    if (!top_seen || pass_closed) return;
    if (cycle_taken < DECODE_WIDTH) begin
      if (!vif.uop_ready) cause = PORT_RENAME;
      else if (axi.demand_open() > 0) cause = PORT_DEMAND;
      else if (axi.bursts.size() > 0) cause = PORT_PREFETCH;
      else cause = PORT_IDLE;
      if (pass_opened) begin
        pass_short_cycles++;
        pass_short_instructions += longint'(DECODE_WIDTH - cycle_taken);
        pass_short_by[cause]++;
        if (vif.uop_valid == '0) pass_empty_cycles++;
      end else begin
        top_short_cycles++;
      end

      // Print the first short cycles with their cycle
      if (pass_short_cycles + top_short_cycles <= SHORT_CYCLES_SHOWN)
        $display("[%0d] cold_pass: %0d instructions taken %s the window, %0d from the top, with %s",
                 vif.cycle, cycle_taken, pass_opened ? "in" : "before", top_taken,
                 port_cause_name(cause));
    end
    cycle_taken = 0;
  endfunction

  static function void port_report(dif_cfg cfg);
    real rate;
    if (!cfg.measure_cold_pass) return;
    if (!pass_opened) begin
      fail($sformatf("first-pass window never opened at instruction %0d", cfg.cold_window_start));
      return;
    end
    if (!pass_closed) begin
      fail("first-pass window never reached the SFENCE.VMA");
      return;
    end
    if (pass_close_cycle <= pass_open_cycle) begin
      fail($sformatf("first-pass window of %0d cycles", pass_close_cycle - pass_open_cycle));
      return;
    end
    rate = real'(pass_instructions) / real'(pass_close_cycle - pass_open_cycle);
    $display("cold_pass: window from instruction %0d (pc %h) in cycle %0d to the SFENCE.VMA (instruction %0d, pc %h) in cycle %0d",
             pass_open_index, pass_open_pc, pass_open_cycle, pass_close_index, pass_close_pc,
             pass_close_cycle);
    $display("cold_pass: %0d instructions in %0d cycles at the ports, %0d from the micro-op cache",
             pass_instructions, pass_close_cycle - pass_open_cycle, pass_cached);
    $display("cold_pass: %0d cycles below %0d, %0d instructions short, %0d of them with the bus empty",
             pass_short_cycles, DECODE_WIDTH, pass_short_instructions, pass_empty_cycles);
    for (int cause = 0; cause < PORT_CAUSES; cause++) begin
      $display("cold_pass: %7d cycles below %0d with %s", pass_short_by[cause], DECODE_WIDTH,
               port_cause_name(port_cause_e'(cause)));
    end
    $display("decode_rate: %0d micro-ops from decode in the %0d cycles of the probe's window",
             decode_window_uops, decode_window_cycles);
    print_decode_causes();
    $display("cold_pass: from the top, %0d instructions in %0d cycles, %0.2f per cycle, %0d cycles below %0d, not checked",
             pass_close_index, pass_close_cycle - top_cycle,
             real'(pass_close_index) / real'(pass_close_cycle - top_cycle),
             top_short_cycles + pass_short_cycles, DECODE_WIDTH);
    $display("rate: %0.2f instructions per cycle on the first pass (target %0.2f)", rate,
             cfg.cold_rate_target);

    if (pass_instructions < longint'(cfg.cold_window_min))
      fail($sformatf("window holds %0d instructions, at least %0d expected", pass_instructions,
                     cfg.cold_window_min));
    if (pass_cached != 0)
      fail($sformatf("%0d micro-ops of the window came from the micro-op cache, none expected",
                     pass_cached));
    if (rate < cfg.cold_rate_target)
      fail($sformatf("first-pass rate %0.2f below the target %0.2f", rate, cfg.cold_rate_target));
  endfunction

  // Open the window at its first instruction and close it at its last
  static function void step(dif_cfg cfg, longint unsigned checked, longint unsigned cycle);
    if (cfg.decode_window_end == 0) return;
    if (!opened && checked >= longint'(cfg.decode_window_start)) begin
      opened = 1'b1;
      open_cycle = cycle;
      $display("[%0d] decode_rate: window opens at instruction %0d", cycle, checked);
    end
    if (opened && !closed && checked >= longint'(cfg.decode_window_end)) begin
      closed = 1'b1;
      close_cycle = cycle;
      $display("[%0d] decode_rate: window closes at instruction %0d", cycle, checked);
    end
    decode_window = opened && !closed;
  endfunction

  static function void report(dif_cfg cfg);
    real rate;
    if (cfg.decode_window_end == 0) return;
    if (!closed) begin
      fail($sformatf("window of instructions %0d to %0d never closed", cfg.decode_window_start,
                     cfg.decode_window_end));
      return;
    end
    if (decode_window_cycles == 0) begin
      fail("the probe in delivery counted no cycle of the window");
      return;
    end
    rate = real'(decode_window_uops) / real'(decode_window_cycles);
    $display("decode_rate: window of instructions %0d to %0d, cycles %0d to %0d",
             cfg.decode_window_start, cfg.decode_window_end, open_cycle, close_cycle);
    $display("decode_rate: %0d micro-ops from decode in %0d cycles, %0d from the micro-op cache",
             decode_window_uops, decode_window_cycles, decode_window_cached);

    // Print the short cycles by cause
    print_decode_causes();

    if (cfg.decode_rate_target > 0.0) begin
      $display("rate: %0.2f instructions per cycle from the decode path in steady state (target %0.2f)",
               rate, cfg.decode_rate_target);
      if (rate < cfg.decode_rate_target)
        fail($sformatf("decode path rate %0.2f below the target %0.2f", rate,
                       cfg.decode_rate_target));
    end else begin
      $display("decode_rate: %0.2f micro-ops per cycle from decode over the window", rate);
    end
    if (cfg.decode_only && decode_window_cached != 0)
      fail($sformatf("%0d micro-ops of the window came from the micro-op cache, none expected",
                     decode_window_cached));
  endfunction

endclass
