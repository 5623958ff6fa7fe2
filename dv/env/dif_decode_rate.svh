// Decode path rate and its short cycles

// Every member is static, because constructing an object would draw a seed from the
// environment's thread and change the random stream of every other test
class dif_decode_rate;

  static int errors;
  static bit opened;
  static bit closed;
  static longint unsigned open_cycle;
  static longint unsigned close_cycle;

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
    longint unsigned short_total;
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
    short_total = 0;
    foreach (decode_short_cycles[cause]) short_total += decode_short_cycles[cause];
    $display("decode_rate: %0d cycles with fewer than %0d from decode", short_total, DECODE_WIDTH);
    for (int cause = 0; cause < DC_CAUSES; cause++) begin
      $display("decode_rate: %7d cycles %7d micro-ops short: %s", decode_short_cycles[cause],
               decode_short_uops[cause], cause_name(decode_cause_e'(cause)));
    end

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
