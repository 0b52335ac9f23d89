// Assertion macros shared by every module
`ifndef BAE_ASSERT_SVH
`define BAE_ASSERT_SVH

`ifdef BAE_ASSERTIONS_ON
// Concurrent assertion, disabled while in reset
`define BAE_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Immediate assertion at elaboration-time constants
`define BAE_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define BAE_ASSERT(name, prop, clk, rst_n)
`define BAE_ASSERT_INIT(name, cond)
`endif

`endif
