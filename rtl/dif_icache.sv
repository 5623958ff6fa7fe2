// Instruction cache arrays

`include "dif_assert.svh"

module dif_icache
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read of a block's one or two lines
    input logic                rd_tag_i,
    input logic                rd_data_i,
    input logic [IC_SET_W-1:0] rd_set_i,
    input logic                rd_odd_i,

    // Compare in the cycle after the read
    input  logic [ IC_TAG_W-1:0] ppn_lo_i,
    input  logic [ IC_TAG_W-1:0] ppn_hi_i,
    input  logic                 touch_lo_i,
    input  logic                 touch_hi_i,
    output logic                 hit_lo_o,
    output logic                 hit_hi_o,
    output logic [IC_HALF_W-1:0] half_a_o,
    output logic [IC_HALF_W-1:0] half_b_o,

    // Line install from the fill unit
    input  logic [   IC_SET_W-1:0] victim_set_i,
    output logic [   IC_WAY_W-1:0] victim_way_o,
    input  logic                   wr_en_i,
    input  logic [  IC_LINE_W-1:0] wr_line_i,
    input  logic [   IC_WAY_W-1:0] wr_way_i,
    input  logic [2*IC_HALF_W-1:0] wr_data_i,

    // FENCE.I
    input logic fence_i
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BankSetW = IC_SET_W - 1;
  localparam int unsigned PlruW = IC_WAYS - 1;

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
  logic [IC_SET_W-1:0] set_lo_q;
  logic [IC_SET_W-1:0] set_hi_q;
  logic odd_q;
  logic [IC_WAYS-1:0] valid_lo_q;
  logic [IC_WAYS-1:0] valid_hi_q;

  logic [BANKS-1:0][IC_WAYS-1:0][IC_TAG_W-1:0] tag_rdata;
  logic [BANKS-1:0][IC_WAYS-1:0][IC_HALF_W-1:0] data_rdata;

  logic [IC_SET_W-1:0] wr_set;
  logic [IC_TAG_W-1:0] wr_tag;
  logic [IC_WAY_W-1:0] wr_way;

  // Address the line of the block start and the next one
  assign set_lo = rd_set_i;
  assign set_hi = rd_set_i + 1'b1;
  assign wr_set = wr_line_i[IC_SET_W-1:0];
  assign wr_tag = wr_line_i[IC_SET_W+:IC_TAG_W];

  assign wr_way = wr_way_i;

  // Choose the way a new line will replace
  assign victim_way_o = (&valid_q[victim_set_i]) ? plru_victim(
      plru_q[victim_set_i]
  ) : first_way(
      ~valid_q[victim_set_i]
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic [BankSetW-1:0] tag_rd_addr;
    logic tag_write;
    logic [IC_WAYS-1:0][IC_TAG_W-1:0] tag_mask;
    logic [IC_SET_W-1:0] data_set;

    // Tags by set parity, data by half-line parity
    assign tag_rd_addr = (set_lo[0] == 1'(bank)) ? set_lo[IC_SET_W-1:1] : set_hi[IC_SET_W-1:1];
    assign data_set = wr_en_i ? wr_set : (rd_odd_i && bank == 0) ? set_hi : set_lo;

    // Write the installed way's tag only
    assign tag_write = wr_en_i && wr_set[0] == 1'(bank);

    for (genvar way = 0; way < IC_WAYS; way++) begin : gen_tag_mask
      assign tag_mask[way] = {IC_TAG_W{wr_way == IC_WAY_W'(way)}};
    end

    dif_ram_1r1w #(
        .DEPTH(IC_SETS / BANKS),
        .WIDTH(IC_WAYS * IC_TAG_W)
    ) u_tag (
        .clk_i    (clk_i),
        .rd_en_i  (rd_tag_i),
        .rd_addr_i(tag_rd_addr),
        .rd_data_o(tag_rdata[bank]),
        .wr_en_i  (tag_write),
        .wr_addr_i(wr_set[IC_SET_W-1:1]),
        .wr_data_i({IC_WAYS{wr_tag}}),
        .wr_mask_i(tag_mask)
    );

    for (genvar way = 0; way < IC_WAYS; way++) begin : gen_way
      logic data_write;

      assign data_write = wr_en_i && wr_way == IC_WAY_W'(way);

      dif_ram_1rw #(
          .DEPTH(IC_SETS),
          .WIDTH(IC_HALF_W)
      ) u_data (
          .clk_i  (clk_i),
          .en_i   (rd_data_i || data_write),
          .we_i   (data_write),
          .addr_i (data_set),
          .wdata_i(wr_data_i[bank*IC_HALF_W+:IC_HALF_W]),
          .rdata_o(data_rdata[bank][way])
      );
    end
  end

  // Snapshot the valid bits with the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_lo_q <= '0;
      set_hi_q <= '0;
      odd_q <= 1'b0;
      valid_lo_q <= '0;
      valid_hi_q <= '0;
    end else if (rd_tag_i) begin
      set_lo_q <= set_lo;
      set_hi_q <= set_hi;
      odd_q <= rd_odd_i;
      valid_lo_q <= fence_i ? '0 : valid_q[set_lo];
      valid_hi_q <= fence_i ? '0 : valid_q[set_hi];
    end
  end

  logic [IC_WAYS-1:0] match_lo;
  logic [IC_WAYS-1:0] match_hi;
  logic [IC_WAYS-1:0] way_b;

  // Compare the tags of both lines
  for (genvar way = 0; way < IC_WAYS; way++) begin : gen_match
    assign match_lo[way] = valid_lo_q[way] && tag_rdata[set_lo_q[0]][way] == ppn_lo_i;
    assign match_hi[way] = valid_hi_q[way] && tag_rdata[!set_lo_q[0]][way] == ppn_hi_i;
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
        if (wr_en_i && wr_set == IC_SET_W'(set)) begin
          tree = plru_touch(tree, wr_way);
        end
        plru_q[set] <= tree;
      end
      if (fence_i) begin
        valid_q <= '0;
      end else if (wr_en_i) begin
        valid_q[wr_set][wr_way] <= 1'b1;
      end
    end
  end

  // One use of the arrays per cycle
  `DIF_ASSERT_NEVER(ReadAndWrite_A, wr_en_i && (rd_tag_i || rd_data_i), clk_i, rst_ni)
  `DIF_ASSERT(DataReadWithTags_A, rd_data_i |-> rd_tag_i, clk_i, rst_ni)
  `DIF_ASSERT(HitLoOneHot_A, $onehot0(match_lo), clk_i, rst_ni)
  `DIF_ASSERT(HitHiOneHot_A, $onehot0(match_hi), clk_i, rst_ni)

endmodule
