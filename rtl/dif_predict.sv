// Prediction side

`include "dif_assert.svh"

module dif_predict
  import dif_pkg::*;
#(
    parameter int unsigned U_RESET_PERIOD = U_RESET_PERIOD_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Identity
    input logic [   XLEN-1:0] hart_id_i,
    input logic [VADDR_W-1:0] reset_vector_i,

    // Back-end redirect and commit
    input  logic      redirect_valid_i,
    output logic      redirect_ready_o,
    input  redirect_t redirect_i,
    input  logic      commit_valid_i,
    input  commit_t   commit_i,

    // Fetch side
    output logic                       fetch_req_valid_o,
    input  logic                       fetch_req_ready_i,
    output fetch_req_t                 fetch_req_o,
    output logic                       prefetch_req_valid_o,
    input  logic                       prefetch_req_ready_i,
    output fetch_req_t                 prefetch_req_o,
    output flush_t                     flush_o,
    output logic                       flush_internal_o,
    output logic       [FTQ_IDX_W-1:0] ftq_head_o,

    // Delivery side
    input  logic         [FTQ_IDX_W-1:0] final_rd_idx_i,
    output ftq_final_t                   final_rd_o,
    input  logic                         pd_info_valid_i,
    input  logic         [FTQ_IDX_W-1:0] pd_info_idx_i,
    input  pd_info_t                     pd_info_i,
    input  logic                         pd_info_cached_i,
    input  logic                         pd_redirect_valid_i,
    input  pd_redirect_t                 pd_redirect_i,

    // Bus slots served by the micro-op cache, blocks taken by delivery and micro-op cache
    // fills, for the trace
    input logic        [BUS_SLOTS-1:0] bus_cached_i,
    input logic                        resp_load_i,
    input fetch_resp_t                 resp_i,
    input logic                        uc_fill_valid_i,
    input uc_fill_t                    uc_fill_i,
    input logic                        uc_fill_go_i,
    input logic                        uc_busy_skip_i,
    input logic        [FTQ_IDX_W-1:0] uc_busy_skip_idx_i,

    // Events and trace
    output perf_events_t events_o,
    output trace_t       trace_o
);

  // L0 BTB
  logic          [     VADDR_W-1:0]                 l0_start;
  logic                                             l0_hit;
  l0_entry_t                                        l0_entry;
  logic                                             l0_wr_valid;
  l0_entry_t                                        l0_wr_entry;

  // L1 BTB
  logic                                             l1_rd_en;
  logic          [    L1_SET_W-1:0]                 l1_rd_set;
  l1_line_t      [     L1_WAYS-1:0]                 l1_lines;
  logic          [     L1_WAYS-1:0]                 l1_valid;
  logic                                             l1_wr_valid;
  logic          [    L1_SET_W-1:0]                 l1_wr_set;
  l1_line_t                                         l1_wr_line;
  logic                                             l1_wr_way_known;
  logic          [    L1_WAY_W-1:0]                 l1_wr_way;
  logic          [    L1_WAY_W-1:0]                 l1_wr_way_chosen;
  logic                                             l1_sweep;

  // T0
  logic                                             t0_rd_en;
  logic          [    T0_ROW_W-1:0]                 t0_rd_row;
  t0_row_t                                          t0_ctr;
  logic                                             t0_wr_valid;
  logic          [    T0_ROW_W-1:0]                 t0_wr_row;
  logic          [       SLOTS-1:0]                 t0_wr_mask;
  t0_row_t                                          t0_wr_ctr;

  // TAGE
  logic                                             tage_rd_en;
  logic          [     VADDR_W-1:0]                 tage_rd_start;
  logic          [       SLOTS-1:0]                 tage_taken;
  dir_src_e      [       SLOTS-1:0]                 tage_dir_src;
  tage_meta_t                                       tage_meta;
  tage_write_t   [ TAGE_TABLES-1:0]                 tage_wr;
  logic                                             tage_u_reset;
  logic                                             tage_epoch;
  logic          [   USE_ALT_W-1:0]                 tage_use_alt;
  tage_train_t                                      tage_train;
  logic          [       SLOTS-1:0][           3:0] tage_alloc;
  logic          [       SLOTS-1:0]                 tage_decay;
  logic                                             tage_train_valid;
  logic                                             tage_sweep;

  // ITTAGE
  logic                                             itt_valid;
  logic          [     VADDR_W-1:0]                 itt_target;
  logic          [ITTAGE_SRC_W-1:0]                 itt_src;
  itt_meta_t                                        itt_meta;
  itt_write_t    [ ITTAGE_TABLES:0]                 itt_wr;
  itt_region_t   [     REGIONS-1:0]                 itt_regions;
  itt_train_t                                       itt_train;
  logic          [      LFSR_W-1:0]                 lfsr;
  logic                                             itt_attempt;
  logic          [ITTAGE_SRC_W-1:0]                 itt_alloc;
  logic                                             itt_train_valid;
  logic                                             itt_sweep;

  // Corrector
  sc_part_t                                         sc_p2_part;
  sc_meta_t                                         sc_meta;
  sc_write_t     [   SC_TABLES-1:0]                 sc_wr;
  sc_train_t                                        sc_train;
  logic          [  SC_THETA_W-1:0]                 sc_theta;
  logic          [  SC_THETA_W-1:0]                 sc_theta_now;
  logic                                             sc_sweep;

  // Loop predictor
  logic          [       SLOTS-1:0]                 loop_p2_cond;
  logic          [       SLOTS-1:0][LOOP_KEY_W-1:0] loop_p2_key;
  loop_hit_t     [       SLOTS-1:0]                 loop_p2_hit;
  logic          [       SLOTS-1:0][LOOP_KEY_W-1:0] loop_p3_key;
  loop_hit_t     [       SLOTS-1:0]                 loop_p3_hit;
  logic          [       SLOTS-1:0]                 loop_p3_valid;
  logic          [       SLOTS-1:0]                 loop_p3_dir;
  logic                                             loop_p3_fire;
  loop_outcome_t [       SLOTS-1:0]                 loop_p3_outcome;
  loop_ckpt_t                                       loop_ckpt;
  logic                                             loop_repair;
  loop_ckpt_t                                       loop_repair_ckpt;
  loop_outcome_t [       SLOTS-1:0]                 loop_repair_outcome;
  loop_train_t                                      loop_train;

  // L2 BTB
  logic                                             l2_rd_lost;
  logic                                             l2_hit;
  logic          [    L2_WAY_W-1:0]                 l2_way;
  btb_entry_t                                       l2_entry;
  l2_train_t                                        l2_train;
  logic                                             l2_write;
  logic                                             l2_sweep;

  // Return stack
  logic                                             ras_top_valid;
  logic          [  RAS_ADDR_W-1:0]                 ras_top_addr;
  logic                                             ras_full;
  ras_ckpt_t                                        ras_ckpt;
  ras_update_t                                      p1_ras_update;
  ras_update_t                                      repair_ras_update;
  logic                                             ras_commit;
  ras_op_e                                          ras_commit_op;

  // Sweep
  logic                                             sweep_busy;
  logic                                             sweep_last;
  logic          [    T0_ROW_W-1:0]                 sweep_row;

  // History
  logic                                             p1_fire;
  hist_update_t                                     p1_update;
  hist_ckpt_t                                       hist_ckpt;
  logic          [   FTQ_IDX_W-1:0]                 ckpt_rd_idx;
  ckpt_t                                            alloc_ckpt;
  ckpt_t                                            ckpt_rd;
  ckpt_t                                            repair_ckpt;
  logic                                             repair;
  logic                                             repair_kept;
  logic                                             repair_kept2;
  hist_update_t                                     repair_update;

  // FTQ
  logic                                             alloc_valid;
  logic                                             alloc_restart;
  logic          [  VADDR_HI_W-1:0]                 alloc_start_hi;
  logic          [  VADDR_HI_W-1:0]                 pd_start_hi;
  block_pred_t                                      alloc_pred;
  logic                                             alloc_ready;
  logic          [   FTQ_IDX_W-1:0]                 alloc_idx;
  logic                                             p2_write;
  logic          [   FTQ_IDX_W-1:0]                 p2_idx;
  block_pred_t                                      p2_pred;
  pred_meta_t                                       p2_meta;
  logic                                             p3_write;
  logic          [   FTQ_IDX_W-1:0]                 p3_idx;
  block_pred_t                                      p3_pred;
  logic                                             final_set;
  logic          [   FTQ_IDX_W-1:0]                 final_idx;
  pred_final_t                                      final_meta;
  logic                                             p4_write;
  logic          [   FTQ_IDX_W-1:0]                 p4_idx;
  block_pred_t                                      p4_pred;
  logic                                             p4_final;
  pred_final_t                                      p4_final_meta;
  logic                                             loop_write;
  logic          [   FTQ_IDX_W-1:0]                 loop_idx;
  loop_ckpt_t                                       loop_ckpt_wr;
  loop_ckpt_t                                       loop_ckpt_rd;
  logic          [     FTQ_IDX_W:0]                 count;
  logic          [ FTQ_ENTRIES-1:0]                 held;
  logic          [     FTQ_IDX_W:0]                 keep;
  win_t                                             win;
  logic                                             override_due;
  logic          [   FTQ_IDX_W-1:0]                 override_idx;
  logic                                             commit_fire;
  logic                                             commit_cached;
  logic                                             retire_valid;
  ftq_retire_t                                      retire;
  block_pred_t                                      redirect_pred;
  ras_op_e                                          redirect_ras_op;
  logic                                             ras_op_write;
  logic          [   FTQ_IDX_W-1:0]                 ras_op_idx;
  ras_op_e                                          ras_op;

  // Pipeline outputs
  perf_events_t                                     bpu_events;
  trace_t                                           bpu_trace;

  dif_bpu u_bpu (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .reset_vector_i       (reset_vector_i),
      .sweep_busy_i         (sweep_busy),
      .sweep_last_i         (sweep_last),
      .l0_start_o           (l0_start),
      .l0_hit_i             (l0_hit),
      .l0_entry_i           (l0_entry),
      .l1_rd_en_o           (l1_rd_en),
      .l1_rd_set_o          (l1_rd_set),
      .l1_lines_i           (l1_lines),
      .l1_valid_i           (l1_valid),
      .t0_rd_en_o           (t0_rd_en),
      .t0_rd_row_o          (t0_rd_row),
      .t0_ctr_i             (t0_ctr),
      .tage_rd_en_o         (tage_rd_en),
      .tage_rd_start_o      (tage_rd_start),
      .tage_taken_i         (tage_taken),
      .tage_dir_src_i       (tage_dir_src),
      .tage_meta_i          (tage_meta),
      .sc_part_i            (sc_p2_part),
      .sc_meta_i            (sc_meta),
      .sc_theta_i           (sc_theta),
      .loop_p2_cond_o       (loop_p2_cond),
      .loop_p2_key_o        (loop_p2_key),
      .loop_p2_hit_i        (loop_p2_hit),
      .loop_p3_key_o        (loop_p3_key),
      .loop_p3_hit_o        (loop_p3_hit),
      .loop_p3_valid_i      (loop_p3_valid),
      .loop_p3_dir_i        (loop_p3_dir),
      .loop_p3_fire_o       (loop_p3_fire),
      .loop_p3_outcome_o    (loop_p3_outcome),
      .loop_ckpt_i          (loop_ckpt),
      .loop_repair_o        (loop_repair),
      .loop_repair_ckpt_o   (loop_repair_ckpt),
      .loop_repair_outcome_o(loop_repair_outcome),
      .l2_rd_lost_i         (l2_rd_lost),
      .l2_hit_i             (l2_hit),
      .l2_way_i             (l2_way),
      .l2_entry_i           (l2_entry),
      .itt_valid_i          (itt_valid),
      .itt_target_i         (itt_target),
      .itt_src_i            (itt_src),
      .itt_meta_i           (itt_meta),
      .ras_top_valid_i      (ras_top_valid),
      .ras_top_addr_i       (ras_top_addr),
      .ras_full_i           (ras_full),
      .p1_fire_o            (p1_fire),
      .p1_update_o          (p1_update),
      .p1_ras_update_o      (p1_ras_update),
      .ckpt_rd_idx_o        (ckpt_rd_idx),
      .repair_o             (repair),
      .repair_kept_o        (repair_kept),
      .repair_kept2_o       (repair_kept2),
      .repair_update_o      (repair_update),
      .repair_ras_update_o  (repair_ras_update),
      .alloc_valid_o        (alloc_valid),
      .alloc_restart_o      (alloc_restart),
      .alloc_start_hi_o     (alloc_start_hi),
      .alloc_pred_o         (alloc_pred),
      .alloc_ready_i        (alloc_ready),
      .alloc_idx_i          (alloc_idx),
      .p2_write_o           (p2_write),
      .p2_idx_o             (p2_idx),
      .p2_pred_o            (p2_pred),
      .p2_meta_o            (p2_meta),
      .p3_write_o           (p3_write),
      .p3_idx_o             (p3_idx),
      .p3_pred_o            (p3_pred),
      .final_set_o          (final_set),
      .final_idx_o          (final_idx),
      .final_meta_o         (final_meta),
      .p4_write_o           (p4_write),
      .p4_idx_o             (p4_idx),
      .p4_pred_o            (p4_pred),
      .p4_final_o           (p4_final),
      .p4_final_meta_o      (p4_final_meta),
      .loop_write_o         (loop_write),
      .loop_idx_o           (loop_idx),
      .loop_ckpt_o          (loop_ckpt_wr),
      .loop_ckpt_rd_i       (loop_ckpt_rd),
      .head_i               (ftq_head_o),
      .count_i              (count),
      .held_i               (held),
      .keep_i               (keep),
      .redirect_valid_i     (redirect_valid_i),
      .redirect_ready_i     (redirect_ready_o),
      .redirect_i           (redirect_i),
      .redirect_pred_i      (redirect_pred),
      .redirect_ras_op_i    (redirect_ras_op),
      .pd_redirect_valid_i  (pd_redirect_valid_i),
      .pd_redirect_i        (pd_redirect_i),
      .pd_start_hi_i        (pd_start_hi),
      .win_o                (win),
      .flush_o              (flush_o),
      .override_due_o       (override_due),
      .override_idx_o       (override_idx),
      .ras_op_write_o       (ras_op_write),
      .ras_op_idx_o         (ras_op_idx),
      .ras_op_o             (ras_op),
      .events_o             (bpu_events),
      .trace_o              (bpu_trace)
  );

  dif_ftq u_ftq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid),
      .alloc_restart_i     (alloc_restart),
      .alloc_start_hi_i    (alloc_start_hi),
      .alloc_pred_i        (alloc_pred),
      .alloc_ckpt_i        (alloc_ckpt),
      .alloc_ras_op_i      (p1_ras_update.op),
      .alloc_ready_o       (alloc_ready),
      .alloc_idx_o         (alloc_idx),
      .ckpt_rd_idx_i       (ckpt_rd_idx),
      .ckpt_rd_o           (ckpt_rd),
      .p2_write_i          (p2_write),
      .p2_idx_i            (p2_idx),
      .p2_pred_i           (p2_pred),
      .p2_meta_i           (p2_meta),
      .p3_write_i          (p3_write),
      .p3_idx_i            (p3_idx),
      .p3_pred_i           (p3_pred),
      .final_set_i         (final_set),
      .final_idx_i         (final_idx),
      .final_meta_i        (final_meta),
      .p4_write_i          (p4_write),
      .p4_idx_i            (p4_idx),
      .p4_pred_i           (p4_pred),
      .p4_final_i          (p4_final),
      .p4_final_meta_i     (p4_final_meta),
      .loop_write_i        (loop_write),
      .loop_idx_i          (loop_idx),
      .loop_ckpt_i         (loop_ckpt_wr),
      .loop_ckpt_rd_o      (loop_ckpt_rd),
      .final_rd_idx_i      (final_rd_idx_i),
      .final_rd_o          (final_rd_o),
      .pd_info_valid_i     (pd_info_valid_i),
      .pd_info_idx_i       (pd_info_idx_i),
      .pd_info_i           (pd_info_i),
      .pd_info_cached_i    (pd_info_cached_i),
      .redirect_idx_i      (redirect_i.ftq_idx),
      .redirect_ready_o    (redirect_ready_o),
      .redirect_pred_o     (redirect_pred),
      .redirect_ras_op_o   (redirect_ras_op),
      .win_i               (win),
      .override_due_i      (override_due),
      .override_idx_i      (override_idx),
      .redirect_i          (redirect_i),
      .pd_pred_i           (pd_redirect_i.pred),
      .keep_o              (keep),
      .ras_op_write_i      (ras_op_write),
      .ras_op_idx_i        (ras_op_idx),
      .ras_op_i            (ras_op),
      .commit_valid_i      (commit_valid_i),
      .commit_idx_i        (commit_i.ftq_idx),
      .commit_fire_o       (commit_fire),
      .commit_cached_o     (commit_cached),
      .retire_valid_o      (retire_valid),
      .retire_o            (retire),
      .fetch_req_valid_o   (fetch_req_valid_o),
      .fetch_req_ready_i   (fetch_req_ready_i),
      .fetch_req_o         (fetch_req_o),
      .prefetch_req_valid_o(prefetch_req_valid_o),
      .prefetch_req_ready_i(prefetch_req_ready_i),
      .prefetch_req_o      (prefetch_req_o),
      .head_o              (ftq_head_o),
      .count_o             (count),
      .held_o              (held)
  );

  dif_ckpt_keep u_ckpt_keep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hist_ckpt_i     (hist_ckpt),
      .ras_ckpt_i      (ras_ckpt),
      .alloc_ckpt_o    (alloc_ckpt),
      .ckpt_rd_i       (ckpt_rd),
      .repair_kept_i   (repair_kept),
      .repair_kept2_i  (repair_kept2),
      .repair_ckpt_o   (repair_ckpt),
      .p1_fire_i       (p1_fire),
      .alloc_idx_i     (alloc_idx),
      .alloc_start_hi_i(alloc_start_hi),
      .pd_idx_i        (pd_redirect_i.ftq_idx),
      .pd_start_hi_o   (pd_start_hi)
  );

  dif_hist u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .repair_i       (repair),
      .repair_ckpt_i  (repair_ckpt.hist),
      .repair_update_i(repair_update),
      .p1_fire_i      (p1_fire),
      .p1_update_i    (p1_update),
      .ckpt_o         (hist_ckpt)
  );

  dif_ras u_ras (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .repair_i       (repair),
      .repair_ckpt_i  (repair_ckpt.ras),
      .repair_update_i(repair_ras_update),
      .p1_fire_i      (p1_fire),
      .p1_update_i    (p1_ras_update),
      .commit_i       (ras_commit),
      .commit_op_i    (ras_commit_op),
      .top_valid_o    (ras_top_valid),
      .top_addr_o     (ras_top_addr),
      .ckpt_o         (ras_ckpt),
      .full_o         (ras_full)
  );

  dif_bpu_train u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_fire_i    (commit_fire),
      .commit_i         (commit_i),
      .retire_valid_i   (retire_valid),
      .retire_i         (retire),
      .l0_wr_valid_o    (l0_wr_valid),
      .l0_wr_entry_o    (l0_wr_entry),
      .l1_wr_valid_o    (l1_wr_valid),
      .l1_wr_set_o      (l1_wr_set),
      .l1_wr_line_o     (l1_wr_line),
      .l1_wr_way_known_o(l1_wr_way_known),
      .l1_wr_way_o      (l1_wr_way),
      .l1_wr_way_i      (l1_wr_way_chosen),
      .t0_wr_valid_o    (t0_wr_valid),
      .t0_wr_row_o      (t0_wr_row),
      .t0_wr_mask_o     (t0_wr_mask),
      .t0_wr_ctr_o      (t0_wr_ctr),
      .tage_train_o     (tage_train),
      .itt_train_o      (itt_train),
      .sc_train_o       (sc_train),
      .l2_train_o       (l2_train),
      .loop_train_o     (loop_train),
      .ras_commit_o     (ras_commit),
      .ras_commit_op_o  (ras_commit_op),
      .sweep_busy_o     (sweep_busy),
      .sweep_last_o     (sweep_last),
      .l1_sweep_o       (l1_sweep),
      .sweep_row_o      (sweep_row)
  );

  dif_l0_btb u_l0_btb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_start_i(l0_start),
      .lookup_hit_o  (l0_hit),
      .lookup_entry_o(l0_entry),
      .wr_valid_i    (l0_wr_valid),
      .wr_entry_i    (l0_wr_entry)
  );

  dif_btb_l1 u_btb_l1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_en_i       (l1_rd_en),
      .rd_set_i      (l1_rd_set),
      .rd_lines_o    (l1_lines),
      .rd_valid_o    (l1_valid),
      .wr_valid_i    (l1_wr_valid),
      .wr_set_i      (l1_wr_set),
      .wr_line_i     (l1_wr_line),
      .wr_way_known_i(l1_wr_way_known),
      .wr_way_i      (l1_wr_way),
      .wr_way_o      (l1_wr_way_chosen),
      .sweep_i       (l1_sweep),
      .sweep_set_i   (sweep_row[L1_SET_W-1:0])
  );

  dif_bimodal u_bimodal (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_en_i    (t0_rd_en),
      .rd_row_i   (t0_rd_row),
      .rd_ctr_o   (t0_ctr),
      .wr_valid_i (t0_wr_valid),
      .wr_row_i   (t0_wr_row),
      .wr_mask_i  (t0_wr_mask),
      .wr_ctr_i   (t0_wr_ctr),
      .sweep_i    (sweep_busy),
      .sweep_row_i(sweep_row)
  );

  dif_sweep_limit u_sweep_limit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sweep_busy_i(sweep_busy),
      .sweep_row_i (sweep_row),
      .tage_sweep_o(tage_sweep),
      .itt_sweep_o (itt_sweep),
      .sc_sweep_o  (sc_sweep),
      .l2_sweep_o  (l2_sweep)
  );

  dif_tage u_tage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (tage_rd_en),
      .rd_start_i  (tage_rd_start),
      .rd_hist_i   (hist_ckpt),
      .epoch_i     (tage_epoch),
      .use_alt_i   (tage_use_alt),
      .t0_ctr_i    (t0_ctr),
      .p2_taken_o  (tage_taken),
      .p2_dir_src_o(tage_dir_src),
      .p2_meta_o   (tage_meta),
      .wr_i        (tage_wr),
      .u_reset_i   (tage_u_reset),
      .sweep_i     (tage_sweep),
      .sweep_row_i (sweep_row[TAGE_ROW_W-1:0])
  );

  dif_tage_train #(
      .U_RESET_PERIOD(U_RESET_PERIOD)
  ) u_tage_train (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .sweep_i      (sweep_busy),
      .train_i      (tage_train),
      .itt_attempt_i(itt_attempt),
      .lfsr_o       (lfsr),
      .wr_o         (tage_wr),
      .u_reset_o    (tage_u_reset),
      .epoch_o      (tage_epoch),
      .use_alt_o    (tage_use_alt),
      .alloc_o      (tage_alloc),
      .decay_o      (tage_decay),
      .train_valid_o(tage_train_valid)
  );

  dif_ittage u_ittage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_en_i    (tage_rd_en),
      .rd_start_i (tage_rd_start),
      .rd_hist_i  (hist_ckpt),
      .regions_i  (itt_regions),
      .p2_valid_o (itt_valid),
      .p2_target_o(itt_target),
      .p2_src_o   (itt_src),
      .p2_meta_o  (itt_meta),
      .wr_i       (itt_wr),
      .sweep_i    (itt_sweep),
      .sweep_row_i(sweep_row[ITTAGE_ROW_W-1:0])
  );

  dif_ittage_train u_ittage_train (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (sweep_busy),
      .train_i      (itt_train),
      .lfsr_i       (lfsr),
      .attempt_o    (itt_attempt),
      .wr_o         (itt_wr),
      .regions_o    (itt_regions),
      .alloc_o      (itt_alloc),
      .train_valid_o(itt_train_valid)
  );

  dif_sc u_sc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_en_i    (tage_rd_en),
      .rd_start_i (tage_rd_start),
      .rd_hist_i  (hist_ckpt),
      .p2_part_o  (sc_p2_part),
      .p2_meta_o  (sc_meta),
      .wr_i       (sc_wr),
      .sweep_i    (sc_sweep),
      .sweep_row_i(sweep_row[SC_ROW_W-1:0])
  );

  dif_sc_train u_sc_train (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .train_i    (sc_train),
      .wr_o       (sc_wr),
      .theta_o    (sc_theta),
      .theta_now_o(sc_theta_now)
  );

  dif_loop_pred u_loop_pred (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .p2_cond_i       (loop_p2_cond),
      .p2_key_i        (loop_p2_key),
      .p2_hit_o        (loop_p2_hit),
      .p3_key_i        (loop_p3_key),
      .p3_hit_i        (loop_p3_hit),
      .p3_valid_o      (loop_p3_valid),
      .p3_dir_o        (loop_p3_dir),
      .p3_fire_i       (loop_p3_fire),
      .p3_outcome_i    (loop_p3_outcome),
      .ckpt_o          (loop_ckpt),
      .repair_i        (loop_repair),
      .repair_ckpt_i   (loop_repair_ckpt),
      .repair_outcome_i(loop_repair_outcome),
      .train_i         (loop_train)
  );

  dif_btb_l2 u_btb_l2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_en_i    (tage_rd_en),
      .rd_start_i (tage_rd_start),
      .rd_lost_o  (l2_rd_lost),
      .p2_hit_o   (l2_hit),
      .p2_way_o   (l2_way),
      .p2_entry_o (l2_entry),
      .train_i    (l2_train),
      .write_o    (l2_write),
      .sweep_i    (l2_sweep),
      .sweep_set_i(sweep_row[L2_SET_W-1:0])
  );

  dif_predict_trace u_predict_trace (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bpu_events_i      (bpu_events),
      .bpu_trace_i       (bpu_trace),
      .hist_ckpt_i       (hist_ckpt),
      .ras_ckpt_i        (ras_ckpt),
      .commit_fire_i     (commit_fire),
      .commit_cached_i   (commit_cached),
      .commit_idx_i      (commit_i.ftq_idx),
      .itt_train_valid_i (itt_train_valid),
      .itt_alloc_i       (itt_alloc),
      .ras_commit_i      (ras_commit),
      .ras_commit_op_i   (ras_commit_op),
      .tage_train_valid_i(tage_train_valid),
      .tage_alloc_i      (tage_alloc),
      .tage_decay_i      (tage_decay),
      .tage_u_reset_i    (tage_u_reset),
      .sc_theta_i        (sc_theta_now),
      .l2_write_i        (l2_write),
      .l2_rd_lost_i      (l2_rd_lost),
      .head_i            (ftq_head_o),
      .sweep_busy_i      (sweep_busy),
      .bus_cached_i      (bus_cached_i),
      .resp_load_i       (resp_load_i),
      .resp_i            (resp_i),
      .uc_fill_valid_i   (uc_fill_valid_i),
      .uc_fill_i         (uc_fill_i),
      .uc_fill_go_i      (uc_fill_go_i),
      .uc_busy_skip_i    (uc_busy_skip_i),
      .uc_busy_skip_idx_i(uc_busy_skip_idx_i),
      .events_o          (events_o),
      .trace_o           (trace_o)
  );

  // Mark a flush of predecode or an override, formed without the back-end redirect
  assign flush_internal_o = (pd_redirect_valid_i && pd_redirect_i.ftq_idx < FTQ_IDX_W'(FTQ_ENTRIES) &&
                             held[pd_redirect_i.ftq_idx]) || override_due;

  `DIF_ASSERT_KNOWN(RedirectReadyKnown_A, redirect_ready_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FetchValidKnown_A, fetch_req_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PrefetchValidKnown_A, prefetch_req_valid_o, clk_i, rst_ni)
  `DIF_ASSERT(FlushInternal_A, flush_o.valid && !flush_o.all |-> flush_internal_o, clk_i, rst_ni)
  `DIF_ASSERT(InternalFlushes_A, flush_internal_o |-> flush_o.valid, clk_i, rst_ni)

endmodule
