// L2 model on the AXI4 read port

class dif_axi_model;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [PADDR_W-1:0]  addr;
    longint unsigned   ready_cycle;
    int                beat;
    bit [1:0]          resp;
    int                error_beat;
    bit                injected;
    longint unsigned   taken_cycle;
    longint unsigned   serial;
    bit                known;
    bit                prefetch;
  } burst_t;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_mem_image mem;
  dif_program oracle;

  int errors;
  burst_t bursts[$];
  bit id_busy[1 << AXI_ID_W];
  bit transient_lines[bit [PADDR_W-1:0]];
  // Injected errors sent on each line and not yet seen by the back end
  int failed_lines[bit [PADDR_W-1:0]];

  // Beat on the R channel, held until taken
  bit r_driving;
  int r_burst;

  // Previous AR request for the stability check
  bit ar_waiting;
  axi_ar_t ar_previous;

  // Cycle after the newest FENCE.I that the design accepted
  longint unsigned fence_end;

  int bursts_taken;
  int beats_sent;
  int error_responses;

  // Burst of the last address, told demand or prefetch by the event of the next cycle
  bit kind_pending;
  longint unsigned pending_serial;

  // Cycles from an address to its first beat
  longint unsigned first_beat_min;
  longint unsigned first_beat_max;

  // First bursts of a whole-burst run, printed as they complete
  localparam int BURSTS_SHOWN = 6;

  // Address cycle of the first burst of each line, for tests that fetch every line once
  longint unsigned line_fetched[bit [PADDR_W-1:0]];

  function new(virtual dif_ifu_if vif, dif_cfg cfg, dif_mem_image mem, dif_program oracle);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
    this.oracle = oracle;
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR [%0d] axi: %s", vif.cycle, message);
  endfunction

  // Pick main-code lines that answer with an error once
  function void choose_error_lines();
    for (int i = 0; i < cfg.axi_error_lines; i++) begin
      bit [63:0] va;
      va = dif_program::MAIN_BASE + 64'h40 * $urandom_range(0, 256);
      transient_lines[dif_program::line_of(oracle.code_pa(va))] = 1'b1;
    end
  endfunction

  bit was_active;

  task reset();
    bursts.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    r_driving = 1'b0;
    ar_waiting = 1'b0;
    kind_pending = 1'b0;
    vif.axi_ar_ready <= 1'b0;
    vif.axi_r_valid <= 1'b0;
  endtask

  // A burst with no beat due in the next cycles
  function bit burst_waiting(int cycles);
    foreach (bursts[i]) if (bursts[i].ready_cycle > vif.cycle + cycles) return 1'b1;
    return 1'b0;
  endfunction

  function void check_request(axi_ar_t ar);
    if (ar.len != 8'd1) fail($sformatf("len %0d, expected 1", ar.len));
    if (ar.size != 3'd5) fail($sformatf("size %0d, expected 5", ar.size));
    if (ar.burst != AXI_BURST_INCR) fail($sformatf("burst %0d, expected INCR", ar.burst));
    if (ar.cache != 4'b0010) fail($sformatf("cache %b, expected 0010", ar.cache));
    if (ar.prot != 3'b100) fail($sformatf("prot %b, expected 100", ar.prot));
    if (ar.addr[5:0] != 6'd0) fail($sformatf("address %h not line aligned", ar.addr));
    if (ar.id >= FILL_BUFFERS) fail($sformatf("id %0d beyond the fill buffers", ar.id));
    if (id_busy[ar.id]) fail($sformatf("second burst on id %0d", ar.id));
  endfunction

  // Answer a demand fill of an error site's line with an error now and then. Prefetches are left
  // good, because a prefetch with an error serves no block, and so are the bursts of the first
  // 16 cycles after a FENCE.I, which can still come from buffers that it discarded.
  function bit site_error(bit [PADDR_W-1:0] line);
    if (!oracle.l2_error_lines.exists(line) || vif.events.prefetch_issued) return 1'b0;
    if (vif.cycle < fence_end + 16) return 1'b0;
    return $urandom_range(0, 99) < cfg.l2_error_percent;
  endfunction

  function void accept_request(axi_ar_t ar);
    burst_t burst;
    bit [PADDR_W-1:0] line;
    check_request(ar);
    line = dif_program::line_of(ar.addr);
    if (cfg.axi_lines_once && line_fetched.exists(line))
      fail($sformatf("line %h fetched again, first address in cycle %0d", line,
                     line_fetched[line]));
    else if (cfg.axi_lines_once) line_fetched[line] = vif.cycle;
    burst.id = ar.id;
    burst.addr = line;
    burst.ready_cycle = vif.cycle + $urandom_range(cfg.axi_latency_min, cfg.axi_latency_max);
    burst.beat = 0;
    burst.resp = AXI_RESP_OKAY;
    burst.error_beat = -1;
    if (cfg.axi_first_beat > 0) burst.ready_cycle = vif.cycle + cfg.axi_first_beat - 1;
    burst.injected = 1'b0;
    burst.taken_cycle = vif.cycle;
    burst.serial = bursts_taken;
    burst.known = 1'b0;
    burst.prefetch = 1'b0;
    if (oracle.bad_line(line) || transient_lines.exists(line) || site_error(line)) begin
      burst.resp = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      burst.error_beat = $urandom_range(0, 1);
      if (!oracle.bad_line(line)) begin
        transient_lines.delete(line);
        burst.injected = 1'b1;
      end
      error_responses++;
    end
    id_busy[ar.id] = 1'b1;
    bursts.push_back(burst);
    kind_pending   = 1'b1;
    pending_serial = burst.serial;
    bursts_taken++;
  endfunction

  task drive_beat(int index);
    axi_r_t beat;
    burst_t burst;
    burst = bursts[index];
    beat.id = burst.id;
    beat.last = burst.beat == 1;
    beat.resp = (burst.error_beat == burst.beat) ? burst.resp : AXI_RESP_OKAY;
    for (int i = 0; i < 32; i++)
      beat.data[8*i+:8] = mem.read_byte_pa(burst.addr + 32 * burst.beat + i);
    if (burst.beat == 0) begin
      if (first_beat_max == 0 || vif.cycle + 1 - burst.taken_cycle < first_beat_min)
        first_beat_min = vif.cycle + 1 - burst.taken_cycle;
      if (vif.cycle + 1 - burst.taken_cycle > first_beat_max)
        first_beat_max = vif.cycle + 1 - burst.taken_cycle;
    end
    vif.axi_r <= beat;
    vif.axi_r_valid <= 1'b1;
    r_driving = 1'b1;
    r_burst = index;
  endtask

  task step(bit active);
    int ready_count;
    int pick;
    if (!active || !was_active) begin
      reset();
      was_active = active;
      if (!active) return;
    end

    // Take the beat of the cycle that ended
    if (r_driving) begin
      if (!vif.axi_r_ready) fail("r_ready low out of reset");
      if (vif.axi_r_ready) begin
        beats_sent++;
        bursts[r_burst].beat++;
        if (bursts[r_burst].beat == 2) begin
          if (cfg.axi_first_beat > 0 && bursts[r_burst].serial < BURSTS_SHOWN)
            $display("[%0d] axi: burst %0d of line %h (%s), address in cycle %0d, last beat in cycle %0d",
                     vif.cycle, bursts[r_burst].serial, bursts[r_burst].addr,
                     bursts[r_burst].prefetch ? "prefetch" : "demand", bursts[r_burst].taken_cycle,
                     vif.cycle);
          // Count the errors that reach a part, which a FENCE.I since the address prevents
          if (bursts[r_burst].injected && fence_end < bursts[r_burst].taken_cycle) begin
            if (!failed_lines.exists(bursts[r_burst].addr)) failed_lines[bursts[r_burst].addr] = 0;
            failed_lines[bursts[r_burst].addr]++;
          end
          id_busy[bursts[r_burst].id] = 1'b0;
          bursts.delete(r_burst);
        end
        r_driving = 1'b0;
      end
    end

    // Mark the burst of the last address from the prefetch event, which is registered
    if (kind_pending) begin
      foreach (bursts[i]) begin
        if (bursts[i].serial == pending_serial) begin
          bursts[i].known = 1'b1;
          bursts[i].prefetch = vif.events.prefetch_issued;
        end
      end
      kind_pending = 1'b0;
    end

    // Check and take the address request
    if (vif.redirect_valid && vif.redirect_ready && vif.redirect.cause == CAUSE_FENCE_I)
      fence_end = vif.cycle;
    if (ar_waiting && vif.axi_ar_valid && vif.axi_ar != ar_previous)
      fail("AR payload changed while waiting");
    if (vif.axi_ar_valid && vif.axi_ar_ready) accept_request(vif.axi_ar);
    ar_waiting = vif.axi_ar_valid && !vif.axi_ar_ready;
    ar_previous = vif.axi_ar;
    vif.axi_ar_ready <= $urandom_range(0, 99) < cfg.axi_ar_ready_percent;

    // Finish the burst whose first beat went out, else start the oldest one that is due
    if (!r_driving && cfg.axi_first_beat > 0) begin
      vif.axi_r_valid <= 1'b0;
      pick = -1;
      foreach (bursts[i]) if (bursts[i].beat == 1) pick = i;
      if (pick < 0) begin
        foreach (bursts[i]) begin
          if (bursts[i].ready_cycle <= vif.cycle) begin
            pick = i;
            break;
          end
        end
      end
      if (pick >= 0) drive_beat(pick);
    end

    // Send a beat of any burst whose latency has passed
    if (!r_driving && cfg.axi_first_beat == 0) begin
      vif.axi_r_valid <= 1'b0;
      ready_count = 0;
      foreach (bursts[i]) if (bursts[i].ready_cycle <= vif.cycle) ready_count++;
      if (ready_count > 0) begin
        pick = $urandom_range(0, ready_count - 1);
        foreach (bursts[i]) begin
          if (bursts[i].ready_cycle <= vif.cycle) begin
            if (pick == 0) begin
              drive_beat(i);
              break;
            end
            pick--;
          end
        end
      end
    end
  endtask

  // Demand bursts open now, as the prefetch event told them apart
  function int demand_open();
    int count;
    count = 0;
    foreach (bursts[i]) if (bursts[i].known && !bursts[i].prefetch) count++;
    return count;
  endfunction

  function void report();
    if (cfg.axi_first_beat > 0 && first_beat_max > 0) begin
      $display("axi: first beat %0d to %0d cycles after the address, whole bursts in order",
               first_beat_min, first_beat_max);
      if (first_beat_min != longint'(cfg.axi_first_beat))
        fail($sformatf("earliest first beat %0d cycles after its address, %0d set", first_beat_min,
                       cfg.axi_first_beat));
    end
    $display("axi: %0d bursts, %0d beats, %0d error responses, %0d errors", bursts_taken,
             beats_sent, error_responses, errors);
  endfunction

endclass
