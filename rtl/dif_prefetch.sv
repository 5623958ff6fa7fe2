// Fetch-directed prefetch

`include "dif_assert.svh"

module dif_prefetch
  import dif_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WAIT_LIMIT = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Blocks ahead of fetch
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  logic [          FTQ_IDX_W-1:0] req_idx_i,
    input  logic [VADDR_W-IC_OFFSET_W-1:0] req_start_i,
    input  logic [         VADDR_HI_W-1:0] req_start_hi_i,
    input  logic                           flush_i,

    // Demand fetch position
    input logic [FTQ_IDX_W-1:0] ftq_head_i,
    input logic                 fetch_valid_i,
    input logic [FTQ_IDX_W-1:0] fetch_idx_i,

    // Tag probe
    input  logic  [                   1:0] room_i,
    output logic                           probe_req_o,
    output logic                           probe_force_o,
    input  logic                           probe_go_i,
    output logic  [XLEN-PAGE_OFFSET_W-1:0] probe_page_o,
    output logic  [          IC_SET_W-1:0] probe_set_o,
    input  xlat_t                          probe_xlat_i,

    // Compare in the cycle after the probe
    output logic [IC_TAG_W-1:0] check_ppn_o,
    input  logic                check_hit_i,

    // Miss to the fill unit
    output logic                 miss_valid_o,
    output logic [IC_LINE_W-1:0] miss_line_o
);

  localparam int unsigned VlineW = XLEN - IC_OFFSET_W;
  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned WaitW = $clog2(WAIT_LIMIT + 1);

  logic [DEPTH-1:0][VlineW-1:0] queue_q;
  logic [DEPTH-1:0][FTQ_IDX_W-1:0] queue_idx_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [VlineW-1:0] last_q;
  logic last_valid_q;
  logic [WaitW-1:0] wait_q;

  logic check_q;
  logic [IC_SET_W-1:0] check_set_q;
  logic check;

  logic [VlineW-1:0] req_line;
  logic push;
  logic pop;
  logic stale;

  // Skip a block that starts in the line just queued
  assign req_line = {req_start_hi_i, req_start_i};
  assign req_ready_o = count_q < CountW'(DEPTH);
  assign push = req_valid_i && req_ready_o && !flush_i && !(last_valid_q && last_q == req_line);
  assign pop = probe_go_i || stale;

  // Drop the oldest entry once demand fetch has reached its block
  assign stale = count_q != '0 && fetch_valid_i && ftq_age(
      queue_idx_q[head_q], ftq_head_i
  ) <= ftq_age(
      fetch_idx_i, ftq_head_i
  );

  // Probe the oldest queued line, with room left for the check of the probe before it
  assign probe_req_o = count_q != '0 && room_i[check_q] && !flush_i;
  assign probe_force_o = wait_q == WaitW'(WAIT_LIMIT);
  assign probe_page_o = queue_q[head_q][VlineW-1:PAGE_OFFSET_W-IC_OFFSET_W];
  assign probe_set_o = queue_q[head_q][IC_SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      last_q <= '0;
      last_valid_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (flush_i) begin
        head_q <= '0;
        tail_q <= '0;
        count_q <= '0;
        last_valid_q <= 1'b0;
        wait_q <= '0;
      end else begin
        if (push) begin
          tail_q <= (tail_q == PtrW'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
          last_q <= req_line;
          last_valid_q <= 1'b1;
        end
        if (pop) begin
          head_q <= (head_q == PtrW'(DEPTH - 1)) ? '0 : head_q + 1'b1;
        end
        count_q <= count_q + CountW'(push) - CountW'(pop);
        if (pop || !probe_req_o) begin
          wait_q <= '0;
        end else if (!probe_force_o) begin
          wait_q <= wait_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= req_line;
      queue_idx_q[tail_q] <= req_idx_i;
    end
  end

  // Compare the probe with the translation that arrives in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
      check_set_q <= '0;
    end else begin
      check_q <= probe_go_i;
      if (probe_go_i) begin
        check_set_q <= probe_set_o;
      end
    end
  end

  assign check = check_q && !probe_xlat_i.miss && !probe_xlat_i.fault.valid;
  assign check_ppn_o = probe_xlat_i.ppn;
  assign miss_valid_o = check && !check_hit_i;
  assign miss_line_o = {probe_xlat_i.ppn, check_set_q};

  // Queue checks
  `DIF_ASSERT(CountInRange_A, count_q <= CountW'(DEPTH), clk_i, rst_ni)
  `DIF_ASSERT(PopNonEmpty_A, pop |-> count_q != '0, clk_i, rst_ni)
  `DIF_ASSERT(NoPushWhenFull_A, push |-> count_q < CountW'(DEPTH) || pop, clk_i, rst_ni)
  `DIF_ASSERT(GoOnRequest_A, probe_go_i |-> probe_req_o, clk_i, rst_ni)

endmodule
