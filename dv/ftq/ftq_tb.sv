// FTQ unit testbench

module ftq_tb;
  import dif_pkg::*;
  import ftq_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ftq_if bus (.clk(clk));

  dif_ftq dut (
    .clk_i               (clk),
    .rst_ni              (bus.rst_n),
    .alloc_valid_i       (bus.alloc_valid),
    .alloc_restart_i     (bus.alloc_restart),
    .alloc_start_hi_i    (bus.alloc_start_hi),
    .alloc_pred_i        (bus.alloc_pred),
    .alloc_ckpt_i        (bus.alloc_ckpt),
    .alloc_ras_op_i      (bus.alloc_ras_op),
    .ckpt_rd_idx_i       (bus.ckpt_rd_idx),
    .ckpt_rd_o           (bus.ckpt_rd),
    .alloc_ready_o       (bus.alloc_ready),
    .alloc_idx_o         (bus.alloc_idx),
    .p2_write_i          (bus.p2_write),
    .p2_idx_i            (bus.p2_idx),
    .p2_pred_i           (bus.p2_pred),
    .p2_meta_i           (bus.p2_meta),
    .p3_write_i          (bus.p3_write),
    .p3_idx_i            (bus.p3_idx),
    .p3_pred_i           (bus.p3_pred),
    .final_set_i         (bus.final_set),
    .final_idx_i         (bus.final_idx),
    .final_meta_i        (bus.final_meta),
    .p4_write_i          (bus.p4_write),
    .p4_idx_i            (bus.p4_idx),
    .p4_pred_i           (bus.p4_pred),
    .p4_final_i          (bus.p4_final),
    .p4_final_meta_i     (bus.p4_final_meta),
    .loop_write_i        (bus.loop_write),
    .loop_idx_i          (bus.loop_idx),
    .loop_ckpt_i         (bus.loop_ckpt),
    .loop_ckpt_rd_o      (bus.loop_ckpt_rd),
    .final_rd_idx_i      (bus.final_rd_idx),
    .final_rd_o          (bus.final_rd),
    .pd_info_valid_i     (bus.pd_info_valid),
    .pd_info_idx_i       (bus.pd_info_idx),
    .pd_info_i           (bus.pd_info),
    .pd_info_cached_i    (bus.pd_info_cached),
    .redirect_idx_i      (bus.redirect_idx),
    .redirect_ready_o    (bus.redirect_ready),
    .redirect_pred_o     (bus.redirect_pred),
    .redirect_ras_op_o   (bus.redirect_ras_op),
    .win_i               (bus.win),
    .override_due_i      (bus.win.valid && (bus.win.src inside {RSRC_P2, RSRC_P3, RSRC_P4})),
    .override_idx_i      (bus.win.ftq_idx),
    .redirect_i          (bus.redirect),
    .pd_pred_i           (bus.pd_pred),
    .keep_o              (bus.keep),
    .ras_op_write_i      (bus.ras_op_write),
    .ras_op_idx_i        (bus.ras_op_idx),
    .ras_op_i            (bus.ras_op),
    .commit_valid_i      (bus.commit_valid),
    .commit_idx_i        (bus.commit_idx),
    .commit_fire_o       (bus.commit_fire),
    .commit_cached_o     (bus.commit_cached),
    .retire_valid_o      (bus.retire_valid),
    .retire_o            (bus.retire),
    .fetch_req_valid_o   (bus.fetch_req_valid),
    .fetch_req_ready_i   (bus.fetch_req_ready),
    .fetch_req_o         (bus.fetch_req),
    .prefetch_req_valid_o(bus.prefetch_req_valid),
    .prefetch_req_ready_i(bus.prefetch_req_ready),
    .prefetch_req_o      (bus.prefetch_req),
    .head_o              (bus.head),
    .count_o             (bus.count),
    .held_o              (bus.held)
  );

  initial begin
    ftq_bench bench;
    bench = new(bus);
    bench.run();
    $finish;
  end

endmodule
