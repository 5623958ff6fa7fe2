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

  // Entry e sits in bank e mod Banks and row e / Banks. A read of DECODE_WIDTH
  // consecutive entries then takes one row from each bank, and a block write
  // places at most Lanes entries in each bank.
  localparam int unsigned Banks = DECODE_WIDTH;
  localparam int unsigned Rows = IBUF_ENTRIES / Banks;
  localparam int unsigned Lanes = (PARCELS + Banks - 1) / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = $clog2(Rows);

  typedef struct packed {
    logic [RowW-1:0]  row;
    logic [BankW-1:0] bank;
  } position_t;

  // Split a count of entries into whole rows and a bank
  function automatic position_t position(logic [IBUF_CNT_W-1:0] count);
    position_t result;
    result = '0;
    for (int unsigned n = 0; n <= IBUF_ENTRIES; n++) begin
      if (count == IBUF_CNT_W'(n)) begin
        result.row  = RowW'((n / Banks) % Rows);
        result.bank = BankW'(n % Banks);
      end
    end
    return result;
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

  // Add two positions, the sum wrapping around the buffer
  function automatic position_t add(position_t from, position_t step);
    position_t          result;
    logic      [RowW:0] row;
    result = advance(from, {1'b0, step.bank});
    row    = {1'b0, result.row} + {1'b0, step.row};
    if (row >= (RowW + 1)'(Rows)) row = row - (RowW + 1)'(Rows);
    result.row = RowW'(row);
    return result;
  endfunction

  inst_entry_t [        Rows-1:0][Banks-1:0] mem_q;
  position_t                                 head_q;
  logic        [  IBUF_CNT_W-1:0]            count_q;

  position_t                                 tail;
  logic        [  IBUF_PTR_W-1:0]            head;
  logic        [IBUF_ENTRIES-1:0]            valid;

  // Locate the tail and mark occupied entries
  assign tail = add(head_q, position(count_q));
  assign head = IBUF_PTR_W'(head_q.row) * IBUF_PTR_W'(Banks) + IBUF_PTR_W'(head_q.bank);

  always_comb begin
    logic [IBUF_PTR_W:0] age;
    for (int unsigned e = 0; e < IBUF_ENTRIES; e++) begin
      age = (IBUF_PTR_W + 1)'(e + IBUF_ENTRIES) - {1'b0, head};
      if (age >= (IBUF_PTR_W + 1)'(IBUF_ENTRIES)) age = age - (IBUF_PTR_W + 1)'(IBUF_ENTRIES);
      valid[e] = IBUF_CNT_W'(age) < count_q;
    end
  end

  // Decode a head into one-hot selects of the row per bank and the bank per
  // lane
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

  function automatic logic [DECODE_WIDTH-1:0][Banks-1:0] lane_selects(logic [BankW-1:0] first);
    logic [DECODE_WIDTH-1:0][Banks-1:0] selects;
    logic [         BankW:0]            bank;
    for (int unsigned j = 0; j < DECODE_WIDTH; j++) begin
      bank = {1'b0, first} + (BankW + 1)'(j);
      if (bank >= (BankW + 1)'(Banks)) bank = bank - (BankW + 1)'(Banks);
      selects[j] = Banks'(1) << bank;
    end
    return selects;
  endfunction

  // Read one row per bank, then rotate the banks into age order. The selects
  // are registered with the head to keep their decode off the path into
  // decode.
  logic        [       Banks-1:0][ Rows-1:0] row_select_q;
  logic        [DECODE_WIDTH-1:0][Banks-1:0] lane_select_q;
  inst_entry_t [       Banks-1:0]            bank_out;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_out[bank] = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        bank_out[bank] = bank_out[bank] |
            (mem_q[row][bank] & {$bits(inst_entry_t) {row_select_q[bank][row]}});
      end
    end
    for (int unsigned j = 0; j < DECODE_WIDTH; j++) begin
      rd_entries_o[j] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        rd_entries_o[j] = rd_entries_o[j] |
            (bank_out[bank] & {$bits(inst_entry_t) {lane_select_q[j][bank]}});
      end
    end
    rd_count_o = (count_q > IBUF_CNT_W'(DECODE_WIDTH)) ? DECODE_CNT_W'(DECODE_WIDTH)
                                                       : DECODE_CNT_W'(count_q);
  end

  // Accept a whole block once the space after this cycle's read allows it
  logic [IBUF_CNT_W-1:0] after_read;

  assign after_read = count_q - IBUF_CNT_W'(rd_take_i);
  assign wr_ready_o = after_read <= IBUF_CNT_W'(IBUF_ENTRIES - PARCELS);

  // Count entries that a flush by index keeps. Dropped entries always form
  // the young end, so a count of survivors in any order is enough, and the
  // compares run on every entry in place instead of behind the head rotation.
  logic [IBUF_ENTRIES-1:0] dropped;
  logic [  IBUF_CNT_W-1:0] cut_kept;

  always_comb begin
    cut_kept = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        dropped[row*Banks+bank] = valid[row*Banks+bank] &&
            (ftq_age(mem_q[row][bank].ftq_idx, ftq_head_i) > ftq_age(flush_i.ftq_idx, ftq_head_i));
        if (valid[row*Banks+bank] && !dropped[row*Banks+bank]) cut_kept = cut_kept + 1'b1;
      end
    end
  end

  // Prepare the next head and count with and without a flush by index, and
  // let the flush pick between them late.
  logic                       wr_fire;
  logic      [IBUF_CNT_W-1:0] written;
  logic      [IBUF_CNT_W-1:0] cut_taken;
  position_t                  plain_head;
  position_t                  cut_head;
  logic      [IBUF_CNT_W-1:0] plain_count;
  logic      [IBUF_CNT_W-1:0] cut_count;

  assign wr_fire     = wr_valid_i && wr_ready_o;
  assign written     = wr_fire ? wr_count_i : '0;
  assign cut_taken   = (IBUF_CNT_W'(rd_take_i) < cut_kept) ? IBUF_CNT_W'(rd_take_i) : cut_kept;
  assign plain_head  = advance(head_q, (BankW + 1)'(rd_take_i));
  assign cut_head    = advance(head_q, (BankW + 1)'(cut_taken));
  assign plain_count = after_read + written;
  assign cut_count   = cut_kept - cut_taken + written;

  position_t head_next;

  always_comb begin
    if (flush_i.valid && flush_i.all) begin
      head_next = '0;
    end else if (flush_i.valid) begin
      head_next = cut_head;
    end else begin
      head_next = plain_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      row_select_q  <= row_selects('0);
      lane_select_q <= lane_selects('0);
      count_q       <= '0;
    end else begin
      head_q        <= head_next;
      row_select_q  <= row_selects(head_next);
      lane_select_q <= lane_selects(head_next.bank);
      if (flush_i.valid && flush_i.all) begin
        count_q <= '0;
      end else if (flush_i.valid) begin
        count_q <= cut_count;
      end else begin
        count_q <= plain_count;
      end
    end
  end

  // Steer the block into lanes per bank, entry k going to bank tail + k
  inst_entry_t [Banks-1:0][Lanes-1:0] lane_entry;
  logic        [Banks-1:0][Lanes-1:0] lane_valid;

  always_comb begin
    logic [BankW:0] first;
    int unsigned    k;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      first = (BankW + 1)'(bank) + (BankW + 1)'(Banks) - {1'b0, tail.bank};
      if (first >= (BankW + 1)'(Banks)) first = first - (BankW + 1)'(Banks);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        lane_entry[bank][lane] = '0;
        lane_valid[bank][lane] = 1'b0;
        for (int unsigned start = 0; start < Banks; start++) begin
          k = start + lane * Banks;
          if (k < PARCELS && first == (BankW + 1)'(start)) begin
            lane_entry[bank][lane] = wr_entries_i[k];
            lane_valid[bank][lane] = PARCEL_CNT_W'(k) < wr_count_i;
          end
        end
      end
    end
  end

  // Write each entry from the lane that lands on its row
  inst_entry_t [Rows-1:0][Banks-1:0] write_entry;
  logic        [Rows-1:0][Banks-1:0] write_en;

  always_comb begin
    logic [RowW:0] row;
    write_entry = '0;
    write_en    = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      row = {1'b0, tail.row} + ((BankW'(bank) < tail.bank) ? (RowW + 1)'(1) : '0);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (row >= (RowW + 1)'(Rows)) row = row - (RowW + 1)'(Rows);
        if (lane_valid[bank][lane]) begin
          write_en[RowW'(row)][bank]    = wr_fire;
          write_entry[RowW'(row)][bank] = lane_entry[bank][lane];
        end
        row = row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
    end else begin
      for (int unsigned row = 0; row < Rows; row++) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (write_en[row][bank]) mem_q[row][bank] <= write_entry[row][bank];
        end
      end
    end
  end

  // Order the kept flags by age for the checks
  logic [IBUF_ENTRIES-1:0] kept_mask;
  logic [  IBUF_CNT_W-1:0] kept;
  logic [  IBUF_CNT_W-1:0] taken;

  always_comb begin
    logic [  IBUF_PTR_W:0] slot;
    logic [IBUF_PTR_W-1:0] entry;
    for (int unsigned j = 0; j < IBUF_ENTRIES; j++) begin
      slot = {1'b0, head} + (IBUF_PTR_W + 1)'(j);
      if (slot >= (IBUF_PTR_W + 1)'(IBUF_ENTRIES)) slot = slot - (IBUF_PTR_W + 1)'(IBUF_ENTRIES);
      entry = IBUF_PTR_W'(slot);

      // Guard the reads, which only a head past the last entry could take past the end
      kept_mask[j] = (entry < IBUF_PTR_W'(IBUF_ENTRIES)) ?
          valid[entry] && !(flush_i.valid && (flush_i.all || dropped[entry])) : 1'b0;
    end
  end

  assign kept  = !flush_i.valid ? count_q : flush_i.all ? '0 : cut_kept;
  assign taken = (IBUF_CNT_W'(rd_take_i) < kept) ? IBUF_CNT_W'(rd_take_i) : kept;

  // Assertions
  `DIF_ASSERT_INIT(IbufBanksFit_A, IBUF_ENTRIES % DECODE_WIDTH == 0 && Lanes <= Rows)
  `DIF_ASSERT(IbufCount_A, count_q <= IBUF_CNT_W'(IBUF_ENTRIES), clk_i, rst_ni)
  `DIF_ASSERT(IbufHead_A, head_q.bank < BankW'(Banks), clk_i, rst_ni)
  `DIF_ASSERT(IbufRowSelect_A, row_select_q == row_selects(head_q), clk_i, rst_ni)
  `DIF_ASSERT(IbufLaneSelect_A, lane_select_q == lane_selects(head_q.bank), clk_i, rst_ni)
  `DIF_ASSERT(IbufTakeAvailable_A, rd_take_i <= rd_count_o, clk_i, rst_ni)
  `DIF_ASSERT(IbufNoOverflow_A,
              wr_fire |-> 32'(kept) - 32'(taken) + 32'(wr_count_i) <= IBUF_ENTRIES, clk_i, rst_ni)
  `DIF_ASSERT(IbufWriteKeepsAll_A, wr_fire |-> kept == count_q, clk_i, rst_ni)
  `DIF_ASSERT(IbufDropSuffix_A, (kept_mask & (kept_mask + 1'b1)) == '0, clk_i, rst_ni)

endmodule
