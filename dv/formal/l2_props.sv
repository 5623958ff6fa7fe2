// L2 BTB port properties

`include "dif_assert.svh"

module l2_props (
    input logic clk_i,
    input logic rst_ni,

    input logic rd_en_i,
    input logic read,
    input logic rd_lost_o,
    input logic write_o,
    input logic sweep_i,
    input logic p2_hit_o
);

  longint unsigned lookups = 0;
  longint unsigned lost = 0;
  longint unsigned writes = 0;
  longint unsigned held = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rd_en_i) lookups <= lookups + 1;
      if (rd_en_i && rd_lost_o) lost <= lost + 1;
      if (write_o) writes <= writes + 1;
      if (rd_lost_o) held <= held + 1;
    end
  end

  // The single port takes a read or a write in a cycle, never both
  `DIF_ASSERT_NEVER(ReadWithWrite_A, read && (write_o || sweep_i || rd_lost_o), clk_i, rst_ni)
  `DIF_ASSERT(WriteHoldsPort_A, write_o |-> rd_lost_o, clk_i, rst_ni)
  `DIF_ASSERT(EnabledReadIssued_A, rd_en_i && !rd_lost_o && !sweep_i |-> read, clk_i, rst_ni)

  // An update reads, leaves the port free to compare, then writes if needed
  `DIF_ASSERT(CompareFree_A, rd_lost_o && !write_o |=> !rd_lost_o, clk_i, rst_ni)
  `DIF_ASSERT(WriteAfterRead_A, write_o |-> !$past(rd_lost_o) && $past(rd_lost_o && !write_o, 2),
              clk_i, rst_ni)

  // A block that lost its read gets no L2 result
  `DIF_ASSERT(LostReadNoHit_A, rd_lost_o || sweep_i |=> !p2_hit_o, clk_i, rst_ni)

  `DIF_COVER(LostLookup_C, rd_en_i && rd_lost_o, clk_i, rst_ni)

  final begin
    $display(
        "l2_props: %0d lookups, %0d lost in %0d cycles that updates held with %0d writes in %m",
        lookups, lost, held, writes);
  end

endmodule

`default_nettype none
bind dif_btb_l2 l2_props u_l2_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rd_en_i),
    .read     (read),
    .rd_lost_o(rd_lost_o),
    .write_o  (write_o),
    .sweep_i  (sweep_i),
    .p2_hit_o (p2_hit_o)
);
`default_nettype wire
