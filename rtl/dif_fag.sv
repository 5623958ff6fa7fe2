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
    input logic [   XLEN-1:0] win_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               override_i,
    input logic               override_p4_i,
    input logic [VADDR_W-1:0] override_target_i,
    input logic               p2_override_i,
    input logic [VADDR_W-1:0] p2_target_i,
    input logic               fire_i,
    input logic [VADDR_W-1:0] pred_target_i,

    // Full starts of the blocks in P2, P3 and P4
    input logic [XLEN-1:0] p2_base_i,
    input logic [XLEN-1:0] p3_base_i,
    input logic [XLEN-1:0] p4_base_i,

    // Start of the block in P1
    output logic [   VADDR_W-1:0] start_o,
    output logic [VADDR_HI_W-1:0] start_hi_o,
    output logic                  restart_o,
    output logic                  use_reset_vector_o
);

  // Form bits 63 to 48 of the address with the given bits 47 to 0 that lies
  // nearest to base. Only a start in the other half of the 48-bit space can
  // move them, by one.
  function automatic logic [VADDR_HI_W-1:0] near_hi(logic [XLEN-1:0] base,
                                                    logic [VADDR_W-1:0] start);
    logic below;
    logic base_top;
    logic start_top;
    below     = start[VADDR_W-2:0] < base[VADDR_W-2:0];
    base_top  = base[VADDR_W-1];
    start_top = start[VADDR_W-1];
    if (base_top && !start_top && below) begin
      return base[XLEN-1:VADDR_W] + 1'b1;
    end
    if (!base_top && start_top && !below) begin
      return base[XLEN-1:VADDR_W] - 1'b1;
    end
    return base[XLEN-1:VADDR_W];
  endfunction

  logic      [VADDR_W-1:0] start_q;
  logic      [   XLEN-1:0] base_q;
  base_src_e               base_src_q;
  logic      [   XLEN-1:0] p2_base_q;
  logic      [   XLEN-1:0] p3_base_q;
  logic      [   XLEN-1:0] p4_base_q;
  logic                    restart_q;
  logic                    use_reset_vector_q;
  logic                    redirect;
  logic                    p2_take;
  logic      [VADDR_W-1:0] start_d;
  logic      [   XLEN-1:0] base_d;
  base_src_e               base_src_d;
  logic                    restart_d;
  logic                    use_reset_vector_d;
  logic      [   XLEN-1:0] p1_base;
  logic      [VADDR_W-1:0] step;

  // An override that wins has already moved P1 to its target in the cycle
  // before, so only the other winners load an address here.
  assign redirect = win_i.valid && (win_i.src != RSRC_P2) && (win_i.src != RSRC_P3) &&
                    (win_i.src != RSRC_P4);

  // Select the next start. The P3 and P4 overrides come late in the cycle
  // and drive only this register.
  always_comb begin
    start_d            = start_q;
    restart_d          = restart_q;
    use_reset_vector_d = use_reset_vector_q;
    if (redirect) begin
      start_d            = win_i.target;
      restart_d          = 1'b1;
      use_reset_vector_d = 1'b0;
    end else if (override_i) begin
      start_d   = override_target_i;
      restart_d = 1'b1;
    end else if (fire_i) begin
      start_d   = pred_target_i;
      restart_d = 1'b0;
    end
  end

  // Take a P2 override in the last select, because its target and its
  // decision follow the L1 BTB read. An older override or a redirect wins.
  assign p2_take = p2_override_i && !override_i && !redirect;

  // Name the block that the next start follows. A start that stays in P1
  // follows itself, so the base does not wait for fire_i. An override's block
  // has left its stage by the next cycle, so every stage's start is kept one
  // cycle and a late override only sets the source.
  always_comb begin
    base_d     = redirect ? win_base_i : {start_hi_o, start_q};
    base_src_d = BASE_OWN;
    if (!redirect && override_i) begin
      base_src_d = override_p4_i ? BASE_P4 : BASE_P3;
    end else if (p2_take) begin
      base_src_d = BASE_P2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q            <= '0;
      base_q             <= '0;
      base_src_q         <= BASE_OWN;
      restart_q          <= 1'b1;
      use_reset_vector_q <= 1'b1;
    end else if (p2_take) begin
      start_q    <= p2_target_i;
      base_q     <= base_d;
      base_src_q <= base_src_d;
      restart_q  <= 1'b1;
    end else begin
      start_q            <= start_d;
      base_q             <= base_d;
      base_src_q         <= base_src_d;
      restart_q          <= restart_d;
      use_reset_vector_q <= use_reset_vector_d;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_base_q <= p2_base_i;
    p3_base_q <= p3_base_i;
    p4_base_q <= p4_base_i;
  end

  // Form the upper bits of the P1 start from registers alone, off the P1 loop
  always_comb begin
    unique case (base_src_q)
      BASE_OWN: p1_base = base_q;
      BASE_P2:  p1_base = p2_base_q;
      BASE_P3:  p1_base = p3_base_q;
      BASE_P4:  p1_base = p4_base_q;
    endcase
  end

  assign start_o            = start_q;
  assign start_hi_o         = near_hi(p1_base, start_q);
  assign restart_o          = restart_q;
  assign use_reset_vector_o = use_reset_vector_q;

  `DIF_ASSERT_NEVER(FireOnRedirect_A, fire_i && redirect, clk_i, rst_ni)
  `DIF_ASSERT_NEVER(OverrideOnRedirect_A, (override_i || p2_override_i) && redirect, clk_i, rst_ni)
  `DIF_ASSERT(OverrideOnOwnP2_A,
              override_i && win_i.valid |-> win_i.src == RSRC_P2 || win_i.src == RSRC_P3, clk_i,
              rst_ni)
  `DIF_ASSERT_NEVER(P2OverrideOnWin_A, p2_override_i && win_i.valid, clk_i, rst_ni)
  `DIF_ASSERT(StartEven_A, !start_q[0] || !restart_q, clk_i, rst_ni)

  // Check that the full start lies the sign-extended 48-bit step from its base
  assign step = start_q - p1_base[VADDR_W-1:0];

  `DIF_ASSERT(StartNearBase_A,
              {start_hi_o, start_q} - p1_base == {{VADDR_HI_W{step[VADDR_W-1]}}, step}, clk_i,
              rst_ni)
  `DIF_ASSERT(RedirectBaseOwn_A,
              redirect && win_i.src != RSRC_PREDECODE |-> win_base_i[VADDR_W-1:0] == win_i.target,
              clk_i, rst_ni)
  `DIF_ASSERT_KNOWN(StartHiKnown_A, start_hi_o, clk_i, rst_ni)

endmodule
