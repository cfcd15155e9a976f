// =============================================================================
// vp_planner_target.sv : planner targets, slew limits and start delay
// =============================================================================

`include "vp_assert.svh"

module vp_planner_target
  import vp_pkg::*;
#(
    parameter int unsigned RECIP_W = 31,
    parameter int unsigned G_W = 6,
    parameter int unsigned WAIT_W = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Record arrival, with its period
    input logic  start_i,
    input pint_t start_period_i,

    // Record of the next period, held from the cycle after start_i
    input pint_t                        period_i,
    input nact_t                        n_next_i,
    input logic  [RECIP_W-1:0]          recip_next_i,
    input logic  [    NPH-1:0][G_W-1:0] g_index_i,

    // Plan in force
    input nact_t               plan_n_i,
    input logic  [RECIP_W-1:0] recip_plan_i,
    input pint_t [    NPH-1:0] off_i,
    input logic  [ WAIT_W-1:0] wait_i,

    // Results, valid while done_o is high
    output logic               done_o,
    output pint_t [   NPH-1:0] target_o,
    output pint_t [   NPH-1:0] slewed_o,
    output logic  [   NPH-1:0] landed_o,
    output logic  [WAIT_W-1:0] delay_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  // Reciprocal table of round(2^30/N), with one bit more for R(1)
  localparam int unsigned RECIP_FRAC = RECIP_W - 1;

  // Digit-serial period times reciprocal, final add in two halves
  localparam int unsigned DIGITS = 2;
  localparam int unsigned DIGIT_W = (PERIOD_INT_W + DIGITS - 1) / DIGITS;
  localparam int unsigned T_PAD_W = DIGITS * DIGIT_W;
  localparam int unsigned HIGH_W = RECIP_FRAC;
  localparam int unsigned CSA_W = RECIP_FRAC + DIGIT_W;
  localparam int unsigned HIGH_LOW_W = HIGH_W / 2;
  localparam int unsigned HIGH_TOP_W = HIGH_W - HIGH_LOW_W;

  // T/N kept with the fraction bits that fit in 32
  localparam int unsigned BASE_FRAC = TIME_W - PERIOD_INT_W;
  localparam int unsigned BASE_SHIFT = RECIP_FRAC - BASE_FRAC;
  localparam int unsigned PROD_W = HIGH_W + T_PAD_W;

  // Global phase index and slew
  localparam int unsigned G_MUL_W = 5;
  localparam int unsigned SLEW_SHIFT = 6;
  localparam int unsigned STEP_W = PERIOD_INT_W - SLEW_SHIFT;
  localparam int unsigned EDGE_W = PERIOD_INT_W + 1;

  // Added-phase start delay, (64 * x) >> 30 taken as x >> 24
  localparam int unsigned SPREAD_W = RECIP_FRAC;
  localparam int unsigned D_LSB = RECIP_FRAC - SLEW_SHIFT;
  localparam int unsigned D_BASE_W = SPREAD_W - D_LSB;
  localparam int unsigned D_MARGIN = 2;
  localparam int unsigned N_MUL_W = 5;

  // Stages after start: digits, final add low and high, target rows, target
  // add, done. The start delay runs beside them.
  localparam int unsigned STAGES = DIGITS + 5;
  localparam int unsigned ST_FINAL_LOW = DIGITS;
  localparam int unsigned ST_FINAL = DIGITS + 1;
  localparam int unsigned ST_ROWS = DIGITS + 2;
  localparam int unsigned ST_TARGET = DIGITS + 3;
  localparam int unsigned ST_DONE = DIGITS + 4;
  localparam int unsigned ST_DIFF_LOW = 0;
  localparam int unsigned ST_DIFF = 1;
  localparam int unsigned ST_SPREAD = 2;
  localparam int unsigned ST_DELAY = 3;

  // Reciprocal difference in two halves
  localparam int unsigned DIFF_LOW_W = (RECIP_W + 1) / 2;
  localparam int unsigned DIFF_HIGH_W = RECIP_W - DIFF_LOW_W;

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic clk_gated;
  logic gate_en;

  logic [STAGES-1:0] stage_q, stage_d;
  logic [T_PAD_W-1:0] digits_q, digits_d;
  logic [HIGH_W-1:0] acc_sum_q, acc_sum_d;
  logic [HIGH_W-1:0] acc_carry_q, acc_carry_d;
  logic acc_cin_q, acc_cin_d;
  logic [T_PAD_W-1:0] acc_low_q, acc_low_d;
  logic [HIGH_LOW_W-1:0] high_low_q, high_low_d;
  logic high_cin_q, high_cin_d;
  time_t quot_q, quot_d;
  pint_t [NPH-1:0] t_sum_q, t_sum_d;
  pint_t [NPH-1:0] t_carry_q, t_carry_d;
  logic [NPH-1:0] t_cin_q, t_cin_d;
  pint_t [NPH-1:0] target_q, target_d;
  logic [NPH-1:0][EDGE_W-1:0] step_up_q, step_up_d;
  logic [NPH-1:0][EDGE_W-1:0] step_down_q, step_down_d;
  logic [NPH-1:0] off_high_q, off_high_d;
  logic [DIFF_LOW_W-1:0] diff_up_q, diff_up_d;
  logic [DIFF_LOW_W-1:0] diff_down_q, diff_down_d;
  logic borrow_up_q, borrow_up_d;
  logic borrow_down_q, borrow_down_d;
  logic [RECIP_W-1:0] recip_diff_q, recip_diff_d;
  logic [N_MUL_W-1:0] n_min_q, n_min_d;
  logic [D_BASE_W-1:0] delay_base_q, delay_base_d;
  logic [WAIT_W-1:0] delay_q, delay_d;

  // Declared bits that synthesis does not keep: the pad bits of the digit
  // register above the period, the product bits below the quotient, the top
  // bit of the reciprocal difference (the spread product reads 30), the low
  // bit of every step_down_q and of diff_up_q (equal to the low bit of
  // step_up_q and diff_down_q, so merged), and acc_cin_q, which synthesis
  // finds always 0 (a digit's low bits do not carry out of the carry-save sum)
  localparam int unsigned UNKEPT_FLOPS = (T_PAD_W - PERIOD_INT_W) + BASE_SHIFT +
      (RECIP_W - SPREAD_W) + NPH + 1 + 1;

  localparam int unsigned GATED_FLOPS = $bits(
      {
        stage_q,
        digits_q,
        acc_sum_q,
        acc_carry_q,
        acc_cin_q,
        acc_low_q,
        high_low_q,
        high_cin_q,
        quot_q,
        t_sum_q,
        t_carry_q,
        t_cin_q,
        target_q,
        step_up_q,
        step_down_q,
        off_high_q,
        diff_up_q,
        diff_down_q,
        borrow_up_q,
        borrow_down_q,
        recip_diff_q,
        n_min_q,
        delay_base_q,
        delay_q
      }
  ) - UNKEPT_FLOPS;

  // Busy from start until done
  assign gate_en = start_i | (|stage_q);

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  assign stage_d = {stage_q[STAGES-2:0], start_i};

  // ===========================================================================
  // Period times reciprocal
  // ===========================================================================

  // Carry-save accumulation of one digit per cycle, least significant first.
  // The low bits of each digit leave through a small adder with a carry flop,
  // so only the final high part needs a full carry chain.
  logic [DIGIT_W-1:0] digit;
  logic [  CSA_W-1:0] csa_sum;
  logic [  CSA_W-1:0] csa_carry;
  logic [  CSA_W-1:0] csa_term;
  logic [  CSA_W-1:0] csa_next;
  logic [  DIGIT_W:0] low_sum;
  logic [ HIGH_W-1:0] high_sum;
  logic [ PROD_W-1:0] product;

  assign digit = digits_q[DIGIT_W-1:0];

  always_comb begin
    csa_sum   = CSA_W'(acc_sum_q);
    csa_carry = CSA_W'(acc_carry_q);
    for (int b = 0; b < DIGIT_W; b++) begin
      csa_term  = digit[b] ? (CSA_W'(recip_next_i) << b) : '0;
      csa_next  = csa_sum ^ csa_carry ^ csa_term;
      csa_carry = ((csa_sum & csa_carry) | (csa_sum & csa_term) | (csa_carry & csa_term)) << 1;
      csa_sum   = csa_next;
    end
  end

  assign low_sum = (DIGIT_W + 1)'(csa_sum[DIGIT_W-1:0]) +
      (DIGIT_W + 1)'(csa_carry[DIGIT_W-1:0]) + (DIGIT_W + 1)'(acc_cin_q);

  always_comb begin
    digits_d = digits_q;
    acc_sum_d = acc_sum_q;
    acc_carry_d = acc_carry_q;
    acc_cin_d = acc_cin_q;
    acc_low_d = acc_low_q;
    if (start_i) begin
      digits_d = T_PAD_W'(start_period_i);
      acc_sum_d = '0;
      acc_carry_d = '0;
      acc_cin_d = 1'b0;
    end else if (|stage_q[DIGITS-1:0]) begin
      digits_d = digits_q >> DIGIT_W;
      acc_sum_d = csa_sum[CSA_W-1:DIGIT_W];
      acc_carry_d = csa_carry[CSA_W-1:DIGIT_W];
      acc_cin_d = low_sum[DIGIT_W];
      acc_low_d = {low_sum[DIGIT_W-1:0], acc_low_q[T_PAD_W-1:DIGIT_W]};
    end
  end

  // Final high add over two cycles and truncation of T*R(N) to T/N
  logic [  HIGH_LOW_W:0] high_low;
  logic [HIGH_TOP_W-1:0] high_top;

  assign high_low = (HIGH_LOW_W + 1)'(acc_sum_q[HIGH_LOW_W-1:0]) +
      (HIGH_LOW_W + 1)'(acc_carry_q[HIGH_LOW_W-1:0]) + (HIGH_LOW_W + 1)'(acc_cin_q);
  assign high_low_d = stage_q[ST_FINAL_LOW] ? high_low[HIGH_LOW_W-1:0] : high_low_q;
  assign high_cin_d = stage_q[ST_FINAL_LOW] ? high_low[HIGH_LOW_W] : high_cin_q;

  assign high_top = acc_sum_q[HIGH_W-1:HIGH_LOW_W] + acc_carry_q[HIGH_W-1:HIGH_LOW_W] +
      HIGH_TOP_W'(high_cin_q);
  assign high_sum = {high_top, high_low_q};
  assign product = {high_sum, acc_low_q};
  assign quot_d = stage_q[ST_FINAL] ? TIME_W'(product >> BASE_SHIFT) : quot_q;

  // ===========================================================================
  // Targets and slew limits
  // ===========================================================================

  // round(g*T/N) from g*(T/N) plus half an LSB. The table error and the
  // truncation of T/N stay below 1/64 fine step, and every g*T/N that is not
  // a tie lies at least 1/64 from the nearest half step, so only ties can
  // round either way.
  //
  // The product takes two cycles. The rows are reduced to carry-save form and
  // the fraction bits are resolved to a carry, then the integer bits are added.
  logic [STEP_W-1:0] step;

  assign step = period_i[PERIOD_INT_W-1:SLEW_SHIFT];

  for (genvar i = 0; i < NPH; i++) begin : gen_target
    logic [ TIME_W-1:0] t_sum;
    logic [ TIME_W-1:0] t_carry;
    logic [ TIME_W-1:0] t_term;
    logic [ TIME_W-1:0] t_next;
    logic [BASE_FRAC:0] t_low;

    always_comb begin
      t_sum   = TIME_W'(1) << (BASE_FRAC - 1);
      t_carry = '0;
      for (int b = 0; b < G_MUL_W; b++) begin
        t_term  = g_index_i[i][b] ? (quot_q << b) : '0;
        t_next  = t_sum ^ t_carry ^ t_term;
        t_carry = ((t_sum & t_carry) | (t_sum & t_term) | (t_carry & t_term)) << 1;
        t_sum   = t_next;
      end
    end

    assign t_low = (BASE_FRAC + 1)'(t_sum[BASE_FRAC-1:0]) +
        (BASE_FRAC + 1)'(t_carry[BASE_FRAC-1:0]);

    always_comb begin
      t_sum_d[i]   = t_sum_q[i];
      t_carry_d[i] = t_carry_q[i];
      t_cin_d[i]   = t_cin_q[i];
      if (stage_q[ST_ROWS]) begin
        t_sum_d[i]   = t_sum[TIME_W-1:BASE_FRAC];
        t_carry_d[i] = t_carry[TIME_W-1:BASE_FRAC];
        t_cin_d[i]   = t_low[BASE_FRAC];
      end
    end

    always_comb begin
      target_d[i] = target_q[i];
      step_up_d[i] = step_up_q[i];
      step_down_d[i] = step_down_q[i];
      off_high_d[i] = off_high_q[i];
      if (stage_q[ST_TARGET]) begin
        target_d[i] = t_sum_q[i] + t_carry_q[i] + PERIOD_INT_W'(t_cin_q[i]);
        step_up_d[i] = EDGE_W'(off_i[i]) + EDGE_W'(step);
        step_down_d[i] = EDGE_W'(off_i[i]) - EDGE_W'(step);
        off_high_d[i] = off_i[i] >= period_i;
      end
    end

    // Straight line toward the target, never through T
    always_comb begin
      landed_o[i] = 1'b0;
      if (off_high_q[i]) begin
        slewed_o[i] = target_q[i];
        landed_o[i] = 1'b1;
      end else if (EDGE_W'(target_q[i]) > step_up_q[i]) begin
        slewed_o[i] = step_up_q[i][PERIOD_INT_W-1:0];
      end else if (!step_down_q[i][EDGE_W-1] && (EDGE_W'(target_q[i]) < step_down_q[i])) begin
        slewed_o[i] = step_down_q[i][PERIOD_INT_W-1:0];
      end else begin
        slewed_o[i] = target_q[i];
        landed_o[i] = 1'b1;
      end
    end
  end

  // Targets need g below 32 only
  logic [NPH-1:0] unused_g_high;

  for (genvar i = 0; i < NPH; i++) begin : gen_unused_g
    assign unused_g_high[i] = ^g_index_i[i][G_W-1:G_MUL_W];
  end

  // ===========================================================================
  // Added-phase start delay
  // ===========================================================================

  // D = ((64 * (min - 1) * |R(new) - R(old)|) >> 30) + 2 + D_rest. The product
  // stays below 2^30, so it is formed modulo 2^30.
  logic [DIFF_LOW_W:0] up_low;
  logic [DIFF_LOW_W:0] down_low;
  logic [DIFF_HIGH_W:0] up_high;
  logic [DIFF_HIGH_W-1:0] down_high;
  nact_t n_min_full;
  logic [SPREAD_W-1:0] spread_sum;
  logic [SPREAD_W-1:0] spread_carry;
  logic [SPREAD_W-1:0] spread_term;
  logic [SPREAD_W-1:0] spread_next;
  logic [D_BASE_W-1:0] spread;
  logic [D_LSB-1:0] unused_spread_low;
  logic [WAIT_W-1:0] wait_rest;
  logic [WAIT_W:0] delay_full;

  // Both differences are formed, low halves first, and the one without a
  // borrow is kept
  assign up_low = (DIFF_LOW_W + 1)'(recip_next_i[DIFF_LOW_W-1:0]) -
      (DIFF_LOW_W + 1)'(recip_plan_i[DIFF_LOW_W-1:0]);
  assign down_low = (DIFF_LOW_W + 1)'(recip_plan_i[DIFF_LOW_W-1:0]) -
      (DIFF_LOW_W + 1)'(recip_next_i[DIFF_LOW_W-1:0]);
  assign up_high = (DIFF_HIGH_W + 1)'(recip_next_i[RECIP_W-1:DIFF_LOW_W]) -
      (DIFF_HIGH_W + 1)'(recip_plan_i[RECIP_W-1:DIFF_LOW_W]) - (DIFF_HIGH_W + 1)'(borrow_up_q);
  assign down_high = recip_plan_i[RECIP_W-1:DIFF_LOW_W] - recip_next_i[RECIP_W-1:DIFF_LOW_W] -
      DIFF_HIGH_W'(borrow_down_q);
  assign n_min_full = (n_next_i < plan_n_i) ? n_next_i : plan_n_i;

  always_comb begin
    spread_sum   = '0;
    spread_carry = '0;
    for (int b = 0; b < N_MUL_W; b++) begin
      spread_term = n_min_q[b] ? (SPREAD_W'(recip_diff_q) << b) : '0;
      spread_next = spread_sum ^ spread_carry ^ spread_term;
      spread_carry = ((spread_sum & spread_carry) | (spread_sum & spread_term) |
                      (spread_carry & spread_term)) << 1;
      spread_sum = spread_next;
    end
  end

  assign {spread, unused_spread_low} = spread_sum + spread_carry;
  assign wait_rest = (wait_i != '0) ? wait_i - WAIT_W'(1) : '0;
  assign delay_full = (WAIT_W + 1)'(delay_base_q) + (WAIT_W + 1)'(D_MARGIN) +
      (WAIT_W + 1)'(wait_rest);

  always_comb begin
    diff_up_d = diff_up_q;
    diff_down_d = diff_down_q;
    borrow_up_d = borrow_up_q;
    borrow_down_d = borrow_down_q;
    recip_diff_d = recip_diff_q;
    n_min_d = n_min_q;
    delay_base_d = delay_base_q;
    delay_d = delay_q;
    if (stage_q[ST_DIFF_LOW]) begin
      diff_up_d = up_low[DIFF_LOW_W-1:0];
      diff_down_d = down_low[DIFF_LOW_W-1:0];
      borrow_up_d = up_low[DIFF_LOW_W];
      borrow_down_d = down_low[DIFF_LOW_W];
    end
    if (stage_q[ST_DIFF]) begin
      recip_diff_d = up_high[DIFF_HIGH_W] ? {down_high, diff_down_q} :
          {up_high[DIFF_HIGH_W-1:0], diff_up_q};
      n_min_d = (n_min_full == '0) ? '0 : N_MUL_W'(n_min_full - nact_t'(1));
    end
    if (stage_q[ST_SPREAD]) begin
      delay_base_d = spread;
    end
    if (stage_q[ST_DELAY]) begin
      delay_d = delay_full[WAIT_W] ? '1 : delay_full[WAIT_W-1:0];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      digits_q <= '0;
      acc_sum_q <= '0;
      acc_carry_q <= '0;
      acc_cin_q <= 1'b0;
      acc_low_q <= '0;
      high_low_q <= '0;
      high_cin_q <= 1'b0;
      quot_q <= '0;
      t_sum_q <= '0;
      t_carry_q <= '0;
      t_cin_q <= '0;
      target_q <= '0;
      step_up_q <= '0;
      step_down_q <= '0;
      off_high_q <= '0;
      diff_up_q <= '0;
      diff_down_q <= '0;
      borrow_up_q <= 1'b0;
      borrow_down_q <= 1'b0;
      recip_diff_q <= '0;
      n_min_q <= '0;
      delay_base_q <= '0;
      delay_q <= '0;
    end else begin
      stage_q <= stage_d;
      digits_q <= digits_d;
      acc_sum_q <= acc_sum_d;
      acc_carry_q <= acc_carry_d;
      acc_cin_q <= acc_cin_d;
      acc_low_q <= acc_low_d;
      high_low_q <= high_low_d;
      high_cin_q <= high_cin_d;
      quot_q <= quot_d;
      t_sum_q <= t_sum_d;
      t_carry_q <= t_carry_d;
      t_cin_q <= t_cin_d;
      target_q <= target_d;
      step_up_q <= step_up_d;
      step_down_q <= step_down_d;
      off_high_q <= off_high_d;
      diff_up_q <= diff_up_d;
      diff_down_q <= diff_down_d;
      borrow_up_q <= borrow_up_d;
      borrow_down_q <= borrow_down_d;
      recip_diff_q <= recip_diff_d;
      n_min_q <= n_min_d;
      delay_base_q <= delay_base_d;
      delay_q <= delay_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign done_o   = stage_q[ST_DONE];
  assign target_o = target_q;
  assign delay_o  = delay_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(StartSpacing_A, start_i |-> !(|stage_q), clk_i, rst_ni)
  `VP_ASSERT(StageOneHot_A, $onehot0(stage_q), clk_i, rst_ni)
  `VP_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)

  // Inputs of the record stay put while the stages read them
  `VP_ASSERT(RecordHeld_A, (|stage_q) && !done_o |=> $stable({period_i, n_next_i, recip_next_i,
                                                              g_index_i}), clk_i, rst_ni)
  `VP_ASSERT(PlanHeld_A, (|stage_q) && !done_o |=> $stable({plan_n_i, recip_plan_i, off_i, wait_i}),
             clk_i, rst_ni)

  `VP_ASSERT_KNOWN(DoneKnown_A, done_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(TargetKnown_A, done_o ? target_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(SlewedKnown_A, done_o ? slewed_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(LandedKnown_A, done_o ? landed_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(DelayKnown_A, done_o ? delay_o : '0, clk_i, rst_ni)

  for (genvar i = 0; i < NPH; i++) begin : gen_target_sva
    // Targets of active phases stay inside the period
    `VP_ASSERT(TargetBelowPeriod_A,
               done_o && (g_index_i[i] < G_W'(n_next_i)) |-> target_o[i] < period_i, clk_i, rst_ni)

    // Landed exactly when the slew step reaches the target
    `VP_ASSERT(LandedOnTarget_A, done_o |-> landed_o[i] == (slewed_o[i] == target_o[i]), clk_i,
               rst_ni)
  end

endmodule
