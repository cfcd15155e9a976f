// =============================================================================
// vp_link_props.sv : transmitter to receiver frame properties
// =============================================================================

// The receiver listens to the transmitter's line through an ideal TDC. Every
// frame accepted by the transmitter must come out of the receiver once, with
// its own fields, a good CRC and the timestamp of its leading edge.
module vp_link_props
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Time base
    input coarse_t coarse_i,

    // Transmitter
    input logic    send_i,
    input frame_t  frame_i,
    input logic    tx_ready_i,
    input logic    line_i,
    input logic    launch_i,
    input coarse_t launch_coarse_i,

    // Receiver
    input logic       rx_done_i,
    input rx_result_t rx_result_i
);

  // ===========================================================================
  // Timing
  // ===========================================================================

  // A report is due one bit time after the nominal end of the last chip at
  // the latest: two cycles of synchronizer, the second-chip check and the
  // report flop fit well inside it
  localparam int unsigned REPORT_SLACK = BIT_CYCLES;
  localparam int unsigned AGE_W = 12;

  function automatic int unsigned frame_bits(frame_type_e frame_type);
    unique case (frame_type)
      FT_CAL_REQ:  return CAL_REQ_BITS;
      FT_CAL_RESP: return CAL_RESP_BITS;
      default:     return SYNC_BITS;
    endcase
  endfunction

  // Fields a frame of each type carries, the others read as zero
  function automatic frame_t carried(frame_t frame);
    frame_t kept;

    kept = '0;
    kept.ftype = frame.ftype;
    kept.seq = frame.seq;
    unique case (frame.ftype)
      FT_SYNC: begin
        kept = frame;
      end
      FT_CAL_RESP: begin
        kept.corr_valid = frame.corr_valid;
        kept.corr       = frame.corr;
      end
      default: ;
    endcase
    return kept;
  endfunction

  // ===========================================================================
  // Frame in flight
  // ===========================================================================

  logic               accept;
  logic               line_q;
  logic               rise;
  logic               pending_q;
  logic               led_q;
  frame_t             frame_q;
  time_t              stamp_q;
  logic   [AGE_W-1:0] age_q;
  logic   [AGE_W-1:0] deadline;

  assign accept   = send_i && tx_ready_i;
  assign rise     = line_i && !line_q;
  assign deadline = AGE_W'(frame_bits(frame_q.ftype) * BIT_CYCLES + REPORT_SLACK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q    <= 1'b0;
      pending_q <= 1'b0;
      led_q     <= 1'b0;
      frame_q   <= '0;
      stamp_q   <= '0;
      age_q     <= '0;
    end else begin
      line_q <= line_i;

      // Leading edge of the frame in flight, on a clock edge
      if (pending_q && !led_q && rise) begin
        led_q   <= 1'b1;
        stamp_q <= {coarse_i, FINE_W'(0)};
      end
      if (led_q && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end

      if (rx_done_i) begin
        pending_q <= 1'b0;
        led_q     <= 1'b0;
        age_q     <= '0;
      end
      if (accept) begin
        pending_q <= 1'b1;
        led_q     <= 1'b0;
        age_q     <= '0;
        frame_q   <= carried(frame_i);
      end
    end
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  logic frame_legal;
  logic report_good;
  logic report_owed;
  logic launch_right;

  assign frame_legal = (frame_i.ftype != FT_RSVD) && ((frame_i.ftype != FT_SYNC) ||
      ((frame_i.n_active != '0) && (frame_i.n_active <= nact_t'(MAX_N)) &&
       (!frame_i.cmd.valid || ((frame_i.cmd.n_new != '0) &&
                               (frame_i.cmd.n_new <= nact_t'(MAX_N))))));

  assign report_good = pending_q && led_q && rx_result_i.code_ok && rx_result_i.crc_ok &&
      rx_result_i.ts_ok && (rx_result_i.frame == frame_q) && (rx_result_i.ts == stamp_q);

  assign report_owed = led_q && (age_q > deadline);

  assign launch_right = (launch_i == (pending_q && !led_q && rise)) &&
      (!launch_i || (launch_coarse_i == coarse_i));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // Frames offered to the transmitter are well formed
  m_frame_legal :
  assume property (@(posedge clk_i) !rst_ni || !send_i || frame_legal);

  // Every report is the frame in flight, intact, with its leading-edge time
  a_report_matches :
  assert property (@(posedge clk_i) !rst_ni || !rx_done_i || report_good);

  // Every frame sent is reported within its length plus one bit
  a_report_in_time :
  assert property (@(posedge clk_i) !rst_ni || !report_owed);

  // A frame is accepted only once the previous one has been reported
  a_one_in_flight :
  assert property (@(posedge clk_i) !rst_ni || !accept || !pending_q || rx_done_i);

  // The launch pulse and launch time name the leading edge
  a_launch_time :
  assert property (@(posedge clk_i) !rst_ni || launch_right);

  c_frame_in_flight :
  cover property (@(posedge clk_i) rst_ni && led_q && (age_q == AGE_W'(BIT_CYCLES)));
`else
  m_frame_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_i |-> frame_legal);

  a_report_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_done_i |-> report_good);

  a_report_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !report_owed);

  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && pending_q |-> rx_done_i);

  a_launch_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_right);
`endif

endmodule
