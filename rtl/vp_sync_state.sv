// =============================================================================
// vp_sync_state.sv : sync state, window outcomes and servo jobs
// =============================================================================

`include "vp_assert.svh"

module vp_sync_state
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration
    input logic        en_i,
    input logic [19:0] win_i,
    input logic [ 7:0] holdover_limit_i,

    // Receiver report
    input  logic       rx_done_i,
    input  logic       judge_i,
    input  logic       sync_ok_i,
    input  rx_result_t res_i,
    input  time_t      res_zf_i,
    input  seq_t       res_seq_i,
    input  time_t      res_arrival_i,
    input  logic       tdc_miss_i,
    input  logic       code_err_i,
    input  logic       crc_err_i,
    output logic       rx_want_o,
    output logic       rx_keep_o,

    // Windows
    input  logic         rec_valid_i,
    input  logic         span_open_next_i,
    input  logic         span_rej_i,
    input  logic         span_done_i,
    input  logic         span_accept_i,
    input  time_t        span_zf_i,
    input  seq_t         span_seq_i,
    input  time_t        span_pred_i,
    input  logic  [19:0] span_win_i,
    input  logic  [19:0] span_weff_grow_i,
    input  logic  [19:0] span_win_grow_i,
    input  time_t        span_arrival_i,
    output logic         windows_on_o,
    output logic         span_ready_o,
    output logic         span_ack_o,
    output logic         queue_flush_o,
    output logic         queue_move_o,

    // Lock count
    input  logic lock_i,
    input  logic lock_busy_i,
    output logic loop_result_o,
    output logic lock_counts_o,
    output logic lock_clear_o,

    // Acquisition
    input  logic      fwait_i,
    input  logic      fstep_due_i,
    input  fit_t      fit_i,
    input  logic      fit_ready_i,
    input  valley_t   valleys_i,
    input  logic      early_i,
    input  logic      handover_i,
    input  logic      lock_last_i,
    input  gain_adj_t loop_adj_i,
    input  step_adj_t kp_adj_i,
    input  step_adj_t ki_adj_i,
    output logic      phase_step_o,
    output logic      fwait_take_o,
    output logic      fstep_take_o,
    output logic      fstep_miss_o,
    output logic      fstep_done_o,
    output logic      fit_advance_o,
    output logic      trk_result_o,
    output logic      acq_clear_o,

    // Servo
    output logic       servo_req_valid_o,
    output servo_req_t servo_req_o,
    input  logic       servo_done_i,
    input  servo_res_t servo_res_i,

    // Time base and planner
    output logic       seq_load_o,
    output logic       load_late_o,
    output logic       fresh_o,
    output seq_t       seq_val_o,
    output seq_t       seq_ref_o,
    output logic       rpt_valid_o,
    output frame_rpt_t rpt_o,

    // State
    output sync_state_e        state_o,
    output logic               locked_o,
    output logic               stepped_o,
    output stime_t             arrival_o,
    output logic        [19:0] weff_o,
    output logic               decide_o,
    output events_t            events_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned HALF_W = TIME_W / 2;

  typedef enum logic [1:0] {
    JOB_IDLE    = 2'd0,
    JOB_DECIDE  = 2'd1,
    JOB_SERVO   = 2'd2,
    JOB_STEPPED = 2'd3
  } job_state_e;

  typedef enum logic [1:0] {
    OUT_STEP   = 2'd0,
    OUT_ACCEPT = 2'd1,
    OUT_MISS   = 2'd2
  } outcome_e;

  // ===========================================================================
  // Gated state
  // ===========================================================================

  // Sync state
  sync_state_e               state_q;
  sync_state_e               state_d;
  logic                      locked_q;
  logic                      locked_d;
  logic                      stepped_q;
  logic                      stepped_d;
  logic                      step_cv_q;
  logic                      step_cv_d;
  logic        [COUNT_W-1:0] miss_cnt_q;
  logic        [COUNT_W-1:0] miss_cnt_d;
  stime_t                    arrival_q;
  stime_t                    arrival_d;
  logic        [  WIN_W-1:0] weff_q;
  logic        [  WIN_W-1:0] weff_d;

  // Job sequencer
  job_state_e                job_state_q;
  job_state_e                job_state_d;
  outcome_e                  outcome_q;
  outcome_e                  outcome_d;
  logic                      job_q;
  logic                      job_d;
  logic        [ HALF_W-1:0] err_hi_q;
  logic        [ HALF_W-1:0] err_hi_d;
  time_t                     step_arr_q;
  time_t                     step_arr_d;
  logic        [   HALF_W:0] step_lo_q;
  logic        [   HALF_W:0] step_lo_d;

  // Servo job, sequence load and planner report
  servo_req_t                req_q;
  servo_req_t                req_d;
  logic                      req_valid_q;
  logic                      req_valid_d;
  logic                      seq_load_q;
  logic                      seq_load_d;
  logic                      load_late_q;
  logic                      load_late_d;
  logic                      fresh_q;
  logic                      fresh_d;
  seq_t                      seq_val_q;
  seq_t                      seq_val_d;
  seq_t                      seq_ref_q;
  seq_t                      seq_ref_d;
  frame_rpt_t                rpt_q;
  frame_rpt_t                rpt_d;
  logic                      rpt_arm_q;
  logic                      rpt_arm_d;
  logic                      rpt_valid_q;
  logic                      rpt_valid_d;
  events_t                   events_q;
  events_t                   events_d;

  // Events that the window raises, the others held at zero
  localparam events_t WINDOW_EVENTS = events_t'((1 << EV_LOCK) | (1 << EV_HOLDOVER) |
                                                (1 << EV_LOS) | (1 << EV_SEQ_JUMP) |
                                                (1 << EV_CRC_ERR) | (1 << EV_CODE_ERR) |
                                                (1 << EV_WIN_REJ) | (1 << EV_TDC_MISS) |
                                                (1 << EV_MISS));

  // Flop count behind the gate, for the power figures. It leaves out the event
  // bits of other units and the report's reserved command bit, whose flops
  // synthesis removes as constant or unread. The request's L is at most 9, so
  // the top bit of its gain shift is constant, and c_p reaches only 2, with its
  // upper bit equal to that of c_i, so three more of its flops go.
  localparam int unsigned ADJ_CONST_FLOPS = 3;

  // verilog_format: off
  localparam int unsigned STATE_FLOPS  = $bits(state_q) + $bits(locked_q) + $bits(stepped_q) +
                                         $bits(step_cv_q) + $bits(miss_cnt_q) +
                                         $bits(arrival_q) + $bits(weff_q);
  localparam int unsigned JOB_FLOPS    = $bits(job_state_q) + $bits(outcome_q) + $bits(job_q) +
                                         $bits(err_hi_q) + $bits(step_arr_q) + $bits(step_lo_q);
  localparam int unsigned OUT_FLOPS    = $bits(req_q) - ADJ_CONST_FLOPS + $bits(req_valid_q) +
                                         $bits(seq_load_q) +
                                         $bits(load_late_q) + $bits(fresh_q) + $bits(seq_val_q) +
                                         $bits(seq_ref_q) + $bits(rpt_q) -
                                         $bits(rpt_q.cmd.rsvd) + $bits(rpt_arm_q) +
                                         $bits(rpt_valid_q) + $countones(WINDOW_EVENTS);
  localparam int unsigned GATED_FLOPS  = STATE_FLOPS + JOB_FLOPS + OUT_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Report judgement
  // ===========================================================================

  logic step_mode;
  logic step_take;
  logic windows_on;
  logic job_busy;
  logic decide;

  // Before the step, any CRC-valid SYNC frame takes it
  assign step_mode = (state_q == ST_LOS) || ((state_q == ST_ACQUIRE) && !stepped_q);
  assign step_take = judge_i && sync_ok_i && step_mode && (job_state_q == JOB_IDLE);
  assign windows_on = stepped_q &&
      ((state_q == ST_ACQUIRE) || (state_q == ST_TRACK) || (state_q == ST_HOLDOVER));

  // A decision waits until the previous job and its result stages are done
  assign job_busy = job_q || lock_busy_i;
  assign decide = (job_state_q == JOB_DECIDE) && !job_busy;

  // ===========================================================================
  // Loop results
  // ===========================================================================

  logic loop_result;

  // A result that the servo turned into a re-step or a frequency step is no
  // loop result. An acquire step is, because it counts toward the lock.
  assign loop_result = servo_done_i && job_q && (!servo_res_i.stepped || servo_res_i.acq_step) &&
      ((req_q.kind == SJ_ACQ) || (req_q.kind == SJ_TRK));

  // ===========================================================================
  // Strobes of the next-state logic
  // ===========================================================================

  logic                rx_want;
  logic                queue_flush;
  logic                queue_move;
  logic                span_ack;
  logic                lock_clear;
  logic                phase_step;
  logic                fwait_take;
  logic                fstep_take;
  logic                fstep_miss;
  logic                fstep_done;
  logic                fit_advance;
  logic                acq_clear;

  // ===========================================================================
  // Decision arithmetic
  // ===========================================================================

  logic                is_jump;
  logic                restep;
  time_t               step_arrival;
  logic  [COUNT_W-1:0] miss_cnt_inc;
  logic                limit_hit;

  assign is_jump = (outcome_q == OUT_ACCEPT) && (res_i.frame.seq != span_seq_i);
  assign restep = (state_q == ST_ACQUIRE) && (res_i.frame.corr_valid != step_cv_q);

  // Step arrival in two halves, the lower one registered with its borrow
  assign step_arrival = {
    step_arr_q[TIME_W-1:HALF_W] - err_hi_q - HALF_W'(step_lo_q[HALF_W]), step_lo_q[HALF_W-1:0]
  };

  assign miss_cnt_inc = (miss_cnt_q == '1) ? miss_cnt_q : miss_cnt_q + 1'b1;

  // A step that the servo took in place of an acquire update
  logic step_conv;

  assign step_conv = (req_q.kind == SJ_ACQ) && !req_q.fstep;
  assign limit_hit = (miss_cnt_inc >= holdover_limit_i);


  // ===========================================================================
  // Next state
  // ===========================================================================

  logic enter_los;
  logic no_update;

  always_comb begin
    state_d = state_q;
    locked_d = locked_q;
    stepped_d = stepped_q;
    step_cv_d = step_cv_q;
    miss_cnt_d = miss_cnt_q;
    arrival_d = arrival_q;
    weff_d = weff_q;
    job_state_d = job_state_q;
    outcome_d = outcome_q;
    job_d = job_q;
    err_hi_d = err_hi_q;
    step_arr_d = step_arr_q;
    step_lo_d = step_lo_q;
    req_d = req_q;
    seq_val_d = seq_val_q;
    seq_ref_d = seq_ref_q;
    rpt_d = rpt_q;


    req_valid_d = 1'b0;
    seq_load_d = 1'b0;
    load_late_d = seq_load_q;
    fresh_d = fresh_q && !rec_valid_i;
    rpt_arm_d = 1'b0;
    rpt_valid_d = rpt_arm_q;
    events_d = '0;

    queue_flush = 1'b0;
    queue_move = 1'b0;
    span_ack = 1'b0;
    enter_los = 1'b0;
    no_update = 1'b0;
    lock_clear = 1'b0;
    phase_step = 1'b0;
    fwait_take = 1'b0;
    fstep_take = 1'b0;
    fstep_miss = 1'b0;
    fstep_done = 1'b0;
    fit_advance = 1'b0;
    acq_clear = 1'b0;

    // -------------------------------------------------------------------------
    // Receiver reports
    // -------------------------------------------------------------------------

    // One error per rejected frame, in order of precedence
    events_d[EV_TDC_MISS] = tdc_miss_i;
    events_d[EV_CODE_ERR] = code_err_i;
    events_d[EV_CRC_ERR] = crc_err_i;

    if (span_rej_i) begin
      events_d[EV_WIN_REJ] = 1'b1;
    end

    // -------------------------------------------------------------------------
    // Job sequencer
    // -------------------------------------------------------------------------

    unique case (job_state_q)
      JOB_IDLE: begin
        if (step_take) begin
          outcome_d   = OUT_STEP;
          job_state_d = JOB_DECIDE;
        end else if (span_done_i) begin
          outcome_d   = span_accept_i ? OUT_ACCEPT : OUT_MISS;
          job_state_d = JOB_DECIDE;
        end
      end

      // Decision waits for the previous job to finish
      JOB_DECIDE: begin
      end

      // An acquire update may come back as a re-step
      JOB_SERVO: begin
        if (servo_done_i) begin
          job_state_d = servo_res_i.stepped ? JOB_STEPPED : JOB_IDLE;
        end
      end

      // Step taken: A becomes ts - Zf less the step. A step from a window keeps
      // the queued boundaries, which move with the carrier, and a phase step
      // from step mode starts the queue again from the records that follow it.
      // A step of the servo had its sequence load and report at the decision.
      // An acquire step goes on to the lock count instead of restarting it.
      JOB_STEPPED: begin
        arrival_d = stime_t'(step_arrival);
        queue_flush = (outcome_q == OUT_STEP);
        queue_move = (outcome_q != OUT_STEP);
        fresh_d = 1'b1;
        seq_load_d = !step_conv;
        rpt_arm_d = !step_conv;
        stepped_d = 1'b1;
        step_cv_d = req_q.corr_valid;
        weff_d = win_i;
        miss_cnt_d = '0;
        lock_clear = !servo_res_i.acq_step;
        fstep_done = servo_res_i.fstep;
        job_state_d = JOB_IDLE;
      end

      default: begin
        job_state_d = JOB_IDLE;
      end
    endcase

    // -------------------------------------------------------------------------
    // Window outcome: one servo job each
    // -------------------------------------------------------------------------

    if (decide) begin
      span_ack = (outcome_q != OUT_STEP);
      req_valid_d = 1'b1;
      req_d.fstep = 1'b0;
      req_d.restep = 1'b0;
      req_d.handover = handover_i;
      req_d.lock_last = lock_last_i && fit_ready_i && res_i.frame.corr_valid &&
          (state_q == ST_ACQUIRE);
      req_d.fit = fit_i;
      req_d.valleys = valleys_i;
      req_d.early = early_i;
      req_d.gain_adj = loop_adj_i;
      req_d.kp_adj = kp_adj_i;
      req_d.ki_adj = ki_adj_i;
      req_d.ts = res_i.ts;
      req_d.corr = res_i.frame.corr;
      req_d.ref_time = span_zf_i;
      req_d.seq = res_i.frame.seq;
      req_d.corr_valid = res_i.frame.corr_valid;
      rpt_d.acquire = (state_q == ST_ACQUIRE) || (state_q == ST_LOS);
      rpt_d.seq_jump = is_jump;
      rpt_d.win_seq = span_seq_i;
      rpt_d.n_active = res_i.frame.n_active;
      rpt_d.cmd = res_i.frame.cmd;
      seq_val_d = res_i.frame.seq;
      seq_ref_d = span_seq_i;

      unique case (outcome_q)
        // Referred to the most recent local boundary before the report
        OUT_STEP: begin
          req_d.kind = SJ_STEP;
          req_d.ref_time = res_zf_i;
          step_arr_d = res_arrival_i;
          seq_ref_d = res_seq_i;
          rpt_d.win_seq = res_i.frame.seq;
          phase_step = 1'b1;
          if (state_q == ST_LOS) begin
            state_d   = ST_ACQUIRE;
            stepped_d = 1'b0;
          end
        end

        OUT_ACCEPT: begin
          miss_cnt_d = '0;
          if (is_jump) begin
            events_d[EV_SEQ_JUMP] = 1'b1;
          end
          if (state_q == ST_ACQUIRE) begin
            weff_d = span_win_i;
            step_arr_d = span_arrival_i;
            fit_advance = 1'b1;
            if ((fwait_i || fstep_due_i) && restep) begin
              // The correction gained or lost the hop delays, so the frequency
              // step would read them as drift. Set A only and wait for a new
              // phase step, as after a miss but without its event and count.
              req_d.kind = SJ_HOLD;
              arrival_d  = stime_t'(span_arrival_i);
              seq_load_d = is_jump;
              rpt_arm_d  = 1'b1;
              stepped_d  = 1'b0;
              fstep_miss = 1'b1;
            end else if (fwait_i) begin
              // First window after the phase step: the arrival only, P held
              req_d.kind = SJ_HOLD;
              arrival_d  = stime_t'(span_arrival_i);
              seq_load_d = is_jump;
              rpt_arm_d  = 1'b1;
              fwait_take = 1'b1;
            end else if (fstep_due_i) begin
              req_d.kind = SJ_ACQ;
              req_d.fstep = 1'b1;
              rpt_d.win_seq = res_i.frame.seq;
              fstep_take = 1'b1;
            end else if (restep) begin
              req_d.kind = SJ_STEP;
              req_d.restep = 1'b1;
              rpt_d.win_seq = res_i.frame.seq;
            end else begin
              // Acquire step, re-step on the threshold, frequency step, or the
              // update that completes the lock, as the servo finds
              req_d.kind = SJ_ACQ;
              arrival_d  = stime_t'(span_arrival_i);
              seq_load_d = is_jump;
              rpt_arm_d  = 1'b1;
            end
          end else begin
            arrival_d  = stime_t'(span_arrival_i);
            seq_load_d = is_jump;
            rpt_arm_d  = 1'b1;
            if (res_i.frame.corr_valid) begin
              req_d.kind = SJ_TRK;
              weff_d = span_win_i;
              state_d = ST_TRACK;
            end else begin
              req_d.kind = SJ_HOLD;
              weff_d = span_win_grow_i;
              no_update = 1'b1;
            end
          end
        end

        default: begin
          req_d.kind = SJ_HOLD;
          req_d.ts = span_pred_i;
          req_d.corr = '0;
          req_d.seq = span_seq_i;
          req_d.corr_valid = 1'b0;
          events_d[EV_MISS] = 1'b1;
          weff_d = span_weff_grow_i;
          if (state_q == ST_ACQUIRE) begin
            lock_clear  = 1'b1;
            fit_advance = 1'b1;
            miss_cnt_d  = miss_cnt_inc;
            enter_los   = limit_hit;
            // A window before the frequency step missed, so wait for a step again
            if (fwait_i || fstep_due_i) begin
              stepped_d  = 1'b0;
              fstep_miss = 1'b1;
            end
          end else begin
            no_update = 1'b1;
          end
        end
      endcase

      // TRACK and HOLDOVER count outcomes without update
      if (no_update) begin
        miss_cnt_d = miss_cnt_inc;
        if (limit_hit) begin
          enter_los = 1'b1;
        end else if (state_q == ST_TRACK) begin
          state_d = ST_HOLDOVER;
          events_d[EV_HOLDOVER] = 1'b1;
        end
      end
      job_d = 1'b1;
      job_state_d = (req_d.kind == SJ_STEP || req_d.kind == SJ_ACQ) ? JOB_SERVO : JOB_IDLE;
    end

    // -------------------------------------------------------------------------
    // Loop results: lock, then frequency settling
    // -------------------------------------------------------------------------

    if (servo_done_i) begin
      job_d = 1'b0;
      err_hi_d = servo_res_i.step_val[TIME_W-1:HALF_W];
      step_lo_d = {1'b0, step_arr_q[HALF_W-1:0]} - {1'b0, servo_res_i.step_val[HALF_W-1:0]};
    end

    if (lock_i && (state_q == ST_ACQUIRE)) begin
      miss_cnt_d = '0;
      state_d = ST_TRACK;
      locked_d = 1'b1;
      events_d[EV_LOCK] = 1'b1;
    end


    // -------------------------------------------------------------------------
    // Loss of signal
    // -------------------------------------------------------------------------

    if (enter_los) begin
      state_d = ST_LOS;
      locked_d = 1'b0;
      acq_clear = 1'b1;
      miss_cnt_d = '0;
      queue_flush = 1'b1;
      events_d[EV_LOS] = 1'b1;
    end

    // -------------------------------------------------------------------------
    // Receiver wanted on: always in ACQUIRE and LOS, else during the window. The
    // state is taken from its register, to keep the decision off the enable.
    // -------------------------------------------------------------------------

    rx_want = (state_q == ST_OFF) || (state_q == ST_ACQUIRE) || (state_q == ST_LOS) ||
        span_open_next_i;

    // -------------------------------------------------------------------------
    // Off and enable
    // -------------------------------------------------------------------------

    if (!en_i) begin
      state_d = ST_OFF;
      locked_d = 1'b0;
      stepped_d = 1'b0;
      miss_cnt_d = '0;
      lock_clear = 1'b1;
      acq_clear = 1'b1;
      job_state_d = JOB_IDLE;
      req_valid_d = 1'b0;
      job_d = 1'b0;
      seq_load_d = 1'b0;
      rpt_arm_d = 1'b0;
      rpt_valid_d = 1'b0;
      fresh_d = 1'b0;
      events_d[EV_LOCK] = 1'b0;
      events_d[EV_HOLDOVER] = 1'b0;
      events_d[EV_LOS] = 1'b0;
      events_d[EV_SEQ_JUMP] = 1'b0;
      events_d[EV_MISS] = 1'b0;
      events_d[EV_WIN_REJ] = 1'b0;
    end else if (state_q == ST_OFF) begin
      state_d   = ST_ACQUIRE;
      stepped_d = 1'b0;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic clk_gated;

  // Open for reports, window outcomes, servo results, state changes and pulses
  assign gate_en = rx_done_i || judge_i || rec_valid_i || servo_done_i || span_rej_i ||
      (job_state_q == JOB_DECIDE) || (job_state_q == JOB_STEPPED) ||
      ((job_state_q == JOB_IDLE) && span_done_i) || (en_i != (state_q != ST_OFF)) ||
      (events_q != '0) || req_valid_q || seq_load_q || load_late_q ||
      lock_i || rpt_arm_q || rpt_valid_q;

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
      state_q <= ST_OFF;
      locked_q <= 1'b0;
      stepped_q <= 1'b0;
      step_cv_q <= 1'b0;
      miss_cnt_q <= '0;
      arrival_q <= '0;
      weff_q <= '0;
      job_state_q <= JOB_IDLE;
      outcome_q <= OUT_MISS;
      job_q <= 1'b0;
      err_hi_q <= '0;
      step_arr_q <= '0;
      step_lo_q <= '0;
      req_q <= '0;
      req_valid_q <= 1'b0;
      seq_load_q <= 1'b0;
      load_late_q <= 1'b0;
      fresh_q <= 1'b0;
      seq_val_q <= '0;
      seq_ref_q <= '0;
      rpt_q <= '0;
      rpt_arm_q <= 1'b0;
      rpt_valid_q <= 1'b0;
      events_q <= '0;
    end else begin
      state_q <= state_d;
      locked_q <= locked_d;
      stepped_q <= stepped_d;
      step_cv_q <= step_cv_d;
      miss_cnt_q <= miss_cnt_d;
      arrival_q <= arrival_d;
      weff_q <= weff_d;
      job_state_q <= job_state_d;
      outcome_q <= outcome_d;
      job_q <= job_d;
      err_hi_q <= err_hi_d;
      step_arr_q <= step_arr_d;
      step_lo_q <= step_lo_d;
      req_q <= req_d;
      req_valid_q <= req_valid_d;
      seq_load_q <= seq_load_d;
      load_late_q <= load_late_d;
      fresh_q <= fresh_d;
      seq_val_q <= seq_val_d;
      seq_ref_q <= seq_ref_d;
      rpt_q <= rpt_d;
      rpt_arm_q <= rpt_arm_d;
      rpt_valid_q <= rpt_valid_d;
      events_q <= events_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // A report during a decision is not taken, so the decision keeps its frame
  assign rx_want_o = rx_want;
  assign rx_keep_o = (job_state_q == JOB_DECIDE);

  // Windows start only while no job is being decided or stepped
  assign windows_on_o = windows_on;
  assign span_ready_o = (job_state_q == JOB_IDLE);
  assign span_ack_o = span_ack;
  assign queue_flush_o = queue_flush;
  assign queue_move_o = queue_move;

  // Lock count and acquisition
  assign loop_result_o = loop_result;
  assign lock_counts_o = (req_q.kind == SJ_ACQ) && (state_q == ST_ACQUIRE) && req_q.corr_valid;
  assign lock_clear_o = lock_clear;
  assign phase_step_o = phase_step;
  assign fwait_take_o = fwait_take;
  assign fstep_take_o = fstep_take;
  assign fstep_miss_o = fstep_miss;
  assign fstep_done_o = fstep_done;
  assign fit_advance_o = fit_advance;
  assign trk_result_o = loop_result && (req_q.kind == SJ_TRK);
  assign acq_clear_o = acq_clear;

  // Servo, time base and planner
  assign servo_req_valid_o = req_valid_q;
  assign servo_req_o = req_q;
  assign seq_load_o = seq_load_q;
  assign load_late_o = load_late_q;
  assign fresh_o = fresh_q;
  assign seq_val_o = seq_val_q;
  assign seq_ref_o = seq_ref_q;
  assign rpt_valid_o = rpt_valid_q;
  assign rpt_o = rpt_q;

  // State
  assign state_o = state_q;
  assign locked_o = locked_q;
  assign stepped_o = stepped_q;
  assign arrival_o = arrival_q;
  assign weff_o = weff_q;
  assign decide_o = decide;
  assign events_o = events_q;

  // Report and result fields that other units judge or use
  logic unused_inputs;

  assign unused_inputs = ^{res_i.ts_ok, res_i.code_ok, res_i.crc_ok, res_i.frame.ftype,
      res_i.frame.cal_follows, servo_res_i.e_full, servo_res_i.integ,
      servo_res_i.freq_est, servo_res_i.period};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic idle_stable;

  // A closed gate must not hide a change
  assign idle_stable = (state_d == state_q) && (job_state_d == job_state_q) &&
      (events_d == events_q) && (arrival_d == arrival_q) && (weff_d == weff_q) &&
      (rpt_valid_d == rpt_valid_q) &&
      (fresh_d == fresh_q);

  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)
  `VP_ASSERT(a_events_own, (events_q & ~WINDOW_EVENTS) == '0, clk_i, rst_ni)
  `VP_ASSERT(a_locked_state, locked_q |-> (state_q == ST_TRACK) || (state_q == ST_HOLDOVER), clk_i,
             rst_ni)
  `VP_ASSERT(a_state_legal, state_q <= ST_LOS, clk_i, rst_ni)
  `VP_ASSERT(a_job_after_decision, req_valid_q |-> job_q, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_job_state_known, {job_state_q, outcome_q, job_q}, clk_i, rst_ni)

endmodule
