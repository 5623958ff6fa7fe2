// Redirect cost checker

class dif_cost_checker;

  localparam int LINE_W = PADDR_W - 6;

  // Records older than this many cycles before the oldest open redirect are dropped
  localparam int KEEP_CYCLES = 64;

  virtual dif_ifu_if vif;
  dif_mem_pkg::dif_mem_image mem;

  // Names the cause of each P3 override
  dif_pred_model pred;

  int errors;
  int unsigned seed;
  int max_messages = 40;
  int messages;
  bit verbose;

  // Successor P1 that the prediction side owes
  typedef struct {
    cost_class_e      kind;
    longint unsigned  start;
    longint unsigned  due;
    bit [VADDR_W-1:0] target;
    int               waits;
  } p1_wait_t;

  // One fill burst as seen on AXI
  typedef struct {
    bit [LINE_W-1:0] line;
    int              id;
    longint unsigned offer;
    longint unsigned accept;
    bit              done;
    longint unsigned last;
    bit              error;
    bit              fenced;
  } fill_t;

  // One request on the TLB miss port
  typedef struct {
    bit [VPN_W-1:0]  vpn;
    bit [ASID_W-1:0] asid;
    bit              sv48;
    longint unsigned offer;
    longint unsigned accept;
    bit              responded;
    longint unsigned response_cycle;
    tlb_resp_t       response;
    bit              stale;
  } tlb_request_t;

  // Translation that the ITLB can hold
  typedef struct {
    bit [VPN_W-1:0]  vpn;
    bit [ASID_W-1:0] asid;
    tlb_resp_t       response;
  } itlb_entry_t;

  // One part of the first block: its line and page
  typedef struct {
    bit [63:0]       address;
    bit [VPN_W-1:0]  vpn;
    bit              address_fault;
    bit              itlb_hit;
    itlb_entry_t     itlb;
    bit              served;
    longint unsigned serving_request;
    bit              fault;
    bit              line_known;
    bit [LINE_W-1:0] line;
    longint unsigned lookup;
    bit              own_fill;
    bit              has_fill;
    longint unsigned fill;
    string           note;
  } part_t;

  // Back-end redirect waiting for its first micro-op
  typedef struct {
    longint unsigned  start;
    bit [VADDR_W-1:0] target;
    bit [63:0]        address;
    redirect_cause_e  cause;
    bit               in_sweep;
    bit               regime_known;
    bit               translating;
    bit               sv48;
    priv_e            priv;
    bit [ASID_W-1:0]  asid;
    bit               two_parts;
    bit               page_cross;
    part_t            parts[2];
  } backend_wait_t;

  p1_wait_t      p1_waits[$];
  bit            backend_active;
  backend_wait_t backend;

  // Fills, TLB requests and ITLB contents
  fill_t           fills[longint unsigned];
  longint unsigned next_fill;
  bit              fill_open[FILL_BUFFERS];
  longint unsigned fill_of_id[FILL_BUFFERS];
  bit              ar_offering;
  longint unsigned ar_offer_cycle;

  tlb_request_t    tlb_requests[longint unsigned];
  longint unsigned next_request;
  bit              tlb_open;
  longint unsigned open_request;
  bit              tlb_offering;
  longint unsigned tlb_offer_cycle;
  bit              install_pending;
  longint unsigned install_request;
  itlb_entry_t     itlb[$];

  // Counts and bubbles per class
  longint unsigned class_count[COST_CLASSES];
  longint unsigned class_bubbles[COST_CLASSES];
  longint unsigned ftq_full_cycles;
  longint unsigned ras_full_waits;
  longint unsigned fault_count;
  longint unsigned joined_count;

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
    ras_full_waits = 0;
    fault_count = 0;
    joined_count = 0;
    next_fill = 0;
    next_request = 0;
    verbose = $test$plusargs("COST_TRACE");
    reset_state();
  endfunction

  function void reset_state();
    p1_waits.delete();
    backend_active = 0;
    fills.delete();
    foreach (fill_open[i]) fill_open[i] = 0;
    ar_offering = 0;
    tlb_requests.delete();
    tlb_open = 0;
    tlb_offering = 0;
    install_pending = 0;
    itlb.delete();
  endfunction

  function void fail(longint unsigned cycle, string text);
    errors++;
    if (messages < max_messages) $error("cost_checker seed %0d cycle %0d: %s", seed, cycle, text);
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
    check_events(cycle, tr);

    // An override requests in the cycle after its P2 or P3 cycle, and its successor may enter P1
    // at once
    if (tr.redirect_valid && tr.redirect_src == RSRC_P2)
      p1_waits.push_back('{COST_P2, cycle - 2, cycle, tr.redirect_target, 0});
    if (tr.redirect_valid && tr.redirect_src == RSRC_P3)
      p1_waits.push_back('{p3_cause(tr.redirect_idx), cycle - 3, cycle, tr.redirect_target, 0});
    if (tr.redirect_valid && tr.redirect_src == RSRC_P4)
      p1_waits.push_back('{COST_P4, cycle - 4, cycle, tr.redirect_target, 0});
    check_p1_waits(cycle, tr);
    if (backend_active && cycle == backend.start + 1) setup_backend(cycle, tr);
    watch_uop_cache(cycle);
    watch_memory(cycle);
    if (backend_active) check_backend(cycle);

    // New events of this cycle
    if (tr.alloc_valid && tr.alloc_pred.btb_src == SRC_L0 && tr.alloc_pred.taken) begin
      cost_class_e kind;
      kind = tr.alloc_pred.tgt_src == TGT_RAS ? COST_RAS_RETURN : COST_L0_TAKEN;
      if (tr.redirect_valid && !(tr.redirect_src inside {RSRC_P2, RSRC_P3, RSRC_P4}))
        count(COST_SQUASHED, 0);
      else p1_waits.push_back('{kind, cycle, cycle + 1, tr.alloc_pred.target, 0});
    end
    if (tr.redirect_valid) begin
      case (tr.redirect_src)
        RSRC_P2, RSRC_P3, RSRC_P4: ;
        RSRC_PREDECODE:
          p1_waits.push_back('{COST_PREDECODE, cycle - 1, cycle + 1, tr.redirect_target, 0});
        RSRC_RESET:
          p1_waits.push_back('{COST_RESET, cycle, cycle + 1, tr.redirect_target, 0});
        RSRC_BACKEND: ;
        default:
          fail(cycle, $sformatf("redirect from %s, which no built stage raises",
                                tr.redirect_src.name()));
      endcase
    end
    if (vif.redirect_valid && vif.redirect_ready) start_backend(cycle, tr);

    // A response is installed only if no SFENCE.VMA met its request
    if (install_pending) begin
      install_pending = 0;
      if (!tlb_requests[install_request].stale &&
          tlb_requests[install_request].response.status == TLB_OK)
        install(tlb_requests[install_request]);
    end
    if (cycle % 256 == 0) prune(cycle);
  endfunction

  // Redirect and bus bits of the performance events
  function void check_events(longint unsigned cycle, trace_t tr);
    perf_events_t events;
    bit           expected[string];
    bit           seen[string];
    events = vif.events;
    expected["redirect_backend"] = tr.redirect_valid && tr.redirect_src == RSRC_BACKEND;
    expected["redirect_predecode"] = tr.redirect_valid && tr.redirect_src == RSRC_PREDECODE;
    expected["override_p2"] = tr.redirect_valid && tr.redirect_src == RSRC_P2;
    expected["override_p3"] = tr.redirect_valid && tr.redirect_src == RSRC_P3;
    expected["override_p4"] = tr.redirect_valid && tr.redirect_src == RSRC_P4;
    expected["l2_read_lost"] = tr.alloc_valid && tr.alloc_l2_lost;
    expected["bus_stall"] = |vif.uop_valid && !vif.uop_ready;
    expected["bus_empty"] = !vif.uop_valid[0];
    seen["redirect_backend"] = events.redirect_backend;
    seen["redirect_predecode"] = events.redirect_predecode;
    seen["override_p2"] = events.override_p2;
    seen["override_p3"] = events.override_p3;
    seen["override_p4"] = events.override_p4;
    seen["l2_read_lost"] = events.l2_read_lost;
    seen["bus_stall"] = events.bus_stall;
    seen["bus_empty"] = events.bus_empty;
    foreach (expected[name]) begin
      if (seen[name] != expected[name]) begin
        fail(cycle, $sformatf("event %s is %0d, expected %0d", name, seen[name], expected[name]));
      end
    end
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
        count(w.kind, w.due - w.start - 1 - w.waits);
        if (w.waits != 0) count(COST_P1_WAIT, w.waits);
      end else if (tr.redirect_valid && !(is_override(w.kind) && w.start + lag(w.kind) == cycle))
      begin
        // The winner replaces the successor, and only an override lets P1 allocate with it
        count(COST_SQUASHED, 0);
      end else if (!tr.alloc_valid && (vif.events.ftq_full || vif.events.ras_full)) begin
        // A wait of the measured block in P1 adds one cycle to its cost
        w.due++;
        w.waits++;
        keep.push_back(w);
        if (vif.events.ras_full) ras_full_waits++;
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

  static function automatic bit is_override(cost_class_e kind);
    return kind inside {COST_P2, COST_P3_ITTAGE, COST_P3_SC, COST_P3_LOOP, COST_P4};
  endfunction

  // Cycles from the overridden block's P1 to its override cycle
  static function automatic int lag(cost_class_e kind);
    case (kind)
      COST_P2: return 2;
      COST_P4: return 4;
      default: return 3;
    endcase
  endfunction

  function automatic cost_class_e p3_cause(logic [FTQ_IDX_W-1:0] idx);
    if (pred == null) return COST_P3_ITTAGE;
    return pred.blocks[idx].p3_cause;
  endfunction

  // Events and bubbles of each override cause, for make run
  function void print_override_bubbles();
    cost_class_e kinds[5];
    kinds = '{COST_P2, COST_P3_ITTAGE, COST_P3_SC, COST_P3_LOOP, COST_P4};
    $display("stats: bubbles by override cause");
    foreach (kinds[n]) begin
      cost_class_e kind;
      kind = kinds[n];
      $display("stats:   %s %0d overrides, %0d bubbles, %0.2f each", kind.name(),
               class_count[kind], class_bubbles[kind],
               class_count[kind] == 0 ? 0.0 : real'(class_bubbles[kind]) / class_count[kind]);
    end
  endfunction

  // Open a back-end redirect and apply its fence
  function void start_backend(longint unsigned cycle, trace_t tr);
    redirect_t redirect;
    backend_wait_t fresh;
    redirect = vif.redirect;
    if (backend_active) count(COST_SUPERSEDED, 0);
    backend = fresh;
    backend.start = cycle;
    backend.target = redirect.target;
    backend.address = {redirect.target_hi, redirect.target};
    backend.cause = redirect.cause;
    backend.in_sweep = tr.sweep_busy;
    backend_active = 1;

    // Every buffer open at FENCE.I discards its line, and the cache is cleared
    if (redirect.cause == CAUSE_FENCE_I) foreach (fills[n]) fills[n].fenced = 1;
    if (redirect.cause == CAUSE_SFENCE_VMA) begin
      if (tlb_open) tlb_requests[open_request].stale = 1;
      if (install_pending) tlb_requests[install_request].stale = 1;
      sfence(redirect);
    end
  endfunction

  // Invalidate the ITLB entries that the operands select
  function void sfence(redirect_t redirect);
    itlb_entry_t keep[$];
    foreach (itlb[n]) begin
      bit hit;
      hit = 1;
      if (redirect.sfence_asid_valid)
        hit = !itlb[n].response.g && itlb[n].asid == redirect.sfence_asid;
      if (redirect.sfence_addr_valid)
        hit = hit && covers(itlb[n], redirect.sfence_vaddr[VADDR_W-1:PAGE_OFFSET_W]);
      if (!hit) keep.push_back(itlb[n]);
    end
    itlb = keep;
  endfunction

  function automatic bit covers(itlb_entry_t entry, bit [VPN_W-1:0] vpn);
    int shift;
    shift = 9 * int'(entry.response.level);
    return (entry.vpn >> shift) == (vpn >> shift);
  endfunction

  // Entries of two address spaces never overlap, so both stay
  function automatic bit overlaps(itlb_entry_t a, itlb_entry_t b);
    int shift;
    shift = 9 * int'(a.response.level > b.response.level ? a.response.level : b.response.level);
    if (!a.response.g && !b.response.g && a.asid != b.asid) return 0;
    return (a.vpn >> shift) == (b.vpn >> shift);
  endfunction

  // Replace every entry that overlaps the new one
  function void install(tlb_request_t request);
    itlb_entry_t entry;
    itlb_entry_t keep[$];
    entry.vpn = request.vpn;
    entry.asid = request.asid;
    entry.response = request.response;
    foreach (itlb[n]) if (!overlaps(itlb[n], entry)) keep.push_back(itlb[n]);
    keep.push_back(entry);
    itlb = keep;
  endfunction

  // Translation as the privilege and satp ports select it
  function automatic bit port_translating();
    return vif.priv != PRIV_M && vif.satp[63:60] inside {SATP_SV39, SATP_SV48};
  endfunction

  // A target that faults on its address alone needs no fetch
  function automatic bit address_faults(bit [63:0] address);
    if (!port_translating()) return address[63:48] != '0;
    if (vif.satp[63:60] == SATP_SV39) return address[63:38] != '0 && address[63:38] != '1;
    return address[63:47] != '0 && address[63:47] != '1;
  endfunction

  // Take the regime and the ITLB as the F1 cycle of the first block sees them
  function void setup_backend(longint unsigned cycle, trace_t tr);
    backend.regime_known = 1;
    backend.translating = port_translating();
    backend.sv48 = vif.satp[63:60] == SATP_SV48;
    backend.priv = vif.priv;
    backend.asid = vif.satp[59:44];
    backend.two_parts = backend.address[5] && backend.address[4:1] != '0;
    backend.page_cross = backend.two_parts && backend.address[11:6] == '1;

    // Parts from the block start and the next line
    backend.parts[0].address = backend.address;
    backend.parts[1].address = (backend.address | 64'd63) + 64'd1;
    for (int part = 0; part < 2; part++) begin
      backend.parts[part].vpn = backend.parts[part].address[VADDR_W-1:PAGE_OFFSET_W];
      backend.parts[part].address_fault = address_faults(backend.parts[part].address);
      foreach (itlb[n]) begin
        if (covers(itlb[n], backend.parts[part].vpn) &&
            (itlb[n].response.g || itlb[n].asid == backend.asid)) begin
          backend.parts[part].itlb_hit = 1;
          backend.parts[part].itlb = itlb[n];
        end
      end
    end

    // P1 of the target one cycle after the redirect, unless a newer winner cancels it
    if (backend.in_sweep) return;
    if (tr.redirect_valid && tr.redirect_src != RSRC_P2) return;
    if (!(tr.alloc_valid && tr.alloc_pred.start == backend.target))
      fail(cycle, $sformatf("back-end redirect at cycle %0d: target %h not in P1 at cycle %0d",
                            backend.start, backend.target, cycle));
  endfunction

  // Follow TLB requests and fills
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
    // Record the TLB response of the open request
    if (vif.tlb_resp_valid && tlb_open) begin
      tlb_open = 0;
      tlb_requests[open_request].responded = 1;
      tlb_requests[open_request].response_cycle = cycle;
      tlb_requests[open_request].response = vif.tlb_resp;
      install_pending = 1;
      install_request = open_request;
    end

    // Record TLB requests with the cycle they were first offered
    if (vif.tlb_req_valid && !tlb_offering) begin
      tlb_offering = 1;
      tlb_offer_cycle = cycle;
    end
    if (vif.tlb_req_valid && vif.tlb_req_ready) begin
      tlb_request_t request;
      request = '{default: 0};
      request.vpn = vif.tlb_req.vpn;
      request.asid = vif.tlb_req.asid;
      request.sv48 = vif.tlb_req.sv48;
      request.offer = tlb_offer_cycle;
      request.accept = cycle;
      tlb_requests[next_request] = request;
      open_request = next_request;
      next_request++;
      tlb_open = 1;
      tlb_offering = 0;
    end
    if (!vif.tlb_req_valid) tlb_offering = 0;

    // Record beats, the last one closes the fill
    if (vif.axi_r_valid && vif.axi_r_ready) begin
      int id;
      id = int'(vif.axi_r.id);
      if (id < FILL_BUFFERS && fill_open[id]) begin
        if (vif.axi_r.resp != AXI_RESP_OKAY) fills[fill_of_id[id]].error = 1;
        if (vif.axi_r.last) begin
          fills[fill_of_id[id]].done = 1;
          fills[fill_of_id[id]].last = cycle;
          fill_open[id] = 0;
        end
      end
    end

    // Record burst addresses with the cycle they were first offered
    if (vif.axi_ar_valid && !ar_offering) begin
      ar_offering = 1;
      ar_offer_cycle = cycle;
    end
    if (vif.axi_ar_valid && vif.axi_ar_ready) begin
      fill_t fill;
      int id;
      id = int'(vif.axi_ar.id);
      fill = '{default: 0};
      fill.line = vif.axi_ar.addr[PADDR_W-1:6];
      fill.id = id;
      fill.offer = ar_offer_cycle;
      fill.accept = cycle;
      fills[next_fill] = fill;
      if (id < FILL_BUFFERS) begin
        fill_open[id] = 1;
        fill_of_id[id] = next_fill;
      end
      next_fill++;
      ar_offering = 0;
    end
    if (!vif.axi_ar_valid) ar_offering = 0;
  endfunction

  // Drop records that no open redirect can use
  function void prune(longint unsigned cycle);
    longint unsigned oldest;
    longint unsigned drop[$];
    oldest = backend_active ? backend.start : cycle;
    if (oldest < KEEP_CYCLES) return;
    oldest -= KEEP_CYCLES;
    foreach (fills[n]) if (fills[n].done && fills[n].last < oldest) drop.push_back(n);
    foreach (drop[n]) fills.delete(drop[n]);
    drop.delete();
    foreach (tlb_requests[n])
      if (tlb_requests[n].responded && tlb_requests[n].response_cycle < oldest &&
          !(install_pending && n == install_request))
        drop.push_back(n);
    foreach (drop[n]) tlb_requests.delete(drop[n]);
  endfunction

  // Request of a flushed block, outstanding or still offered when the redirect came
  function automatic bit find_flushed(output longint unsigned found);
    foreach (tlb_requests[n]) begin
      tlb_request_t request;
      request = tlb_requests[n];
      if ((request.accept <= backend.start &&
           (!request.responded || request.response_cycle > backend.start)) ||
          (request.offer <= backend.start && request.accept > backend.start)) begin
        found = n;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit same_page(tlb_request_t request, bit [VPN_W-1:0] vpn);
    return request.vpn == vpn && request.asid == backend.asid && request.sv48 == backend.sv48;
  endfunction

  // On an ITLB miss the flushed block's request for the same page serves the block
  // when no SFENCE.VMA met it. Otherwise a request offered after the redirect is the
  // block's own, and without one the ITLB hit. The next block cannot send a request
  // before the cycle after the first one leaves F2, which is 3 cycles before its first
  // micro-op.
  function automatic int find_request(bit [VPN_W-1:0] vpn, bit itlb_hit, longint unsigned cycle,
                                      output longint unsigned found);
    longint unsigned flushed;
    if (!itlb_hit && find_flushed(flushed) && same_page(tlb_requests[flushed], vpn) &&
        !tlb_requests[flushed].stale) begin
      found = flushed;
      return 1;
    end
    foreach (tlb_requests[n]) begin
      if (tlb_requests[n].offer > backend.start && tlb_requests[n].offer + 4 <= cycle &&
          same_page(tlb_requests[n], vpn)) begin
        found = n;
        return 1;
      end
    end
    return itlb_hit ? 0 : -1;
  endfunction

  // Cycle in which a part's own request is due, after any request of a flushed block
  function automatic longint unsigned request_due(int part);
    longint unsigned due;
    longint unsigned flushed;
    due = backend.start + 2;
    if (part == 1 && backend.parts[0].served)
      due = tlb_requests[backend.parts[0].serving_request].response_cycle + 1;
    else if (find_flushed(flushed) && tlb_requests[flushed].responded &&
             !(backend.parts[0].served && backend.parts[0].serving_request == flushed))
      due = later(due, tlb_requests[flushed].response_cycle + 1);
    return due;
  endfunction

  function automatic longint unsigned later(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  // Translate one part and find its fault or its line
  function bit translate_part(longint unsigned cycle, int part);
    tlb_resp_t response;
    bit [63:0] mask;
    bit [PADDR_W-1:0] pa;
    part_t p;
    p = backend.parts[part];
    p.lookup = backend.start + 2;
    if (p.address_fault) begin
      p.fault = 1;
      p.note = "address fault";
      backend.parts[part] = p;
      return 1;
    end
    if (!backend.translating) begin
      p.line_known = 1;
      p.line = p.address[PADDR_W-1:6];
      backend.parts[part] = p;
      return 1;
    end

    // A second part in the same page shares the first part's translation
    if (part == 1 && !backend.page_cross) begin
      p.served = backend.parts[0].served;
      p.serving_request = backend.parts[0].serving_request;
      p.itlb_hit = backend.parts[0].itlb_hit;
      p.itlb = backend.parts[0].itlb;
    end else begin
      case (find_request(p.vpn, p.itlb_hit, cycle, p.serving_request))
        1: p.served = 1;
        0: p.served = 0;
        default: begin
          fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: page %h neither held by the ITLB nor requested",
                                backend.start, backend.target, p.vpn));
          return 0;
        end
      endcase
    end
    if (p.served) begin
      tlb_request_t request;
      request = tlb_requests[p.serving_request];
      if (!request.responded) begin
        fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: first micro-op at cycle %0d before the TLB response for page %h",
                              backend.start, backend.target, cycle, p.vpn));
        return 0;
      end
      response = request.response;
      p.lookup = request.response_cycle + 2;
      if (request.offer > backend.start && (part == 0 || backend.page_cross) &&
          request.offer != request_due(part))
        fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: TLB request for page %h offered at cycle %0d, expected %0d",
                              backend.start, backend.target, p.vpn, request.offer,
                              request_due(part)));
    end else begin
      response = p.itlb.response;
    end

    // Faults of the walk, then the permission check
    if (response.status != TLB_OK) begin
      p.fault = 1;
      p.note = "TLB fault";
    end else if (!response.x || (backend.priv == PRIV_S && response.u) ||
                 (backend.priv == PRIV_U && !response.u)) begin
      p.fault = 1;
      p.note = p.served ? "permission fault after a miss" : "permission fault";
    end else begin
      mask = (64'd1 << (PAGE_OFFSET_W + 9 * int'(response.level))) - 1;
      pa = ({response.ppn, 12'h000} & ~mask[PADDR_W-1:0]) | (p.address[PADDR_W-1:0] & mask[PADDR_W-1:0]);
      p.line_known = 1;
      p.line = pa[PADDR_W-1:6];
    end
    backend.parts[part] = p;
    return 1;
  endfunction

  // Fill that serves a part: its own burst, whose address is offered right after the lookup
  // or after the bursts that hold the channel then, else an older one of the same line
  // Tell whether an error line is still in its Full or Last buffer at a compare cycle. It is Full
  // in the cycle after its last beat and Last in the next, because it is never installed.
  function bit in_done_buffer(fill_t fill, longint unsigned compare);
    return fill.done && fill.error && compare >= fill.last + 1 && compare <= fill.last + 2;
  endfunction

  function void find_fill(int part);
    longint unsigned window_end;
    part_t p;
    p = backend.parts[part];
    window_end = p.lookup + 1;
    foreach (fills[n]) begin
      if (fills[n].line != p.line && fills[n].offer <= window_end && fills[n].accept >= p.lookup + 1)
        window_end = later(window_end, fills[n].accept + 1);
    end
    foreach (fills[n]) begin
      if (fills[n].line != p.line || fills[n].fenced) continue;
      if (fills[n].offer >= p.lookup + 1) begin
        // A part that takes an error line from its Full or Last buffer allocates nothing, so a
        // later burst of that line belongs to another block
        if (fills[n].offer <= window_end && !(p.has_fill && in_done_buffer(fills[p.fill], p.lookup))) begin
          p.has_fill = 1;
          p.own_fill = 1;
          p.fill = n;
        end
        break;
      end
      p.has_fill = 1;
      p.fill = n;
    end
    backend.parts[part] = p;
  endfunction

  // First micro-op after a back-end redirect
  function void check_backend(longint unsigned cycle);
    longint unsigned expected;
    cost_class_e kind;
    bit tlb_wait;
    bit fill_wait;
    bit joined;
    bit faulted;
    int needed;
    if (cycle <= backend.start + 1 || vif.uop_valid[0] == 1'b0) return;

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
    if (!backend.regime_known) begin
      fail(cycle, $sformatf("back-end redirect at cycle %0d: first micro-op in the F1 cycle",
                            backend.start));
      return;
    end

    if (vif.trace.bus_cached[0]) begin
      check_backend_hit(cycle);
      return;
    end
    if (uc_lookup_seen && uc_hit) uc_hit_decoded++;

    // Every line and page of the 32 bytes is needed unless the first part faults
    expected = backend.start + 6;
    needed = backend.two_parts ? 2 : 1;
    for (int part = 0; part < needed; part++) begin
      if (!translate_part(cycle, part)) return;
      if (backend.parts[part].served &&
          tlb_requests[backend.parts[part].serving_request].response_cycle + 6 > expected) begin
        expected = tlb_requests[backend.parts[part].serving_request].response_cycle + 6;
        tlb_wait = 1;
      end
      if (backend.parts[part].line_known) begin
        find_fill(part);
        if (backend.parts[part].has_fill) begin
          fill_t fill;
          fill = fills[backend.parts[part].fill];
          if (!fill.done) begin
            fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: first micro-op at cycle %0d before the fill of line %h ended",
                                  backend.start, backend.target, cycle, fill.line));
            return;
          end
          if (fill.last + 6 > expected) begin
            expected = fill.last + 6;
            fill_wait = 1;
          end
          if (!backend.parts[part].own_fill && fill.last > backend.start) joined = 1;
          if (fill.error) begin
            backend.parts[part].fault = 1;
            backend.parts[part].note = "AXI error";
          end
        end
      end
      if (backend.parts[part].fault) faulted = 1;
      if (part == 0 && backend.parts[0].fault) break;
    end

    kind = tlb_wait ? (fill_wait ? COST_BACKEND_BOTH_MISS : COST_BACKEND_TLB_MISS) :
                      (fill_wait ? COST_BACKEND_CACHE_MISS : COST_BACKEND_HIT);
    if (cycle != expected) begin
      fail(cycle, $sformatf("%s: redirect at cycle %0d to %h, first micro-op at cycle %0d, expected %0d (%s)",
                            kind.name(), backend.start, backend.target, cycle, expected,
                            describe(cycle, needed)));
      return;
    end
    count(kind, cycle - backend.start - 1);
    if (faulted) fault_count++;
    if (joined) joined_count++;
  endfunction

  // Parts, their translations and fills, and the bursts that ended just before
  function string describe(longint unsigned cycle, int needed);
    string text;
    longint unsigned beats[$];
    text = "";
    for (int part = 0; part < needed; part++) begin
      part_t p;
      p = backend.parts[part];
      text = {text, $sformatf("part %0d page %h", part, p.vpn)};
      if (p.served)
        text = {text, $sformatf(" %s request %0d response %0d",
                                tlb_requests[p.serving_request].offer > backend.start ? "own" : "flushed block's",
                                tlb_requests[p.serving_request].accept,
                                tlb_requests[p.serving_request].response_cycle)};
      else if (backend.translating) text = {text, " ITLB hit"};
      foreach (tlb_requests[n])
        if (tlb_requests[n].offer > backend.start && tlb_requests[n].accept < cycle &&
            !(p.served && n == p.serving_request) && tlb_requests[n].vpn == p.vpn)
          text = {text, $sformatf(", own request %0d response %0d", tlb_requests[n].accept,
                                  tlb_requests[n].response_cycle)};
      if (p.note != "") text = {text, " ", p.note};
      if (p.line_known) begin
        text = {text, $sformatf(" line %h", p.line)};
        if (p.has_fill)
          text = {text, $sformatf(" %s fill offered %0d last beat %0d%s",
                                  p.own_fill ? "own" : "older", fills[p.fill].offer,
                                  fills[p.fill].last, fills[p.fill].error ? " error" : "")};
        else text = {text, " cache hit"};
        if (!p.own_fill)
          foreach (fills[n])
            if (fills[n].line == p.line && fills[n].offer > p.lookup + 1 && fills[n].offer < cycle)
              text = {text, $sformatf(", late fill offered %0d last beat %0d", fills[n].offer,
                                      fills[n].last)};
      end
      text = {text, "; "};
      if (part == 0 && p.fault) break;
    end
    foreach (fills[n])
      if (fills[n].done && fills[n].last + 8 >= backend.parts[0].lookup && fills[n].last < cycle)
        beats.push_back(fills[n].last);
    beats.sort();
    text = {text, "last beats at"};
    foreach (beats[n]) text = {text, $sformatf(" %0d", beats[n])};
    return text;
  endfunction

  function void report();
    if (backend_active && vif.cycle > backend.start + 1000)
      fail(vif.cycle, $sformatf("back-end redirect at cycle %0d to %h: no micro-op in 1000 cycles",
                                backend.start, backend.target));
    $display("cost_checker: %0d errors, %0d cycles with P1 held by a full FTQ, %0d measured waits on a full return stack buffer",
             errors, ftq_full_cycles, ras_full_waits);
    for (int i = 0; i < COST_CLASSES; i++) begin
      cost_class_e kind;
      kind = cost_class_e'(i);
      $display("cost_checker: %s %0d events, %0d bubbles", kind.name(), class_count[i],
               class_bubbles[i]);
    end
    $display("cost_checker: %0d back-end redirects to a fault, %0d joined an earlier fill",
             fault_count, joined_count);
    $display("cost_checker: %0d back-end redirects to a micro-op cache hit, %0d bubbles, and %0d hits that went through decode",
             uc_hit_count, uc_hit_bubbles, uc_hit_decoded);
  endfunction

  // ---------------------------------------------------------------------------
  // Back-end redirect to a micro-op cache hit

  // First lookup after the open redirect. The first block enters F1 in t+1, its lookup is the
  // first uop_cache_access from t+2 on, and a hit is reported in the cycle after the lookup.
  bit              uc_lookup_seen;
  bit              uc_hit;
  longint unsigned uc_lookup_cycle;
  longint unsigned uc_redirect_start;
  longint unsigned uc_hit_count;
  longint unsigned uc_hit_bubbles;
  longint unsigned uc_hit_decoded;

  function void watch_uop_cache(longint unsigned cycle);
    if (!backend_active) return;
    if (uc_redirect_start != backend.start) begin
      uc_redirect_start = backend.start;
      uc_lookup_seen = 0;
      uc_hit = 0;
    end
    if (uc_lookup_seen && cycle == uc_lookup_cycle + 1 && vif.events.uop_cache_hit) uc_hit = 1;
    if (uc_lookup_seen || cycle < backend.start + 2 || !vif.events.uop_cache_access) return;
    uc_lookup_seen = 1;
    uc_lookup_cycle = cycle;
  endfunction

  // First micro-op from the micro-op cache. A hit needs the first page to hit in the ITLB, so the
  // lookup falls in t+2, the hit is reported in t+3 and the micro-op is on the bus in t+3. A hit
  // whose lines do not cover the block's final end goes through decode and meets the rules of the
  // instruction cache path.
  function void check_backend_hit(longint unsigned cycle);
    if (!uc_lookup_seen || !uc_hit) begin
      fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: first micro-op from the micro-op cache at cycle %0d without a reported hit",
                            backend.start, backend.target, cycle));
      return;
    end
    if (!translate_part(cycle, 0)) return;
    if (backend.parts[0].served || backend.parts[0].fault) begin
      fail(cycle, $sformatf("back-end redirect at cycle %0d to %h: micro-op cache hit on a block whose first page %s",
                            backend.start, backend.target,
                            backend.parts[0].fault ? backend.parts[0].note : "missed the ITLB"));
      return;
    end
    if (uc_lookup_cycle != backend.start + 2 || cycle != backend.start + 3) begin
      fail(cycle, $sformatf("micro-op cache hit: redirect at cycle %0d to %h, lookup at cycle %0d, first micro-op at cycle %0d, expected %0d and %0d",
                            backend.start, backend.target, uc_lookup_cycle, cycle,
                            backend.start + 2, backend.start + 3));
      return;
    end
    uc_hit_count++;
    uc_hit_bubbles += cycle - backend.start - 1;
  endfunction

endclass
