// Assertion macros

`ifndef DIF_ASSERT_SVH
`define DIF_ASSERT_SVH

`ifndef SYNTHESIS
`define DIF_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define DIF_ASSERT_NEVER(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: %s", `"name`");

`define DIF_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define DIF_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define DIF_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define DIF_ASSERT(name, prop, clk, rst_n)
`define DIF_ASSERT_NEVER(name, prop, clk, rst_n)
`define DIF_ASSERT_KNOWN(name, sig, clk, rst_n)
`define DIF_COVER(name, prop, clk, rst_n)
`define DIF_ASSERT_INIT(name, cond)
`endif

`endif
