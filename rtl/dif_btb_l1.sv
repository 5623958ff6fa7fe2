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

  localparam int unsigned LineW = $bits(l1_line_t);
  localparam int unsigned Parts = 3;
  localparam int unsigned PartW = (LineW + Parts - 1) / Parts;

  logic [ L1_SETS-1:0][ L1_WAYS-1:0] valid_q;
  logic [ L1_SETS-1:0][L1_WAY_W-1:0] victim_q;
  logic [ L1_WAYS-1:0]               rd_valid_q;
  logic [ L1_WAYS-1:0]               set_valid;
  logic                              use_victim;
  logic [L1_SET_W-1:0]               sweep_set_q;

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

  // Register the sweep row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_set_q <= '0;
    end else begin
      sweep_set_q <= sweep_set_i;
    end
  end

  // Split each way into three RAMs
  // Give every RAM its own registered copy of the sweep, which keeps its write address and
  // lane write masks apart from those of the other RAMs. With one shared sweep select,
  // synthesis merged each lane mask into a single net to all 36 macros.
  for (genvar way = 0; way < L1_WAYS; way++) begin : gen_way
    logic [LineW-1:0] rd_bits;

    for (genvar part = 0; part < Parts; part++) begin : gen_part
      localparam int unsigned Low = part * PartW;
      localparam int unsigned Width = (LineW - Low < PartW) ? LineW - Low : PartW;

      (* keep *) logic sweep_q;

      logic                wr_en;
      logic [L1_SET_W-1:0] wr_addr;
      logic [   Width-1:0] wr_data;

      // Delay the sweep by one cycle
      // The L1 rows are swept in the first 256 of the 4,096 sweep cycles, so the late row
      // lands long before P1 reads the table.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sweep_q <= 1'b0;
        end else begin
          sweep_q <= sweep_i;
        end
      end

      assign wr_en   = sweep_q || (wr_valid_i && (wr_way_o == L1_WAY_W'(way)));
      assign wr_addr = sweep_q ? sweep_set_q : wr_set_i;
      assign wr_data = sweep_q ? '0 : wr_line_i[Low+:Width];

      dif_ram_1r1w #(
          .DEPTH(L1_SETS),
          .WIDTH(Width)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en_i),
          .rd_addr_i(rd_set_i),
          .rd_data_o(rd_bits[Low+:Width]),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data),
          .wr_mask_i('1)
      );

      `DIF_ASSERT_NEVER(LateSweepAndWrite_A, sweep_q && wr_valid_i, clk_i, rst_ni)
    end

    assign rd_lines_o[way] = rd_bits;
  end

  `DIF_ASSERT_NEVER(SweepAndWrite_A, sweep_i && wr_valid_i, clk_i, rst_ni)
  `DIF_ASSERT(ReadValidKnown_A, rd_en_i |-> !$isunknown(rd_set_i), clk_i, rst_ni)

endmodule
