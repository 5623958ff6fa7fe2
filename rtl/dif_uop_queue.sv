// Micro-op queue and rename bus register (F6)

`include "dif_assert.svh"

module dif_uop_queue
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    // Decode group
    input  logic [DECODE_WIDTH-1:0] dec_valid_i,
    input  uop_t [DECODE_WIDTH-1:0] dec_uops_i,
    output logic                    dec_ready_o,

    // Micro-op cache block in F3, two groups
    input  logic                     hit_valid_i,
    input  logic                     hit_drop_i,
    input  logic [UOPQ_IN_LANES-1:0] hit_mask_i,
    input  uop_t [UOPQ_IN_LANES-1:0] hit_uops_i,
    input  logic [   UC_COUNT_W-1:0] hit_count_i,
    output logic                     hit_ready_o,

    output logic [BUS_SLOTS-1:0] uop_valid_o,
    output uop_t [BUS_SLOTS-1:0] uop_o,
    input  logic                 uop_ready_i,
    output logic [BUS_SLOTS-1:0] uop_cached_o
);

  function automatic logic [UOPQ_PTR_W-1:0] wrap(logic [UOPQ_PTR_W:0] ptr);
    return (ptr >= (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES)) ? UOPQ_PTR_W'(ptr - (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES))
                                                     : UOPQ_PTR_W'(ptr);
  endfunction

  uop_t [UOPQ_ENTRIES-1:0] mem_q;
  logic [UOPQ_ENTRIES-1:0] mem_cached_q;
  logic [  UOPQ_PTR_W-1:0] head_q;
  logic [  UOPQ_CNT_W-1:0] count_q;
  logic [   BUS_SLOTS-1:0] out_valid_q;
  uop_t [   BUS_SLOTS-1:0] out_q;
  logic [   BUS_SLOTS-1:0] out_cached_q;

  // Hold off cached blocks in reset and in the cycle after it. A block taken then would reach
  // the bus on the straight path below, which no register stops, so a flag that reset clears
  // gates it here.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Take a decode group while one fits, and a cached block while its own micro-ops fit.
  // The block's count comes from its record, not from the masked lanes, which keeps the
  // final prediction out of this path.
  assign dec_ready_o = count_q <= UOPQ_CNT_W'(UOPQ_ENTRIES - DECODE_WIDTH);
  assign hit_ready_o = active_q && (UOPQ_CNT_W + 1)'(count_q) + (UOPQ_CNT_W + 1)'(hit_count_i) <=
                       (UOPQ_CNT_W + 1)'(UOPQ_ENTRIES);

  // Show a cached block on an empty bus in its F3 cycle. Its valid mask comes
  // from the final prediction of the same cycle, so this is the one path where
  // the bus is not driven straight from a register. The flush of the same
  // cycle must gate it, because an override of an older block can win while
  // a younger block is already final in F3.
  logic direct;

  assign direct       = hit_valid_i && hit_ready_o && !hit_drop_i && out_valid_q == '0;
  assign uop_valid_o  = direct ? hit_mask_i[BUS_SLOTS-1:0] : out_valid_q;
  assign uop_o        = direct ? hit_uops_i[BUS_SLOTS-1:0] : out_q;
  assign uop_cached_o = direct ? '1 : out_cached_q;

  // Apply a flush to the stored entries and the bus group
  logic [ BUS_SLOTS-1:0] out_keep;
  logic [UOPQ_CNT_W-1:0] kept;

  always_comb begin
    logic [UOPQ_PTR_W-1:0] age;
    for (int j = 0; j < BUS_SLOTS; j++) begin
      out_keep[j] = out_valid_q[j] && !flush_drops(flush_i, ftq_head_i, out_q[j].ftq_idx);
    end
    kept = '0;
    for (int m = 0; m < UOPQ_ENTRIES; m++) begin
      age = wrap((UOPQ_PTR_W + 1)'(m + UOPQ_ENTRIES) - {1'b0, head_q});
      if (age < count_q && !flush_drops(flush_i, ftq_head_i, mem_q[m].ftq_idx)) begin
        kept = kept + 1'b1;
      end
    end
  end

  // Merge both inputs into one contiguous row of lanes
  logic                               hit_take;
  logic                               direct_taken;
  logic [          UOPQ_IN_LANES-1:0] in_keep;
  uop_t [          UOPQ_IN_LANES-1:0] in_uops;
  logic                               in_cached;
  logic [$clog2(UOPQ_IN_LANES+1)-1:0] in_count;

  assign hit_take     = hit_valid_i && hit_ready_o && !hit_drop_i;
  assign direct_taken = direct && uop_ready_i;
  assign in_cached    = hit_take;

  always_comb begin
    logic [DECODE_CNT_W-1:0] rank;
    logic                    dec_keep;
    in_keep  = '0;
    in_uops  = '0;
    rank     = '0;
    dec_keep = 1'b0;
    if (hit_take) begin
      // Drop the group that rename took straight from F3
      if (direct_taken) begin
        in_keep[BUS_SLOTS-1:0] = hit_mask_i[UOPQ_IN_LANES-1:BUS_SLOTS];
        in_uops[BUS_SLOTS-1:0] = hit_uops_i[UOPQ_IN_LANES-1:BUS_SLOTS];
      end else begin
        in_keep = hit_mask_i;
        in_uops = hit_uops_i;
      end
    end else begin
      // Close the gaps that decode leaves where it drops the rest of an illegal block
      rank = '0;
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        dec_keep = dec_valid_i[k] && !flush_drops(flush_i, ftq_head_i, dec_uops_i[k].ftq_idx);
        for (int j = 0; j < DECODE_WIDTH; j++) begin
          if (dec_keep && rank == DECODE_CNT_W'(j)) begin
            in_keep[j] = 1'b1;
            in_uops[j] = in_uops[j] | dec_uops_i[k];
          end
        end
        rank = rank + DECODE_CNT_W'(dec_keep);
      end
    end
    in_count = '0;
    for (int k = 0; k < UOPQ_IN_LANES; k++) begin
      in_count = in_count + ($clog2(UOPQ_IN_LANES + 1))'(in_keep[k]);
    end
  end

  // Repeat the first entries past the end of the ring, so that the head plus a slot indexes a
  // full power-of-two array and no read can fall outside it
  localparam int unsigned ReadSlots = 2 ** UOPQ_PTR_W;

  uop_t [ReadSlots-1:0] read_mem;
  logic [ReadSlots-1:0] read_cached;

  always_comb begin
    for (int r = 0; r < ReadSlots; r++) begin
      read_mem[r]    = mem_q[r%UOPQ_ENTRIES];
      read_cached[r] = mem_cached_q[r%UOPQ_ENTRIES];
    end
  end

  // Refill the bus group from the queue, then from the incoming lanes
  logic                 load;
  logic [ UOPQ_CNT_W:0] total;
  logic [BUS_CNT_W-1:0] fill;
  logic [BUS_SLOTS-1:0] out_valid_d;
  uop_t [BUS_SLOTS-1:0] out_d;
  logic [BUS_SLOTS-1:0] out_cached_d;

  assign load  = !(|out_keep) || uop_ready_i;
  assign total = (UOPQ_CNT_W + 1)'(kept) + (UOPQ_CNT_W + 1)'(in_count);
  assign fill  = (total > (UOPQ_CNT_W + 1)'(BUS_SLOTS)) ? BUS_CNT_W'(BUS_SLOTS) : BUS_CNT_W'(total);

  always_comb begin
    logic [  UOPQ_CNT_W:0] lane;
    logic [UOPQ_PTR_W-1:0] slot;
    out_valid_d  = out_keep;
    out_d        = out_q;
    out_cached_d = out_cached_q;
    lane         = '0;
    slot         = '0;
    if (load) begin
      for (int j = 0; j < BUS_SLOTS; j++) begin
        out_valid_d[j]  = BUS_CNT_W'(j) < fill;
        lane            = (UOPQ_CNT_W + 1)'(j) - (UOPQ_CNT_W + 1)'(kept);
        out_d[j]        = '0;
        out_cached_d[j] = 1'b0;
        slot            = head_q + UOPQ_PTR_W'(j);
        if (UOPQ_CNT_W'(j) < kept) begin
          out_d[j]        = read_mem[slot];
          out_cached_d[j] = read_cached[slot];
        end else if (lane < (UOPQ_CNT_W + 1)'(BUS_SLOTS)) begin
          out_d[j]        = in_uops[lane[BUS_CNT_W-2:0]];
          out_cached_d[j] = in_cached;
        end
      end
    end
  end

  // Write each lane at its distance from the tail
  logic [UOPQ_ENTRIES-1:0] write_en;
  uop_t [UOPQ_ENTRIES-1:0] write_data;

  always_comb begin
    logic [UOPQ_PTR_W-1:0] tail;
    logic [UOPQ_PTR_W-1:0] distance;
    tail = wrap({1'b0, head_q} + (UOPQ_PTR_W + 1)'(count_q));
    for (int m = 0; m < UOPQ_ENTRIES; m++) begin
      distance      = wrap((UOPQ_PTR_W + 1)'(m + UOPQ_ENTRIES) - {1'b0, tail});
      write_en[m]   = (UOPQ_CNT_W + 1)'(distance) < (UOPQ_CNT_W + 1)'(in_count);
      write_data[m] = in_uops[distance[$clog2(UOPQ_IN_LANES)-1:0]];
    end
  end

  // Append the incoming lanes and retire what the bus register took
  logic [BUS_CNT_W-1:0] pop;

  assign pop = load ? fill : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q        <= '0;
      mem_cached_q <= '0;
      head_q       <= '0;
      count_q      <= '0;
      out_valid_q  <= '0;
      out_q        <= '0;
      out_cached_q <= '0;
    end else begin
      for (int m = 0; m < UOPQ_ENTRIES; m++) begin
        if (write_en[m]) begin
          mem_q[m]        <= write_data[m];
          mem_cached_q[m] <= in_cached;
        end
      end
      head_q       <= wrap({1'b0, head_q} + (UOPQ_PTR_W + 1)'(pop));
      count_q      <= UOPQ_CNT_W'(total - (UOPQ_CNT_W + 1)'(pop));
      out_valid_q  <= out_valid_d;
      out_q        <= out_d;
      out_cached_q <= out_cached_d;
    end
  end

  // Assertions
  logic [BUS_SLOTS-1:0] in_order;

  always_comb begin
    for (int j = 0; j < BUS_SLOTS - 1; j++) begin
      in_order[j] = !uop_valid_o[j+1] ||
          (uop_o[j+1].ftq_idx == uop_o[j].ftq_idx ? uop_o[j+1].offset > uop_o[j].offset :
           ftq_age(uop_o[j+1].ftq_idx, ftq_head_i) > ftq_age(uop_o[j].ftq_idx, ftq_head_i));
    end
    in_order[BUS_SLOTS-1] = 1'b1;
  end

  `DIF_ASSERT_INIT(ReadSlotsCoverBus_A, UOPQ_ENTRIES + BUS_SLOTS - 1 <= ReadSlots)
  `DIF_ASSERT(HeadInRange_A, head_q < UOPQ_PTR_W'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueCount_A, count_q <= UOPQ_CNT_W'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueNoOverflow_A, total <= (UOPQ_CNT_W + 1)'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueInOnlyWhenReady_A, |dec_valid_i |-> dec_ready_o, clk_i, rst_ni)
  `DIF_ASSERT(QueueHitCount_A, hit_valid_i |-> $countones(hit_mask_i) <= int'(hit_count_i), clk_i,
              rst_ni)
  `DIF_ASSERT(QueueOneSource_A, !(hit_valid_i && |dec_valid_i), clk_i, rst_ni)
  `DIF_ASSERT(QueueWriteKeepsAll_A, in_count != '0 |-> kept == count_q, clk_i, rst_ni)
  `DIF_ASSERT(QueueEmptyBehindBus_A, out_valid_q == '0 |-> count_q == '0, clk_i, rst_ni)
  `DIF_ASSERT(InputContiguous_A, ((in_keep + 1'b1) & in_keep) == '0, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(BusIdleAfterReset_A, !active_q && |uop_valid_o, clk_i, rst_ni)
  `DIF_ASSERT(BusContiguous_A, ((uop_valid_o + 1'b1) & uop_valid_o) == '0, clk_i, rst_ni)
  `DIF_ASSERT(BusInOrder_A, &in_order, clk_i, rst_ni)
  `DIF_ASSERT(BusHeld_A, |uop_valid_o && !uop_ready_i && !flush_i.valid |=> uop_valid_o == $past
                         (uop_valid_o) && uop_o == $past(uop_o), clk_i, rst_ni)

endmodule
