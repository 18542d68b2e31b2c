// Assertion macros

`ifndef ABZ_ASSERT_SVH
`define ABZ_ASSERT_SVH

`ifndef SYNTHESIS

// Check a property on every clock outside reset
`define ABZ_ASSERT(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

// Check that a signal is never X outside reset
`define ABZ_ASSERT_KNOWN(NAME, SIG) \
  `ABZ_ASSERT(NAME, !$isunknown(SIG))

// Check that a stalled valid/ready transfer holds its payload
`define ABZ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA) \
  `ABZ_ASSERT(NAME, (VALID) && !(READY) |=> (VALID) && $stable(DATA))

// Check a condition at time zero and on every clock, reset or not
`define ABZ_ASSERT_ALWAYS(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

// Record that a scenario was reached
`define ABZ_COVER(NAME, PROP) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

// Check an elaboration-time condition
`define ABZ_STATIC_ASSERT(NAME, COND) \
  if (!(COND)) begin : NAME \
    $error("%m: static assertion %s failed", `"NAME`"); \
  end

`else

`define ABZ_ASSERT(NAME, PROP)
`define ABZ_ASSERT_KNOWN(NAME, SIG)
`define ABZ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA)
`define ABZ_ASSERT_ALWAYS(NAME, PROP)
`define ABZ_COVER(NAME, PROP)
`define ABZ_STATIC_ASSERT(NAME, COND)

`endif

`endif
