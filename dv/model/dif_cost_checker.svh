// Redirect cost checker

class dif_cost_checker;

  virtual dif_ifu_if vif;
  dif_mem_pkg::dif_mem_image mem;

  int errors;
  int max_messages = 40;
  int messages;
  bit verbose;

  // Successor P1 that the prediction side owes
  typedef struct {
    cost_class_e      kind;
    longint unsigned  start;
    longint unsigned  due;
    bit [VADDR_W-1:0] target;
  } p1_wait_t;

  // Back-end redirect waiting for its first micro-op
  typedef struct {
    longint unsigned  start;
    bit [VADDR_W-1:0] target;
    bit               in_sweep;
    bit               p1_seen;
    bit [VADDR_W-1:0] pages[2];
    bit [PADDR_W-1:0] lines[2];
    bit               line_known[2];
    bit               tlb_miss;
    bit               tlb_inflight;
    int               tlb_miss_page;
    bit [VADDR_HI_W-1:0] target_hi;
    bit               tlb_done;
    longint unsigned  tlb_resp_cycle;
    bit               recent_part[2];
    int               block_idx;
    bit               block_end_known;
    bit [OFFSET_W-1:0] block_end;
    longint unsigned  recent_fill_cycle;
    bit               address_fault;
    bit               fill_wait[2];
    bit               fill_done[2];
    longint unsigned  fill_last_cycle[2];
    int               fill_id[2];
  } backend_wait_t;

  p1_wait_t      p1_waits[$];
  bit            backend_active;
  backend_wait_t backend;

  // Fills and TLB requests in flight
  bit [PADDR_W-1:0] fill_line[FILL_BUFFERS];
  bit               fill_open[FILL_BUFFERS];
  bit               tlb_open;
  longint unsigned  recent_fill[bit [PADDR_W-1:0]];
  bit [VPN_W-1:0]   tlb_vpn;

  // Counts and bubbles per class
  longint unsigned class_count[COST_CLASSES];
  longint unsigned class_bubbles[COST_CLASSES];
  longint unsigned ftq_full_cycles;

  bit sweep_seen;

  function new(virtual dif_ifu_if bus, dif_mem_pkg::dif_mem_image image);
    vif = bus;
    mem = image;
    errors = 0;
    messages = 0;
    foreach (class_count[i]) begin
      class_count[i] = 0;
      class_bubbles[i] = 0;
    end
    ftq_full_cycles = 0;
    verbose = $test$plusargs("COST_TRACE");
    reset_state();
  endfunction

  function void reset_state();
    p1_waits.delete();
    backend_active = 0;
    foreach (fill_open[i]) fill_open[i] = 0;
    tlb_open = 0;
    recent_fill.delete();
  endfunction

  function void fail(longint unsigned cycle, string text);
    errors++;
    if (messages < max_messages) $error("cost_checker cycle %0d: %s", cycle, text);
    else if (messages == max_messages) $error("cost_checker: further failures counted only");
    messages++;
  endfunction

  function void count(cost_class_e kind, longint unsigned bubbles);
    class_count[kind]++;
    class_bubbles[kind] += bubbles;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  // Cycle numbers from the cycle a cost is counted from
  function void sample();
    longint unsigned cycle;
    trace_t tr;
    if (!vif.rst_n) begin
      reset_state();
      return;
    end
    cycle = vif.cycle;
    tr = vif.trace;
    if (vif.events.ftq_full) ftq_full_cycles++;

    if (verbose) print_ports(cycle);
    check_p1_waits(cycle, tr);
    watch_memory(cycle);
    if (backend_active) check_backend(cycle, tr);

    // New events of this cycle
    if (tr.alloc_valid && tr.alloc_pred.btb_src == SRC_L0 && tr.alloc_pred.taken) begin
      if (tr.redirect_valid) count(COST_SQUASHED, 0);
      else p1_waits.push_back('{COST_L0_TAKEN, cycle, cycle + 1, tr.alloc_pred.target});
    end
    if (tr.redirect_valid) begin
      case (tr.redirect_src)
        RSRC_P2:
          p1_waits.push_back('{COST_P2, cycle - 1, cycle + 1, tr.redirect_target});
        RSRC_PREDECODE:
          p1_waits.push_back('{COST_PREDECODE, cycle - 1, cycle + 1, tr.redirect_target});
        RSRC_RESET:
          p1_waits.push_back('{COST_RESET, cycle, cycle + 1, tr.redirect_target});
        RSRC_BACKEND: ;
        default:
          fail(cycle, $sformatf("redirect from %s, which no built stage raises",
                                tr.redirect_src.name()));
      endcase
    end
    if (vif.redirect_valid && vif.redirect_ready) start_backend(cycle, tr);
  endfunction

  // P1 of the successor block
  function void check_p1_waits(longint unsigned cycle, trace_t tr);
    p1_wait_t keep[$];
    foreach (p1_waits[n]) begin
      p1_wait_t w;
      w = p1_waits[n];
      if (w.due != cycle) begin
        keep.push_back(w);
        continue;
      end
      if (tr.alloc_valid && tr.alloc_pred.start == w.target) begin
        count(w.kind, w.due - w.start - 1);
      end else if (!tr.alloc_valid && tr.redirect_valid) begin
        // P1 never allocates in a cycle that a redirect wins, and the winner replaces the successor
        count(COST_SQUASHED, 0);
      end else if (!tr.alloc_valid && vif.events.ftq_full) begin
        count(COST_FTQ_FULL, 0);
      end else if (!tr.alloc_valid && tr.sweep_busy) begin
        count(COST_SWEEP, 0);
      end else begin
        fail(cycle, $sformatf("%s from cycle %0d: successor %h not in P1 at cycle %0d (%s)",
                              w.kind.name(), w.start, w.target, cycle,
                              tr.alloc_valid ? $sformatf("P1 has %h", tr.alloc_pred.start) :
                                               "P1 idle"));
      end
    end
    p1_waits = keep;
  endfunction

  // The first block reads the 32 bytes from the target, in one or two lines and pages
  function void start_backend(longint unsigned cycle, trace_t tr);
    bit [VADDR_W-1:0] last_parcel;
    bit [PADDR_W-1:0] pa;
    if (backend_active) count(COST_SUPERSEDED, 0);
    backend = '{default: 0};
    backend.start = cycle;
    backend.target = vif.redirect.target;
    backend.target_hi = vif.redirect.target_hi;
    backend.in_sweep = tr.sweep_busy;
    last_parcel = backend.target + VADDR_W'(BLOCK_BYTES - 2);
    backend.pages[0] = backend.target;
    backend.pages[1] = last_parcel;
    backend.address_fault = address_faults({vif.redirect.target_hi, vif.redirect.target});
    backend.line_known[0] = port_to_pa({vif.redirect.target_hi, vif.redirect.target}, pa);
    backend.lines[0] = pa >> 6;
    backend.line_known[1] = port_to_pa({vif.redirect.target_hi, last_parcel}, pa);
    backend.lines[1] = pa >> 6;
    backend_active = 1;

    // A fill or TLB miss already in flight can serve the target, except after FENCE.I,
    // which makes every open fill discard its line
    for (int part = 0; part < 2; part++) begin
      if (vif.redirect.cause == CAUSE_FENCE_I) break;
      if (backend.line_known[part] && recent_fill.exists(backend.lines[part]) &&
          recent_fill[backend.lines[part]] + 32 > cycle) begin
        backend.recent_part[part] = 1;
        backend.recent_fill_cycle = recent_fill[backend.lines[part]];
      end
      for (int id = 0; id < FILL_BUFFERS; id++) begin
        if (fill_open[id] && backend.line_known[part] && fill_line[id] == backend.lines[part]) begin
          backend.fill_wait[part] = 1;
          backend.fill_id[part] = id;
        end
      end
    end
    if (port_translating() && tlb_open && (tlb_vpn == backend.pages[0][VADDR_W-1:PAGE_OFFSET_W] ||
                     tlb_vpn == backend.pages[1][VADDR_W-1:PAGE_OFFSET_W])) begin
      backend.tlb_miss = 1;
      backend.tlb_inflight = 1;
      backend.tlb_miss_page = (tlb_vpn == backend.pages[0][VADDR_W-1:PAGE_OFFSET_W]) ? 0 : 1;
    end
  endfunction

  // Translation as the privilege and satp ports select it
  function automatic bit port_translating();
    return vif.priv != PRIV_M && vif.satp[63:60] inside {SATP_SV39, SATP_SV48};
  endfunction

  // Physical address under the regime on the ports, from the test's page table
  function automatic bit port_to_pa(bit [63:0] va, output bit [PADDR_W-1:0] pa);
    dif_mem_pkg::walk_t walk;
    bit [63:0] mask;
    pa = va[PADDR_W-1:0];
    if (!port_translating()) return 1;
    walk = mem.walk(va[VADDR_W-1:PAGE_OFFSET_W], vif.satp[63:60] == SATP_SV48);
    if (!walk.mapped || walk.status != TLB_OK) return 0;
    mask = (64'd1 << (PAGE_OFFSET_W + 9 * int'(walk.level))) - 1;
    pa = ({walk.ppn, 12'h000} & ~mask[PADDR_W-1:0]) | (va[PADDR_W-1:0] & mask[PADDR_W-1:0]);
    return 1;
  endfunction

  // A target that faults on its address alone needs no fetch
  function automatic bit address_faults(bit [63:0] address);
    if (!port_translating()) return address[63:48] != '0;
    if (vif.satp[63:60] == SATP_SV39) return address[63:38] != '0 && address[63:38] != '1;
    return address[63:47] != '0 && address[63:47] != '1;
  endfunction

  function automatic bit [63:0] full_address(bit [VADDR_W-1:0] vaddr);
    if (mem.translating()) return {{(XLEN - VADDR_W) {vaddr[VADDR_W-1]}}, vaddr};
    return {{(XLEN - VADDR_W) {1'b0}}, vaddr};
  endfunction

  // Follow TLB requests and fills, and tie them to the pending redirect
  function void print_ports(longint unsigned cycle);
    string text;
    text = "";
    if (vif.redirect_valid && vif.redirect_ready)
      text = {text, $sformatf(" redirect %s idx %0d off %0d to %h", vif.redirect.cause.name(),
                              vif.redirect.ftq_idx, vif.redirect.offset, vif.redirect.target)};
    if (vif.tlb_req_valid && vif.tlb_req_ready) text = {text, $sformatf(" tlb_req %h", vif.tlb_req.vpn)};
    if (vif.tlb_resp_valid) text = {text, " tlb_resp"};
    if (vif.axi_ar_valid && vif.axi_ar_ready)
      text = {text, $sformatf(" ar id %0d line %h", vif.axi_ar.id, vif.axi_ar.addr >> 6)};
    if (vif.axi_r_valid && vif.axi_r_ready && vif.axi_r.last)
      text = {text, $sformatf(" r_last id %0d resp %0d", vif.axi_r.id, vif.axi_r.resp)};
    if (vif.uop_valid[0]) text = {text, $sformatf(" uop %h%s", vif.uop[0].pc, vif.uop_ready ? "" : " held")};
    if (vif.events.icache_miss) text = {text, " icache_miss"};
    if (vif.events.itlb_miss) text = {text, " itlb_miss"};
    if (text != "") $display("cost_trace %0d%s", cycle, text);
  endfunction

  function void watch_memory(longint unsigned cycle);
    if (vif.tlb_resp_valid && tlb_open) begin
      tlb_open = 0;
      if (backend_active && backend.tlb_miss && !backend.tlb_done) begin
        backend.tlb_done = 1;
        backend.tlb_resp_cycle = cycle;
      end
    end
    if (vif.tlb_req_valid && vif.tlb_req_ready) begin
      tlb_open = 1;
      tlb_vpn = vif.tlb_req.vpn;
      if (backend_active && !backend.tlb_done &&
          (vif.tlb_req.vpn == backend.pages[0][VADDR_W-1:PAGE_OFFSET_W] ||
           vif.tlb_req.vpn == backend.pages[1][VADDR_W-1:PAGE_OFFSET_W])) begin
        backend.tlb_miss = 1;
        backend.tlb_inflight = 0;
        backend.tlb_miss_page =
            (vif.tlb_req.vpn == backend.pages[0][VADDR_W-1:PAGE_OFFSET_W]) ? 0 : 1;
      end
    end
    if (vif.axi_r_valid && vif.axi_r_ready && vif.axi_r.last) begin
      int id;
      id = int'(vif.axi_r.id);
      if (id < FILL_BUFFERS) begin
        fill_open[id] = 0;
        recent_fill[fill_line[id]] = cycle;
      end
      if (backend_active) begin
        for (int part = 0; part < 2; part++) begin
          if (backend.fill_wait[part] && !backend.fill_done[part] && backend.fill_id[part] == id) begin
            backend.fill_done[part] = 1;
            backend.fill_last_cycle[part] = cycle;
          end
        end
      end
    end
    if (vif.axi_ar_valid && vif.axi_ar_ready) begin
      int id;
      id = int'(vif.axi_ar.id);
      if (id < FILL_BUFFERS) begin
        fill_open[id] = 1;
        fill_line[id] = vif.axi_ar.addr >> 6;
      end
      if (backend_active) begin
        for (int part = 0; part < 2; part++) begin
          if (backend.line_known[part] && !backend.fill_wait[part] &&
              (vif.axi_ar.addr >> 6) == backend.lines[part]) begin
            backend.fill_wait[part] = 1;
            backend.fill_id[part] = id;
          end
        end
      end
    end
  endfunction

  // First micro-op after a back-end redirect
  function void check_backend(longint unsigned cycle, trace_t tr);
    longint unsigned expected;
    cost_class_e kind;
    bit fill_seen;
    if (cycle <= backend.start) return;

    // P1 of the target one cycle after the redirect
    if (cycle == backend.start + 1 && !backend.in_sweep) begin
      if (!(tr.alloc_valid && tr.alloc_pred.start == backend.target))
        fail(cycle, $sformatf("back-end redirect at cycle %0d: target %h not in P1 at cycle %0d",
                              backend.start, backend.target, cycle));
      else backend.block_idx = int'(tr.alloc_idx);
    end

    // The final end of the first block tells whether it needs its second line
    if (cycle > backend.start + 1 && tr.final_valid && int'(tr.final_idx) == backend.block_idx &&
        tr.final_pred.start == backend.target && !backend.block_end_known) begin
      backend.block_end_known = 1;
      backend.block_end = tr.final_pred.end_offset;
    end
    if (vif.uop_valid[0] == 1'b0) return;

    backend_active = 0;
    if (vif.uop[0].pc != backend.target) begin
      fail(cycle, $sformatf("back-end redirect at cycle %0d: first micro-op pc %h, target %h",
                            backend.start, vif.uop[0].pc, backend.target));
      return;
    end
    if (backend.in_sweep) begin
      count(COST_SWEEP, 0);
      return;
    end

    // Drop the second line and page when the block ends before them
    if (backend.block_end_known) begin
      bit [VADDR_W-1:0] last_byte;
      bit [PADDR_W-1:0] pa;
      last_byte = backend.target + {{(VADDR_W - OFFSET_W - 1) {1'b0}}, backend.block_end, 1'b1};
      if (port_to_pa({backend.target_hi, last_byte}, pa) && (pa >> 6) != backend.lines[1]) begin
        backend.fill_wait[1] = 0;
        backend.recent_part[1] = 0;
      end
      if (last_byte[VADDR_W-1:PAGE_OFFSET_W] != backend.pages[1][VADDR_W-1:PAGE_OFFSET_W] &&
          backend.tlb_miss_page == 1)
        backend.tlb_miss = 0;
    end

    // Classify by the misses that the target met
    if (backend.address_fault) begin
      if (cycle != backend.start + 6)
        fail(cycle, $sformatf("fault on address: redirect at cycle %0d to %h, first micro-op at cycle %0d, expected %0d",
                              backend.start, backend.target, cycle, backend.start + 6));
      else count(COST_BACKEND_HIT, cycle - backend.start - 1);
      return;
    end
    fill_seen = backend.fill_wait[0] || backend.fill_wait[1];

    // A request sent before the redirect may serve another fetch while the ITLB hits
    if (backend.tlb_miss && backend.tlb_inflight && !backend.tlb_done) backend.tlb_miss = 0;
    if ((backend.recent_part[0] || backend.recent_part[1]) && !fill_seen && !backend.tlb_miss &&
        cycle != backend.start + 6) begin
      fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: first micro-op at cycle %0d, the fill of its block's line ended at cycle %0d before the redirect, a case without a stated cost",
                            backend.start, backend.target, cycle, backend.recent_fill_cycle));
      return;
    end
    expected = backend.start + 6;
    kind = COST_BACKEND_HIT;
    if (backend.tlb_miss) begin
      if (!backend.tlb_done) begin
        fail(cycle, $sformatf("back-end redirect at cycle %0d: micro-op before the TLB response",
                              backend.start));
        return;
      end
      expected = backend.tlb_resp_cycle + 6;
      kind = COST_BACKEND_TLB_MISS;
    end
    if (fill_seen) begin
      longint unsigned last;
      last = 0;
      for (int part = 0; part < 2; part++) begin
        if (!backend.fill_wait[part]) continue;
        if (!backend.fill_done[part]) begin
          fail(cycle, $sformatf("back-end redirect at cycle %0d: micro-op before its fill ended",
                                backend.start));
          return;
        end
        if (backend.fill_last_cycle[part] > last) last = backend.fill_last_cycle[part];
      end
      // The later of the response and the last beat decides when both wait
      if (last > backend.start && last + 6 > expected) begin
        expected = last + 6;
        kind = backend.tlb_miss ? COST_BACKEND_BOTH_MISS : COST_BACKEND_CACHE_MISS;
      end
    end
    if (cycle != expected) begin
      fail(cycle, $sformatf("%s: redirect at cycle %0d to %h, first micro-op at cycle %0d, expected %0d (lines %h %h)",
                            kind.name(), backend.start, backend.target, cycle, expected,
                            backend.lines[0], backend.lines[1]));
      return;
    end
    count(kind, cycle - backend.start - 1);
  endfunction

  function void report();
    $display("cost_checker: %0d errors, %0d cycles with P1 held by a full FTQ", errors,
             ftq_full_cycles);
    for (int i = 0; i < COST_CLASSES; i++) begin
      cost_class_e kind;
      kind = cost_class_e'(i);
      $display("cost_checker: %s %0d events, %0d bubbles", kind.name(), class_count[i],
               class_bubbles[i]);
    end
  endfunction

endclass
