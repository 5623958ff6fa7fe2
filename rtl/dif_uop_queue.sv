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

  // Entry m sits in bank m mod Banks and row m / Banks. The lanes of one input then fall into
  // different banks, and so do the entries that one bus group reads.
  localparam int unsigned Banks = UOPQ_BANKS;
  localparam int unsigned Rows = UOPQ_ROWS;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = $clog2(Rows);

  typedef struct packed {
    logic [RowW-1:0]  row;
    logic [BankW-1:0] bank;
  } position_t;

  typedef struct packed {
    logic cached;
    uop_t uop;
  } entry_t;

  function automatic logic [UOPQ_PTR_W-1:0] wrap(logic [UOPQ_PTR_W:0] ptr);
    return (ptr >= (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES)) ? UOPQ_PTR_W'(ptr - (UOPQ_PTR_W + 1)'(UOPQ_ENTRIES))
                                                     : UOPQ_PTR_W'(ptr);
  endfunction

  // Advance a position by at most one row
  function automatic position_t advance(position_t from, logic [BankW:0] step);
    logic      [BankW:0] bank;
    position_t           result;
    bank       = {1'b0, from.bank} + step;
    result.row = from.row;
    if (bank >= (BankW + 1)'(Banks)) begin
      bank       = bank - (BankW + 1)'(Banks);
      result.row = (from.row == RowW'(Rows - 1)) ? '0 : from.row + 1'b1;
    end
    result.bank = BankW'(bank);
    return result;
  endfunction

  // Add a count of entries to a position, the sum wrapping around the queue
  function automatic position_t add(position_t from, logic [UOPQ_CNT_W-1:0] count);
    position_t          result;
    logic      [RowW:0] row;
    result = advance(from, {1'b0, count[BankW-1:0]});
    row    = {1'b0, result.row} + (RowW + 1)'(count >> BankW);
    if (row >= (RowW + 1)'(Rows)) row = row - (RowW + 1)'(Rows);
    result.row = RowW'(row);
    return result;
  endfunction

  // Decode a head into the one-hot row that each bank reads
  function automatic logic [Banks-1:0][Rows-1:0] row_selects(position_t from);
    logic [Banks-1:0][Rows-1:0] selects;
    logic [ RowW-1:0]           row;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      row = (BankW'(bank) >= from.bank) ? from.row
          : (from.row == RowW'(Rows - 1)) ? '0 : from.row + 1'b1;
      selects[bank] = Rows'(1) << row;
    end
    return selects;
  endfunction

  // Rotate lanes toward higher banks, lane k moving to bank k + shift, in one stage per bit
  function automatic entry_t [Banks-1:0] rotate_up(entry_t [Banks-1:0] lanes,
                                                   logic [BankW-1:0] shift);
    entry_t [Banks-1:0] stage;
    entry_t [Banks-1:0] result;
    result = lanes;
    for (int unsigned s = 0; s < BankW; s++) begin
      stage = result;
      for (int unsigned k = 0; k < Banks; k++) begin
        if (shift[s]) result[k] = stage[(k+Banks-(1<<s))%Banks];
      end
    end
    return result;
  endfunction

  function automatic logic [Banks-1:0] rotate_mask_up(logic [Banks-1:0] lanes,
                                                      logic [BankW-1:0] shift);
    logic [Banks-1:0] stage;
    logic [Banks-1:0] result;
    result = lanes;
    for (int unsigned s = 0; s < BankW; s++) begin
      stage = result;
      for (int unsigned k = 0; k < Banks; k++) begin
        if (shift[s]) result[k] = stage[(k+Banks-(1<<s))%Banks];
      end
    end
    return result;
  endfunction

  // Rotate banks toward lower slots, bank first + j moving to slot j
  function automatic entry_t [Banks-1:0] rotate_down(entry_t [Banks-1:0] banks,
                                                     logic [BankW-1:0] first);
    entry_t [Banks-1:0] stage;
    entry_t [Banks-1:0] result;
    result = banks;
    for (int unsigned s = 0; s < BankW; s++) begin
      stage = result;
      for (int unsigned k = 0; k < Banks; k++) begin
        if (first[s]) result[k] = stage[(k+(1<<s))%Banks];
      end
    end
    return result;
  endfunction

  entry_t    [      Rows-1:0][Banks-1:0] mem_q;
  entry_t    [     Banks-1:0]            stage_q;
  logic      [      Rows-1:0][Banks-1:0] stage_en_q;
  position_t                             head_q;
  logic      [UOPQ_CNT_W-1:0]            count_q;
  logic      [     Banks-1:0][ Rows-1:0] row_select_q;
  logic      [ BUS_SLOTS-1:0]            out_valid_q;
  uop_t      [ BUS_SLOTS-1:0]            out_q;
  logic      [ BUS_SLOTS-1:0]            out_cached_q;

  // Hold off cached blocks in reset and in the cycle after it. A block taken then would reach
  // the bus on the straight path below, which no register stops, so a flag that reset clears
  // gates it here.
  logic                                  active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Take a decode group while one fits, and a cached block while its own micro-ops fit.
  // The block's count comes from its record, not from the masked lanes, which keeps the
  // final prediction out of this path. Neither ready depends on rename or the flush.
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

  // Locate the tail and mark occupied entries
  logic      [  UOPQ_PTR_W-1:0] head;
  position_t                    tail;
  logic      [UOPQ_ENTRIES-1:0] valid;

  // Read the position as an entry number, which holds because Banks is a power of two
  assign head = UOPQ_PTR_W'(head_q);
  assign tail = add(head_q, count_q);

  always_comb begin
    logic [UOPQ_PTR_W-1:0] age;
    for (int unsigned m = 0; m < UOPQ_ENTRIES; m++) begin
      age      = wrap((UOPQ_PTR_W + 1)'(m + UOPQ_ENTRIES) - {1'b0, head});
      valid[m] = age < count_q;
    end
  end

  // Apply a flush to the stored entries and the bus group. Dropped entries always form the
  // young end, so a count of survivors in any order is enough, and the compares run on every
  // entry in place. An entry still in the write stage is compared from there.
  logic [   BUS_SLOTS-1:0] out_keep;
  logic [UOPQ_ENTRIES-1:0] dropped;
  logic [  UOPQ_CNT_W-1:0] cut_kept;
  logic [  UOPQ_CNT_W-1:0] kept;

  always_comb begin
    logic [FTQ_IDX_W-1:0] stored_idx;
    for (int j = 0; j < BUS_SLOTS; j++) begin
      out_keep[j] = out_valid_q[j] && !flush_drops(flush_i, ftq_head_i, out_q[j].ftq_idx);
    end
    cut_kept = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        stored_idx = stage_en_q[row][bank] ? stage_q[bank].uop.ftq_idx
                                           : mem_q[row][bank].uop.ftq_idx;
        dropped[row*Banks+bank] = valid[row*Banks+bank] &&
            (ftq_age(stored_idx, ftq_head_i) > ftq_age(flush_i.ftq_idx, ftq_head_i));
        if (valid[row*Banks+bank] && !dropped[row*Banks+bank]) cut_kept = cut_kept + 1'b1;
      end
    end
  end

  assign kept = !flush_i.valid ? count_q : flush_i.all ? '0 : cut_kept;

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
    logic [DECODE_WIDTH-1:0] lane_drop;
    logic [DECODE_WIDTH-1:0] ranked_drop;
    in_keep     = '0;
    in_uops     = '0;
    rank        = '0;
    lane_drop   = '0;
    ranked_drop = '0;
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
      // Close the gaps that decode leaves where it drops the rest of an illegal block. The
      // lanes are ranked by their valid bits alone, which keeps the flush out of the rank chain.
      // Flushed lanes are the youngest, so they then drop off the end of the ranked row.
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        lane_drop[k] = flush_drops(flush_i, ftq_head_i, dec_uops_i[k].ftq_idx);
      end

      // Rank the valid lanes
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        for (int j = 0; j < DECODE_WIDTH; j++) begin
          if (dec_valid_i[k] && rank == DECODE_CNT_W'(j)) begin
            in_keep[j]     = 1'b1;
            in_uops[j]     = in_uops[j] | dec_uops_i[k];
            ranked_drop[j] = ranked_drop[j] | lane_drop[k];
          end
        end
        rank = rank + DECODE_CNT_W'(dec_valid_i[k]);
      end

      // Drop the flushed lanes
      for (int j = 0; j < DECODE_WIDTH; j++) begin
        if (ranked_drop[j]) begin
          in_keep[j] = 1'b0;
          in_uops[j] = '0;
        end
      end
    end
    in_count = '0;
    for (int k = 0; k < UOPQ_IN_LANES; k++) begin
      in_count = in_count + ($clog2(UOPQ_IN_LANES + 1))'(in_keep[k]);
    end
  end

  // Read one row per bank, or the bank's staged entry where it holds that row, then rotate the
  // banks into slot order
  entry_t [Banks-1:0] bank_out;
  logic   [Banks-1:0] read_staged;
  entry_t [Banks-1:0] read_entry;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_out[bank]    = '0;
      read_staged[bank] = 1'b0;
      for (int unsigned row = 0; row < Rows; row++) begin
        bank_out[bank] = bank_out[bank] |
            (mem_q[row][bank] & {$bits(entry_t) {row_select_q[bank][row]}});
        read_staged[bank] = read_staged[bank] | (stage_en_q[row][bank] && row_select_q[bank][row]);
      end
      if (read_staged[bank]) bank_out[bank] = stage_q[bank];
    end
  end

  assign read_entry = rotate_down(bank_out, head_q.bank);

  // Refill the bus group from the queue, then from the incoming lanes. A lane is picked by the
  // stored count, because a cycle with input never drops a stored entry.
  logic                 load;
  logic [ UOPQ_CNT_W:0] total;
  logic [BUS_CNT_W-1:0] fill;
  logic [BUS_SLOTS-1:0] out_valid_d;
  uop_t [BUS_SLOTS-1:0] out_d;
  logic [BUS_SLOTS-1:0] out_cached_d;

  // Refill when rename takes the group or the register is empty. A flush that drops the whole
  // group drops every younger micro-op too and leaves nothing to refill, which keeps the flush
  // off the register's enables.
  assign load  = uop_ready_i || out_valid_q == '0;
  assign total = (UOPQ_CNT_W + 1)'(kept) + (UOPQ_CNT_W + 1)'(in_count);
  assign fill  = (total > (UOPQ_CNT_W + 1)'(BUS_SLOTS)) ? BUS_CNT_W'(BUS_SLOTS) : BUS_CNT_W'(total);

  always_comb begin
    logic [UOPQ_CNT_W:0] lane;
    out_valid_d  = out_keep;
    out_d        = out_q;
    out_cached_d = out_cached_q;
    lane         = '0;
    if (load) begin
      for (int j = 0; j < BUS_SLOTS; j++) begin
        out_valid_d[j]  = BUS_CNT_W'(j) < fill;
        lane            = (UOPQ_CNT_W + 1)'(j) - (UOPQ_CNT_W + 1)'(count_q);
        out_d[j]        = read_entry[j].uop;
        out_cached_d[j] = read_entry[j].cached;
        if (UOPQ_CNT_W'(j) >= count_q && lane < (UOPQ_CNT_W + 1)'(BUS_SLOTS)) begin
          out_d[j]        = in_uops[lane[BUS_CNT_W-2:0]];
          out_cached_d[j] = in_cached;
        end
      end
    end
  end

  // Steer lane k to bank tail + k, in the tail's row or the next one
  entry_t [Banks-1:0]            in_entries;
  entry_t [Banks-1:0]            stage_d;
  logic   [Banks-1:0]            write_mask;
  logic   [ Rows-1:0][Banks-1:0] stage_en;

  always_comb begin
    logic [RowW-1:0] row;
    for (int unsigned k = 0; k < Banks; k++) begin
      in_entries[k].cached = in_cached;
      in_entries[k].uop    = in_uops[k];
    end
    stage_d    = rotate_up(in_entries, tail.bank);
    write_mask = rotate_mask_up(in_keep, tail.bank);
    stage_en   = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      row = (BankW'(bank) >= tail.bank) ? tail.row
          : (tail.row == RowW'(Rows - 1)) ? '0 : tail.row + 1'b1;
      stage_en[row][bank] = write_mask[bank];
    end
  end

  // Append the incoming lanes and retire what the bus register took
  logic      [BUS_CNT_W-1:0]           pop;
  position_t                           head_next;
  logic      [    Banks-1:0][Rows-1:0] row_select_d;

  assign pop       = load ? fill : '0;
  assign head_next = advance(head_q, (BankW + 1)'(pop));

  // Move a bank's read row on when its oldest entry leaves, which keeps the decode of the new
  // head off the path from the flush
  always_comb begin
    logic [BankW-1:0] distance;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      distance           = BankW'(bank) - head_q.bank;
      row_select_d[bank] = row_select_q[bank];
      if ((BankW + 1)'(distance) < (BankW + 1)'(pop)) begin
        row_select_d[bank] = {row_select_q[bank][Rows-2:0], row_select_q[bank][Rows-1]};
      end
    end
  end

  // Write the storage from the stage a cycle after the lanes arrive, which keeps the late
  // inputs and the flush off its enables and data. A staged entry that a flush drops is still
  // written, into a slot that is free by then. A later entry for that slot is staged no earlier
  // than this write, so it lands after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_en_q <= '0;
      stage_q    <= '0;
    end else begin
      stage_en_q <= stage_en;
      stage_q    <= stage_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          mem_q[row][bank] <= '0;
        end
      end
    end else begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (stage_en_q[row][bank]) mem_q[row][bank] <= stage_q[bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      row_select_q <= row_selects('0);
      count_q      <= '0;
      out_valid_q  <= '0;
      out_q        <= '0;
      out_cached_q <= '0;
    end else begin
      head_q       <= head_next;
      row_select_q <= row_select_d;
      count_q      <= UOPQ_CNT_W'(total - (UOPQ_CNT_W + 1)'(pop));
      out_valid_q  <= out_valid_d;
      out_q        <= out_d;
      out_cached_q <= out_cached_d;
    end
  end

  // Order the stored entries by age for the checks, taking each one from the stage while it is
  // there
  logic   [UOPQ_ENTRIES-1:0] kept_mask;
  logic   [UOPQ_ENTRIES-1:0] written_mask;
  entry_t [   BUS_SLOTS-1:0] oldest;

  always_comb begin
    logic      [UOPQ_PTR_W-1:0] entry;
    position_t                  at;
    oldest = '0;
    at     = '0;
    for (int unsigned j = 0; j < UOPQ_ENTRIES; j++) begin
      entry = wrap({1'b0, head} + (UOPQ_PTR_W + 1)'(j));

      // Guard the reads, which only a head past the last row could take past the end
      kept_mask[j]    = 1'b0;
      written_mask[j] = 1'b0;
      if (entry < UOPQ_PTR_W'(UOPQ_ENTRIES)) begin
        kept_mask[j] = valid[entry] && !(flush_i.valid && (flush_i.all || dropped[entry]));
        at = position_t'(entry);
        if (at.row < RowW'(Rows)) begin
          written_mask[j] = valid[entry] && !stage_en_q[at.row][at.bank];
          if (j < BUS_SLOTS) begin
            oldest[j] = stage_en_q[at.row][at.bank] ? stage_q[at.bank] : mem_q[at.row][at.bank];
          end
        end
      end
    end
  end

  // Assertions
  logic [BUS_SLOTS-1:0] in_order;
  logic [BUS_SLOTS-1:0] read_oldest;

  always_comb begin
    for (int j = 0; j < BUS_SLOTS - 1; j++) begin
      in_order[j] = !uop_valid_o[j+1] ||
          (uop_o[j+1].ftq_idx == uop_o[j].ftq_idx ? uop_o[j+1].offset > uop_o[j].offset :
           ftq_age(uop_o[j+1].ftq_idx, ftq_head_i) > ftq_age(uop_o[j].ftq_idx, ftq_head_i));
    end
    in_order[BUS_SLOTS-1] = 1'b1;
    for (int j = 0; j < BUS_SLOTS; j++) begin
      read_oldest[j] = UOPQ_CNT_W'(j) >= count_q || read_entry[j] == oldest[j];
    end
  end

  `DIF_ASSERT_INIT(
      BanksFit_A,
      Banks == 2 ** BankW && UOPQ_ENTRIES == Banks * Rows && UOPQ_IN_LANES <= Banks && BUS_SLOTS <= Banks)
  `DIF_ASSERT(HeadInRange_A, head_q.row < RowW'(Rows), clk_i, rst_ni)
  `DIF_ASSERT(QueueRowSelect_A, row_select_q == row_selects(head_q), clk_i, rst_ni)
  `DIF_ASSERT(QueueReadOldest_A, &read_oldest, clk_i, rst_ni)
  `DIF_ASSERT(QueueWriteFree_A, (stage_en & valid) == '0, clk_i, rst_ni)
  `DIF_ASSERT(QueueStageYoungest_A, (written_mask & (written_mask + 1'b1)) == '0, clk_i, rst_ni)
  `DIF_ASSERT(QueueDropSuffix_A, (kept_mask & (kept_mask + 1'b1)) == '0, clk_i, rst_ni)
  `DIF_ASSERT(QueueCount_A, count_q <= UOPQ_CNT_W'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueNoOverflow_A, total <= (UOPQ_CNT_W + 1)'(UOPQ_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(QueueInOnlyWhenReady_A, |dec_valid_i |-> dec_ready_o, clk_i, rst_ni)
  `DIF_ASSERT(QueueHitCount_A, hit_valid_i |-> $countones(hit_mask_i) <= int'(hit_count_i), clk_i,
              rst_ni)
  `DIF_ASSERT(QueueOneSource_A, !(hit_valid_i && |dec_valid_i), clk_i, rst_ni)
  `DIF_ASSERT(QueueWriteKeepsAll_A, in_count != '0 |-> kept == count_q, clk_i, rst_ni)
  `DIF_ASSERT(QueueEmptyBehindBus_A, out_valid_q == '0 |-> count_q == '0, clk_i, rst_ni)
  `DIF_ASSERT(QueueFlushDropsYounger_A,
              out_valid_q != '0 && out_keep == '0 |-> kept == '0 && in_count == '0, clk_i, rst_ni)
  `DIF_ASSERT(InputContiguous_A, ((in_keep + 1'b1) & in_keep) == '0, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(BusIdleAfterReset_A, !active_q && |uop_valid_o, clk_i, rst_ni)
  `DIF_ASSERT(BusContiguous_A, ((uop_valid_o + 1'b1) & uop_valid_o) == '0, clk_i, rst_ni)
  `DIF_ASSERT(BusInOrder_A, &in_order, clk_i, rst_ni)
  `DIF_ASSERT(BusHeld_A, |uop_valid_o && !uop_ready_i && !flush_i.valid |=> uop_valid_o == $past
                         (uop_valid_o) && uop_o == $past(uop_o), clk_i, rst_ni)

endmodule
