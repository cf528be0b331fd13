// Yardarm-PF assertion macros

`ifndef YD_ASSERT_SVH
`define YD_ASSERT_SVH

`ifndef SYNTHESIS

// Assert a property on every clock outside reset
`define YD_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Assert that an expression never holds outside reset
`define YD_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !(expr)) \
    else $error("%m: assertion %s failed", `"name`");

// Assert that a signal is known outside reset
`define YD_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: assertion %s failed", `"name`");

// Assert that a set of bits has at most one bit set
`define YD_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig)) \
    else $error("%m: assertion %s failed", `"name`");

// Cover a condition outside reset
`define YD_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else

`define YD_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define YD_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni)
`define YD_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define YD_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define YD_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
