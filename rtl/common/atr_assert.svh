// Assertion macros shared by every module of the design.
`ifndef ATR_ASSERT_SVH
`define ATR_ASSERT_SVH

`ifndef SYNTHESIS

// DEFAULT CLOCK AND RESET
// These expect clk_i and rst_ni in the enclosing scope and are disabled while in reset.
`define ATR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error(`"%m: name failed`");

`define ATR_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error(`"%m: name violated`");

`define ATR_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// EXPLICIT CLOCK AND DISABLE
`define ATR_ASSERT_CLK(name, prop, clk, dis) \
  name: assert property (@(posedge clk) disable iff (dis) (prop)) \
    else $error(`"%m: name failed`");

`define ATR_ASSUME_CLK(name, prop, clk, dis) \
  name: assume property (@(posedge clk) disable iff (dis) (prop)) \
    else $error(`"%m: name violated`");

`define ATR_COVER_CLK(name, prop, clk, dis) \
  name: cover property (@(posedge clk) disable iff (dis) (prop));

// SIGNAL KNOWN
`define ATR_ASSERT_KNOWN(name, sig) \
  `ATR_ASSERT(name, !$isunknown(sig))

// ELABORATION CHECK
`define ATR_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error(`"%m: name failed`"); \
  end

`else

`define ATR_ASSERT(name, prop)
`define ATR_ASSUME(name, prop)
`define ATR_COVER(name, prop)
`define ATR_ASSERT_CLK(name, prop, clk, dis)
`define ATR_ASSUME_CLK(name, prop, clk, dis)
`define ATR_COVER_CLK(name, prop, clk, dis)
`define ATR_ASSERT_KNOWN(name, sig)
`define ATR_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error(`"%m: name failed`"); \
  end

`endif

`endif
