// Micro-op cache

`include "dif_assert.svh"

module dif_uop_cache
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in F1
    input logic               lookup_i,
    input logic [VADDR_W-1:0] lookup_start_i,

    // Hit in the first F2 cycle, held until the next one
    input  logic                cmp_i,
    input  logic                cmp_ok_i,
    input  logic    [PPN_W-1:0] cmp_ppn_i,
    input  logic                cmp_first_i,
    output logic                hit_o,
    output uc_hit_t             rec_o,

    // Fills from delivery
    input  logic     fill_valid_i,
    input  uc_fill_t fill_i,
    input  logic     fill_hold_i,
    output logic     fill_go_o,

    // FENCE.I or SFENCE.VMA
    input logic fence_i
);

  localparam int unsigned LineBits = $bits(uc_line_t);

  `DIF_ASSERT_INIT(LineFitsRow_A, LineBits <= UC_ROW_W)

  // Valid bits, signatures and pointers

  // Apply a fence one cycle late, so that the redirect's cause does not reach the 512 valid bits
  // in its own cycle. Lookups of both cycles find nothing, and fills of the second are dropped.
  logic fence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= fence_i;
    end
  end

  logic [UC_SETS-1:0][UC_WAYS-1:0] valid_q;
  logic [UC_SETS-1:0][UC_WAYS-1:0][UC_SIG_W-1:0] sig_q;
  logic [UC_SETS-1:0][UC_WAY_W-1:0] ptr_q;

  logic [UC_SET_W-1:0] fill_set;
  logic [UC_WAYS-1:0] fill_clear;
  logic [UC_WAYS-1:0] fill_write;
  logic [UC_WAY_W-1:0] fill_first_way;
  logic [UC_SIG_W-1:0] fill_sig;
  logic [UC_WAY_W-1:0] fill_ptr;
  uc_line_t fill_first_row;
  uc_line_t fill_second_row;

  dif_uop_cache_fill u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_valid_i(fill_valid_i),
      .fill_i      (fill_i),
      .hold_i      (fill_hold_i),
      .drop_i      (fence_q),
      .set_o       (fill_set),
      .set_valid_i (valid_q[fill_set]),
      .set_sig_i   (sig_q[fill_set]),
      .set_ptr_i   (ptr_q[fill_set]),
      .go_o        (fill_go_o),
      .clear_o     (fill_clear),
      .write_o     (fill_write),
      .first_way_o (fill_first_way),
      .sig_o       (fill_sig),
      .ptr_o       (fill_ptr),
      .first_row_o (fill_first_row),
      .second_row_o(fill_second_row)
  );

  // Clear on a fence, else apply the fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (fence_q) begin
      valid_q <= '0;
    end else if (fill_go_o) begin
      valid_q[fill_set] <= (valid_q[fill_set] & ~fill_clear) | fill_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (fill_go_o) begin
      ptr_q[fill_set] <= fill_ptr;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      if (fill_write[way]) begin
        sig_q[fill_set][way] <= fill_sig;
      end
    end
  end

  // Line RAMs, one per way

  logic [UC_SET_W-1:0] ram_addr;
  logic [UC_WAYS-1:0][UC_ROW_W-1:0] ram_rdata;
  uc_line_t [UC_WAYS-1:0] rows;

  assign ram_addr = fill_go_o ? fill_set : uc_set_of(lookup_start_i);

  for (genvar way = 0; way < UC_WAYS; way++) begin : gen_way
    logic [UC_ROW_W-1:0] wdata;

    always_comb begin
      wdata = '0;
      wdata[LineBits-1:0] = (UC_WAY_W'(way) == fill_first_way) ? fill_first_row : fill_second_row;
    end

    dif_ram_1rw #(
        .DEPTH(UC_SETS),
        .WIDTH(UC_ROW_W)
    ) u_lines (
        .clk_i  (clk_i),
        .en_i   (lookup_i || fill_write[way]),
        .we_i   (fill_go_o),
        .addr_i (ram_addr),
        .wdata_i(wdata),
        .rdata_o(ram_rdata[way])
    );

    assign rows[way] = uc_line_t'(ram_rdata[way][LineBits-1:0]);
  end

  // Sample the set's valid bits and the tag in F1

  logic [ UC_WAYS-1:0] look_valid_q;
  logic [UC_TAG_W-1:0] look_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= '0;
      look_tag_q   <= '0;
    end else if (lookup_i) begin
      look_valid_q <= (fence_i || fence_q) ? '0 : valid_q[uc_set_of(lookup_start_i)];
      look_tag_q   <= uc_tag_of(lookup_start_i);
    end
  end

  // Select the lines by tag

  // Every valid line of a tag in a set comes from one fill, so the lines are selected and found
  // from the rows alone. The page compare meets the ITLB result late in F2 and only gates the hit.
  logic [UC_WAYS-1:0] tag_match;
  logic [UC_WAYS-1:0] first_tag;
  logic [UC_WAYS-1:0] second_tag;
  logic [UC_WAYS-1:0] one_line;
  logic [UC_WAYS-1:0][PARCELS-1:0] way_covered;
  uc_line_t first_line;
  uc_line_t second_line;
  logic [PARCELS-1:0] covered;

  always_comb begin
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      tag_match[way]  = look_valid_q[way] && rows[way].tag == look_tag_q;
      first_tag[way]  = tag_match[way] && !rows[way].second && !(cmp_first_i && rows[way].carry_in);
      second_tag[way] = tag_match[way] && rows[way].second;
      one_line[way]   = first_tag[way] && rows[way].count <= UC_COUNT_W'(UC_LINE_UOPS);
      for (int unsigned parcel = 0; parcel < PARCELS; parcel++) begin
        way_covered[way][parcel] = OFFSET_W'(parcel) == rows[way].end_offset ||
            (OFFSET_W'(parcel) < rows[way].end_offset && rows[way].pd_info.inst_end[parcel]);
      end
    end
  end

  always_comb begin
    first_line  = '0;
    second_line = '0;
    covered     = '0;
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      first_line |= {LineBits{first_tag[way]}} & rows[way];
      second_line |= {LineBits{second_tag[way]}} & rows[way];
      covered |= {PARCELS{first_tag[way]}} & way_covered[way];
    end
  end

  // Check the pages of the lines
  logic [UC_WAYS-1:0] page_match;
  logic lines_found;
  logic live_hit;

  assign lines_found = |one_line || (|first_tag && |second_tag);

  for (genvar way = 0; way < UC_WAYS; way++) begin : gen_page
    assign page_match[way] = rows[way].ppn == cmp_ppn_i;
  end

  assign live_hit = cmp_ok_i && lines_found && (tag_match & ~page_match) == '0;

  // Build the hit record
  uc_hit_t live_rec;

  always_comb begin
    live_rec = '0;
    if (live_hit) begin
      live_rec.hit = 1'b1;
      live_rec.carry_in = first_line.carry_in;
      live_rec.end_offset = first_line.end_offset;
      live_rec.covered = covered;
      live_rec.count = first_line.count;
      live_rec.pd_info = first_line.pd_info;
      live_rec.carry_out = first_line.carry_out;
      live_rec.uops[UC_LINE_UOPS-1:0] = first_line.uops;
      live_rec.uops[UC_BLOCK_UOPS-1:UC_LINE_UOPS] = second_line.uops;
    end
  end

  // Hold the result while the block stays in F2
  uc_hit_t held_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_rec_q <= '0;
    end else if (cmp_i) begin
      held_rec_q <= live_rec;
    end
  end

  assign rec_o = cmp_i ? live_rec : held_rec_q;
  assign hit_o = rec_o.hit;

  // Checks

  logic look_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= 1'b0;
    end else begin
      look_q <= lookup_i;
    end
  end

  `DIF_ASSERT_NEVER(LookupDuringFill_A, lookup_i && fill_go_o, clk_i, rst_ni)
  `DIF_ASSERT(CompareAfterLookup_A, cmp_i && cmp_ok_i |-> look_q, clk_i, rst_ni)

  // The way select ORs the rows of every tag match, so a set must never hold two first lines or
  // two second lines of one tag, whatever their page, carry-in or end, and whatever the compare.
  `DIF_ASSERT(FirstTagOneHot_A, cmp_i && look_q |-> $onehot0(tag_match & ~second_tag), clk_i,
              rst_ni)
  `DIF_ASSERT(SecondTagOneHot_A, cmp_i && look_q |-> $onehot0(second_tag), clk_i, rst_ni)
  `DIF_ASSERT(
      OnePagePerTag_A,
      cmp_i && cmp_ok_i |-> (tag_match & page_match) == '0 || (tag_match & ~page_match) == '0,
      clk_i, rst_ni)
  `DIF_ASSERT(SecondOfTwoLines_A, cmp_i && cmp_ok_i && |second_tag |-> one_line == '0, clk_i,
              rst_ni)
  `DIF_ASSERT(HitCountInRange_A, hit_o |-> rec_o.count <= UC_COUNT_W'(UC_BLOCK_UOPS), clk_i, rst_ni)
  `DIF_ASSERT(FenceClearsAll_A, fence_q |=> valid_q == '0, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(HitKnown_A, hit_o, clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(FillGoKnown_A, fill_go_o, clk_i, rst_ni)
  `DIF_ASSERT(LookupAddrKnown_A, lookup_i |-> !$isunknown(lookup_start_i), clk_i, rst_ni)

endmodule
