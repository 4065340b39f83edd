// Assertion macros
`ifndef UV_ASSERT_SVH
`define UV_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property, disabled in reset
`define UV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal never X or Z out of reset
`define UV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Valid held and payload stable until ready
`define UV_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid)) \
    else $error("%m: %s dropped without ready", `"valid`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> $stable(payload)) \
    else $error("%m: payload under %s changed without ready", `"valid`");

// Same, for a transfer that stop may abandon
`define UV_ASSERT_HANDSHAKE_STOP(name, valid, ready, payload, stop, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) && !(stop) |=> (stop) || (valid)) \
    else $error("%m: %s dropped without ready or stop", `"valid`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) && !(stop) |=> (stop) || $stable(payload)) \
    else $error("%m: payload under %s changed without ready or stop", `"valid`");

// Two signals never high together
`define UV_ASSERT_MUTEX(name, a, b, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !((a) && (b))) \
    else $error("%m: %s and %s high together", `"a`", `"b`");

// Immediate check at elaboration or in procedural code
`define UV_ASSERT_I(name, expr) \
  name: assert (expr) else $error("%m: %s failed", `"name`");

// Cover point
`define UV_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define UV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define UV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define UV_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define UV_ASSERT_HANDSHAKE_STOP(name, valid, ready, payload, stop, clk = clk_i, rst_n = rst_ni)
`define UV_ASSERT_MUTEX(name, a, b, clk = clk_i, rst_n = rst_ni)
`define UV_ASSERT_I(name, expr)
`define UV_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
