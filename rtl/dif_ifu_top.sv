// Drayton-IFU top level

`include "dif_assert.svh"

module dif_ifu_top
  import dif_pkg::*;
#(
  parameter int unsigned U_RESET_PERIOD = U_RESET_PERIOD_DEFAULT
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Identity
  input  logic [XLEN-1:0]               hart_id_i,
  input  logic [VADDR_W-1:0]            reset_vector_i,

  // Rename bus
  output logic [BUS_SLOTS-1:0]          uop_valid_o,
  output uop_t [BUS_SLOTS-1:0]          uop_o,
  input  logic                          uop_ready_i,

  // Redirect from the back end
  input  logic                          redirect_valid_i,
  output logic                          redirect_ready_o,
  input  redirect_t                     redirect_i,

  // Commit from the back end
  input  logic                          commit_valid_i,
  input  commit_t                       commit_i,

  // AXI4 read master
  output logic                          axi_ar_valid_o,
  input  logic                          axi_ar_ready_i,
  output axi_ar_t                       axi_ar_o,
  input  logic                          axi_r_valid_i,
  output logic                          axi_r_ready_o,
  input  axi_r_t                        axi_r_i,

  // TLB miss port
  output logic                          tlb_req_valid_o,
  input  logic                          tlb_req_ready_i,
  output tlb_req_t                      tlb_req_o,
  input  logic                          tlb_resp_valid_i,
  input  tlb_resp_t                     tlb_resp_i,

  // Privilege
  input  priv_e                         priv_i,
  input  logic [XLEN-1:0]               satp_i,

  // Performance events and verification trace
  output perf_events_t                  events_o,
  output trace_t                        trace_o
);

  // Prediction side to fetch side
  logic         fetch_req_valid;
  logic         fetch_req_ready;
  fetch_req_t   fetch_req;
  logic         prefetch_req_valid;
  logic         prefetch_req_ready;
  fetch_req_t   prefetch_req;
  flush_t       flush;
  logic         flush_internal;
  logic [FTQ_IDX_W-1:0] ftq_head;
  logic         redirect_accept;

  // Fetch side to delivery side
  logic         fetch_resp_valid;
  logic         fetch_resp_ready;
  fetch_resp_t  fetch_resp;

  // Delivery side to prediction side
  logic [FTQ_IDX_W-1:0] final_rd_idx;
  ftq_final_t   final_rd;
  logic         pd_info_valid;
  logic [FTQ_IDX_W-1:0] pd_info_idx;
  pd_info_t     pd_info;
  logic         pd_info_cached;
  logic         pd_redirect_valid;
  pd_redirect_t pd_redirect;

  // Delivery side to fetch side
  logic         uc_fill_valid;
  uc_fill_t     uc_fill;
  logic         uc_fill_go;
  logic         uc_busy_skip;
  logic [FTQ_IDX_W-1:0] uc_busy_skip_idx;

  // Bus slots served by the micro-op cache
  logic [BUS_SLOTS-1:0] uop_cached;

  // Events of each side
  perf_events_t predict_events;
  perf_events_t fetch_events;
  perf_events_t deliver_events;

  // Prediction, FTQ and training
  dif_predict #(
    .U_RESET_PERIOD(U_RESET_PERIOD)
  ) u_predict (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .hart_id_i           (hart_id_i),
    .reset_vector_i      (reset_vector_i),
    .redirect_valid_i    (redirect_valid_i),
    .redirect_ready_o    (redirect_ready_o),
    .redirect_i          (redirect_i),
    .commit_valid_i      (commit_valid_i),
    .commit_i            (commit_i),
    .fetch_req_valid_o   (fetch_req_valid),
    .fetch_req_ready_i   (fetch_req_ready),
    .fetch_req_o         (fetch_req),
    .prefetch_req_valid_o(prefetch_req_valid),
    .prefetch_req_ready_i(prefetch_req_ready),
    .prefetch_req_o      (prefetch_req),
    .flush_o             (flush),
    .flush_internal_o    (flush_internal),
    .ftq_head_o          (ftq_head),
    .final_rd_idx_i      (final_rd_idx),
    .final_rd_o          (final_rd),
    .pd_info_valid_i     (pd_info_valid),
    .pd_info_idx_i       (pd_info_idx),
    .pd_info_i           (pd_info),
    .pd_info_cached_i    (pd_info_cached),
    .pd_redirect_valid_i (pd_redirect_valid),
    .pd_redirect_i       (pd_redirect),
    .bus_cached_i        (uop_cached),
    .resp_load_i         (fetch_resp_valid && fetch_resp_ready),
    .resp_i              (fetch_resp),
    .uc_fill_valid_i     (uc_fill_valid),
    .uc_fill_i           (uc_fill),
    .uc_fill_go_i        (uc_fill_go),
    .uc_busy_skip_i      (uc_busy_skip),
    .uc_busy_skip_idx_i  (uc_busy_skip_idx),
    .events_o            (predict_events),
    .trace_o             (trace_o)
  );

  // ITLB, instruction cache, fills and prefetch
  dif_fetch u_fetch (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .fetch_req_valid_i   (fetch_req_valid),
    .fetch_req_ready_o   (fetch_req_ready),
    .fetch_req_i         (fetch_req),
    .prefetch_req_valid_i(prefetch_req_valid),
    .prefetch_req_ready_o(prefetch_req_ready),
    .prefetch_req_i      (prefetch_req),
    .flush_i             (flush),
    .flush_internal_i    (flush_internal),
    .ftq_head_i          (ftq_head),
    .redirect_accept_i   (redirect_accept),
    .redirect_i          (redirect_i),
    .priv_i              (priv_i),
    .satp_i              (satp_i),
    .resp_valid_o        (fetch_resp_valid),
    .resp_ready_i        (fetch_resp_ready),
    .resp_o              (fetch_resp),
    .uc_fill_valid_i     (uc_fill_valid),
    .uc_fill_i           (uc_fill),
    .uc_fill_go_o        (uc_fill_go),
    .axi_ar_valid_o      (axi_ar_valid_o),
    .axi_ar_ready_i      (axi_ar_ready_i),
    .axi_ar_o            (axi_ar_o),
    .axi_r_valid_i       (axi_r_valid_i),
    .axi_r_ready_o       (axi_r_ready_o),
    .axi_r_i             (axi_r_i),
    .tlb_req_valid_o     (tlb_req_valid_o),
    .tlb_req_ready_i     (tlb_req_ready_i),
    .tlb_req_o           (tlb_req_o),
    .tlb_resp_valid_i    (tlb_resp_valid_i),
    .tlb_resp_i          (tlb_resp_i),
    .events_o            (fetch_events)
  );

  // Predecode, alignment, decode and the micro-op queue
  dif_deliver u_deliver (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .fetch_resp_valid_i  (fetch_resp_valid),
    .fetch_resp_ready_o  (fetch_resp_ready),
    .fetch_resp_i        (fetch_resp),
    .flush_i             (flush),
    .ftq_head_i          (ftq_head),
    .final_rd_idx_o      (final_rd_idx),
    .final_rd_i          (final_rd),
    .pd_info_valid_o     (pd_info_valid),
    .pd_info_idx_o       (pd_info_idx),
    .pd_info_o           (pd_info),
    .pd_info_cached_o    (pd_info_cached),
    .pd_redirect_valid_o (pd_redirect_valid),
    .pd_redirect_o       (pd_redirect),
    .uop_valid_o         (uop_valid_o),
    .uop_o               (uop_o),
    .uop_ready_i         (uop_ready_i),
    .uop_cached_o        (uop_cached),
    .uc_fill_valid_o     (uc_fill_valid),
    .uc_fill_o           (uc_fill),
    .uc_busy_skip_o      (uc_busy_skip),
    .uc_busy_skip_idx_o  (uc_busy_skip_idx),
    .events_o            (deliver_events)
  );

  // Redirect accept and events
  dif_side_join u_side_join (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .redirect_valid_i   (redirect_valid_i),
    .redirect_ready_i   (redirect_ready_o),
    .redirect_accept_o  (redirect_accept),
    .predict_events_i   (predict_events),
    .fetch_events_i     (fetch_events),
    .deliver_events_i   (deliver_events),
    .events_o           (events_o)
  );

  // Interface checks
  `DIF_ASSERT_KNOWN(UopValidKnown_A, uop_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(ArValidKnown_A, axi_ar_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(TlbReqValidKnown_A, tlb_req_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(RedirectReadyKnown_A, redirect_ready_o, clk_i, rst_ni)
  `DIF_ASSERT(UopValidContiguous_A, ((uop_valid_o + 1'b1) & uop_valid_o) == '0, clk_i, rst_ni)
  `DIF_ASSERT(UopHeldWhileStalled_A,
              $past(|uop_valid_o && !uop_ready_i && !flush.valid) |-> uop_valid_o == $past(uop_valid_o),
              clk_i, rst_ni)

endmodule
