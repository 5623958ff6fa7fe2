// Fetch control: F1 and F2

`include "dif_assert.svh"

module dif_fetch_control
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Blocks from the FTQ
    input  logic                       fetch_req_valid_i,
    output logic                       fetch_req_ready_o,
    input  fetch_req_t                 fetch_req_i,
    input  flush_t                     flush_i,
    input  logic                       flush_internal_i,
    input  logic       [FTQ_IDX_W-1:0] ftq_head_i,

    // Accepted back-end redirect
    input logic            redirect_accept_i,
    input redirect_cause_e redirect_cause_i,

    // Blocks to delivery
    output logic        resp_valid_o,
    input  logic        resp_ready_i,
    output fetch_resp_t resp_o,

    // ITLB lookup and miss port
    output logic  [      1:0][XLEN-PAGE_OFFSET_W-1:0] itlb_page_o,
    input  xlat_t [      1:0]                         itlb_result_i,
    input  logic  [      1:0]                         itlb_late_i,
    input  logic                                      itlb_translate_i,
    output logic                                      itlb_miss_valid_o,
    output logic  [VPN_W-1:0]                         itlb_miss_vpn_o,
    input  logic                                      itlb_miss_done_i,
    input  xlat_t                                     itlb_miss_xlat_i,

    // Fences
    output logic fence_o,
    output logic sfence_o,
    output logic uc_fence_o,

    // Instruction cache arrays
    output logic                 icache_lookup_o,
    output logic [ IC_SET_W-1:0] icache_rd_set_o,
    output logic                 icache_rd_odd_o,
    output logic                 icache_rd_inner_o,
    output logic                 icache_replay_o,
    output logic [ IC_SET_W-1:0] icache_replay_set_o,
    output logic                 icache_replay_odd_o,
    output logic                 icache_replay_inner_o,
    input  logic                 icache_need_tag_i,
    input  logic [          1:0] icache_need_bank_i,
    output logic [ IC_TAG_W-1:0] icache_ppn_lo_o,
    output logic [ IC_TAG_W-1:0] icache_ppn_hi_o,
    output logic [          1:0] icache_touch_o,
    input  logic                 icache_hit_lo_i,
    input  logic                 icache_hit_hi_i,
    input  logic [IC_HALF_W-1:0] icache_half_a_i,
    input  logic [IC_HALF_W-1:0] icache_half_b_i,

    // Fill buffers
    output logic [1:0]                  fill_req_valid_o,
    output logic [1:0][  IC_LINE_W-1:0] fill_req_line_o,
    input  logic [1:0]                  fill_req_ok_i,
    input  logic [1:0][  FILL_ID_W-1:0] fill_req_id_i,
    input  logic [1:0]                  fill_done_hit_i,
    input  logic [1:0]                  fill_done_ripe_i,
    input  logic [1:0]                  fill_done_error_i,
    input  logic [1:0][2*IC_HALF_W-1:0] fill_done_data_i,
    output logic [1:0][  FILL_ID_W-1:0] fill_fwd_id_o,
    input  logic [1:0]                  fill_fwd_ready_i,
    input  logic [1:0]                  fill_fwd_error_i,
    input  logic [1:0][2*IC_HALF_W-1:0] fill_fwd_data_i,
    input  logic [1:0]                  fill_wr_left_i,
    output logic [1:0]                  fill_go_o,
    input  logic                        fill_issued_i,
    input  logic                        prefetch_issued_i,

    // Prefetch probes
    output logic                          f1_read_early_o,
    input  logic                          probe_req_i,
    input  logic                          probe_force_i,
    output logic                          probe_go_o,
    input  logic [XLEN-PAGE_OFFSET_W-1:0] probe_page_i,
    input  logic                          probe_clash_i,

    // Micro-op cache
    output logic                uc_lookup_o,
    output logic                uc_cmp_o,
    output logic                uc_cmp_ok_o,
    output logic    [PPN_W-1:0] uc_cmp_ppn_o,
    output logic                uc_first_o,
    input  logic                uc_hit_i,
    input  uc_hit_t             uc_rec_i,
    output logic                uc_fill_hold_o,
    input  logic                uc_fill_go_i,

    // Performance events
    output perf_events_t events_o
);

  localparam int unsigned FillWaitLimit = 4;
  localparam int unsigned FillWaitW = $clog2(FillWaitLimit + 1);
  localparam int unsigned HalfBit = IC_OFFSET_W - 1;
  localparam int unsigned ParcelBits = OFFSET_W + 1;
  localparam int unsigned Parts = 2;
  localparam int unsigned Lo = 0;
  localparam int unsigned Hi = 1;

  // Drop a block younger than the flushed one
  function automatic logic flushed(flush_t flush, logic [FTQ_IDX_W-1:0] idx,
                                   logic [FTQ_IDX_W-1:0] head);
    return flush.valid && (flush.all || ftq_age(idx, head) > ftq_age(flush.ftq_idx, head));
  endfunction

  // Block geometry
  function automatic logic needs_second(logic [VADDR_W-1:0] start);
    return start[HalfBit] && start[HalfBit-1:1] != '0;
  endfunction

  function automatic logic crosses_page(logic [VADDR_W-1:0] start);
    return needs_second(start) && &start[PAGE_OFFSET_W-1:IC_OFFSET_W];
  endfunction

  // Fences and flush history

  logic flush_q;

  assign fence_o    = redirect_accept_i && redirect_cause_i == CAUSE_FENCE_I;
  assign sfence_o   = redirect_accept_i && redirect_cause_i == CAUSE_SFENCE_VMA;
  assign uc_fence_o = fence_o || sfence_o;

  // Track whether the next block can have a carry-in
  logic first_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_next_q <= 1'b1;
    end else if (flush_i.valid) begin
      first_next_q <= flush_i.all;
    end else if (fetch_req_valid_i && fetch_req_ready_o) begin
      first_next_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i.valid;
    end
  end

  // Track whether a block was read for F1 since the last flush
  logic first_read_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_read_due_q <= 1'b1;
    end else if (flush_i.valid) begin
      first_read_due_q <= 1'b1;
    end else if (fetch_req_valid_i && fetch_req_ready_o) begin
      first_read_due_q <= 1'b0;
    end
  end

  // F2 block state

  logic f2_valid_q;
  fetch_req_t f2_req_q;
  logic f2_second_q;
  logic f2_cross_q;
  logic f2_lookup_q;
  logic f2_fresh_q;
  logic f2_missed_q;
  part_state_e [Parts-1:0] part_state_q;
  xlat_t [Parts-1:0] part_xlat_q;
  fetch_fault_t [Parts-1:0] part_fault_q;
  logic [Parts-1:0][FILL_ID_W-1:0] part_id_q;
  logic [IC_HALF_W-1:0] hold_a_q;
  logic [IC_HALF_W-1:0] hold_b_q;

  logic f2_valid_d;
  fetch_req_t f2_req_d;
  logic f2_second_d;
  logic f2_cross_d;
  logic f2_lookup_d;
  logic f2_fresh_d;
  logic f2_missed_d;
  xlat_t [Parts-1:0] xlat_now;
  logic [Parts-1:0] needs_xlat;
  logic [Parts-1:0] late;
  part_state_e [Parts-1:0] part_state_d;
  xlat_t [Parts-1:0] part_xlat_d;
  fetch_fault_t [Parts-1:0] part_fault_d;
  logic [Parts-1:0][FILL_ID_W-1:0] part_id_d;
  logic [IC_HALF_W-1:0] hold_a_d;
  logic [IC_HALF_W-1:0] hold_b_d;

  logic [IC_SET_W-1:0] f2_set;
  logic [Parts-1:0][VPN_W-1:0] f2_vpn;
  logic f2_kill;

  assign f2_set = f2_req_q.start[PAGE_OFFSET_W-1:IC_OFFSET_W];
  assign f2_vpn[Lo] = f2_req_q.start[VADDR_W-1:PAGE_OFFSET_W];
  assign f2_vpn[Hi] = f2_cross_q ? f2_vpn[Lo] + 1'b1 : f2_vpn[Lo];
  assign fill_req_line_o[Lo] = {xlat_now[Lo].ppn, f2_set};
  assign fill_req_line_o[Hi] = {xlat_now[Hi].ppn, f2_set + 1'b1};
  assign f2_kill = f2_valid_q && flushed(flush_i, f2_req_q.ftq_idx, ftq_head_i);

  // Micro-op cache state of the F2 block

  logic uc_early;
  logic uc_looked_q;
  logic uc_lost_q;
  logic uc_first_q;
  logic uc_early_q;
  logic uc_bare_q;

  // F2 evaluation

  logic [Parts-1:0] evaluate;
  logic [Parts-1:0] hit;
  logic [Parts-1:0] resolve;
  logic [Parts-1:0] final_now;
  logic [Parts-1:0] from_done;
  logic [Parts-1:0][2*IC_HALF_W-1:0] buffer_line;
  logic [Parts-1:0] final_part;
  fetch_fault_t [Parts-1:0] new_fault;
  logic [IC_HALF_W-1:0] new_a;
  logic [IC_HALF_W-1:0] new_b;
  logic [IC_HALF_W-1:0] cur_a;
  logic [IC_HALF_W-1:0] cur_b;
  logic lo_faults;
  logic resp_fire;
  logic replay_req;
  logic translated;
  logic xlat_new_q;
  logic urgent_replay;

  assign hit[Lo] = icache_hit_lo_i;
  assign hit[Hi] = icache_hit_hi_i;

  // Take the ITLB result in the first F2 cycle, the kept one later
  assign xlat_now[Lo] = f2_fresh_q ? itlb_result_i[Lo] : part_xlat_q[Lo];
  assign xlat_now[Hi] = !f2_fresh_q ? part_xlat_q[Hi] : f2_cross_q ? itlb_result_i[Hi]
                      : itlb_result_i[Lo];

  // A translation that was installed while the block was in F1 counts as arriving then, so the
  // part is read again like after any TLB response and keeps the cost of r+2
  assign late[Lo] = f2_fresh_q && itlb_late_i[Lo];
  assign late[Hi] = f2_fresh_q && (f2_cross_q ? itlb_late_i[Hi] : itlb_late_i[Lo]);

  // Resolve each part from the arrays, a finished fill or a fault
  always_comb begin
    new_a = '0;
    new_b = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      evaluate[part] = f2_valid_q && f2_lookup_q && part_state_q[part] == PART_LOOKUP &&
          !xlat_now[part].miss && !late[part];
      from_done[part] = evaluate[part] && !xlat_now[part].fault.valid && !hit[part] &&
          fill_done_hit_i[part];
      fill_req_valid_o[part] = evaluate[part] && !xlat_now[part].fault.valid && !hit[part] &&
          !fill_done_hit_i[part] && !f2_kill;
      icache_touch_o[part] = evaluate[part] && !xlat_now[part].fault.valid;
      new_fault[part] = '0;
      new_fault[part].cause = EXC_FETCH_ACCESS;
      resolve[part] = 1'b0;
      final_now[part] = 1'b0;
      buffer_line[part] = fill_done_data_i[part];
      if (evaluate[part]) begin
        resolve[part]   = xlat_now[part].fault.valid || hit[part] || fill_done_hit_i[part];
        final_now[part] = xlat_now[part].fault.valid || hit[part] || fill_done_ripe_i[part];
        new_fault[part] = xlat_now[part].fault;
        if (from_done[part]) begin
          new_fault[part].valid = fill_done_error_i[part];
          new_fault[part].cause = EXC_FETCH_ACCESS;
        end
      end else if (f2_valid_q && part_state_q[part] == PART_FILL) begin
        resolve[part] = fill_fwd_ready_i[part];
        new_fault[part].valid = fill_fwd_error_i[part];
        buffer_line[part] = fill_fwd_data_i[part];
      end
    end

    // Take the half lines of the resolving parts
    if (evaluate[Lo] && !from_done[Lo]) begin
      new_a = icache_half_a_i;
      new_b = icache_half_b_i;
    end else begin
      new_a = f2_req_q.start[HalfBit] ? buffer_line[Lo][IC_HALF_W+:IC_HALF_W] : buffer_line[Lo][0+:IC_HALF_W];
      new_b = buffer_line[Lo][IC_HALF_W+:IC_HALF_W];
    end
    if (f2_second_q) begin
      new_b = evaluate[Hi] && !from_done[Hi] ? icache_half_b_i : buffer_line[Hi][0+:IC_HALF_W];
      if (new_fault[Hi].valid) begin
        new_b = '0;
      end
    end
    if (new_fault[Lo].valid) begin
      new_a = '0;
      if (!f2_second_q) begin
        new_b = '0;
      end
    end
  end

  // A part is final once done, or when it resolves from the arrays or a ripe fill buffer. A line
  // taken in its first cycle in a buffer is offered from the hold register in the next cycle,
  // which keeps the fill cost at d+2.
  assign final_part[Lo] = part_state_q[Lo] == PART_DONE || (resolve[Lo] && final_now[Lo]);
  assign lo_faults = part_state_q[Lo] == PART_DONE ? part_fault_q[Lo].valid : new_fault[Lo].valid;
  assign final_part[Hi] = part_state_q[Hi] == PART_DONE || (resolve[Hi] && final_now[Hi]) ||
      (final_part[Lo] && lo_faults);

  // Send no bytes of a block whose first part faults
  always_comb begin
    cur_a = part_state_q[Lo] == PART_DONE ? hold_a_q : new_a;
    cur_b = (f2_second_q ? part_state_q[Hi] : part_state_q[Lo]) == PART_DONE ? hold_b_q : new_b;
    if (lo_faults) begin
      cur_a = '0;
      cur_b = '0;
    end
  end

  // Offer the block once every part is final, or at once on a hit that cannot have a carry-in
  assign uc_early = f2_valid_q && uc_first_q && uc_hit_i;
  assign resp_valid_o = f2_valid_q && (&final_part || uc_early);
  assign resp_fire = resp_valid_o && resp_ready_i;

  always_comb begin
    logic [2*PARCELS-1:0][PARCEL_W-1:0] window;
    resp_o = '0;
    window = {cur_b, cur_a};
    resp_o.ftq_idx = f2_req_q.ftq_idx;
    resp_o.start = f2_req_q.start;
    resp_o.start_hi = f2_req_q.start_hi;
    resp_o.restart = f2_req_q.restart;
    resp_o.parcels_valid = &final_part && !uc_bare_q;
    for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
      resp_o.parcels[parcel] = window[ParcelBits'(parcel)+ParcelBits'(f2_req_q.start[OFFSET_W:1])];
    end
    resp_o.split = f2_second_q ? ParcelBits'(PARCELS) - ParcelBits'(f2_req_q.start[OFFSET_W:1])
                               : ParcelBits'(PARCELS);
    resp_o.fault_lo = part_state_q[Lo] == PART_DONE ? part_fault_q[Lo] : new_fault[Lo];
    if (f2_second_q && !lo_faults) begin
      resp_o.fault_hi = part_state_q[Hi] == PART_DONE ? part_fault_q[Hi] : new_fault[Hi];
    end
    resp_o.page_cross = f2_cross_q;
    if (!resp_o.parcels_valid) begin
      resp_o.parcels  = '0;
      resp_o.fault_lo = '0;
      resp_o.fault_hi = '0;
    end
    resp_o.ppn_lo = resp_o.fault_lo.valid ? '0 : xlat_now[Lo].ppn;
    resp_o.uc = uc_rec_i;

    // Withdraw a hit whose bytes fault, so that delivery decodes the fault as on a miss
    if (resp_o.fault_lo.valid ||
        (resp_o.fault_hi.valid && ParcelBits'(uc_rec_i.end_offset) >= resp_o.split)) begin
      resp_o.uc = '0;
    end
    resp_o.uc.no_fill = uc_lost_q || f2_cross_q;
  end

  // Ask for the next translation, first part first
  for (genvar part = 0; part < Parts; part++) begin : gen_needs_xlat
    assign needs_xlat[part] = part_state_q[part] == PART_XLAT ||
        (f2_fresh_q && part_state_q[part] == PART_LOOKUP && xlat_now[part].miss);
  end

  assign itlb_miss_valid_o = f2_valid_q && |needs_xlat;
  assign itlb_miss_vpn_o = needs_xlat[Lo] ? f2_vpn[Lo] : f2_vpn[Hi];

  // Read the arrays again once a part has its translation. The replay does not wait for a flush,
  // which keeps the flush off the array enables, and a block that the flush drops loses the read.
  assign replay_req = f2_valid_q && (!f2_lookup_q || |late) &&
      (part_state_q[Lo] == PART_LOOKUP || part_state_q[Hi] == PART_LOOKUP);

  // Note a translation from the miss port for the replay that follows it
  always_comb begin
    translated = 1'b0;
    for (int unsigned part = 0; part < Parts; part++) begin
      if (needs_xlat[part] && itlb_miss_done_i && f2_vpn[part] == itlb_miss_vpn_o) begin
        translated = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_new_q <= 1'b0;
    end else begin
      xlat_new_q <= translated && !f2_kill;
    end
  end

  // A replay right after a translation goes ahead of a forced install or probe, which then waits
  // one more cycle. This keeps the TLB miss cost at r+2. Translations arrive at most every other
  // cycle, so the install wait stays bounded.
  assign urgent_replay = replay_req && (|late || xlat_new_q);

  // Array arbitration

  logic [FillWaitW-1:0] fill_wait_q;
  logic fill_force;
  logic probe_forced;
  logic fetch_blocked;
  logic f2_waiting;
  logic f1_owner;
  logic f1_keep;
  logic f1_new_block;
  logic replay_go;
  logic fetch_uses;
  logic probe_port;
  logic f1_read;
  logic probe_forced_early;
  logic fetch_blocked_early;
  logic replay_go_early;

  // Fills and probes take the arrays by force after their wait, never right after a flush. A
  // probe never goes in a flush cycle either, because the flush empties the queue that holds
  // its line. The grants read only the internal part of a flush, which keeps the redirect port
  // off them. A back-end flush drops the F1 request and the F2 block alike, so only the probe
  // grant and fetch_req_ready_o read it, as last gates.
  assign fill_force = |fill_wr_left_i && fill_wait_q == FillWaitW'(FillWaitLimit) && !flush_q &&
      !urgent_replay;
  assign probe_forced = probe_req_i && probe_force_i && !probe_clash_i && !flush_q &&
      !flush_internal_i && !urgent_replay && !fill_force;
  assign fetch_blocked = fill_force || probe_forced;
  assign replay_go = replay_req && !fetch_blocked;

  // Read for an offered request before it is known to be taken, so that the array enables do
  // not wait for the tag compare. A block waiting on a translation or fill cannot leave F2, so
  // then the arrays go to installs and probes unless an internal flush frees F2. A back-end
  // redirect frees F2 as well, but its new block comes one cycle later.
  assign f2_waiting = f2_valid_q && !uc_early_q && (part_state_q[Lo] inside {PART_XLAT, PART_FILL} ||
      (part_state_q[Hi] inside {PART_XLAT, PART_FILL} && !part_xlat_q[Lo].fault.valid &&
       !part_fault_q[Lo].valid));
  assign f1_owner = fetch_req_valid_i && !(f2_waiting && !flush_internal_i) && !fetch_blocked &&
      !replay_go;
  assign fetch_uses = f1_owner || replay_go;

  // Give ITLB port 1 to the prefetcher unless the offered request starts in the last half line
  // of its page. The full page-cross test is left out here to keep it off the CAM input.
  assign probe_port = probe_forced || (f2_waiting && !flush_internal_i) ||
      !(&fetch_req_i.start[PAGE_OFFSET_W-1:HalfBit]);

  // Take the new block of an override while its flush drops the F2 block. That block is one that
  // P1 handled after the named block, so waiting for F2 to empty would cost the override a cycle.
  // A request that F1 does not read is never taken, not even one that a back-end flush drops.
  assign fetch_req_ready_o = (!f2_valid_q || resp_fire || (flush_i.valid && flush_i.all) ||
      (flush_i.keep_next && f2_kill)) && !(f2_waiting && !flush_internal_i) && !fetch_blocked &&
      !replay_go;
  assign f1_read = fetch_req_valid_i && fetch_req_ready_o;
  assign f1_new_block = flush_i.keep_next && (fetch_req_i.ftq_idx == ftq_next(flush_i.ftq_idx));
  assign f1_keep = !flushed(flush_i, fetch_req_i.ftq_idx, ftq_head_i) || f1_new_block;

  assign fill_go_o = flush_q ? '0 : fill_wr_left_i & ~({2{fetch_uses}} & icache_need_bank_i);
  assign probe_go_o = probe_req_i && probe_port && !probe_clash_i && !flush_q && !flush_i.valid &&
      !(fetch_uses && icache_need_tag_i);

  // Form the F1 read again without the flush terms, for the prefetcher. It equals the F1 read in
  // every cycle without a flush, and a flush empties the prefetch queue anyway.
  assign probe_forced_early = probe_req_i && probe_force_i && !probe_clash_i && !flush_q &&
      !urgent_replay && !fill_force;
  assign fetch_blocked_early = fill_force || probe_forced_early;
  assign replay_go_early = replay_req && !fetch_blocked_early;
  assign f1_read_early_o = fetch_req_valid_i && (!f2_valid_q || resp_fire) &&
      !fetch_blocked_early && !replay_go_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= '0;
    end else if ((fill_wr_left_i & ~fill_go_o) == '0) begin
      fill_wait_q <= '0;
    end else if (fill_wait_q != FillWaitW'(FillWaitLimit)) begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
  end

  // Address the arrays and the ITLB. The cache checks the held rows of the offered request and
  // of the replay side by side, and the replay grant only picks one.
  assign icache_lookup_o = fetch_uses;
  assign icache_replay_o = replay_go;
  assign icache_rd_set_o = fetch_req_i.start[PAGE_OFFSET_W-1:IC_OFFSET_W];
  assign icache_rd_odd_o = fetch_req_i.start[HalfBit];
  assign icache_rd_inner_o = fetch_req_i.start[HalfBit-1:1] != '0;
  assign icache_replay_set_o = f2_set;
  assign icache_replay_odd_o = f2_req_q.start[HalfBit];
  assign icache_replay_inner_o = f2_req_q.start[HalfBit-1:1] != '0;
  assign icache_ppn_lo_o = xlat_now[Lo].ppn;
  assign icache_ppn_hi_o = xlat_now[Hi].ppn;

  assign itlb_page_o[Lo] = {fetch_req_i.start_hi, fetch_req_i.start[VADDR_W-1:PAGE_OFFSET_W]};
  assign itlb_page_o[Hi] = probe_port ? probe_page_i : itlb_page_o[Lo] + 1'b1;

  // Micro-op cache

  // A waiting fill takes the arrays from the lookup of this cycle. It is held while the first
  // block after a flush is due, which keeps the redirect cost when P1 or F2 delays that block.
  assign uc_lookup_o = f1_owner && !uc_fill_go_i;
  assign uc_cmp_o = f2_valid_q && f2_fresh_q;
  assign uc_cmp_ok_o = uc_looked_q && !xlat_now[Lo].miss && !xlat_now[Lo].fault.valid && !late[Lo];
  assign uc_cmp_ppn_o = xlat_now[Lo].ppn;
  assign uc_first_o = uc_first_q;
  assign uc_fill_hold_o = first_read_due_q;

  // Note how the new block was looked up, and whether it went out without its bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_looked_q <= 1'b0;
      uc_lost_q   <= 1'b0;
      uc_first_q  <= 1'b0;
      uc_early_q  <= 1'b0;
      uc_bare_q   <= 1'b0;
    end else if (f1_read) begin
      uc_looked_q <= !uc_fill_go_i;
      uc_lost_q   <= uc_fill_go_i;
      uc_first_q  <= first_next_q;
      uc_early_q  <= 1'b0;
      uc_bare_q   <= 1'b0;
    end else begin
      uc_early_q <= uc_early_q || uc_early;
      uc_bare_q  <= uc_bare_q || (resp_valid_o && !resp_ready_i && !resp_o.parcels_valid);
    end
  end

  // F2 next state

  always_comb begin
    f2_valid_d = f2_valid_q;
    f2_req_d = f2_req_q;
    f2_second_d = f2_second_q;
    f2_cross_d = f2_cross_q;
    f2_lookup_d = replay_go;
    f2_fresh_d = 1'b0;
    f2_missed_d = f2_missed_q;
    part_state_d = part_state_q;
    part_xlat_d = xlat_now;
    part_fault_d = part_fault_q;
    part_id_d = part_id_q;
    hold_a_d = hold_a_q;
    hold_b_d = hold_b_q;

    // Advance the parts of the waiting block
    for (int unsigned part = 0; part < Parts; part++) begin
      if (resolve[part]) begin
        part_state_d[part] = PART_DONE;
        part_fault_d[part] = new_fault[part];
      end else if (fill_req_valid_o[part] && fill_req_ok_i[part]) begin
        part_state_d[part] = PART_FILL;
        part_id_d[part] = fill_req_id_i[part];
        f2_missed_d = 1'b1;
      end else if (needs_xlat[part] && itlb_miss_done_i && f2_vpn[part] == itlb_miss_vpn_o) begin
        part_state_d[part] = PART_LOOKUP;
        part_xlat_d[part]  = itlb_miss_xlat_i;
      end else if (needs_xlat[part]) begin
        part_state_d[part] = PART_XLAT;
      end
    end

    // Keep the half lines of resolved parts
    if (resolve[Lo]) begin
      hold_a_d = new_a;
      if (!f2_second_q) begin
        hold_b_d = new_b;
      end
    end
    if (f2_second_q && resolve[Hi]) begin
      hold_b_d = new_b;
    end

    if (resp_fire || f2_kill) begin
      f2_valid_d = 1'b0;
    end

    // Take a new block from F1
    if (f1_read) begin
      f2_lookup_d = 1'b1;
      f2_fresh_d = 1'b1;
      f2_valid_d = f1_keep;
      f2_req_d = fetch_req_i;
      f2_second_d = needs_second(fetch_req_i.start);
      f2_cross_d = crosses_page(fetch_req_i.start);
      f2_missed_d = 1'b0;
      part_state_d[Lo] = PART_LOOKUP;
      part_state_d[Hi] = f2_second_d ? PART_LOOKUP : PART_DONE;
      part_fault_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_req_q <= '0;
      f2_second_q <= 1'b0;
      f2_cross_q <= 1'b0;
      f2_lookup_q <= 1'b0;
      f2_fresh_q <= 1'b0;
      f2_missed_q <= 1'b0;
      part_state_q <= {Parts{PART_DONE}};
      part_xlat_q <= '0;
      part_fault_q <= '0;
      part_id_q <= '0;
    end else begin
      f2_valid_q <= f2_valid_d;
      f2_req_q <= f2_req_d;
      f2_second_q <= f2_second_d;
      f2_cross_q <= f2_cross_d;
      f2_lookup_q <= f2_lookup_d;
      f2_fresh_q <= f2_fresh_d;
      f2_missed_q <= f2_missed_d;
      part_state_q <= part_state_d;
      part_xlat_q <= part_xlat_d;
      part_fault_q <= part_fault_d;
      part_id_q <= part_id_d;
    end
  end

  assign fill_fwd_id_o = part_id_q;

  always_ff @(posedge clk_i) begin
    hold_a_q <= hold_a_d;
    hold_b_q <= hold_b_d;
  end

  // Events

  perf_events_t events_d;
  perf_events_t events_q;
  logic f1_accept;

  assign f1_accept = f1_read && f1_keep;

  always_comb begin
    events_d = '0;
    events_d.icache_access = f1_accept;
    events_d.icache_miss = f2_valid_q && !f2_missed_q && |(fill_req_valid_o & fill_req_ok_i);
    events_d.itlb_access = f1_accept && itlb_translate_i;
    events_d.itlb_miss = f2_valid_q && f2_fresh_q && |needs_xlat;
    events_d.fill_issued = fill_issued_i;
    events_d.prefetch_issued = prefetch_issued_i;
    events_d.uop_cache_access = f1_accept && !uc_fill_go_i;
    events_d.uop_cache_hit = uc_cmp_o && uc_hit_i && !f2_kill;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // Checks

  logic resp_hit_faults;

  assign resp_hit_faults = resp_o.fault_lo.valid ||
      (resp_o.fault_hi.valid && ParcelBits'(resp_o.uc.end_offset) >= resp_o.split);

  `DIF_ASSERT(RespStable_A,
              resp_valid_o && !resp_ready_i && !flush_i.valid |=> resp_valid_o && $stable(resp_o),
              clk_i, rst_ni)
  `DIF_ASSERT_NEVER(ProbeWithTagLookup_A, probe_go_o && fetch_uses && icache_need_tag_i, clk_i,
                    rst_ni)
  `DIF_ASSERT_NEVER(FillWithFetch_A, |(fill_go_o & icache_need_bank_i) && fetch_uses, clk_i, rst_ni)
  `DIF_ASSERT(AcceptOnOwnRead_A, f1_read |-> f1_owner, clk_i, rst_ni)
  `DIF_ASSERT(PortOneForCross_A, f1_read && crosses_page(fetch_req_i.start) |-> !probe_port, clk_i,
              rst_ni)
  `DIF_ASSERT_NEVER(ArraysAfterFlush_A, flush_q && (|fill_go_o || probe_go_o), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(ProbeInFlush_A, flush_i.valid && probe_go_o, clk_i, rst_ni)
  `DIF_ASSERT(EarlyReadAgrees_A, !flush_i.valid |-> f1_read_early_o == f1_read, clk_i, rst_ni)
  `DIF_ASSERT(SecondPartIdle_A, f2_valid_q && !f2_second_q |-> part_state_q[Hi] == PART_DONE,
              clk_i, rst_ni)
  `DIF_ASSERT(CrossNeedsSecond_A, f2_cross_q |-> f2_second_q, clk_i, rst_ni)
  `DIF_ASSERT(FlushAllValid_A, flush_i.all |-> flush_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(KeepNextIndexed_A, flush_i.keep_next |-> flush_i.valid && !flush_i.all, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(KeepNextDropsYoung_A,
                    flush_i.keep_next && f2_kill && f2_req_q.ftq_idx != ftq_next(flush_i.ftq_idx
                    ) && f2_req_q.ftq_idx != ftq_next(ftq_next(flush_i.ftq_idx)), clk_i, rst_ni)
  `DIF_ASSERT(KeepNextRestart_A, fetch_req_valid_i && f1_new_block |-> fetch_req_i.restart, clk_i,
              rst_ni)
  `DIF_ASSERT(FillWaitBounded_A, fill_force |-> fill_go_o == fill_wr_left_i, clk_i, rst_ni)
  `DIF_ASSERT(UrgentReplayApart_A, urgent_replay |=> !urgent_replay, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcFillAfterFlush_A, flush_q && uc_fill_go_i, clk_i, rst_ni)
  `DIF_ASSERT(UcFirstReadLooks_A, f1_read && first_read_due_q |-> uc_lookup_o, clk_i, rst_ni)
  `DIF_ASSERT(UcEarlyOnHit_A, resp_valid_o && !(&final_part) |-> uc_first_q && uc_hit_i, clk_i,
              rst_ni)
  `DIF_ASSERT(UcBareOnHit_A, resp_valid_o && !resp_o.parcels_valid |-> resp_o.uc.hit, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcHitOnFault_A, resp_valid_o && resp_o.uc.hit && resp_hit_faults, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcHitAcrossPage_A, resp_valid_o && resp_o.uc.hit && f2_cross_q, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcHitWithCarry_A, resp_valid_o && uc_first_q && resp_o.uc.carry_in, clk_i,
                    rst_ni)

endmodule
