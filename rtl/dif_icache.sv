// Instruction cache arrays

`include "dif_assert.svh"

module dif_icache
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Demand lookup of a block's one or two lines, for the offered request or an F2 replay
    input  logic                lookup_i,
    input  logic                replay_i,
    input  logic [IC_SET_W-1:0] rd_set_i,
    input  logic                rd_odd_i,
    input  logic                rd_inner_i,
    input  logic [IC_SET_W-1:0] replay_set_i,
    input  logic                replay_odd_i,
    input  logic                replay_inner_i,
    output logic                need_tag_o,
    output logic [         1:0] need_bank_o,

    // Compare in the cycle after the lookup
    input  logic [ IC_TAG_W-1:0] ppn_lo_i,
    input  logic [ IC_TAG_W-1:0] ppn_hi_i,
    input  logic                 touch_lo_i,
    input  logic                 touch_hi_i,
    output logic                 hit_lo_o,
    output logic                 hit_hi_o,
    output logic [IC_HALF_W-1:0] half_a_o,
    output logic [IC_HALF_W-1:0] half_b_o,

    // Prefetch probe of one line's tags, compared in the next cycle
    input  logic                probe_i,
    input  logic [IC_SET_W-1:0] probe_set_i,
    input  logic [IC_TAG_W-1:0] probe_ppn_i,
    output logic                probe_hit_o,
    output logic                probe_clash_o,

    // Line install from the fill unit, one or both half lines a cycle
    input  logic [   IC_SET_W-1:0] victim_set_i,
    output logic [   IC_WAY_W-1:0] victim_way_o,
    input  logic [            1:0] wr_bank_i,
    input  logic [            1:0] wr_left_i,
    input  logic [  IC_LINE_W-1:0] wr_line_i,
    input  logic [   IC_WAY_W-1:0] wr_way_i,
    input  logic [2*IC_HALF_W-1:0] wr_data_i,

    // FENCE.I
    input logic fence_i
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BankSetW = IC_SET_W - 1;
  localparam int unsigned PlruW = IC_WAYS - 1;
  localparam int unsigned Sources = 2;
  localparam int unsigned Request = 0;
  localparam int unsigned Replay = 1;

  // Mark a way as most recently used
  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] tree, logic [IC_WAY_W-1:0] way);
    logic [PlruW-1:0] next;
    next = tree;
    next[0] = !way[2];
    next[1+way[2]] = !way[1];
    next[3+2*way[2]+way[1]] = !way[0];
    return next;
  endfunction

  // Follow the tree to the least recently used way
  function automatic logic [IC_WAY_W-1:0] plru_victim(logic [PlruW-1:0] tree);
    logic [IC_WAY_W-1:0] way;
    way[2] = tree[0];
    way[1] = tree[1+way[2]];
    way[0] = tree[3+2*way[2]+way[1]];
    return way;
  endfunction

  // Index of the first set bit
  function automatic logic [IC_WAY_W-1:0] first_way(logic [IC_WAYS-1:0] ways);
    logic [IC_WAY_W-1:0] way;
    way = '0;
    for (int index = IC_WAYS - 1; index >= 0; index--) begin
      if (ways[index]) begin
        way = IC_WAY_W'(index);
      end
    end
    return way;
  endfunction

  logic [IC_SETS-1:0][IC_WAYS-1:0] valid_q;
  logic [IC_SETS-1:0][PlruW-1:0] plru_q;

  logic [IC_SET_W-1:0] set_lo;
  logic [IC_SET_W-1:0] set_hi;
  logic rd_odd;
  logic [IC_SET_W-1:0] set_lo_q;
  logic [IC_SET_W-1:0] set_hi_q;
  logic odd_q;
  logic [IC_WAYS-1:0] valid_lo_q;
  logic [IC_WAYS-1:0] valid_hi_q;

  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_ram;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_HALF_W-1:0] data_rdata;

  logic [IC_SET_W-1:0] wr_set;
  logic [IC_TAG_W-1:0] wr_tag;
  logic [IC_WAY_W-1:0] wr_way;
  logic wr_first;
  logic wr_last;
  logic [BANKS-1:0] tag_write;

  assign wr_set   = wr_line_i[IC_SET_W-1:0];
  assign wr_tag   = wr_line_i[IC_SET_W+:IC_TAG_W];

  assign wr_way   = wr_way_i;

  // The tag and the cleared valid bit go with the first half line, the valid bit with the last
  assign wr_first = |wr_bank_i && wr_left_i == 2'b11;
  assign wr_last  = |wr_bank_i && (wr_left_i & ~wr_bank_i) == '0;

  // Rows held from earlier reads

  logic [BANKS-1:0] bank_held_q;
  logic [BANKS-1:0][IC_SET_W-1:0] bank_row_q;
  logic [BANKS-1:0] tag_held_q;
  logic [BANKS-1:0][BankSetW-1:0] tag_held_row_q;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_copy_q;
  logic copy_due_q;
  logic copy_sel_q;

  logic [Sources-1:0][IC_SET_W-1:0] source_set;
  logic [Sources-1:0] source_odd;
  logic [Sources-1:0] source_inner;
  logic [Sources-1:0][IC_SET_W-1:0] source_hi;
  logic [Sources-1:0][BANKS-1:0] source_data;
  logic [Sources-1:0][BANKS-1:0][IC_SET_W-1:0] source_row;
  logic [Sources-1:0] source_hi_held;
  logic [Sources-1:0] source_need_tag;
  logic [Sources-1:0][BANKS-1:0] source_need_bank;

  logic [BANKS-1:0] need_data;
  logic [BANKS-1:0][IC_SET_W-1:0] data_row;
  logic hi_held;
  logic demand_tag;
  logic [BANKS-1:0] bank_read;

  assign source_set[Request] = rd_set_i;
  assign source_odd[Request] = rd_odd_i;
  assign source_inner[Request] = rd_inner_i;
  assign source_set[Replay] = replay_set_i;
  assign source_odd[Replay] = replay_odd_i;
  assign source_inner[Replay] = replay_inner_i;

  // Check the rows of both lookups against the held rows
  for (genvar source = 0; source < Sources; source++) begin : gen_source
    logic [IC_SET_W-1:0] set_first;
    logic [IC_SET_W-1:0] set_next;
    logic second;
    logic lo_held;

    assign set_first = source_set[source];
    assign set_next = set_first + 1'b1;
    assign source_hi[source] = set_next;

    assign second = source_odd[source] && source_inner[source];
    assign source_data[source][0] = !source_odd[source] || source_inner[source];
    assign source_data[source][1] = source_odd[source] || source_inner[source];
    assign source_row[source][0] = source_odd[source] ? set_next : set_first;
    assign source_row[source][1] = set_first;

    assign lo_held = tag_held_q[set_first[0]] &&
        tag_held_row_q[set_first[0]] == set_first[IC_SET_W-1:1];
    assign source_hi_held[source] = tag_held_q[set_next[0]] &&
        tag_held_row_q[set_next[0]] == set_next[IC_SET_W-1:1];
    assign source_need_tag[source] = !lo_held || (second && !source_hi_held[source]);

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_need
      assign source_need_bank[source][bank] = source_data[source][bank] &&
          !(bank_held_q[bank] && bank_row_q[bank] == source_row[source][bank]);
    end
  end

  // Pick the lookup of this cycle. The replay grant arrives late, after the forced installs and
  // probes, so it selects between finished checks.
  assign set_lo = source_set[replay_i];
  assign set_hi = source_hi[replay_i];
  assign rd_odd = source_odd[replay_i];
  assign need_data = source_data[replay_i];
  assign data_row = source_row[replay_i];
  assign hi_held = source_hi_held[replay_i];
  assign need_tag_o = source_need_tag[replay_i];
  assign need_bank_o = source_need_bank[replay_i];

  assign demand_tag = lookup_i && need_tag_o;
  assign bank_read = {BANKS{lookup_i}} & need_bank_o;

  // Choose the way a new line will replace
  assign victim_way_o = (&valid_q[victim_set_i]) ? plru_victim(
      plru_q[victim_set_i]
  ) : first_way(
      ~valid_q[victim_set_i]
  );

  logic [IC_SET_W-1:0] tag_set;

  // A probe reads the tags only in a cycle whose lookup leaves them free
  assign tag_set = demand_tag ? set_lo : probe_set_i;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic [BankSetW-1:0] tag_rd_addr;
    logic [IC_WAYS-1:0][IC_TAG_W-1:0] tag_mask;

    // Tags by set parity, data by half-line parity. An odd set's next line is in the next row
    // of bank 0.
    assign tag_rd_addr = tag_set[IC_SET_W-1:1] + BankSetW'(bank == 0 && tag_set[0]);

    // Write the installed way's tag only
    assign tag_write[bank] = wr_first && wr_set[0] == 1'(bank);

    for (genvar way = 0; way < IC_WAYS; way++) begin : gen_tag_mask
      assign tag_mask[way] = {IC_TAG_W{wr_way == IC_WAY_W'(way)}};
    end

    dif_ram_1r1w #(
        .DEPTH(IC_SETS / BANKS),
        .WIDTH(IC_WAYS * IC_TAG_W)
    ) u_tag (
        .clk_i    (clk_i),
        .rd_en_i  (demand_tag || probe_i),
        .rd_addr_i(tag_rd_addr),
        .rd_data_o(tag_ram[bank]),
        .wr_en_i  (tag_write[bank]),
        .wr_addr_i(wr_set[IC_SET_W-1:1]),
        .wr_data_i({IC_WAYS{wr_tag}}),
        .wr_mask_i(tag_mask)
    );

    for (genvar way = 0; way < IC_WAYS; way++) begin : gen_way
      logic data_write;

      assign data_write = wr_bank_i[bank] && wr_way == IC_WAY_W'(way);

      dif_ram_1rw #(
          .DEPTH(IC_SETS),
          .WIDTH(IC_HALF_W)
      ) u_data (
          .clk_i  (clk_i),
          .en_i   (bank_read[bank] || data_write),
          .we_i   (data_write),
          .addr_i (wr_bank_i[bank] ? wr_set : data_row[bank]),
          .wdata_i(wr_data_i[bank*IC_HALF_W+:IC_HALF_W]),
          .rdata_o(data_rdata[bank][way])
      );
    end
  end

  // Track the held rows
  // A tag read lands in the copy one cycle later, so its rows count as held from the read on
  // and the lookup of the next cycle compares against the copy that lands with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_held_q <= '0;
      bank_row_q <= '0;
      tag_held_q <= '0;
      tag_held_row_q <= '0;
      copy_due_q <= 1'b0;
      copy_sel_q <= 1'b0;
    end else begin
      copy_due_q <= demand_tag;
      if (lookup_i) begin
        copy_sel_q <= !need_tag_o;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        logic [BankSetW-1:0] row;
        row = (set_lo[0] == 1'(bank)) ? set_lo[IC_SET_W-1:1] : set_hi[IC_SET_W-1:1];
        if (fence_i) begin
          bank_held_q[bank] <= 1'b0;
          tag_held_q[bank]  <= 1'b0;
        end else begin
          if (bank_read[bank]) begin
            bank_held_q[bank] <= 1'b1;
            bank_row_q[bank]  <= data_row[bank];
          end else if (wr_bank_i[bank] && bank_row_q[bank] == wr_set) begin
            bank_held_q[bank] <= 1'b0;
          end
          if (demand_tag) begin
            tag_held_q[bank] <= !(tag_write[bank] && wr_set[IC_SET_W-1:1] == row);
            tag_held_row_q[bank] <= row;
          end else if (tag_write[bank] && wr_set[IC_SET_W-1:1] == tag_held_row_q[bank]) begin
            tag_held_q[bank] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_due_q) begin
      tag_copy_q <= tag_ram;
    end
  end

  // Snapshot the valid bits with the lookup
  // The next line's bits are cleared when its tags were neither read nor held, because the
  // copy then shows another row of that bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_lo_q <= '0;
      set_hi_q <= '0;
      odd_q <= 1'b0;
      valid_lo_q <= '0;
      valid_hi_q <= '0;
    end else if (lookup_i) begin
      set_lo_q <= set_lo;
      set_hi_q <= set_hi;
      odd_q <= rd_odd;
      valid_lo_q <= fence_i ? '0 : valid_q[set_lo];
      valid_hi_q <= (fence_i || !(need_tag_o || hi_held)) ? '0 : valid_q[set_hi];
    end
  end

  logic [IC_WAYS-1:0] match_lo;
  logic [IC_WAYS-1:0] match_hi;
  logic [IC_WAYS-1:0] way_b;

  // Compare the tags of both lines
  // The RAM rows and the held copy are compared side by side and the register picks the result,
  // which keeps the select's fan-out off the path from the macros.
  for (genvar way = 0; way < IC_WAYS; way++) begin : gen_match
    logic ram_lo;
    logic ram_hi;
    logic copy_lo;
    logic copy_hi;

    assign ram_lo = tag_ram[set_lo_q[0]][way] == ppn_lo_i;
    assign ram_hi = tag_ram[!set_lo_q[0]][way] == ppn_hi_i;
    assign copy_lo = tag_copy_q[set_lo_q[0]][way] == ppn_lo_i;
    assign copy_hi = tag_copy_q[!set_lo_q[0]][way] == ppn_hi_i;
    assign match_lo[way] = valid_lo_q[way] && (copy_sel_q ? copy_lo : ram_lo);
    assign match_hi[way] = valid_hi_q[way] && (copy_sel_q ? copy_hi : ram_hi);
  end

  assign hit_lo_o = |match_lo;
  assign hit_hi_o = |match_hi;
  assign way_b = odd_q ? match_hi : match_lo;

  // Select the two half lines
  always_comb begin
    half_a_o = '0;
    half_b_o = '0;
    for (int unsigned way = 0; way < IC_WAYS; way++) begin
      if (match_lo[way]) begin
        half_a_o = half_a_o | data_rdata[odd_q][way];
      end
      if (way_b[way]) begin
        half_b_o = half_b_o | data_rdata[!odd_q][way];
      end
    end
  end

  // Compare the probed line with a sample of its own
  logic probe_q;
  logic probe_bank_q;
  logic [IC_WAYS-1:0] probe_valid_q;
  logic [IC_WAYS-1:0] probe_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= 1'b0;
      probe_bank_q <= 1'b0;
      probe_valid_q <= '0;
    end else begin
      probe_q <= probe_i;
      if (probe_i) begin
        probe_bank_q  <= probe_set_i[0];
        probe_valid_q <= fence_i ? '0 : valid_q[probe_set_i];
      end
    end
  end

  for (genvar way = 0; way < IC_WAYS; way++) begin : gen_probe_match
    assign probe_match[way] = probe_valid_q[way] && tag_ram[probe_bank_q][way] == probe_ppn_i;
  end

  assign probe_hit_o   = |probe_match;

  // Hold a probe of the set being installed
  // A probe that read the tag row in the cycle of the last half line would compare the old row
  // after the fill buffer has left Full, and fetch the line a second time.
  assign probe_clash_o = wr_left_i != '0 && probe_set_i == wr_set;

  // Update valid bits and replacement state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      for (int unsigned set = 0; set < IC_SETS; set++) begin
        logic [PlruW-1:0] tree;
        tree = plru_q[set];
        if (touch_lo_i && hit_lo_o && set_lo_q == IC_SET_W'(set)) begin
          tree = plru_touch(tree, first_way(match_lo));
        end
        if (touch_hi_i && hit_hi_o && set_hi_q == IC_SET_W'(set)) begin
          tree = plru_touch(tree, first_way(match_hi));
        end
        if (wr_last && wr_set == IC_SET_W'(set)) begin
          tree = plru_touch(tree, wr_way);
        end
        plru_q[set] <= tree;
      end
      if (fence_i) begin
        valid_q <= '0;
      end else if (wr_last) begin
        valid_q[wr_set][wr_way] <= 1'b1;
      end else if (wr_first) begin
        valid_q[wr_set][wr_way] <= 1'b0;
      end
    end
  end

  // One use of each data bank per cycle, and of the tag read port
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_check
    `DIF_ASSERT_NEVER(BankReadAndWrite_A, bank_read[bank] && wr_bank_i[bank], clk_i, rst_ni)
  end
  `DIF_ASSERT_NEVER(ProbeWithTagRead_A, probe_i && demand_tag, clk_i, rst_ni)
  `DIF_ASSERT(WriteWhatIsLeft_A, (wr_bank_i & ~wr_left_i) == '0, clk_i, rst_ni)
  `DIF_ASSERT(ProbeHitOneHot_A, probe_q |-> $onehot0(probe_match), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Check the rows that a lookup compares against a copy of the arrays. The expected rows are
  // taken in the lookup cycle, before that cycle's writes land.
  logic [IC_SETS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] model_tag_q;
  logic [BANKS-1:0][IC_SETS-1:0][IC_WAYS-1:0][IC_HALF_W-1:0] model_data_q;
  logic [IC_SETS-1:0][IC_WAYS-1:0] model_tag_known_q;
  logic [BANKS-1:0][IC_SETS-1:0][IC_WAYS-1:0] model_data_known_q;
  logic [IC_WAYS-1:0][IC_TAG_W-1:0] expect_lo_q;
  logic [IC_WAYS-1:0][IC_TAG_W-1:0] expect_hi_q;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_HALF_W-1:0] expect_data_q;
  logic [IC_WAYS-1:0] expect_lo_known_q;
  logic [IC_WAYS-1:0] expect_hi_known_q;
  logic [BANKS-1:0][IC_WAYS-1:0] expect_data_known_q;
  logic lookup_q;
  logic expect_hi_used_q;
  logic [BANKS-1:0] expect_bank_q;
  logic rows_match;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata;

  // Rows that the compare sees
  assign tag_rdata = copy_sel_q ? tag_copy_q : tag_ram;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_tag_known_q <= '0;
      model_data_known_q <= '0;
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup_i;
      if (lookup_i) begin
        expect_lo_q <= model_tag_q[set_lo];
        expect_hi_q <= model_tag_q[set_hi];
        expect_lo_known_q <= model_tag_known_q[set_lo];
        expect_hi_known_q <= model_tag_known_q[set_hi];
        expect_hi_used_q <= need_tag_o || hi_held;
        expect_bank_q <= need_data;
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          expect_data_q[bank] <= model_data_q[bank][data_row[bank]];
          expect_data_known_q[bank] <= model_data_known_q[bank][data_row[bank]];
        end
      end
      if (wr_first) begin
        model_tag_q[wr_set][wr_way] <= wr_tag;
        model_tag_known_q[wr_set][wr_way] <= 1'b1;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (wr_bank_i[bank]) begin
          model_data_q[bank][wr_set][wr_way] <= wr_data_i[bank*IC_HALF_W+:IC_HALF_W];
          model_data_known_q[bank][wr_set][wr_way] <= 1'b1;
        end
      end
    end
  end

  // Compare only the ways that were ever written, as the arrays start unknown
  always_comb begin
    rows_match = 1'b1;
    for (int unsigned way = 0; way < IC_WAYS; way++) begin
      if (expect_lo_known_q[way] && tag_rdata[set_lo_q[0]][way] !== expect_lo_q[way]) begin
        rows_match = 1'b0;
      end
      if (expect_hi_used_q && expect_hi_known_q[way] &&
          tag_rdata[!set_lo_q[0]][way] !== expect_hi_q[way]) begin
        rows_match = 1'b0;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (expect_bank_q[bank] && expect_data_known_q[bank][way] &&
            data_rdata[bank][way] !== expect_data_q[bank][way]) begin
          rows_match = 1'b0;
        end
      end
    end
  end

  // The compare outputs have a meaning only in the cycle after a lookup
  `DIF_ASSERT(LookupRowsMatch_A, lookup_q |-> rows_match, clk_i, rst_ni)
  `DIF_ASSERT(HitLoOneHot_A, lookup_q |-> $onehot0(match_lo), clk_i, rst_ni)
  `DIF_ASSERT(HitHiOneHot_A, lookup_q |-> $onehot0(match_hi), clk_i, rst_ni)
`endif

endmodule
