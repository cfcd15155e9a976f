// =============================================================================
// vp_planner.sv : phase count, interleave offsets and re-spread
// =============================================================================

`include "vp_assert.svh"

module vp_planner
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration and state
    input logic        [4:0] phase_base_i,
    input sync_state_e       state_i,
    input logic              locked_i,

    // Time base
    input logic     rec_valid_i,
    input ref_rec_t rec_i,
    input logic     boundary_i,
    input seq_t     seq_i,

    // Accepted frames
    input logic       rpt_valid_i,
    input frame_rpt_t rpt_i,

    // Offsets and activity of the next period, per phase
    output logic            off_valid_o,
    output pint_t [NPH-1:0] off_o,
    output logic  [NPH-1:0] active_o,

    // Status
    output nact_t   n_o,
    output logic    cmd_pending_o,
    output cmd_t    cmd_o,
    output events_t events_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  // Reciprocal table, R(1) = 2^30 needs the extra bit
  localparam int unsigned RECIP_FRAC = 30;
  localparam int unsigned RECIP_W = RECIP_FRAC + 1;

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
  localparam int unsigned G_W = 6;
  localparam int unsigned G_MUL_W = 5;
  localparam int unsigned SLEW_SHIFT = 6;
  localparam int unsigned STEP_W = PERIOD_INT_W - SLEW_SHIFT;
  localparam int unsigned EDGE_W = PERIOD_INT_W + 1;

  // Added-phase start delay, (64 * x) >> 30 taken as x >> 24
  localparam int unsigned SPREAD_W = RECIP_FRAC;
  localparam int unsigned D_LSB = RECIP_FRAC - SLEW_SHIFT;
  localparam int unsigned D_BASE_W = SPREAD_W - D_LSB;
  localparam int unsigned D_MARGIN = 2;
  localparam int unsigned WAIT_W = 12;
  localparam int unsigned N_MUL_W = 5;

  // Record pipeline after capture: digits, final add low and high, target
  // rows, target add, commit. The start delay runs beside it.
  localparam int unsigned STAGES = DIGITS + 5;
  localparam int unsigned ST_FINAL_LOW = DIGITS;
  localparam int unsigned ST_FINAL = DIGITS + 1;
  localparam int unsigned ST_ROWS = DIGITS + 2;
  localparam int unsigned ST_TARGET = DIGITS + 3;
  localparam int unsigned ST_COMMIT = DIGITS + 4;
  localparam int unsigned ST_DIFF_LOW = 0;
  localparam int unsigned ST_DIFF = 1;
  localparam int unsigned ST_SPREAD = 2;
  localparam int unsigned ST_DELAY = 3;

  // Reciprocal difference in two halves
  localparam int unsigned DIFF_LOW_W = (RECIP_W + 1) / 2;
  localparam int unsigned DIFF_HIGH_W = RECIP_W - DIFF_LOW_W;

  // Boundary history and report delay
  localparam int unsigned HIST_DEPTH = 4;
  localparam int unsigned HIST_IDX_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_TAG_W = SEQ_W - HIST_IDX_W;
  localparam int unsigned RPT_DELAY = 3;

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic clk_gated;
  logic gate_en;

  // Record pipeline state
  logic [STAGES-1:0] stage_q, stage_d;
  pint_t period_q, period_d;
  logic [T_PAD_W-1:0] digits_q, digits_d;
  nact_t n_next_q, n_next_d;
  logic [RECIP_W-1:0] recip_q, recip_d;
  logic [NPH-1:0][G_W-1:0] g_index_q, g_index_d;
  logic slew_q, slew_d;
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
  logic [RECIP_W-1:0] recip_plan_q, recip_plan_d;
  logic [DIFF_LOW_W-1:0] diff_up_q, diff_up_d;
  logic [DIFF_LOW_W-1:0] diff_down_q, diff_down_d;
  logic borrow_up_q, borrow_up_d;
  logic borrow_down_q, borrow_down_d;
  logic [RECIP_W-1:0] recip_diff_q, recip_diff_d;
  logic [N_MUL_W-1:0] n_min_q, n_min_d;
  logic [D_BASE_W-1:0] delay_base_q, delay_base_d;
  logic [WAIT_W-1:0] delay_q, delay_d;

  // Plan of the period last handed out
  nact_t plan_n_q, plan_n_d;
  pint_t [NPH-1:0] off_q, off_d;
  logic [NPH-1:0] run_q, run_d;
  logic [WAIT_W-1:0] wait_q, wait_d;
  logic [G_W-1:0] wait_low_q, wait_low_d;
  logic off_valid_q, off_valid_d;

  // Command, recovery and phase count
  nact_t n_q, n_d;
  logic sched_valid_q, sched_valid_d;
  nact_t sched_n_q, sched_n_d;
  logic cmd_pending_q, cmd_pending_d;
  logic cmd_late_q, cmd_late_d;
  nact_t cmd_n_q, cmd_n_d;
  seq_t cmd_seq_q, cmd_seq_d;
  logic fix_valid_q, fix_valid_d;
  nact_t fix_n_q, fix_n_d;
  logic [HIST_DEPTH-1:0] hist_valid_q, hist_valid_d;
  logic [HIST_DEPTH-1:0][HIST_TAG_W-1:0] hist_tag_q, hist_tag_d;
  nact_t [HIST_DEPTH-1:0] hist_n_q, hist_n_d;
  logic boundary_q, boundary_d;
  logic [RPT_DELAY-1:0] rpt_delay_q, rpt_delay_d;
  frame_rpt_t rpt_q, rpt_d;
  logic ev_apply_q, ev_apply_d;
  logic ev_late_q, ev_late_d;
  logic ev_drop_q, ev_drop_d;

  localparam int unsigned GATED_FLOPS = $bits(
      {
        stage_q,
        period_q,
        digits_q,
        n_next_q,
        recip_q,
        g_index_q,
        slew_q,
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
        recip_plan_q,
        diff_up_q,
        diff_down_q,
        borrow_up_q,
        borrow_down_q,
        recip_diff_q,
        n_min_q,
        delay_base_q,
        delay_q,
        plan_n_q,
        off_q,
        run_q,
        wait_q,
        wait_low_q,
        off_valid_q,
        n_q,
        sched_valid_q,
        sched_n_q,
        cmd_pending_q,
        cmd_late_q,
        cmd_n_q,
        cmd_seq_q,
        fix_valid_q,
        fix_n_q,
        hist_valid_q,
        hist_tag_q,
        hist_n_q,
        boundary_q,
        rpt_delay_q,
        rpt_q,
        ev_apply_q,
        ev_late_q,
        ev_drop_q
      }
  );

  // Work arrives as a record, a frame report or a boundary
  assign gate_en = rec_valid_i | rpt_valid_i | boundary_i | (|stage_q) | (|rpt_delay_q) |
      boundary_q | off_valid_q | ev_apply_q | ev_late_q | ev_drop_q;

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // ===========================================================================
  // Phase count of the next period
  // ===========================================================================

  // A change is taken one period early, from the record that ends the frame,
  // so that shed phases stop at the valley that opens the new frame. The
  // record of that first period also comes before the boundary, so the count
  // chosen is held as scheduled until the boundary applies it.
  seq_t seq_ahead;
  logic cmd_due;
  logic sched_set;
  nact_t n_base;
  nact_t n_next;
  logic [RECIP_W-1:0] recip_next;

  assign seq_ahead = rec_i.seq + seq_t'(1);
  assign cmd_due = cmd_pending_q && (cmd_late_q || (cmd_seq_q == seq_ahead));

  assign sched_set = rec_i.next_boundary && (cmd_due || fix_valid_q);
  assign n_base = sched_valid_q ? sched_n_q : n_q;

  always_comb begin
    n_next = n_base;
    if (rec_i.next_boundary) begin
      if (cmd_due) begin
        n_next = cmd_n_q;
      end else if (fix_valid_q) begin
        n_next = fix_n_q;
      end
    end
  end

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_next (
      .n_i    (n_next),
      .recip_o(recip_next)
  );

  // ===========================================================================
  // Record capture
  // ===========================================================================

  always_comb begin
    stage_d = {stage_q[STAGES-2:0], rec_valid_i};
    period_d = period_q;
    n_next_d = n_next_q;
    recip_d = recip_q;
    g_index_d = g_index_q;
    slew_d = slew_q;
    if (rec_valid_i) begin
      period_d = rec_i.p_int;
      n_next_d = n_next;
      recip_d  = recip_next;
      for (int i = 0; i < NPH; i++) begin
        g_index_d[i] = G_W'(phase_base_i) + G_W'(i);
      end
      slew_d = locked_i && (state_i != ST_ACQUIRE);
    end
  end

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
      csa_term  = digit[b] ? (CSA_W'(recip_q) << b) : '0;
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
    if (rec_valid_i) begin
      digits_d = T_PAD_W'(rec_i.p_int);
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

  assign step = period_q[PERIOD_INT_W-1:SLEW_SHIFT];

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
        t_term  = g_index_q[i][b] ? (quot_q << b) : '0;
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
        step_up_d[i] = EDGE_W'(off_q[i]) + EDGE_W'(step);
        step_down_d[i] = EDGE_W'(off_q[i]) - EDGE_W'(step);
        off_high_d[i] = off_q[i] >= period_q;
      end
    end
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
  assign up_low = (DIFF_LOW_W + 1)'(recip_q[DIFF_LOW_W-1:0]) -
      (DIFF_LOW_W + 1)'(recip_plan_q[DIFF_LOW_W-1:0]);
  assign down_low = (DIFF_LOW_W + 1)'(recip_plan_q[DIFF_LOW_W-1:0]) -
      (DIFF_LOW_W + 1)'(recip_q[DIFF_LOW_W-1:0]);
  assign up_high = (DIFF_HIGH_W + 1)'(recip_q[RECIP_W-1:DIFF_LOW_W]) -
      (DIFF_HIGH_W + 1)'(recip_plan_q[RECIP_W-1:DIFF_LOW_W]) - (DIFF_HIGH_W + 1)'(borrow_up_q);
  assign down_high = recip_plan_q[RECIP_W-1:DIFF_LOW_W] - recip_q[RECIP_W-1:DIFF_LOW_W] -
      DIFF_HIGH_W'(borrow_down_q);
  assign n_min_full = (n_next_q < plan_n_q) ? n_next_q : plan_n_q;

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
  assign wait_rest = (wait_q != '0) ? wait_q - WAIT_W'(1) : '0;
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
  // Commit of the next period
  // ===========================================================================

  logic commit;
  logic count_change;
  logic direct;
  logic [WAIT_W-1:0] wait_next;
  logic start_now;
  logic [G_W-1:0] added_low;
  logic added_any;

  assign commit = stage_q[ST_COMMIT];
  assign count_change = n_next_q != plan_n_q;
  assign direct = !slew_q || (plan_n_q == '0);
  assign wait_next = (wait_q != '0) ? wait_q - WAIT_W'(1) : '0;
  assign start_now = wait_next == '0;

  // Lowest global index still to start, over the whole chain. A re-spread
  // without such phases leaves nothing to wait for, so it adds no D_rest.
  assign added_low = ((wait_q != '0) && (wait_low_q < G_W'(plan_n_q))) ? wait_low_q :
      G_W'(plan_n_q);
  assign added_any = added_low < G_W'(n_next_q);

  logic  [NPH-1:0] eligible;
  logic  [NPH-1:0] staying;
  pint_t [NPH-1:0] slewed;

  for (genvar i = 0; i < NPH; i++) begin : gen_slew
    assign eligible[i] = g_index_q[i] < G_W'(n_next_q);
    assign staying[i]  = run_q[i] && eligible[i];

    // Straight line toward the target, never through T
    always_comb begin
      if (off_high_q[i]) begin
        slewed[i] = target_q[i];
      end else if (EDGE_W'(target_q[i]) > step_up_q[i]) begin
        slewed[i] = step_up_q[i][PERIOD_INT_W-1:0];
      end else if (!step_down_q[i][EDGE_W-1] && (EDGE_W'(target_q[i]) < step_down_q[i])) begin
        slewed[i] = step_down_q[i][PERIOD_INT_W-1:0];
      end else begin
        slewed[i] = target_q[i];
      end
    end
  end

  always_comb begin
    plan_n_d = plan_n_q;
    recip_plan_d = recip_plan_q;
    off_d = off_q;
    run_d = run_q;
    wait_d = wait_q;
    wait_low_d = wait_low_q;
    off_valid_d = 1'b0;
    if (commit) begin
      plan_n_d = n_next_q;
      // recip_q holds R(n_next_q), so the plan's R(N) needs no table read
      recip_plan_d = recip_q;
      off_valid_d = 1'b1;
      for (int i = 0; i < NPH; i++) begin
        if (direct) begin
          // Acquisition or no earlier count: every active phase at its target
          run_d[i] = eligible[i];
          off_d[i] = eligible[i] ? target_q[i] : off_q[i];
        end else if (count_change) begin
          // First period of a re-spread: shed phases hold their last offset
          run_d[i] = staying[i];
          off_d[i] = staying[i] ? slewed[i] : off_q[i];
        end else begin
          run_d[i] = eligible[i] && (run_q[i] || start_now);
          off_d[i] = staying[i] ? slewed[i] : (run_d[i] ? target_q[i] : off_q[i]);
        end
      end
      if (direct) begin
        wait_d = '0;
      end else if (count_change) begin
        wait_d = added_any ? delay_q : '0;
        wait_low_d = added_low;
      end else begin
        wait_d = wait_next;
      end
    end
  end

  // ===========================================================================
  // Commands, recovery and phase count
  // ===========================================================================

  // Reports wait a few cycles, so that a sequence load of the same frame has
  // reached seq_i before the late rule reads it.
  logic rpt_go;
  logic acquiring;
  logic boundary_cmd;
  logic [HIST_IDX_W-1:0] hist_wr_idx;
  logic [HIST_IDX_W-1:0] hist_rd_idx;
  seq_t cmd_dist;
  logic cmd_repeat;
  logic hist_hit;

  assign rpt_go = rpt_delay_q[RPT_DELAY-1];
  assign acquiring = rpt_q.acquire || (state_i == ST_ACQUIRE) || !locked_i;
  assign boundary_cmd = cmd_pending_q && (cmd_late_q || (cmd_seq_q == seq_i));
  assign hist_wr_idx = seq_i[HIST_IDX_W-1:0];
  assign hist_rd_idx = rpt_q.win_seq[HIST_IDX_W-1:0];

  always_comb begin
    rpt_delay_d = {rpt_delay_q[RPT_DELAY-2:0], rpt_valid_i};
    rpt_d = rpt_valid_i ? rpt_i : rpt_q;
    boundary_d = boundary_i;

    n_d = n_q;
    sched_valid_d = sched_valid_q;
    sched_n_d = sched_n_q;
    cmd_pending_d = cmd_pending_q;
    cmd_late_d = cmd_late_q;
    cmd_n_d = cmd_n_q;
    cmd_seq_d = cmd_seq_q;
    fix_valid_d = fix_valid_q;
    fix_n_d = fix_n_q;
    hist_valid_d = hist_valid_q;
    hist_tag_d = hist_tag_q;
    hist_n_d = hist_n_q;
    ev_apply_d = 1'b0;
    ev_late_d = 1'b0;
    ev_drop_d = 1'b0;
    cmd_dist = '0;
    cmd_repeat = 1'b0;
    hist_hit = 1'b0;

    // Boundary: late count first, then a due command over it
    if (boundary_q) begin
      if (fix_valid_q) begin
        n_d = fix_n_q;
        fix_valid_d = 1'b0;
        ev_apply_d = 1'b1;
        ev_late_d = 1'b1;
      end
      if (boundary_cmd) begin
        n_d = cmd_n_q;
        cmd_pending_d = 1'b0;
        cmd_late_d = 1'b0;
        ev_apply_d = 1'b1;
        ev_late_d = ev_late_d || cmd_late_q;
      end
      hist_valid_d[hist_wr_idx] = 1'b1;
      hist_tag_d[hist_wr_idx] = seq_i[SEQ_W-1:HIST_IDX_W];
      hist_n_d[hist_wr_idx] = n_d;
      sched_valid_d = 1'b0;
    end

    // Record that ends a frame: hold the count chosen for the next one
    if (rec_valid_i && rec_i.next_boundary) begin
      sched_valid_d = sched_set;
      sched_n_d = n_next;
    end

    // Frame report: drop on a jump, arm, then check the active count
    if (rpt_go) begin
      if (rpt_q.seq_jump && cmd_pending_d) begin
        cmd_pending_d = 1'b0;
        cmd_late_d = 1'b0;
        ev_drop_d = 1'b1;
      end

      cmd_repeat = cmd_pending_d && (rpt_q.cmd.n_new == cmd_n_d) &&
          (rpt_q.cmd.apply_seq == cmd_seq_d);
      cmd_dist = rpt_q.cmd.apply_seq - seq_i;
      if (rpt_q.cmd.valid && !cmd_repeat) begin
        cmd_pending_d = 1'b1;
        cmd_late_d = (cmd_dist == '0) || cmd_dist[SEQ_W-1];
        cmd_n_d = rpt_q.cmd.n_new;
        cmd_seq_d = rpt_q.cmd.apply_seq;
      end

      hist_hit = hist_valid_d[hist_rd_idx] &&
          (hist_tag_d[hist_rd_idx] == rpt_q.win_seq[SEQ_W-1:HIST_IDX_W]);

      if (acquiring) begin
        n_d = rpt_q.n_active;
        fix_valid_d = 1'b0;
        for (int e = 0; e < HIST_DEPTH; e++) begin
          hist_n_d[e] = rpt_q.n_active;
        end
      end else if (hist_hit && (hist_n_d[hist_rd_idx] != rpt_q.n_active)) begin
        fix_valid_d = 1'b1;
        fix_n_d = rpt_q.n_active;
      end

      // Numbers before a jump no longer match the local counter
      if (rpt_q.seq_jump) begin
        hist_valid_d = '0;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      period_q <= '0;
      digits_q <= '0;
      n_next_q <= '0;
      recip_q <= '0;
      g_index_q <= '0;
      slew_q <= 1'b0;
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
      recip_plan_q <= '0;
      diff_up_q <= '0;
      diff_down_q <= '0;
      borrow_up_q <= 1'b0;
      borrow_down_q <= 1'b0;
      recip_diff_q <= '0;
      n_min_q <= '0;
      delay_base_q <= '0;
      delay_q <= '0;
      plan_n_q <= '0;
      off_q <= '0;
      run_q <= '0;
      wait_q <= '0;
      wait_low_q <= '0;
      off_valid_q <= 1'b0;
      n_q <= '0;
      sched_valid_q <= 1'b0;
      sched_n_q <= '0;
      cmd_pending_q <= 1'b0;
      cmd_late_q <= 1'b0;
      cmd_n_q <= '0;
      cmd_seq_q <= '0;
      fix_valid_q <= 1'b0;
      fix_n_q <= '0;
      hist_valid_q <= '0;
      hist_tag_q <= '0;
      hist_n_q <= '0;
      boundary_q <= 1'b0;
      rpt_delay_q <= '0;
      rpt_q <= '0;
      ev_apply_q <= 1'b0;
      ev_late_q <= 1'b0;
      ev_drop_q <= 1'b0;
    end else begin
      stage_q <= stage_d;
      period_q <= period_d;
      digits_q <= digits_d;
      n_next_q <= n_next_d;
      recip_q <= recip_d;
      g_index_q <= g_index_d;
      slew_q <= slew_d;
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
      recip_plan_q <= recip_plan_d;
      diff_up_q <= diff_up_d;
      diff_down_q <= diff_down_d;
      borrow_up_q <= borrow_up_d;
      borrow_down_q <= borrow_down_d;
      recip_diff_q <= recip_diff_d;
      n_min_q <= n_min_d;
      delay_base_q <= delay_base_d;
      delay_q <= delay_d;
      plan_n_q <= plan_n_d;
      off_q <= off_d;
      run_q <= run_d;
      wait_q <= wait_d;
      wait_low_q <= wait_low_d;
      off_valid_q <= off_valid_d;
      n_q <= n_d;
      sched_valid_q <= sched_valid_d;
      sched_n_q <= sched_n_d;
      cmd_pending_q <= cmd_pending_d;
      cmd_late_q <= cmd_late_d;
      cmd_n_q <= cmd_n_d;
      cmd_seq_q <= cmd_seq_d;
      fix_valid_q <= fix_valid_d;
      fix_n_q <= fix_n_d;
      hist_valid_q <= hist_valid_d;
      hist_tag_q <= hist_tag_d;
      hist_n_q <= hist_n_d;
      boundary_q <= boundary_d;
      rpt_delay_q <= rpt_delay_d;
      rpt_q <= rpt_d;
      ev_apply_q <= ev_apply_d;
      ev_late_q <= ev_late_d;
      ev_drop_q <= ev_drop_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign off_valid_o = off_valid_q;
  assign off_o = off_q;
  assign active_o = run_q;
  assign n_o = n_q;
  assign cmd_pending_o = cmd_pending_q;
  assign cmd_o = '{valid: cmd_pending_q, rsvd: 1'b0, n_new: cmd_n_q, apply_seq: cmd_seq_q};

  always_comb begin
    events_o = '0;
    events_o[EV_CMD_APPLY] = ev_apply_q;
    events_o[EV_CMD_LATE] = ev_late_q;
    events_o[EV_CMD_DROP] = ev_drop_q;
  end

  // Record fields the planner has no use for
  logic unused_rec;
  assign unused_rec = ^{rec_i.z_cur, rec_i.z_next, rec_i.pidx, rec_i.boundary};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(RecordSpacing_A, rec_valid_i |-> !(|stage_q), clk_i, rst_ni)
  `VP_ASSERT(ReportSpacing_A, rpt_valid_i |-> !(|rpt_delay_q), clk_i, rst_ni)
  `VP_ASSERT(StageOneHot_A, $onehot0(stage_q), clk_i, rst_ni)
  `VP_ASSERT(OffValidPulse_A, off_valid_o |=> !off_valid_o, clk_i, rst_ni)
  `VP_ASSERT(CountRange_A, n_q <= nact_t'(MAX_N), clk_i, rst_ni)
  `VP_ASSERT(PendingRange_A, cmd_pending_q |-> (cmd_n_q != '0) && (cmd_n_q <= nact_t'(MAX_N)),
             clk_i, rst_ni)

`ifndef VP_NO_SVA
  logic [RECIP_W-1:0] recip_plan_check;

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_plan_check (
      .n_i    (plan_n_q),
      .recip_o(recip_plan_check)
  );
`endif

  `VP_ASSERT(RecipPlan_A, recip_plan_q == recip_plan_check, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(OffValidKnown_A, off_valid_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(OffKnown_A, off_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(ActiveKnown_A, active_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CountKnown_A, n_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PendingKnown_A, cmd_pending_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CmdKnown_A, cmd_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(EventsKnown_A, events_o, clk_i, rst_ni)

  for (genvar i = 0; i < NPH; i++) begin : gen_phase_sva
    // Only phases below the count run
    `VP_ASSERT(ActiveBelowCount_A, off_valid_o && active_o[i] |-> g_index_q[i] < G_W'(plan_n_q),
               clk_i, rst_ni)

    // Offsets of active phases stay inside the period
    `VP_ASSERT(OffsetBelowPeriod_A, off_valid_o && active_o[i] |-> off_o[i] < period_q, clk_i,
               rst_ni)

    // A staying phase moves by T >> 6 at most
    `VP_ASSERT(SlewStep_A,
               commit && !direct && run_q[i] && run_d[i] && !off_high_q[i] |->
                   ((off_d[i] >= off_q[i]) ? (off_d[i] - off_q[i]) : (off_q[i] - off_d[i]))
                   <= pint_t'(step),
               clk_i, rst_ni)

    // Order kept, so active phases never meet
    for (genvar j = i + 1; j < NPH; j++) begin : gen_order
      `VP_ASSERT(OrderKept_A, off_valid_o && active_o[i] && active_o[j] |-> off_o[i] < off_o[j],
                 clk_i, rst_ni)
    end
  end

  `VP_COVER(RespreadStart_C, commit && !direct && count_change, clk_i, rst_ni)
  `VP_COVER(AddedStart_C, commit && !direct && !count_change && (wait_q == WAIT_W'(1)), clk_i,
            rst_ni)
  `VP_COVER(LateApply_C, ev_late_q && ev_apply_q, clk_i, rst_ni)
  `VP_COVER(Drop_C, ev_drop_q, clk_i, rst_ni)

endmodule
