// =============================================================================
// vp_servo.sv : phase detector, PI loop and period word
// =============================================================================

`include "vp_assert.svh"

module vp_servo
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration
    input cfg_t cfg_i,
    input logic off_i,

    // A reference valley is committed and not yet passed
    input logic committed_i,

    // Job from the window
    input logic       req_valid_i,
    input servo_req_t req_i,

    // Result
    output logic       busy_o,
    output logic       done_o,
    output servo_res_t res_o,

    // Time base
    output period_t p_stage_o,
    output logic    step_o,
    output stime_t  step_val_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned MUL_A_W = 18;
  localparam int unsigned MUL_B_W = 18;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned ERR_W = 18;
  localparam int unsigned FREQ_W = 18;
  localparam int unsigned INTEG_W = 32;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned SLICE_W = ACC_W / 2;
  localparam int unsigned SCALED_W = MUL_P_W + PERIOD_FRAC_W;
  localparam int unsigned LOC_W = CORR_W + 2;

  localparam int unsigned CORR_SHIFT = 6;
  localparam int unsigned CORR_MUL_SHIFT = 22;
  localparam int unsigned CF_SHIFT = CORR_FRAC - FINE_W;
  localparam int unsigned FREQ_I_SHIFT = INTEG_W - FREQ_W;
  localparam int unsigned DIFF_W = INTEG_W + 1;
  localparam int unsigned PHASE_GAIN_W = 17;
  localparam int unsigned SLOPE_GAIN_W = 18;
  localparam int unsigned DRIFT_W = DIFF_W - 16;
  localparam int unsigned DW_W = 30;
  localparam int unsigned FRAME_LEN_W = 9;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned THRESH_W = 16;

  // Frequency and acquire steps: I grows by g e shifted by 18 + L_M, with
  // g = R(M) or g = (B_j R(M)) >> 18
  localparam logic [SHIFT_W-1:0] FSTEP_SHIFT = SHIFT_W'(18);
  localparam int unsigned RECIP_BASE = 17;

  // Step arithmetic shifts and rounding
  localparam int unsigned PHASE_SHIFT = 17;
  localparam int unsigned DRIFT_SHIFT = 16;
  localparam int unsigned VALLEY_SHIFT = 8;
  localparam int unsigned CARRY_W = DW_W - VALLEY_SHIFT;
  localparam logic [DW_W-1:0] VALLEY_HALF = DW_W'(1 << (VALLEY_SHIFT - 1));

  // Step-down of the lock-completing update, KP / 2 and KI / 2
  localparam step_adj_t LOCK_KP_ADJ = step_adj_t'(1);
  localparam step_adj_t LOCK_KI_ADJ = step_adj_t'(1);

  // ===========================================================================
  // Sequencer states
  // ===========================================================================

  typedef enum logic [4:0] {
    SV_IDLE      = 5'd0,
    SV_CORR_WAIT = 5'd1,
    SV_CORR_PROD = 5'd2,
    SV_CORR_ADD  = 5'd3,
    SV_ERR       = 5'd4,
    SV_CHECK     = 5'd17,
    SV_KI_MUL    = 5'd5,
    SV_KI_WAIT   = 5'd6,
    SV_KI_PROD   = 5'd7,
    SV_KI_TERM   = 5'd8,
    SV_I_LOW     = 5'd9,
    SV_I_HIGH    = 5'd10,
    SV_I_CLAMP   = 5'd11,
    SV_P_LOW     = 5'd12,
    SV_P_HIGH    = 5'd13,
    SV_KP_LOW    = 5'd14,
    SV_KP_HIGH   = 5'd15,
    SV_FINISH    = 5'd16,
    SV_STEP_WAIT = 5'd18,
    SV_STAGE     = 5'd19,
    SV_CF_MUL    = 5'd20,
    SV_CF_WAIT   = 5'd21,
    SV_CF_PROD   = 5'd22,
    SV_CF_ADD    = 5'd23
  } servo_state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Product times 2^(24 - shift), floored, saturated to the accumulator
  function automatic logic signed [ACC_W-1:0] scale_term(logic signed [MUL_P_W-1:0] product,
                                                         logic [5:0] shift);
    logic signed [SCALED_W-1:0] scaled;
    scaled = $signed({product, {PERIOD_FRAC_W{1'b0}}}) >>> shift;
    if (scaled[SCALED_W-1:ACC_W-1] == '0 || scaled[SCALED_W-1:ACC_W-1] == '1) begin
      return scaled[ACC_W-1:0];
    end
    return scaled[SCALED_W-1] ? {1'b1, {(ACC_W - 1) {1'b0}}} : {1'b0, {(ACC_W - 1) {1'b1}}};
  endfunction

  // Phase error saturated to 18 bits
  function automatic logic signed [ERR_W-1:0] saturate_err(stime_t value);
    if (value[TIME_W-1:ERR_W-1] == '0 || value[TIME_W-1:ERR_W-1] == '1) begin
      return value[ERR_W-1:0];
    end
    return value[TIME_W-1] ? {1'b1, {(ERR_W - 1) {1'b0}}} : {1'b0, {(ERR_W - 1) {1'b1}}};
  endfunction

  // Frequency product shifted right and saturated to 18 bits
  function automatic logic signed [FREQ_W-1:0] scale_freq(logic signed [MUL_P_W-1:0] product,
                                                          logic [5:0] shift);
    logic signed [MUL_P_W-1:0] shifted;
    shifted = product >>> shift;
    if (shifted[MUL_P_W-1:FREQ_W-1] == '0 || shifted[MUL_P_W-1:FREQ_W-1] == '1) begin
      return shifted[FREQ_W-1:0];
    end
    return shifted[MUL_P_W-1] ? {1'b1, {(FREQ_W - 1) {1'b0}}} : {1'b0, {(FREQ_W - 1) {1'b1}}};
  endfunction

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  // Flops behind the gate, the multiplier operands and stages included. The
  // valid flag and the multiplier's valid pipeline are left out, because only
  // assertions read them and synthesis removes all three.
  localparam int unsigned MUL_UPPER_W = 24;
  localparam int unsigned MUL_STAGE_FLOPS = MUL_P_W + MUL_UPPER_W + 1 + MUL_P_W;
  localparam int unsigned MUL_FLOPS = MUL_A_W + MUL_B_W + MUL_STAGE_FLOPS;
  localparam int unsigned SEQ_FLOPS = $bits(servo_state_e) + $bits(servo_job_e) + 9;
  // adj_q holds L alone, at most 9, so its top bit is constant. c_p reaches
  // only 2, and its upper bit equals that of c_i, so synthesis keeps one of its
  // three bits.
  localparam int unsigned ADJ_KEPT_FLOPS = GAIN_ADJ_W - 1 + 1 + STEP_ADJ_W;
  localparam int unsigned STEP_FLOPS = FIT_W + VALLEY_W + 4 + MUL_A_W + DRIFT_W + DW_W + CARRY_W;
  localparam int unsigned WORK_FLOPS = 2 * TIME_W + CORR_W + 2 * ACC_W + 2 + INTEG_W + 6 +
      ADJ_KEPT_FLOPS + 2 + STEP_FLOPS;
  localparam int unsigned RESULT_FLOPS = 2 * TIME_W + INTEG_W + FREQ_W + PERIOD_W + 5;
  localparam int unsigned GATED_FLOPS = MUL_FLOPS + SEQ_FLOPS + WORK_FLOPS + RESULT_FLOPS;

  servo_state_e state_d;
  servo_state_e state_q;
  logic         off_q;
  logic         done_q;
  period_t      period_q;
  logic         gate_en;
  logic         clk_gated;

  // Also open while CTRL.EN is clear and the period word differs from P_NOM
  assign gate_en = req_valid_i | (state_q != SV_IDLE) | done_q | (off_i ^ off_q) |
      (!cfg_i.en & (period_q != cfg_i.p_nom));

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // ===========================================================================
  // Gain selection
  // ===========================================================================

  servo_job_e               kind_d;
  servo_job_e               kind_q;
  logic                     fstep_q;
  logic                     acq_step_q;
  logic                     slope_step;
  logic                     handover_q;
  logic                     big_prev_q;
  logic                     restep_q;
  gain_adj_t                adj_q;
  step_adj_t                kp_adj_q;
  step_adj_t                ki_adj_q;
  logic                     lock_last_q;
  logic                     corr_valid_q;
  gain_t                    gain_i;
  gain_t                    gain_p;
  logic       [MUL_A_W-1:0] fstep_mant;

  vp_frame_recip_rom u_frame_recip (
      .frame_m_i(cfg_i.frame_m),
      .mant_o   (fstep_mant)
  );

  // Fit gains and the step inputs of the request
  fit_t                       fit_q;
  valley_t                    valleys_q;
  logic                       early_q;
  logic                       old_word_q;
  logic    [PHASE_GAIN_W-1:0] phase_gain;
  logic    [SLOPE_GAIN_W-1:0] slope_gain;
  logic    [     MUL_A_W-1:0] slope_q;

  vp_fit_gain_rom u_fit_gain (
      .fit_i       (fit_q),
      .phase_gain_o(phase_gain),
      .slope_gain_o(slope_gain)
  );

  // Both steps with the step arithmetic stage I, P and y
  assign slope_step = fstep_q | acq_step_q;

  // L_M = ceil(log2 M), the bit length of M - 1, with code 0 as M = 256
  logic [7:0] frame_m_less;
  gain_adj_t frame_log2;
  logic [FRAME_LEN_W-1:0] frame_len;

  assign frame_m_less = cfg_i.frame_m - 1'b1;
  assign frame_len = (cfg_i.frame_m == '0) ? FRAME_LEN_W'(256) : FRAME_LEN_W'(cfg_i.frame_m);

  always_comb begin
    frame_log2 = '0;
    for (int i = 0; i < 8; i++) begin
      if (frame_m_less[i]) begin
        frame_log2 = gain_adj_t'(i + 1);
      end
    end
    if (cfg_i.frame_m == '0) begin
      frame_log2 = gain_adj_t'(8);
    end
  end

  // A step replaces the integral gain by g and has no proportional term
  logic signed [MUL_P_W-1:0] mul_p;

  always_comb begin
    gain_i = (kind_q == SJ_ACQ || handover_q) ? cfg_i.ki_acq : cfg_i.ki_trk;
    gain_p = (kind_q == SJ_ACQ || handover_q) ? cfg_i.kp_acq : cfg_i.kp_trk;
    if (fstep_q) begin
      gain_i.mant  = fstep_mant;
      gain_i.shift = FSTEP_SHIFT;
      gain_p.mant  = '0;
    end else if (acq_step_q) begin
      gain_i.mant  = slope_q;
      gain_i.shift = FSTEP_SHIFT;
      gain_p.mant  = '0;
    end
  end

  // Register shift plus the normalization, saturated at 63
  function automatic logic [SHIFT_W-1:0] shift_sum(logic [SHIFT_W-1:0] shift, gain_adj_t adj,
                                                   step_adj_t step);
    logic [SHIFT_W:0] sum;
    sum = {1'b0, shift} + (SHIFT_W + 1)'(adj) + (SHIFT_W + 1)'(step);
    return sum[SHIFT_W] ? '1 : sum[SHIFT_W-1:0];
  endfunction

  // ===========================================================================
  // Multiplier operands
  // ===========================================================================

  // The operands are registered one state ahead, so the partial products of
  // the multiplier start from flops and not from the state decode. Every
  // product is read three cycles after its operands load.
  logic                      accept;
  logic signed [INTEG_W-1:0] integ_q;
  logic signed [ FREQ_W-1:0] freq_q;
  logic signed [INTEG_W-1:0] integ_new_q;
  stime_t                    err_q;
  logic        [ CORR_W-1:0] corr_q;
  logic                      mul_load;
  logic        [MUL_A_W-1:0] mul_a_d;
  logic        [MUL_A_W-1:0] mul_a_q;
  logic signed [MUL_B_W-1:0] mul_b_d;
  logic signed [MUL_B_W-1:0] mul_b_q;
  logic                      mul_valid_q;
  logic                      mul_valid_out;
  logic signed [ DIFF_W-1:0] integ_diff;

  assign accept = req_valid_i & (state_q == SV_IDLE) & !off_i;

  // I' - I of a step, 33 bits. Its top 17 bits are w, which needs no
  // saturation.
  logic signed [DRIFT_W-1:0] drift_q;
  logic                      phase_round_q;

  assign integ_diff = DIFF_W'(integ_new_q) - DIFF_W'(integ_q);

  always_comb begin
    mul_load = 1'b0;
    mul_a_d  = mul_a_q;
    mul_b_d  = mul_b_q;
    unique case (state_q)
      SV_IDLE: begin
        if (accept && req_i.kind != SJ_HOLD) begin
          mul_load = 1'b1;
          mul_a_d  = req_i.corr[CORR_W-1:CORR_SHIFT];
          mul_b_d  = freq_q;
        end
      end
      SV_CORR_WAIT: begin
        // B_j (R(M) - 2^17), because R(M) itself does not fit a signed operand
        if (kind_q == SJ_ACQ) begin
          mul_load = 1'b1;
          mul_a_d  = slope_gain;
          mul_b_d  = MUL_B_W'(fstep_mant[RECIP_BASE-1:0]);
        end
      end
      SV_KI_MUL: begin
        mul_load = 1'b1;
        mul_a_d  = gain_i.mant;
        mul_b_d  = saturate_err(err_q);
      end
      SV_KI_WAIT: begin
        if (acq_step_q) begin
          mul_load = 1'b1;
          mul_a_d  = MUL_A_W'(phase_gain);
          mul_b_d  = saturate_err(err_q);
        end
      end
      SV_I_HIGH: begin
        mul_load = 1'b1;
        mul_a_d  = gain_p.mant;
        mul_b_d  = saturate_err(err_q);
      end
      SV_P_LOW: begin
        if (slope_step) begin
          mul_load = 1'b1;
          mul_a_d  = cfg_i.recip.mant;
          mul_b_d  = integ_new_q[INTEG_W-1:FREQ_I_SHIFT];
        end
      end
      SV_P_HIGH: begin
        // I fits 32 bits, so its top 18 bits need no saturation
        if (kind_q != SJ_HOLD && !slope_step) begin
          mul_load = 1'b1;
          mul_a_d  = cfg_i.recip.mant;
          mul_b_d  = integ_new_q[INTEG_W-1:FREQ_I_SHIFT];
        end
      end
      SV_STEP_WAIT: begin
        mul_load = 1'b1;
        mul_a_d  = MUL_A_W'(valleys_q);
        mul_b_d  = MUL_B_W'(drift_q);
      end
      SV_STAGE: begin
        mul_load = 1'b1;
        mul_a_d  = MUL_A_W'(frame_len);
        mul_b_d  = MUL_B_W'(drift_q);
      end
      SV_CF_MUL: begin
        mul_load = 1'b1;
        mul_a_d  = corr_q[CORR_W-1:CORR_SHIFT];
        mul_b_d  = freq_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_gated) begin
    if (mul_load) begin
      mul_a_q <= mul_a_d;
      mul_b_q <= mul_b_d;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= mul_load;
    end
  end

  vp_mult18 #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mult (
      .clk_i  (clk_gated),
      .rst_ni (rst_ni),
      .valid_i(mul_valid_q),
      .a_i    (mul_a_q),
      .b_i    (mul_b_q),
      .valid_o(mul_valid_out),
      .p_o    (mul_p)
  );

  // ===========================================================================
  // Product scaling
  // ===========================================================================

  // Shift of the next product, loaded the state before it is read
  logic [5:0] shift_q;

  always_ff @(posedge clk_gated) begin
    if (state_q == SV_KI_PROD) begin
      shift_q <= slope_step ? shift_sum(gain_i.shift, frame_log2, '0) :
          shift_sum(gain_i.shift, adj_q, ki_adj_q);
    end else if (state_q == SV_P_LOW) begin
      shift_q <= shift_sum(gain_p.shift, adj_q, kp_adj_q);
    end else if (state_q == SV_KP_HIGH || state_q == SV_STEP_WAIT) begin
      shift_q <= cfg_i.recip.shift;
    end
  end

  logic signed [ACC_W-1:0] term;

  assign term = scale_term(mul_p, shift_q);

  // ===========================================================================
  // Step sums
  // ===========================================================================

  // Sums of the product register, each formed in its own state: g, and
  // d w + 2^7 with d = n + 1 when the first valley after the report took the
  // old word
  logic        [  MUL_A_W:0] slope_sum;
  logic signed [   DW_W-1:0] mul_low;
  logic signed [   DW_W-1:0] drift_sum;
  logic signed [   DW_W-1:0] drift_sum_q;
  logic signed [CARRY_W-1:0] carry_less_q;
  logic signed [CARRY_W-1:0] carry_less_d;
  logic                      carry_due;
  logic        [ VALLEY_W:0] periods_old;

  assign mul_low = mul_p[DW_W-1:0];
  assign slope_sum = (MUL_A_W + 1)'(mul_p[MUL_P_W-2:RECIP_BASE]) + (MUL_A_W + 1)'(slope_gain);
  assign drift_sum = mul_low + (old_word_q ? DW_W'(drift_q) : '0) + VALLEY_HALF;

  // The carry, ((d - M) w + 2^7) >>> 8, is d w + 2^7 less M w. It is held as
  // carry - 1, whose complement is -carry, so the next job adds it with the
  // e_full subtractor and without an adder of its own.
  assign periods_old = {1'b0, valleys_q} + (VALLEY_W + 1)'(old_word_q);
  assign carry_due = periods_old > (VALLEY_W + 1)'(frame_len);
  assign carry_less_d = carry_due ?
      CARRY_W'((drift_sum_q - mul_low - DW_W'(1 << VALLEY_SHIFT)) >>> VALLEY_SHIFT) : '1;

  // ===========================================================================
  // Correction to local fine steps
  // ===========================================================================

  logic signed [LOC_W-1:0] loc_rounded;
  logic signed [LOC_W-1:0] cf_d;

  // Rounded down, which cancels the half step of the truncated timestamp
  assign loc_rounded = LOC_W'(corr_q) + LOC_W'(mul_p >>> CORR_MUL_SHIFT);
  assign cf_d = loc_rounded >>> CF_SHIFT;

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // A sum is loaded into acc_q and add_q and formed one slice per cycle, least
  // significant first. Both registers rotate by a slice, so the adder always
  // reads their low slice and needs no operand select.
  logic [ACC_W-1:0] acc_d;
  logic [ACC_W-1:0] acc_q;
  logic [ACC_W-1:0] add_d;
  logic [ACC_W-1:0] add_q;
  logic             slice_en_d;
  logic             slice_en_q;
  logic             slice_high_d;
  logic             slice_high_q;
  logic [SLICE_W:0] slice_sum;
  logic             carry_q;
  logic             slice_ovf;
  logic             ovf_q;

  assign slice_sum = {1'b0, acc_q[SLICE_W-1:0]} + {1'b0, add_q[SLICE_W-1:0]} +
      {{SLICE_W{1'b0}}, slice_high_q & carry_q};

  // Signed overflow of the full sum, seen at the top slice
  assign slice_ovf = (acc_q[SLICE_W-1] == add_q[SLICE_W-1]) &&
      (slice_sum[SLICE_W-1] != acc_q[SLICE_W-1]);

  // ===========================================================================
  // Clamps
  // ===========================================================================

  logic                      acc_negative;
  logic                      acc_wide;
  logic signed [INTEG_W-1:0] acc_integ;
  logic signed [INTEG_W-1:0] integ_max;
  logic signed [INTEG_W-1:0] integ_min;
  logic signed [INTEG_W-1:0] integ_clamped;
  period_t                   period_clamped;

  // On overflow the true sign is the opposite of the stored one
  assign acc_negative = acc_q[ACC_W-1] ^ ovf_q;
  assign acc_wide = ovf_q || !(acc_q[ACC_W-1:INTEG_W-1] == '0 || acc_q[ACC_W-1:INTEG_W-1] == '1);
  assign acc_integ = acc_q[INTEG_W-1:0];
  assign integ_max = INTEG_W'(cfg_i.i_max);
  assign integ_min = -integ_max;

  always_comb begin
    if (acc_wide) begin
      integ_clamped = acc_negative ? integ_min : integ_max;
    end else if (!acc_integ[INTEG_W-1] && acc_integ[INTEG_W-2:0] > cfg_i.i_max) begin
      integ_clamped = integ_max;
    end else if (acc_integ[INTEG_W-1] && ~acc_integ[INTEG_W-2:0] >= cfg_i.i_max) begin
      integ_clamped = integ_min;
    end else begin
      integ_clamped = acc_integ;
    end
  end

  always_comb begin
    if (acc_negative) begin
      period_clamped = '0;
    end else if (ovf_q || acc_q[ACC_W-2:PERIOD_W] != '0) begin
      period_clamped = '1;
    end else begin
      period_clamped = acc_q[PERIOD_W-1:0];
    end
  end

  // ===========================================================================
  // Accumulator loads
  // ===========================================================================

  always_comb begin
    acc_d = acc_q;
    add_d = add_q;
    if (slice_en_q) begin
      acc_d = {slice_sum[SLICE_W-1:0], acc_q[ACC_W-1:SLICE_W]};
      add_d = add_q >> SLICE_W;
    end

    if (accept && req_i.kind == SJ_HOLD) begin
      // P_NOM + I
      acc_d = ACC_W'(cfg_i.p_nom);
      add_d = ACC_W'(integ_q);
    end else if (state_q == SV_KI_TERM) begin
      // I + term_i
      acc_d = ACC_W'(integ_q);
      add_d = term;
    end else if (state_q == SV_I_CLAMP) begin
      // P_NOM + clamped I
      acc_d = ACC_W'(cfg_i.p_nom);
      add_d = ACC_W'(integ_clamped);
    end else if (state_q == SV_P_HIGH && kind_q != SJ_HOLD) begin
      // term_p added to the sum that the slice completes
      add_d = term;
    end
  end

  // ===========================================================================
  // Re-step threshold
  // ===========================================================================

  // |e_full| >= 2 LOCK_THRESH, from the registered e_full. A negative error is
  // taken through its complement, -e = ~e + 1.
  logic [THRESH_W+1:0] step_thresh;
  logic [  TIME_W-1:0] err_mag;
  logic [THRESH_W+1:0] err_low;
  logic                err_big;

  assign step_thresh = {1'b0, cfg_i.lock_thresh, 1'b0};
  assign err_mag = err_q[TIME_W-1] ? ~err_q : err_q;
  assign err_low = {1'b0, err_mag[THRESH_W:0]} + (THRESH_W + 2)'(err_q[TIME_W-1]);
  assign err_big = (err_mag[TIME_W-1:THRESH_W+1] != '0) || (err_low >= step_thresh);

  // An acquire update over the threshold is a re-step, or a frequency step when
  // the accepted frame before it was a re-step on the threshold too and this
  // frame has CORR_VALID set. Without CORR_VALID a second jump is taken as
  // another hop delay, because hops can complete in consecutive frames. Below
  // it, the update that completes the lock takes the first hand-over pair,
  // and every other one becomes an acquire step.
  logic acq_check;
  logic to_restep;
  logic to_fstep;
  logic err_lock;
  logic lock_pair;
  logic to_acq_step;

  assign acq_check = (state_q == SV_CHECK) && (kind_q == SJ_ACQ) && !fstep_q;
  assign to_restep = acq_check && err_big && !(big_prev_q && corr_valid_q);
  assign to_fstep = acq_check && err_big && big_prev_q && corr_valid_q;

  assign err_lock = (err_mag[TIME_W-1:THRESH_W+1] == '0) &&
      (err_low < (THRESH_W + 2)'(cfg_i.lock_thresh));
  assign lock_pair = acq_check && lock_last_q && err_lock;
  assign to_acq_step = acq_check && !err_big && !(lock_last_q && err_lock);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SV_IDLE: begin
        if (accept) begin
          state_d = (req_i.kind == SJ_HOLD) ? SV_P_LOW : SV_CORR_WAIT;
        end
      end
      SV_CORR_WAIT: state_d = SV_CORR_PROD;
      SV_CORR_PROD: state_d = SV_CORR_ADD;
      SV_CORR_ADD: state_d = SV_ERR;
      SV_ERR:
      state_d = (kind_q == SJ_ACQ || restep_q) ? SV_CHECK :
                              (kind_q == SJ_STEP) ? SV_FINISH : SV_KI_MUL;
      SV_CHECK: state_d = (kind_q == SJ_STEP || to_restep) ? SV_FINISH : SV_KI_MUL;
      SV_KI_MUL: state_d = SV_KI_WAIT;
      SV_KI_WAIT: state_d = SV_KI_PROD;
      SV_KI_PROD: state_d = SV_KI_TERM;
      SV_KI_TERM: state_d = SV_I_LOW;
      SV_I_LOW: state_d = SV_I_HIGH;
      SV_I_HIGH: state_d = SV_I_CLAMP;
      SV_I_CLAMP: state_d = SV_P_LOW;
      SV_P_LOW: state_d = SV_P_HIGH;
      SV_P_HIGH: state_d = slope_step ? SV_STEP_WAIT : (kind_q == SJ_HOLD) ? SV_FINISH : SV_KP_LOW;
      SV_KP_LOW: state_d = SV_KP_HIGH;
      SV_KP_HIGH: state_d = SV_FINISH;
      SV_STEP_WAIT: state_d = SV_STAGE;
      SV_STAGE: state_d = SV_CF_MUL;
      SV_CF_MUL: state_d = SV_CF_WAIT;
      SV_CF_WAIT: state_d = SV_CF_PROD;
      SV_CF_PROD: state_d = SV_CF_ADD;
      SV_CF_ADD: state_d = SV_FINISH;
      SV_FINISH: state_d = SV_IDLE;
      default: state_d = SV_IDLE;
    endcase
    if (off_i) begin
      state_d = SV_IDLE;
    end
  end

  // An acquire update with a large error becomes a re-step
  assign kind_d = accept ? req_i.kind : to_restep ? SJ_STEP : kind_q;

  // The 32-bit subtractions load from flops decoded a state ahead, to keep
  // the state decode off their carry chains
  logic err_load_d;
  logic err_load_q;

  assign err_load_d = (accept && req_i.kind != SJ_HOLD) || (state_q == SV_CORR_WAIT) ||
      (state_q == SV_CORR_ADD);

  assign slice_en_d = state_d inside {SV_I_LOW, SV_I_HIGH, SV_P_LOW, SV_P_HIGH, SV_KP_LOW,
                                      SV_KP_HIGH};
  assign slice_high_d = state_d inside {SV_I_HIGH, SV_P_HIGH, SV_KP_HIGH};

  // ===========================================================================
  // Datapath registers
  // ===========================================================================

  // The request is registered as it comes. One subtractor without an operand
  // select forms ts - Zf, adds the carry and then forms e_full, because sub_q
  // holds Zf first, -carry from SV_CORR_PROD, c_f from SV_CORR_ADD on, and
  // c_f' of a step from SV_CF_ADD on.
  time_t sub_q;
  time_t err_diff;

  assign err_diff = err_q - sub_q;

  always_ff @(posedge clk_gated) begin
    if (accept) begin
      err_q <= req_i.ts;
      sub_q <= req_i.ref_time;
      corr_q <= req_i.corr;
      adj_q <= req_i.gain_adj;
      kp_adj_q <= req_i.kp_adj;
      ki_adj_q <= req_i.ki_adj;
      lock_last_q <= req_i.lock_last;
      corr_valid_q <= req_i.corr_valid;
      handover_q <= req_i.handover && (req_i.kind == SJ_TRK);
      fit_q <= req_i.fit;
      valleys_q <= req_i.valleys;
      early_q <= req_i.early;
    end else if (err_load_q) begin
      err_q <= err_diff;
    end

    if (lock_pair) begin
      kp_adj_q <= LOCK_KP_ADJ;
      ki_adj_q <= LOCK_KI_ADJ;
    end

    if (state_q == SV_CORR_WAIT) begin
      sub_q <= ~TIME_W'(carry_less_q);
    end
    if (state_q == SV_CORR_ADD || state_q == SV_CF_ADD) begin
      sub_q <= TIME_W'(cf_d);
    end

    // u of an acquire step is rounded as it is added to c_f
    if (state_q == SV_I_LOW) begin
      phase_round_q <= acq_step_q & mul_p[PHASE_SHIFT-1];
    end

    // g of an acquire step, (B_j (R(M) - 2^17) + B_j 2^17) >> 18
    if (state_q == SV_ERR) begin
      slope_q <= slope_sum[MUL_A_W:1];
    end

    // w, d w + 2^7 and the word of the first valley after the report
    if (state_q == SV_P_HIGH) begin
      drift_q <= integ_diff[DIFF_W-1:DRIFT_SHIFT];
    end
    if (state_q == SV_CF_MUL) begin
      old_word_q <= early_q || committed_i;
    end
    if (state_q == SV_CF_WAIT) begin
      drift_sum_q <= drift_sum;
    end

    acc_q <= acc_d;
    add_q <= add_d;

    if (slice_en_q && slice_high_q) begin
      ovf_q <= slice_ovf;
    end else if (slice_en_q) begin
      carry_q <= slice_sum[SLICE_W];
    end

    if (accept) begin
      integ_new_q <= integ_q;
    end else if (state_q == SV_I_CLAMP) begin
      integ_new_q <= integ_clamped;
    end
  end

  // ===========================================================================
  // Control and result registers
  // ===========================================================================

  stime_t e_full_q;
  stime_t step_val_q;
  stime_t step_first;
  stime_t step_cf;
  stime_t step_valley;
  logic   fstepped_q;
  logic   acq_stepped_q;
  logic   thr_step_q;
  logic   step_q;
  logic   stepped_q;

  // The step is summed in step_val_q as u, then + c_f, then + v, then - c_f'.
  // The sum is read only with step_o and done_o, after its last term.
  assign step_first = acq_step_q ? stime_t'(mul_p >>> PHASE_SHIFT) : err_q;
  assign step_cf = step_val_q + stime_t'(sub_q) + stime_t'(phase_round_q);
  assign step_valley = step_val_q +
      {{(TIME_W - DW_W + VALLEY_SHIFT) {drift_sum_q[DW_W-1]}}, drift_sum_q[DW_W-1:VALLEY_SHIFT]};

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SV_IDLE;
      slice_en_q <= 1'b0;
      err_load_q <= 1'b0;
      slice_high_q <= 1'b0;
      kind_q <= SJ_STEP;
      fstep_q <= 1'b0;
      acq_step_q <= 1'b0;
      stepped_q <= 1'b0;
      off_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= 1'b0;
      e_full_q <= '0;
      carry_less_q <= '1;
      step_val_q <= '0;
      restep_q <= 1'b0;
      fstepped_q <= 1'b0;
      acq_stepped_q <= 1'b0;
      thr_step_q <= 1'b0;
      big_prev_q <= 1'b0;
      integ_q <= '0;
      freq_q <= '0;
      period_q <= P_NOM_RESET;
    end else begin
      state_q <= state_d;
      slice_en_q <= slice_en_d;
      err_load_q <= err_load_d;
      slice_high_q <= slice_high_d;
      kind_q <= kind_d;
      if (accept) begin
        fstep_q <= req_i.fstep && (req_i.kind == SJ_ACQ);
        acq_step_q <= 1'b0;
        restep_q <= req_i.restep && (req_i.kind == SJ_STEP);
        thr_step_q <= 1'b0;
      end else if (to_restep) begin
        restep_q   <= 1'b1;
        thr_step_q <= 1'b1;
      end else if (to_fstep) begin
        fstep_q <= 1'b1;
      end else if (to_acq_step) begin
        acq_step_q <= 1'b1;
      end
      off_q  <= off_i;
      done_q <= 1'b0;
      step_q <= 1'b0;

      // Partial sums of the step
      if (state_q == SV_I_LOW && slope_step) begin
        step_val_q <= step_first;
      end
      if (state_q == SV_I_HIGH && slope_step) begin
        step_val_q <= step_cf;
      end
      if (state_q == SV_CF_PROD) begin
        step_val_q <= step_valley;
      end

      // Carry of a step to the next job, which clears it
      if (off_i || (accept && req_i.kind == SJ_HOLD) || state_q == SV_CORR_WAIT) begin
        carry_less_q <= '1;
      end else if (state_q == SV_CF_PROD) begin
        carry_less_q <= carry_less_d;
      end

      if (off_i) begin
        integ_q <= '0;
        freq_q <= '0;
        big_prev_q <= 1'b0;
        period_q <= cfg_i.p_nom;
      end else if (off_q) begin
        period_q <= cfg_i.p_nom;
      end else if (state_q == SV_STAGE) begin
        // A step stages its word ahead of the step value
        integ_q  <= integ_new_q;
        period_q <= period_clamped;
        freq_q   <= scale_freq(mul_p, shift_q);
      end else if (state_q == SV_FINISH) begin
        done_q <= 1'b1;
        if (kind_q != SJ_HOLD) begin
          e_full_q <= err_q;
        end

        // A phase step and a re-step move by e_full
        step_val_q <= slope_step ? step_val_q - sub_q : err_q;
        if (kind_q != SJ_HOLD) begin
          big_prev_q <= thr_step_q;
        end
        stepped_q <= (kind_q == SJ_STEP) || slope_step;
        fstepped_q <= fstep_q;
        acq_stepped_q <= acq_step_q;
        if (kind_q == SJ_STEP || slope_step) begin
          step_q <= 1'b1;
        end
        if (kind_q != SJ_STEP && !slope_step) begin
          integ_q  <= integ_new_q;
          period_q <= period_clamped;
        end
        if (kind_q inside {SJ_ACQ, SJ_TRK} && !slope_step) begin
          freq_q <= scale_freq(mul_p, shift_q);
        end
      end

      // The status reads this register, which takes P_NOM from the first cycle
      // with CTRL.EN clear, one ahead of OFF, and stages no word of a job that
      // finishes then. A P_NOM write in OFF reaches it a cycle after the time
      // base, and no APB access can fall in that cycle.
      if (!cfg_i.en) begin
        period_q <= cfg_i.p_nom;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The period follows P_NOM in OFF and in the cycle that leaves it
  assign p_stage_o = (off_i | off_q) ? cfg_i.p_nom : period_q;

  assign busy_o = (state_q != SV_IDLE);
  assign done_o = done_q;
  assign step_o = step_q;
  assign step_val_o = step_val_q;

  assign res_o.stepped = stepped_q;
  assign res_o.fstep = fstepped_q;
  assign res_o.acq_step = acq_stepped_q;
  assign res_o.step_val = step_val_q;
  assign res_o.e_full = e_full_q;
  assign res_o.integ = integ_q;
  assign res_o.freq_est = freq_q;
  assign res_o.period = period_q;

  // ===========================================================================
  // Unused signals
  // ===========================================================================

  logic unused_signals;

  assign unused_signals = ^{
    req_i.seq,
    cfg_i.gate_en,
    cfg_i.win,
    cfg_i.win_grow,
    cfg_i.guard,
    cfg_i.holdover_limit,
    cfg_i.lock_count,
    cfg_i.phase_base,
    cfg_i.mode,
    cfg_i.dt_h,
    cfg_i.dt_l,
    cfg_i.min_pulse,
    cfg_i.cal_start,
    cfg_i.cal_log2,
    cfg_i.cal_retry,
    cfg_i.cal_timeout,
    cfg_i.hop_default,
    integ_diff[DRIFT_SHIFT-1:0],
    slope_sum[0],
    mul_valid_out
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  logic product_due;
  logic slice_state;
  logic slice_high_state;

  assign product_due = (state_q inside {SV_CORR_ADD, SV_KI_TERM, SV_STAGE, SV_CF_WAIT, SV_CF_PROD,
                                        SV_CF_ADD}) ||
      (state_q == SV_ERR && kind_q == SJ_ACQ) || (state_q == SV_I_LOW && acq_step_q) ||
      (state_q == SV_P_HIGH && kind_q inside {SJ_ACQ, SJ_TRK}) ||
      (state_q == SV_FINISH && kind_q inside {SJ_ACQ, SJ_TRK} && !slope_step);
  assign slice_state = state_q inside {SV_I_LOW, SV_I_HIGH, SV_P_LOW, SV_P_HIGH, SV_KP_LOW,
                                       SV_KP_HIGH};
  assign slice_high_state = state_q inside {SV_I_HIGH, SV_P_HIGH, SV_KP_HIGH};
`endif

  `VP_ASSERT(ReqOnlyWhenIdle, req_valid_i |-> !busy_o, clk_i, rst_ni)
  `VP_ASSERT(DoneInTime, accept |-> ##[1:SERVO_MAX_CYCLES] (done_o || off_i), clk_i, rst_ni)
  `VP_ASSERT(DonePulse, done_o |=> !done_o, clk_i, rst_ni)
  `VP_ASSERT(StepOnlyForStep, step_o |-> done_o && (kind_q == SJ_STEP || slope_step), clk_i, rst_ni)
  `VP_ASSERT(FstepOnlyAcq, fstep_q && busy_o |-> kind_q == SJ_ACQ, clk_i, rst_ni)
  `VP_ASSERT(AcqStepOnlyAcq, acq_step_q && busy_o |-> kind_q == SJ_ACQ && !fstep_q, clk_i, rst_ni)
  `VP_ASSERT(AcqStepWithoutLock, lock_pair |-> !to_acq_step, clk_i, rst_ni)
  `VP_ASSERT(IntegInRange,
             state_q == SV_I_CLAMP |-> integ_clamped <= integ_max && integ_clamped >= integ_min,
             clk_i, rst_ni)
  `VP_ASSERT(ProductReady, product_due |-> mul_valid_out, clk_i, rst_ni)
  `VP_ASSERT(SliceMatchesState, slice_en_q == slice_state && slice_high_q == slice_high_state,
             clk_i, rst_ni)
  `VP_ASSERT(OffIdle, off_q |-> state_q == SV_IDLE && !done_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(StepKnown, step_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PeriodKnown, p_stage_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(ResultKnown, done_o ? res_o : '0, clk_i, rst_ni)
  `VP_COVER(CoverIntegClamp, state_q == SV_I_CLAMP && integ_clamped != acc_integ, clk_i, rst_ni)
  `VP_COVER(CoverPeriodClamp, state_q == SV_FINISH && period_clamped != acc_q[PERIOD_W-1:0], clk_i,
            rst_ni)
  `VP_COVER(CoverAbandon, busy_o && off_i, clk_i, rst_ni)

endmodule
