// Assertion macros, compiled out for synthesis
`ifndef OND_ASSERT_SVH
`define OND_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on the module's clk_i, disabled in reset
`define OND_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Valid held with stable payload until ready
`define OND_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

// No unknown value while enabled
`define OND_ASSERT_KNOWN(name, enable, signal) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (enable) |-> !$isunknown(signal)) \
    else $error("%m: %s unknown", `"name`");

`define OND_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define OND_ASSERT(name, prop)
`define OND_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define OND_ASSERT_KNOWN(name, enable, signal)
`define OND_COVER(name, prop)

`endif

`endif
