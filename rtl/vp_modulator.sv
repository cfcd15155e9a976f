// =============================================================================
// vp_modulator.sv : duty intake, pulse edges and per-leg clamps
// =============================================================================

`include "vp_assert.svh"

module vp_modulator
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Duty stream
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [23:0] s_axis_tdata_i,

    // Configuration
    input cfg_t cfg_i,

    // Time base
    input coarse_t coarse_i,

    // Carrier
    input logic  [NPH-1:0] commit_i,
    input logic  [NPH-1:0] valley_i,
    input logic  [NPH-1:0] skip_i,
    input logic  [NPH-1:0] per_valid_i,
    input time_t [NPH-1:0] per_valley_i,
    input time_t [NPH-1:0] per_next_i,
    input pint_t [NPH-1:0] per_len_i,
    input logic  [NPH-1:0] per_active_i,

    // Protection
    input logic [NPH-1:0] force_i,

    // Edges to the gate outputs
    output logic  [NPH-1:0] push_o,
    output logic  [    1:0] push_high_count_o,
    output edge_t [    1:0] push_high_o,
    output logic  [    1:0] push_low_count_o,
    output edge_t [    2:0] push_low_o,
    output logic  [NPH-1:0] hold_o,

    // Status
    output logic    [NPH-1:0] running_o,
    output events_t           events_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned DUTY_W = 16;
  localparam int unsigned INDEX_LSB = 16;
  localparam int unsigned INDEX_W = 8;

  // ===========================================================================
  // Duty stream intake
  // ===========================================================================

  logic                           ready_q;
  logic [    NPH-1:0][DUTY_W-1:0] staged_q;
  logic                           beat;
  logic                           beat_in_range;
  logic [INDEX_W-1:0]             beat_index;
  logic [ DUTY_W-1:0]             beat_duty;
  logic                           intake_clk;

  assign beat          = s_axis_tvalid_i && ready_q;
  assign beat_index    = s_axis_tdata_i[INDEX_LSB+:INDEX_W];
  assign beat_duty     = s_axis_tdata_i[DUTY_W-1:0];
  assign beat_in_range = int'(beat_index) < NPH;

  vp_clock_gate #(
      .FLOPS($bits(ready_q) + $bits(staged_q))
  ) u_intake_gate (
      .clk_i    (clk_i),
      .en_i     (beat || !ready_q),
      .test_en_i(test_en_i),
      .clk_o    (intake_clk)
  );

  always_ff @(posedge intake_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      staged_q <= '0;
    end else begin
      ready_q <= 1'b1;
      for (int i = 0; i < NPH; i++) begin
        if (beat && (int'(beat_index) == i)) begin
          staged_q[i] <= beat_duty;
        end
      end
    end
  end

  assign s_axis_tready_o = ready_q;

  // ===========================================================================
  // Committed, in-force and carried state per phase
  // ===========================================================================

  logic  [NPH-1:0][DUTY_W-1:0] commit_duty_q;
  logic  [NPH-1:0]             commit_saw_q;
  logic  [NPH-1:0][  DT_W-1:0] commit_dt_h_q;
  logic  [NPH-1:0][  DT_W-1:0] commit_dt_l_q;
  logic  [NPH-1:0][  DT_W-1:0] commit_minp_q;
  logic  [NPH-1:0]             commit_run_q;
  logic  [NPH-1:0]             commit_start_q;
  logic  [NPH-1:0]             job_q;
  logic  [NPH-1:0]             running_q;
  logic  [NPH-1:0]             carried_q;
  logic  [NPH-1:0]             high_at_valley_q;
  time_t [NPH-1:0]             low_on_q;

  logic  [NPH-1:0]             kill;
  logic  [NPH-1:0]             run_at_commit;

  assign kill = force_i | skip_i;

  for (genvar i = 0; i < NPH; i++) begin : g_run
    assign run_at_commit[i] = per_active_i[i] && !force_i[i];
  end

  // ===========================================================================
  // Job pick
  // ===========================================================================

  logic [NPH-1:0] ready_jobs;
  logic [NPH-1:0] pick_onehot;
  logic           pick_valid;

  // A job killed after its pick is dropped at the push
  assign ready_jobs  = job_q & per_valid_i;
  assign pick_onehot = ready_jobs & (~ready_jobs + 1'b1);
  assign pick_valid  = |ready_jobs;

  // Operands of the picked phase
  mod_job_t              pick_job;
  time_t                 pick_next;
  pint_t                 pick_len;
  logic     [DUTY_W-1:0] pick_duty;
  logic     [  DT_W-1:0] pick_minp;
  time_t                 pick_low_on;

  always_comb begin
    pick_job       = '0;
    pick_job.phase = pick_onehot;
    pick_next      = '0;
    pick_len       = '0;
    pick_duty      = '0;
    pick_minp      = '0;
    pick_low_on    = '0;
    for (int i = 0; i < NPH; i++) begin
      if (pick_onehot[i]) begin
        pick_job.valley = per_valley_i[i];
        pick_job.saw    = commit_saw_q[i];
        pick_job.dt_h   = commit_dt_h_q[i];
        pick_job.dt_l   = commit_dt_l_q[i];
        pick_job.high   = high_at_valley_q[i];
        pick_job.start  = commit_start_q[i];
        pick_next       = per_next_i[i];
        pick_len        = per_len_i[i];
        pick_duty       = commit_duty_q[i];
        pick_minp       = commit_minp_q[i];
        pick_low_on     = low_on_q[i];
      end
    end
  end

  // ===========================================================================
  // Edge pipeline
  // ===========================================================================

  logic  [NPH-1:0] done;
  logic            done_high;
  time_t           done_low_on;

  vp_mod_edges #(
      .DUTY_W(DUTY_W)
  ) u_edges (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .coarse_i         (coarse_i),
      .pick_valid_i     (pick_valid),
      .pick_job_i       (pick_job),
      .pick_next_i      (pick_next),
      .pick_len_i       (pick_len),
      .pick_duty_i      (pick_duty),
      .pick_minp_i      (pick_minp),
      .pick_low_on_i    (pick_low_on),
      .run_i            (commit_run_q),
      .kill_i           (kill),
      .dt_h_i           (commit_dt_h_q),
      .dt_l_i           (commit_dt_l_q),
      .done_o           (done),
      .done_high_o      (done_high),
      .done_low_on_o    (done_low_on),
      .push_o           (push_o),
      .push_high_count_o(push_high_count_o),
      .push_high_o      (push_high_o),
      .push_low_count_o (push_low_count_o),
      .push_low_o       (push_low_o)
  );

  // ===========================================================================
  // Phase control
  // ===========================================================================

  localparam int unsigned PHASE_FLOPS = $bits(
      {
        commit_duty_q,
        commit_saw_q,
        commit_dt_h_q,
        commit_dt_l_q,
        commit_minp_q,
        commit_run_q,
        commit_start_q,
        job_q,
        running_q,
        carried_q,
        high_at_valley_q,
        low_on_q
      }
  );

  // Each phase's state is clocked only on its own events
  logic [NPH-1:0] phase_en;
  logic [NPH-1:0] phase_clk;

  assign phase_en = commit_i | valley_i | done | pick_onehot |
      (kill & (commit_run_q | running_q | carried_q | job_q));

  vp_clock_gate #(
      .FLOPS(PHASE_FLOPS / NPH)
  ) u_phase_gate[NPH-1:0] (
      .clk_i    (clk_i),
      .en_i     (phase_en),
      .test_en_i(test_en_i),
      .clk_o    (phase_clk)
  );

  for (genvar i = 0; i < NPH; i++) begin : g_phase
    logic  [DUTY_W-1:0] duty_q;
    logic               saw_q;
    logic  [  DT_W-1:0] dt_h_q;
    logic  [  DT_W-1:0] dt_l_q;
    logic  [  DT_W-1:0] minp_q;
    logic               run_q;
    logic               start_q;
    logic               job_wait_q;
    logic               phase_running_q;
    logic               phase_carried_q;
    logic               high_q;
    time_t              phase_low_on_q;

    always_ff @(posedge phase_clk[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        duty_q          <= '0;
        saw_q           <= 1'b0;
        dt_h_q          <= '0;
        dt_l_q          <= '0;
        minp_q          <= '0;
        run_q           <= 1'b0;
        start_q         <= 1'b0;
        job_wait_q      <= 1'b0;
        phase_running_q <= 1'b0;
        phase_carried_q <= 1'b0;
        high_q          <= 1'b0;
        phase_low_on_q  <= '0;
      end else begin
        // Valley
        if (valley_i[i]) begin
          phase_running_q <= run_q;
        end

        // Job done
        if (done[i]) begin
          high_q          <= done_high;
          phase_low_on_q  <= done_low_on;
          phase_carried_q <= 1'b1;
        end

        // Forced off or period dropped
        if (kill[i]) begin
          run_q           <= 1'b0;
          job_wait_q      <= 1'b0;
          phase_running_q <= 1'b0;
          phase_carried_q <= 1'b0;
        end

        // Commit point. A skip in the same cycle reports an earlier period,
        // so the commit stands and the phase starts afresh.
        if (commit_i[i]) begin
          duty_q <= staged_q[i];
          saw_q <= cfg_i.mode[i];
          dt_h_q <= cfg_i.dt_h;
          dt_l_q <= cfg_i.dt_l;
          minp_q <= cfg_i.min_pulse;
          run_q <= run_at_commit[i];
          start_q <= !phase_carried_q || skip_i[i];
          job_wait_q <= run_at_commit[i];
          if (!run_at_commit[i]) begin
            phase_carried_q <= 1'b0;
          end
        end
        if (pick_onehot[i]) begin
          job_wait_q <= 1'b0;
        end
      end
    end

    assign commit_duty_q[i]    = duty_q;
    assign commit_saw_q[i]     = saw_q;
    assign commit_dt_h_q[i]    = dt_h_q;
    assign commit_dt_l_q[i]    = dt_l_q;
    assign commit_minp_q[i]    = minp_q;
    assign commit_run_q[i]     = run_q;
    assign commit_start_q[i]   = start_q;
    assign job_q[i]            = job_wait_q;
    assign running_q[i]        = phase_running_q;
    assign carried_q[i]        = phase_carried_q;
    assign high_at_valley_q[i] = high_q;
    assign low_on_q[i]         = phase_low_on_q;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign hold_o    = ~running_q;
  assign running_o = running_q;

  always_comb begin
    events_o = '0;
    events_o[EV_AXIS_ERR] = beat && !beat_in_range;
  end

  // Only the mode, dead times and minimum pulse of the configuration are read
  logic unused_inputs;
  assign unused_inputs = ^cfg_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_COVER(c_all_phases_commit, &commit_i, clk_i, rst_ni)

  for (genvar i = 0; i < NPH; i++) begin : g_checks
    `VP_ASSERT(a_running_from_valley, $rose(running_q[i]) |-> $past(valley_i[i]), clk_i, rst_ni)
    `VP_ASSERT(a_no_job_at_valley, valley_i[i] |-> !job_q[i], clk_i, rst_ni)
  end

  // Steps are taken only while every phase is forced off, so a period is never
  // dropped from a phase that may run. A phase that neither runs nor has a
  // committed period can lose idle valleys when its offset moves to its target.
  `VP_ASSERT(a_skip_only_forced, (skip_i & ~force_i & (running_q | commit_run_q | job_q)) == '0,
             clk_i, rst_ni)
  `VP_ASSERT(a_pick_onehot, $onehot0(pick_onehot), clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_ready_known, s_axis_tready_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_hold_known, hold_o, clk_i, rst_ni)

endmodule
