// =============================================================================
// vp_pkg.sv : shared widths, frame fields and unit interfaces
// =============================================================================

`include "vp_config.svh"

package vp_pkg;

  // ===========================================================================
  // Build parameters
  // ===========================================================================

  localparam int unsigned NPH = `VP_NPH;
  localparam int unsigned FINE_W = `VP_FINE_W;
  localparam int unsigned NLEG = 2 * NPH;

  // ===========================================================================
  // Time and period word
  // ===========================================================================

  localparam int unsigned TIME_W = 32;
  localparam int unsigned COARSE_W = TIME_W - FINE_W;
  localparam int unsigned PERIOD_INT_W = 13 + FINE_W;
  localparam int unsigned PERIOD_FRAC_W = 24;
  localparam int unsigned PERIOD_W = PERIOD_INT_W + PERIOD_FRAC_W;
  localparam int unsigned ZACC_W = TIME_W + PERIOD_FRAC_W;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [TIME_W-1:0] stime_t;
  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [PERIOD_INT_W-1:0] pint_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic [ZACC_W-1:0] zacc_t;

  // P_NOM at reset, 480 cycles
  localparam pint_t P_NOM_INT_RESET = pint_t'(480 << FINE_W);
  localparam period_t P_NOM_RESET = {P_NOM_INT_RESET, PERIOD_FRAC_W'(0)};

  // ===========================================================================
  // Fixed latencies, in clock cycles
  // ===========================================================================

  localparam int unsigned CHIP_CYCLES = 6;
  localparam int unsigned BIT_CYCLES = 2 * CHIP_CYCLES;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned TDC_LATENCY = 2;
  localparam int unsigned RX_HOLD = 8;
  localparam int unsigned COMMIT_LEAD = 32;
  localparam int unsigned REF_LEAD = 48;
  localparam int unsigned FAULT_OFF_CYCLES = 6;
  localparam int unsigned LOS_OFF_CYCLES = 4;
  localparam int unsigned SERVO_MAX_CYCLES = 64;
  localparam int unsigned MIN_GAP_BITS = 2;
  localparam int unsigned CAL_HOLD_CYCLES = 1024;

  // ===========================================================================
  // Frame format
  // ===========================================================================

  localparam logic [3:0] PREAMBLE = 4'b1011;
  localparam int unsigned PRE_BITS = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned NACT_W = 6;
  localparam int unsigned CMD_W = 16;
  localparam int unsigned CORR_W = 24;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned CORR_FRAC = 7;
  localparam int unsigned MAX_N = 32;

  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  localparam int unsigned SYNC_BITS = 78;
  localparam int unsigned CAL_REQ_BITS = 32;
  localparam int unsigned CAL_RESP_BITS = 56;

  typedef enum logic [1:0] {
    FT_SYNC     = 2'b00,
    FT_CAL_REQ  = 2'b01,
    FT_CAL_RESP = 2'b10,
    FT_RSVD     = 2'b11
  } frame_type_e;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [NACT_W-1:0] nact_t;
  typedef logic [CORR_W-1:0] corr_t;

  typedef struct packed {
    logic  valid;
    logic  rsvd;
    nact_t n_new;
    seq_t  apply_seq;
  } cmd_t;

  typedef struct packed {
    frame_type_e ftype;
    logic        corr_valid;
    logic        cal_follows;
    seq_t        seq;
    nact_t       n_active;
    cmd_t        cmd;
    corr_t       corr;
  } frame_t;

  // ===========================================================================
  // Sync state machine
  // ===========================================================================

  typedef enum logic [2:0] {
    ST_OFF      = 3'd0,
    ST_ACQUIRE  = 3'd1,
    ST_TRACK    = 3'd2,
    ST_HOLDOVER = 3'd3,
    ST_LOS      = 3'd4
  } sync_state_e;

  // ===========================================================================
  // Receiver result
  // ===========================================================================

  typedef struct packed {
    frame_t frame;
    time_t  ts;
    logic   ts_ok;
    logic   code_ok;
    logic   crc_ok;
  } rx_result_t;

  // ===========================================================================
  // Servo jobs and results
  // ===========================================================================

  typedef enum logic [1:0] {
    SJ_STEP = 2'd0,
    SJ_ACQ  = 2'd1,
    SJ_TRK  = 2'd2,
    SJ_HOLD = 2'd3
  } servo_job_e;

  // Gain shift added to the register shift, L (or L_M for a frequency step)
  localparam int unsigned GAIN_ADJ_W = 5;

  typedef logic [GAIN_ADJ_W-1:0] gain_adj_t;

  // Step-down of one gain, c_p or c_i
  localparam int unsigned STEP_ADJ_W = 3;

  typedef logic [STEP_ADJ_W-1:0] step_adj_t;

  // Fit index j of the acquisition, held at its largest code. The gains stop
  // falling at FIT_LAST, and lock needs FIT_MIN.
  localparam int unsigned FIT_W = 6;
  localparam int unsigned FIT_LAST = 48;
  localparam int unsigned FIT_MIN = 10;

  typedef logic [FIT_W-1:0] fit_t;

  // Valley count n from the window's boundary to the report
  localparam int unsigned VALLEY_W = 11;

  typedef logic [VALLEY_W-1:0] valley_t;

  typedef struct packed {
    servo_job_e kind;
    logic       fstep;
    logic       restep;
    logic       handover;
    logic       lock_last;
    fit_t       fit;
    valley_t    valleys;
    logic       early;
    gain_adj_t  gain_adj;
    step_adj_t  kp_adj;
    step_adj_t  ki_adj;
    time_t      ts;
    corr_t      corr;
    time_t      ref_time;
    seq_t       seq;
    logic       corr_valid;
  } servo_req_t;

  typedef struct packed {
    logic               stepped;
    logic               fstep;
    logic               acq_step;
    stime_t             step_val;
    stime_t             e_full;
    logic signed [31:0] integ;
    logic signed [17:0] freq_est;
    period_t            period;
  } servo_res_t;

  // ===========================================================================
  // Reference period record from the time base
  // ===========================================================================

  typedef struct packed {
    time_t      z_cur;
    time_t      z_next;
    pint_t      p_int;
    logic [7:0] pidx;
    logic       boundary;
    logic       next_boundary;
    seq_t       seq;
  } ref_rec_t;

  // ===========================================================================
  // Accepted-frame report from the window to the planner
  // ===========================================================================

  typedef struct packed {
    logic  acquire;
    logic  seq_jump;
    seq_t  win_seq;
    nact_t n_active;
    cmd_t  cmd;
  } frame_rpt_t;

  // ===========================================================================
  // Pending gate edge
  // ===========================================================================

  typedef struct packed {
    time_t t;
    logic  level;
  } edge_t;

  // ===========================================================================
  // Modulator job, carried through the edge pipeline
  // ===========================================================================

  localparam int unsigned DT_W = 16;

  typedef struct packed {
    logic [NPH-1:0]  phase;
    time_t           valley;
    logic            saw;
    logic [DT_W-1:0] dt_h;
    logic [DT_W-1:0] dt_l;
    logic            high;
    logic            start;
  } mod_job_t;

  // ===========================================================================
  // Gain and register fields
  // ===========================================================================

  // Window half-width and growth, in fine steps
  localparam int unsigned WIN_W = 20;

  typedef struct packed {
    logic [5:0]  shift;
    logic [17:0] mant;
  } gain_t;

  typedef struct packed {
    logic             en;
    logic             gate_en;
    period_t          p_nom;
    logic [7:0]       frame_m;
    logic [WIN_W-1:0] win;
    logic [WIN_W-1:0] win_grow;
    logic [15:0]      guard;
    logic [7:0]       holdover_limit;
    logic [15:0]      lock_thresh;
    logic [3:0]       lock_count;
    gain_t            kp_acq;
    gain_t            ki_acq;
    gain_t            kp_trk;
    gain_t            ki_trk;
    logic [30:0]      i_max;
    gain_t            recip;
    logic [4:0]       phase_base;
    logic [7:0]       mode;
    logic [15:0]      dt_h;
    logic [15:0]      dt_l;
    logic [15:0]      min_pulse;
    logic             cal_start;
    logic [2:0]       cal_log2;
    logic [3:0]       cal_retry;
    logic [15:0]      cal_timeout;
    corr_t            hop_default;
  } cfg_t;

  // ===========================================================================
  // Status seen by the registers
  // ===========================================================================

  typedef struct packed {
    sync_state_e        state;
    logic               locked;
    logic               stepped;
    logic               freq_settled;
    logic               cal_done;
    logic               cal_busy;
    nact_t              n;
    seq_t               seq;
    logic [7:0]         pidx;
    logic               cmd_pending;
    nact_t              cmd_n_new;
    seq_t               cmd_apply_seq;
    period_t            period;
    logic signed [31:0] integ;
    logic signed [17:0] freq_est;
    stime_t             phase_err;
    stime_t             arrival;
    logic [7:0]         active;
    logic [7:0]         running;
    logic [7:0]         fault_in;
    logic [7:0]         fault_latch;
    corr_t              hop_delay;
  } status_t;

  typedef struct packed {
    time_t  ts;
    seq_t   seq;
    logic   corr_valid;
    stime_t e_full;
  } capture_t;

  // ===========================================================================
  // Master-time conversion
  // ===========================================================================

  // A long operand is a calibration run's round-trip sum, of up to 128
  // exchanges within a 16-bit time-out each
  localparam int unsigned MT_FREQ_W = 18;
  localparam int unsigned MT_SHORT_W = 17;
  localparam int unsigned MT_LONG_W = 16 + FINE_W + 7;
  localparam int unsigned MT_RESULT_W = MT_LONG_W + CORR_FRAC - FINE_W + 2;

  typedef logic signed [MT_RESULT_W-1:0] mt_result_t;

  typedef struct packed {
    logic                 req;
    logic [MT_LONG_W-1:0] x;
    logic [MT_FREQ_W-1:0] y;
    mt_result_t           offset;
  } mt_req_t;

  typedef struct packed {
    logic       grant;
    logic       done;
    mt_result_t result;
  } mt_rsp_t;

  // ===========================================================================
  // Events
  // ===========================================================================

  localparam int unsigned EV_LOCK = 0;
  localparam int unsigned EV_HOLDOVER = 1;
  localparam int unsigned EV_LOS = 2;
  localparam int unsigned EV_SEQ_JUMP = 3;
  localparam int unsigned EV_CMD_APPLY = 4;
  localparam int unsigned EV_CMD_LATE = 5;
  localparam int unsigned EV_CMD_DROP = 6;
  localparam int unsigned EV_AXIS_ERR = 7;
  localparam int unsigned EV_FAULT = 8;
  localparam int unsigned EV_CRC_ERR = 9;
  localparam int unsigned EV_CODE_ERR = 10;
  localparam int unsigned EV_WIN_REJ = 11;
  localparam int unsigned EV_TDC_MISS = 12;
  localparam int unsigned EV_CAP = 13;
  localparam int unsigned EV_CAL_DONE = 14;
  localparam int unsigned EV_CAL_FAIL = 15;
  localparam int unsigned EV_ILOCK = 16;
  localparam int unsigned EV_MISS = 17;
  localparam int unsigned EV_W = 18;

  typedef logic [EV_W-1:0] events_t;

  // ===========================================================================
  // Release
  // ===========================================================================

  typedef struct packed {
    logic [7:0] major;
    logic [7:0] minor;
  } version_t;

  localparam version_t VERSION = '{major: 8'd0, minor: 8'd9};

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // 32-bit add as two halves, the upper one for both carries
  function automatic time_t time_add_split(time_t a, time_t b);
    logic [  TIME_W/2:0] low;
    logic [TIME_W/2-1:0] high_0;
    logic [TIME_W/2-1:0] high_1;
    low = {1'b0, a[TIME_W/2-1:0]} + {1'b0, b[TIME_W/2-1:0]};
    high_0 = a[TIME_W-1:TIME_W/2] + b[TIME_W-1:TIME_W/2];
    high_1 = a[TIME_W-1:TIME_W/2] + b[TIME_W-1:TIME_W/2] + 1'b1;
    return {low[TIME_W/2] ? high_1 : high_0, low[TIME_W/2-1:0]};
  endfunction

  // Modular time compare: a at or before b
  function automatic logic time_le(time_t a, time_t b);
    time_t diff;
    diff = b - a;
    return !diff[TIME_W-1];
  endfunction

endpackage
