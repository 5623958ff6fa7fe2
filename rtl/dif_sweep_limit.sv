// Sweep enables of the smaller tables

`include "dif_assert.svh"

module dif_sweep_limit
  import dif_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                sweep_busy_i,
    input logic [T0_ROW_W-1:0] sweep_row_i,

    output logic tage_sweep_o,
    output logic itt_sweep_o,
    output logic sc_sweep_o,
    output logic l2_sweep_o
);

  // Stop each table at its own row count, because the sweep runs the rows of the bimodal table
  assign tage_sweep_o = sweep_busy_i && (sweep_row_i < T0_ROW_W'(TAGE_ROWS));
  assign itt_sweep_o  = sweep_busy_i && (sweep_row_i < T0_ROW_W'(ITTAGE_ROWS));
  assign sc_sweep_o   = sweep_busy_i && (sweep_row_i < T0_ROW_W'(SC_ROWS));
  assign l2_sweep_o   = sweep_busy_i && (sweep_row_i < T0_ROW_W'(L2_SETS));

  // Assertions
  `DIF_ASSERT_KNOWN(SweepBusyKnown_A, sweep_busy_i, clk_i, rst_ni)

endmodule
