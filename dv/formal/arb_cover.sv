// Arbitration source cover

`include "dif_assert.svh"

module arb_cover (
    input logic clk_i,
    input logic rst_ni,

    input logic backend_i,
    input logic predecode_i,
    input logic p2_i,
    input logic p3_i,
    input logic p4_i
);

  logic [2:0] sources;

  assign sources = 3'(backend_i) + 3'(predecode_i) + 3'(p2_i) + 3'(p3_i) + 3'(p4_i);

  // Count the cycles by number of requesting sources
  longint unsigned by_sources[6] = '{default: 0};

  always @(posedge clk_i) begin
    if (rst_ni && !$isunknown(sources)) begin
      by_sources[sources] <= by_sources[sources] + 1;
    end
  end

  `DIF_COVER(ArbThreeSources_C, sources >= 3'd3, clk_i, rst_ni)

  final begin
    $display("arb_cover: cycles with 0 to 5 sources requesting in %m: %0d %0d %0d %0d %0d %0d",
             by_sources[0], by_sources[1], by_sources[2], by_sources[3], by_sources[4],
             by_sources[5]);
    $display("cover: arb_three_sources %0d", by_sources[3] + by_sources[4] + by_sources[5]);
  end

endmodule

// Fail the build on a renamed signal, which would otherwise bind to an implicit net
`default_nettype none
bind dif_bpu arb_cover u_arb_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .backend_i  (backend_valid),
    .predecode_i(pd_valid),
    .p2_i       (override_q),
    .p3_i       (override3_q),
    .p4_i       (override4_q)
);
`default_nettype wire
