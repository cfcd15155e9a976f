// =============================================================================
// vp_hop_cal.sv : hop delay calibration, requester and responder
// =============================================================================

`include "vp_assert.svh"

module vp_hop_cal
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration, loop state and time base
    input cfg_t               cfg_i,
    input logic               cal_go_i,
    input logic               freq_settled_i,
    input logic signed [17:0] freq_est_i,
    input coarse_t            coarse_i,

    // Upstream receiver and line (responder)
    input  logic       up_done_i,
    input  rx_result_t up_result_i,
    output logic       rx_hold_o,
    output logic       up_tx_o,

    // Downstream receiver (requester)
    input  logic       dn_done_i,
    input  rx_result_t dn_result_i,
    output logic       dn_rx_en_o,

    // Forwarder
    output logic  cal_req_o,
    output logic  cal_req_sync_o,
    output seq_t  cal_req_tag_o,
    input  logic  cal_launch_i,
    input  time_t cal_t1_i,
    output corr_t hop_delay_o,
    output logic  cal_valid_o,

    // Master-time conversion, responder and requester ports
    output mt_req_t rsp_mt_req_o,
    input  mt_rsp_t rsp_mt_rsp_i,
    output mt_req_t req_mt_req_o,
    input  mt_rsp_t req_mt_rsp_i,

    // Registers
    output logic    cal_busy_o,
    output logic    cal_done_o,
    output events_t events_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned FREQ_W = MT_FREQ_W;
  localparam int unsigned CORR_SHIFT = CORR_FRAC - FINE_W;
  localparam int unsigned LOG2_W = 3;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned MAX_LOG2 = (1 << LOG2_W) - 1;
  localparam int unsigned EXCH_W = MAX_LOG2;

  // Round trip of one exchange, bounded by the time-out
  localparam int unsigned RTT_W = TIMEOUT_W + FINE_W;
  localparam int unsigned SUM_RTT_W = RTT_W + MAX_LOG2;
  localparam int unsigned SUM_TURN_W = CORR_W + MAX_LOG2;
  localparam int unsigned DIFF_W = MT_RESULT_W;

  // Responder turnaround
  localparam int unsigned TURN_W = MT_SHORT_W;
  localparam int unsigned HOLD_W = $clog2(CAL_HOLD_CYCLES + 1);

  // Frames between a failed first run and its repeat
  localparam int unsigned REPEAT_FRAMES = 64;
  localparam int unsigned BACKOFF_W = $clog2(REPEAT_FRAMES + 1);

  // Cycles from the cycle that takes the turnaround to the launch, which
  // answers a request reported in cycle r at r + 22
  localparam int unsigned LAUNCH_LEAD = 21;
  localparam time_t LEAD_TIME = time_t'(LAUNCH_LEAD) << FINE_W;

  // Timestamps are taken at the centre of their fine step, half a step of
  // which is one unit at FINE_W = 6
  localparam mt_result_t HALF_STEP = mt_result_t'(1) <<< (CORR_SHIFT - 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [3:0] {
    CAL_IDLE   = 4'd0,
    CAL_ISSUE  = 4'd1,
    CAL_LAUNCH = 4'd2,
    CAL_WAIT   = 4'd3,
    CAL_RTT    = 4'd4,
    CAL_TAKE   = 4'd5,
    CAL_LOAD   = 4'd6,
    CAL_MUL    = 4'd7,
    CAL_FINISH = 4'd8
  } cal_state_e;

  typedef enum logic [1:0] {
    RSP_IDLE = 2'd0,
    RSP_WAIT = 2'd1,
    RSP_MUL  = 2'd2,
    RSP_SENT = 2'd3
  } rsp_state_e;

  typedef struct packed {
    cal_state_e           state;
    logic                 busy;
    logic                 rx_en;
    logic                 auto_done;
    logic                 issue_sync;
    seq_t                 tag;
    logic [LOG2_W-1:0]    log2;
    logic [RETRY_W-1:0]   retry_max;
    logic [TIMEOUT_W-1:0] timeout;
    logic [EXCH_W-1:0]    exch;
    logic [RETRY_W-1:0]   retries;
    logic                 rtt_ok;
    logic                 have_good;
    logic                 ended;
    logic [BACKOFF_W-1:0] backoff;
    corr_t                hop_good;
    logic                 ev_done;
    logic                 ev_fail;
  } req_t;

  typedef struct packed {
    rsp_state_e        state;
    logic              settled;
    seq_t              tag;
    time_t             ts_lead;
    logic [HOLD_W-1:0] hold;
  } rsp_t;

  // ===========================================================================
  // Requester
  // ===========================================================================

  req_t                         req_d;
  req_t                         req_q;
  logic                         req_gate_en;
  logic                         req_clk;
  logic                         timer_gate_en;
  logic                         timer_clk;
  logic        [ TIMEOUT_W-1:0] timer_q;

  logic                         start;
  logic                         repeat_run;
  logic                         sync_seen;
  logic                         resp_seen;
  logic                         resp_valid;
  logic                         resp_match;
  logic                         resp_settled;
  time_t                        rtt_full;
  logic                         rtt_fits;
  logic                         exch_fail;
  logic        [    EXCH_W-1:0] exch_last;
  logic                         sum_take;
  logic signed [    DIFF_W-1:0] hop_shifted;

  // Exchange and run data, in flops without reset that each run loads first
  coarse_t                      t1_q;
  time_t                        t4_q;
  logic        [     RTT_W-1:0] rtt_q;
  corr_t                        resp_turn_q;
  logic        [ SUM_RTT_W-1:0] sum_rtt_q;
  logic        [SUM_TURN_W-1:0] sum_turn_q;
  logic signed [    FREQ_W-1:0] freq_q;
  logic signed [    DIFF_W-1:0] diff_q;

  // A failed run is repeated until one is done, unless software has set a
  // default hop delay
  assign sync_seen = up_done_i && up_result_i.crc_ok && up_result_i.code_ok && up_result_i.ts_ok &&
      (up_result_i.frame.ftype == FT_SYNC);
  assign repeat_run = req_q.ended && !req_q.have_good && (cfg_i.hop_default == '0) &&
      (req_q.backoff == '0);
  assign start = (req_q.state == CAL_IDLE) &&
      (cfg_i.cal_start || (cal_go_i && !req_q.auto_done) || repeat_run);

  // Response checks
  assign resp_seen = (req_q.state == CAL_WAIT) && (timer_q != '0) && dn_done_i;
  assign resp_valid = dn_result_i.crc_ok && dn_result_i.code_ok && dn_result_i.ts_ok;
  assign resp_match = resp_valid && (dn_result_i.frame.ftype == FT_CAL_RESP) &&
      (dn_result_i.frame.seq == req_q.tag);
  assign resp_settled = dn_result_i.frame.corr_valid;
  // A request leaves at a clock edge, so t1 has no fine part
  assign rtt_full = t4_q - {t1_q, {FINE_W{1'b0}}};
  assign rtt_fits = (rtt_full[TIME_W-1:RTT_W] == '0);

  // A timed-out, corrupted or impossible response costs a retry
  assign exch_fail = ((req_q.state == CAL_WAIT) && (timer_q == '0)) ||
      (resp_seen && !resp_valid) || ((req_q.state == CAL_TAKE) && !req_q.rtt_ok);

  assign exch_last = EXCH_W'((1 << req_q.log2) - 1);
  assign sum_take = (req_q.state == CAL_TAKE) && req_q.rtt_ok;

  // Round-trip sum in master time, with half a step per exchange for t4 and
  // half the divisor, so that the hop delay is rounded to the nearest unit
  always_comb begin
    req_mt_req_o        = '0;
    req_mt_req_o.req    = (req_q.state == CAL_MUL);
    req_mt_req_o.x      = MT_LONG_W'(sum_rtt_q);
    req_mt_req_o.y      = freq_q;
    req_mt_req_o.offset = (HALF_STEP + 1'b1) <<< req_q.log2;
  end

  assign hop_shifted = diff_q >>> ({1'b0, req_q.log2} + 1'b1);

  always_ff @(posedge req_clk) begin
    if ((req_q.state == CAL_LAUNCH) && cal_launch_i) begin
      t1_q <= cal_t1_i[TIME_W-1:FINE_W];
    end
    if (resp_seen && resp_match && resp_settled) begin
      t4_q        <= dn_result_i.ts;
      resp_turn_q <= dn_result_i.frame.corr;
    end
    if (req_q.state == CAL_RTT) begin
      rtt_q <= rtt_full[RTT_W-1:0];
    end
    if (start) begin
      sum_rtt_q  <= '0;
      sum_turn_q <= '0;
    end else if (sum_take) begin
      sum_rtt_q  <= sum_rtt_q + SUM_RTT_W'(rtt_q);
      sum_turn_q <= sum_turn_q + SUM_TURN_W'(resp_turn_q);
    end
    if (req_q.state == CAL_LOAD) begin
      freq_q <= freq_est_i;
    end
    if ((req_q.state == CAL_MUL) && req_mt_rsp_i.done) begin
      diff_q <= req_mt_rsp_i.result - DIFF_W'(sum_turn_q);
    end
  end

  always_comb begin
    req_d           = req_q;
    req_d.ev_done   = 1'b0;
    req_d.ev_fail   = 1'b0;
    req_d.auto_done = req_q.auto_done || cal_go_i;
    if ((req_q.backoff != '0) && sync_seen) begin
      req_d.backoff = req_q.backoff - 1'b1;
    end

    unique case (req_q.state)
      CAL_IDLE: begin
        if (start) begin
          req_d.state      = CAL_ISSUE;
          req_d.busy       = 1'b1;
          req_d.issue_sync = 1'b1;
          req_d.tag        = req_q.tag + 1'b1;
          req_d.log2       = cfg_i.cal_log2;
          req_d.retry_max  = cfg_i.cal_retry;
          req_d.timeout    = cfg_i.cal_timeout;
          req_d.exch       = '0;
          req_d.retries    = '0;
          req_d.backoff    = '0;
        end
      end

      CAL_ISSUE: begin
        req_d.state = CAL_LAUNCH;
      end

      CAL_LAUNCH: begin
        if (cal_launch_i) begin
          req_d.state = CAL_WAIT;
        end
      end

      CAL_WAIT: begin
        if (resp_seen && resp_match && resp_settled) begin
          req_d.state = CAL_RTT;
        end else if (resp_seen && resp_match) begin
          // An unsettled responder is asked again after the next flagged SYNC
          // frame, without a retry
          req_d.state      = CAL_ISSUE;
          req_d.issue_sync = 1'b1;
          req_d.tag        = req_q.tag + 1'b1;
        end
      end

      CAL_RTT: begin
        req_d.state  = CAL_TAKE;
        req_d.rtt_ok = rtt_fits;
      end

      // The responder holds its receiver on, so the next request goes at once
      CAL_TAKE: begin
        req_d.exch = req_q.exch + 1'b1;
        if (req_q.exch == exch_last) begin
          req_d.state = CAL_LOAD;
        end else begin
          req_d.state      = CAL_ISSUE;
          req_d.issue_sync = 1'b0;
          req_d.tag        = req_q.tag + 1'b1;
        end
      end

      CAL_LOAD: begin
        req_d.state = CAL_MUL;
      end

      // The conversion may wait for the forwarder and the responder
      CAL_MUL: begin
        if (req_mt_rsp_i.done) begin
          req_d.state = CAL_FINISH;
        end
      end

      CAL_FINISH: begin
        req_d.state     = CAL_IDLE;
        req_d.busy      = 1'b0;
        req_d.ended     = 1'b1;
        req_d.have_good = 1'b1;
        req_d.ev_done   = 1'b1;
        if (hop_shifted < 0) begin
          req_d.hop_good = '0;
        end else if (hop_shifted[DIFF_W-1:CORR_W] != '0) begin
          req_d.hop_good = '1;
        end else begin
          req_d.hop_good = hop_shifted[CORR_W-1:0];
        end
      end

      default: begin
        req_d.state = CAL_IDLE;
        req_d.busy  = 1'b0;
      end
    endcase

    // Retry after the next flagged SYNC frame, or end the run
    if (exch_fail) begin
      if (req_q.retries == req_q.retry_max) begin
        req_d.state   = CAL_IDLE;
        req_d.busy    = 1'b0;
        req_d.ended   = 1'b1;
        req_d.ev_fail = 1'b1;
        req_d.backoff = BACKOFF_W'(REPEAT_FRAMES);
      end else begin
        req_d.state      = CAL_ISSUE;
        req_d.issue_sync = 1'b1;
        req_d.tag        = req_q.tag + 1'b1;
        req_d.retries    = req_q.retries + 1'b1;
      end
      req_d.exch = req_q.exch;
    end

    // The front end acts on its enable at any time, so the port comes straight
    // from a flop, loaded with the next state
    req_d.rx_en = (req_d.state == CAL_WAIT);
  end

  localparam int unsigned REQ_DATA_FLOPS = COARSE_W + TIME_W + RTT_W + CORR_W + SUM_RTT_W + SUM_TURN_W +
      FREQ_W + DIFF_W;

  // While a response is awaited only the timer runs, so a run that repeats at
  // the end of a chain costs little
  assign req_gate_en = start || (cal_go_i && !req_q.auto_done) ||
      ((req_q.backoff != '0) && sync_seen) ||
      !(req_q.state inside {CAL_IDLE, CAL_LAUNCH, CAL_WAIT}) || cal_launch_i ||
      ((req_q.state == CAL_WAIT) && (dn_done_i || (timer_q == '0))) || req_q.ev_done ||
      req_q.ev_fail;

  vp_clock_gate #(
      .FLOPS($bits(req_t) + REQ_DATA_FLOPS)
  ) u_req_gate (
      .clk_i    (clk_i),
      .en_i     (req_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (req_clk)
  );

  always_ff @(posedge req_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  // Response timer
  assign timer_gate_en = (req_q.state == CAL_WAIT) || cal_launch_i;

  vp_clock_gate #(
      .FLOPS(TIMEOUT_W)
  ) u_timer_gate (
      .clk_i    (clk_i),
      .en_i     (timer_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (timer_clk)
  );

  always_ff @(posedge timer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (cal_launch_i) begin
      timer_q <= req_q.timeout;
    end else if (timer_q != '0) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // ===========================================================================
  // Requester outputs
  // ===========================================================================

  assign cal_req_o      = (req_q.state == CAL_ISSUE);
  assign cal_req_sync_o = req_q.issue_sync;
  assign cal_req_tag_o  = req_q.tag;
  assign dn_rx_en_o     = req_q.rx_en;
  assign hop_delay_o    = req_q.have_good ? req_q.hop_good : cfg_i.hop_default;
  assign cal_valid_o    = req_q.have_good || (cfg_i.hop_default != '0);
  assign cal_busy_o     = req_q.busy;
  assign cal_done_o     = req_q.have_good;

  always_comb begin
    events_o              = '0;
    events_o[EV_CAL_DONE] = req_q.ev_done;
    events_o[EV_CAL_FAIL] = req_q.ev_fail;
  end

  // ===========================================================================
  // Responder
  // ===========================================================================

  rsp_t       rsp_d;
  rsp_t       rsp_q;
  logic       rsp_gate_en;
  logic       rsp_clk;

  logic       rsp_take;
  time_t      turn_full;
  logic       operand_load;
  mt_result_t turn_corr;
  corr_t      turn_clamped;

  logic       tx_send;
  frame_t     tx_frame;
  logic       tx_ready;
  logic       tx_launch;
  coarse_t    tx_launch_coarse;

  // A request that meets a response still in progress is not answered
  assign rsp_take = up_done_i && up_result_i.crc_ok && up_result_i.code_ok &&
      up_result_i.ts_ok && (up_result_i.frame.ftype == FT_CAL_REQ) && (rsp_q.state == RSP_IDLE);

  // Launch time of the response minus the request timestamp
  assign turn_full = {coarse_i, {FINE_W{1'b0}}} - rsp_q.ts_lead;

  // Turnaround in master time, from the centre of the request's fine step. The
  // conversion starts once the transmitter is free, which fixes the launch
  // cycle.
  always_comb begin
    rsp_mt_req_o        = '0;
    rsp_mt_req_o.req    = ((rsp_q.state == RSP_WAIT) && tx_ready) || (rsp_q.state == RSP_MUL);
    rsp_mt_req_o.x      = MT_LONG_W'(turn_full[TURN_W-1:0]);
    rsp_mt_req_o.y      = freq_est_i;
    rsp_mt_req_o.offset = -HALF_STEP;
  end

  assign operand_load = (rsp_q.state == RSP_WAIT) && tx_ready && rsp_mt_rsp_i.grant;

  // Field clamp in the cycle the response is sent
  assign turn_corr = rsp_mt_rsp_i.result;
  always_comb begin
    if (turn_corr < 0) begin
      turn_clamped = '0;
    end else if (turn_corr[MT_RESULT_W-1:CORR_W] != '0) begin
      turn_clamped = '1;
    end else begin
      turn_clamped = turn_corr[CORR_W-1:0];
    end
  end

  always_comb begin
    rsp_d = rsp_q;
    if (rsp_q.hold != '0) begin
      rsp_d.hold = rsp_q.hold - 1'b1;
    end

    unique case (rsp_q.state)
      RSP_IDLE: begin
        if (rsp_take) begin
          rsp_d.state   = RSP_WAIT;
          rsp_d.tag     = up_result_i.frame.seq;
          rsp_d.ts_lead = up_result_i.ts - LEAD_TIME;
          rsp_d.hold    = '0;
        end
      end

      // The transmitter stays free once seen free, so the launch is
      // LAUNCH_LEAD cycles ahead
      RSP_WAIT: begin
        if (operand_load) begin
          rsp_d.state   = RSP_MUL;
          rsp_d.settled = freq_settled_i;
        end
      end

      // Sent in the cycle the turnaround is ready
      RSP_MUL: begin
        if (rsp_mt_rsp_i.done) begin
          rsp_d.state = RSP_SENT;
        end
      end

      // The hold runs from the end of the response's gap
      RSP_SENT: begin
        if (tx_ready) begin
          rsp_d.state = RSP_IDLE;
          rsp_d.hold  = HOLD_W'(CAL_HOLD_CYCLES);
        end
      end

      default: begin
        rsp_d.state = RSP_IDLE;
      end
    endcase
  end

  // The turnaround reads only the low TURN_W bits of ts_lead, and synthesis
  // keeps no more of it, because the rest feeds assertions alone
  localparam int unsigned RSP_FLOPS = $bits(rsp_t) - (TIME_W - TURN_W);

  assign rsp_gate_en = rsp_take || (rsp_q.state != RSP_IDLE) || (rsp_q.hold != '0);

  vp_clock_gate #(
      .FLOPS(RSP_FLOPS)
  ) u_rsp_gate (
      .clk_i    (clk_i),
      .en_i     (rsp_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (rsp_clk)
  );

  always_ff @(posedge rsp_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  // ===========================================================================
  // Upstream transmitter
  // ===========================================================================

  always_comb begin
    tx_frame            = '0;
    tx_frame.ftype      = FT_CAL_RESP;
    tx_frame.corr_valid = rsp_q.settled;
    tx_frame.seq        = rsp_q.tag;
    tx_frame.corr       = turn_clamped;
  end

  assign tx_send   = (rsp_q.state == RSP_MUL) && rsp_mt_rsp_i.done;
  assign rx_hold_o = (rsp_q.state != RSP_IDLE) || (rsp_q.hold != '0);

  vp_link_tx #(
      .TYPES      (4'b0100),
      .LAUNCH_TIME(1'b0)
  ) u_up_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .coarse_i       (coarse_i),
      .send_i         (tx_send),
      .frame_i        (tx_frame),
      .ready_o        (tx_ready),
      .line_o         (up_tx_o),
      .launch_o       (tx_launch),
      .launch_coarse_o(tx_launch_coarse)
  );

  // The response transmitter keeps no launch time
  logic unused_launch;

  assign unused_launch = ^tx_launch_coarse;

  // Configuration of other units
  logic unused_inputs;

  assign unused_inputs = ^{
    req_mt_rsp_i.grant,
    cal_t1_i[FINE_W-1:0],
    cfg_i.en,
    cfg_i.gate_en,
    cfg_i.p_nom,
    cfg_i.frame_m,
    cfg_i.win,
    cfg_i.win_grow,
    cfg_i.guard,
    cfg_i.holdover_limit,
    cfg_i.lock_thresh,
    cfg_i.lock_count,
    cfg_i.kp_acq,
    cfg_i.ki_acq,
    cfg_i.kp_trk,
    cfg_i.ki_trk,
    cfg_i.i_max,
    cfg_i.recip,
    cfg_i.phase_base,
    cfg_i.mode,
    cfg_i.dt_h,
    cfg_i.dt_l,
    cfg_i.min_pulse
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  // Cycles from the report of the last good response to the hop delay's use:
  // 32 + FINE_W, and up to 86 + 2 FINE_W more when the forwarder and the
  // responder take the master-time unit first
  localparam int unsigned IN_USE_MIN = 32 + FINE_W;
  localparam int unsigned IN_USE_MAX = 118 + 3 * FINE_W;

  logic        cal_state_legal;
  logic        exch_open;
  logic        turn_fits;
  logic        req_seen;
  logic        run_goes_on;
  time_t       turn_q;
  time_t       launch_time_q;
  logic  [7:0] since_good_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q        <= '0;
      launch_time_q <= '0;
      since_good_q  <= '1;
    end else begin
      if (resp_seen && resp_match && resp_settled) begin
        since_good_q <= 8'd1;
      end else if (since_good_q != '1) begin
        since_good_q <= since_good_q + 1'b1;
      end
      if (operand_load) begin
        turn_q <= turn_full;
      end
      if (tx_send) begin
        launch_time_q <= {coarse_i + 1'b1, {FINE_W{1'b0}}};
      end
    end
  end

  assign cal_state_legal = req_q.state inside {CAL_IDLE, CAL_ISSUE, CAL_LAUNCH, CAL_WAIT,
      CAL_RTT, CAL_TAKE, CAL_LOAD, CAL_MUL, CAL_FINISH};
  assign exch_open = req_q.state inside {CAL_ISSUE, CAL_LAUNCH, CAL_WAIT, CAL_RTT, CAL_TAKE};
  assign turn_fits = (turn_full[TIME_W-1:TURN_W] == '0);
  assign req_seen = up_done_i && up_result_i.crc_ok && (up_result_i.frame.ftype == FT_CAL_REQ);

  // A run in progress stays busy or ends with its own event
  assign run_goes_on = cal_busy_o || req_q.ev_done || req_q.ev_fail;
`endif

  `VP_ASSERT_KNOWN(UpTxKnown_A, up_tx_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(DnRxEnKnown_A, dn_rx_en_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(RxHoldKnown_A, rx_hold_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CalReqKnown_A, cal_req_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(HopDelayKnown_A, hop_delay_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(StatusKnown_A, {cal_busy_o, cal_done_o, cal_valid_o}, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(EventsKnown_A, events_o, clk_i, rst_ni)
  `VP_ASSERT(CalStateLegal_A, cal_state_legal, clk_i, rst_ni)
  `VP_ASSERT(BusyMatchesState_A, cal_busy_o == (req_q.state != CAL_IDLE), clk_i, rst_ni)
  `VP_ASSERT(RxEnMatchesState_A, dn_rx_en_o == (req_q.state == CAL_WAIT), clk_i, rst_ni)
  `VP_ASSERT(RequestPulse_A, cal_req_o |=> !cal_req_o, clk_i, rst_ni)
  `VP_ASSERT(LaunchAwaited_A, cal_launch_i |-> req_q.state == CAL_LAUNCH, clk_i, rst_ni)
  `VP_ASSERT(OneOutcome_A, !(req_q.ev_done && req_q.ev_fail), clk_i, rst_ni)
  `VP_ASSERT(HopInUseCycle_A,
             req_q.ev_done |-> (since_good_q >= 8'(IN_USE_MIN)) && (since_good_q <= 8'(IN_USE_MAX)),
             clk_i, rst_ni)
  `VP_ASSERT(RetryBound_A, req_q.busy |-> req_q.retries <= req_q.retry_max, clk_i, rst_ni)
  `VP_ASSERT(ExchangeBound_A, exch_open |-> req_q.exch <= exch_last, clk_i, rst_ni)
  `VP_ASSERT(SumHeld_A, (req_q.state == CAL_MUL) && $past(req_q.state == CAL_MUL) |-> $stable
                        (sum_rtt_q) && $stable(freq_q), clk_i, rst_ni)
  `VP_ASSERT(DoneKeepsGood_A, cal_done_o |=> cal_done_o, clk_i, rst_ni)
  `VP_ASSERT(EndedHolds_A, req_q.ended |=> req_q.ended, clk_i, rst_ni)
  `VP_ASSERT(CompleteHolds_A, req_q.have_good |=> cal_valid_o, clk_i, rst_ni)
  `VP_ASSERT(StartIgnoredWhileBusy_A, cal_busy_o && cfg_i.cal_start |-> !start ##1 run_goes_on,
             clk_i, rst_ni)
  `VP_ASSERT(SendWhenReady_A, tx_send |-> tx_ready, clk_i, rst_ni)
  `VP_ASSERT(ReadyHeld_A, (rsp_q.state == RSP_MUL) |-> tx_ready, clk_i, rst_ni)
  `VP_ASSERT(ResponderFirst_A, (rsp_q.state == RSP_WAIT) && tx_ready |-> rsp_mt_rsp_i.grant, clk_i,
             rst_ni)
  `VP_ASSERT(TurnFits_A, operand_load |-> turn_fits, clk_i, rst_ni)
  `VP_ASSERT(RespLaunchTime_A, tx_launch |-> (launch_time_q - rsp_q.ts_lead == turn_q + LEAD_TIME),
             clk_i, rst_ni)
  `VP_ASSERT(HoldWhileResponding_A, rsp_q.state != RSP_IDLE |-> rx_hold_o, clk_i, rst_ni)
  `VP_ASSERT(ReqGateHolds_A, !req_gate_en |-> req_d == req_q, clk_i, rst_ni)
  `VP_ASSERT(RspGateHolds_A, !rsp_gate_en |-> rsp_d == rsp_q, clk_i, rst_ni)
  `VP_COVER(RunDone_C, req_q.ev_done, clk_i, rst_ni)
  `VP_COVER(HopInUseLate_C, req_q.ev_done && (since_good_q > 8'(IN_USE_MIN)), clk_i, rst_ni)
  `VP_COVER(RunFailed_C, req_q.ev_fail, clk_i, rst_ni)
  `VP_COVER(RunRepeated_C, start && repeat_run, clk_i, rst_ni)
  `VP_COVER(Retry_C, exch_fail && (req_q.retries != req_q.retry_max), clk_i, rst_ni)
  `VP_COVER(TagMismatch_C, resp_seen && resp_valid && !resp_match, clk_i, rst_ni)
  `VP_COVER(Unsettled_C, resp_seen && resp_match && !resp_settled, clk_i, rst_ni)
  `VP_COVER(StartWhileBusy_C, cal_busy_o && cfg_i.cal_start, clk_i, rst_ni)
  `VP_COVER(ResponseSent_C, tx_launch, clk_i, rst_ni)
  `VP_COVER(RequestWhileResponding_C, req_seen && (rsp_q.state != RSP_IDLE), clk_i, rst_ni)

endmodule
