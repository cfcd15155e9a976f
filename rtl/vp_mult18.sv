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

  // Stage 1 reduces the rows to carry-save form and resolves the low bits,
  // stage 2 adds the upper UPPER_W bits
  localparam int unsigned UPPER_W = 24;
  localparam int unsigned LOW_W = P_W - UPPER_W;
  localparam int unsigned ROWS = A_W + 1;

  // 3:2 levels that bring ROWS rows down to two
  function automatic int unsigned csa_levels(int unsigned rows);
    int unsigned levels = 0;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = csa_levels(ROWS);

  // Each row a_j * b has its sign bit inverted, which adds 2^(B_W-1) per row.
  // The constant row takes the sum of those back out.
  localparam logic [P_W-1:0] SIGN_FIX = P_W'(-((P_W'(1) << A_W) - P_W'(1)) << (B_W - 1));

  // ===========================================================================
  // Stage 1: partial products, carry-save tree and low bits
  // ===========================================================================

  logic [ROWS-1:0][P_W-1:0] rows;
  logic [ P_W-1:0]          csa_sum;
  logic [ P_W-1:0]          csa_carry;
  logic [ LOW_W:0]          low_sum;

  always_comb begin
    for (int j = 0; j < A_W; j++) begin
      if (a_i[j]) begin
        rows[j] = P_W'({~b_i[B_W-1], b_i[B_W-2:0]}) << j;
      end else begin
        rows[j] = P_W'({1'b1, {(B_W - 1) {1'b0}}}) << j;
      end
    end
    rows[A_W] = SIGN_FIX;
  end

  // Wallace tree: every level turns each group of three rows into two
  always_comb begin
    logic [ROWS-1:0][P_W-1:0] work;
    logic [ROWS-1:0][P_W-1:0] next;
    int unsigned count;
    int unsigned groups;

    work  = rows;
    count = ROWS;
    for (int level = 0; level < LEVELS; level++) begin
      groups = count / 3;
      next   = work;
      for (int g = 0; g < ROWS / 3; g++) begin
        if (g < groups) begin
          next[2*g] = work[3*g] ^ work[3*g+1] ^ work[3*g+2];
          next[2*g+1] = ((work[3*g] & work[3*g+1]) | (work[3*g] & work[3*g+2]) |
                         (work[3*g+1] & work[3*g+2])) << 1;
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        if (r >= 3 * groups && r < count) begin
          next[r-groups] = work[r];
        end
      end
      count = count - groups;
      work  = next;
    end
    csa_sum   = work[0];
    csa_carry = work[1];
  end

  assign low_sum = (LOW_W + 1)'(csa_sum[LOW_W-1:0]) + (LOW_W + 1)'(csa_carry[LOW_W-1:0]);

  logic [UPPER_W-1:0] sum_q;
  logic [UPPER_W-1:0] carry_q;
  logic [  LOW_W-1:0] low_q;
  logic               cin_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= csa_sum[P_W-1:LOW_W];
    carry_q <= csa_carry[P_W-1:LOW_W];
    low_q   <= low_sum[LOW_W-1:0];
    cin_q   <= low_sum[LOW_W];
  end

  // ===========================================================================
  // Stage 2: upper add
  // ===========================================================================

  logic [UPPER_W-1:0] upper_sum;
  logic [    P_W-1:0] p_q;

  assign upper_sum = sum_q + carry_q + UPPER_W'(cin_q);

  always_ff @(posedge clk_i) begin
    p_q <= {upper_sum, low_q};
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
