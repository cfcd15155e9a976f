// =============================================================================
// vp_fv_clock.sv : toggling clock and reset for multiclock proofs
// =============================================================================

// Proofs that keep the real clock gates run with multiclock on. This file is
// read by the Verilog front end, which knows the global clock. The clock
// toggles on every solver step, and reset is low over the first two rising
// edges and released while the clock is low.
module vp_fv_clock #(
    parameter integer RESET_STEPS = 4
) (
    output logic clk_o,
    output logic rst_no
);

  localparam integer STEP_W = $clog2(RESET_STEPS + 1);

  logic              clk_q;
  logic [STEP_W-1:0] step_q;

  initial begin
    clk_q  = 1'b0;
    step_q = '0;
  end

  always @($global_clock) begin
    clk_q <= !clk_q;
    if (step_q != STEP_W'(RESET_STEPS)) begin
      step_q <= step_q + 1'b1;
    end
  end

  assign clk_o  = clk_q;
  assign rst_no = (step_q == STEP_W'(RESET_STEPS));

endmodule
