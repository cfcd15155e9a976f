// =============================================================================
// vp_mult18.sv : two-stage 18x18 unsigned by signed multiplier
// =============================================================================

`include "vp_assert.svh"

module vp_mult18 #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18,
    parameter int unsigned P_W = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic        [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic                  valid_o,
    output logic signed [P_W-1:0] p_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned HALF_W = A_W / 2;
  localparam int unsigned HIGH_W = A_W - HALF_W;
  localparam int unsigned PP_W = HIGH_W + B_W;
  localparam int unsigned UPPER_W = P_W - HALF_W;

  // ===========================================================================
  // Stage 1: partial products of the two halves of a
  // ===========================================================================

  logic signed [PP_W-1:0] a_low_ext;
  logic signed [PP_W-1:0] a_high_ext;
  logic signed [PP_W-1:0] b_ext;
  logic signed [PP_W-1:0] pp_low_d;
  logic signed [PP_W-1:0] pp_low_q;
  logic signed [PP_W-1:0] pp_high_d;
  logic signed [PP_W-1:0] pp_high_q;

  assign a_low_ext = PP_W'(a_i[HALF_W-1:0]);
  assign a_high_ext = PP_W'(a_i[A_W-1:HALF_W]);
  assign b_ext = PP_W'(b_i);

  assign pp_low_d = a_low_ext * b_ext;
  assign pp_high_d = a_high_ext * b_ext;

  always_ff @(posedge clk_i) begin
    pp_low_q  <= pp_low_d;
    pp_high_q <= pp_high_d;
  end

  // ===========================================================================
  // Stage 2: shifted sum
  // ===========================================================================

  logic signed [UPPER_W-1:0] upper_sum;
  logic signed [    P_W-1:0] p_d;
  logic signed [    P_W-1:0] p_q;

  // The low HALF_W bits pass straight through, so the adder is UPPER_W wide
  assign upper_sum = UPPER_W'(pp_high_q) + UPPER_W'(pp_low_q >>> HALF_W);
  assign p_d = {upper_sum, pp_low_q[HALF_W-1:0]};

  always_ff @(posedge clk_i) begin
    p_q <= p_d;
  end

  assign p_o = p_q;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  assign valid_o = valid_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  function automatic logic signed [P_W-1:0] exact_product(logic [A_W-1:0] a,
                                                          logic signed [B_W-1:0] b);
    return P_W'($signed({1'b0, a})) * P_W'(b);
  endfunction
`endif

  `VP_ASSERT(ProductExact, valid_o |-> p_o == exact_product($past(a_i, 2), $past(b_i, 2)), clk_i,
             rst_ni)
  `VP_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(ProductKnown, valid_o ? p_o : '0, clk_i, rst_ni)

endmodule
