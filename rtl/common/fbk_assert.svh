// Assertion macros; synthesis and FBK_NO_ASSERT leave them out
`ifndef FBK_ASSERT_SVH
`define FBK_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef FBK_NO_ASSERT
`define FBK_ASSERTIONS_ON
`endif
`endif

`ifdef FBK_ASSERTIONS_ON

// Concurrent property checked on every rising edge outside reset
`define FBK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

// Signal never X outside reset
`define FBK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `FBK_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid and payload hold until taken
`define FBK_ASSERT_HOLD(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `FBK_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// Cover point
`define FBK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define FBK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define FBK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define FBK_ASSERT_HOLD(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define FBK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
