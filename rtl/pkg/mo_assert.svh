// Assertion macros shared by every module
`ifndef MO_ASSERT_SVH
`define MO_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent check, disabled while the module is in reset
`define MO_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Concurrent check that also holds during reset
`define MO_ASSERT_ALWAYS(name, prop, clk = clk_i) \
  name : assert property (@(posedge clk) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal must be known whenever the enable is asserted
`define MO_ASSERT_KNOWN(name, sig, en = 1'b1, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (en) |-> !$isunknown(sig)) \
    else $error("%m: %s unknown", `"sig`");

// Valid/ready source rules: payload stable and valid held until accepted
`define MO_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid)) \
    else $error("%m: %s dropped before ready", `"valid`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> $stable(payload)) \
    else $error("%m: %s payload changed before ready", `"valid`");

// Cover point
`define MO_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time parameter check
`define MO_STATIC_ASSERT(cond, msg) \
  if (!(cond)) begin : static_assert_failed \
    $fatal(1, msg); \
  end

`else

`define MO_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MO_ASSERT_ALWAYS(name, prop, clk = clk_i)
`define MO_ASSERT_KNOWN(name, sig, en = 1'b1, clk = clk_i, rst_n = rst_ni)
`define MO_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define MO_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define MO_STATIC_ASSERT(cond, msg) \
  if (!(cond)) begin : static_assert_failed \
    $fatal(1, msg); \
  end

`endif

`endif
