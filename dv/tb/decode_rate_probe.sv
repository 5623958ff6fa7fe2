// Decode path rate probe

module decode_rate_probe
  import dif_pkg::*;
  import dif_env_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t flush_i,

    input logic       fetch_req_valid_i,
    input logic       fetch_resp_valid_i,
    input logic       f3_valid_i,
    input ftq_final_t final_rd_i,
    input logic       hit_i,
    input logic       aligner_busy_i,

    input logic                    ibuf_wr_valid_i,
    input logic                    ibuf_wr_ready_i,
    input logic [DECODE_CNT_W-1:0] ibuf_count_i,
    input logic [DECODE_CNT_W-1:0] decode_count_i,
    input logic [DECODE_CNT_W-1:0] take_i,
    input logic [DECODE_WIDTH-1:0] dec_valid_i,
    input logic                    dec_ready_i,
    input logic                    wait_valid_i,

    input logic [BUS_SLOTS-1:0] uop_valid_i,
    input logic [BUS_SLOTS-1:0] uop_cached_i,
    input logic                 uop_ready_i
);

  // Why F3 holds no block in this cycle, and why F4 holds none
  decode_cause_e f3_gap_q;
  decode_cause_e f4_gap_q;

  // Why the buffer gained fewer entries than decode took in the last cycle
  decode_cause_e short_q;

  // Set by a flush until decode takes its first instruction after it
  logic          refill_q;

  logic          f3_final;
  logic          written;
  decode_cause_e f3_gap;
  decode_cause_e f4_gap;
  decode_cause_e short_cause;

  assign f3_final = final_rd_i.valid && final_rd_i.final_pred;
  assign written  = ibuf_wr_valid_i && ibuf_wr_ready_i;

  // Trace each gap back to the first stage that had nothing to pass on
  always_comb begin
    if (flush_i.valid) f3_gap = DC_REDIRECT;
    else if (!fetch_resp_valid_i && fetch_req_valid_i) f3_gap = DC_FETCH;
    else if (!fetch_resp_valid_i) f3_gap = DC_PREDICTION_EMPTY;
    else f3_gap = DC_OTHER;

    if (flush_i.valid) f4_gap = DC_REDIRECT;
    else if (!f3_valid_i) f4_gap = f3_gap_q;
    else if (!f3_final) f4_gap = DC_PREDICTION;
    else if (hit_i) f4_gap = DC_CACHED_F3;
    else f4_gap = DC_OTHER;

    if (flush_i.valid) short_cause = DC_REDIRECT;
    else if (written) short_cause = DC_SHORT_BLOCK;
    else if (!aligner_busy_i) short_cause = f4_gap_q;
    else if (!ibuf_wr_ready_i) short_cause = DC_WRITE_RULE;
    else short_cause = DC_OTHER;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_gap_q <= DC_REDIRECT;
      f4_gap_q <= DC_REDIRECT;
      short_q  <= DC_REDIRECT;
      refill_q <= 1'b1;
    end else begin
      f3_gap_q <= f3_gap;
      f4_gap_q <= f4_gap;
      short_q  <= short_cause;
      if (flush_i.valid) refill_q <= 1'b1;
      else if (take_i != '0) refill_q <= 1'b0;
    end
  end

  // Count the window's cycles, its decoded micro-ops and each short cycle under one cause
  always @(posedge clk_i) begin
    int            given;
    int            cached;
    decode_cause_e cause;
    if (rst_ni && decode_window) begin
      given  = $countones(dec_valid_i);
      cached = 0;
      for (int slot = 0; slot < BUS_SLOTS; slot++) begin
        if (uop_valid_i[slot] && uop_cached_i[slot] && uop_ready_i) cached++;
      end
      decode_window_cycles++;
      decode_window_uops += longint'(given);
      decode_window_cached += longint'(cached);
      if (given < DECODE_WIDTH) begin
        if (flush_i.valid || refill_q) cause = DC_REDIRECT;
        else if (!dec_ready_i) cause = DC_QUEUE;
        else if (given < int'(take_i)) cause = DC_ILLEGAL;
        else if (wait_valid_i && decode_count_i < ibuf_count_i) cause = DC_CACHED_WAIT;
        else cause = short_q;
        decode_short_cycles[cause]++;
        decode_short_uops[cause] += longint'(DECODE_WIDTH - given);
      end
    end
  end

endmodule

// Bind the probe beside the design rather than into it, so that the design's random initial
// state stays that of a build without the probe
`default_nettype none
bind tb decode_rate_probe u_decode_rate_probe (
    .clk_i             (dut.u_deliver.clk_i),
    .rst_ni            (dut.u_deliver.rst_ni),
    .flush_i           (dut.u_deliver.flush_i),
    .fetch_req_valid_i (dut.u_fetch.fetch_req_valid_i),
    .fetch_resp_valid_i(dut.u_deliver.fetch_resp_valid_i),
    .f3_valid_i        (dut.u_deliver.f3_valid),
    .final_rd_i        (dut.u_deliver.final_rd_i),
    .hit_i             (dut.u_deliver.hit),
    .aligner_busy_i    (dut.u_deliver.aligner_busy),
    .ibuf_wr_valid_i   (dut.u_deliver.ibuf_wr_valid),
    .ibuf_wr_ready_i   (dut.u_deliver.ibuf_wr_ready),
    .ibuf_count_i      (dut.u_deliver.ibuf_rd_count),
    .decode_count_i    (dut.u_deliver.decode_count),
    .take_i            (dut.u_deliver.ibuf_rd_take),
    .dec_valid_i       (dut.u_deliver.dec_valid),
    .dec_ready_i       (dut.u_deliver.dec_ready),
    .wait_valid_i      (dut.u_deliver.wait_valid),
    .uop_valid_i       (dut.u_deliver.uop_valid_o),
    .uop_cached_i      (dut.u_deliver.uop_cached_o),
    .uop_ready_i       (dut.u_deliver.uop_ready_i)
);
`default_nettype wire
