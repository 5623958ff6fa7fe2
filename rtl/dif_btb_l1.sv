// L1 BTB

`include "dif_assert.svh"

module dif_btb_l1
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read in P1, data in P2
    input  logic                    rd_en_i,
    input  logic     [L1_SET_W-1:0] rd_set_i,
    output l1_line_t [ L1_WAYS-1:0] rd_lines_o,
    output logic     [ L1_WAYS-1:0] rd_valid_o,

    // Training write, the way chosen here when not given
    input  logic                    wr_valid_i,
    input  logic     [L1_SET_W-1:0] wr_set_i,
    input  l1_line_t                wr_line_i,
    input  logic                    wr_way_known_i,
    input  logic     [L1_WAY_W-1:0] wr_way_i,
    output logic     [L1_WAY_W-1:0] wr_way_o,

    // Reset sweep
    input logic                sweep_i,
    input logic [L1_SET_W-1:0] sweep_set_i
);

  logic [L1_SETS-1:0][ L1_WAYS-1:0] valid_q;
  logic [L1_SETS-1:0][L1_WAY_W-1:0] victim_q;
  logic [L1_WAYS-1:0]               rd_valid_q;
  logic [L1_WAYS-1:0]               set_valid;
  logic                             use_victim;

  // Take the given way, else the lowest invalid, else round robin
  assign set_valid = valid_q[wr_set_i];

  always_comb begin
    wr_way_o   = victim_q[wr_set_i];
    use_victim = 1'b1;
    if (wr_way_known_i) begin
      wr_way_o   = wr_way_i;
      use_victim = 1'b0;
    end else begin
      for (int way = L1_WAYS - 1; way >= 0; way--) begin
        if (!set_valid[way]) begin
          wr_way_o   = L1_WAY_W'(way);
          use_victim = 1'b0;
        end
      end
    end
  end

  // Valid bits and replacement pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      victim_q   <= '0;
      rd_valid_q <= '0;
    end else begin
      if (wr_valid_i) begin
        valid_q[wr_set_i][wr_way_o] <= 1'b1;
        if (use_victim) begin
          victim_q[wr_set_i] <= victim_q[wr_set_i] + 1'b1;
        end
      end
      if (rd_en_i) begin
        rd_valid_q <= valid_q[rd_set_i];
      end
    end
  end

  assign rd_valid_o = rd_valid_q;

  // One RAM per way
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_way
    logic                    wr_en;
    logic     [L1_SET_W-1:0] wr_addr;
    l1_line_t                wr_data;

    assign wr_en   = sweep_i || (wr_valid_i && (wr_way_o == L1_WAY_W'(way)));
    assign wr_addr = sweep_i ? sweep_set_i : wr_set_i;
    assign wr_data = sweep_i ? '0 : wr_line_i;

    dif_ram_1r1w #(
        .DEPTH(L1_SETS),
        .WIDTH($bits(l1_line_t))
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_set_i),
        .rd_data_o(rd_lines_o[way]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i('1)
    );
  end

  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && wr_valid_i, clk_i, rst_ni)
  `DIF_ASSERT(ReadValidKnown_A, rd_en_i |-> !$isunknown(rd_set_i), clk_i, rst_ni)

endmodule
