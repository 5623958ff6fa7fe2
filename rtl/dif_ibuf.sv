// Instruction buffer (F4 to F5)

`include "dif_assert.svh"

module dif_ibuf
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 flush_i,
    input logic   [FTQ_IDX_W-1:0] ftq_head_i,

    input  logic                           wr_valid_i,
    output logic                           wr_ready_o,
    input  logic        [PARCEL_CNT_W-1:0] wr_count_i,
    input  inst_entry_t [     PARCELS-1:0] wr_entries_i,

    output logic        [DECODE_CNT_W-1:0] rd_count_o,
    output inst_entry_t [DECODE_WIDTH-1:0] rd_entries_o,
    input  logic        [DECODE_CNT_W-1:0] rd_take_i
);

  function automatic logic [IBUF_PTR_W-1:0] wrap(logic [IBUF_PTR_W:0] ptr);
    return (ptr >= (IBUF_PTR_W + 1)'(IBUF_ENTRIES)) ? IBUF_PTR_W'(ptr - (IBUF_PTR_W + 1)'(IBUF_ENTRIES))
                                                     : IBUF_PTR_W'(ptr);
  endfunction

  inst_entry_t [IBUF_ENTRIES-1:0] mem_q;
  logic        [  IBUF_PTR_W-1:0] head_q;
  logic        [  IBUF_CNT_W-1:0] count_q;

  // Read the oldest entries
  always_comb begin
    for (int j = 0; j < DECODE_WIDTH; j++) begin
      rd_entries_o[j] = mem_q[wrap({1'b0, head_q}+(IBUF_PTR_W+1)'(j))];
    end
    rd_count_o = (count_q > IBUF_CNT_W'(DECODE_WIDTH)) ? DECODE_CNT_W'(DECODE_WIDTH)
                                                       : DECODE_CNT_W'(count_q);
  end

  // Accept a whole block once the space after this cycle's read allows it
  logic [IBUF_CNT_W-1:0] after_read;

  assign after_read = count_q - IBUF_CNT_W'(rd_take_i);
  assign wr_ready_o = after_read <= IBUF_CNT_W'(IBUF_ENTRIES - PARCELS);

  // Count entries that survive a flush
  logic [  IBUF_CNT_W-1:0] kept;
  logic [IBUF_ENTRIES-1:0] dropped;
  logic [IBUF_ENTRIES-1:0] kept_mask;

  always_comb begin
    logic [IBUF_PTR_W-1:0] slot;
    kept      = '0;
    dropped   = '0;
    kept_mask = '0;
    for (int j = 0; j < IBUF_ENTRIES; j++) begin
      slot = wrap({1'b0, head_q} + (IBUF_PTR_W + 1)'(j));
      if (IBUF_CNT_W'(j) < count_q) begin
        dropped[j]   = flush_drops(flush_i, ftq_head_i, mem_q[slot].ftq_idx);
        kept_mask[j] = !dropped[j];
        if (!dropped[j]) kept = kept + 1'b1;
      end
    end
  end

  // Update pointers and write the new block behind the last entry
  logic                  wr_fire;
  logic [IBUF_CNT_W-1:0] taken;
  logic [IBUF_PTR_W-1:0] tail;

  assign wr_fire = wr_valid_i && wr_ready_o;
  assign taken   = (IBUF_CNT_W'(rd_take_i) < kept) ? IBUF_CNT_W'(rd_take_i) : kept;
  assign tail    = wrap({1'b0, head_q} + (IBUF_PTR_W + 1)'(count_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q   <= '0;
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (flush_i.valid && flush_i.all) begin
        head_q  <= '0;
        count_q <= '0;
      end else begin
        head_q  <= wrap({1'b0, head_q} + (IBUF_PTR_W + 1)'(taken));
        count_q <= kept - taken + (wr_fire ? wr_count_i : '0);
      end
      if (wr_fire) begin
        for (int k = 0; k < PARCELS; k++) begin
          if (PARCEL_CNT_W'(k) < wr_count_i) begin
            mem_q[wrap({1'b0, tail}+(IBUF_PTR_W+1)'(k))] <= wr_entries_i[k];
          end
        end
      end
    end
  end

  // Assertions
  `DIF_ASSERT(IbufCount_A, count_q <= IBUF_CNT_W'(IBUF_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(IbufHead_A, head_q < IBUF_PTR_W'(IBUF_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(IbufTakeAvailable_A, rd_take_i <= rd_count_o, clk_i, rst_ni)
  `DIF_ASSERT(IbufNoOverflow_A,
              wr_fire |-> 32'(kept) - 32'(taken) + 32'(wr_count_i) <= IBUF_ENTRIES, clk_i, rst_ni)
  `DIF_ASSERT(IbufWriteKeepsAll_A, wr_fire |-> kept == count_q, clk_i, rst_ni)
  `DIF_ASSERT(IbufDropSuffix_A, (kept_mask & (kept_mask + 1'b1)) == '0, clk_i, rst_ni)

endmodule
