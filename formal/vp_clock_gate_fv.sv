// =============================================================================
// vp_clock_gate_fv.sv : clock gate read as an open gate in proofs
// =============================================================================

// Formal reads take this file in place of the wrapper. Every harness proves,
// for each gate, that the state behind it does not change while en_i is low,
// so the open gate gives the same traces as the real one and the proofs run
// on one clock.
module vp_clock_gate #(
    parameter int unsigned FLOPS = 0
) (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic unused_inputs;

  assign unused_inputs = en_i ^ test_en_i;
  assign clk_o         = clk_i;

endmodule
