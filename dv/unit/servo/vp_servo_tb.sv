// =============================================================================
// vp_servo_tb.sv : flat-port harness around the servo
// =============================================================================

module vp_servo_tb
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic off_i,
    input logic committed_i,

    // Configuration fields read by the servo
    input period_t        p_nom_i,
    input gain_t          kp_acq_i,
    input gain_t          ki_acq_i,
    input gain_t          kp_trk_i,
    input gain_t          ki_trk_i,
    input logic    [30:0] i_max_i,
    input gain_t          recip_i,

    // Job
    input logic        req_valid_i,
    input logic [ 1:0] req_kind_i,
    input logic [31:0] req_ts_i,
    input logic [23:0] req_corr_i,
    input logic [31:0] req_ref_time_i,
    input logic [ 7:0] req_seq_i,
    input logic        req_corr_valid_i,
    input logic        req_fstep_i,
    input logic        req_restep_i,
    input logic        req_handover_i,
    input logic [ 4:0] req_gain_adj_i,
    input logic [ 2:0] req_kp_adj_i,
    input logic [ 2:0] req_ki_adj_i,
    input logic        req_lock_last_i,
    input logic [ 5:0] req_fit_i,
    input logic [10:0] req_valleys_i,
    input logic        req_early_i,
    input logic [15:0] lock_thresh_i,
    input logic [ 7:0] frame_m_i,

    // Result
    output logic           busy_o,
    output logic           done_o,
    output logic    [31:0] e_full_o,
    output logic    [31:0] integ_o,
    output logic    [17:0] freq_est_o,
    output period_t        period_o,
    output period_t        p_stage_o,
    output logic           step_o,
    output logic           stepped_o,
    output logic           fstepped_o,
    output logic           fitted_o,
    output logic    [31:0] step_val_o,

    // Build parameters
    output logic [7:0] fine_w_o,
    output logic [7:0] period_w_o
);

  cfg_t       cfg;
  servo_req_t req;
  servo_res_t res;
  stime_t     step_val;

  // Fields the servo does not read hold their reset values
  always_comb begin
    cfg                = '0;
    cfg.en             = 1'b1;
    cfg.p_nom          = p_nom_i;
    cfg.frame_m        = frame_m_i;
    cfg.win            = 20'(16 << FINE_W);
    cfg.win_grow       = 20'(1 << FINE_W);
    cfg.guard          = 16'd96;
    cfg.holdover_limit = 8'd32;
    cfg.lock_thresh    = lock_thresh_i;
    cfg.lock_count     = 4'd4;
    cfg.kp_acq         = kp_acq_i;
    cfg.ki_acq         = ki_acq_i;
    cfg.kp_trk         = kp_trk_i;
    cfg.ki_trk         = ki_trk_i;
    cfg.i_max          = i_max_i;
    cfg.recip          = recip_i;
    cfg.dt_h           = 16'(16 << FINE_W);
    cfg.dt_l           = 16'(16 << FINE_W);
    cfg.min_pulse      = 16'(4 << FINE_W);
    cfg.cal_log2       = 3'd3;
    cfg.cal_retry      = 4'd8;
    cfg.cal_timeout    = 16'd2048;
  end

  always_comb begin
    req.kind       = servo_job_e'(req_kind_i);
    req.ts         = req_ts_i;
    req.corr       = req_corr_i;
    req.ref_time   = req_ref_time_i;
    req.seq        = req_seq_i;
    req.corr_valid = req_corr_valid_i;
    req.fstep      = req_fstep_i;
    req.restep     = req_restep_i;
    req.handover   = req_handover_i;
    req.gain_adj   = req_gain_adj_i;
    req.kp_adj     = req_kp_adj_i;
    req.ki_adj     = req_ki_adj_i;
    req.lock_last  = req_lock_last_i;
    req.fit        = req_fit_i;
    req.valleys    = req_valleys_i;
    req.early      = req_early_i;
  end

  vp_servo u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .cfg_i      (cfg),
      .off_i      (off_i),
      .committed_i(committed_i),
      .req_valid_i(req_valid_i),
      .req_i      (req),
      .busy_o     (busy_o),
      .done_o     (done_o),
      .res_o      (res),
      .p_stage_o  (p_stage_o),
      .step_o     (step_o),
      .step_val_o (step_val)
  );

  // Result fields
  assign stepped_o  = res.stepped;
  assign fstepped_o = res.fstep;
  assign fitted_o   = res.acq_step;
  assign e_full_o   = res.e_full;
  assign integ_o    = res.integ;
  assign freq_est_o = res.freq_est;
  assign period_o   = res.period;
  assign step_val_o = step_val;

  // Build parameters
  assign fine_w_o   = 8'(FINE_W);
  assign period_w_o = 8'(PERIOD_W);

endmodule
