// Decode and cached path merge

`include "dif_assert.svh"

module dif_path_merge
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [FTQ_IDX_W-1:0] ftq_head_i,

    // Handshakes into predecode and the aligner
    input  logic fetch_resp_valid_i,
    input  logic fetch_resp_ready_i,
    output logic resp_load_o,
    input  logic block_valid_i,
    input  logic block_ready_i,
    output logic block_load_o,

    // Decode path and the waiting cached block
    input  logic                                   aligner_busy_i,
    input  logic [   FTQ_IDX_W-1:0]                aligner_idx_i,
    input  logic [DECODE_CNT_W-1:0]                ibuf_count_i,
    input  logic [DECODE_WIDTH-1:0][FTQ_IDX_W-1:0] ibuf_idx_i,
    input  logic                                   wait_valid_i,
    input  logic [   FTQ_IDX_W-1:0]                wait_idx_i,
    output logic                                   path_empty_o,
    output logic                                   path_older_o,
    output logic [DECODE_CNT_W-1:0]                decode_count_o,

    // Training data and corrections of both paths
    input  logic                         pd_info_valid_i,
    input  logic         [FTQ_IDX_W-1:0] pd_info_idx_i,
    input  pd_info_t                     pd_info_i,
    input  logic                         pd_redirect_valid_i,
    input  pd_redirect_t                 pd_redirect_i,
    input  logic                         hit_info_valid_i,
    input  logic         [FTQ_IDX_W-1:0] hit_info_idx_i,
    input  pd_info_t                     hit_info_i,
    input  logic                         hit_redirect_valid_i,
    input  pd_redirect_t                 hit_redirect_i,
    output logic                         pd_info_valid_o,
    output logic         [FTQ_IDX_W-1:0] pd_info_idx_o,
    output pd_info_t                     pd_info_o,
    output logic                         pd_info_cached_o,
    output logic                         pd_redirect_valid_o,
    output pd_redirect_t                 pd_redirect_o,

    // Rename bus
    input logic [BUS_SLOTS-1:0] uop_valid_i,
    input logic                 uop_ready_i,

    output perf_events_t events_o
);

  // Qualify the loads of predecode and the aligner
  assign resp_load_o = fetch_resp_valid_i && fetch_resp_ready_i;
  assign block_load_o = block_valid_i && block_ready_i;

  // Find decode-path work older than the waiting cached block
  assign path_empty_o = !aligner_busy_i && ibuf_count_i == '0;
  assign path_older_o = (aligner_busy_i && ftq_age(
      aligner_idx_i, ftq_head_i
  ) < ftq_age(
      wait_idx_i, ftq_head_i
  )) || (ibuf_count_i != '0 && ftq_age(
      ibuf_idx_i[0], ftq_head_i
  ) < ftq_age(
      wait_idx_i, ftq_head_i
  ));

  // Let decode take only the entries older than the waiting cached block
  always_comb begin
    logic younger;
    decode_count_o = '0;
    younger        = 1'b0;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      younger = younger || ftq_age(ibuf_idx_i[k], ftq_head_i) > ftq_age(wait_idx_i, ftq_head_i);
      if (DECODE_CNT_W'(k) < ibuf_count_i && !(wait_valid_i && younger)) begin
        decode_count_o = DECODE_CNT_W'(k + 1);
      end
    end
  end

  // Merge training data and corrections of both paths, which never meet in one cycle
  assign pd_info_valid_o     = pd_info_valid_i || hit_info_valid_i;
  assign pd_info_idx_o       = hit_info_valid_i ? hit_info_idx_i : pd_info_idx_i;
  assign pd_info_o           = hit_info_valid_i ? hit_info_i : pd_info_i;
  assign pd_info_cached_o    = hit_info_valid_i;
  assign pd_redirect_valid_o = pd_redirect_valid_i || hit_redirect_valid_i;
  assign pd_redirect_o       = hit_redirect_valid_i ? hit_redirect_i : pd_redirect_i;

  // Report bus events only
  always_comb begin
    events_o           = '0;
    events_o.bus_stall = |uop_valid_i && !uop_ready_i;
    events_o.bus_empty = !uop_valid_i[0];
  end

  // Assertions
  `DIF_ASSERT_NEVER(PdInfoBothPaths_A, pd_info_valid_i && hit_info_valid_i, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(PdRedirectBothPaths_A, pd_redirect_valid_i && hit_redirect_valid_i, clk_i,
                    rst_ni)

endmodule
