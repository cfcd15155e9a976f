// =============================================================================
// vp_mult_duty.sv : two-stage duty times period multiplier
// =============================================================================

`include "vp_assert.svh"

module vp_mult_duty
  import vp_pkg::*;
#(
    parameter int unsigned DUTY_W = 16
) (
    input  logic               clk_i,
    input  logic               test_en_i,
    input  logic               product_en_i,
    input  logic               sum_en_i,
    input  logic  [DUTY_W-1:0] duty_i,
    input  pint_t              len_i,
    output pint_t              width_o
);

  // ===========================================================================
  // Operand slices
  // ===========================================================================

  // Two duty bytes times three period slices keep every partial product and
  // its carry chain short, so stage 1 meets the clock at every build.
  localparam int unsigned BYTE_W = DUTY_W / 2;
  localparam int unsigned SLICE_W = 7;
  localparam int unsigned TOP_W = PERIOD_INT_W - 2 * SLICE_W;
  localparam int unsigned PP_W = BYTE_W + SLICE_W;
  localparam int unsigned PP_TOP_W = BYTE_W + TOP_W;
  localparam int unsigned UPPER_W = PERIOD_INT_W + DUTY_W - SLICE_W;
  localparam int unsigned DROP_W = DUTY_W - SLICE_W;
  localparam logic [UPPER_W-1:0] ROUND_UPPER = UPPER_W'(1) << (DUTY_W - 1 - SLICE_W);

  logic [  BYTE_W-1:0] duty_low;
  logic [  BYTE_W-1:0] duty_high;
  logic [ SLICE_W-1:0] len_low;
  logic [ SLICE_W-1:0] len_mid;
  logic [   TOP_W-1:0] len_top;

  logic [  BYTE_W-1:0] pp_low_low_q;
  logic [    PP_W-1:0] pp_low_mid_q;
  logic [PP_TOP_W-1:0] pp_low_top_q;
  logic [    PP_W-1:0] pp_high_low_q;
  logic [    PP_W-1:0] pp_high_mid_q;
  logic [PP_TOP_W-1:0] pp_high_top_q;
  logic [ UPPER_W-1:0] upper;

  assign duty_low  = duty_i[BYTE_W-1:0];
  assign duty_high = duty_i[DUTY_W-1:BYTE_W];
  assign len_low   = len_i[SLICE_W-1:0];
  assign len_mid   = len_i[2*SLICE_W-1:SLICE_W];
  assign len_top   = len_i[PERIOD_INT_W-1:2*SLICE_W];

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================

  logic [PP_W-1:0] pp_low_low;
  logic            product_clk;
  logic            sum_clk;

  assign pp_low_low = PP_W'(duty_low) * PP_W'(len_low);

  // Datapath only, qualified by the valid bits of the caller
  always_ff @(posedge product_clk) begin
    pp_low_low_q  <= pp_low_low[PP_W-1:SLICE_W];
    pp_low_mid_q  <= PP_W'(duty_low) * PP_W'(len_mid);
    pp_low_top_q  <= PP_TOP_W'(duty_low) * PP_TOP_W'(len_top);
    pp_high_low_q <= PP_W'(duty_high) * PP_W'(len_low);
    pp_high_mid_q <= PP_W'(duty_high) * PP_W'(len_mid);
    pp_high_top_q <= PP_TOP_W'(duty_high) * PP_TOP_W'(len_top);
  end

  // ===========================================================================
  // Stage 2: sum and round
  // ===========================================================================

  // The sum is taken from bit SLICE_W up. Below it only the lowest partial
  // product has bits and the rounding constant has none, so nothing carries.
  assign upper = UPPER_W'(pp_low_low_q) + UPPER_W'(pp_low_mid_q) +
      (UPPER_W'(pp_low_top_q) << SLICE_W) + (UPPER_W'(pp_high_low_q) << (BYTE_W - SLICE_W)) +
      (UPPER_W'(pp_high_mid_q) << BYTE_W) + (UPPER_W'(pp_high_top_q) << (BYTE_W + SLICE_W)) +
      ROUND_UPPER;

  always_ff @(posedge sum_clk) begin
    width_o <= upper[DROP_W+:PERIOD_INT_W];
  end

  logic unused_low;
  assign unused_low = ^{pp_low_low[SLICE_W-1:0], upper[DROP_W-1:0]};

  // ===========================================================================
  // Clock gates
  // ===========================================================================

  vp_clock_gate #(
      .FLOPS($bits(
          {pp_low_low_q, pp_low_mid_q, pp_low_top_q, pp_high_low_q, pp_high_mid_q, pp_high_top_q}
      ))
  ) u_product_gate (
      .clk_i    (clk_i),
      .en_i     (product_en_i),
      .test_en_i(test_en_i),
      .clk_o    (product_clk)
  );

  vp_clock_gate #(
      .FLOPS($bits(width_o))
  ) u_sum_gate (
      .clk_i    (clk_i),
      .en_i     (sum_en_i),
      .test_en_i(test_en_i),
      .clk_o    (sum_clk)
  );

endmodule
