// =============================================================================
// vp_sync_rx.sv : receiver enable, report capture and errors
// =============================================================================

`include "vp_assert.svh"

module vp_sync_rx
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Control from the sync state machine
    input logic en_i,
    input logic want_i,
    input logic keep_i,

    // Upstream receiver
    input  logic       rx_edge_i,
    input  logic       rx_busy_i,
    input  logic       rx_done_i,
    input  rx_result_t rx_result_i,
    input  logic       rx_hold_i,
    output logic       rx_en_o,

    // Time base and window at the report
    input time_t zf_last_i,
    input seq_t  seq_i,
    input logic  in_span_i,

    // Report under judgement
    output logic       judge_o,
    output rx_result_t res_o,
    output time_t      res_zf_o,
    output seq_t       res_seq_o,
    output logic       res_span_o,
    output time_t      res_arrival_o,
    output logic       hold_o,

    // Rejected frames, one error each
    output logic tdc_miss_o,
    output logic code_err_o,
    output logic crc_err_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned CAL_CNT_W = $clog2(CAL_HOLD_CYCLES + 1);
  localparam int unsigned HALF_W = TIME_W / 2;

  // ===========================================================================
  // Gated state
  // ===========================================================================

  rx_result_t                 res_q;
  rx_result_t                 res_d;
  time_t                      res_zf_q;
  time_t                      res_zf_d;
  seq_t                       res_seq_q;
  seq_t                       res_seq_d;
  logic                       res_span_q;
  logic                       res_span_d;
  logic                       judge_q;
  logic                       judge_d;
  logic                       pend_q;
  logic                       pend_d;
  logic       [CAL_CNT_W-1:0] cal_cnt_q;
  logic       [CAL_CNT_W-1:0] cal_cnt_d;
  logic       [     HALF_W:0] arr_lo_q;
  logic       [     HALF_W:0] arr_lo_d;

  // Flop count behind the gate, for the power figures. The stored frame's
  // reserved command bit and CAL_FOLLOWS are left out, because nothing reads
  // them and synthesis removes their flops.
  // verilog_format: off
  localparam int unsigned GATED_FLOPS  = $bits(res_q) - $bits(res_q.frame.cmd.rsvd) -
                                         $bits(res_q.frame.cal_follows) +
                                         $bits(res_zf_q) + $bits(res_seq_q) +
                                         $bits(res_span_q) +
                                         $bits(judge_q) + $bits(pend_q) + $bits(cal_cnt_q) +
                                         $bits(arr_lo_q);
  // verilog_format: on

  // ===========================================================================
  // Reports
  // ===========================================================================

  logic valid_sync;
  logic rx_en_d;

  assign valid_sync = rx_result_i.ts_ok && rx_result_i.code_ok && rx_result_i.crc_ok &&
      (rx_result_i.frame.ftype == FT_SYNC);

  always_comb begin
    res_d = res_q;
    res_zf_d = res_zf_q;
    res_seq_d = res_seq_q;
    res_span_d = res_span_q;
    cal_cnt_d = cal_cnt_q;
    arr_lo_d = {1'b0, res_q.ts[HALF_W-1:0]} - {1'b0, res_zf_q[HALF_W-1:0]};

    // A decision in progress keeps its frame, and a report then is not judged.
    // The window state of the report cycle is kept for the judgement.
    judge_d = rx_done_i && !keep_i;
    if (rx_done_i && !keep_i) begin
      res_d = rx_result_i;
      res_zf_d = zf_last_i;
      res_seq_d = seq_i;
      res_span_d = in_span_i;
    end

    // Frame in decode, from its leading edge to its report
    pend_d = (pend_q || rx_edge_i) && !rx_done_i;

    // Calibration request hold
    if (rx_done_i && valid_sync && rx_result_i.frame.cal_follows) begin
      cal_cnt_d = CAL_CNT_W'(CAL_HOLD_CYCLES);
    end else if (rx_done_i && (rx_result_i.frame.ftype == FT_CAL_REQ)) begin
      cal_cnt_d = '0;
    end else if (cal_cnt_q != '0) begin
      cal_cnt_d = cal_cnt_q - 1'b1;
    end

    if (!en_i) begin
      pend_d = 1'b0;
      cal_cnt_d = '0;
    end

    // CTRL.EN gates the enable last, so that it reaches it through one gate
    rx_en_d = en_i && (want_i || pend_d || rx_busy_i || (cal_cnt_d != '0) || rx_hold_i);
  end

  // ===========================================================================
  // Receiver enable, never gated
  // ===========================================================================

  logic rx_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_en_q <= 1'b0;
    end else begin
      rx_en_q <= rx_en_d;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic clk_gated;

  assign gate_en = rx_edge_i || rx_done_i || judge_q || (cal_cnt_q != '0) || (!en_i && pend_q);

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
      res_q <= '0;
      res_zf_q <= '0;
      res_seq_q <= '0;
      res_span_q <= 1'b0;
      judge_q <= 1'b0;
      pend_q <= 1'b0;
      cal_cnt_q <= '0;
      arr_lo_q <= '0;
    end else begin
      res_q <= res_d;
      res_zf_q <= res_zf_d;
      res_seq_q <= res_seq_d;
      res_span_q <= res_span_d;
      judge_q <= judge_d;
      pend_q <= pend_d;
      cal_cnt_q <= cal_cnt_d;
      arr_lo_q <= arr_lo_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign rx_en_o = rx_en_q;
  assign judge_o = judge_q;
  assign res_o = res_q;
  assign res_zf_o = res_zf_q;
  assign res_seq_o = res_seq_q;
  assign res_span_o = res_span_q;

  // Arrival against the last boundary, the upper half formed when it is read
  assign res_arrival_o = {
    res_q.ts[TIME_W-1:HALF_W] - res_zf_q[TIME_W-1:HALF_W] - HALF_W'(arr_lo_q[HALF_W]),
    arr_lo_q[HALF_W-1:0]
  };
  assign hold_o = pend_q || rx_edge_i || rx_busy_i || rx_done_i;

  // TDC miss first, then code violation, then CRC
  assign tdc_miss_o = rx_done_i && !rx_result_i.ts_ok;
  assign code_err_o = rx_done_i && rx_result_i.ts_ok && !rx_result_i.code_ok;
  assign crc_err_o = rx_done_i && rx_result_i.ts_ok && rx_result_i.code_ok && !rx_result_i.crc_ok;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic idle_stable;

  // A closed gate must not hide a change
  assign idle_stable = (pend_d == pend_q) && (cal_cnt_d == cal_cnt_q) && (judge_d == judge_q);

  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)
  `VP_ASSERT(a_done_pulse, rx_done_i |=> !rx_done_i, clk_i, rst_ni)
  `VP_ASSERT(a_off_when_disabled, !en_i |=> !rx_en_o, clk_i, rst_ni)
  `VP_ASSERT(a_on_while_decoding, en_i && pend_q && !rx_done_i |=> rx_en_o, clk_i, rst_ni)
  `VP_ASSERT(a_one_error, $onehot0({tdc_miss_o, code_err_o, crc_err_o}), clk_i, rst_ni)

  `VP_ASSERT_KNOWN(a_rx_en_known, rx_en_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_errors_known, {tdc_miss_o, code_err_o, crc_err_o}, clk_i, rst_ni)

endmodule
