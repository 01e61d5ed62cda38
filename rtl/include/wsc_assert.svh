// =============================================================================
// wsc_assert.svh: concurrent assertion macros
// =============================================================================

`ifndef WSC_ASSERT_SVH
`define WSC_ASSERT_SVH

`ifndef SYNTHESIS

// Property checked on every rising edge outside reset. The sampled reset in
// the antecedent also skips the edge that releases a reset, where the flops
// have not yet taken a value and $past still sees the state before it.
`define WSC_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (rst_n) |-> (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Property checked on every rising edge, reset or not
`define WSC_ASSERT_ALWAYS(name, prop, clk) \
  name: assert property (@(posedge clk) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Value known outside reset
`define WSC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Elaboration-time parameter check
`define WSC_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "%m: static check %s failed", `"cond`"); \
  end

`define WSC_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define WSC_ASSERT(name, prop, clk, rst_n)
`define WSC_ASSERT_ALWAYS(name, prop, clk)
`define WSC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define WSC_ASSERT_STATIC(name, cond)
`define WSC_COVER(name, prop, clk, rst_n)

`endif

`endif
