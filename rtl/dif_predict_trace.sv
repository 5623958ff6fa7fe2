// Prediction events and trace

`include "dif_assert.svh"

module dif_predict_trace
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input perf_events_t bpu_events_i,
    input trace_t       bpu_trace_i,

    // Checkpoint of a new block
    input hist_ckpt_t hist_ckpt_i,
    input ras_ckpt_t  ras_ckpt_i,

    // Training
    input logic                            commit_fire_i,
    input logic                            commit_cached_i,
    input logic    [   FTQ_IDX_W-1:0]      commit_idx_i,
    input logic                            itt_train_valid_i,
    input logic    [ITTAGE_SRC_W-1:0]      itt_alloc_i,
    input logic                            ras_commit_i,
    input ras_op_e                         ras_commit_op_i,
    input logic                            tage_train_valid_i,
    input logic    [       SLOTS-1:0][3:0] tage_alloc_i,
    input logic    [       SLOTS-1:0]      tage_decay_i,
    input logic                            tage_u_reset_i,
    input logic    [  SC_THETA_W-1:0]      sc_theta_i,
    input logic                            l2_write_i,
    input logic                            l2_rd_lost_i,

    // FTQ, sweep and bus
    input logic [FTQ_IDX_W-1:0] head_i,
    input logic                 sweep_busy_i,
    input logic [BUS_SLOTS-1:0] bus_cached_i,

    // Blocks taken by delivery and micro-op cache fills, of which the trace keeps a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        resp_load_i,
    input fetch_resp_t                 resp_i,
    input logic                        uc_fill_valid_i,
    input uc_fill_t                    uc_fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        uc_fill_go_i,
    input logic                        uc_busy_skip_i,
    input logic        [FTQ_IDX_W-1:0] uc_busy_skip_idx_i,

    output perf_events_t events_o,
    output trace_t       trace_o
);

  // Events
  always_comb begin
    events_o                     = bpu_events_i;
    events_o.block_committed     = commit_fire_i;
    events_o.uop_cache_committed = commit_cached_i;
  end

  // Trace
  always_comb begin
    trace_o                  = bpu_trace_i;
    trace_o.alloc_hist       = hist_ckpt_i;
    trace_o.alloc_ras        = ras_ckpt_i;
    trace_o.train_it_valid   = itt_train_valid_i;
    trace_o.train_it_alloc   = itt_alloc_i;
    trace_o.ras_commit       = ras_commit_i;
    trace_o.ras_commit_op    = ras_commit_op_i;
    trace_o.train_tage_valid = tage_train_valid_i;
    trace_o.train_alloc      = tage_alloc_i;
    trace_o.train_decay      = tage_decay_i;
    trace_o.u_reset          = tage_u_reset_i;
    trace_o.sc_theta         = sc_theta_i;
    trace_o.l2_write         = l2_write_i;
    trace_o.l2_busy          = l2_rd_lost_i;
    trace_o.train_valid      = commit_fire_i;
    trace_o.train_idx        = commit_idx_i;
    trace_o.head             = head_i;
    trace_o.sweep_busy       = sweep_busy_i;
    trace_o.bus_cached       = bus_cached_i;
    trace_o.resp_valid       = resp_load_i;
    trace_o.resp_idx         = resp_i.ftq_idx;
    trace_o.resp_uc_hit      = resp_i.uc.hit;
    trace_o.resp_no_fill     = resp_i.uc.no_fill;
    trace_o.resp_uc_carry_in = resp_i.uc.carry_in;
    trace_o.resp_uc_covered  = resp_i.uc.covered;
    trace_o.resp_ppn         = resp_i.ppn_lo;
    trace_o.resp_split       = resp_i.split;
    trace_o.resp_fault_lo    = resp_i.fault_lo.valid;
    trace_o.resp_fault_hi    = resp_i.fault_hi.valid;
    trace_o.uc_fill_valid    = uc_fill_valid_i;
    trace_o.uc_fill_start    = uc_fill_i.start;
    trace_o.uc_fill_carry_in = uc_fill_i.carry_in;
    trace_o.uc_fill_ppn      = uc_fill_i.ppn;
    trace_o.uc_fill_end      = uc_fill_i.end_offset;
    trace_o.uc_fill_count    = uc_fill_i.count;
    trace_o.uc_fill_go       = uc_fill_go_i;
    trace_o.uc_busy_skip     = uc_busy_skip_i;
    trace_o.uc_busy_skip_idx = uc_busy_skip_idx_i;
  end

  // Assertions
  `DIF_ASSERT_KNOWN(TrainValidKnown_A, commit_fire_i, clk_i, rst_ni)
  `DIF_ASSERT(CachedCommitFires_A, commit_cached_i |-> commit_fire_i, clk_i, rst_ni)

endmodule
