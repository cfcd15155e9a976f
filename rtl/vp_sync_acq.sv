// =============================================================================
// vp_sync_acq.sv : acquisition steps, fit index, gain shift and settling
// =============================================================================

`include "vp_assert.svh"

module vp_sync_acq
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration
    input logic [7:0] frame_m_i,

    // Time base at the report
    input logic judge_i,
    input seq_t seq_i,
    input logic [7:0] pidx_i,
    input seq_t win_seq_i,
    input logic valley_i,
    input logic committed_i,

    // Steps and results from the sync state machine
    input logic phase_step_i,
    input logic fwait_take_i,
    input logic fstep_take_i,
    input logic fstep_miss_i,
    input logic fstep_done_i,
    input logic fstep_first_i,
    input logic fit_advance_i,
    input logic trk_result_i,
    input logic lock_i,
    input logic clear_i,
    input logic off_i,

    // Acquisition state
    output logic      fwait_o,
    output logic      fstep_due_o,
    output fit_t      fit_o,
    output logic      fit_ready_o,
    output valley_t   valleys_o,
    output logic      early_o,
    output logic      freq_settled_o,
    output logic      cal_go_o,
    output logic      handover_o,
    output gain_adj_t loop_adj_o,
    output step_adj_t kp_adj_o,
    output step_adj_t ki_adj_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned M_W = 9;
  localparam int unsigned SUM_W = M_W + 2;
  localparam int unsigned LEN_W = 4;
  localparam int unsigned HAND_W = 5;
  localparam logic [HAND_W-1:0] HAND_LAST = HAND_W'(31);
  localparam fit_t FIT_MAX = '1;
  localparam fit_t FIT_FSTEP = fit_t'(3);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                 fwait_q;
  logic                 fwait_d;
  logic                 fstep_due_q;
  logic                 fstep_due_d;
  fit_t                 fit_q;
  fit_t                 fit_d;
  logic                 freq_q;
  logic                 freq_d;
  logic                 cal_go_q;
  logic                 cal_go_d;
  logic    [HAND_W-1:0] hand_q;
  logic    [HAND_W-1:0] hand_d;
  logic                 hand_on_q;
  logic                 hand_on_d;
  logic                 stage_q;
  logic    [ SUM_W-1:0] frames_q;
  logic    [   M_W-1:0] pidx_one_q;
  logic    [ LEN_W-1:0] len_q;
  valley_t              valleys_q;
  logic                 valley_q;
  logic                 early_q;

  // verilog_format: off
  localparam int unsigned STEP_FLOPS   = $bits(fwait_q) + $bits(fstep_due_q) + $bits(fit_q) +
                                         $bits(freq_q) + $bits(cal_go_q) + $bits(hand_q) +
                                         $bits(hand_on_q);
  localparam int unsigned SPAN_FLOPS   = $bits(stage_q) + $bits(frames_q) + $bits(pidx_one_q) +
                                         $bits(len_q) + $bits(valleys_q) + $bits(valley_q) +
                                         $bits(early_q);
  localparam int unsigned GATED_FLOPS  = STEP_FLOPS + SPAN_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Gain normalization
  // ===========================================================================

  // M + n, with n the reference valleys from the window's boundary, included,
  // to the report: M (1 + frames passed) + pidx + 1, or M when the report
  // comes before the boundary. The sum and its bit length are formed in the
  // cycle after the report, so the decision a cycle later reads a register.
  logic [  M_W-1:0] frame_m;
  seq_t             seq_diff;
  logic [      1:0] frames_passed;
  logic [SUM_W-1:0] frames_m;

  assign frame_m = (frame_m_i == '0) ? M_W'(256) : M_W'(frame_m_i);
  assign seq_diff = seq_i - win_seq_i;
  assign frames_passed = (seq_diff[7:2] != '0) ? 2'd3 : seq_diff[1:0];

  always_comb begin
    unique case (frames_passed)
      2'd0: frames_m = SUM_W'(frame_m);
      2'd1: frames_m = SUM_W'(frame_m) << 1;
      2'd2: frames_m = (SUM_W'(frame_m) << 1) + SUM_W'(frame_m);
      default: frames_m = SUM_W'(frame_m) << 2;
    endcase
  end

  // Bit length, the position of the leading one plus one
  function automatic logic [LEN_W-1:0] bit_length(logic [SUM_W-1:0] value);
    logic [LEN_W-1:0] len;
    len = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) begin
        len = LEN_W'(i + 1);
      end
    end
    return len;
  endfunction

  // ===========================================================================
  // Fit index
  // ===========================================================================

  // j of the window being decided, one past the last
  fit_t fit_next;

  assign fit_next = (fit_q == FIT_MAX) ? FIT_MAX : fit_q + 1'b1;


  // ===========================================================================
  // Steps and settling
  // ===========================================================================

  always_comb begin
    fwait_d = fwait_q;
    fstep_due_d = fstep_due_q;
    fit_d = fit_q;
    freq_d = freq_q;
    cal_go_d = cal_go_q;
    hand_d = hand_q;
    hand_on_d = hand_on_q;

    // Hand-over: track updates 0 to 31 use the acquire gains, stepped down
    if (lock_i) begin
      hand_d = '0;
      hand_on_d = 1'b1;
    end else if (trk_result_i && hand_on_q) begin
      hand_d = hand_q + 1'b1;
      hand_on_d = (hand_q != HAND_LAST);
    end

    // Phase step from step mode: the frame of the second window after it takes
    // the frequency step, over the drift of two frames
    if (phase_step_i) begin
      fwait_d = 1'b1;
      fit_d   = fit_t'(1);
      freq_d  = 1'b0;
    end else if (fit_advance_i) begin
      fit_d = fit_next;
    end

    if (fwait_take_i) begin
      fwait_d = 1'b0;
      fstep_due_d = 1'b1;
    end

    if (fstep_take_i || fstep_miss_i) begin
      fwait_d = 1'b0;
      fstep_due_d = 1'b0;
    end

    // Settled by the frequency step that follows a phase step. Every
    // frequency step starts the fit again at j = 3.
    if (fstep_done_i) begin
      fit_d = FIT_FSTEP;
      if (fstep_first_i) begin
        freq_d   = 1'b1;
        cal_go_d = 1'b1;
      end
    end

    if (clear_i) begin
      fwait_d = 1'b0;
      fstep_due_d = 1'b0;
      fit_d = '0;
      freq_d = 1'b0;
      hand_on_d = 1'b0;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic             gate_en;
  logic             clk_gated;
  logic [SUM_W-1:0] span;

  // The period index at the judgement already counts a valley in the cycle
  // after the report, which n leaves out
  assign span = frames_q + SUM_W'(pidx_one_q) - SUM_W'(valley_q);

  assign gate_en = judge_i || stage_q || phase_step_i || fwait_take_i || fstep_take_i || fstep_miss_i ||
      fstep_done_i || fit_advance_i || trk_result_i || lock_i || clear_i ||
      (off_i && cal_go_q);

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fwait_q <= 1'b0;
      fstep_due_q <= 1'b0;
      fit_q <= '0;
      freq_q <= 1'b0;
      cal_go_q <= 1'b0;
      hand_q <= '0;
      hand_on_q <= 1'b0;
      stage_q <= 1'b0;
      frames_q <= '0;
      pidx_one_q <= '0;
      len_q <= '0;
      valleys_q <= '0;
      valley_q <= 1'b0;
      early_q <= 1'b0;
    end else begin
      fwait_q <= fwait_d;
      fstep_due_q <= fstep_due_d;
      fit_q <= fit_d;
      freq_q <= freq_d;
      cal_go_q <= cal_go_d && !off_i;
      hand_q <= hand_d;
      hand_on_q <= hand_on_d;
      stage_q <= judge_i;
      if (judge_i) begin
        frames_q   <= seq_diff[7] ? '0 : frames_m;
        pidx_one_q <= seq_diff[7] ? frame_m : M_W'(pidx_i) + 1'b1;
        valley_q   <= valley_i && !seq_diff[7];
        early_q    <= committed_i || valley_i;
      end
      if (stage_q) begin
        len_q <= bit_length(span);
        valleys_q <= valley_t'(span - SUM_W'(frame_m));
      end
    end
  end

  // ===========================================================================
  // Gain step-down
  // ===========================================================================

  // Hand-over update h divides KP by 2^(1 + floor(h / 16)) and KI by 2, 4, 8
  // and 16 from h = 0, 4, 8 and 16 on.
  step_adj_t kp_adj;
  step_adj_t ki_adj;

  always_comb begin
    kp_adj = '0;
    ki_adj = '0;
    if (hand_on_q) begin
      kp_adj = hand_q[4] ? step_adj_t'(2) : step_adj_t'(1);
      if (hand_q[4]) begin
        ki_adj = step_adj_t'(4);
      end else if (hand_q[3]) begin
        ki_adj = step_adj_t'(3);
      end else if (hand_q[2]) begin
        ki_adj = step_adj_t'(2);
      end else begin
        ki_adj = step_adj_t'(1);
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign fwait_o = fwait_q;
  assign fstep_due_o = fstep_due_q;
  assign fit_o = fit_next;
  assign fit_ready_o = (fit_next >= fit_t'(FIT_MIN));
  assign valleys_o = valleys_q;
  assign early_o = early_q;
  assign freq_settled_o = freq_q;
  assign cal_go_o = cal_go_q;
  assign handover_o = hand_on_q;
  assign loop_adj_o = gain_adj_t'(len_q);
  assign kp_adj_o = kp_adj;
  assign ki_adj_o = ki_adj;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(a_fstep_after_phase_step, fstep_take_i |-> fstep_due_o, clk_i, rst_ni)
  `VP_ASSERT(a_settled_needs_go, freq_settled_o |-> cal_go_o, clk_i, rst_ni)
  `VP_ASSERT(a_fstep_once, fstep_take_i |=> !fstep_due_o, clk_i, rst_ni)
  `VP_ASSERT(a_fit_order, fwait_o |-> fit_q == fit_t'(1), clk_i, rst_ni)
  `VP_ASSERT(a_fstep_miss_pending, fstep_miss_i |-> fwait_o || fstep_due_o, clk_i, rst_ni)
  `VP_ASSERT(a_fstep_miss_ends, fstep_miss_i |=> !fwait_o && !fstep_due_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_outputs_known, {fstep_due_o, freq_settled_o, cal_go_o, loop_adj_o, kp_adj_o,
                                     ki_adj_o}, clk_i, rst_ni)

endmodule
