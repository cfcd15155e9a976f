// =============================================================================
// vp_link_tx.sv : Manchester link transmitter with launch time
// =============================================================================

`include "vp_assert.svh"

module vp_link_tx
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Time base
    input coarse_t coarse_i,

    // Frame request
    input  logic   send_i,
    input  frame_t frame_i,
    output logic   ready_o,

    // Line
    output logic    line_o,
    output logic    launch_o,
    output coarse_t launch_coarse_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned PhaseW = $clog2(BIT_CYCLES);
  localparam int unsigned BitW = $clog2(SYNC_BITS);
  localparam int unsigned DataW = SYNC_BITS - CRC_W;
  localparam int unsigned HdrW = $bits(frame_type_e) + 2 + SEQ_W;
  localparam int unsigned GapCycles = MIN_GAP_BITS * BIT_CYCLES;
  localparam int unsigned GapW = $clog2(GapCycles);

  localparam logic [PhaseW-1:0] PhaseChipEnd = PhaseW'(CHIP_CYCLES - 1);
  localparam logic [PhaseW-1:0] PhaseLast = PhaseW'(BIT_CYCLES - 1);

  localparam logic [BitW-1:0] BitPreambleEnd = BitW'(PRE_BITS);
  localparam logic [BitW-1:0] SyncCrcFirst = BitW'(SYNC_BITS - CRC_W);
  localparam logic [BitW-1:0] ReqCrcFirst = BitW'(CAL_REQ_BITS - CRC_W);
  localparam logic [BitW-1:0] RespCrcFirst = BitW'(CAL_RESP_BITS - CRC_W);
  localparam logic [BitW-1:0] SyncLast = BitW'(SYNC_BITS - 1);
  localparam logic [BitW-1:0] ReqLast = BitW'(CAL_REQ_BITS - 1);
  localparam logic [BitW-1:0] RespLast = BitW'(CAL_RESP_BITS - 1);

  // The line rises again no earlier than the minimum gap after the last chip
  localparam logic [GapW-1:0] GapLast = GapW'(GapCycles - 2);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,
    TX_SEND = 2'd1,
    TX_GAP  = 2'd2
  } tx_state_e;

  typedef struct packed {
    tx_state_e         state;
    logic [PhaseW-1:0] phase;
    logic [BitW-1:0]   bit_index;
    logic              bit_value;
    logic [DataW-2:0]  data;
    logic [CRC_W-1:0]  crc;
    frame_type_e       ftype;
    logic [GapW-1:0]   gap;
    logic              line;
    logic              launch;
    coarse_t           launch_coarse;
  } tx_ser_t;

  localparam tx_ser_t SerReset = '{state: TX_GAP, ftype: FT_SYNC, crc: CRC_INIT, default: '0};

  // ===========================================================================
  // Signals
  // ===========================================================================

  tx_ser_t             ser_d;
  tx_ser_t             ser_q;
  logic                ser_clk_en;
  logic                ser_clk;

  logic                accept;
  logic    [DataW-1:0] load_bits;
  logic    [ BitW-1:0] crc_first;
  logic    [ BitW-1:0] last_bit;
  logic    [ BitW-1:0] next_index;
  logic                next_value;
  logic    [CRC_W-1:0] crc_next;

  // ===========================================================================
  // Frame load
  // ===========================================================================

  assign accept = send_i && (ser_q.state == TX_IDLE);

  // A response carries SETTLED in the first flag, a request no flags
  always_comb begin
    unique case (frame_i.ftype)
      FT_SYNC: begin
        load_bits = {PREAMBLE, frame_i};
      end
      FT_CAL_RESP: begin
        load_bits = {
          PREAMBLE,
          frame_i.ftype,
          frame_i.corr_valid,
          1'b0,
          frame_i.seq,
          frame_i.corr,
          {(DataW - PRE_BITS - HdrW - CORR_W) {1'b0}}
        };
      end
      default: begin
        load_bits = {
          PREAMBLE, frame_i.ftype, 2'b00, frame_i.seq, {(DataW - PRE_BITS - HdrW) {1'b0}}
        };
      end
    endcase
  end

  always_comb begin
    unique case (ser_q.ftype)
      FT_SYNC: begin
        crc_first = SyncCrcFirst;
        last_bit  = SyncLast;
      end
      FT_CAL_RESP: begin
        crc_first = RespCrcFirst;
        last_bit  = RespLast;
      end
      default: begin
        crc_first = ReqCrcFirst;
        last_bit  = ReqLast;
      end
    endcase
  end

  // ===========================================================================
  // Serializer
  // ===========================================================================

  assign next_index = ser_q.bit_index + 1'b1;
  assign next_value = (next_index < crc_first) ? ser_q.data[DataW-2] : ser_q.crc[CRC_W-1];

  vp_crc16 u_crc (
      .crc_i(ser_q.crc),
      .bit_i(next_value),
      .crc_o(crc_next)
  );

  always_comb begin
    ser_d        = ser_q;
    ser_d.launch = 1'b0;

    unique case (ser_q.state)
      TX_IDLE: begin
        if (accept) begin
          ser_d.state         = TX_SEND;
          ser_d.phase         = '0;
          ser_d.bit_index     = '0;
          ser_d.bit_value     = load_bits[DataW-1];
          ser_d.data          = load_bits[DataW-2:0];
          ser_d.crc           = CRC_INIT;
          ser_d.ftype         = frame_i.ftype;
          ser_d.line          = load_bits[DataW-1];
          ser_d.launch        = 1'b1;
          ser_d.launch_coarse = coarse_i + 1'b1;
        end
      end

      TX_SEND: begin
        ser_d.phase = ser_q.phase + 1'b1;

        // Second chip
        if (ser_q.phase == PhaseChipEnd) begin
          ser_d.line = !ser_q.bit_value;
        end

        // Next bit, or the end of the frame
        if (ser_q.phase == PhaseLast) begin
          ser_d.phase = '0;
          if (ser_q.bit_index == last_bit) begin
            ser_d.state = TX_GAP;
            ser_d.gap   = '0;
            ser_d.line  = 1'b0;
          end else begin
            ser_d.bit_index = next_index;
            ser_d.bit_value = next_value;
            ser_d.line      = next_value;
            if (next_index < crc_first) begin
              ser_d.data = {ser_q.data[DataW-3:0], 1'b0};
              if (next_index >= BitPreambleEnd) begin
                ser_d.crc = crc_next;
              end
            end else begin
              ser_d.crc = {ser_q.crc[CRC_W-2:0], 1'b0};
            end
          end
        end
      end

      TX_GAP: begin
        ser_d.gap = ser_q.gap + 1'b1;
        if (ser_q.gap == GapLast) begin
          ser_d.state = TX_IDLE;
        end
      end

      default: begin
        ser_d.state = TX_GAP;
        ser_d.gap   = '0;
        ser_d.line  = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Serializer clock gate
  // ===========================================================================

  assign ser_clk_en = (ser_q.state != TX_IDLE) || accept || ser_q.launch;

  vp_clock_gate #(
      .FLOPS($bits(tx_ser_t))
  ) u_ser_gate (
      .clk_i    (clk_i),
      .en_i     (ser_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (ser_clk)
  );

  always_ff @(posedge ser_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_q <= SerReset;
    end else begin
      ser_q <= ser_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign ready_o         = (ser_q.state == TX_IDLE);
  assign line_o          = ser_q.line;
  assign launch_o        = ser_q.launch;
  assign launch_coarse_o = ser_q.launch_coarse;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef VP_NO_SVA
  logic state_legal;

  assign state_legal = (ser_q.state == TX_IDLE) || (ser_q.state == TX_SEND) ||
      (ser_q.state == TX_GAP);

  `VP_ASSERT_KNOWN(ReadyKnown_A, ready_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(LineKnown_A, line_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(LaunchKnown_A, launch_o, clk_i, rst_ni)
  `VP_ASSERT(SendKnown_A, accept |-> !$isunknown(frame_i), clk_i, rst_ni)
  `VP_ASSERT(SendType_A, accept |-> frame_i.ftype != FT_RSVD, clk_i, rst_ni)
  `VP_ASSERT(LaunchPulse_A, launch_o |=> !launch_o, clk_i, rst_ni)
  `VP_ASSERT(LaunchRises_A, launch_o |-> line_o && !$past(line_o), clk_i, rst_ni)
  `VP_ASSERT(LaunchFollowsSend_A, accept |=> launch_o, clk_i, rst_ni)
  `VP_ASSERT(IdleLow_A, ready_o |-> !line_o, clk_i, rst_ni)
  `VP_ASSERT(StateLegal_A, state_legal, clk_i, rst_ni)
  `VP_ASSERT(PhaseRange_A, ser_q.phase <= PhaseLast, clk_i, rst_ni)
  `VP_ASSERT(SerGateHolds_A, !ser_clk_en |-> ser_d == ser_q, clk_i, rst_ni)
  `VP_COVER(SendSync_C, accept && frame_i.ftype == FT_SYNC, clk_i, rst_ni)
  `VP_COVER(SendCalReq_C, accept && frame_i.ftype == FT_CAL_REQ, clk_i, rst_ni)
  `VP_COVER(SendCalResp_C, accept && frame_i.ftype == FT_CAL_RESP, clk_i, rst_ni)
  `VP_COVER(SendWhileBusy_C, send_i && !ready_o, clk_i, rst_ni)
`endif

endmodule
