// =============================================================================
// vp_sync_lock.sv : lock count of acquire updates
// =============================================================================

`include "vp_assert.svh"

module vp_sync_lock
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Loop result
    input logic          start_i,
    input logic          acq_step_i,
    input stime_t        e_full_i,
    input logic   [15:0] thresh_i,
    input logic   [ 3:0] count_i,
    input logic          lock_count_i,

    // Restart
    input logic lock_clear_i,

    // Outcome
    output logic lock_o,
    output logic last_o,
    output logic busy_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned ERR_W = 24;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned COUNT_W = 4;

  // ===========================================================================
  // State
  // ===========================================================================

  // Result stages
  logic                  stage_err_q;
  logic                  stage_err_d;
  logic                  stage_lock_q;
  logic                  stage_lock_d;
  logic                  counts_q;
  logic                  counts_d;
  logic                  acq_step_q;
  logic                  acq_step_d;

  // Error and magnitude
  stime_t                err_q;
  stime_t                err_d;
  logic   [THRESH_W-1:0] thresh_q;
  logic   [THRESH_W-1:0] thresh_d;
  logic   [   ERR_W-1:0] err_abs_q;
  logic   [   ERR_W-1:0] err_abs_d;
  logic                  err_big_q;
  logic                  err_big_d;

  // Count
  logic   [ COUNT_W-1:0] lock_cnt_q;
  logic   [ COUNT_W-1:0] lock_cnt_d;
  logic                  lock_q;
  logic                  lock_d;

  // Flop count behind the gate, for the power figures
  // verilog_format: off
  localparam int unsigned STAGE_FLOPS  = $bits(stage_err_q) + $bits(stage_lock_q) +
                                         $bits(counts_q) + $bits(acq_step_q);
  localparam int unsigned ERR_FLOPS    = $bits(err_q) + $bits(thresh_q) + $bits(err_abs_q) +
                                         $bits(err_big_q);
  localparam int unsigned COUNT_FLOPS  = $bits(lock_cnt_q) + $bits(lock_q);
  localparam int unsigned GATED_FLOPS  = STAGE_FLOPS + ERR_FLOPS + COUNT_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  logic [  ERR_W-1:0] err_small;
  logic               err_wide;
  logic [  COUNT_W:0] lock_cnt_inc;
  logic [COUNT_W-1:0] lock_cnt_held;
  logic               lock_ok;

  // Phase errors are judged on 24 bits, far beyond any window. A wider error
  // is never small.
  assign err_wide = (err_q[TIME_W-1:ERR_W-1] != '0) && (err_q[TIME_W-1:ERR_W-1] != '1);
  assign err_small = err_q[ERR_W-1:0];

  // |e| < LOCK_THRESH from the registered magnitude
  assign lock_ok = !err_big_q && (err_abs_q[ERR_W-1:THRESH_W] == '0) &&
      (err_abs_q[THRESH_W-1:0] < thresh_q);
  assign lock_cnt_inc = {1'b0, lock_cnt_q} + 1'b1;
  assign lock_cnt_held = lock_cnt_inc[COUNT_W] ? lock_cnt_q : lock_cnt_inc[COUNT_W-1:0];

  // ===========================================================================
  // Stages
  // ===========================================================================

  always_comb begin
    err_d = err_q;
    thresh_d = thresh_q;
    err_abs_d = err_abs_q;
    err_big_d = err_big_q;
    counts_d = counts_q;
    acq_step_d = acq_step_q;
    lock_cnt_d = lock_cnt_q;
    lock_d = 1'b0;

    stage_err_d = start_i;
    stage_lock_d = stage_err_q;

    // Result capture
    if (start_i) begin
      err_d = e_full_i;
      thresh_d = thresh_i;
      counts_d = lock_count_i;
      acq_step_d = acq_step_i;
    end

    // Magnitude first, compare a cycle later
    if (stage_err_q) begin
      err_big_d = err_wide;
      err_abs_d = err_small[ERR_W-1] ? -err_small : err_small;
    end

    // Lock count, only for results that may lock. An acquire step only counts,
    // and the update that the servo made in its place completes the lock.
    if (stage_lock_q && counts_q) begin
      if (!lock_ok) begin
        lock_cnt_d = '0;
      end else if (!acq_step_q && (lock_cnt_inc >= {1'b0, count_i})) begin
        lock_cnt_d = '0;
        lock_d = 1'b1;
      end else begin
        lock_cnt_d = lock_cnt_held;
      end
    end

    // Restart
    if (lock_clear_i) begin
      lock_cnt_d = '0;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic clk_gated;

  assign gate_en = start_i || lock_clear_i || stage_err_q || stage_lock_q || lock_q;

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
      stage_err_q <= 1'b0;
      stage_lock_q <= 1'b0;
      counts_q <= 1'b0;
      acq_step_q <= 1'b0;
      err_q <= '0;
      thresh_q <= '0;
      err_abs_q <= '0;
      err_big_q <= 1'b0;
      lock_cnt_q <= '0;
      lock_q <= 1'b0;
    end else begin
      stage_err_q <= stage_err_d;
      stage_lock_q <= stage_lock_d;
      counts_q <= counts_d;
      acq_step_q <= acq_step_d;
      err_q <= err_d;
      thresh_q <= thresh_d;
      err_abs_q <= err_abs_d;
      err_big_q <= err_big_d;
      lock_cnt_q <= lock_cnt_d;
      lock_q <= lock_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Lock is reported the cycle after its stage
  assign lock_o = lock_q;
  // The next small counted result completes the lock
  assign last_o = (lock_cnt_inc >= {1'b0, count_i});
  assign busy_o = stage_err_q || stage_lock_q || lock_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic idle_stable;

  // A closed gate must not hide a change
  assign idle_stable = (lock_cnt_d == lock_cnt_q);

  `VP_ASSERT(a_start_when_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `VP_ASSERT(a_lock_pulse, lock_o |=> !lock_o, clk_i, rst_ni)
  `VP_ASSERT(a_stages_onehot, $onehot0({stage_err_q, stage_lock_q}), clk_i, rst_ni)
  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(a_outputs_known, {lock_o, last_o, busy_o}, clk_i, rst_ni)

endmodule
