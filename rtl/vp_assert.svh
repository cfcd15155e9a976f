// =============================================================================
// vp_assert.svh : assertion macros shared by every module
// =============================================================================

`ifndef VP_ASSERT_SVH
`define VP_ASSERT_SVH

// Concurrent assertions are left out of synthesis and out of formal reads that
// do not understand them. VP_NO_SVA turns them off for such tools.
`ifdef SYNTHESIS
`define VP_NO_SVA
`endif

`ifndef VP_NO_SVA

// Property checked on every clock, disabled in reset
`define VP_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Signal never unknown outside reset
`define VP_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// Cover point
`define VP_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define VP_ASSERT(name, prop, clk, rst_n)
`define VP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define VP_COVER(name, prop, clk, rst_n)

`endif

`endif
