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
    output logic                         pd_redirect_valid_o,
    output pd_redirect_t                 pd_redirect_o,

    // Rename bus
    output logic [BUS_SLOTS-1:0] uop_valid_o,
    output uop_t [BUS_SLOTS-1:0] uop_o,
    input  logic                 uop_ready_i,

    output perf_events_t events_o
);

  // Predecode to aligner
  logic                           block_valid;
  logic                           block_ready;
  pd_block_t                      block;

  // Aligner to instruction buffer
  logic                           ibuf_wr_valid;
  logic                           ibuf_wr_ready;
  logic        [PARCEL_CNT_W-1:0] ibuf_wr_count;
  inst_entry_t [     PARCELS-1:0] ibuf_wr_entries;

  // Instruction buffer to decode
  logic        [DECODE_CNT_W-1:0] ibuf_rd_count;
  inst_entry_t [DECODE_WIDTH-1:0] ibuf_rd_entries;
  logic        [DECODE_CNT_W-1:0] ibuf_rd_take;

  // Decode to micro-op queue
  logic        [DECODE_WIDTH-1:0] dec_valid;
  uop_t        [DECODE_WIDTH-1:0] dec_uops;
  logic                           dec_ready;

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
      .pd_info_valid_o    (pd_info_valid_o),
      .pd_info_idx_o      (pd_info_idx_o),
      .pd_info_o          (pd_info_o),
      .pd_redirect_valid_o(pd_redirect_valid_o),
      .pd_redirect_o      (pd_redirect_o),
      .block_valid_o      (block_valid),
      .block_ready_i      (block_ready),
      .block_o            (block)
  );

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
      .wr_entries_o (ibuf_wr_entries)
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
      .ibuf_count_i  (ibuf_rd_count),
      .ibuf_entries_i(ibuf_rd_entries),
      .ibuf_take_o   (ibuf_rd_take),
      .out_valid_o   (dec_valid),
      .out_uops_o    (dec_uops),
      .out_ready_i   (dec_ready)
  );

  dif_uop_queue u_uop_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .ftq_head_i (ftq_head_i),
      .in_valid_i (dec_valid),
      .in_uops_i  (dec_uops),
      .in_ready_o (dec_ready),
      .uop_valid_o(uop_valid_o),
      .uop_o      (uop_o),
      .uop_ready_i(uop_ready_i)
  );

  // Report bus events only
  always_comb begin
    events_o           = '0;
    events_o.bus_stall = |uop_valid_o && !uop_ready_i;
    events_o.bus_empty = !uop_valid_o[0];
  end

  // Assertions
  `DIF_ASSERT_KNOWN(RespReadyKnown_A, fetch_resp_ready_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PdInfoValidKnown_A, pd_info_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(PdRedirectValidKnown_A, pd_redirect_valid_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(BusValidKnown_A, uop_valid_o, clk_i, rst_ni)

endmodule
