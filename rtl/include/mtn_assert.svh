// Assertion macros shared by every module of the switch.

`ifndef MTN_ASSERT_SVH
`define MTN_ASSERT_SVH

// Synthesis and the formal front end see none of these; simulation sees them all.
`ifndef SYNTHESIS

`define MTN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define MTN_ASSERT_NEVER(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
    else $error("%m: %s", `"name`");

`define MTN_ASSERT_KNOWN(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(expr)) \
    else $error("%m: %s", `"name`");

// Valid held with stable payload until accepted
`define MTN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

`define MTN_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define MTN_ASSERT(name, prop, clk, rst_n)
`define MTN_ASSERT_NEVER(name, expr, clk, rst_n)
`define MTN_ASSERT_KNOWN(name, expr, clk, rst_n)
`define MTN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define MTN_COVER(name, prop, clk, rst_n)

`endif

`endif
