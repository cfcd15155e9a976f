// =============================================================================
// vp_eq_clock.sv : free-running clock for the sequential miters
// =============================================================================

// Read with the formal Verilog front end, which knows the global clock
module vp_eq_clock (
    output reg clk_o
);

  initial clk_o = 1'b0;

  always @($global_clock) clk_o <= !clk_o;

endmodule
