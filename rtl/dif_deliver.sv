// Delivery side (F3 to F6)

`include "dif_assert.svh"

module dif_deliver
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Blocks from the fetch side
    input  logic        fetch_resp_valid_i,
    output logic        fetch_resp_ready_o,
    input  fetch_resp_t fetch_resp_i,

    // Flush and FTQ head
    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    // Prediction side
    output logic         [FTQ_IDX_W-1:0] final_rd_idx_o,
    input  ftq_final_t                   final_rd_i,
    output logic                         pd_info_valid_o,
    output logic         [FTQ_IDX_W-1:0] pd_info_idx_o,
    output pd_info_t                     pd_info_o,
    output logic                         pd_info_cached_o,
    output logic                         pd_redirect_valid_o,
    output pd_redirect_t                 pd_redirect_o,

    // Rename bus
    output logic [BUS_SLOTS-1:0] uop_valid_o,
    output uop_t [BUS_SLOTS-1:0] uop_o,
    input  logic                 uop_ready_i,
    output logic [BUS_SLOTS-1:0] uop_cached_o,

    // Micro-op cache fills
    output logic     uc_fill_valid_o,
    output uc_fill_t uc_fill_o,

    // Block that no fill collector took, for the trace
    output logic                 uc_busy_skip_o,
    output logic [FTQ_IDX_W-1:0] uc_busy_skip_idx_o,

    output perf_events_t events_o
);

  // Predecode to aligner
  logic                                            block_valid;
  logic                                            block_ready;
  pd_block_t                                       block;

  // Aligner to instruction buffer
  logic                                            ibuf_wr_valid;
  logic                                            ibuf_wr_ready;
  logic         [ PARCEL_CNT_W-1:0]                ibuf_wr_count;
  inst_entry_t  [      PARCELS-1:0]                ibuf_wr_entries;

  // Instruction buffer to decode
  logic         [ DECODE_CNT_W-1:0]                ibuf_rd_count;
  inst_entry_t  [ DECODE_WIDTH-1:0]                ibuf_rd_entries;
  logic         [ DECODE_CNT_W-1:0]                ibuf_rd_take;

  // FTQ indices of the entries that decode can take
  logic         [ DECODE_WIDTH-1:0][FTQ_IDX_W-1:0] ibuf_rd_idx;

  // Decode to micro-op queue
  logic         [ DECODE_WIDTH-1:0]                dec_valid;
  uop_t         [ DECODE_WIDTH-1:0]                dec_uops;
  logic                                            dec_ready;

  // Micro-op cache path
  logic                                            f3_valid;
  fetch_resp_t                                     f3;
  logic                                            f3_carry_in;
  logic                                            aligner_busy;
  logic         [    FTQ_IDX_W-1:0]                aligner_idx;
  logic                                            path_empty;
  logic                                            path_older;
  logic                                            wait_valid;
  logic         [    FTQ_IDX_W-1:0]                wait_idx;
  logic         [ DECODE_CNT_W-1:0]                decode_count;
  logic                                            hit;
  logic                                            hit_leave;
  logic                                            hit_carry;
  logic         [     PARCEL_W-1:0]                hit_carry_parcel;
  logic         [      VADDR_W-1:0]                hit_target;
  logic                                            hit_valid;
  logic                                            hit_drop;
  logic         [UOPQ_IN_LANES-1:0]                hit_mask;
  uop_t         [UOPQ_IN_LANES-1:0]                hit_uops;
  logic         [   UC_COUNT_W-1:0]                hit_count;
  logic                                            hit_ready;
  logic                                            hit_info_valid;
  logic         [    FTQ_IDX_W-1:0]                hit_info_idx;
  pd_info_t                                        hit_info;
  logic                                            hit_redirect_valid;
  pd_redirect_t                                    hit_redirect;

  // Loads of predecode and the aligner
  logic                                            resp_load;
  logic                                            block_load;

  // Predecode outputs before the cache path joins them
  logic                                            pd_info_valid;
  logic         [    FTQ_IDX_W-1:0]                pd_info_idx;
  pd_info_t                                        pd_info;
  logic                                            pd_redirect_valid;
  pd_redirect_t                                    pd_redirect;

  dif_predecode u_predecode (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .resp_valid_i       (fetch_resp_valid_i),
      .resp_ready_o       (fetch_resp_ready_o),
      .resp_i             (fetch_resp_i),
      .flush_i            (flush_i),
      .ftq_head_i         (ftq_head_i),
      .final_rd_idx_o     (final_rd_idx_o),
      .final_rd_i         (final_rd_i),
      .pd_info_valid_o    (pd_info_valid),
      .pd_info_idx_o      (pd_info_idx),
      .pd_info_o          (pd_info),
      .pd_redirect_valid_o(pd_redirect_valid),
      .pd_redirect_o      (pd_redirect),
      .block_valid_o      (block_valid),
      .block_ready_i      (block_ready),
      .block_o            (block),
      .f3_valid_o         (f3_valid),
      .f3_o               (f3),
      .f3_carry_in_o      (f3_carry_in),
      .hit_i              (hit),
      .hit_leave_i        (hit_leave),
      .hit_carry_i        (hit_carry),
      .hit_carry_parcel_i (hit_carry_parcel),
      .hit_target_i       (hit_target)
  );

  dif_uop_issue u_uop_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .ftq_head_i         (ftq_head_i),
      .resp_load_i        (resp_load),
      .resp_i             (fetch_resp_i),
      .f3_valid_i         (f3_valid),
      .f3_i               (f3),
      .f3_carry_in_i      (f3_carry_in),
      .final_rd_i         (final_rd_i),
      .path_empty_i       (path_empty),
      .path_older_i       (path_older),
      .wait_valid_o       (wait_valid),
      .wait_idx_o         (wait_idx),
      .hit_o              (hit),
      .hit_leave_o        (hit_leave),
      .hit_carry_o        (hit_carry),
      .hit_carry_parcel_o (hit_carry_parcel),
      .hit_target_o       (hit_target),
      .queue_valid_o      (hit_valid),
      .queue_drop_o       (hit_drop),
      .queue_mask_o       (hit_mask),
      .queue_uops_o       (hit_uops),
      .queue_count_o      (hit_count),
      .queue_ready_i      (hit_ready),
      .pd_info_valid_o    (hit_info_valid),
      .pd_info_idx_o      (hit_info_idx),
      .pd_info_o          (hit_info),
      .pd_redirect_valid_o(hit_redirect_valid),
      .pd_redirect_o      (hit_redirect)
  );

  // Order the paths and merge their outputs
  dif_path_merge u_path_merge (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ftq_head_i          (ftq_head_i),
      .fetch_resp_valid_i  (fetch_resp_valid_i),
      .fetch_resp_ready_i  (fetch_resp_ready_o),
      .resp_load_o         (resp_load),
      .block_valid_i       (block_valid),
      .block_ready_i       (block_ready),
      .block_load_o        (block_load),
      .aligner_busy_i      (aligner_busy),
      .aligner_idx_i       (aligner_idx),
      .ibuf_count_i        (ibuf_rd_count),
      .ibuf_idx_i          (ibuf_rd_idx),
      .wait_valid_i        (wait_valid),
      .wait_idx_i          (wait_idx),
      .path_empty_o        (path_empty),
      .path_older_o        (path_older),
      .decode_count_o      (decode_count),
      .pd_info_valid_i     (pd_info_valid),
      .pd_info_idx_i       (pd_info_idx),
      .pd_info_i           (pd_info),
      .pd_redirect_valid_i (pd_redirect_valid),
      .pd_redirect_i       (pd_redirect),
      .hit_info_valid_i    (hit_info_valid),
      .hit_info_idx_i      (hit_info_idx),
      .hit_info_i          (hit_info),
      .hit_redirect_valid_i(hit_redirect_valid),
      .hit_redirect_i      (hit_redirect),
      .pd_info_valid_o     (pd_info_valid_o),
      .pd_info_idx_o       (pd_info_idx_o),
      .pd_info_o           (pd_info_o),
      .pd_info_cached_o    (pd_info_cached_o),
      .pd_redirect_valid_o (pd_redirect_valid_o),
      .pd_redirect_o       (pd_redirect_o),
      .uop_valid_i         (uop_valid_o),
      .uop_ready_i         (uop_ready_i),
      .events_o            (events_o)
  );

  // Pick the FTQ index of each entry that decode can take
  for (genvar k = 0; k < DECODE_WIDTH; k++) begin : g_ibuf_idx
    assign ibuf_rd_idx[k] = ibuf_rd_entries[k].ftq_idx;
  end

  dif_aligner u_aligner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .block_valid_i(block_valid),
      .block_ready_o(block_ready),
      .block_i      (block),
      .flush_i      (flush_i),
      .ftq_head_i   (ftq_head_i),
      .wr_valid_o   (ibuf_wr_valid),
      .wr_ready_i   (ibuf_wr_ready),
      .wr_count_o   (ibuf_wr_count),
      .wr_entries_o (ibuf_wr_entries),
      .busy_o       (aligner_busy),
      .busy_idx_o   (aligner_idx)
  );

  dif_ibuf u_ibuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .ftq_head_i  (ftq_head_i),
      .wr_valid_i  (ibuf_wr_valid),
      .wr_ready_o  (ibuf_wr_ready),
      .wr_count_i  (ibuf_wr_count),
      .wr_entries_i(ibuf_wr_entries),
      .rd_count_o  (ibuf_rd_count),
      .rd_entries_o(ibuf_rd_entries),
      .rd_take_i   (ibuf_rd_take)
  );

  dif_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .ftq_head_i    (ftq_head_i),
      .ibuf_count_i  (decode_count),
      .ibuf_entries_i(ibuf_rd_entries),
      .ibuf_take_o   (ibuf_rd_take),
      .out_valid_o   (dec_valid),
      .out_uops_o    (dec_uops),
      .out_ready_i   (dec_ready)
  );

  dif_uop_queue u_uop_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .ftq_head_i  (ftq_head_i),
      .dec_valid_i (dec_valid),
      .dec_uops_i  (dec_uops),
      .dec_ready_o (dec_ready),
      .hit_valid_i (hit_valid),
      .hit_drop_i  (hit_drop),
      .hit_mask_i  (hit_mask),
      .hit_uops_i  (hit_uops),
      .hit_count_i (hit_count),
      .hit_ready_o (hit_ready),
      .uop_valid_o (uop_valid_o),
      .uop_o       (uop_o),
      .uop_ready_i (uop_ready_i),
      .uop_cached_o(uop_cached_o)
  );

  dif_uop_fill u_uop_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .ftq_head_i     (ftq_head_i),
      .block_valid_i  (block_load),
      .block_i        (block),
      .block_no_fill_i(f3.uc.no_fill),
      .block_ppn_i    (f3.ppn_lo),
      .pd_info_valid_i(pd_info_valid),
      .pd_info_idx_i  (pd_info_idx),
      .pd_info_i      (pd_info),
      .dec_valid_i    (dec_valid),
      .dec_uops_i     (dec_uops),
      .fill_valid_o   (uc_fill_valid_o),
      .fill_o         (uc_fill_o),
      .busy_skip_o    (uc_busy_skip_o),
      .busy_skip_idx_o(uc_busy_skip_idx_o)
  );

  // Assertions
  `DIF_ASSERT_KNOWN(RespReadyKnown_A, fetch_resp_ready_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PdInfoValidKnown_A, pd_info_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PdRedirectValidKnown_A, pd_redirect_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(BusValidKnown_A, uop_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FillValidKnown_A, uc_fill_valid_o, clk_i, rst_ni)

endmodule
