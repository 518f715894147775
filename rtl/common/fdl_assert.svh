// Assertion macros shared by every fdl_ module

`ifndef FDL_ASSERT_SVH
`define FDL_ASSERT_SVH

`ifndef SYNTHESIS

// The default macros expect clk_i and rst_ni in the enclosing module. Verilator does not
// check the sequence operators or, within and [->N], so properties must avoid them.
`define FDL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion failed: %m");

`define FDL_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("assertion failed: %m");

`define FDL_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define FDL_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion failed: %m");

`else

`define FDL_ASSERT(name, prop)
`define FDL_ASSERT_KNOWN(name, sig)
`define FDL_COVER(name, prop)
`define FDL_ASSERT_CLK(name, prop, clk, rst_n)

`endif

`endif
