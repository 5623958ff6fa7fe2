// Fetch side: F1 and F2

`include "dif_assert.svh"

module dif_fetch
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Blocks from the FTQ
    input  logic                       fetch_req_valid_i,
    output logic                       fetch_req_ready_o,
    input  fetch_req_t                 fetch_req_i,
    input  logic                       prefetch_req_valid_i,
    output logic                       prefetch_req_ready_o,
    // Some fields of these channels serve other units, such as the root page number in satp
    /* verilator lint_off UNUSEDSIGNAL */
    input  fetch_req_t                 prefetch_req_i,
    input  flush_t                     flush_i,
    input  logic       [FTQ_IDX_W-1:0] ftq_head_i,

    // Accepted back-end redirect
    input logic      redirect_accept_i,
    input redirect_t redirect_i,

    // Privilege
    input priv_e            priv_i,
    input logic  [XLEN-1:0] satp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Blocks to delivery
    output logic        resp_valid_o,
    input  logic        resp_ready_i,
    output fetch_resp_t resp_o,

    // Micro-op cache fills from delivery, none where left open
    input logic     uc_fill_valid_i = 1'b0,
    input uc_fill_t uc_fill_i = '0,

    // AXI4 read master
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ar_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,

    // TLB miss port
    output logic      tlb_req_valid_o,
    input  logic      tlb_req_ready_i,
    output tlb_req_t  tlb_req_o,
    input  logic      tlb_resp_valid_i,
    input  tlb_resp_t tlb_resp_i,

    // Performance events
    output perf_events_t events_o
);

  localparam int unsigned FillWaitLimit = 4;
  localparam int unsigned FillWaitW = $clog2(FillWaitLimit + 1);
  localparam int unsigned HalfBit = IC_OFFSET_W - 1;
  localparam int unsigned ParcelBits = OFFSET_W + 1;
  localparam int unsigned Parts = 2;
  localparam int unsigned SatpModeLsb = 60;
  localparam int unsigned SatpAsidLsb = 44;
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
  logic fence;
  logic sfence;

  assign fence  = redirect_accept_i && redirect_i.cause == CAUSE_FENCE_I;
  assign sfence = redirect_accept_i && redirect_i.cause == CAUSE_SFENCE_VMA;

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
  logic [Parts-1:0][IC_LINE_W-1:0] f2_line;
  logic f2_kill;

  assign f2_set = f2_req_q.start[PAGE_OFFSET_W-1:IC_OFFSET_W];
  assign f2_vpn[Lo] = f2_req_q.start[VADDR_W-1:PAGE_OFFSET_W];
  assign f2_vpn[Hi] = f2_cross_q ? f2_vpn[Lo] + 1'b1 : f2_vpn[Lo];
  assign f2_line[Lo] = {xlat_now[Lo].ppn, f2_set};
  assign f2_line[Hi] = {xlat_now[Hi].ppn, f2_set + 1'b1};
  assign f2_kill = f2_valid_q && flushed(flush_i, f2_req_q.ftq_idx, ftq_head_i);

  // Units

  logic [1:0][XLEN-PAGE_OFFSET_W-1:0] itlb_page;
  xlat_t [1:0] itlb_result;
  logic [1:0] itlb_late;
  logic translate;
  logic miss_valid;
  logic [VPN_W-1:0] miss_vpn;
  logic miss_done;
  xlat_t miss_xlat;

  logic rd_tag;
  logic rd_data;
  logic [IC_SET_W-1:0] rd_set;
  logic rd_odd;
  logic [IC_TAG_W-1:0] cmp_ppn_lo;
  logic [Parts-1:0] touch;
  logic hit_lo;
  logic hit_hi;
  logic [IC_HALF_W-1:0] half_a;
  logic [IC_HALF_W-1:0] half_b;

  logic [Parts-1:0] fill_req_valid;
  logic [Parts-1:0] fill_req_ok;
  logic [Parts-1:0][FILL_ID_W-1:0] fill_req_id;
  logic [Parts-1:0] done_hit;
  logic [Parts-1:0] done_ripe;
  logic [Parts-1:0] done_error;
  logic [Parts-1:0][2*IC_HALF_W-1:0] done_data;
  logic [Parts-1:0] fwd_ready;
  logic [Parts-1:0] fwd_error;
  logic [Parts-1:0][2*IC_HALF_W-1:0] fwd_data;
  logic fill_wr_req;
  logic fill_go;
  logic [IC_LINE_W-1:0] fill_wr_line;
  logic [IC_WAY_W-1:0] fill_wr_way;
  logic [IC_SET_W-1:0] victim_set;
  logic [IC_WAY_W-1:0] victim_way;
  logic [2*IC_HALF_W-1:0] fill_wr_data;
  logic fill_issued;
  logic prefetch_issued;

  logic f1_read;
  logic pf_room;
  logic probe_req;
  logic probe_force;
  logic probe_go;
  logic [XLEN-PAGE_OFFSET_W-1:0] probe_page;
  logic [IC_SET_W-1:0] probe_set;
  logic probe_check;
  logic [IC_TAG_W-1:0] probe_ppn;
  logic pf_miss_valid;
  logic [IC_LINE_W-1:0] pf_miss_line;

  logic uc_lookup;
  logic uc_fill_go;
  logic uc_cmp;
  logic uc_cmp_ok;
  logic uc_hit;
  logic uc_early;
  uc_hit_t uc_rec;
  logic uc_looked_q;
  logic uc_lost_q;
  logic uc_first_q;
  logic uc_early_q;
  logic uc_bare_q;

  dif_itlb #(
      .PORTS(2)
  ) u_itlb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .priv_i             (priv_i),
      .satp_mode_i        (satp_i[SatpModeLsb+:4]),
      .satp_asid_i        (satp_i[SatpAsidLsb+:ASID_W]),
      .translate_o        (translate),
      .lookup_page_i      (itlb_page),
      .lookup_o           (itlb_result),
      .lookup_late_o      (itlb_late),
      .miss_valid_i       (miss_valid),
      .miss_vpn_i         (miss_vpn),
      .miss_done_o        (miss_done),
      .miss_xlat_o        (miss_xlat),
      .sfence_i           (sfence),
      .sfence_addr_valid_i(redirect_i.sfence_addr_valid),
      .sfence_asid_valid_i(redirect_i.sfence_asid_valid),
      .sfence_vpn_i       (redirect_i.sfence_vaddr[VADDR_W-1:PAGE_OFFSET_W]),
      .sfence_asid_i      (redirect_i.sfence_asid),
      .tlb_req_valid_o    (tlb_req_valid_o),
      .tlb_req_ready_i    (tlb_req_ready_i),
      .tlb_req_o          (tlb_req_o),
      .tlb_resp_valid_i   (tlb_resp_valid_i),
      .tlb_resp_i         (tlb_resp_i)
  );

  dif_icache u_icache (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_tag_i    (rd_tag),
      .rd_data_i   (rd_data),
      .rd_set_i    (rd_set),
      .rd_odd_i    (rd_odd),
      .ppn_lo_i    (cmp_ppn_lo),
      .ppn_hi_i    (xlat_now[Hi].ppn),
      .touch_lo_i  (touch[Lo]),
      .touch_hi_i  (touch[Hi]),
      .hit_lo_o    (hit_lo),
      .hit_hi_o    (hit_hi),
      .half_a_o    (half_a),
      .half_b_o    (half_b),
      .wr_en_i     (fill_go),
      .victim_set_i(victim_set),
      .victim_way_o(victim_way),
      .wr_way_i    (fill_wr_way),
      .wr_line_i   (fill_wr_line),
      .wr_data_i   (fill_wr_data),
      .fence_i     (fence)
  );

  dif_icache_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (fill_req_valid),
      .req_line_i       (f2_line),
      .req_ok_o         (fill_req_ok),
      .req_id_o         (fill_req_id),
      .pf_valid_i       (pf_miss_valid),
      .pf_line_i        (pf_miss_line),
      .pf_room_o        (pf_room),
      .done_hit_o       (done_hit),
      .done_ripe_o      (done_ripe),
      .done_error_o     (done_error),
      .done_data_o      (done_data),
      .fwd_id_i         (part_id_q),
      .fwd_ready_o      (fwd_ready),
      .fwd_error_o      (fwd_error),
      .fwd_data_o       (fwd_data),
      .wr_req_o         (fill_wr_req),
      .wr_gnt_i         (fill_go),
      .wr_line_o        (fill_wr_line),
      .wr_way_o         (fill_wr_way),
      .victim_set_o     (victim_set),
      .victim_way_i     (victim_way),
      .wr_data_o        (fill_wr_data),
      .fence_i          (fence),
      .axi_ar_valid_o   (axi_ar_valid_o),
      .axi_ar_ready_i   (axi_ar_ready_i),
      .axi_ar_o         (axi_ar_o),
      .axi_r_valid_i    (axi_r_valid_i),
      .axi_r_ready_o    (axi_r_ready_o),
      .axi_r_i          (axi_r_i),
      .fill_issued_o    (fill_issued),
      .prefetch_issued_o(prefetch_issued)
  );

  dif_prefetch u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (prefetch_req_valid_i),
      .req_ready_o   (prefetch_req_ready_o),
      .req_idx_i     (prefetch_req_i.ftq_idx),
      .req_start_i   (prefetch_req_i.start[VADDR_W-1:IC_OFFSET_W]),
      .req_start_hi_i(prefetch_req_i.start_hi),
      .flush_i       (flush_i.valid),
      .ftq_head_i    (ftq_head_i),
      .fetch_valid_i (f1_read),
      .fetch_idx_i   (fetch_req_i.ftq_idx),
      .room_i        (pf_room),
      .probe_req_o   (probe_req),
      .probe_force_o (probe_force),
      .probe_go_i    (probe_go),
      .probe_page_o  (probe_page),
      .probe_set_o   (probe_set),
      .probe_xlat_i  (itlb_result[Hi]),
      .check_o       (probe_check),
      .check_ppn_o   (probe_ppn),
      .check_hit_i   (hit_lo),
      .miss_valid_o  (pf_miss_valid),
      .miss_line_o   (pf_miss_line)
  );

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

  assign hit[Lo] = hit_lo;
  assign hit[Hi] = hit_hi;

  // Take the ITLB result in the first F2 cycle, the kept one later
  assign xlat_now[Lo] = f2_fresh_q ? itlb_result[Lo] : part_xlat_q[Lo];
  assign xlat_now[Hi] = !f2_fresh_q ? part_xlat_q[Hi] : f2_cross_q ? itlb_result[Hi]
                      : itlb_result[Lo];

  // A translation that was installed while the block was in F1 counts as arriving then, so the
  // part is read again like after any TLB response and keeps the cost of r+2
  assign late[Lo] = f2_fresh_q && itlb_late[Lo];
  assign late[Hi] = f2_fresh_q && (f2_cross_q ? itlb_late[Hi] : itlb_late[Lo]);

  // Resolve each part from the arrays, a finished fill or a fault
  always_comb begin
    new_a = '0;
    new_b = '0;
    for (int unsigned part = 0; part < Parts; part++) begin
      evaluate[part] = f2_valid_q && f2_lookup_q && part_state_q[part] == PART_LOOKUP &&
          !xlat_now[part].miss && !late[part];
      from_done[part] = evaluate[part] && !xlat_now[part].fault.valid && !hit[part] &&
          done_hit[part];
      fill_req_valid[part] = evaluate[part] && !xlat_now[part].fault.valid && !hit[part] &&
          !done_hit[part] && !f2_kill;
      touch[part] = evaluate[part] && !xlat_now[part].fault.valid;
      new_fault[part] = '0;
      new_fault[part].cause = EXC_FETCH_ACCESS;
      resolve[part] = 1'b0;
      final_now[part] = 1'b0;
      buffer_line[part] = done_data[part];
      if (evaluate[part]) begin
        resolve[part]   = xlat_now[part].fault.valid || hit[part] || done_hit[part];
        final_now[part] = xlat_now[part].fault.valid || hit[part] || done_ripe[part];
        new_fault[part] = xlat_now[part].fault;
        if (from_done[part]) begin
          new_fault[part].valid = done_error[part];
          new_fault[part].cause = EXC_FETCH_ACCESS;
        end
      end else if (f2_valid_q && part_state_q[part] == PART_FILL) begin
        resolve[part] = fwd_ready[part];
        new_fault[part].valid = fwd_error[part];
        buffer_line[part] = fwd_data[part];
      end
    end

    // Take the half lines of the resolving parts
    if (evaluate[Lo] && !from_done[Lo]) begin
      new_a = half_a;
      new_b = half_b;
    end else begin
      new_a = f2_req_q.start[HalfBit] ? buffer_line[Lo][IC_HALF_W+:IC_HALF_W] : buffer_line[Lo][0+:IC_HALF_W];
      new_b = buffer_line[Lo][IC_HALF_W+:IC_HALF_W];
    end
    if (f2_second_q) begin
      new_b = evaluate[Hi] && !from_done[Hi] ? half_b : buffer_line[Hi][0+:IC_HALF_W];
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
  assign uc_early = f2_valid_q && uc_first_q && uc_hit;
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
    resp_o.uc = uc_rec;
    resp_o.uc.no_fill = uc_lost_q || f2_cross_q;
  end

  // Ask for the next translation, first part first
  for (genvar part = 0; part < Parts; part++) begin : gen_needs_xlat
    assign needs_xlat[part] = part_state_q[part] == PART_XLAT ||
        (f2_fresh_q && part_state_q[part] == PART_LOOKUP && xlat_now[part].miss);
  end

  assign miss_valid = f2_valid_q && |needs_xlat;
  assign miss_vpn = needs_xlat[Lo] ? f2_vpn[Lo] : f2_vpn[Hi];

  // Read the arrays again once a part has its translation. A flush that names a block replays
  // without its age compare, which keeps that compare off the array enables. A dropped block
  // loses the read, and fetch could not take the arrays in that cycle anyway.
  assign replay_req = f2_valid_q && !flush_i.all && (!f2_lookup_q || |late) &&
      (part_state_q[Lo] == PART_LOOKUP || part_state_q[Hi] == PART_LOOKUP);

  // Note a translation from the miss port for the replay that follows it
  always_comb begin
    translated = 1'b0;
    for (int unsigned part = 0; part < Parts; part++) begin
      if (needs_xlat[part] && miss_done && f2_vpn[part] == miss_vpn) begin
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

  // Fills and probes take the arrays by force after their wait, never right after a flush
  assign fill_force = fill_wr_req && fill_wait_q == FillWaitW'(FillWaitLimit) && !flush_q &&
      !urgent_replay;
  assign probe_forced = probe_req && probe_force && !flush_q && !urgent_replay && !fill_force;
  assign fetch_blocked = fill_force || probe_forced;
  assign replay_go = replay_req && !fetch_blocked;

  // Read for an offered request before it is known to be taken, so that the array enables do
  // not wait for the tag compare. A block waiting on a translation or fill cannot leave F2, so
  // then the arrays go to installs and probes unless a flush frees F2.
  assign f2_waiting = f2_valid_q && !uc_early_q && (part_state_q[Lo] inside {PART_XLAT, PART_FILL} ||
      (part_state_q[Hi] inside {PART_XLAT, PART_FILL} && !part_xlat_q[Lo].fault.valid &&
       !part_fault_q[Lo].valid));
  assign f1_owner = fetch_req_valid_i && !(f2_waiting && !flush_i.valid) && !fetch_blocked &&
      !replay_go;
  assign fetch_uses = f1_owner || replay_go;

  // Give ITLB port 1 to the prefetcher unless the offered request starts in the last half line
  // of its page. The full page-cross test is left out here to keep it off the CAM input.
  assign probe_port = probe_forced || (f2_waiting && !flush_i.valid) ||
      !(&fetch_req_i.start[PAGE_OFFSET_W-1:HalfBit]);

  // Take the new block of an override while its flush drops the F2 block. That block is one that
  // P1 handled after the named block, so waiting for F2 to empty would cost the override a cycle.
  assign fetch_req_ready_o = (!f2_valid_q || resp_fire || (flush_i.valid && flush_i.all) ||
      (flush_i.keep_next && f2_kill)) && !fetch_blocked && !replay_go;
  assign f1_read = fetch_req_valid_i && fetch_req_ready_o;
  assign f1_new_block = flush_i.keep_next && (fetch_req_i.ftq_idx == ftq_next(flush_i.ftq_idx));
  assign f1_keep = !flushed(flush_i, fetch_req_i.ftq_idx, ftq_head_i) || f1_new_block;

  assign fill_go = fill_wr_req && !flush_q && (fill_force || !fetch_uses);
  assign probe_go = probe_req && probe_port && !flush_q && !fill_go &&
      (probe_forced || !fetch_uses);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= '0;
    end else if (fill_go || !fill_wr_req) begin
      fill_wait_q <= '0;
    end else if (fill_wait_q != FillWaitW'(FillWaitLimit)) begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
  end

  // Address the arrays and the ITLB
  assign rd_tag = fetch_uses || probe_go;
  assign rd_data = fetch_uses;
  assign rd_set = replay_go ? f2_set : f1_owner ? fetch_req_i.start[PAGE_OFFSET_W-1:IC_OFFSET_W]
                : probe_set;
  assign rd_odd = replay_go ? f2_req_q.start[HalfBit] : fetch_req_i.start[HalfBit];
  assign cmp_ppn_lo = probe_check ? probe_ppn : xlat_now[Lo].ppn;

  assign itlb_page[Lo] = {fetch_req_i.start_hi, fetch_req_i.start[VADDR_W-1:PAGE_OFFSET_W]};
  assign itlb_page[Hi] = probe_port ? probe_page : itlb_page[Lo] + 1'b1;

  // Micro-op cache

  // A waiting fill takes the arrays from the lookup of this cycle
  assign uc_lookup = f1_owner && !uc_fill_go;
  assign uc_cmp = f2_valid_q && f2_fresh_q;
  assign uc_cmp_ok = uc_looked_q && !xlat_now[Lo].miss && !xlat_now[Lo].fault.valid && !late[Lo];

  dif_uop_cache u_uop_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (uc_lookup),
      .lookup_start_i(fetch_req_i.start),
      .cmp_i         (uc_cmp),
      .cmp_ok_i      (uc_cmp_ok),
      .cmp_ppn_i     (xlat_now[Lo].ppn),
      .cmp_first_i   (uc_first_q),
      .hit_o         (uc_hit),
      .rec_o         (uc_rec),
      .fill_valid_i  (uc_fill_valid_i),
      .fill_i        (uc_fill_i),
      .fill_hold_i   (flush_q),
      .fill_go_o     (uc_fill_go),
      .fence_i       (fence || sfence)
  );

  // Note how the new block was looked up, and whether it went out without its bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_looked_q <= 1'b0;
      uc_lost_q   <= 1'b0;
      uc_first_q  <= 1'b0;
      uc_early_q  <= 1'b0;
      uc_bare_q   <= 1'b0;
    end else if (f1_read) begin
      uc_looked_q <= !uc_fill_go;
      uc_lost_q   <= uc_fill_go;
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
      end else if (fill_req_valid[part] && fill_req_ok[part]) begin
        part_state_d[part] = PART_FILL;
        part_id_d[part] = fill_req_id[part];
        f2_missed_d = 1'b1;
      end else if (needs_xlat[part] && miss_done && f2_vpn[part] == miss_vpn) begin
        part_state_d[part] = PART_LOOKUP;
        part_xlat_d[part]  = miss_xlat;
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
    events_d.icache_miss = f2_valid_q && !f2_missed_q && |(fill_req_valid & fill_req_ok);
    events_d.itlb_access = f1_accept && translate;
    events_d.itlb_miss = f2_valid_q && f2_fresh_q && |needs_xlat;
    events_d.fill_issued = fill_issued;
    events_d.prefetch_issued = prefetch_issued;
    events_d.uop_cache_access = f1_accept && !uc_fill_go;
    events_d.uop_cache_hit = uc_cmp && uc_hit && !f2_kill;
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

  `DIF_ASSERT(RespStable_A,
              resp_valid_o && !resp_ready_i && !flush_i.valid |=> resp_valid_o && $stable(resp_o),
              clk_i, rst_ni)
  `DIF_ASSERT_NEVER(LookupAndProbe_A, f2_lookup_q && probe_check, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(FillWithFetch_A, fill_go && fetch_uses, clk_i, rst_ni)
  `DIF_ASSERT(AcceptOnOwnRead_A, f1_read |-> f1_owner, clk_i, rst_ni)
  `DIF_ASSERT(PortOneForCross_A, f1_read && crosses_page(fetch_req_i.start) |-> !probe_port, clk_i,
              rst_ni)
  `DIF_ASSERT_NEVER(ArraysAfterFlush_A, flush_q && (fill_go || probe_go), clk_i, rst_ni)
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
  `DIF_ASSERT(
      FillWaitBounded_A,
      fill_wr_req && !flush_q && !urgent_replay && fill_wait_q == FillWaitW'(FillWaitLimit) |-> fill_go,
      clk_i, rst_ni)
  `DIF_ASSERT(UrgentReplayApart_A, urgent_replay |=> !urgent_replay, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcFillAfterFlush_A, flush_q && uc_fill_go, clk_i, rst_ni)
  `DIF_ASSERT(UcEarlyOnHit_A, resp_valid_o && !(&final_part) |-> uc_first_q && uc_hit, clk_i, rst_ni)
  `DIF_ASSERT(UcBareOnHit_A, resp_valid_o && !resp_o.parcels_valid |-> resp_o.uc.hit, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcHitAcrossPage_A, resp_valid_o && resp_o.uc.hit && f2_cross_q, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(UcHitWithCarry_A, resp_valid_o && uc_first_q && resp_o.uc.carry_in, clk_i,
                    rst_ni)
  `DIF_ASSERT_KNOWN(RespValidKnown_A, resp_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FetchReadyKnown_A, fetch_req_ready_o, clk_i, rst_ni)

endmodule
