// Assertion macros shared by every module.
`ifndef CZ_ASSERT_SVH
`define CZ_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef CZ_NO_ASSERT

// Clocked property, disabled in reset
`define CZ_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Same, with explicit clock and reset
`define CZ_ASSERT_CR(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// No X or Z out of reset
`define CZ_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Valid held until ready, payload stable while waiting
`define CZ_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name``_hold: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid) && !(ready) |=> (valid)) \
    else $error("%m: %s dropped before ready", `"valid`"); \
  name``_stable: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid) && !(ready) |=> $stable(payload)) \
    else $error("%m: payload under %s changed before ready", `"valid`");

// Cover point
`define CZ_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Immediate check at elaboration or in a procedural block
`define CZ_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: elaboration check %s failed", `"name`"); \
  end

`else
`define CZ_ASSERT(name, prop)
`define CZ_ASSERT_CR(name, prop, clk, rst_n)
`define CZ_ASSERT_KNOWN(name, sig)
`define CZ_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define CZ_COVER(name, prop)
`define CZ_ASSERT_INIT(name, cond)
`endif
`else
`define CZ_ASSERT(name, prop)
`define CZ_ASSERT_CR(name, prop, clk, rst_n)
`define CZ_ASSERT_KNOWN(name, sig)
`define CZ_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define CZ_COVER(name, prop)
`define CZ_ASSERT_INIT(name, cond)
`endif

`endif
