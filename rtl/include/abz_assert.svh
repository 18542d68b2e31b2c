// Assertion macros

`ifndef ABZ_ASSERT_SVH
`define ABZ_ASSERT_SVH

`ifndef SYNTHESIS

// Declare the flag that holds every check of the module off until its first reset. A module
// that uses the clocked macros places this line once, after the include. The flag is a bit,
// which starts at zero, because --x-initial would give a plain logic a random start.
`define ABZ_ASSERT_RESET_SEEN \
  bit abz_reset_seen; \
  always @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      abz_reset_seen <= 1'b1; \
    end \
  end

// Check a property on every clock outside reset, once reset has been seen
`define ABZ_ASSERT(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni || !abz_reset_seen) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

// Check that a signal is never X outside reset
`define ABZ_ASSERT_KNOWN(NAME, SIG) \
  `ABZ_ASSERT(NAME, !$isunknown(SIG))

// Check that a stalled valid/ready transfer holds its payload
`define ABZ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA) \
  `ABZ_ASSERT(NAME, (VALID) && !(READY) |=> (VALID) && $stable(DATA))

// Check a condition on every clock from the first reset on, in reset or not
`define ABZ_ASSERT_ALWAYS(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!abz_reset_seen) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

// Record that a scenario was reached
`define ABZ_COVER(NAME, PROP) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni || !abz_reset_seen) (PROP));

// Check an elaboration-time condition
`define ABZ_STATIC_ASSERT(NAME, COND) \
  if (!(COND)) begin : NAME \
    $error("%m: static assertion %s failed", `"NAME`"); \
  end

`else

`define ABZ_ASSERT_RESET_SEEN
`define ABZ_ASSERT(NAME, PROP)
`define ABZ_ASSERT_KNOWN(NAME, SIG)
`define ABZ_ASSERT_HANDSHAKE(NAME, VALID, READY, DATA)
`define ABZ_ASSERT_ALWAYS(NAME, PROP)
`define ABZ_COVER(NAME, PROP)
`define ABZ_STATIC_ASSERT(NAME, COND)

`endif

`endif
