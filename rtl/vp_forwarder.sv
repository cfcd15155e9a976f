// =============================================================================
// vp_forwarder.sv : SYNC forwarding and calibration requests downstream
// =============================================================================

`include "vp_assert.svh"

module vp_forwarder
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Upstream receiver
    input logic       rx_busy_i,
    input logic       rx_done_i,
    input rx_result_t rx_result_i,

    // Time base and servo
    input coarse_t            coarse_i,
    input logic signed [17:0] freq_est_i,

    // Hop calibration
    input  corr_t hop_delay_i,
    input  logic  cal_valid_i,
    input  logic  cal_busy_i,
    input  logic  cal_req_i,
    input  logic  cal_req_sync_i,
    input  seq_t  cal_req_tag_i,
    output logic  cal_launch_o,
    output time_t cal_t1_o,

    // Master-time conversion
    output mt_req_t mt_req_o,
    input  mt_rsp_t mt_rsp_i,

    // Downstream line
    output logic dn_tx_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  // No frame waits for a calibration request, so its residence is about 960
  // cycles, below 2^RES_W fine steps at every FINE_W
  localparam int unsigned RES_W = MT_SHORT_W;
  localparam int unsigned CORR_SHIFT = CORR_FRAC - FINE_W;
  localparam int unsigned BASE_W = CORR_W + 1;
  // The converted residence is a few hundred thousand units, so the sum is
  // kept no wider than the field needs
  localparam int unsigned TOTAL_W = CORR_W + 3;

  // Cycles from the cycle that takes the residence to the launch, which
  // launches a frame reported in cycle r at r + 23
  localparam int unsigned LAUNCH_LEAD = 22;
  localparam time_t LEAD_TIME = time_t'(LAUNCH_LEAD) << FINE_W;

  // The timestamp is taken at the centre of its fine step
  localparam mt_result_t HALF_STEP = -(mt_result_t'(1) <<< (CORR_SHIFT - 1));

  localparam logic signed [TOTAL_W-1:0] CORR_MAX = TOTAL_W'({CORR_W{1'b1}});

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    FWD_IDLE   = 3'd0,
    FWD_WAIT   = 3'd1,
    FWD_MUL    = 3'd2,
    FWD_MASTER = 3'd3,
    FWD_SEND   = 3'd4
  } fwd_state_e;

  typedef struct packed {
    fwd_state_e        state;
    frame_t            frame;
    time_t             ts_lead;
    logic [BASE_W-1:0] base;
    corr_t             corr;
    logic              hop_valid;
    logic              req_pend;
    logic              req_sync;
    seq_t              req_tag;
    logic              req_fly;
  } fwd_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  fwd_t                      fwd_d;
  fwd_t                      fwd_q;
  logic                      gate_en;
  logic                      clk_gated;

  logic                      sync_take;
  logic                      rx_busy_q;
  logic                      follows;
  logic                      req_send;
  time_t                     res_full;

  logic                      operand_load;
  corr_t                     hop_q;
  logic signed [TOTAL_W-1:0] total;

  logic                      tx_send;
  frame_t                    tx_frame;
  logic                      tx_ready;
  logic                      tx_launch;
  coarse_t                   tx_launch_coarse;

  // ===========================================================================
  // Frame selection
  // ===========================================================================

  assign sync_take = rx_done_i && rx_result_i.crc_ok && rx_result_i.code_ok &&
      rx_result_i.ts_ok && (rx_result_i.frame.ftype == FT_SYNC) && (fwd_q.state == FWD_IDLE);

  // A request goes only while no frame arrives upstream. A SYNC frame is
  // reported at least 920 cycles after its leading edge and the request leaves
  // the line 409 cycles after it is sent, so the frame never waits. The busy
  // flag is registered for timing, and it covers a report in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_busy_q <= 1'b0;
    end else begin
      rx_busy_q <= rx_busy_i;
    end
  end

  // CAL_FOLLOWS of a SYNC frame, decided in its send cycle, which also releases
  // every request that waits for a frame, one issued in that cycle included.
  // The flag and the release then always name the same frame.
  assign follows = (fwd_q.state == FWD_SEND) && (cal_busy_i || fwd_q.req_pend || cal_req_i);

  assign req_send = (fwd_q.state == FWD_IDLE) && fwd_q.req_pend && !fwd_q.req_sync && tx_ready &&
      !rx_busy_q;

  // ===========================================================================
  // Residence in master time
  // ===========================================================================

  // Launch time of the forwarded edge minus the received timestamp
  assign res_full = {coarse_i, {FINE_W{1'b0}}} - fwd_q.ts_lead;

  // The conversion starts once the transmitter is free, which fixes the launch
  // cycle. The forwarder is the unit's first port, so it never waits.
  always_comb begin
    mt_req_o = '0;
    mt_req_o.req    = ((fwd_q.state == FWD_WAIT) && tx_ready) ||
        (fwd_q.state inside {FWD_MUL, FWD_MASTER});
    mt_req_o.x = MT_LONG_W'(res_full[RES_W-1:0]);
    mt_req_o.y = freq_est_i;
    mt_req_o.offset = HALF_STEP;
  end

  assign operand_load = (fwd_q.state == FWD_WAIT) && tx_ready && mt_rsp_i.grant;

  // Hop delay in a data flop without reset, taken with y
  always_ff @(posedge clk_gated) begin
    if (operand_load) begin
      hop_q <= hop_delay_i;
    end
  end

  // Forwarded correction, clamped to the field
  assign total = TOTAL_W'($signed({2'b00, fwd_q.base})) + TOTAL_W'(mt_rsp_i.result);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    fwd_d = fwd_q;

    unique case (fwd_q.state)
      FWD_IDLE: begin
        if (sync_take) begin
          fwd_d.state   = FWD_WAIT;
          fwd_d.frame   = rx_result_i.frame;
          fwd_d.ts_lead = rx_result_i.ts - LEAD_TIME;
        end
      end

      // The transmitter stays free once seen free, so the launch is
      // LAUNCH_LEAD cycles ahead. CORR_VALID is taken with the hop delay, so
      // that a run that ends in the last 22 cycles never validates the old one.
      FWD_WAIT: begin
        if (operand_load) begin
          fwd_d.state     = FWD_MUL;
          fwd_d.hop_valid = cal_valid_i;
        end
      end

      FWD_MUL: begin
        fwd_d.state = FWD_MASTER;
        fwd_d.base  = BASE_W'(fwd_q.frame.corr) + BASE_W'(hop_q);
      end

      // Residence in master time, ready LAUNCH_LEAD - 2 cycles after the load
      FWD_MASTER: begin
        if (mt_rsp_i.done) begin
          fwd_d.state = FWD_SEND;
          if (total < 0) begin
            fwd_d.corr = '0;
          end else if (total > CORR_MAX) begin
            fwd_d.corr = '1;
          end else begin
            fwd_d.corr = total[CORR_W-1:0];
          end
        end
      end

      FWD_SEND: begin
        fwd_d.state = FWD_IDLE;
      end

      default: begin
        fwd_d.state = FWD_IDLE;
      end
    endcase

    // Calibration request
    if (req_send) begin
      fwd_d.req_pend = 1'b0;
      fwd_d.req_fly  = 1'b1;
    end
    if (tx_launch) begin
      fwd_d.req_fly = 1'b0;
    end
    if (cal_req_i) begin
      fwd_d.req_pend = 1'b1;
      fwd_d.req_sync = cal_req_sync_i;
      fwd_d.req_tag  = cal_req_tag_i;
    end
    if (follows) begin
      fwd_d.req_sync = 1'b0;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  // Synthesis keeps only the low RES_W bits of ts_lead, which the residence
  // reads, and drops the held frame's type and CAL_FOLLOWS, which are constant
  // or replaced
  localparam int unsigned GATED_FLOPS = $bits(
      fwd_t
  ) + CORR_W - (TIME_W - RES_W) - $bits(
      frame_type_e
  ) - 1;

  assign gate_en = sync_take || (fwd_q.state != FWD_IDLE) || req_send || fwd_q.req_fly || cal_req_i;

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
      fwd_q <= '0;
    end else begin
      fwd_q <= fwd_d;
    end
  end

  // ===========================================================================
  // Downstream transmitter
  // ===========================================================================

  always_comb begin
    tx_frame = '0;
    if (fwd_q.state == FWD_SEND) begin
      tx_frame             = fwd_q.frame;
      tx_frame.corr_valid  = fwd_q.frame.corr_valid && fwd_q.hop_valid;
      tx_frame.cal_follows = follows;
      tx_frame.corr        = fwd_q.corr;
    end else begin
      tx_frame.ftype = FT_CAL_REQ;
      tx_frame.seq   = fwd_q.req_tag;
    end
  end

  assign tx_send = (fwd_q.state == FWD_SEND) || req_send;

  vp_link_tx #(
      .TYPES      (4'b0011),
      .LAUNCH_TIME(1'b1)
  ) u_dn_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .coarse_i       (coarse_i),
      .send_i         (tx_send),
      .frame_i        (tx_frame),
      .ready_o        (tx_ready),
      .line_o         (dn_tx_o),
      .launch_o       (tx_launch),
      .launch_coarse_o(tx_launch_coarse)
  );

  assign cal_launch_o = tx_launch && fwd_q.req_fly;
  assign cal_t1_o     = {tx_launch_coarse, {FINE_W{1'b0}}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  logic  state_legal;
  logic  sync_fly_q;
  logic  req_line_q;
  logic  res_fits;
  logic  sync_valid;
  time_t res_q;
  time_t launch_time;

  assign state_legal = fwd_q.state inside {FWD_IDLE, FWD_WAIT, FWD_MUL, FWD_MASTER, FWD_SEND};
  assign res_fits = (res_full[TIME_W-1:RES_W] == '0);
  assign sync_valid = rx_done_i && rx_result_i.crc_ok && rx_result_i.code_ok &&
      rx_result_i.ts_ok && (rx_result_i.frame.ftype == FT_SYNC);
  assign launch_time = {tx_launch_coarse, {FINE_W{1'b0}}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_fly_q <= 1'b0;
      req_line_q <= 1'b0;
      res_q      <= '0;
    end else begin
      if (req_send) begin
        req_line_q <= 1'b1;
      end else if (tx_ready) begin
        req_line_q <= 1'b0;
      end
      if (fwd_q.state == FWD_SEND) begin
        sync_fly_q <= 1'b1;
      end else if (tx_launch) begin
        sync_fly_q <= 1'b0;
      end
      if (operand_load) begin
        res_q <= res_full;
      end
    end
  end
`endif

  `VP_ASSERT_KNOWN(DnTxKnown_A, dn_tx_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CalLaunchKnown_A, cal_launch_o, clk_i, rst_ni)
  `VP_ASSERT(CalT1Known_A, cal_launch_o |-> !$isunknown(cal_t1_o), clk_i, rst_ni)
  `VP_ASSERT(StateLegal_A, state_legal, clk_i, rst_ni)
  `VP_ASSERT(SendWhenReady_A, tx_send |-> tx_ready, clk_i, rst_ni)
  `VP_ASSERT(ReadyHeld_A, (fwd_q.state inside {FWD_MUL, FWD_MASTER, FWD_SEND}) |-> tx_ready, clk_i,
             rst_ni)
  `VP_ASSERT(ResidenceFits_A, operand_load |-> res_fits, clk_i, rst_ni)
  `VP_ASSERT(SyncNeverWaits_A, (fwd_q.state == FWD_WAIT) |-> !req_line_q, clk_i, rst_ni)
  `VP_ASSERT(ConvertedFits_A, (fwd_q.state == FWD_MASTER) && mt_rsp_i.done |-> ($signed
                              (mt_rsp_i.result) == MT_RESULT_W'($signed(TOTAL_W'(mt_rsp_i.result))
                              )), clk_i, rst_ni)
  `VP_ASSERT(ConversionFirst_A, (fwd_q.state == FWD_WAIT) && tx_ready |-> mt_rsp_i.grant, clk_i,
             rst_ni)
  `VP_ASSERT(ConversionInTime_A, (fwd_q.state == FWD_SEND) |-> $past(mt_rsp_i.done), clk_i, rst_ni)
  `VP_ASSERT(SyncLaunchTime_A,
             tx_launch && sync_fly_q |-> (launch_time - fwd_q.ts_lead == res_q + LEAD_TIME), clk_i,
             rst_ni)
  `VP_ASSERT(OneRequest_A, cal_req_i |-> !fwd_q.req_pend && !fwd_q.req_fly, clk_i, rst_ni)
  `VP_ASSERT(RequestAfterSync_A, req_send |-> !sync_take && (fwd_q.state == FWD_IDLE), clk_i,
             rst_ni)
  `VP_ASSERT(LaunchOwner_A, tx_launch |-> sync_fly_q != fwd_q.req_fly, clk_i, rst_ni)
  `VP_ASSERT(FlaggedForRequest_A,
             (fwd_q.state == FWD_SEND) && (fwd_q.req_pend || cal_req_i) |-> tx_frame.cal_follows,
             clk_i, rst_ni)
  `VP_ASSERT(NoWaitAfterSend_A, (fwd_q.state == FWD_SEND) |=> !(fwd_q.req_pend && fwd_q.req_sync),
             clk_i, rst_ni)
  `VP_ASSERT(GateHolds_A, !gate_en |-> fwd_d == fwd_q, clk_i, rst_ni)
  `VP_COVER(SyncForwarded_C, (fwd_q.state == FWD_SEND), clk_i, rst_ni)
  `VP_COVER(SyncFlagged_C, (fwd_q.state == FWD_SEND) && fwd_q.req_pend, clk_i, rst_ni)
  `VP_COVER(SyncWaitsForTx_C, (fwd_q.state == FWD_WAIT) && !tx_ready, clk_i, rst_ni)
  `VP_COVER(SyncDropped_C, sync_valid && (fwd_q.state != FWD_IDLE), clk_i, rst_ni)
  `VP_COVER(CorrClamped_C, (fwd_q.state == FWD_MASTER) && mt_rsp_i.done && (total > CORR_MAX),
            clk_i, rst_ni)
  `VP_COVER(RequestSent_C, cal_launch_o, clk_i, rst_ni)
  `VP_COVER(RequestHeldByFrame_C,
            (fwd_q.state == FWD_IDLE) && fwd_q.req_pend && !fwd_q.req_sync && tx_ready && rx_busy_q,
            clk_i, rst_ni)

endmodule
