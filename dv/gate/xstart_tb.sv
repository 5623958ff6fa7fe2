// Start from unknown state

`timescale 1ns / 1ps

module xstart_tb;

  import dif_pkg::*;

  // Reset length of the top-level testbench
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned MaxErrors = 20;

  // A 64-byte loop at the reset vector that ends in a JAL back to its start
  localparam logic [VADDR_W-1:0] ResetVector = 48'h0000_8000_0000;
  localparam int unsigned LoopBytes = 64;
  localparam logic [VADDR_W-1:0] JumpPc = ResetVector + VADDR_W'(LoopBytes - 4);
  localparam logic [31:0] Nop = 32'h0000_0013;
  localparam int unsigned AxiLatency = 8;

  localparam int unsigned EventBits = $bits(perf_events_t);

  // Names of the event bits, most significant first
  localparam string EventNames[EventBits] = '{
      "uop_cache_committed",
      "block_predicted",
      "override_p2",
      "override_p3",
      "override_p4",
      "redirect_backend",
      "redirect_predecode",
      "ftq_full",
      "ras_full",
      "l2_read_lost",
      "icache_access",
      "icache_miss",
      "itlb_access",
      "itlb_miss",
      "fill_issued",
      "prefetch_issued",
      "uop_cache_access",
      "uop_cache_hit",
      "bus_stall",
      "bus_empty",
      "block_committed"
  };

  logic                         clk;
  logic                         rst_n;

  logic         [BUS_SLOTS-1:0] uop_valid;
  uop_t         [BUS_SLOTS-1:0] uop;
  logic                         uop_ready;
  logic                         redirect_valid;
  logic                         redirect_ready;
  redirect_t                    redirect;
  logic                         commit_valid;
  commit_t                      commit;
  logic                         axi_ar_valid;
  logic                         axi_ar_ready;
  axi_ar_t                      axi_ar;
  logic                         axi_r_valid;
  logic                         axi_r_ready;
  axi_r_t                       axi_r;
  logic                         tlb_req_valid;
  logic                         tlb_req_ready;
  tlb_req_t                     tlb_req;
  perf_events_t                 events;
  trace_t                       trace;

  // Clock at 384 MHz
  initial clk = 1'b0;
  always #1.3 clk = !clk;

  dif_ifu_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hart_id_i       (64'd0),
      .reset_vector_i  (ResetVector),
      .uop_valid_o     (uop_valid),
      .uop_o           (uop),
      .uop_ready_i     (uop_ready),
      .redirect_valid_i(redirect_valid),
      .redirect_ready_o(redirect_ready),
      .redirect_i      (redirect),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .axi_ar_valid_o  (axi_ar_valid),
      .axi_ar_ready_i  (axi_ar_ready),
      .axi_ar_o        (axi_ar),
      .axi_r_valid_i   (axi_r_valid),
      .axi_r_ready_o   (axi_r_ready),
      .axi_r_i         (axi_r),
      .tlb_req_valid_o (tlb_req_valid),
      .tlb_req_ready_i (tlb_req_ready),
      .tlb_req_o       (tlb_req),
      .tlb_resp_valid_i(1'b0),
      .tlb_resp_i      ('0),
      .priv_i          (PRIV_M),
      .satp_i          (64'd0),
      .events_o        (events),
      .trace_o         (trace)
  );

  longint unsigned cycle;
  longint unsigned released_at;
  int unsigned check_cycles;
  int unsigned seed;
  int errors;
  int x_errors;
  bit in_reset;

  // Traffic counts
  longint unsigned micro_ops;
  longint unsigned commits;
  longint unsigned bursts;
  longint unsigned redirects;
  longint unsigned redirect_cycle;
  longint unsigned x_cycles;

  // Memory side
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned       due;
  } burst_t;
  burst_t pending[$];
  int beat;

  // Back end
  logic [VADDR_W-1:0] expected_pc;
  logic [PARCELS-1:0] block_committed;
  logic [PARCELS-1:0] block_taken;
  commit_t commit_queue[$];

  function automatic void fail(string message);
    errors++;
    $display("ERROR [%0d] xstart: %s", cycle, message);
  endfunction

  function automatic logic [31:0] encode_jal(int offset);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'd0, 7'b1101111};
  endfunction

  function automatic logic [31:0] word_at(logic [AXI_ADDR_W-1:0] address);
    if (address == AXI_ADDR_W'(JumpPc)) return encode_jal(-int'(LoopBytes - 4));
    return Nop;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(logic [AXI_ADDR_W-1:0] line, int index);
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      data[word*32+:32] = word_at(line + AXI_ADDR_W'(index * AXI_DATA_W / 8 + word * 4));
    end
    return data;
  endfunction

  // Report one unknown bit of a control output
  function automatic void report_unknown(string port, logic value);
    if ($isunknown(value)) begin
      x_errors++;
      if (x_errors <= MaxErrors)
        fail($sformatf("%s is %b in cycle %0d after reset", port, value, cycle - released_at));
    end
  endfunction

  // Check every control output for X or Z
  function automatic void check_known();
    int x_before;
    x_before = x_errors;
    for (int slot = 0; slot < BUS_SLOTS; slot++)
    report_unknown($sformatf("uop_valid_o[%0d]", slot), uop_valid[slot]);
    report_unknown("redirect_ready_o", redirect_ready);
    report_unknown("axi_ar_valid_o", axi_ar_valid);
    report_unknown("axi_r_ready_o", axi_r_ready);
    report_unknown("tlb_req_valid_o", tlb_req_valid);
    for (int bit_index = 0; bit_index < EventBits; bit_index++)
    report_unknown($sformatf("events_o.%s", EventNames[bit_index]), events[EventBits-1-bit_index]);
    report_unknown("trace_o.alloc_valid", trace.alloc_valid);
    report_unknown("trace_o.final_valid", trace.final_valid);
    report_unknown("trace_o.final4_valid", trace.final4_valid);
    report_unknown("trace_o.redirect_valid", trace.redirect_valid);
    report_unknown("trace_o.train_valid", trace.train_valid);
    report_unknown("trace_o.train_tage_valid", trace.train_tage_valid);
    report_unknown("trace_o.train_it_valid", trace.train_it_valid);
    report_unknown("trace_o.u_reset", trace.u_reset);
    report_unknown("trace_o.ras_commit", trace.ras_commit);
    report_unknown("trace_o.alloc_l2_lost", trace.alloc_l2_lost);
    report_unknown("trace_o.l2_write", trace.l2_write);
    report_unknown("trace_o.l2_busy", trace.l2_busy);
    report_unknown("trace_o.sweep_busy", trace.sweep_busy);
    for (int slot = 0; slot < BUS_SLOTS; slot++)
    report_unknown($sformatf("trace_o.bus_cached[%0d]", slot), trace.bus_cached[slot]);
    if (x_errors != x_before) x_cycles++;
  endfunction

  // Valid and ready outputs must be low in reset
  function automatic void check_quiet();
    if (uop_valid !== '0) fail($sformatf("uop_valid_o is %b in reset", uop_valid));
    if (redirect_ready !== 1'b0) fail($sformatf("redirect_ready_o is %b in reset", redirect_ready));
    if (axi_ar_valid !== 1'b0) fail($sformatf("axi_ar_valid_o is %b in reset", axi_ar_valid));
    if (axi_r_ready !== 1'b0) fail($sformatf("axi_r_ready_o is %b in reset", axi_r_ready));
    if (tlb_req_valid !== 1'b0) fail($sformatf("tlb_req_valid_o is %b in reset", tlb_req_valid));
  endfunction

  // Take the micro-ops of this cycle and queue a commit at each block end
  function automatic void take_micro_ops();
    for (int slot = 0; slot < BUS_SLOTS; slot++) begin
      if (uop_valid[slot] !== 1'b1) continue;
      micro_ops++;
      if (uop[slot].pc !== expected_pc)
        fail($sformatf("micro-op at %h, expected %h", uop[slot].pc, expected_pc));
      if (uop[slot].exc_valid !== 1'b0) fail($sformatf("exception micro-op at %h", uop[slot].pc));
      block_committed[uop[slot].offset] = 1'b1;
      if (uop[slot].pc == JumpPc) begin
        block_taken[uop[slot].offset] = 1'b1;
        expected_pc = ResetVector;
      end else begin
        expected_pc = uop[slot].pc + (uop[slot].rvc ? 2 : 4);
      end
      if (uop[slot].block_last) begin
        commit_queue.push_back('{ftq_idx: uop[slot].ftq_idx, committed: block_committed,
                               taken: block_taken, target: block_taken != '0 ? ResetVector : '0});
        block_committed = '0;
        block_taken = '0;
      end
    end
  endfunction

  // Answer each fill with two beats after a fixed latency
  task automatic step_memory();
    axi_r_valid <= 1'b0;
    axi_r <= '0;
    if (pending.size() > 0 && cycle >= pending[0].due) begin
      axi_r_valid <= 1'b1;
      axi_r.id <= pending[0].id;
      axi_r.data <= beat_data(pending[0].addr, beat);
      axi_r.resp <= AXI_RESP_OKAY;
      axi_r.last <= beat == 1;
      if (beat == 1) begin
        void'(pending.pop_front());
        beat = 0;
      end else begin
        beat = 1;
      end
    end
  endtask

  // Sample the outputs of the cycle that ends at this edge and drive the next one
  task automatic step();
    if (in_reset) begin
      check_quiet();
      return;
    end
    check_known();

    if (axi_ar_valid === 1'b1 && axi_ar_ready) begin
      bursts++;
      pending.push_back('{id: axi_ar.id, addr: axi_ar.addr, due: cycle + 64'(AxiLatency)});
    end
    if (tlb_req_valid === 1'b1 && tlb_req_ready)
      fail("TLB request in M mode, where fetch does not translate");
    if (redirect_valid && redirect_ready === 1'b1) begin
      redirects++;
      redirect_cycle = cycle - released_at;
      redirect_valid <= 1'b0;
    end
    if (uop_ready) take_micro_ops();

    step_memory();
    commit_valid <= 1'b0;
    if (commit_queue.size() > 0) begin
      commit_valid <= 1'b1;
      commit <= commit_queue.pop_front();
      commits++;
    end
    uop_ready <= $urandom_range(0, 3) != 0;
  endtask

  initial begin
    check_cycles = 6000;
    seed = 1;
    void'($value$plusargs("CYCLES=%d", check_cycles));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display(
        "xstart: reset for %0d cycles, then %0d cycles checked from an unknown start, seed %0d",
        ResetCycles, check_cycles, seed);

    // Hold every input quiet in reset
    uop_ready = 1'b0;
    redirect_valid = 1'b0;
    redirect = '0;
    commit_valid = 1'b0;
    commit = '0;
    axi_ar_ready = 1'b0;
    axi_r_valid = 1'b0;
    axi_r = '0;
    tlb_req_ready = 1'b0;
    expected_pc = ResetVector;
    block_committed = '0;
    block_taken = '0;
    beat = 0;
    cycle = 0;
    in_reset = 1'b1;

    // Give the reset a falling edge after time zero
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;

    repeat (ResetCycles) begin
      @(posedge clk);
      cycle++;
      step();
    end

    // Release the reset just after the edge, as a reset synchronizer would, and offer a
    // redirect to the reset vector in the first cycle after it, which restarts fetch there
    #0.1;
    rst_n = 1'b1;
    redirect_valid = 1'b1;
    redirect.cause = CAUSE_EXCEPTION;
    redirect.target = ResetVector;
    axi_ar_ready = 1'b1;
    tlb_req_ready = 1'b1;
    in_reset = 1'b0;
    released_at = cycle;
    $display("[%0d] xstart: reset released", cycle);

    repeat (check_cycles) begin
      @(posedge clk);
      cycle++;
      step();
      if ((cycle - released_at) % 1000 == 0)
        $display(
            "[%0d] xstart: %0d cycles checked, %0d micro-ops, %0d commits, %0d bursts, %0d errors",
            cycle,
            cycle - released_at,
            micro_ops,
            commits,
            bursts,
            errors
        );
      if (errors >= MaxErrors) break;
    end

    // Require traffic, so that the check covers fetch and delivery as well as the sweep
    if (micro_ops == 0) fail("no micro-op was delivered");
    if (commits == 0) fail("no block was committed");
    if (bursts == 0) fail("no fill was sent");
    if (redirects != 1) fail($sformatf("%0d redirects accepted, 1 expected", redirects));
    else if (redirect_cycle != 1)
      fail($sformatf("redirect accepted in cycle %0d after reset, not in the first", redirect_cycle
           ));
    $display("xstart: %0d cycles checked, %0d with an unknown control output (%0d bits in all)",
             cycle - released_at, x_cycles, x_errors);
    $display("xstart: %0d micro-ops, %0d commits, %0d bursts, redirect accepted in cycle %0d",
             micro_ops, commits, bursts, redirect_cycle);
    if (errors == 0) begin
      $display("TEST PASSED xstart seed %0d", seed);
    end else begin
      $display("TEST FAILED xstart seed %0d (%0d errors)", seed, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
