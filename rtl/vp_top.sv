// =============================================================================
// vp_top.sv : Violet-PWM top level and unit wiring
// =============================================================================

`include "vp_assert.svh"

module vp_top
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // APB4 slave
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,

    // Duty stream
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [23:0] s_axis_tdata_i,

    // Upstream link
    input  logic              up_rx_i,
    output logic              up_rx_en_o,
    input  logic              up_tdc_valid_i,
    input  logic [FINE_W-1:0] up_tdc_code_i,
    output logic              up_tx_o,

    // Downstream link
    output logic              dn_tx_o,
    input  logic              dn_rx_i,
    output logic              dn_rx_en_o,
    input  logic              dn_tdc_valid_i,
    input  logic [FINE_W-1:0] dn_tdc_code_i,

    // Delay-line cells
    output logic [       NLEG-1:0] gate_strobe_o,
    output logic [NLEG*FINE_W-1:0] gate_fine_o,
    output logic [       NLEG-1:0] gate_level_o,

    // Fault comparators
    input logic [NPH-1:0] fault_i
);

  // ===========================================================================
  // Nets between units
  // ===========================================================================

  // Registers
  cfg_t                  cfg;
  logic        [NPH-1:0] fault_clr;
  status_t               status;
  events_t               events;
  logic                  cap_valid;
  capture_t              cap;

  // Upstream receiver
  logic                  rx_en;
  logic                  rx_edge;
  logic                  rx_busy;
  logic                  rx_done;
  rx_result_t            rx_result;

  // Time base
  coarse_t               coarse;
  logic                  rec_valid;
  ref_rec_t              rec;
  logic                  valley;
  logic                  committed;
  logic                  boundary;
  time_t                 zf_last;
  seq_t                  seq;
  logic        [    7:0] pidx;
  logic                  catchup;

  // Sync window
  logic                  seq_load;
  seq_t                  seq_val;
  seq_t                  seq_ref;
  logic                  servo_req_valid;
  servo_req_t            servo_req;
  logic                  rpt_valid;
  frame_rpt_t            rpt;
  sync_state_e           state;
  logic                  locked;
  logic                  stepped;
  logic                  freq_settled;
  logic                  cal_go;
  stime_t                arrival;
  events_t               window_events;

  // Servo
  logic                  servo_busy;
  logic                  servo_done;
  servo_res_t            servo_res;
  period_t               p_stage;
  logic                  step;
  stime_t                step_val;

  // Planner
  logic                  off_valid;
  pint_t       [NPH-1:0] offset;
  logic        [NPH-1:0] active;
  nact_t                 n_active;
  logic                  cmd_pending;
  cmd_t                  cmd;
  events_t               planner_events;

  // Carriers
  logic        [NPH-1:0] commit;
  logic        [NPH-1:0] phase_valley;
  logic        [NPH-1:0] skip;
  logic        [NPH-1:0] per_valid;
  time_t       [NPH-1:0] per_valley;
  time_t       [NPH-1:0] per_next;
  pint_t       [NPH-1:0] per_len;
  logic        [NPH-1:0] per_active;

  // Modulator
  logic        [NPH-1:0] push;
  logic        [    1:0] push_high_count;
  edge_t       [    1:0] push_high;
  logic        [    1:0] push_low_count;
  edge_t       [    2:0] push_low;
  logic        [NPH-1:0] hold;
  logic        [NPH-1:0] running;
  events_t               modulator_events;

  // Gate outputs and protection
  events_t               gate_events;
  logic        [NPH-1:0] force_off;
  logic        [NPH-1:0] fault_in;
  logic        [NPH-1:0] fault_latch;
  events_t               protect_events;

  // Chain
  logic                  rx_hold;
  logic                  dn_rx_en;
  logic                  dn_edge;
  logic                  dn_busy;
  logic                  dn_done;
  rx_result_t            dn_result;
  corr_t                 hop_delay;
  logic                  cal_valid;
  logic                  cal_req;
  logic                  cal_req_sync;
  seq_t                  cal_req_tag;
  logic                  cal_launch;
  time_t                 cal_t1;
  logic                  cal_busy;
  logic                  cal_done;
  events_t               cal_events;
  mt_req_t     [    2:0] mt_req;
  mt_rsp_t     [    2:0] mt_rsp;

  // ===========================================================================
  // Upstream receiver
  // ===========================================================================

  vp_link_rx u_up_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .rx_en_i    (rx_en),
      .line_i     (up_rx_i),
      .tdc_valid_i(up_tdc_valid_i),
      .tdc_code_i (up_tdc_code_i),
      .coarse_i   (coarse),
      .edge_o     (rx_edge),
      .busy_o     (rx_busy),
      .done_o     (rx_done),
      .result_o   (rx_result)
  );

  // ===========================================================================
  // Time base
  // ===========================================================================

  vp_timebase u_timebase (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .frame_m_i  (cfg.frame_m),
      .p_stage_i  (p_stage),
      .step_i     (step),
      .step_val_i (step_val),
      .seq_load_i (seq_load),
      .seq_val_i  (seq_val),
      .seq_ref_i  (seq_ref),
      .coarse_o   (coarse),
      .rec_valid_o(rec_valid),
      .rec_o      (rec),
      .valley_o   (valley),
      .committed_o(committed),
      .boundary_o (boundary),
      .zf_last_o  (zf_last),
      .seq_o      (seq),
      .pidx_o     (pidx),
      .catchup_o  (catchup)
  );

  // ===========================================================================
  // Sync window
  // ===========================================================================

  // Receiver held on while the hop calibration responds (rx_hold)
  vp_sync_window u_sync_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .cfg_i            (cfg),
      .rx_edge_i        (rx_edge),
      .rx_busy_i        (rx_busy),
      .rx_done_i        (rx_done),
      .rx_result_i      (rx_result),
      .rx_en_o          (rx_en),
      .rx_hold_i        (rx_hold),
      .coarse_i         (coarse),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .zf_last_i        (zf_last),
      .seq_i            (seq),
      .pidx_i           (pidx),
      .boundary_i       (boundary),
      .valley_i         (valley),
      .committed_i      (committed),
      .seq_load_o       (seq_load),
      .seq_val_o        (seq_val),
      .seq_ref_o        (seq_ref),
      .servo_req_valid_o(servo_req_valid),
      .servo_req_o      (servo_req),
      .servo_done_i     (servo_done),
      .servo_res_i      (servo_res),
      .rpt_valid_o      (rpt_valid),
      .rpt_o            (rpt),
      .state_o          (state),
      .locked_o         (locked),
      .stepped_o        (stepped),
      .freq_settled_o   (freq_settled),
      .cal_go_o         (cal_go),
      .arrival_o        (arrival),
      .events_o         (window_events)
  );

  // ===========================================================================
  // Servo
  // ===========================================================================

  logic servo_off;

  assign servo_off = (state == ST_OFF);

  vp_servo u_servo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .cfg_i      (cfg),
      .off_i      (servo_off),
      .committed_i(committed),
      .req_valid_i(servo_req_valid),
      .req_i      (servo_req),
      .busy_o     (servo_busy),
      .done_o     (servo_done),
      .res_o      (servo_res),
      .p_stage_o  (p_stage),
      .step_o     (step),
      .step_val_o (step_val)
  );

  // ===========================================================================
  // Planner
  // ===========================================================================

  vp_planner u_planner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .phase_base_i (cfg.phase_base),
      .state_i      (state),
      .locked_i     (locked),
      .rec_valid_i  (rec_valid),
      .rec_i        (rec),
      .boundary_i   (boundary),
      .seq_i        (seq),
      .rpt_valid_i  (rpt_valid),
      .rpt_i        (rpt),
      .off_valid_o  (off_valid),
      .off_o        (offset),
      .active_o     (active),
      .n_o          (n_active),
      .cmd_pending_o(cmd_pending),
      .cmd_o        (cmd),
      .events_o     (planner_events)
  );

  // ===========================================================================
  // Phase carriers
  // ===========================================================================

  vp_carrier u_carrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .coarse_i    (coarse),
      .rec_valid_i (rec_valid),
      .rec_i       (rec),
      .off_valid_i (off_valid),
      .off_i       (offset),
      .active_i    (active),
      .commit_o    (commit),
      .valley_o    (phase_valley),
      .skip_o      (skip),
      .per_valid_o (per_valid),
      .per_valley_o(per_valley),
      .per_next_o  (per_next),
      .per_len_o   (per_len),
      .per_active_o(per_active)
  );

  // ===========================================================================
  // Modulator
  // ===========================================================================

  vp_modulator u_modulator (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .cfg_i            (cfg),
      .coarse_i         (coarse),
      .commit_i         (commit),
      .valley_i         (phase_valley),
      .skip_i           (skip),
      .per_valid_i      (per_valid),
      .per_valley_i     (per_valley),
      .per_next_i       (per_next),
      .per_len_i        (per_len),
      .per_active_i     (per_active),
      .force_i          (force_off),
      .push_o           (push),
      .push_high_count_o(push_high_count),
      .push_high_o      (push_high),
      .push_low_count_o (push_low_count),
      .push_low_o       (push_low),
      .hold_o           (hold),
      .running_o        (running),
      .events_o         (modulator_events)
  );

  // ===========================================================================
  // Gate outputs
  // ===========================================================================

  vp_gate_out u_gate_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .coarse_i         (coarse),
      .push_i           (push),
      .push_high_count_i(push_high_count),
      .push_high_i      (push_high),
      .push_low_count_i (push_low_count),
      .push_low_i       (push_low),
      .force_i          (force_off),
      .hold_i           (hold),
      .gate_strobe_o    (gate_strobe_o),
      .gate_fine_o      (gate_fine_o),
      .gate_level_o     (gate_level_o),
      .events_o         (gate_events)
  );

  // ===========================================================================
  // Protection
  // ===========================================================================

  vp_protect u_protect (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .fault_i      (fault_i),
      .fault_clr_i  (fault_clr),
      .gate_en_i    (cfg.gate_en),
      .state_i      (state),
      .locked_i     (locked),
      .force_o      (force_off),
      .fault_in_o   (fault_in),
      .fault_latch_o(fault_latch),
      .events_o     (protect_events)
  );

  // ===========================================================================
  // Status, events and capture
  // ===========================================================================

  always_comb begin
    status               = '0;
    status.state         = state;
    status.locked        = locked;
    status.stepped       = stepped;
    status.freq_settled  = freq_settled;
    status.n             = n_active;
    status.seq           = seq;
    status.pidx          = pidx;
    status.cmd_pending   = cmd_pending;
    status.cmd_n_new     = cmd.n_new;
    status.cmd_apply_seq = cmd.apply_seq;
    status.period        = servo_res.period;
    status.integ         = servo_res.integ;
    status.freq_est      = servo_res.freq_est;
    status.phase_err     = servo_res.e_full;
    status.arrival       = arrival;
    status.active        = 8'(active);
    status.running       = 8'(running);
    status.fault_in      = 8'(fault_in);
    status.fault_latch   = 8'(fault_latch);
    status.cal_done      = cal_done;
    status.cal_busy      = cal_busy;
    status.hop_delay     = hop_delay;
  end

  assign events = window_events | planner_events | modulator_events | gate_events | protect_events |
      cal_events;

  // Loop updates of accepted frames, with the job the window still holds
  assign cap_valid = servo_done && !servo_res.stepped && (servo_req.kind inside {SJ_ACQ, SJ_TRK});
  assign cap.ts = servo_req.ts;
  assign cap.seq = servo_req.seq;
  assign cap.corr_valid = servo_req.corr_valid;
  assign cap.e_full = servo_res.e_full;

  // ===========================================================================
  // Registers
  // ===========================================================================

  vp_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .paddr_i    (paddr_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .cfg_o      (cfg),
      .fault_clr_o(fault_clr),
      .status_i   (status),
      .events_i   (events),
      .cap_valid_i(cap_valid),
      .cap_i      (cap),
      .irq_o      (irq_o)
  );

  // ===========================================================================
  // Downstream receiver
  // ===========================================================================

  vp_link_rx u_dn_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .rx_en_i    (dn_rx_en),
      .line_i     (dn_rx_i),
      .tdc_valid_i(dn_tdc_valid_i),
      .tdc_code_i (dn_tdc_code_i),
      .coarse_i   (coarse),
      .edge_o     (dn_edge),
      .busy_o     (dn_busy),
      .done_o     (dn_done),
      .result_o   (dn_result)
  );

  // ===========================================================================
  // Forwarder
  // ===========================================================================

  vp_forwarder u_forwarder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .rx_busy_i     (rx_busy),
      .rx_done_i     (rx_done),
      .rx_result_i   (rx_result),
      .coarse_i      (coarse),
      .freq_est_i    (servo_res.freq_est),
      .hop_delay_i   (hop_delay),
      .cal_valid_i   (cal_valid),
      .cal_busy_i    (cal_busy),
      .cal_req_i     (cal_req),
      .cal_req_sync_i(cal_req_sync),
      .cal_req_tag_i (cal_req_tag),
      .cal_launch_o  (cal_launch),
      .cal_t1_o      (cal_t1),
      .mt_req_o      (mt_req[0]),
      .mt_rsp_i      (mt_rsp[0]),
      .dn_tx_o       (dn_tx_o)
  );

  // ===========================================================================
  // Hop calibration
  // ===========================================================================

  vp_hop_cal u_hop_cal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .cfg_i         (cfg),
      .cal_go_i      (cal_go),
      .freq_settled_i(freq_settled),
      .freq_est_i    (servo_res.freq_est),
      .coarse_i      (coarse),
      .up_done_i     (rx_done),
      .up_result_i   (rx_result),
      .rx_hold_o     (rx_hold),
      .up_tx_o       (up_tx_o),
      .dn_done_i     (dn_done),
      .dn_result_i   (dn_result),
      .dn_rx_en_o    (dn_rx_en),
      .cal_req_o     (cal_req),
      .cal_req_sync_o(cal_req_sync),
      .cal_req_tag_o (cal_req_tag),
      .cal_launch_i  (cal_launch),
      .cal_t1_i      (cal_t1),
      .hop_delay_o   (hop_delay),
      .cal_valid_o   (cal_valid),
      .rsp_mt_req_o  (mt_req[1]),
      .rsp_mt_rsp_i  (mt_rsp[1]),
      .req_mt_req_o  (mt_req[2]),
      .req_mt_rsp_i  (mt_rsp[2]),
      .cal_busy_o    (cal_busy),
      .cal_done_o    (cal_done),
      .events_o      (cal_events)
  );

  // ===========================================================================
  // Master-time conversion, shared by the forwarder, responder and requester
  // ===========================================================================

  // The forwarder and the responder are driven by reports of one receiver, at
  // least a frame apart, so only the requester's long conversion ever waits
  vp_master_time #(
      .PORTS(3),
      .LONG (3'b100)
  ) u_master_time (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .req_i    (mt_req),
      .rsp_o    (mt_rsp)
  );

  assign up_rx_en_o = rx_en;
  assign dn_rx_en_o = dn_rx_en;

  logic unused_signals;

  assign unused_signals = ^{catchup, cmd.valid, cmd.rsvd, servo_busy, dn_edge, dn_busy};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(ServoJobHeld, (servo_busy && !servo_req_valid && !servo_off) |-> $stable(servo_req),
             clk_i, rst_ni)
  `VP_ASSERT(CaptureOnDone, cap_valid |-> servo_done, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(PrdataKnown, prdata_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PreadyKnown, pready_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PslverrKnown, pslverr_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(TreadyKnown, s_axis_tready_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(UpRxEnKnown, up_rx_en_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(GateStrobeKnown, gate_strobe_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(GateFineKnown, gate_fine_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(GateLevelKnown, gate_level_o, clk_i, rst_ni)

endmodule
