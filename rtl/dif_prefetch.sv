// Fetch-directed prefetch

`include "dif_assert.svh"

module dif_prefetch
  import dif_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned REQ_ENTRIES = 2,
    parameter int unsigned WAIT_LIMIT = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Blocks ahead of fetch
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  logic [ FTQ_IDX_W-1:0] req_idx_i,
    input  logic [   VADDR_W-1:0] req_start_i,
    input  logic [VADDR_HI_W-1:0] req_start_hi_i,
    input  logic                  flush_i,

    // Demand fetch position, and the start of a block that restarts fetch. The read is the F1
    // read without its flush terms.
    input logic [ FTQ_IDX_W-1:0] ftq_head_i,
    input logic                  fetch_valid_i,
    input logic [ FTQ_IDX_W-1:0] fetch_idx_i,
    input logic                  fetch_restart_i,
    input logic [   VADDR_W-1:0] fetch_start_i,
    input logic [VADDR_HI_W-1:0] fetch_start_hi_i,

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

  localparam int unsigned Lines = 5;
  localparam int unsigned AheadLines = 3;
  localparam int unsigned Recent = 3;
  localparam int unsigned HalfBit = IC_OFFSET_W - 1;
  localparam int unsigned LaneW = $clog2(Lines + 1);
  localparam int unsigned SumW = $clog2(DEPTH + Lines);
  localparam int unsigned LowW = 3;
  localparam int unsigned HighW = VlineW - LowW;

  logic [DEPTH-1:0][VlineW-1:0] queue_q;
  logic [DEPTH-1:0][FTQ_IDX_W-1:0] queue_idx_q;
  logic [DEPTH-1:0] queue_req_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [Recent-1:0][VlineW-1:0] recent_q;
  logic [Recent-1:0] recent_valid_q;
  logic [WaitW-1:0] wait_q;

  logic check_q;
  logic [IC_SET_W-1:0] check_set_q;
  logic check;

  logic [VlineW-1:0] req_line;
  logic req_second;
  logic [VlineW-1:0] fetch_line;
  logic fetch_second;
  logic [HighW-1:0] fetch_high_next;
  logic [AheadLines-1:0][LowW:0] ahead_low;
  logic ahead_take;
  logic [Lines-1:0][VlineW-1:0] new_line;
  logic [Lines-1:0] new_valid;
  logic [Lines-1:0] new_repeat;
  logic [Lines-1:0] new_keep;
  logic [Lines-1:0][LaneW-1:0] new_before;
  logic [Lines-1:0][LaneW-1:0] new_after;
  logic [Lines-1:0] new_write;
  logic [Lines-1:0][PtrW-1:0] new_slot;
  logic [CountW-1:0] written;
  logic [PtrW-1:0] tail_d;
  logic [CountW-1:0] fill_d;
  logic [Recent-1:0][VlineW-1:0] recent_d;
  logic [Recent-1:0] recent_valid_d;
  logic pop;
  logic stale;

  // Skip a line that is one of the lines queued last
  function automatic logic recent(logic [VlineW-1:0] line, logic [Recent-1:0][VlineW-1:0] lines,
                                  logic [Recent-1:0] valid);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < Recent; index++) begin
      if (valid[index] && lines[index] == line) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Tell whether base + offset + carry equals line. Every bit checks that the carry it needs from
  // below is the one the bit below gives, so the compare has no carry chain.
  function automatic logic sum_equals(logic [VlineW-1:0] base, logic [VlineW-1:0] offset,
                                      logic carry, logic [VlineW-1:0] line);
    logic [VlineW-1:0] need;
    logic [VlineW-2:0] give;
    need = base ^ offset ^ line;
    give = (base[VlineW-2:0] & offset[VlineW-2:0]) |
        ((base[VlineW-2:0] | offset[VlineW-2:0]) & need[VlineW-2:0]);
    return need == {give, carry};
  endfunction

  // Skip a line that is one of the lines queued last, given as a sum
  function automatic logic recent_sum(logic [VlineW-1:0] base, logic [VlineW-1:0] offset,
                                      logic carry, logic [Recent-1:0][VlineW-1:0] lines,
                                      logic [Recent-1:0] valid);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < Recent; index++) begin
      if (valid[index] && sum_equals(base, offset, carry, lines[index])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Add one through a prefix AND of the lower bits. Written as an add, this was built as a
  // ripple chain on a late input.
  function automatic logic [HighW-1:0] increment(logic [HighW-1:0] value);
    logic [HighW-1:0] ones;
    ones = value;
    for (int unsigned span = 1; span < HighW; span = span * 2) begin
      ones = ones & ~(~ones << span);
    end
    return value ^ {ones[HighW-2:0], 1'b1};
  endfunction

  // Wrap a queue position, which stays below twice the depth
  function automatic logic [PtrW-1:0] wrap(logic [SumW-1:0] position);
    return position >= SumW'(DEPTH) ? PtrW'(position - SumW'(DEPTH)) : PtrW'(position);
  endfunction

  // Take the FTQ's block while few enough lines wait that a restart's lines still fit, so that
  // the ready does not depend on fetch
  assign req_line = {req_start_hi_i, req_start_i[VADDR_W-1:IC_OFFSET_W]};
  assign req_second = req_start_i[HalfBit] && req_start_i[HalfBit-1:1] != '0;
  assign req_ready_o = count_q < CountW'(REQ_ENTRIES);

  // Queue the lines after the last line of a block that restarts fetch. A flush needs no term
  // here because it empties the queue at the same edge.
  assign fetch_line = {fetch_start_hi_i, fetch_start_i[VADDR_W-1:IC_OFFSET_W]};
  assign fetch_second = fetch_start_i[HalfBit] && fetch_start_i[HalfBit-1:1] != '0;
  assign fetch_high_next = increment(fetch_line[VlineW-1:LowW]);
  assign ahead_take = fetch_valid_i && fetch_restart_i;

  // Select the high bits of each ahead line by the carry out of its low bits
  always_comb begin
    for (int unsigned line = 0; line < AheadLines; line++) begin
      ahead_low[line] = {1'b0, fetch_line[LowW-1:0]} + (LowW + 1)'(line + 1) +
          (LowW + 1)'(fetch_second);
    end
  end

  // Lines in queue order: the block's one or two lines, then the lines ahead of a restart
  always_comb begin
    new_line[0]  = req_line;
    new_line[1]  = req_line + 1'b1;
    new_valid[0] = req_valid_i && req_ready_o;
    new_valid[1] = new_valid[0] && req_second;
    for (int unsigned line = 0; line < AheadLines; line++) begin
      new_line[2+line] = {
        ahead_low[line][LowW] ? fetch_high_next : fetch_line[VlineW-1:LowW],
        ahead_low[line][LowW-1:0]
      };
      new_valid[2+line] = ahead_take;
    end
  end

  // Drop a line that repeats a recent line or any earlier valid lane of the cycle, written or not.
  // The ahead lines are compared as sums of the restart line, to keep their adders off this path.
  // Lanes that differ by a fixed nonzero step are never equal and are not compared.
  always_comb begin
    new_repeat[0] = recent(req_line, recent_q, recent_valid_q);
    new_repeat[1] = recent_sum(req_line, VlineW'(1), 1'b0, recent_q, recent_valid_q);
    for (int unsigned line = 0; line < AheadLines; line++) begin
      new_repeat[2+line] =
          recent_sum(fetch_line, VlineW'(line + 1), fetch_second, recent_q, recent_valid_q) ||
          (new_valid[0] && sum_equals(fetch_line, VlineW'(line + 1), fetch_second, req_line)) ||
          (new_valid[1] && sum_equals(fetch_line, VlineW'(line), fetch_second, req_line));
    end
    new_keep = new_valid & ~new_repeat;
  end

  // Place every kept lane after the kept lanes before it. Once one lane does not fit, no later
  // lane fits, so counting kept lanes gives the slots of the written ones.
  always_comb begin
    written = '0;
    for (int unsigned lane = 0; lane < Lines; lane++) begin
      new_before[lane] = '0;
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        new_before[lane] = new_before[lane] + LaneW'(new_keep[earlier]);
      end
      new_write[lane] = new_keep[lane] && SumW'(count_q) + SumW'(new_before[lane]) < SumW'(DEPTH);
      new_slot[lane] = wrap(SumW'(tail_q) + SumW'(new_before[lane]));
      written = written + CountW'(new_write[lane]);
    end
  end

  // Advance the tail and the count by the lanes written
  assign tail_d = wrap(SumW'(tail_q) + SumW'(written));
  assign fill_d = count_q + written;

  // Keep the last three lines written, newest first
  always_comb begin
    for (int unsigned lane = 0; lane < Lines; lane++) begin
      new_after[lane] = '0;
      for (int unsigned later = lane + 1; later < Lines; later++) begin
        new_after[lane] = new_after[lane] + LaneW'(new_write[later]);
      end
    end
    for (int unsigned entry = 0; entry < Recent; entry++) begin
      recent_d[entry] = '0;
      recent_valid_d[entry] = 1'b0;
      for (int unsigned older = 0; older <= entry; older++) begin
        if (written == CountW'(entry - older)) begin
          recent_d[entry] = recent_q[older];
          recent_valid_d[entry] = recent_valid_q[older];
        end
      end
      for (int unsigned lane = 0; lane < Lines; lane++) begin
        if (new_write[lane] && new_after[lane] == LaneW'(entry)) begin
          recent_d[entry] = new_line[lane];
          recent_valid_d[entry] = 1'b1;
        end
      end
    end
  end

  assign pop = probe_go_i || stale;

  // Drop the oldest entry once demand fetch has reached its block. Lines ahead of a restart have
  // no block and stay until probed.
  assign stale = count_q != '0 && queue_req_q[head_q] && fetch_valid_i && ftq_age(
      queue_idx_q[head_q], ftq_head_i
  ) <= ftq_age(
      fetch_idx_i, ftq_head_i
  );

  // Probe the oldest queued line, with room left for the check of the probe before it
  assign probe_req_o = count_q != '0 && room_i[check_q];
  assign probe_force_o = wait_q == WaitW'(WAIT_LIMIT);
  assign probe_page_o = queue_q[head_q][VlineW-1:PAGE_OFFSET_W-IC_OFFSET_W];
  assign probe_set_o = queue_q[head_q][IC_SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      recent_q <= '0;
      recent_valid_q <= '0;
      wait_q <= '0;
    end else begin
      if (flush_i) begin
        head_q <= '0;
        tail_q <= '0;
        count_q <= '0;
        recent_valid_q <= '0;
        wait_q <= '0;
      end else begin
        tail_q <= tail_d;
        recent_q <= recent_d;
        recent_valid_q <= recent_valid_d;
        if (pop) begin
          head_q <= (head_q == PtrW'(DEPTH - 1)) ? '0 : head_q + 1'b1;
        end
        count_q <= fill_d - CountW'(pop);
        if (pop || !probe_req_o) begin
          wait_q <= '0;
        end else if (!probe_force_o) begin
          wait_q <= wait_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned line = 0; line < Lines; line++) begin
      if (new_write[line]) begin
        queue_q[new_slot[line]] <= new_line[line];
        queue_idx_q[new_slot[line]] <= req_idx_i;
        queue_req_q[new_slot[line]] <= line < 2;
      end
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
  `DIF_ASSERT_INIT(RoomForBlockLines_A, REQ_ENTRIES + 2 <= DEPTH)
  `DIF_ASSERT(GoOnRequest_A, probe_go_i |-> probe_req_o, clk_i, rst_ni)
  `DIF_ASSERT(WriteFits_A, fill_d <= CountW'(DEPTH), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Check the lanes against lines formed by adders and compared in full
  logic [Lines-1:0][VlineW-1:0] plain_line;
  logic [Lines-1:0] plain_keep;

  always_comb begin
    plain_line[0] = req_line;
    plain_line[1] = req_line + 1'b1;
    for (int unsigned line = 0; line < AheadLines; line++) begin
      plain_line[2+line] = fetch_line + VlineW'(line + 1) + VlineW'(fetch_second);
    end
    for (int unsigned lane = 0; lane < Lines; lane++) begin
      plain_keep[lane] = new_valid[lane] && !recent(plain_line[lane], recent_q, recent_valid_q);
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (new_valid[earlier] && plain_line[earlier] == plain_line[lane]) begin
          plain_keep[lane] = 1'b0;
        end
      end
    end
  end

  `DIF_ASSERT(LanesKeptAsPlain_A, new_keep == plain_keep, clk_i, rst_ni)
  for (genvar lane = 0; lane < Lines; lane++) begin : gen_lane_check
    `DIF_ASSERT(LaneLineAsPlain_A, new_valid[lane] |-> new_line[lane] == plain_line[lane], clk_i,
                rst_ni)
  end
`endif

endmodule
