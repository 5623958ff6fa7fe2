// Fetch address generation

`include "dif_assert.svh"

module dif_fag
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next address sources, of which the winner's block is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input win_t               win_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               override_i,
    input logic [VADDR_W-1:0] override_target_i,
    input logic               p2_override_i,
    input logic [VADDR_W-1:0] p2_target_i,
    input logic               fire_i,
    input logic [VADDR_W-1:0] pred_target_i,

    // Start of the block in P1
    output logic [   VADDR_W-1:0] start_o,
    output logic [VADDR_HI_W-1:0] start_hi_o,
    output logic                  restart_o,
    output logic                  use_reset_vector_o
);

  logic [   VADDR_W-1:0] start_q;
  logic [VADDR_HI_W-1:0] start_hi_q;
  logic                  restart_q;
  logic                  use_reset_vector_q;
  logic                  redirect;
  logic                  p2_take;
  logic [   VADDR_W-1:0] start_d;
  logic [VADDR_HI_W-1:0] start_hi_d;
  logic                  restart_d;
  logic                  use_reset_vector_d;

  // An override that wins has already moved P1 to its target in the cycle
  // before, so only the other winners load an address here.
  assign redirect = win_i.valid && (win_i.src != RSRC_P2) && (win_i.src != RSRC_P3) &&
                    (win_i.src != RSRC_P4);

  // Select the next start. The P3 and P4 overrides come late in the cycle
  // and drive only this register.
  always_comb begin
    start_d            = start_q;
    start_hi_d         = start_hi_q;
    restart_d          = restart_q;
    use_reset_vector_d = use_reset_vector_q;
    if (redirect) begin
      start_d            = win_i.target;
      start_hi_d         = win_i.target_hi;
      restart_d          = 1'b1;
      use_reset_vector_d = 1'b0;
    end else if (override_i) begin
      start_d    = override_target_i;
      start_hi_d = {VADDR_HI_W{override_target_i[VADDR_W-1]}};
      restart_d  = 1'b1;
    end else if (fire_i) begin
      start_d   = pred_target_i;
      restart_d = 1'b0;
    end
  end

  // Take a P2 override in the last select, because its target and its
  // decision follow the L1 BTB read. An older override or a redirect wins.
  assign p2_take = p2_override_i && !override_i && !redirect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q            <= '0;
      start_hi_q         <= '0;
      restart_q          <= 1'b1;
      use_reset_vector_q <= 1'b1;
    end else if (p2_take) begin
      start_q    <= p2_target_i;
      start_hi_q <= {VADDR_HI_W{p2_target_i[VADDR_W-1]}};
      restart_q  <= 1'b1;
    end else begin
      start_q            <= start_d;
      start_hi_q         <= start_hi_d;
      restart_q          <= restart_d;
      use_reset_vector_q <= use_reset_vector_d;
    end
  end

  // Only the first block after a restart carries its own upper bits.
  assign start_o            = start_q;
  assign start_hi_o         = restart_q ? start_hi_q : {VADDR_HI_W{start_q[VADDR_W-1]}};
  assign restart_o          = restart_q;
  assign use_reset_vector_o = use_reset_vector_q;

  `DIF_ASSERT_NEVER(FireOnRedirect_A, fire_i && redirect, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(OverrideOnRedirect_A, (override_i || p2_override_i) && redirect, clk_i, rst_ni)
  `DIF_ASSERT(OverrideOnOwnP2_A,
              override_i && win_i.valid |-> win_i.src == RSRC_P2 || win_i.src == RSRC_P3, clk_i,
              rst_ni)
  `DIF_ASSERT_NEVER(P2OverrideOnWin_A, p2_override_i && win_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(StartEven_A, !start_q[0] || !restart_q, clk_i, rst_ni)

endmodule
