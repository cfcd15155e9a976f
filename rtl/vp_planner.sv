// =============================================================================
// vp_planner.sv : phase count, interleave offsets and re-spread
// =============================================================================

`include "vp_assert.svh"

module vp_planner
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration and state
    input logic        [4:0] phase_base_i,
    input sync_state_e       state_i,
    input logic              locked_i,

    // Time base
    input logic     rec_valid_i,
    input ref_rec_t rec_i,
    input logic     boundary_i,
    input seq_t     seq_i,

    // Accepted frames
    input logic       rpt_valid_i,
    input frame_rpt_t rpt_i,

    // Offsets and activity of the next period, per phase
    output logic            off_valid_o,
    output pint_t [NPH-1:0] off_o,
    output logic  [NPH-1:0] active_o,

    // Status
    output nact_t   n_o,
    output logic    cmd_pending_o,
    output cmd_t    cmd_o,
    output events_t events_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  // Reciprocal table, R(1) = 2^30 needs the extra bit
  localparam int unsigned RECIP_W = 31;

  // PHASE_CFG.BASE, global phase index, slew and added-phase wait
  localparam int unsigned BASE_W = 5;
  localparam int unsigned G_W = 6;
  localparam int unsigned SLEW_SHIFT = 6;
  localparam int unsigned WAIT_W = 12;

  // Boundary history and report delay
  localparam int unsigned HIST_DEPTH = 4;
  localparam int unsigned HIST_IDX_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_TAG_W = SEQ_W - HIST_IDX_W;
  localparam int unsigned RPT_DELAY = 3;

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic clk_gated;
  logic gate_en;
  logic commit;

  // Record of the next period
  pint_t period_q, period_d;
  nact_t n_next_q, n_next_d;
  logic [RECIP_W-1:0] recip_q, recip_d;
  logic [NPH-1:0][G_W-1:0] g_index_q, g_index_d;
  logic slew_q, slew_d;

  // Plan of the period last handed out
  nact_t plan_n_q, plan_n_d;
  pint_t [NPH-1:0] off_q, off_d;
  logic [NPH-1:0] run_q, run_d;
  logic [RECIP_W-1:0] recip_plan_q, recip_plan_d;
  logic [WAIT_W-1:0] wait_q, wait_d;
  logic [G_W-1:0] wait_low_q, wait_low_d;
  logic [BASE_W-1:0] plan_base_q, plan_base_d;
  logic base_hold_q, base_hold_d;
  logic off_valid_q, off_valid_d;

  // Command, recovery and phase count
  nact_t n_q, n_d;
  logic sched_valid_q, sched_valid_d;
  nact_t sched_n_q, sched_n_d;
  logic cmd_pending_q, cmd_pending_d;
  logic cmd_late_q, cmd_late_d;
  nact_t cmd_n_q, cmd_n_d;
  seq_t cmd_seq_q, cmd_seq_d;
  logic fix_valid_q, fix_valid_d;
  nact_t fix_n_q, fix_n_d;
  logic [HIST_DEPTH-1:0] hist_valid_q, hist_valid_d;
  logic [HIST_DEPTH-1:0][HIST_TAG_W-1:0] hist_tag_q, hist_tag_d;
  nact_t [HIST_DEPTH-1:0] hist_n_q, hist_n_d;
  logic boundary_q, boundary_d;
  logic [RPT_DELAY-1:0] rpt_delay_q, rpt_delay_d;
  frame_rpt_t rpt_q, rpt_d;
  logic ev_apply_q, ev_apply_d;
  logic ev_late_q, ev_late_d;
  logic ev_drop_q, ev_drop_d;

  // Synthesis keeps two declared bits fewer: the reserved bit of the
  // report's command is never read, and the first phase's global index is the
  // 5-bit base, so its top bit is 0
  localparam int unsigned UNKEPT_FLOPS = $bits(rpt_q.cmd.rsvd) + 1;

  localparam int unsigned GATED_FLOPS = $bits(
      {
        period_q,
        n_next_q,
        recip_q,
        g_index_q,
        slew_q,
        plan_n_q,
        off_q,
        run_q,
        recip_plan_q,
        wait_q,
        wait_low_q,
        plan_base_q,
        base_hold_q,
        off_valid_q,
        n_q,
        sched_valid_q,
        sched_n_q,
        cmd_pending_q,
        cmd_late_q,
        cmd_n_q,
        cmd_seq_q,
        fix_valid_q,
        fix_n_q,
        hist_valid_q,
        hist_tag_q,
        hist_n_q,
        boundary_q,
        rpt_delay_q,
        rpt_q,
        ev_apply_q,
        ev_late_q,
        ev_drop_q
      }
  ) - UNKEPT_FLOPS;

  // Work arrives as a record, a frame report or a boundary. The target unit
  // clocks its own stages, so the plan needs the clock only at commit.
  logic off_drop;

  assign gate_en = rec_valid_i | rpt_valid_i | boundary_i | commit | (|rpt_delay_q) |
      boundary_q | off_valid_q | ev_apply_q | ev_late_q | ev_drop_q | off_drop;

  vp_clock_gate #(
      .FLOPS(GATED_FLOPS)
  ) u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // ===========================================================================
  // Phase count of the next period
  // ===========================================================================

  // A change is taken one period early, from the record that ends the frame,
  // so that shed phases stop at the valley that opens the new frame. The
  // record of that first period also comes before the boundary, so the count
  // chosen is held as scheduled until the boundary applies it.
  logic disabled;
  seq_t seq_ahead;
  logic cmd_due;
  logic fix_due;
  logic sched_set;
  nact_t n_base;
  nact_t n_next;
  logic [RECIP_W-1:0] recip_next;

  // locked_i is always low in OFF. The redundant term is kept because this
  // form leaves synthesis with setup margin on the sync window's adders.
  assign disabled = (state_i == ST_OFF) && !locked_i;
  assign seq_ahead = rec_i.seq + seq_t'(1);
  assign cmd_due = cmd_pending_q && !disabled && (cmd_late_q || (cmd_seq_q == seq_ahead));
  assign fix_due = fix_valid_q && !disabled;

  assign sched_set = rec_i.next_boundary && (cmd_due || fix_due);
  assign n_base = sched_valid_q ? sched_n_q : n_q;

  always_comb begin
    n_next = n_base;
    if (rec_i.next_boundary) begin
      if (cmd_due) begin
        n_next = cmd_n_q;
      end else if (fix_due) begin
        n_next = fix_n_q;
      end
    end
  end

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_next (
      .n_i    (n_next),
      .recip_o(recip_next)
  );

  // ===========================================================================
  // Record capture
  // ===========================================================================

  always_comb begin
    period_d = period_q;
    n_next_d = n_next_q;
    recip_d = recip_q;
    g_index_d = g_index_q;
    slew_d = slew_q;
    if (rec_valid_i) begin
      period_d = rec_i.p_int;
      n_next_d = n_next;
      recip_d  = recip_next;
      for (int i = 0; i < NPH; i++) begin
        g_index_d[i] = G_W'(phase_base_i) + G_W'(i);
      end
      slew_d = locked_i && (state_i != ST_ACQUIRE);
    end
  end

  // ===========================================================================
  // Targets, slew limits and start delay
  // ===========================================================================

  pint_t [NPH-1:0] target;
  pint_t [NPH-1:0] slewed;
  logic [NPH-1:0] landed;
  logic [WAIT_W-1:0] delay;

  vp_planner_target #(
      .RECIP_W(RECIP_W),
      .G_W    (G_W),
      .WAIT_W (WAIT_W)
  ) u_target (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .start_i       (rec_valid_i),
      .start_period_i(rec_i.p_int),
      .period_i      (period_q),
      .n_next_i      (n_next_q),
      .recip_next_i  (recip_q),
      .g_index_i     (g_index_q),
      .plan_n_i      (plan_n_q),
      .recip_plan_i  (recip_plan_q),
      .off_i         (off_q),
      .wait_i        (wait_q),
      .done_o        (commit),
      .target_o      (target),
      .slewed_o      (slewed),
      .landed_o      (landed),
      .delay_o       (delay)
  );

  // ===========================================================================
  // Commit of the next period
  // ===========================================================================

  logic count_change;
  logic direct;
  logic [WAIT_W-1:0] wait_next;
  logic start_now;
  logic [G_W-1:0] added_low;
  logic added_any;

  assign count_change = n_next_q != plan_n_q;
  assign direct = !slew_q || (plan_n_q == '0);
  assign wait_next = (wait_q != '0) ? wait_q - WAIT_W'(1) : '0;
  assign start_now = wait_next == '0;

  // Lowest global index still to start, over the whole chain. A re-spread
  // without such phases leaves nothing to wait for, so it adds no D_rest.
  assign added_low = ((wait_q != '0) && (wait_low_q < G_W'(plan_n_q))) ? wait_low_q :
      G_W'(plan_n_q);
  assign added_any = added_low < G_W'(n_next_q);

  logic [NPH-1:0] eligible;
  logic [NPH-1:0] staying;
  logic settled;
  logic base_change;
  logic start_ok;

  for (genvar i = 0; i < NPH; i++) begin : gen_phase
    assign eligible[i] = g_index_q[i] < G_W'(n_next_q);
    assign staying[i]  = run_q[i] && eligible[i];
  end

  // After a PHASE_CFG.BASE write the active phases slew to their new targets
  // and can cross the target of a phase that is still to start. Starts are
  // held from the first plan with the new BASE until every active phase that
  // stays has landed.
  assign settled = &(~staying | landed);
  assign base_change = g_index_q[0][BASE_W-1:0] != plan_base_q;
  assign start_ok = start_now && !base_change && (!base_hold_q || settled);

  always_comb begin
    plan_n_d = plan_n_q;
    recip_plan_d = recip_plan_q;
    off_d = off_q;
    run_d = run_q;
    wait_d = wait_q;
    wait_low_d = wait_low_q;
    plan_base_d = plan_base_q;
    base_hold_d = base_hold_q;
    off_valid_d = 1'b0;
    if (commit) begin
      plan_n_d = n_next_q;
      plan_base_d = g_index_q[0][BASE_W-1:0];
      base_hold_d = !direct && (base_change || (base_hold_q && !settled));
      // recip_q holds R(n_next_q), so the plan's R(N) needs no table read
      recip_plan_d = recip_q;
      off_valid_d = 1'b1;
      for (int i = 0; i < NPH; i++) begin
        if (direct) begin
          // Acquisition or no earlier count: every active phase at its target
          run_d[i] = eligible[i];
          off_d[i] = eligible[i] ? target[i] : off_q[i];
        end else if (count_change) begin
          // First period of a re-spread: shed phases hold their last offset
          run_d[i] = staying[i];
          off_d[i] = staying[i] ? slewed[i] : off_q[i];
        end else begin
          // A phase waiting for its start already follows its target, so its
          // first valley comes a whole period after the one before it. An
          // offset held from an older period could put that valley's commit
          // point before the end of the queue ahead of it, which drops it.
          run_d[i] = eligible[i] && (run_q[i] || start_ok);
          off_d[i] = staying[i] ? slewed[i] : (eligible[i] ? target[i] : off_q[i]);
        end
      end
      if (direct) begin
        wait_d = '0;
      end else if (count_change) begin
        wait_d = added_any ? delay : '0;
        wait_low_d = added_low;
      end else begin
        wait_d = wait_next;
      end
    end
  end

  // ===========================================================================
  // Commands, recovery and phase count
  // ===========================================================================

  // Reports wait a few cycles, so that a sequence load of the same frame has
  // reached seq_i before the late rule reads it.
  logic rpt_go;
  logic acquiring;
  logic boundary_cmd;
  logic [HIST_IDX_W-1:0] hist_wr_idx;
  logic [HIST_IDX_W-1:0] hist_rd_idx;
  seq_t cmd_dist;
  logic cmd_repeat;
  logic hist_hit;

  assign rpt_go = rpt_delay_q[RPT_DELAY-1];
  assign acquiring = rpt_q.acquire || (state_i == ST_ACQUIRE) || !locked_i;
  assign off_drop = disabled && (cmd_pending_q || fix_valid_q || sched_valid_q);
  assign boundary_cmd = cmd_pending_q && !disabled && (cmd_late_q || (cmd_seq_q == seq_i));
  assign hist_wr_idx = seq_i[HIST_IDX_W-1:0];
  assign hist_rd_idx = rpt_q.win_seq[HIST_IDX_W-1:0];

  always_comb begin
    rpt_delay_d = {rpt_delay_q[RPT_DELAY-2:0], rpt_valid_i};
    rpt_d = rpt_valid_i ? rpt_i : rpt_q;
    boundary_d = boundary_i;

    n_d = n_q;
    sched_valid_d = sched_valid_q;
    sched_n_d = sched_n_q;
    cmd_pending_d = cmd_pending_q;
    cmd_late_d = cmd_late_q;
    cmd_n_d = cmd_n_q;
    cmd_seq_d = cmd_seq_q;
    fix_valid_d = fix_valid_q;
    fix_n_d = fix_n_q;
    hist_valid_d = hist_valid_q;
    hist_tag_d = hist_tag_q;
    hist_n_d = hist_n_q;
    ev_apply_d = 1'b0;
    ev_late_d = 1'b0;
    ev_drop_d = 1'b0;
    cmd_dist = '0;
    cmd_repeat = 1'b0;
    hist_hit = 1'b0;

    // Boundary: late count first, then a due command over it
    if (boundary_q) begin
      if (fix_due) begin
        n_d = fix_n_q;
        fix_valid_d = 1'b0;
        ev_apply_d = 1'b1;
        ev_late_d = 1'b1;
      end
      if (boundary_cmd) begin
        n_d = cmd_n_q;
        cmd_pending_d = 1'b0;
        cmd_late_d = 1'b0;
        ev_apply_d = 1'b1;
        ev_late_d = ev_late_d || cmd_late_q;
      end
      hist_valid_d[hist_wr_idx] = 1'b1;
      hist_tag_d[hist_wr_idx] = seq_i[SEQ_W-1:HIST_IDX_W];
      hist_n_d[hist_wr_idx] = n_d;
      sched_valid_d = 1'b0;
    end

    // Record that ends a frame: hold the count chosen for the next one
    if (rec_valid_i && rec_i.next_boundary) begin
      sched_valid_d = sched_set;
      sched_n_d = n_next;
    end

    // Frame report: drop on a jump, arm, then check the active count
    if (rpt_go) begin
      if (rpt_q.seq_jump && cmd_pending_d) begin
        cmd_pending_d = 1'b0;
        cmd_late_d = 1'b0;
        ev_drop_d = 1'b1;
      end

      cmd_repeat = cmd_pending_d && (rpt_q.cmd.n_new == cmd_n_d) &&
          (rpt_q.cmd.apply_seq == cmd_seq_d);
      cmd_dist = rpt_q.cmd.apply_seq - seq_i;
      if (rpt_q.cmd.valid && !cmd_repeat) begin
        cmd_pending_d = 1'b1;
        cmd_late_d = (cmd_dist == '0) || cmd_dist[SEQ_W-1];
        cmd_n_d = rpt_q.cmd.n_new;
        cmd_seq_d = rpt_q.cmd.apply_seq;
      end

      hist_hit = hist_valid_d[hist_rd_idx] &&
          (hist_tag_d[hist_rd_idx] == rpt_q.win_seq[SEQ_W-1:HIST_IDX_W]);

      if (acquiring) begin
        n_d = rpt_q.n_active;
        fix_valid_d = 1'b0;
        for (int e = 0; e < HIST_DEPTH; e++) begin
          hist_n_d[e] = rpt_q.n_active;
        end
      end else if (hist_hit && (hist_n_d[hist_rd_idx] != rpt_q.n_active)) begin
        fix_valid_d = 1'b1;
        fix_n_d = rpt_q.n_active;
      end

      // Numbers before a jump no longer match the local counter
      if (rpt_q.seq_jump) begin
        hist_valid_d = '0;
      end
    end

    // OFF forgets a command or a late count still to apply, also one armed
    // by a report that was already in flight
    if (disabled) begin
      cmd_pending_d = 1'b0;
      cmd_late_d = 1'b0;
      fix_valid_d = 1'b0;
      sched_valid_d = 1'b0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      n_next_q <= '0;
      recip_q <= '0;
      g_index_q <= '0;
      slew_q <= 1'b0;
      recip_plan_q <= '0;
      plan_n_q <= '0;
      off_q <= '0;
      run_q <= '0;
      wait_q <= '0;
      wait_low_q <= '0;
      plan_base_q <= '0;
      base_hold_q <= 1'b0;
      off_valid_q <= 1'b0;
      n_q <= '0;
      sched_valid_q <= 1'b0;
      sched_n_q <= '0;
      cmd_pending_q <= 1'b0;
      cmd_late_q <= 1'b0;
      cmd_n_q <= '0;
      cmd_seq_q <= '0;
      fix_valid_q <= 1'b0;
      fix_n_q <= '0;
      hist_valid_q <= '0;
      hist_tag_q <= '0;
      hist_n_q <= '0;
      boundary_q <= 1'b0;
      rpt_delay_q <= '0;
      rpt_q <= '0;
      ev_apply_q <= 1'b0;
      ev_late_q <= 1'b0;
      ev_drop_q <= 1'b0;
    end else begin
      period_q <= period_d;
      n_next_q <= n_next_d;
      recip_q <= recip_d;
      g_index_q <= g_index_d;
      slew_q <= slew_d;
      recip_plan_q <= recip_plan_d;
      plan_n_q <= plan_n_d;
      off_q <= off_d;
      run_q <= run_d;
      wait_q <= wait_d;
      wait_low_q <= wait_low_d;
      plan_base_q <= plan_base_d;
      base_hold_q <= base_hold_d;
      off_valid_q <= off_valid_d;
      n_q <= n_d;
      sched_valid_q <= sched_valid_d;
      sched_n_q <= sched_n_d;
      cmd_pending_q <= cmd_pending_d;
      cmd_late_q <= cmd_late_d;
      cmd_n_q <= cmd_n_d;
      cmd_seq_q <= cmd_seq_d;
      fix_valid_q <= fix_valid_d;
      fix_n_q <= fix_n_d;
      hist_valid_q <= hist_valid_d;
      hist_tag_q <= hist_tag_d;
      hist_n_q <= hist_n_d;
      boundary_q <= boundary_d;
      rpt_delay_q <= rpt_delay_d;
      rpt_q <= rpt_d;
      ev_apply_q <= ev_apply_d;
      ev_late_q <= ev_late_d;
      ev_drop_q <= ev_drop_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign off_valid_o = off_valid_q;
  assign off_o = off_q;
  assign active_o = run_q;
  assign n_o = n_q;
  assign cmd_pending_o = cmd_pending_q;
  assign cmd_o = '{valid: cmd_pending_q, rsvd: 1'b0, n_new: cmd_n_q, apply_seq: cmd_seq_q};

  always_comb begin
    events_o = '0;
    events_o[EV_CMD_APPLY] = ev_apply_q;
    events_o[EV_CMD_LATE] = ev_late_q;
    events_o[EV_CMD_DROP] = ev_drop_q;
  end

  // Record fields the planner has no use for
  logic unused_rec;
  assign unused_rec = ^{rec_i.z_cur, rec_i.z_next, rec_i.pidx, rec_i.boundary};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(ReportSpacing_A, rpt_valid_i |-> !(|rpt_delay_q), clk_i, rst_ni)
  `VP_ASSERT(OffValidPulse_A, off_valid_o |=> !off_valid_o, clk_i, rst_ni)
  `VP_ASSERT(CountRange_A, n_q <= nact_t'(MAX_N), clk_i, rst_ni)
  `VP_ASSERT(PendingRange_A, cmd_pending_q |-> (cmd_n_q != '0) && (cmd_n_q <= nact_t'(MAX_N)),
             clk_i, rst_ni)

`ifndef VP_NO_SVA
  logic [RECIP_W-1:0] recip_plan_check;

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_plan_check (
      .n_i    (plan_n_q),
      .recip_o(recip_plan_check)
  );
`endif

  `VP_ASSERT(RecipPlan_A, recip_plan_q == recip_plan_check, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(OffValidKnown_A, off_valid_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(OffKnown_A, off_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(ActiveKnown_A, active_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CountKnown_A, n_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(PendingKnown_A, cmd_pending_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(CmdKnown_A, cmd_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(EventsKnown_A, events_o, clk_i, rst_ni)

  for (genvar i = 0; i < NPH; i++) begin : gen_phase_sva
    // Only phases below the count run
    `VP_ASSERT(ActiveBelowCount_A, off_valid_o && active_o[i] |-> g_index_q[i] < G_W'(plan_n_q),
               clk_i, rst_ni)

    // Offsets of active phases stay inside the period
    `VP_ASSERT(OffsetBelowPeriod_A, off_valid_o && active_o[i] |-> off_o[i] < period_q, clk_i,
               rst_ni)

    // A staying phase moves by T >> 6 at most
    `VP_ASSERT(SlewStep_A,
               commit && !direct && run_q[i] && run_d[i] && (off_q[i] < period_q) |->
                   ((off_d[i] >= off_q[i]) ? (off_d[i] - off_q[i]) : (off_q[i] - off_d[i]))
                   <= (period_q >> SLEW_SHIFT),
               clk_i, rst_ni)

    // Order kept, so active phases never meet
    for (genvar j = i + 1; j < NPH; j++) begin : gen_order
      `VP_ASSERT(OrderKept_A, off_valid_o && active_o[i] && active_o[j] |-> off_o[i] < off_o[j],
                 clk_i, rst_ni)
    end
  end

  `VP_COVER(RespreadStart_C, commit && !direct && count_change, clk_i, rst_ni)
  `VP_COVER(AddedStart_C, commit && !direct && !count_change && (wait_q == WAIT_W'(1)), clk_i,
            rst_ni)
  `VP_COVER(LateApply_C, ev_late_q && ev_apply_q, clk_i, rst_ni)
  `VP_COVER(Drop_C, ev_drop_q, clk_i, rst_ni)

endmodule
