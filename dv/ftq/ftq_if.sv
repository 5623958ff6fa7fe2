// Port bundle of dif_ftq

interface ftq_if (
  input logic clk
);
  import dif_pkg::*;

  logic                   rst_n;

  logic                   alloc_valid;
  logic                   alloc_restart;
  logic [VADDR_HI_W-1:0]  alloc_start_hi;
  block_pred_t            alloc_pred;
  ckpt_t                  alloc_ckpt;
  ras_op_e                alloc_ras_op;
  logic                   alloc_ready;
  logic [FTQ_IDX_W-1:0]   alloc_idx;

  logic [FTQ_IDX_W-1:0]   ckpt_rd_idx;
  ckpt_t                  ckpt_rd;

  logic                   p2_write;
  logic [FTQ_IDX_W-1:0]   p2_idx;
  block_pred_t            p2_pred;
  pred_meta_t             p2_meta;

  logic                   p3_write;
  logic [FTQ_IDX_W-1:0]   p3_idx;
  block_pred_t            p3_pred;

  logic                   final_set;
  logic [FTQ_IDX_W-1:0]   final_idx;
  pred_final_t            final_meta;

  logic                   p4_write;
  logic [FTQ_IDX_W-1:0]   p4_idx;
  block_pred_t            p4_pred;
  logic                   p4_final;
  pred_final_t            p4_final_meta;

  logic                   loop_write;
  logic [FTQ_IDX_W-1:0]   loop_idx;
  loop_ckpt_t             loop_ckpt;
  loop_ckpt_t             loop_ckpt_rd;

  logic [FTQ_IDX_W-1:0]   final_rd_idx;
  ftq_final_t             final_rd;

  logic                   pd_info_valid;
  logic [FTQ_IDX_W-1:0]   pd_info_idx;
  pd_info_t               pd_info;
  logic                   pd_info_cached;

  logic [FTQ_IDX_W-1:0]   redirect_idx;
  logic                   redirect_ready;
  block_pred_t            redirect_pred;
  ras_op_e                redirect_ras_op;
  win_t                   win;
  redirect_t              redirect;
  block_pred_t            pd_pred;
  logic [FTQ_IDX_W:0]     keep;

  logic                   ras_op_write;
  logic [FTQ_IDX_W-1:0]   ras_op_idx;
  ras_op_e                ras_op;

  logic                   commit_valid;
  logic [FTQ_IDX_W-1:0]   commit_idx;
  logic                   commit_fire;
  logic                   commit_cached;
  logic                   retire_valid;
  ftq_retire_t            retire;

  logic                   fetch_req_valid;
  logic                   fetch_req_ready;
  fetch_req_t             fetch_req;
  logic                   prefetch_req_valid;
  logic                   prefetch_req_ready;
  fetch_req_t             prefetch_req;

  logic [FTQ_IDX_W-1:0]   head;
  logic [FTQ_IDX_W:0]     count;
  logic [FTQ_ENTRIES-1:0] held;

endinterface
