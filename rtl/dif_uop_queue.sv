// Micro-op queue and rename bus register (F6)

`include "dif_assert.svh"

module dif_uop_queue
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    input  logic [DECODE_WIDTH-1:0] in_valid_i,
    input  uop_t [DECODE_WIDTH-1:0] in_uops_i,
    output logic                    in_ready_o,

    output logic [BUS_SLOTS-1:0] uop_valid_o,
    output uop_t [BUS_SLOTS-1:0] uop_o,
    input  logic                 uop_ready_i
);

  function automatic logic [UOPQ_PTR_W-1:0] wrap(logic [UOPQ_PTR_W:0] ptr);
    return (ptr >= (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES)) ? UOPQ_PTR_W'(ptr - (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES))
                                                     : UOPQ_PTR_W'(ptr);
  endfunction

  uop_t [UOPQ_ENTRIES-1:0] mem_q;
  logic [UOPQ_PTR_W-1:0]   head_q;
  logic [UOPQ_CNT_W-1:0]   count_q;
  logic [BUS_SLOTS-1:0]    out_valid_q;
  uop_t [BUS_SLOTS-1:0]    out_q;

  // Accept a decode group only while a whole one fits
  assign in_ready_o = count_q <= UOPQ_CNT_W'(UOPQ_ENTRIES - DECODE_WIDTH);

  // Rank the incoming lanes that survive a flush
  logic [DECODE_WIDTH-1:0]                   in_keep;
  logic [DECODE_WIDTH-1:0][DECODE_CNT_W-1:0] in_rank;
  logic [DECODE_CNT_W-1:0]                   in_count;

  always_comb begin
    in_count = '0;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      in_keep[k] = in_valid_i[k] && !flush_drops(flush_i, ftq_head_i, in_uops_i[k].ftq_idx);
      in_rank[k] = in_count;
      in_count   = in_count + DECODE_CNT_W'(in_keep[k]);
    end
  end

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

  // Refill the bus group from the queue, then from the decode group
  logic                 load;
  logic [ UOPQ_CNT_W:0] total;
  logic [BUS_CNT_W-1:0] fill;
  logic [BUS_SLOTS-1:0] out_valid_d;
  uop_t [BUS_SLOTS-1:0] out_d;

  assign load  = !(|out_keep) || uop_ready_i;
  assign total = (UOPQ_CNT_W + 1)'(kept) + (UOPQ_CNT_W + 1)'(in_count);
  assign fill  = (total > (UOPQ_CNT_W + 1)'(BUS_SLOTS)) ? BUS_CNT_W'(BUS_SLOTS) : BUS_CNT_W'(total);

  // Select each lane by its rank, so that the decoded fields pass a single
  // AND-OR level on their way to the bus register and the queue.
  logic [BUS_SLOTS-1:0][DECODE_WIDTH-1:0] bus_pick;
  uop_t [BUS_SLOTS-1:0]                   bus_input;

  always_comb begin
    for (int j = 0; j < BUS_SLOTS; j++) begin
      bus_input[j] = '0;
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        bus_pick[j][k] = in_keep[k] &&
            (UOPQ_CNT_W + 1)'(kept) + (UOPQ_CNT_W + 1)'(in_rank[k]) == (UOPQ_CNT_W + 1)'(j);
        bus_input[j] = bus_input[j] | (bus_pick[j][k] ? in_uops_i[k] : '0);
      end
    end
  end

  always_comb begin
    out_valid_d = out_keep;
    out_d       = out_q;
    if (load) begin
      for (int j = 0; j < BUS_SLOTS; j++) begin
        out_valid_d[j] = BUS_CNT_W'(j) < fill;
        out_d[j]       = bus_input[j];

        // Guard the read, which only a head past the last entry could take past the end
        if (UOPQ_CNT_W'(j) < kept) begin
          out_d[j] = (wrap({1'b0, head_q} + (UOPQ_PTR_W + 1)'(j)) < UOPQ_PTR_W'(UOPQ_ENTRIES)) ?
              mem_q[wrap({1'b0, head_q}+(UOPQ_PTR_W+1)'(j))] : '0;
        end
      end
    end
  end

  // Place each lane in the queue by its rank
  logic [UOPQ_ENTRIES-1:0]                 write_en;
  uop_t [UOPQ_ENTRIES-1:0]                 write_data;
  logic [DECODE_WIDTH-1:0][UOPQ_PTR_W-1:0] lane_slot;

  always_comb begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      lane_slot[k] =
          wrap({1'b0, head_q} + (UOPQ_PTR_W + 1)'(count_q) + (UOPQ_PTR_W + 1)'(in_rank[k]));
    end
    for (int m = 0; m < UOPQ_ENTRIES; m++) begin
      write_en[m]   = 1'b0;
      write_data[m] = '0;
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (in_keep[k] && lane_slot[k] == UOPQ_PTR_W'(m)) begin
          write_en[m] = 1'b1;
        end
        write_data[m] = write_data[m] |
            ((in_keep[k] && lane_slot[k] == UOPQ_PTR_W'(m)) ? in_uops_i[k] : '0);
      end
    end
  end

  // Append the decode group and retire what the bus took
  logic [BUS_CNT_W-1:0] pop;

  assign pop = load ? fill : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q       <= '0;
      head_q      <= '0;
      count_q     <= '0;
      out_valid_q <= '0;
      out_q       <= '0;
    end else begin
      for (int m = 0; m < UOPQ_ENTRIES; m++) begin
        if (write_en[m]) mem_q[m] <= write_data[m];
      end
      head_q      <= wrap({1'b0, head_q} + (UOPQ_PTR_W + 1)'(pop));
      count_q     <= UOPQ_CNT_W'(total - (UOPQ_CNT_W + 1)'(pop));
      out_valid_q <= out_valid_d;
      out_q       <= out_d;
    end
  end

  assign uop_valid_o = out_valid_q;
  assign uop_o       = out_q;

  // Assertions
  `DIF_ASSERT(QueueCount_A, count_q <= UOPQ_CNT_W'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueNoOverflow_A, total <= (UOPQ_CNT_W + 1)'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueInOnlyWhenReady_A, |in_valid_i |-> in_ready_o, clk_i, rst_ni)
  `DIF_ASSERT(QueueWriteKeepsAll_A, in_count != '0 |-> kept == count_q, clk_i, rst_ni)
  `DIF_ASSERT(BusContiguous_A, ((uop_valid_o + 1'b1) & uop_valid_o) == '0, clk_i, rst_ni)
  `DIF_ASSERT(BusHeld_A, |uop_valid_o && !uop_ready_i && !flush_i.valid |=> uop_valid_o == $past
                         (uop_valid_o) && uop_o == $past(uop_o), clk_i, rst_ni)

endmodule
