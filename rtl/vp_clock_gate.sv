// =============================================================================
// vp_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module vp_clock_gate #(
    parameter int unsigned FLOPS = 0
) (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // Read only by the power measurement through the simulator's public access
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned GatedFlops /* verilator public */ = FLOPS;
  /* verilator lint_on UNUSEDPARAM */

  logic en_seen  /* verilator public_flat_rd */;

  assign en_seen = en_i | test_en_i;

`ifdef VP_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;

  // Latch is transparent while the clock is low
  always_latch begin
    if (!clk_i) en_latch = en_seen;
  end

  assign clk_o = clk_i & en_latch;
`endif

endmodule
