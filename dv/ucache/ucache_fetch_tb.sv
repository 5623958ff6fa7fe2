// Fetch side micro-op cache testbench

module ucache_fetch_tb;
  import dif_pkg::*;

  localparam int unsigned FillLatency = 12;
  localparam int unsigned WaitLimit = 200;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic                    fetch_req_valid;
  logic                    fetch_req_ready;
  fetch_req_t              fetch_req;
  logic                    prefetch_req_ready;
  flush_t                  flush;
  logic                    redirect_accept;
  redirect_t               redirect;
  logic                    resp_valid;
  logic                    resp_ready;
  fetch_resp_t             resp;
  logic                    uc_fill_valid;
  uc_fill_t                uc_fill;
  logic                    uc_fill_go;
  logic                    axi_ar_valid;
  axi_ar_t                 axi_ar;
  logic                    axi_r_valid;
  logic                    axi_r_ready;
  axi_r_t                  axi_r;
  logic                    tlb_req_valid;
  tlb_req_t                tlb_req;
  perf_events_t            events;
  priv_e                   priv;
  logic         [XLEN-1:0] satp;

  dif_fetch dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .fetch_req_valid_i   (fetch_req_valid),
      .fetch_req_ready_o   (fetch_req_ready),
      .fetch_req_i         (fetch_req),
      .prefetch_req_valid_i(1'b0),
      .prefetch_req_ready_o(prefetch_req_ready),
      .prefetch_req_i      ('0),
      .flush_i             (flush),
      .flush_internal_i    (1'b0),
      .ftq_head_i          ('0),
      .redirect_accept_i   (redirect_accept),
      .redirect_i          (redirect),
      .priv_i              (priv),
      .satp_i              (satp),
      .resp_valid_o        (resp_valid),
      .resp_ready_i        (resp_ready),
      .resp_o              (resp),
      .uc_fill_valid_i     (uc_fill_valid),
      .uc_fill_i           (uc_fill),
      .uc_fill_go_o        (uc_fill_go),
      .axi_ar_valid_o      (axi_ar_valid),
      .axi_ar_ready_i      (1'b1),
      .axi_ar_o            (axi_ar),
      .axi_r_valid_i       (axi_r_valid),
      .axi_r_ready_o       (axi_r_ready),
      .axi_r_i             (axi_r),
      .tlb_req_valid_o     (tlb_req_valid),
      .tlb_req_ready_i     (1'b1),
      .tlb_req_o           (tlb_req),
      .tlb_resp_valid_i    (1'b0),
      .tlb_resp_i          ('0),
      .events_o            (events)
  );

  string test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned access_events;
  int unsigned hit_events;
  logic [FTQ_IDX_W-1:0] next_idx;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR: ucache_fetch_tb cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // Memory contents: every parcel is a function of its address
  function automatic logic [PARCEL_W-1:0] parcel_at(logic [PADDR_W-1:0] address);
    return address[16:1] ^ 16'h3c5a;
  endfunction

  // AXI responder with a fixed latency, one burst at a time in order
  typedef struct {
    axi_ar_t     ar;
    int unsigned due;
  } burst_t;

  burst_t bursts[$];
  int unsigned beat;

  // Lines whose bursts answer SLVERR
  bit error_lines[logic [PADDR_W-7:0]];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bursts.delete();
      beat <= 0;
    end else begin
      if (axi_ar_valid) bursts.push_back('{ar: axi_ar, due: cycle + FillLatency});
      if (axi_r_valid && axi_r_ready) begin
        if (beat == 1) begin
          void'(bursts.pop_front());
          beat <= 0;
        end else begin
          beat <= 1;
        end
      end
      if (events.uop_cache_access) access_events++;
      if (events.uop_cache_hit) hit_events++;
    end
  end

  // Drive the next beat from the state that the last edge left
  always @(negedge clk) begin
    axi_r_valid = 1'b0;
    axi_r = '0;
    if (rst_n && bursts.size() > 0 && cycle >= bursts[0].due) begin
      logic [PADDR_W-1:0] base;
      base = bursts[0].ar.addr + PADDR_W'(beat * 32);
      axi_r_valid = 1'b1;
      axi_r.id = bursts[0].ar.id;
      axi_r.resp = error_lines.exists(bursts[0].ar.addr[PADDR_W-1:6]) ? AXI_RESP_SLVERR :
          AXI_RESP_OKAY;
      axi_r.last = beat == 1;
      for (int unsigned parcel = 0; parcel < 16; parcel++) begin
        axi_r.data[parcel*16+:16] = parcel_at(base + PADDR_W'(parcel * 2));
      end
    end
  end

  task automatic idle_inputs();
    fetch_req_valid = 1'b0;
    fetch_req = '0;
    flush = '0;
    redirect_accept = 1'b0;
    redirect = '0;
    uc_fill_valid = 1'b0;
    uc_fill = '0;
  endtask

  task automatic step();
    @(negedge clk);
    idle_inputs();
  endtask

  // A back-end redirect in this cycle, with a fence cause when asked
  task automatic backend_redirect(redirect_cause_e cause);
    step();
    flush.valid = 1'b1;
    flush.all = 1'b1;
    redirect_accept = 1'b1;
    redirect.cause = cause;
  endtask

  function automatic uc_fill_t make_fill(logic [VADDR_W-1:0] start, bit carry_in,
                                         int unsigned count, logic [OFFSET_W-1:0] end_offset);
    uc_fill_t fill;
    fill = '0;
    fill.start = start;
    fill.carry_in = carry_in;
    fill.ppn = PPN_W'(start[VADDR_W-1:PAGE_OFFSET_W]);
    fill.end_offset = end_offset;
    fill.count = UC_COUNT_W'(count);
    for (int unsigned slot = 0; slot < count; slot++) begin
      fill.uops[slot] = {$urandom(), $urandom(), $urandom(), $urandom()};
      fill.uops[slot].offset = OFFSET_W'(slot);
      fill.pd_info.inst_end[slot] = 1'b1;
    end
    return fill;
  endfunction

  task automatic send_fill(uc_fill_t fill);
    step();
    uc_fill_valid = 1'b1;
    uc_fill = fill;
  endtask

  // Offer one block and return the cycles from acceptance to the response it takes
  task automatic fetch_block(logic [VADDR_W-1:0] start, bit restart, int unsigned stall,
                             output fetch_resp_t got, output int unsigned latency);
    int unsigned accepted;
    int unsigned waited;
    fetch_resp_t first_seen;
    bit seen;

    step();
    fetch_req_valid = 1'b1;
    fetch_req.ftq_idx = next_idx;
    fetch_req.start = start;
    fetch_req.start_hi = {VADDR_HI_W{start[VADDR_W-1]}};
    fetch_req.restart = restart;
    #1;
    while (!fetch_req_ready) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    next_idx = ftq_next(next_idx);
    resp_ready = 1'b0;
    seen = 1'b0;
    waited = 0;
    @(negedge clk);
    idle_inputs();
    forever begin
      #1;
      if (resp_valid) begin
        if (!seen) begin
          first_seen = resp;
          latency = cycle - accepted;
          seen = 1'b1;
        end
        check(resp === first_seen, "response changed while offered");
        if (waited >= stall) break;
        waited++;
      end
      check(cycle - accepted < WaitLimit, "no response");
      if (cycle - accepted >= WaitLimit) break;
      @(negedge clk);
    end
    resp_ready = 1'b1;
    got = resp;
    @(negedge clk);
    resp_ready = 1'b0;
    idle_inputs();
  endtask

  task automatic check_parcels(fetch_resp_t got, logic [VADDR_W-1:0] start);
    for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
      check(got.parcels[parcel] === parcel_at(PADDR_W'(start) + PADDR_W'(2 * parcel)), $sformatf(
            "parcel %0d of %h", parcel, start));
    end
  endtask

  task automatic check_hit(fetch_resp_t got, uc_fill_t fill, string what);
    check(got.uc.hit === 1'b1, {what, ": no hit"});
    check(
        got.uc.count === fill.count && got.uc.end_offset === fill.end_offset &&
          got.uc.carry_in === fill.carry_in,
        {what, ": record key"});
    for (int unsigned slot = 0; slot < UC_BLOCK_UOPS; slot++) begin
      check(got.uc.uops[slot] === (UC_COUNT_W'(slot) < fill.count ? fill.uops[slot] : '0),
            $sformatf("%s: micro-op %0d", what, slot));
    end
  endtask

  task automatic settle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  initial begin
    logic [VADDR_W-1:0] start_a;
    logic [VADDR_W-1:0] start_b;
    logic [VADDR_W-1:0] start_c;
    logic [VADDR_W-1:0] start_cross;
    logic [VADDR_W-1:0] start_x;
    logic [VADDR_W-1:0] start_y;
    logic [VADDR_W-1:0] start_z;
    uc_fill_t fill_x;
    uc_fill_t fill_y;
    uc_fill_t fill_z;
    uc_fill_t fill_a;
    uc_fill_t fill_b;
    uc_fill_t fill_c;
    fetch_resp_t got;
    int unsigned latency;
    int unsigned access_before;
    int unsigned hit_before;

    seed = 1;
    test_name = "ucache_fetch";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", test_name));
    process::self().srandom(seed);
    $display("ucache_fetch_tb: test %s seed %0d", test_name, seed);

    cycle = 0;
    priv = PRIV_M;
    satp = '0;
    next_idx = '0;
    resp_ready = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    start_a = VADDR_W'({$urandom(), $urandom()}) & 48'h0000_7fff_f000 | 48'h0000_0000_0104;
    start_b = start_a + 48'h0000_0000_0200;
    start_c = start_a + 48'h0000_0000_0420;
    start_cross = start_a | 48'h0000_0000_0fe6;

    // Cold miss after a back-end redirect
    $display("ucache_fetch_tb: cold block after a back-end redirect");
    backend_redirect(CAUSE_MISPREDICT);
    access_before = access_events;
    fetch_block(start_a, 1'b1, 0, got, latency);
    check(got.parcels_valid && !got.uc.hit && !got.uc.no_fill, "cold block flags");
    check_parcels(got, start_a);
    check(access_events == access_before + 1, "cold block not counted as an access");

    // Fill it, then hit at t+2 after the next redirect
    $display("ucache_fetch_tb: hit after a back-end redirect");
    fill_a = make_fill(start_a, 1'b0, 11, 12);
    send_fill(fill_a);
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    hit_before = hit_events;
    fetch_block(start_a, 1'b1, 0, got, latency);
    check(latency == 1, $sformatf("hit offered %0d cycles after F1, expected 1", latency));
    check_hit(got, fill_a, "hit after redirect");
    check(got.parcels_valid === 1'b1, "hit with the line cached has no parcels");
    check_parcels(got, start_a);
    settle(2);
    check(hit_events == hit_before + 1, "hit not counted");

    // FENCE.I empties both caches and drops the fill offered in its cycle
    $display("ucache_fetch_tb: FENCE.I with a fill in its cycle");
    backend_redirect(CAUSE_FENCE_I);
    uc_fill_valid = 1'b1;
    uc_fill = fill_a;
    settle(3);
    fetch_block(start_a, 1'b1, 0, got, latency);
    check(!got.uc.hit && got.parcels_valid, "hit after FENCE.I");
    check_parcels(got, start_a);

    // Early offer: the line is refilled, the instruction cache is empty
    $display("ucache_fetch_tb: hit offered before the instruction cache fill");
    fill_b = make_fill(start_b, 1'b0, 6, 15);
    send_fill(fill_b);
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_b, 1'b1, 4, got, latency);
    check(latency == 1, $sformatf("early hit offered %0d cycles after F1, expected 1", latency));
    check_hit(got, fill_b, "early hit");
    check(got.parcels_valid === 1'b0 && got.parcels === '0, "early hit carries parcels");
    settle(FillLatency + 4);

    // A block that can have a carry-in waits for its bytes
    $display("ucache_fetch_tb: later block waits for its bytes");
    fill_c = make_fill(start_c, 1'b1, 3, 4);
    send_fill(fill_c);
    settle(2);
    backend_redirect(CAUSE_FENCE_I);
    send_fill(fill_c);
    settle(2);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_b, 1'b1, 0, got, latency);
    fetch_block(start_c, 1'b0, 0, got, latency);
    check(!got.uc.hit, "fill offered in the cycle after FENCE.I was kept");
    send_fill(fill_c);
    settle(2);
    backend_redirect(CAUSE_FENCE_I);
    settle(2);
    send_fill(fill_c);
    settle(2);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_a, 1'b1, 0, got, latency);
    fetch_block(start_c, 1'b0, 0, got, latency);
    check_hit(got, fill_c, "later block");
    check(got.parcels_valid === 1'b1 && latency > 1, $sformatf(
          "later block offered after %0d cycles without waiting for its bytes", latency));
    check_parcels(got, start_c);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_c, 1'b1, 0, got, latency);
    check(!got.uc.hit, "carry-in line hit the first block after a redirect");

    // A later block's lookup that meets a fill write is lost
    $display("ucache_fetch_tb: lookup lost to a fill write");
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_b, 1'b1, 0, got, latency);
    send_fill(make_fill(start_b + 48'h40, 1'b0, 2, 1));
    step();
    access_before = access_events;
    fetch_block(start_a, 1'b0, 0, got, latency);
    check(got.uc.no_fill === 1'b1 && !got.uc.hit, "lost lookup not marked");
    check(access_events == access_before, "lost lookup counted as an access");

    // The first block after a redirect keeps its lookup when P1 delays it past a fill
    $display("ucache_fetch_tb: fill offered with a redirect whose first block waits in P1");
    fill_a = make_fill(start_a, 1'b0, 5, 9);
    send_fill(fill_a);
    settle(3);
    fill_b = make_fill(start_b + 48'h80, 1'b0, 3, 6);
    backend_redirect(CAUSE_MISPREDICT);
    uc_fill_valid = 1'b1;
    uc_fill = fill_b;
    step();
    access_before = access_events;
    fetch_block(start_a, 1'b1, 0, got, latency);
    check(got.uc.no_fill === 1'b0, "first block after a redirect lost its lookup to a fill");
    check_hit(got, fill_a, "first block read two cycles after a redirect");
    check(latency == 1, $sformatf("delayed first block offered %0d cycles after F1", latency));
    check(access_events == access_before + 1, "delayed first block not counted as an access");
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_b + 48'h80, 1'b1, 0, got, latency);
    check_hit(got, fill_b, "fill held for the first lookup");

    // A page-crossing block is never filled
    $display("ucache_fetch_tb: page-crossing block");
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_cross, 1'b1, 0, got, latency);
    check(got.uc.no_fill === 1'b1 && got.page_cross === 1'b1, "page-crossing block fillable");
    send_fill(make_fill(start_cross, 1'b0, 4, 7));
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_cross, 1'b1, 0, got, latency);
    check(!got.uc.hit, "page-crossing block cached");

    // Fetch without translation uses the start's page as the physical page
    $display("ucache_fetch_tb: M mode under Sv39 and S mode under Bare");
    fill_a = make_fill(start_a, 1'b0, 7, 13);
    send_fill(fill_a);
    settle(3);
    priv = PRIV_M;
    satp = {SATP_SV39, 60'h0};
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_a, 1'b1, 0, got, latency);
    check_hit(got, fill_a, "M mode with Sv39 in satp");
    check(got.ppn_lo === PPN_W'(start_a[VADDR_W-1:PAGE_OFFSET_W]), "M mode physical page");
    check(!tlb_req_valid, "TLB request in M mode");
    priv = PRIV_S;
    satp = {SATP_BARE, 60'h0};
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_a, 1'b1, 0, got, latency);
    check_hit(got, fill_a, "S mode with a Bare satp");
    check(latency == 1, $sformatf("Bare hit offered %0d cycles after F1, expected 1", latency));
    fill_b = make_fill(start_c, 1'b0, 2, 3);
    fill_b.ppn = fill_b.ppn ^ PPN_W'(1);
    send_fill(fill_b);
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_c, 1'b1, 0, got, latency);
    check(!got.uc.hit, "Bare block hit a line of another physical page");
    priv = PRIV_M;
    satp = '0;

    // A later block withdraws its hit when the bytes that the hit covers fault
    $display("ucache_fetch_tb: hits on lines whose refill returns SLVERR");
    start_x = (start_a & ~48'hfff) | 48'h904;
    start_y = (start_a & ~48'hfff) | 48'ha24;
    start_z = (start_a & ~48'hfff) | 48'hb24;
    error_lines[PADDR_W'(start_x)>>6] = 1'b1;
    error_lines[(PADDR_W'(start_y)>>6)+1] = 1'b1;
    error_lines[(PADDR_W'(start_z)>>6)+1] = 1'b1;
    fill_x = make_fill(start_x, 1'b0, 4, 6);
    fill_y = make_fill(start_y, 1'b0, 10, 15);
    fill_z = make_fill(start_z, 1'b0, 6, 9);
    send_fill(fill_x);
    settle(2);
    send_fill(fill_y);
    settle(2);
    send_fill(fill_z);
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_a, 1'b1, 0, got, latency);
    fetch_block(start_x, 1'b0, 0, got, latency);
    check(got.parcels_valid && got.fault_lo.valid && got.fault_lo.cause == EXC_FETCH_ACCESS,
          "first part error not reported");
    check(got.uc === '0, "hit kept on a faulting first part");
    fetch_block(start_y, 1'b0, 0, got, latency);
    check(!got.fault_lo.valid && got.fault_hi.valid && got.fault_hi.cause == EXC_FETCH_ACCESS,
          "second part error not reported");
    check(got.split == 14 && got.uc === '0, "hit kept over a faulting second part");
    fetch_block(start_z, 1'b0, 0, got, latency);
    check(got.fault_hi.valid, "second part error not reported before the hit's end");
    check_hit(got, fill_z, "hit that ends before the faulting second part");
    error_lines.delete();

    // SFENCE.VMA clears the cache
    $display("ucache_fetch_tb: SFENCE.VMA");
    send_fill(fill_a);
    settle(3);
    backend_redirect(CAUSE_MISPREDICT);
    fetch_block(start_a, 1'b1, 0, got, latency);
    check_hit(got, fill_a, "hit before SFENCE.VMA");
    backend_redirect(CAUSE_SFENCE_VMA);
    fetch_block(start_a, 1'b1, 0, got, latency);
    check(!got.uc.hit, "hit after SFENCE.VMA");

    settle(FillLatency + 4);
    $display("ucache_fetch_tb: %0d checks, %0d access and %0d hit events", checks, access_events,
             hit_events);
    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
