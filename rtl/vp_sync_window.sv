// =============================================================================
// vp_sync_window.sv : sync receive, windows, acquisition and state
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
    input  logic           valley_i,
    input  logic           committed_i,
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
  logic       res_span_q;
  logic       span_in;
  logic       hold;
  logic       rx_tdc_miss;
  logic       rx_code_err;
  logic       rx_crc_err;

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
      .in_span_i    (span_in),
      .judge_o      (judge_q),
      .res_o        (res_q),
      .res_zf_o     (res_zf_q),
      .res_seq_o    (res_seq_q),
      .res_span_o   (res_span_q),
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

  assign res_valid   = res_q.ts_ok && res_q.code_ok && res_q.crc_ok;
  assign res_sync_ok = res_valid && (res_q.frame.ftype == FT_SYNC);

  // ===========================================================================
  // Windows
  // ===========================================================================

  logic              windows_on;
  logic              queue_flush;
  logic              queue_move;
  logic              span_open_next;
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
  logic              fresh;
  logic              load_late;
  logic  [WIN_W-1:0] weff;

  assign load_delta = seq_val_o - seq_ref_o;
  assign span_abort = !cfg_i.en;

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
      .move_i      (queue_move),
      .step_val_i  (servo_res_i.step_val),
      .fresh_i     (fresh),
      .step_seq_i  (seq_val_o),
      .load_i      (seq_load_o),
      .load_late_i (load_late),
      .load_delta_i(load_delta),
      .arrival_i   (arrival_o),
      .weff_i      (weff),
      .judge_i     (judge_q),
      .sync_ok_i   (res_sync_ok),
      .ts_i        (res_q.ts),
      .res_span_i  (res_span_q),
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
  logic lock_busy;
  logic lock_last;
  logic loop_result;
  logic lock_counts;

  vp_sync_lock u_sync_lock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .start_i     (loop_result),
      .acq_step_i  (servo_res_i.acq_step),
      .e_full_i    (servo_res_i.e_full),
      .thresh_i    (cfg_i.lock_thresh),
      .count_i     (cfg_i.lock_count),
      .lock_count_i(lock_counts),
      .lock_clear_i(lock_clear),
      .lock_o      (lock_reached),
      .last_o      (lock_last),
      .busy_o      (lock_busy)
  );

  // ===========================================================================
  // Frequency step, settling and gain shift
  // ===========================================================================

  logic      phase_step;
  logic      fstep_take;
  logic      fstep_miss;
  logic      fstep_done;
  logic      fit_advance;
  fit_t      fit;
  logic      fit_ready;
  valley_t   valleys;
  logic      early;
  logic      trk_result;
  logic      handover;
  logic      acq_clear;
  logic      fwait;
  logic      fwait_take;
  logic      fstep_due;
  logic      freq_settled;
  gain_adj_t loop_adj;
  step_adj_t kp_adj;
  step_adj_t ki_adj;

  vp_sync_acq u_sync_acq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .frame_m_i     (cfg_i.frame_m),
      .judge_i       (judge_q),
      .seq_i         (seq_i),
      .pidx_i        (pidx_i),
      .win_seq_i     (span_seq),
      .valley_i      (valley_i),
      .committed_i   (committed_i),
      .phase_step_i  (phase_step),
      .fwait_take_i  (fwait_take),
      .fstep_take_i  (fstep_take),
      .fstep_miss_i  (fstep_miss),
      .fstep_done_i  (fstep_done),
      .fstep_first_i (servo_req_o.fstep),
      .fit_advance_i (fit_advance),
      .trk_result_i  (trk_result),
      .lock_i        (lock_reached),
      .clear_i       (acq_clear),
      .off_i         (!cfg_i.en),
      .fwait_o       (fwait),
      .fstep_due_o   (fstep_due),
      .fit_o         (fit),
      .fit_ready_o   (fit_ready),
      .valleys_o     (valleys),
      .early_o       (early),
      .freq_settled_o(freq_settled),
      .cal_go_o      (cal_go_o),
      .handover_o    (handover),
      .loop_adj_o    (loop_adj),
      .kp_adj_o      (kp_adj),
      .ki_adj_o      (ki_adj)
  );

  // ===========================================================================
  // Sync state and servo jobs
  // ===========================================================================

  logic decide;

  vp_sync_state u_sync_state (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .en_i             (cfg_i.en),
      .win_i            (cfg_i.win),
      .holdover_limit_i (cfg_i.holdover_limit),
      .rx_done_i        (rx_done_i),
      .judge_i          (judge_q),
      .sync_ok_i        (res_sync_ok),
      .res_i            (res_q),
      .res_zf_i         (res_zf_q),
      .res_seq_i        (res_seq_q),
      .res_arrival_i    (arr_ref),
      .tdc_miss_i       (rx_tdc_miss),
      .code_err_i       (rx_code_err),
      .crc_err_i        (rx_crc_err),
      .rx_want_o        (rx_want),
      .rx_keep_o        (rx_keep),
      .rec_valid_i      (rec_valid_i),
      .span_open_next_i (span_open_next),
      .span_rej_i       (span_rej),
      .span_done_i      (span_done),
      .span_accept_i    (span_accept),
      .span_zf_i        (span_zf),
      .span_seq_i       (span_seq),
      .span_pred_i      (span_pred),
      .span_win_i       (span_win),
      .span_weff_grow_i (span_weff_grow),
      .span_win_grow_i  (span_win_grow),
      .span_arrival_i   (arr_win),
      .windows_on_o     (windows_on),
      .span_ready_o     (span_ready),
      .span_ack_o       (span_ack),
      .queue_flush_o    (queue_flush),
      .queue_move_o     (queue_move),
      .lock_i           (lock_reached),
      .lock_busy_i      (lock_busy),
      .loop_result_o    (loop_result),
      .lock_counts_o    (lock_counts),
      .lock_clear_o     (lock_clear),
      .fwait_i          (fwait),
      .fstep_due_i      (fstep_due),
      .fit_i            (fit),
      .fit_ready_i      (fit_ready),
      .valleys_i        (valleys),
      .early_i          (early),
      .handover_i       (handover),
      .lock_last_i      (lock_last),
      .loop_adj_i       (loop_adj),
      .kp_adj_i         (kp_adj),
      .ki_adj_i         (ki_adj),
      .phase_step_o     (phase_step),
      .fwait_take_o     (fwait_take),
      .fstep_take_o     (fstep_take),
      .fstep_miss_o     (fstep_miss),
      .fstep_done_o     (fstep_done),
      .fit_advance_o    (fit_advance),
      .trk_result_o     (trk_result),
      .acq_clear_o      (acq_clear),
      .servo_req_valid_o(servo_req_valid_o),
      .servo_req_o      (servo_req_o),
      .servo_done_i     (servo_done_i),
      .servo_res_i      (servo_res_i),
      .seq_load_o       (seq_load_o),
      .load_late_o      (load_late),
      .fresh_o          (fresh),
      .seq_val_o        (seq_val_o),
      .seq_ref_o        (seq_ref_o),
      .rpt_valid_o      (rpt_valid_o),
      .rpt_o            (rpt_o),
      .state_o          (state_o),
      .locked_o         (locked_o),
      .stepped_o        (stepped_o),
      .arrival_o        (arrival_o),
      .weff_o           (weff),
      .decide_o         (decide),
      .events_o         (events_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign freq_settled_o = freq_settled;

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
  assign sva_offset = rx_result_i.ts - (span_pred - time_t'(weff));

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
        sva_frame_in_q <= span_in && ({1'b0, sva_offset} <= {time_t'(weff), 1'b0});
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

  `VP_ASSERT(a_rx_off_in_off, (state_o == ST_OFF) |-> !rx_en_o, clk_i, rst_ni)
  `VP_ASSERT(a_rx_on_acquire,
             ((state_o == ST_ACQUIRE) || (state_o == ST_LOS)) && cfg_i.en |=> rx_en_o, clk_i,
             rst_ni)
  `VP_ASSERT(a_freq_with_lock_or_acquire,
             freq_settled_o |-> (state_o != ST_OFF) && (state_o != ST_LOS), clk_i, rst_ni)
  `VP_ASSERT(a_window_after_step, span_in |-> stepped_o, clk_i, rst_ni)
  `VP_ASSERT(a_req_pulse, servo_req_valid_o |=> !servo_req_valid_o, clk_i, rst_ni)
  `VP_ASSERT(a_rpt_pulse, rpt_valid_o |=> !rpt_valid_o, clk_i, rst_ni)
  `VP_ASSERT(a_seq_load_pulse, seq_load_o |=> !seq_load_o, clk_i, rst_ni)
  `VP_ASSERT(a_one_error_per_frame, $onehot0({events_o[EV_TDC_MISS], events_o[EV_CODE_ERR],
                                              events_o[EV_CRC_ERR]}), clk_i, rst_ni)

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
