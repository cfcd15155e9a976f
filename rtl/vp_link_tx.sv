// =============================================================================
// vp_link_tx.sv : Manchester link transmitter with launch time
// =============================================================================

`include "vp_assert.svh"

module vp_link_tx
  import vp_pkg::*;
#(
    // Frame types sent, one bit per type code
    parameter logic [3:0] TYPES       = 4'b0111,
    // Launch time of each frame kept for the client
    parameter bit         LAUNCH_TIME = 1'b1
) (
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

  localparam int unsigned MAX_BITS = TYPES[FT_SYNC] ? SYNC_BITS :
      TYPES[FT_CAL_RESP] ? CAL_RESP_BITS : CAL_REQ_BITS;
  localparam int unsigned FULL_W = SYNC_BITS - CRC_W;

  localparam int unsigned PHASE_W = $clog2(BIT_CYCLES);
  localparam int unsigned BIT_W = $clog2(MAX_BITS);
  localparam int unsigned DATA_W = MAX_BITS - CRC_W;
  localparam int unsigned HDR_W = $bits(frame_type_e) + 2 + SEQ_W;
  localparam int unsigned GAP_CYCLES = MIN_GAP_BITS * BIT_CYCLES;
  localparam int unsigned GAP_W = $clog2(GAP_CYCLES);

  localparam logic [PHASE_W-1:0] PHASE_CHIP_END = PHASE_W'(CHIP_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(BIT_CYCLES - 1);

  localparam logic [BIT_W-1:0] BIT_PREAMBLE_END = BIT_W'(PRE_BITS);
  localparam logic [BIT_W-1:0] SYNC_CRC_FIRST = BIT_W'(SYNC_BITS - CRC_W);
  localparam logic [BIT_W-1:0] REQ_CRC_FIRST = BIT_W'(CAL_REQ_BITS - CRC_W);
  localparam logic [BIT_W-1:0] RESP_CRC_FIRST = BIT_W'(CAL_RESP_BITS - CRC_W);
  localparam logic [BIT_W-1:0] SYNC_LAST = BIT_W'(SYNC_BITS - 1);
  localparam logic [BIT_W-1:0] REQ_LAST = BIT_W'(CAL_REQ_BITS - 1);
  localparam logic [BIT_W-1:0] RESP_LAST = BIT_W'(CAL_RESP_BITS - 1);

  // The line rises again no earlier than the minimum gap after the last chip
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(GAP_CYCLES - 2);

  // The frame type resets to FT_SYNC, so a code bit that no sent type sets
  // stays constant and synthesis keeps no flop for it
  localparam logic [1:0] TYPE_VARIES = {
    TYPES[FT_CAL_RESP] || TYPES[FT_RSVD], TYPES[FT_CAL_REQ] || TYPES[FT_RSVD]
  };
  localparam int unsigned TYPE_W = $bits(frame_type_e);
  localparam int unsigned TYPE_FLOPS = int'(TYPE_VARIES[0]) + int'(TYPE_VARIES[1]);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    TX_IDLE = 2'd0,
    TX_SEND = 2'd1,
    TX_GAP  = 2'd2
  } tx_state_e;

  typedef struct packed {
    tx_state_e          state;
    logic [PHASE_W-1:0] phase;
    logic [BIT_W-1:0]   bit_index;
    logic               bit_value;
    logic [DATA_W-2:0]  data;
    logic [CRC_W-1:0]   crc;
    frame_type_e        ftype;
    logic [GAP_W-1:0]   gap;
    logic               line;
    logic               launch;
  } tx_ser_t;

  localparam tx_ser_t SER_RESET = '{state: TX_GAP, ftype: FT_SYNC, crc: CRC_INIT, default: '0};

  localparam int unsigned SER_W = $bits(tx_ser_t);
  localparam int unsigned SER_FLOPS = SER_W - TYPE_W + TYPE_FLOPS + (LAUNCH_TIME ? COARSE_W : 0);

  // ===========================================================================
  // Signals
  // ===========================================================================

  tx_ser_t              ser_d;
  tx_ser_t              ser_q;
  logic                 ser_clk_en;
  logic                 ser_clk;

  logic                 accept;
  logic    [FULL_W-1:0] frame_bits;
  logic    [DATA_W-1:0] load_bits;
  logic    [ BIT_W-1:0] crc_first;
  logic    [ BIT_W-1:0] last_bit;
  logic    [ BIT_W-1:0] next_index;
  logic                 next_value;
  logic    [ CRC_W-1:0] crc_next;

  // ===========================================================================
  // Frame load
  // ===========================================================================

  assign accept = send_i && (ser_q.state == TX_IDLE);

  // A response carries SETTLED in the first flag, a request no flags
  always_comb begin
    unique case (frame_i.ftype)
      FT_SYNC: begin
        frame_bits = {PREAMBLE, frame_i};
      end
      FT_CAL_RESP: begin
        frame_bits = {
          PREAMBLE,
          frame_i.ftype,
          frame_i.corr_valid,
          1'b0,
          frame_i.seq,
          frame_i.corr,
          {(FULL_W - PRE_BITS - HDR_W - CORR_W) {1'b0}}
        };
      end
      default: begin
        frame_bits = {
          PREAMBLE, frame_i.ftype, 2'b00, frame_i.seq, {(FULL_W - PRE_BITS - HDR_W) {1'b0}}
        };
      end
    endcase
  end

  // The longest frame sent sets the width of the shift register
  assign load_bits = frame_bits[FULL_W-1-:DATA_W];

  if (DATA_W < FULL_W) begin : g_short_frames
    logic unused_tail;

    assign unused_tail = ^frame_bits[FULL_W-DATA_W-1:0];
  end

  always_comb begin
    unique case (ser_q.ftype)
      FT_SYNC: begin
        crc_first = SYNC_CRC_FIRST;
        last_bit  = SYNC_LAST;
      end
      FT_CAL_RESP: begin
        crc_first = RESP_CRC_FIRST;
        last_bit  = RESP_LAST;
      end
      default: begin
        crc_first = REQ_CRC_FIRST;
        last_bit  = REQ_LAST;
      end
    endcase
  end

  // ===========================================================================
  // Serializer
  // ===========================================================================

  assign next_index = ser_q.bit_index + 1'b1;
  assign next_value = (next_index < crc_first) ? ser_q.data[DATA_W-2] : ser_q.crc[CRC_W-1];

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
          ser_d.state     = TX_SEND;
          ser_d.phase     = '0;
          ser_d.bit_index = '0;
          ser_d.bit_value = load_bits[DATA_W-1];
          ser_d.data      = load_bits[DATA_W-2:0];
          ser_d.crc       = CRC_INIT;
          ser_d.ftype     = frame_i.ftype;
          ser_d.line      = load_bits[DATA_W-1];
          ser_d.launch    = 1'b1;
        end
      end

      TX_SEND: begin
        ser_d.phase = ser_q.phase + 1'b1;

        // Second chip
        if (ser_q.phase == PHASE_CHIP_END) begin
          ser_d.line = !ser_q.bit_value;
        end

        // Next bit, or the end of the frame
        if (ser_q.phase == PHASE_LAST) begin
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
              ser_d.data = {ser_q.data[DATA_W-3:0], 1'b0};
              if (next_index >= BIT_PREAMBLE_END) begin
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
        if (ser_q.gap == GAP_LAST) begin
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
      .FLOPS(SER_FLOPS)
  ) u_ser_gate (
      .clk_i    (clk_i),
      .en_i     (ser_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (ser_clk)
  );

  always_ff @(posedge ser_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_q <= SER_RESET;
    end else begin
      ser_q <= ser_d;
    end
  end

  // Launch time
  if (LAUNCH_TIME) begin : g_launch_time
    coarse_t launch_coarse_q;

    always_ff @(posedge ser_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        launch_coarse_q <= '0;
      end else if (accept) begin
        launch_coarse_q <= coarse_i + 1'b1;
      end
    end

    assign launch_coarse_o = launch_coarse_q;
  end else begin : g_no_launch_time
    logic unused_coarse;

    assign unused_coarse   = ^coarse_i;
    assign launch_coarse_o = '0;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign ready_o  = (ser_q.state == TX_IDLE);
  assign line_o   = ser_q.line;
  assign launch_o = ser_q.launch;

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
  `VP_ASSERT(SendType_A, accept |-> TYPES[frame_i.ftype] && (frame_i.ftype != FT_RSVD), clk_i,
             rst_ni)
  `VP_ASSERT(LaunchPulse_A, launch_o |=> !launch_o, clk_i, rst_ni)
  `VP_ASSERT(LaunchRises_A, launch_o |-> line_o && !$past(line_o), clk_i, rst_ni)
  `VP_ASSERT(LaunchFollowsSend_A, accept |=> launch_o, clk_i, rst_ni)
  `VP_ASSERT(IdleLow_A, ready_o |-> !line_o, clk_i, rst_ni)
  `VP_ASSERT(StateLegal_A, state_legal, clk_i, rst_ni)
  `VP_ASSERT(PhaseRange_A, ser_q.phase <= PHASE_LAST, clk_i, rst_ni)
  `VP_ASSERT(SerGateHolds_A, !ser_clk_en |-> ser_d == ser_q, clk_i, rst_ni)
  `VP_COVER(SendSync_C, accept && frame_i.ftype == FT_SYNC, clk_i, rst_ni)
  `VP_COVER(SendCalReq_C, accept && frame_i.ftype == FT_CAL_REQ, clk_i, rst_ni)
  `VP_COVER(SendCalResp_C, accept && frame_i.ftype == FT_CAL_RESP, clk_i, rst_ni)
  `VP_COVER(SendWhileBusy_C, send_i && !ready_o, clk_i, rst_ni)
`endif

endmodule
