// Statistical corrector tables

`include "dif_assert.svh"

module dif_sc
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // P1 lookup
    input logic rd_en_i,
    // The rows use bits 18 to 1 of the start and the row folds of the first
    // three lengths only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VADDR_W-1:0] rd_start_i,
    input hist_ckpt_t rd_hist_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // P2 result
    output sc_part_t p2_part_o,
    output sc_meta_t p2_meta_o,

    // Training writes
    input sc_write_t [SC_TABLES-1:0] wr_i,

    // Reset sweep
    input logic                sweep_i,
    input logic [SC_ROW_W-1:0] sweep_row_i
);

  localparam int unsigned RowBits = $bits(sc_row_t);

  logic    [SC_TABLES-1:0][SC_ROW_W-1:0] rd_row;
  logic    [SC_TABLES-1:0][SC_ROW_W-1:0] p2_row_q;
  sc_row_t [SC_TABLES-1:0]               p2_ctr;
  logic    [SC_TABLES-1:0]               write_valid;

  // Hash the rows
  assign rd_row[0] = rd_start_i[SC_ROW_W:1] ^ rd_start_i[2*SC_ROW_W:SC_ROW_W+1];

  for (genvar k = 1; k < SC_TABLES; k++) begin : gen_row
    assign rd_row[k] = rd_row[0] ^ rd_hist_i.folds[k-1].index_small;
  end

  // Tables
  for (genvar k = 0; k < SC_TABLES; k++) begin : gen_table
    sc_row_t wr_data;
    sc_row_t wr_mask;

    // Build the bank write
    always_comb begin
      wr_data = wr_i[k].data;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        wr_mask[slot] = {SC_CTR_W{wr_i[k].we[slot]}};
      end
      if (sweep_i) begin
        wr_data = '0;
        wr_mask = '1;
      end
    end

    dif_ram_1r1w #(
        .DEPTH(SC_ROWS),
        .WIDTH(RowBits)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_row[k]),
        .rd_data_o(p2_ctr[k]),
        .wr_en_i  (sweep_i || wr_i[k].valid),
        .wr_addr_i(sweep_i ? sweep_row_i : wr_i[k].row),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );

    assign write_valid[k] = wr_i[k].valid;

    `DIF_ASSERT(WrRowKnown_A, wr_i[k].valid |-> !$isunknown({wr_i[k].row, wr_i[k].we}), clk_i,
                rst_ni)
    `DIF_ASSERT(WrBankEnabled_A, wr_i[k].valid |-> wr_i[k].we != '0, clk_i, rst_ni)
  end

  // Keep the rows of the last read
  // The RAMs hold their last word over cycles without a read, so the rows that
  // go with it are held too.
  logic p2_read_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      p2_row_q <= rd_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_read_q <= 1'b0;
    end else begin
      p2_read_q <= rd_en_i;
    end
  end

  // Sum each bank
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_part
    assign p2_part_o[slot] = sc_part(p2_ctr, slot);
  end

  assign p2_meta_o.row = p2_row_q;
  assign p2_meta_o.ctr = p2_ctr;

  // Interface checks
  `DIF_ASSERT_KNOWN(RdEnKnown_A, rd_en_i, clk_i, rst_ni)
  `DIF_ASSERT(RdRowKnown_A, rd_en_i |-> !$isunknown(rd_row), clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(SweepKnown_A, sweep_i, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && (write_valid != '0), clk_i, rst_ni)
  `DIF_ASSERT(P2Known_A, p2_read_q |-> !$isunknown({p2_part_o, p2_meta_o}), clk_i, rst_ni)

  // Bank writes
  `DIF_COVER(sc_write_both_banks, wr_i[0].valid && (wr_i[0].we == '1), clk_i, rst_ni)
  `DIF_COVER(sc_read_meets_write, rd_en_i && wr_i[0].valid && (wr_i[0].row == rd_row[0]), clk_i,
             rst_ni)

endmodule
