// Top-level testbench

`timescale 1ns / 1ps

module tb;

  import dif_pkg::*;
  import dif_env_pkg::*;

  // Useful-counter reset period, lowered by test builds
`ifdef DIF_NETLIST
  localparam int unsigned UResetPeriod = U_RESET_PERIOD_DEFAULT;
`elsif DIF_U_RESET_PERIOD
  localparam int unsigned UResetPeriod = `DIF_U_RESET_PERIOD;
`else
  localparam int unsigned UResetPeriod = 262144;
`endif

  logic clk;

  // Clock at 384 MHz
  initial clk = 1'b0;
  always #1.3 clk = !clk;

  dif_ifu_if vif (.clk(clk));

  // A netlist has no parameter, and is built with the shipped period
  dif_ifu_top #(
`ifndef DIF_NETLIST
      .U_RESET_PERIOD(UResetPeriod)
`endif
  ) dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .hart_id_i       (vif.hart_id),
      .reset_vector_i  (vif.reset_vector),
      .uop_valid_o     (vif.uop_valid),
      .uop_o           (vif.uop),
      .uop_ready_i     (vif.uop_ready),
      .redirect_valid_i(vif.redirect_valid),
      .redirect_ready_o(vif.redirect_ready),
      .redirect_i      (vif.redirect),
      .commit_valid_i  (vif.commit_valid),
      .commit_i        (vif.commit),
      .axi_ar_valid_o  (vif.axi_ar_valid),
      .axi_ar_ready_i  (vif.axi_ar_ready),
      .axi_ar_o        (vif.axi_ar),
      .axi_r_valid_i   (vif.axi_r_valid),
      .axi_r_ready_o   (vif.axi_r_ready),
      .axi_r_i         (vif.axi_r),
      .tlb_req_valid_o (vif.tlb_req_valid),
      .tlb_req_ready_i (vif.tlb_req_ready),
      .tlb_req_o       (vif.tlb_req),
      .tlb_resp_valid_i(vif.tlb_resp_valid),
      .tlb_resp_i      (vif.tlb_resp),
      .priv_i          (vif.priv),
      .satp_i          (vif.satp),
      .events_o        (vif.events),
      .trace_o         (vif.trace)
  );

  // Run the selected test
  initial begin
    dif_env env;
    u_reset_period = UResetPeriod;
    env = new(vif);
    env.run();
    $finish;
  end

endmodule
