// Fetch side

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
    input  logic                       flush_internal_i,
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

    // Micro-op cache fill write, for the trace
    output logic uc_fill_go_o,

    // Performance events
    output perf_events_t events_o
);

  localparam int unsigned SatpModeLsb = 60;
  localparam int unsigned SatpAsidLsb = 44;
  localparam int unsigned Lo = 0;
  localparam int unsigned Hi = 1;

  // ITLB
  logic [1:0][XLEN-PAGE_OFFSET_W-1:0] itlb_page;
  xlat_t [1:0] itlb_result;
  logic [1:0] itlb_late;
  logic translate;
  logic miss_valid;
  logic [VPN_W-1:0] miss_vpn;
  logic miss_done;
  xlat_t miss_xlat;
  logic fence;
  logic sfence;
  logic uc_fence;

  // Instruction cache
  logic lookup;
  logic [IC_SET_W-1:0] rd_set;
  logic rd_odd;
  logic rd_inner;
  logic replay;
  logic [IC_SET_W-1:0] replay_set;
  logic replay_odd;
  logic replay_inner;
  logic [1:0] need_bank;
  logic need_tag;
  logic [IC_TAG_W-1:0] ppn_lo;
  logic [IC_TAG_W-1:0] ppn_hi;
  logic [1:0] touch;
  logic hit_lo;
  logic hit_hi;
  logic [IC_HALF_W-1:0] half_a;
  logic [IC_HALF_W-1:0] half_b;

  // Fills
  logic [1:0] fill_req_valid;
  logic [1:0][IC_LINE_W-1:0] fill_req_line;
  logic [1:0] fill_req_ok;
  logic [1:0][FILL_ID_W-1:0] fill_req_id;
  logic [1:0] done_hit;
  logic [1:0] done_ripe;
  logic [1:0] done_error;
  logic [1:0][2*IC_HALF_W-1:0] done_data;
  logic [1:0][FILL_ID_W-1:0] fwd_id;
  logic [1:0] fwd_ready;
  logic [1:0] fwd_error;
  logic [1:0][2*IC_HALF_W-1:0] fwd_data;
  logic [1:0] fill_wr_left;
  logic [1:0] fill_go;
  logic [IC_LINE_W-1:0] fill_wr_line;
  logic [IC_WAY_W-1:0] fill_wr_way;
  logic [IC_SET_W-1:0] victim_set;
  logic [IC_WAY_W-1:0] victim_way;
  logic [2*IC_HALF_W-1:0] fill_wr_data;
  logic fill_issued;
  logic prefetch_issued;

  // Prefetch
  logic f1_read_early;
  logic [1:0] pf_room;
  logic probe_req;
  logic probe_force;
  logic probe_go;
  logic [XLEN-PAGE_OFFSET_W-1:0] probe_page;
  logic [IC_SET_W-1:0] probe_set;
  logic probe_clash;
  logic [IC_TAG_W-1:0] probe_ppn;
  logic probe_hit;
  logic pf_miss_valid;
  logic [IC_LINE_W-1:0] pf_miss_line;

  // Micro-op cache
  logic uc_lookup;
  logic uc_cmp;
  logic uc_cmp_ok;
  logic [PPN_W-1:0] uc_cmp_ppn;
  logic uc_first;
  logic uc_hit;
  uc_hit_t uc_rec;
  logic uc_fill_hold;
  logic uc_fill_go;

  // F1 and F2 control
  dif_fetch_control u_control (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fetch_req_valid_i    (fetch_req_valid_i),
      .fetch_req_ready_o    (fetch_req_ready_o),
      .fetch_req_i          (fetch_req_i),
      .flush_i              (flush_i),
      .flush_internal_i     (flush_internal_i),
      .ftq_head_i           (ftq_head_i),
      .redirect_accept_i    (redirect_accept_i),
      .redirect_cause_i     (redirect_i.cause),
      .resp_valid_o         (resp_valid_o),
      .resp_ready_i         (resp_ready_i),
      .resp_o               (resp_o),
      .itlb_page_o          (itlb_page),
      .itlb_result_i        (itlb_result),
      .itlb_late_i          (itlb_late),
      .itlb_translate_i     (translate),
      .itlb_miss_valid_o    (miss_valid),
      .itlb_miss_vpn_o      (miss_vpn),
      .itlb_miss_done_i     (miss_done),
      .itlb_miss_xlat_i     (miss_xlat),
      .fence_o              (fence),
      .sfence_o             (sfence),
      .uc_fence_o           (uc_fence),
      .icache_lookup_o      (lookup),
      .icache_rd_set_o      (rd_set),
      .icache_rd_odd_o      (rd_odd),
      .icache_rd_inner_o    (rd_inner),
      .icache_replay_o      (replay),
      .icache_replay_set_o  (replay_set),
      .icache_replay_odd_o  (replay_odd),
      .icache_replay_inner_o(replay_inner),
      .icache_need_tag_i    (need_tag),
      .icache_need_bank_i   (need_bank),
      .icache_ppn_lo_o      (ppn_lo),
      .icache_ppn_hi_o      (ppn_hi),
      .icache_touch_o       (touch),
      .icache_hit_lo_i      (hit_lo),
      .icache_hit_hi_i      (hit_hi),
      .icache_half_a_i      (half_a),
      .icache_half_b_i      (half_b),
      .fill_req_valid_o     (fill_req_valid),
      .fill_req_line_o      (fill_req_line),
      .fill_req_ok_i        (fill_req_ok),
      .fill_req_id_i        (fill_req_id),
      .fill_done_hit_i      (done_hit),
      .fill_done_ripe_i     (done_ripe),
      .fill_done_error_i    (done_error),
      .fill_done_data_i     (done_data),
      .fill_fwd_id_o        (fwd_id),
      .fill_fwd_ready_i     (fwd_ready),
      .fill_fwd_error_i     (fwd_error),
      .fill_fwd_data_i      (fwd_data),
      .fill_wr_left_i       (fill_wr_left),
      .fill_go_o            (fill_go),
      .fill_issued_i        (fill_issued),
      .prefetch_issued_i    (prefetch_issued),
      .f1_read_early_o      (f1_read_early),
      .probe_req_i          (probe_req),
      .probe_force_i        (probe_force),
      .probe_go_o           (probe_go),
      .probe_page_i         (probe_page),
      .probe_clash_i        (probe_clash),
      .uc_lookup_o          (uc_lookup),
      .uc_cmp_o             (uc_cmp),
      .uc_cmp_ok_o          (uc_cmp_ok),
      .uc_cmp_ppn_o         (uc_cmp_ppn),
      .uc_first_o           (uc_first),
      .uc_hit_i             (uc_hit),
      .uc_rec_i             (uc_rec),
      .uc_fill_hold_o       (uc_fill_hold),
      .uc_fill_go_i         (uc_fill_go),
      .events_o             (events_o)
  );

  // Translation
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

  // Tag and data arrays
  dif_icache u_icache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (lookup),
      .rd_set_i      (rd_set),
      .rd_odd_i      (rd_odd),
      .rd_inner_i    (rd_inner),
      .replay_i      (replay),
      .replay_set_i  (replay_set),
      .replay_odd_i  (replay_odd),
      .replay_inner_i(replay_inner),
      .need_tag_o    (need_tag),
      .need_bank_o   (need_bank),
      .ppn_lo_i      (ppn_lo),
      .ppn_hi_i      (ppn_hi),
      .touch_lo_i    (touch[Lo]),
      .touch_hi_i    (touch[Hi]),
      .hit_lo_o      (hit_lo),
      .hit_hi_o      (hit_hi),
      .half_a_o      (half_a),
      .half_b_o      (half_b),
      .probe_i       (probe_go),
      .probe_set_i   (probe_set),
      .probe_ppn_i   (probe_ppn),
      .probe_hit_o   (probe_hit),
      .probe_clash_o (probe_clash),
      .victim_set_i  (victim_set),
      .victim_way_o  (victim_way),
      .wr_bank_i     (fill_go),
      .wr_left_i     (fill_wr_left),
      .wr_way_i      (fill_wr_way),
      .wr_line_i     (fill_wr_line),
      .wr_data_i     (fill_wr_data),
      .fence_i       (fence)
  );

  // Fill buffers and AXI reads
  dif_icache_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (fill_req_valid),
      .req_line_i       (fill_req_line),
      .req_ok_o         (fill_req_ok),
      .req_id_o         (fill_req_id),
      .pf_valid_i       (pf_miss_valid),
      .pf_line_i        (pf_miss_line),
      .pf_room_o        (pf_room),
      .done_hit_o       (done_hit),
      .done_ripe_o      (done_ripe),
      .done_error_o     (done_error),
      .done_data_o      (done_data),
      .fwd_id_i         (fwd_id),
      .fwd_ready_o      (fwd_ready),
      .fwd_error_o      (fwd_error),
      .fwd_data_o       (fwd_data),
      .wr_left_o        (fill_wr_left),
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

  // Prefetch probes
  dif_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (prefetch_req_valid_i),
      .req_ready_o     (prefetch_req_ready_o),
      .req_idx_i       (prefetch_req_i.ftq_idx),
      .req_start_i     (prefetch_req_i.start),
      .req_start_hi_i  (prefetch_req_i.start_hi),
      .flush_i         (flush_i.valid),
      .ftq_head_i      (ftq_head_i),
      .fetch_valid_i   (f1_read_early),
      .fetch_idx_i     (fetch_req_i.ftq_idx),
      .fetch_restart_i (fetch_req_i.restart),
      .fetch_start_i   (fetch_req_i.start),
      .fetch_start_hi_i(fetch_req_i.start_hi),
      .room_i          (pf_room),
      .probe_req_o     (probe_req),
      .probe_force_o   (probe_force),
      .probe_go_i      (probe_go),
      .probe_page_o    (probe_page),
      .probe_set_o     (probe_set),
      .probe_xlat_i    (itlb_result[Hi]),
      .check_ppn_o     (probe_ppn),
      .check_hit_i     (probe_hit),
      .miss_valid_o    (pf_miss_valid),
      .miss_line_o     (pf_miss_line)
  );

  // Micro-op cache
  dif_uop_cache u_uop_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_i      (uc_lookup),
      .lookup_start_i(fetch_req_i.start),
      .cmp_i         (uc_cmp),
      .cmp_ok_i      (uc_cmp_ok),
      .cmp_ppn_i     (uc_cmp_ppn),
      .cmp_first_i   (uc_first),
      .hit_o         (uc_hit),
      .rec_o         (uc_rec),
      .fill_valid_i  (uc_fill_valid_i),
      .fill_i        (uc_fill_i),
      .fill_hold_i   (uc_fill_hold),
      .fill_go_o     (uc_fill_go),
      .fence_i       (uc_fence)
  );

  assign uc_fill_go_o = uc_fill_go;

  // Checks
  `DIF_ASSERT_KNOWN(RespValidKnown_A, resp_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FetchReadyKnown_A, fetch_req_ready_o, clk_i, rst_ni)

endmodule
