// L0 BTB

`include "dif_assert.svh"

module dif_l0_btb
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in P1, bit 0 of the even start is not in the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [VADDR_W-1:0] lookup_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    lookup_hit_o,
    output l0_entry_t               lookup_entry_o,

    // Training write
    input logic      wr_valid_i,
    input l0_entry_t wr_entry_i
);

  logic      [L0_ENTRIES-1:0] valid_q;
  l0_entry_t [L0_ENTRIES-1:0] entry_q;
  logic      [  L0_IDX_W-1:0] victim_q;

  logic      [L0_ENTRIES-1:0] lookup_match;
  logic      [L0_ENTRIES-1:0] wr_match;
  logic      [  L0_IDX_W-1:0] wr_idx;
  logic                       wr_found;
  logic                       wr_use_victim;

  // Compare every tag
  for (genvar entry = 0; entry < L0_ENTRIES; entry++) begin : gen_match
    assign lookup_match[entry] = valid_q[entry] &&
                                 (entry_q[entry].tag == lookup_start_i[VADDR_W-1:1]);
    assign wr_match[entry] = valid_q[entry] && (entry_q[entry].tag == wr_entry_i.tag);
  end

  // Select the hitting entry
  always_comb begin
    lookup_entry_o = '0;
    for (int unsigned entry = 0; entry < L0_ENTRIES; entry++) begin
      lookup_entry_o |= {$bits(l0_entry_t) {lookup_match[entry]}} & entry_q[entry];
    end
  end

  assign lookup_hit_o = |lookup_match;

  // Pick the entry with the same tag, else the lowest invalid, else round robin
  always_comb begin
    wr_found      = 1'b0;
    wr_idx        = victim_q;
    wr_use_victim = 1'b0;
    for (int entry = L0_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        wr_found = 1'b1;
        wr_idx   = L0_IDX_W'(entry);
      end
    end
    for (int entry = L0_ENTRIES - 1; entry >= 0; entry--) begin
      if (wr_match[entry]) begin
        wr_found = 1'b1;
        wr_idx   = L0_IDX_W'(entry);
      end
    end
    if (!wr_found) begin
      wr_use_victim = 1'b1;
    end
  end

  // Write the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (wr_valid_i) begin
      valid_q[wr_idx] <= 1'b1;
      if (wr_use_victim) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      entry_q[wr_idx] <= wr_entry_i;
    end
  end

  `DIF_ASSERT(LookupOneHit_A, $onehot0(lookup_match), clk_i, rst_ni)
  `DIF_ASSERT(WriteOneMatch_A, wr_valid_i |-> $onehot0(wr_match), clk_i, rst_ni)
  `DIF_ASSERT(HitKnown_A, !$isunknown(lookup_hit_o), clk_i, rst_ni)

endmodule
