// Micro-op cache fill buffer

`include "dif_assert.svh"

module dif_uop_cache_fill
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fills from delivery
    input logic     fill_valid_i,
    input uc_fill_t fill_i,
    input logic     hold_i,
    input logic     drop_i,

    // State of the buffered fill's set
    output logic [UC_SET_W-1:0]               set_o,
    input  logic [ UC_WAYS-1:0]               set_valid_i,
    input  logic [ UC_WAYS-1:0][UC_SIG_W-1:0] set_sig_i,
    input  logic [UC_WAY_W-1:0]               set_ptr_i,

    // Write of the buffered fill
    output logic                    go_o,
    output logic     [ UC_WAYS-1:0] clear_o,
    output logic     [ UC_WAYS-1:0] write_o,
    output logic     [UC_WAY_W-1:0] first_way_o,
    output logic     [UC_SIG_W-1:0] sig_o,
    output logic     [UC_WAY_W-1:0] ptr_o,
    output uc_line_t                first_row_o,
    output uc_line_t                second_row_o
);

  localparam int unsigned SigBytes = (UC_TAG_W + UC_SIG_W - 1) / UC_SIG_W;
  localparam int unsigned PageIndexMsb = PAGE_OFFSET_W - 1;
  localparam int unsigned LineOffsetW = $clog2(IC_LINE_BYTES);

  // Blocks that are never cached
  function automatic logic crosses_page(logic [VADDR_W-1:0] start);
    return start[LineOffsetW-1] && start[LineOffsetW-2:1] != '0 && &start[PageIndexMsb:LineOffsetW];
  endfunction

  function automatic logic never_cached(logic [VADDR_W-1:0] start, logic carry_in);
    return crosses_page(start) || (carry_in && start[PageIndexMsb:1] == '0);
  endfunction

  // Fold only the tag into the signature. A fill then also clears a line of its start on another
  // page, so that a lookup can pick its lines before the late page compare.
  function automatic logic [UC_SIG_W-1:0] signature(logic [UC_TAG_W-1:0] line_tag);
    logic [SigBytes*UC_SIG_W-1:0] key;
    logic [UC_SIG_W-1:0] folded;
    key = '0;
    key[UC_TAG_W-1:0] = line_tag;
    folded = '0;
    for (int unsigned index = 0; index < SigBytes; index++) begin
      folded ^= key[index*UC_SIG_W+:UC_SIG_W];
    end
    return folded;
  endfunction

  // Buffer

  logic buf_valid_q;
  logic prepared_q;
  uc_fill_t buf_q;
  logic take;

  // Write from the cycle after the ways were chosen, so that the RAM controls come from flops
  assign go_o = buf_valid_q && prepared_q && !hold_i;
  assign take = fill_valid_i && !drop_i && !never_cached(
      fill_i.start, fill_i.carry_in
  ) && (!buf_valid_q || go_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
    end else if (take) begin
      buf_valid_q <= 1'b1;
    end else if (go_o || drop_i) begin
      buf_valid_q <= 1'b0;
    end
  end

  // Fold the signature on the way in, to keep it off the way choice
  logic [UC_SIG_W-1:0] buf_sig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q <= '0;
      buf_sig_q <= '0;
    end else if (take) begin
      buf_q <= fill_i;
      buf_sig_q <= signature(uc_tag_of(fill_i.start));
    end
  end

  // Duplicate check

  logic [UC_TAG_W-1:0] tag;
  logic two_lines;
  logic [UC_WAYS-1:0] clear;
  logic [UC_WAYS-1:0] free;

  assign set_o = uc_set_of(buf_q.start);
  assign tag = uc_tag_of(buf_q.start);
  assign two_lines = buf_q.count > UC_COUNT_W'(UC_LINE_UOPS);

  for (genvar way = 0; way < UC_WAYS; way++) begin : gen_clear
    assign clear[way] = set_valid_i[way] && set_sig_i[way] == buf_sig_q;
  end

  assign free = ~set_valid_i | clear;

  // Pick the ways, invalid ones first, in order from the set's pointer
  logic [UC_WAY_W-1:0] first_way;
  logic [UC_WAY_W-1:0] second_way;
  logic [ UC_WAYS-1:0] write;

  always_comb begin
    logic found;
    logic [UC_WAY_W-1:0] way;

    first_way = set_ptr_i;
    found = 1'b0;
    for (int unsigned step = 0; step < UC_WAYS; step++) begin
      way = set_ptr_i + UC_WAY_W'(step);
      if (!found && free[way]) begin
        first_way = way;
        found = 1'b1;
      end
    end

    second_way = set_ptr_i;
    found = 1'b0;
    for (int unsigned step = 0; step < UC_WAYS; step++) begin
      way = set_ptr_i + UC_WAY_W'(step);
      if (!found && free[way] && way != first_way) begin
        second_way = way;
        found = 1'b1;
      end
    end
    for (int unsigned step = 0; step < UC_WAYS; step++) begin
      way = set_ptr_i + UC_WAY_W'(step);
      if (!found && way != first_way) begin
        second_way = way;
        found = 1'b1;
      end
    end

    write = '0;
    write[first_way] = 1'b1;
    if (two_lines) begin
      write[second_way] = 1'b1;
    end
  end

  // Keep the choice while the fill waits. Only this fill and a fence change the set before the
  // write, and a fence drops the fill, so the choice stays exact.
  logic [ UC_WAYS-1:0] clear_q;
  logic [ UC_WAYS-1:0] write_q;
  logic [UC_WAY_W-1:0] first_way_q;
  logic [UC_WAY_W-1:0] ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_q <= 1'b0;
      clear_q <= '0;
      write_q <= '0;
      first_way_q <= '0;
      ptr_q <= '0;
    end else begin
      prepared_q <= buf_valid_q && !go_o && !drop_i;
      if (buf_valid_q && !go_o) begin
        clear_q <= clear;
        write_q <= write;
        first_way_q <= first_way;
        ptr_q <= set_ptr_i + (two_lines ? UC_WAY_W'(2) : UC_WAY_W'(1));
      end
    end
  end

  assign clear_o = go_o ? clear_q : '0;
  assign write_o = go_o ? write_q : '0;
  assign first_way_o = first_way_q;
  assign sig_o = buf_sig_q;
  assign ptr_o = ptr_q;

  // Build the rows, with the micro-ops past the count zeroed
  always_comb begin
    first_row_o = '0;
    first_row_o.tag = tag;
    first_row_o.carry_in = buf_q.carry_in;
    first_row_o.ppn = buf_q.ppn;
    first_row_o.end_offset = buf_q.end_offset;
    first_row_o.count = buf_q.count;
    first_row_o.pd_info = buf_q.pd_info;
    first_row_o.carry_out = buf_q.carry_out;
    second_row_o = first_row_o;
    second_row_o.second = 1'b1;
    for (int unsigned slot = 0; slot < UC_LINE_UOPS; slot++) begin
      if (UC_COUNT_W'(slot) < buf_q.count) begin
        first_row_o.uops[slot] = buf_q.uops[slot];
      end
      if (UC_COUNT_W'(slot + UC_LINE_UOPS) < buf_q.count) begin
        second_row_o.uops[slot] = buf_q.uops[slot+UC_LINE_UOPS];
      end
    end
  end

  // Checks

  logic [PARCELS-1:0] past_end;
  logic offsets_rise;
  logic offsets_in_block;

  always_comb begin
    past_end = ~((PARCELS'(2) << fill_i.end_offset) - 1'b1);
    offsets_rise = 1'b1;
    offsets_in_block = 1'b1;
    for (int unsigned slot = 0; slot < UC_BLOCK_UOPS; slot++) begin
      if (UC_COUNT_W'(slot) < fill_i.count) begin
        if (fill_i.uops[slot].offset > fill_i.end_offset) begin
          offsets_in_block = 1'b0;
        end
        if (slot > 0 && fill_i.uops[slot].offset <= fill_i.uops[slot-1].offset) begin
          offsets_rise = 1'b0;
        end
      end
    end
  end

  `DIF_ASSERT(FillCountInRange_A, fill_valid_i |-> fill_i.count <= UC_COUNT_W'(UC_BLOCK_UOPS),
              clk_i, rst_ni)
  `DIF_ASSERT(FillOffsetsRise_A, fill_valid_i |-> offsets_rise, clk_i, rst_ni)
  `DIF_ASSERT(FillOffsetsInBlock_A, fill_valid_i |-> offsets_in_block, clk_i, rst_ni)
  `DIF_ASSERT(FillEndsPastEnd_A, fill_valid_i |-> (fill_i.pd_info.inst_end & past_end) == '0,
              clk_i, rst_ni)
  `DIF_ASSERT(
      FillCarryUnfinished_A,
      fill_valid_i && fill_i.carry_out.valid |-> !fill_i.pd_info.inst_end[fill_i.end_offset],
      clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FillValidKnown_A, fill_valid_i, clk_i, rst_ni)
  `DIF_ASSERT(FillKeyKnown_A, fill_valid_i |-> !$isunknown({fill_i.start, fill_i.carry_in,
                                                            fill_i.ppn, fill_i.end_offset,
                                                            fill_i.count}), clk_i, rst_ni)
  `DIF_ASSERT_NEVER(GoWhenHeld_A, go_o && hold_i, clk_i, rst_ni)
  `DIF_ASSERT(WaysPerLine_A, go_o |-> $countones(write_o) == (two_lines ? 2 : 1), clk_i, rst_ni)
  `DIF_ASSERT(FirstWayWritten_A, go_o |-> write_o[first_way_o], clk_i, rst_ni)
  `DIF_ASSERT(DropEmptiesBuffer_A, drop_i |=> !buf_valid_q, clk_i, rst_ni)

endmodule
