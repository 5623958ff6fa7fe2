// Corrector threshold properties

`include "dif_assert.svh"

module sc_props
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SC_THETA_W-1:0] theta_q,
    input logic [   SC_TC_W-1:0] tc_q,
    input logic [SC_THETA_W-1:0] theta_o,
    input logic [SC_THETA_W-1:0] theta_now_o
);

  localparam logic signed [SC_TC_W-1:0] TcLow = -(2 ** (SC_TC_W - 1)) + 1;
  localparam logic signed [SC_TC_W-1:0] TcHigh = 2 ** (SC_TC_W - 1) - 2;

  logic signed [SC_TC_W-1:0] tc;

  assign tc = $signed(tc_q);

  longint unsigned                  cycles = 0;
  longint unsigned                  raised = 0;
  longint unsigned                  lowered = 0;
  logic            [SC_THETA_W-1:0] lowest = SC_THETA_RESET;
  logic            [SC_THETA_W-1:0] highest = SC_THETA_RESET;

  logic                             seen_q = 1'b0;
  logic            [SC_THETA_W-1:0] theta_prev_q;

  always @(posedge clk_i) begin
    seen_q       <= rst_ni;
    theta_prev_q <= theta_q;
    if (rst_ni) begin
      cycles <= cycles + 1;
      if (theta_q < lowest) lowest <= theta_q;
      if (theta_q > highest) highest <= theta_q;
      if (seen_q && (theta_q > theta_prev_q)) raised <= raised + 1;
      if (seen_q && (theta_q < theta_prev_q)) lowered <= lowered + 1;
    end
  end

  // theta stays within 8 to 255 and TC never rests at a limit, since it is cleared there
  `DIF_ASSERT(ThetaRange_A, theta_q >= SC_THETA_MIN, clk_i, rst_ni)
  `DIF_ASSERT(ThetaNowRange_A, theta_now_o >= SC_THETA_MIN, clk_i, rst_ni)
  `DIF_ASSERT(ThetaOutRange_A, theta_o >= SC_THETA_MIN, clk_i, rst_ni)
  `DIF_ASSERT(TcRange_A, (tc >= TcLow) && (tc <= TcHigh), clk_i, rst_ni)

  // A commit moves theta by one at most, and only with TC cleared by one of its slots
  `DIF_ASSERT(ThetaStep_A, (theta_q != $past(theta_q)) |-> ((theta_q == $past(theta_q)
                           + 1'b1) || (theta_q == $past(theta_q)
                           - 1'b1)) && (tc >= -1) && (tc <= 1), clk_i, rst_ni)

  final begin
    $display("sc_props: %0d cycles, theta raised %0d and lowered %0d times, between %0d and %0d",
             cycles, raised, lowered, lowest, highest);
  end

endmodule

`default_nettype none
bind dif_sc_train sc_props u_sc_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .theta_q    (adapt_q.theta),
    .tc_q       (adapt_q.tc),
    .theta_o    (theta_o),
    .theta_now_o(theta_now_o)
);
`default_nettype wire
