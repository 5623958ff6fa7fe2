// Bimodal table T0

`include "dif_assert.svh"

module dif_bimodal
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read in P1, counters in P2
    input  logic                   rd_en_i,
    input  logic    [T0_ROW_W-1:0] rd_row_i,
    output t0_row_t                rd_ctr_o,

    // Training write of the counters selected by the mask
    input logic                   wr_valid_i,
    input logic    [T0_ROW_W-1:0] wr_row_i,
    input logic    [   SLOTS-1:0] wr_mask_i,
    input t0_row_t                wr_ctr_i,

    // Reset sweep
    input logic                sweep_i,
    input logic [T0_ROW_W-1:0] sweep_row_i
);

  localparam logic [CTR_W-1:0] CtrReset = CTR_W'(1);

  logic                          wr_en;
  logic    [       T0_ROW_W-1:0] wr_addr;
  t0_row_t                       wr_data;
  logic    [$bits(t0_row_t)-1:0] wr_bits;

  // Expand the slot mask to counter bits
  always_comb begin
    wr_bits = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wr_bits[slot*CTR_W+:CTR_W] = {CTR_W{sweep_i || wr_mask_i[slot]}};
    end
  end

  // Share the write port with the sweep
  assign wr_en   = sweep_i || wr_valid_i;
  assign wr_addr = sweep_i ? sweep_row_i : wr_row_i;
  assign wr_data = sweep_i ? {SLOTS{CtrReset}} : wr_ctr_i;

  dif_ram_1r1w #(
      .DEPTH(T0_ROWS),
      .WIDTH($bits(t0_row_t))
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_row_i),
      .rd_data_o(rd_ctr_o),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_bits)
  );

  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && wr_valid_i, clk_i, rst_ni)
  `DIF_ASSERT(WriteMaskSet_A, wr_valid_i |-> wr_mask_i != '0, clk_i, rst_ni)

endmodule
