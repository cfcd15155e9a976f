// =============================================================================
// vp_sync_window.sv : arrival window, receive enable and sync state
// =============================================================================

`include "vp_assert.svh"

module vp_sync_window
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration
    input cfg_t cfg_i,

    // Upstream receiver
    input  logic       rx_edge_i,
    input  logic       rx_busy_i,
    input  logic       rx_done_i,
    input  rx_result_t rx_result_i,
    output logic       rx_en_o,

    // Hold request from the calibration responder
    input logic rx_hold_i,

    // Time base
    input  coarse_t        coarse_i,
    input  logic           rec_valid_i,
    input  ref_rec_t       rec_i,
    input  time_t          zf_last_i,
    input  seq_t           seq_i,
    input  logic     [7:0] pidx_i,
    input  logic           boundary_i,
    output logic           seq_load_o,
    output seq_t           seq_val_o,
    output seq_t           seq_ref_o,

    // Servo
    output logic       servo_req_valid_o,
    output servo_req_t servo_req_o,
    input  logic       servo_done_i,
    input  servo_res_t servo_res_i,

    // Planner
    output logic       rpt_valid_o,
    output frame_rpt_t rpt_o,

    // State
    output sync_state_e state_o,
    output logic        locked_o,
    output logic        stepped_o,
    output logic        freq_settled_o,
    output logic        cal_go_o,
    output stime_t      arrival_o,
    output events_t     events_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned WIN_W = 20;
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
  // synthesis removes as constant or unread.
  // verilog_format: off
  localparam int unsigned STATE_FLOPS  = $bits(state_q) + $bits(locked_q) + $bits(stepped_q) +
                                         $bits(step_cv_q) + $bits(miss_cnt_q) +
                                         $bits(arrival_q) + $bits(weff_q);
  localparam int unsigned JOB_FLOPS    = $bits(job_state_q) + $bits(outcome_q) + $bits(job_q) +
                                         $bits(err_hi_q) + $bits(step_arr_q) + $bits(step_lo_q);
  localparam int unsigned OUT_FLOPS    = $bits(req_q) + $bits(req_valid_q) + $bits(seq_load_q) +
                                         $bits(load_late_q) + $bits(fresh_q) + $bits(seq_val_q) +
                                         $bits(seq_ref_q) + $bits(rpt_q) -
                                         $bits(rpt_q.cmd.rsvd) + $bits(rpt_arm_q) +
                                         $bits(rpt_valid_q) + $countones(WINDOW_EVENTS);
  localparam int unsigned GATED_FLOPS  = STATE_FLOPS + JOB_FLOPS + OUT_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Receiver
  // ===========================================================================

  logic       rx_want;
  logic       rx_keep;
  logic       judge_q;
  time_t      arr_ref;
  time_t      arr_win;
  rx_result_t res_q;
  time_t      res_zf_q;
  seq_t       res_seq_q;
  logic       hold;
  logic       rx_tdc_miss;
  logic       rx_code_err;
  logic       rx_crc_err;

  // A report during a decision is not taken, so the decision keeps its frame
  assign rx_keep = (job_state_q == JOB_DECIDE);

  vp_sync_rx u_sync_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .en_i         (cfg_i.en),
      .want_i       (rx_want),
      .keep_i       (rx_keep),
      .rx_edge_i    (rx_edge_i),
      .rx_busy_i    (rx_busy_i),
      .rx_done_i    (rx_done_i),
      .rx_result_i  (rx_result_i),
      .rx_hold_i    (rx_hold_i),
      .rx_en_o      (rx_en_o),
      .zf_last_i    (zf_last_i),
      .seq_i        (seq_i),
      .judge_o      (judge_q),
      .res_o        (res_q),
      .res_zf_o     (res_zf_q),
      .res_seq_o    (res_seq_q),
      .res_arrival_o(arr_ref),
      .hold_o       (hold),
      .tdc_miss_o   (rx_tdc_miss),
      .code_err_o   (rx_code_err),
      .crc_err_o    (rx_crc_err)
  );

  // ===========================================================================
  // Report judgement
  // ===========================================================================

  logic res_valid;
  logic res_sync_ok;
  logic step_mode;
  logic step_take;
  logic windows_on;
  logic job_busy;
  logic decide;
  logic lock_busy;

  assign res_valid = res_q.ts_ok && res_q.code_ok && res_q.crc_ok;
  assign res_sync_ok = res_valid && (res_q.frame.ftype == FT_SYNC);

  // Before the step, any CRC-valid SYNC frame takes it
  assign step_mode = (state_q == ST_LOS) || ((state_q == ST_ACQUIRE) && !stepped_q);
  assign step_take = judge_q && res_sync_ok && step_mode && (job_state_q == JOB_IDLE);
  assign windows_on = stepped_q &&
      ((state_q == ST_ACQUIRE) || (state_q == ST_TRACK) || (state_q == ST_HOLDOVER));

  // A decision waits until the previous job and its result stages are done
  assign job_busy = job_q || lock_busy;
  assign decide = (job_state_q == JOB_DECIDE) && !job_busy;

  // ===========================================================================
  // Windows
  // ===========================================================================

  logic              queue_flush;
  logic              span_open_next;
  logic              span_in;
  logic              span_rej;
  logic              span_done;
  logic              span_accept;
  logic              span_ack;
  time_t             span_zf;
  seq_t              span_seq;
  time_t             span_pred;
  logic  [WIN_W-1:0] span_win;
  logic  [WIN_W-1:0] span_weff_grow;
  logic  [WIN_W-1:0] span_win_grow;
  seq_t              load_delta;
  logic              span_abort;
  logic              span_ready;

  // Windows start only while no job is being decided or stepped
  assign load_delta = seq_val_q - seq_ref_q;
  assign span_abort = !cfg_i.en;
  assign span_ready = (job_state_q == JOB_IDLE);

  vp_sync_span u_sync_span (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .win_i       (cfg_i.win),
      .win_grow_i  (cfg_i.win_grow),
      .guard_i     (cfg_i.guard),
      .coarse_i    (coarse_i),
      .rec_valid_i (rec_valid_i),
      .rec_i       (rec_i),
      .abort_i     (span_abort),
      .active_i    (windows_on),
      .ready_i     (span_ready),
      .flush_i     (queue_flush),
      .fresh_i     (fresh_q),
      .step_seq_i  (seq_val_q),
      .load_i      (seq_load_q),
      .load_late_i (load_late_q),
      .load_delta_i(load_delta),
      .arrival_i   (arrival_q),
      .weff_i      (weff_q),
      .judge_i     (judge_q),
      .sync_ok_i   (res_sync_ok),
      .ts_i        (res_q.ts),
      .hold_i      (hold),
      .open_next_o (span_open_next),
      .in_span_o   (span_in),
      .win_rej_o   (span_rej),
      .done_o      (span_done),
      .accept_o    (span_accept),
      .ack_i       (span_ack),
      .zf_o        (span_zf),
      .seq_o       (span_seq),
      .pred_o      (span_pred),
      .win_o       (span_win),
      .weff_grow_o (span_weff_grow),
      .win_grow_o  (span_win_grow),
      .arrival_o   (arr_win)
  );

  // ===========================================================================
  // Lock count
  // ===========================================================================

  logic lock_clear;
  logic lock_reached;
  logic loop_result;
  logic lock_counts;

  // A result that the servo turned into a re-step is no loop result
  assign loop_result = servo_done_i && job_q && !servo_res_i.stepped &&
      ((req_q.kind == SJ_ACQ) || (req_q.kind == SJ_TRK));
  assign lock_counts = (req_q.kind == SJ_ACQ) && (state_q == ST_ACQUIRE) && req_q.corr_valid;

  vp_sync_lock u_sync_lock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .start_i     (loop_result),
      .e_full_i    (servo_res_i.e_full),
      .thresh_i    (cfg_i.lock_thresh),
      .count_i     (cfg_i.lock_count),
      .lock_count_i(lock_counts),
      .lock_clear_i(lock_clear),
      .lock_o      (lock_reached),
      .busy_o      (lock_busy)
  );

  // ===========================================================================
  // Frequency step, settling and gain shift
  // ===========================================================================

  logic      phase_step;
  logic      fstep_take;
  logic      fstep_miss;
  logic      fstep_done;
  logic      restep_take;
  logic      window_miss;
  logic      restep_due;
  logic      trk_result;
  logic      handover;
  logic      acq_clear;
  logic      fwait;
  logic      fwait_take;
  logic      fstep_due;
  logic      freq_settled;
  gain_adj_t loop_adj;

  assign trk_result = loop_result && (req_q.kind == SJ_TRK);

  vp_sync_acq u_sync_acq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .frame_m_i     (cfg_i.frame_m),
      .judge_i       (judge_q),
      .seq_i         (seq_i),
      .pidx_i        (pidx_i),
      .win_seq_i     (span_seq),
      .phase_step_i  (phase_step),
      .fwait_take_i  (fwait_take),
      .fstep_take_i  (fstep_take),
      .fstep_miss_i  (fstep_miss),
      .fstep_done_i  (fstep_done),
      .fstep_first_i (req_q.fstep),
      .restep_take_i (restep_take),
      .window_miss_i (window_miss),
      .trk_result_i  (trk_result),
      .lock_i        (lock_reached),
      .clear_i       (acq_clear),
      .off_i         (!cfg_i.en),
      .fwait_o       (fwait),
      .fstep_due_o   (fstep_due),
      .restep_due_o  (restep_due),
      .freq_settled_o(freq_settled),
      .cal_go_o      (cal_go_o),
      .handover_o    (handover),
      .loop_adj_o    (loop_adj)
  );

  // ===========================================================================
  // Decision arithmetic
  // ===========================================================================

  logic                is_jump;
  logic                restep;
  time_t               step_arrival;
  logic  [COUNT_W-1:0] miss_cnt_inc;
  logic                limit_hit;

  assign is_jump = (outcome_q == OUT_ACCEPT) && (res_q.frame.seq != span_seq);
  assign restep = (state_q == ST_ACQUIRE) && (res_q.frame.corr_valid != step_cv_q);

  // Step arrival in two halves, the lower one registered with its borrow
  assign step_arrival = {
    step_arr_q[TIME_W-1:HALF_W] - err_hi_q - HALF_W'(step_lo_q[HALF_W]), step_lo_q[HALF_W-1:0]
  };

  assign miss_cnt_inc = (miss_cnt_q == '1) ? miss_cnt_q : miss_cnt_q + 1'b1;

  // A step that the servo took in place of an acquire update
  logic step_conv;

  assign step_conv = (req_q.kind == SJ_ACQ) && !req_q.fstep;
  assign limit_hit = (miss_cnt_inc >= cfg_i.holdover_limit);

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
    span_ack = 1'b0;
    enter_los = 1'b0;
    no_update = 1'b0;
    lock_clear = 1'b0;
    phase_step = 1'b0;
    fwait_take = 1'b0;
    fstep_take = 1'b0;
    fstep_miss = 1'b0;
    fstep_done = 1'b0;
    restep_take = 1'b0;
    window_miss = 1'b0;
    acq_clear = 1'b0;

    // -------------------------------------------------------------------------
    // Receiver reports
    // -------------------------------------------------------------------------

    // One error per rejected frame, in order of precedence
    events_d[EV_TDC_MISS] = rx_tdc_miss;
    events_d[EV_CODE_ERR] = rx_code_err;
    events_d[EV_CRC_ERR] = rx_crc_err;

    if (span_rej) begin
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
        end else if (span_done) begin
          outcome_d   = span_accept ? OUT_ACCEPT : OUT_MISS;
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

      // Step taken: A becomes c_f, and windows restart from the next record. A
      // re-step of the servo had its sequence load and report at the decision.
      JOB_STEPPED: begin
        arrival_d = stime_t'(step_arrival);
        queue_flush = 1'b1;
        fresh_d = 1'b1;
        seq_load_d = !step_conv;
        rpt_arm_d = !step_conv;
        stepped_d = 1'b1;
        step_cv_d = req_q.corr_valid;
        weff_d = cfg_i.win;
        miss_cnt_d = '0;
        lock_clear = 1'b1;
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
      req_d.handover = handover;
      req_d.gain_adj = loop_adj;
      req_d.ts = res_q.ts;
      req_d.corr = res_q.frame.corr;
      req_d.ref_time = span_zf;
      req_d.seq = res_q.frame.seq;
      req_d.corr_valid = res_q.frame.corr_valid;
      rpt_d.acquire = (state_q == ST_ACQUIRE) || (state_q == ST_LOS);
      rpt_d.seq_jump = is_jump;
      rpt_d.win_seq = span_seq;
      rpt_d.n_active = res_q.frame.n_active;
      rpt_d.cmd = res_q.frame.cmd;
      seq_val_d = res_q.frame.seq;
      seq_ref_d = span_seq;

      unique case (outcome_q)
        // Referred to the most recent local boundary before the report
        OUT_STEP: begin
          req_d.kind = SJ_STEP;
          req_d.ref_time = res_zf_q;
          step_arr_d = arr_ref;
          seq_ref_d = res_seq_q;
          rpt_d.win_seq = res_q.frame.seq;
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
            weff_d = span_win;
            step_arr_d = arr_win;
            if (fwait) begin
              // First window after the phase step: the arrival only, P held
              req_d.kind = SJ_HOLD;
              arrival_d  = stime_t'(arr_win);
              seq_load_d = is_jump;
              rpt_arm_d  = 1'b1;
              fwait_take = 1'b1;
            end else if (fstep_due) begin
              req_d.kind = SJ_ACQ;
              req_d.fstep = 1'b1;
              rpt_d.win_seq = res_q.frame.seq;
              fstep_take = 1'b1;
            end else if (restep || restep_due) begin
              req_d.kind = SJ_STEP;
              req_d.restep = 1'b1;
              restep_take = 1'b1;
              rpt_d.win_seq = res_q.frame.seq;
            end else begin
              req_d.kind = SJ_ACQ;
              arrival_d  = stime_t'(arr_win);
              seq_load_d = is_jump;
              rpt_arm_d  = 1'b1;
            end
          end else begin
            arrival_d  = stime_t'(arr_win);
            seq_load_d = is_jump;
            rpt_arm_d  = 1'b1;
            if (res_q.frame.corr_valid) begin
              req_d.kind = SJ_TRK;
              weff_d = span_win;
              state_d = ST_TRACK;
            end else begin
              req_d.kind = SJ_HOLD;
              weff_d = span_win_grow;
              no_update = 1'b1;
            end
          end
        end

        default: begin
          req_d.kind = SJ_HOLD;
          req_d.ts = span_pred;
          req_d.corr = '0;
          req_d.seq = span_seq;
          req_d.corr_valid = 1'b0;
          events_d[EV_MISS] = 1'b1;
          weff_d = span_weff_grow;
          if (state_q == ST_ACQUIRE) begin
            lock_clear  = 1'b1;
            window_miss = 1'b1;
            miss_cnt_d  = miss_cnt_inc;
            enter_los   = limit_hit;
            // A window before the frequency step missed, so wait for a step again
            if (fwait || fstep_due) begin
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

    if (lock_reached && (state_q == ST_ACQUIRE)) begin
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
        span_open_next;

    // -------------------------------------------------------------------------
    // Off and enable
    // -------------------------------------------------------------------------

    if (!cfg_i.en) begin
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
  assign gate_en = rx_done_i || judge_q || rec_valid_i || servo_done_i || span_rej ||
      (job_state_q == JOB_DECIDE) || (job_state_q == JOB_STEPPED) ||
      ((job_state_q == JOB_IDLE) && span_done) || (cfg_i.en != (state_q != ST_OFF)) ||
      (events_q != '0) || req_valid_q || seq_load_q || load_late_q ||
      lock_reached || rpt_arm_q || rpt_valid_q;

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

  assign seq_load_o = seq_load_q;
  assign seq_val_o = seq_val_q;
  assign seq_ref_o = seq_ref_q;
  assign servo_req_valid_o = req_valid_q;
  assign servo_req_o = req_q;
  assign rpt_valid_o = rpt_valid_q;
  assign rpt_o = rpt_q;
  assign state_o = state_q;
  assign locked_o = locked_q;
  assign stepped_o = stepped_q;
  assign freq_settled_o = freq_settled;
  assign arrival_o = arrival_q;
  assign events_o = events_q;

  // Record fields the window does not need
  logic unused_inputs;

  assign unused_inputs = ^{boundary_i, rec_i.z_cur, rec_i.p_int, rec_i.pidx, rec_i.boundary,
      servo_res_i.integ, servo_res_i.freq_est, servo_res_i.period, cfg_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  // Shadow of the last report, kept apart from the decision path
  logic  sva_frame_ok_q;
  logic  sva_frame_in_q;
  time_t sva_frame_ts_q;
  logic  sva_job_q;
  time_t sva_offset;

  // Offset into the window, which is [pred - W_eff, pred + W_eff]
  assign sva_offset = rx_result_i.ts - (span_pred - time_t'(weff_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_frame_ok_q <= 1'b0;
      sva_frame_in_q <= 1'b0;
      sva_frame_ts_q <= '0;
      sva_job_q <= 1'b0;
    end else begin
      if (rx_done_i) begin
        sva_frame_ok_q <= rx_result_i.crc_ok && rx_result_i.code_ok && rx_result_i.ts_ok &&
            (rx_result_i.frame.ftype == FT_SYNC);
        sva_frame_in_q <= span_in && ({1'b0, sva_offset} <= {time_t'(weff_q), 1'b0});
        sva_frame_ts_q <= rx_result_i.ts;
      end
      if (servo_req_valid_o) begin
        sva_job_q <= 1'b1;
      end else if (servo_done_i || (state_o == ST_OFF)) begin
        sva_job_q <= 1'b0;
      end
    end
  end

  logic sva_loop_job;
  logic sva_step_job;

  assign sva_loop_job = servo_req_valid_o &&
      ((servo_req_o.kind == SJ_ACQ) || (servo_req_o.kind == SJ_TRK));
  assign sva_step_job = servo_req_valid_o && (servo_req_o.kind == SJ_STEP);

  // Loop jobs only from CRC-valid, code-valid, TDC-paired SYNC frames in the window
  `VP_ASSERT(
      a_loop_job_from_window_frame,
      sva_loop_job |-> sva_frame_ok_q && sva_frame_in_q && (servo_req_o.ts == sva_frame_ts_q),
      clk_i, rst_ni)
  `VP_ASSERT(a_step_job_from_valid_frame,
             sva_step_job |-> sva_frame_ok_q && (servo_req_o.ts == sva_frame_ts_q), clk_i, rst_ni)
  `VP_ASSERT(a_track_job_corr_valid,
             servo_req_valid_o && (servo_req_o.kind == SJ_TRK) |-> servo_req_o.corr_valid, clk_i,
             rst_ni)
  `VP_ASSERT(
      a_acq_job_in_acquire,
      servo_req_valid_o && (servo_req_o.kind == SJ_ACQ) |-> (state_o == ST_ACQUIRE) && stepped_o,
      clk_i, rst_ni)
  `VP_ASSERT(a_req_one_outstanding, servo_req_valid_o |-> !sva_job_q, clk_i, rst_ni)
  `VP_ASSERT(a_req_stable, sva_job_q && !servo_done_i |-> $stable(servo_req_o), clk_i, rst_ni)
  `VP_ASSERT(a_done_has_job, servo_done_i && (state_o != ST_OFF) |-> sva_job_q, clk_i, rst_ni)
`endif

  logic idle_stable;

  // A closed gate must not hide a change
  assign idle_stable = (state_d == state_q) && (job_state_d == job_state_q) &&
      (events_d == events_q) && (arrival_d == arrival_q) && (weff_d == weff_q) &&
      (rpt_valid_d == rpt_valid_q) &&
      (fresh_d == fresh_q);

  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)
  `VP_ASSERT(a_rx_off_in_off, (state_o == ST_OFF) |-> !rx_en_o, clk_i, rst_ni)
  `VP_ASSERT(a_rx_on_acquire,
             ((state_o == ST_ACQUIRE) || (state_o == ST_LOS)) && cfg_i.en |=> rx_en_o, clk_i,
             rst_ni)
  `VP_ASSERT(a_locked_state, locked_o |-> (state_o == ST_TRACK) || (state_o == ST_HOLDOVER), clk_i,
             rst_ni)
  `VP_ASSERT(a_freq_with_lock_or_acquire,
             freq_settled_o |-> (state_o != ST_OFF) && (state_o != ST_LOS), clk_i, rst_ni)
  `VP_ASSERT(a_window_after_step, span_in |-> stepped_o, clk_i, rst_ni)
  `VP_ASSERT(a_req_pulse, servo_req_valid_o |=> !servo_req_valid_o, clk_i, rst_ni)
  `VP_ASSERT(a_rpt_pulse, rpt_valid_o |=> !rpt_valid_o, clk_i, rst_ni)
  `VP_ASSERT(a_seq_load_pulse, seq_load_o |=> !seq_load_o, clk_i, rst_ni)
  `VP_ASSERT(a_events_own, (events_o & ~WINDOW_EVENTS) == '0, clk_i, rst_ni)
  `VP_ASSERT(a_one_error_per_frame, $onehot0({events_o[EV_TDC_MISS], events_o[EV_CODE_ERR],
                                              events_o[EV_CRC_ERR]}), clk_i, rst_ni)
  `VP_ASSERT(a_state_legal, state_o <= ST_LOS, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(a_rx_en_known, rx_en_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_state_known, {state_o, locked_o, stepped_o, freq_settled_o}, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_events_known, events_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_pulses_known, {servo_req_valid_o, rpt_valid_o, seq_load_o}, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_req_known, servo_req_valid_o ? servo_req_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_rpt_known, rpt_valid_o ? rpt_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_arrival_known, arrival_o, clk_i, rst_ni)

  `VP_COVER(c_long_chain_decision, decide && (span_seq != seq_i), clk_i, rst_ni)
  `VP_COVER(c_holdover, state_o == ST_HOLDOVER, clk_i, rst_ni)

endmodule
