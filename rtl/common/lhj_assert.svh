// Assertion macros

`ifndef LHJ_ASSERT_SVH
`define LHJ_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, off while reset is asserted
`define LHJ_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s failed", `"name`");

// Valid held with stable payload until ready
`define LHJ_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: %s failed", `"name`");

// Signal known whenever the guard holds
`define LHJ_ASSERT_KNOWN(name, guard, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) ((guard) |-> !$isunknown(sig))) \
    else $error("%m: %s failed", `"name`");

// Cover point
`define LHJ_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else

`define LHJ_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LHJ_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define LHJ_ASSERT_KNOWN(name, guard, sig, clk = clk_i, rst_n = rst_ni)
`define LHJ_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
