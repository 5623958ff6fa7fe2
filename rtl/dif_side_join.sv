// Redirect accept and event merge

`include "dif_assert.svh"

module dif_side_join
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Back-end redirect handshake
    input  logic redirect_valid_i,
    input  logic redirect_ready_i,
    output logic redirect_accept_o,

    // Event pulses of each side
    input  perf_events_t predict_events_i,
    input  perf_events_t fetch_events_i,
    input  perf_events_t deliver_events_i,
    output perf_events_t events_o
);

  assign redirect_accept_o = redirect_valid_i && redirect_ready_i;

  // Merge event pulses
  assign events_o = predict_events_i | fetch_events_i | deliver_events_i;

  // Assertions
  `DIF_ASSERT_KNOWN(RedirectAcceptKnown_A, redirect_accept_o, clk_i, rst_ni)

endmodule
