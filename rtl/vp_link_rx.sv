// =============================================================================
// vp_link_rx.sv : Manchester link receiver with edge timestamp
// =============================================================================

`include "vp_assert.svh"

module vp_link_rx
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Front end
    input logic  rx_en_i,
    input logic  line_i,
    input logic  tdc_valid_i,
    input fine_t tdc_code_i,

    // Time base
    input coarse_t coarse_i,

    // Frame report
    output logic       edge_o,
    output logic       busy_o,
    output logic       done_o,
    output rx_result_t result_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned PHASE_W = $clog2(BIT_CYCLES);
  localparam int unsigned BIT_W = $clog2(SYNC_BITS);
  localparam int unsigned FRAME_W = $bits(frame_t);
  localparam int unsigned HDR_W = $bits(frame_type_e) + 2 + SEQ_W;
  localparam int unsigned MID_SLACK = 2;
  localparam int unsigned SECOND_CHIP = CHIP_CYCLES + CHIP_CYCLES / 2;

  // Sample phases, counted from the chip boundary that opens a bit
  localparam logic [PHASE_W-1:0] PHASE_FIRST_CHIP = PHASE_W'(CHIP_CYCLES / 2);
  localparam logic [PHASE_W-1:0] PHASE_MID = PHASE_W'(CHIP_CYCLES);
  localparam logic [PHASE_W-1:0] PHASE_MID_OPEN = PHASE_W'(CHIP_CYCLES - MID_SLACK);
  localparam logic [PHASE_W-1:0] PHASE_MID_CLOSE = PHASE_W'(CHIP_CYCLES + MID_SLACK);
  localparam logic [PHASE_W-1:0] PHASE_SECOND_CHIP = PHASE_W'(SECOND_CHIP);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(BIT_CYCLES - 1);

  // Bits that end a checked field
  localparam logic [BIT_W-1:0] BIT_PREAMBLE_END = BIT_W'(PRE_BITS);
  localparam logic [BIT_W-1:0] BIT_TYPE_LAST = BIT_W'(PRE_BITS + 1);
  localparam logic [BIT_W-1:0] BIT_NACT_LAST = BIT_W'(PRE_BITS + HDR_W + NACT_W - 1);
  localparam logic [BIT_W-1:0] BIT_CMD_N_LAST = BIT_W'(PRE_BITS + HDR_W + NACT_W + 2 + NACT_W - 1);

  // Frame layout per type
  localparam logic [BIT_W-1:0] SYNC_CRC_FIRST = BIT_W'(SYNC_BITS - CRC_W);
  localparam logic [BIT_W-1:0] REQ_CRC_FIRST = BIT_W'(CAL_REQ_BITS - CRC_W);
  localparam logic [BIT_W-1:0] RESP_CRC_FIRST = BIT_W'(CAL_RESP_BITS - CRC_W);
  localparam logic [BIT_W-1:0] SYNC_LAST = BIT_W'(SYNC_BITS - 1);
  localparam logic [BIT_W-1:0] REQ_LAST = BIT_W'(CAL_REQ_BITS - 1);
  localparam logic [BIT_W-1:0] RESP_LAST = BIT_W'(CAL_RESP_BITS - 1);

  // A frame holds the line low for up to two chips, and each sampled edge can
  // slip by one cycle. A longer low run is taken as idle line.
  localparam int unsigned IDLE_CYCLES = BIT_CYCLES + 4;
  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);

  // The gap counter starts after the second-chip check of the last bit. Hunting
  // resumes a few cycles before the nominal end of the gap, so that a jittered
  // edge at the minimum gap is still taken.
  localparam int unsigned GAP_SLACK = 3;
  localparam int unsigned GAP_HUNT = BIT_CYCLES + MIN_GAP_BITS * BIT_CYCLES - GAP_SLACK;
  localparam int unsigned GAP_W = $clog2(GAP_HUNT);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(GAP_HUNT - SECOND_CHIP - 2);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    RX_OFF       = 3'd0,
    RX_PARTIAL   = 3'd1,
    RX_WAIT_IDLE = 3'd2,
    RX_HUNT      = 3'd3,
    RX_BIT       = 3'd4,
    RX_GAP       = 3'd5
  } rx_state_e;

  typedef struct packed {
    rx_state_e          state;
    logic [PHASE_W-1:0] phase;
    logic [BIT_W-1:0]   bit_index;
    logic               chip;
    logic               mid_seen;
    logic [FRAME_W-1:0] fields;
    logic [CRC_W-1:0]   crc;
    frame_type_e        ftype;
    logic               partial;
    logic               pair_wait;
    time_t              ts;
    logic               ts_ok;
    logic               code_ok;
    logic [GAP_W-1:0]   gap;
    logic               tdc_valid;
    time_t              tdc_ts;
    logic               edge_seen;
    logic               done;
  } rx_dec_t;

  localparam rx_dec_t DEC_RESET = '{
      state: RX_OFF,
      ftype: FT_SYNC,
      crc: CRC_INIT,
      code_ok: 1'b1,
      default: '0
  };

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                 line_s;
  logic    [IDLE_W-1:0] low_run_d;
  logic    [IDLE_W-1:0] low_run_q;
  logic                 line_idle;
  logic                 line_rise;
  logic                 idle_clk_en;
  logic                 idle_clk;

  rx_dec_t              dec_d;
  rx_dec_t              dec_q;
  logic                 dec_work;
  logic                 dec_clk_en;
  logic                 dec_clk;

  time_t                tdc_ts;
  logic                 armed;
  logic                 mid_frame;
  logic                 start_lead;
  logic                 start_partial;

  logic                 in_bit;
  logic                 mid_found;
  logic                 mid_missing;
  logic                 second_bad;
  logic                 malformed;
  logic                 violation;
  logic                 complete;
  logic                 store_bit;
  logic    [ BIT_W-1:0] crc_first;
  logic    [ BIT_W-1:0] last_bit;
  logic    [ CRC_W-1:0] crc_next;
  nact_t                field_n;

  // ===========================================================================
  // Line sampler
  // ===========================================================================

  vp_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_line_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (line_i),
      .q_o   (line_s)
  );

  // ===========================================================================
  // Idle detector
  // ===========================================================================

  // Kept running while the decoder is off, so that an enable that rises in
  // the middle of a frame is recognized.
  assign line_idle = (low_run_q == IDLE_W'(IDLE_CYCLES));
  assign line_rise = line_s && (low_run_q != '0);

  always_comb begin
    low_run_d = low_run_q;
    if (line_s) begin
      low_run_d = '0;
    end else if (!line_idle) begin
      low_run_d = low_run_q + 1'b1;
    end
  end

  assign idle_clk_en = (low_run_d != low_run_q);

  vp_clock_gate #(
      .FLOPS(IDLE_W)
  ) u_idle_gate (
      .clk_i    (clk_i),
      .en_i     (idle_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (idle_clk)
  );

  always_ff @(posedge idle_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      low_run_q <= IDLE_W'(IDLE_CYCLES);
    end else begin
      low_run_q <= low_run_d;
    end
  end

  // ===========================================================================
  // Leading edge and TDC pairing
  // ===========================================================================

  assign tdc_ts = {coarse_i - coarse_t'(TDC_LATENCY), tdc_code_i};

  assign armed = (dec_q.state == RX_HUNT) ||
      ((dec_q.state == RX_OFF || dec_q.state == RX_PARTIAL || dec_q.state == RX_WAIT_IDLE) &&
       line_idle);
  assign mid_frame = (dec_q.state == RX_OFF || dec_q.state == RX_PARTIAL) && !line_idle;
  assign start_lead = armed && line_rise;
  assign start_partial = mid_frame && line_rise;

  // ===========================================================================
  // Bit decoder
  // ===========================================================================

  assign in_bit = (dec_q.state == RX_BIT);

  assign mid_found = in_bit && !dec_q.mid_seen && (dec_q.phase >= PHASE_MID_OPEN) &&
      (dec_q.phase <= PHASE_MID_CLOSE) && (line_s != dec_q.chip);
  assign mid_missing = in_bit && !dec_q.mid_seen && (dec_q.phase == PHASE_MID_CLOSE) &&
      (line_s == dec_q.chip);
  assign second_bad = in_bit && (dec_q.phase == PHASE_SECOND_CHIP) && (line_s == dec_q.chip);

  always_comb begin
    unique case (dec_q.ftype)
      FT_CAL_REQ: begin
        crc_first = REQ_CRC_FIRST;
        last_bit  = REQ_LAST;
      end
      FT_CAL_RESP: begin
        crc_first = RESP_CRC_FIRST;
        last_bit  = RESP_LAST;
      end
      default: begin
        crc_first = SYNC_CRC_FIRST;
        last_bit  = SYNC_LAST;
      end
    endcase
  end

  // Field checks on the bit being decided
  assign field_n = {dec_q.fields[NACT_W-2:0], dec_q.chip};

  always_comb begin
    malformed = 1'b0;
    if (dec_q.bit_index < BIT_PREAMBLE_END) begin
      malformed = (dec_q.chip != PREAMBLE[2'(PRE_BITS-1)-dec_q.bit_index[1:0]]);
    end else if (dec_q.bit_index == BIT_TYPE_LAST) begin
      malformed = ({dec_q.fields[0], dec_q.chip} == FT_RSVD);
    end else if (dec_q.bit_index == BIT_NACT_LAST && dec_q.ftype == FT_SYNC) begin
      malformed = (field_n == '0) || (field_n > nact_t'(MAX_N));
    end else if (dec_q.bit_index == BIT_CMD_N_LAST && dec_q.ftype == FT_SYNC) begin
      malformed = dec_q.fields[NACT_W] && ((field_n == '0) || (field_n > nact_t'(MAX_N)));
    end
  end

  assign store_bit = (dec_q.bit_index >= BIT_PREAMBLE_END) && (dec_q.bit_index < crc_first);
  assign violation = (in_bit && dec_q.partial) || mid_missing || second_bad ||
      (mid_found && malformed);
  assign complete = in_bit && (dec_q.phase == PHASE_SECOND_CHIP) && !second_bad &&
      (dec_q.bit_index == last_bit);

  vp_crc16 u_crc (
      .crc_i(dec_q.crc),
      .bit_i(dec_q.chip),
      .crc_o(crc_next)
  );

  // ===========================================================================
  // Decoder state
  // ===========================================================================

  always_comb begin
    dec_d           = dec_q;
    dec_d.edge_seen = 1'b0;
    dec_d.done      = 1'b0;
    dec_d.tdc_valid = tdc_valid_i && rx_en_i;
    if (tdc_valid_i && rx_en_i) begin
      dec_d.tdc_ts = tdc_ts;
    end

    if (!rx_en_i) begin
      // Abandon a frame in progress without a report
      dec_d.state = RX_OFF;
    end else begin
      unique case (dec_q.state)
        RX_OFF, RX_PARTIAL, RX_WAIT_IDLE, RX_HUNT: begin
          if (start_lead || start_partial) begin
            dec_d.state     = RX_BIT;
            dec_d.phase     = PHASE_W'(1);
            dec_d.bit_index = '0;
            dec_d.chip      = 1'b0;
            dec_d.mid_seen  = 1'b0;
            dec_d.fields    = '0;
            dec_d.crc       = CRC_INIT;
            dec_d.ftype     = FT_SYNC;
            dec_d.partial   = start_partial;
            dec_d.edge_seen = 1'b1;

            // Sampler late, nominal, or early against the TDC
            if (dec_q.tdc_valid) begin
              dec_d.ts        = dec_q.tdc_ts;
              dec_d.ts_ok     = 1'b1;
              dec_d.pair_wait = 1'b0;
            end else if (tdc_valid_i) begin
              dec_d.ts        = tdc_ts;
              dec_d.ts_ok     = 1'b1;
              dec_d.pair_wait = 1'b0;
            end else begin
              dec_d.ts        = '0;
              dec_d.ts_ok     = 1'b0;
              dec_d.pair_wait = 1'b1;
            end
          end else if (armed) begin
            dec_d.state = RX_HUNT;
          end else if (dec_q.state == RX_OFF) begin
            dec_d.state = RX_PARTIAL;
          end
        end

        RX_BIT: begin
          // Bit clock
          if (dec_q.phase == PHASE_LAST) begin
            dec_d.phase     = '0;
            dec_d.bit_index = dec_q.bit_index + 1'b1;
            dec_d.mid_seen  = 1'b0;
          end else begin
            dec_d.phase = dec_q.phase + 1'b1;
          end

          // Late TDC report
          if (dec_q.pair_wait) begin
            dec_d.pair_wait = 1'b0;
            if (tdc_valid_i) begin
              dec_d.ts    = tdc_ts;
              dec_d.ts_ok = 1'b1;
            end
          end

          if (dec_q.phase == PHASE_FIRST_CHIP) begin
            dec_d.chip = line_s;
          end

          // Mid-bit transition decides the bit and realigns the phase
          if (mid_found) begin
            dec_d.phase    = PHASE_MID + 1'b1;
            dec_d.mid_seen = 1'b1;
            if (store_bit) begin
              dec_d.fields = {dec_q.fields[FRAME_W-2:0], dec_q.chip};
            end
            if (dec_q.bit_index >= BIT_PREAMBLE_END) begin
              dec_d.crc = crc_next;
            end
            if (dec_q.bit_index == BIT_TYPE_LAST) begin
              dec_d.ftype = frame_type_e'({dec_q.fields[0], dec_q.chip});
            end
          end

          // Report
          if (violation) begin
            dec_d.state   = RX_WAIT_IDLE;
            dec_d.code_ok = 1'b0;
            dec_d.done    = 1'b1;
          end else if (complete) begin
            dec_d.state   = RX_GAP;
            dec_d.gap     = '0;
            dec_d.code_ok = 1'b1;
            dec_d.done    = 1'b1;
          end
        end

        RX_GAP: begin
          dec_d.gap = dec_q.gap + 1'b1;
          if (line_rise) begin
            dec_d.state = RX_WAIT_IDLE;
          end else if (dec_q.gap == GAP_LAST) begin
            dec_d.state = RX_HUNT;
          end
        end

        default: begin
          dec_d.state = RX_OFF;
        end
      endcase
    end
  end

  // ===========================================================================
  // Decoder clock gate
  // ===========================================================================

  always_comb begin
    unique case (dec_q.state)
      RX_HUNT:      dec_work = line_s;
      RX_WAIT_IDLE: dec_work = line_idle;
      RX_PARTIAL:   dec_work = line_idle || line_s;
      default:      dec_work = 1'b1;
    endcase
  end

  assign dec_clk_en = (rx_en_i ? (dec_work || tdc_valid_i) : (dec_q.state != RX_OFF)) ||
      dec_q.tdc_valid || dec_q.edge_seen || dec_q.done;

  vp_clock_gate #(
      .FLOPS($bits(rx_dec_t))
  ) u_dec_gate (
      .clk_i    (clk_i),
      .en_i     (dec_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (dec_clk)
  );

  always_ff @(posedge dec_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= DEC_RESET;
    end else begin
      dec_q <= dec_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign edge_o = dec_q.edge_seen;
  assign done_o = dec_q.done;
  assign busy_o = in_bit || dec_q.done;

  always_comb begin
    result_o         = '0;
    result_o.ts      = dec_q.ts;
    result_o.ts_ok   = dec_q.ts_ok;
    result_o.code_ok = dec_q.code_ok;
    if (dec_q.code_ok) begin
      result_o.crc_ok = (dec_q.crc == '0);
      unique case (dec_q.ftype)
        FT_SYNC: begin
          result_o.frame = frame_t'(dec_q.fields);
        end
        FT_CAL_REQ: begin
          result_o.frame = frame_t'({dec_q.fields[HDR_W-1:0], {(FRAME_W - HDR_W) {1'b0}}});
        end
        FT_CAL_RESP: begin
          result_o.frame = frame_t'({
            dec_q.fields[HDR_W+CORR_W-1:CORR_W], {(NACT_W + CMD_W) {1'b0}}, dec_q.fields[CORR_W-1:0]
          });
        end
        default: begin
          result_o.frame = '0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  logic state_legal;

  assign state_legal = (dec_q.state == RX_OFF) || (dec_q.state == RX_PARTIAL) ||
      (dec_q.state == RX_WAIT_IDLE) || (dec_q.state == RX_HUNT) || (dec_q.state == RX_BIT) ||
      (dec_q.state == RX_GAP);

  `VP_ASSERT_KNOWN(EdgeKnown_A, edge_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(BusyKnown_A, busy_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(DoneKnown_A, done_o, clk_i, rst_ni)
  `VP_ASSERT(ResultKnown_A, done_o |-> !$isunknown(result_o), clk_i, rst_ni)
  `VP_ASSERT(EdgePulse_A, edge_o |=> !edge_o, clk_i, rst_ni)
  `VP_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)
  `VP_ASSERT(EdgeBeforeDone_A, edge_o |-> !done_o, clk_i, rst_ni)
  `VP_ASSERT(DoneInFrame_A, done_o |-> busy_o, clk_i, rst_ni)
  `VP_ASSERT(FrameOpensWithEdge_A, $rose(busy_o) |-> edge_o, clk_i, rst_ni)
  `VP_ASSERT(EdgeOpensFrame_A, edge_o |-> busy_o, clk_i, rst_ni)
  `VP_ASSERT(NoReportWhileOff_A, done_o |-> $past(rx_en_i), clk_i, rst_ni)
  `VP_ASSERT(CrcNeedsCode_A, done_o && !result_o.code_ok |-> !result_o.crc_ok, clk_i, rst_ni)
  `VP_ASSERT(StampNeedsPair_A, done_o && !result_o.ts_ok |-> result_o.ts == '0, clk_i, rst_ni)
  `VP_ASSERT(StateLegal_A, state_legal, clk_i, rst_ni)
  `VP_ASSERT(PhaseRange_A, dec_q.phase <= PHASE_LAST, clk_i, rst_ni)
  `VP_ASSERT(BitRange_A, dec_q.bit_index <= SYNC_LAST, clk_i, rst_ni)
  `VP_ASSERT(TdcSpacing_A, dec_q.tdc_valid |-> !tdc_valid_i, clk_i, rst_ni)
  `VP_ASSERT(DecGateHolds_A, !dec_clk_en |-> dec_d == dec_q, clk_i, rst_ni)
  `VP_ASSERT(IdleGateHolds_A, !idle_clk_en |-> low_run_d == low_run_q, clk_i, rst_ni)
  `VP_COVER(FrameGood_C, done_o && result_o.code_ok && result_o.crc_ok && result_o.ts_ok, clk_i,
            rst_ni)
  `VP_COVER(FrameCodeError_C, done_o && !result_o.code_ok, clk_i, rst_ni)
  `VP_COVER(FrameCrcError_C, done_o && result_o.code_ok && !result_o.crc_ok, clk_i, rst_ni)
  `VP_COVER(FrameTdcMiss_C, done_o && !result_o.ts_ok, clk_i, rst_ni)
  `VP_COVER(PartialFrame_C, start_partial, clk_i, rst_ni)
`endif

endmodule
