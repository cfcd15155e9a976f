// =============================================================================
// vp_eq_planner_miter.sv : original and mutated planner side by side
// =============================================================================

// The two units are read, flattened and renamed by the proof script before
// this module, so vp_eq_gold and vp_eq_gate are known only there. Each side
// exposes its cmd_late_q, cmd_pending_q, fix_valid_q and fix_n_q flops as
// ports of the same names.
module vp_eq_planner_miter
  import vp_pkg::*;
(
    input logic              rst_ni,
    input logic              test_en_i,
    input logic        [4:0] phase_base_i,
    input sync_state_e       state_i,
    input logic              locked_i,
    input logic              rec_valid_i,
    input ref_rec_t          rec_i,
    input logic              boundary_i,
    input seq_t              seq_i,
    input logic              rpt_valid_i,
    input frame_rpt_t        rpt_i
);

  // ===========================================================================
  // Clock, reset and inputs
  // ===========================================================================

  logic clk;

  vp_eq_clock u_clock (.clk_o(clk));

  // Inputs change at rising edges only, as the time base and window drive them
  logic              started_q = 1'b0;
  logic              rst_q;
  logic              test_en_q;
  logic        [4:0] phase_base_q;
  sync_state_e       state_q;
  logic              locked_q;
  logic              rec_valid_q;
  ref_rec_t          rec_q;
  logic              boundary_q;
  seq_t              seq_q;
  logic              rpt_valid_q;
  frame_rpt_t        rpt_q;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    rst_q        <= rst_ni;
    test_en_q    <= test_en_i;
    phase_base_q <= phase_base_i;
    state_q      <= state_i;
    locked_q     <= locked_i;
    rec_valid_q  <= rec_valid_i;
    rec_q        <= rec_i;
    boundary_q   <= boundary_i;
    seq_q        <= seq_i;
    rpt_valid_q  <= rpt_valid_i;
    rpt_q        <= rpt_i;
  end

  // Reset holds through the first rising edge, then follows the free input
  logic rst_n;

  assign rst_n = started_q && rst_q;

  // ===========================================================================
  // Units
  // ===========================================================================

  logic              gold_off_valid;
  pint_t   [NPH-1:0] gold_off;
  logic    [NPH-1:0] gold_active;
  nact_t             gold_n;
  logic              gold_cmd_pending;
  cmd_t              gold_cmd;
  events_t           gold_events;
  logic              gold_late;
  logic              gold_pending;
  logic              gold_fix;
  nact_t             gold_fix_n;

  logic              gate_off_valid;
  pint_t   [NPH-1:0] gate_off;
  logic    [NPH-1:0] gate_active;
  nact_t             gate_n;
  logic              gate_cmd_pending;
  cmd_t              gate_cmd;
  events_t           gate_events;
  logic              gate_late;
  logic              gate_pending;
  logic              gate_fix;
  nact_t             gate_fix_n;

  vp_eq_gold u_gold (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_en_i    (test_en_q),
      .phase_base_i (phase_base_q),
      .state_i      (state_q),
      .locked_i     (locked_q),
      .rec_valid_i  (rec_valid_q),
      .rec_i        (rec_q),
      .boundary_i   (boundary_q),
      .seq_i        (seq_q),
      .rpt_valid_i  (rpt_valid_q),
      .rpt_i        (rpt_q),
      .off_valid_o  (gold_off_valid),
      .off_o        (gold_off),
      .active_o     (gold_active),
      .n_o          (gold_n),
      .cmd_pending_o(gold_cmd_pending),
      .cmd_o        (gold_cmd),
      .events_o     (gold_events),
      .cmd_late_q   (gold_late),
      .cmd_pending_q(gold_pending),
      .fix_valid_q  (gold_fix),
      .fix_n_q      (gold_fix_n)
  );

  vp_eq_gate u_gate (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_en_i    (test_en_q),
      .phase_base_i (phase_base_q),
      .state_i      (state_q),
      .locked_i     (locked_q),
      .rec_valid_i  (rec_valid_q),
      .rec_i        (rec_q),
      .boundary_i   (boundary_q),
      .seq_i        (seq_q),
      .rpt_valid_i  (rpt_valid_q),
      .rpt_i        (rpt_q),
      .off_valid_o  (gate_off_valid),
      .off_o        (gate_off),
      .active_o     (gate_active),
      .n_o          (gate_n),
      .cmd_pending_o(gate_cmd_pending),
      .cmd_o        (gate_cmd),
      .events_o     (gate_events),
      .cmd_late_q   (gate_late),
      .cmd_pending_q(gate_pending),
      .fix_valid_q  (gate_fix),
      .fix_n_q      (gate_fix_n)
  );

  // ===========================================================================
  // Environment of the planner
  // ===========================================================================

`ifdef EQ_PLANNER_ENV
  // Order of events that the sync window and time base keep at the planner's
  // ports, so that a trace found here is one a unit testbench can drive. Time
  // is compressed.
  logic        [2:0] rpt_recent_q = '0;
  logic              acquired_q = 1'b0;
  logic              load_open_q = 1'b0;
  logic              boundary_last_q = 1'b0;
  logic              rst_last_q = 1'b0;
  seq_t              seq_last_q;
  sync_state_e       state_last_q = ST_OFF;

  always_ff @(posedge clk) begin
    rpt_recent_q    <= {rpt_recent_q[1:0], rpt_valid_q};
    boundary_last_q <= boundary_q;
    rst_last_q      <= rst_n;
    seq_last_q      <= seq_q;
    state_last_q    <= state_q;
    load_open_q     <= rpt_valid_q && (rpt_q.acquire || rpt_q.seq_jump);
    if (rpt_valid_q && rpt_q.acquire) begin
      acquired_q <= 1'b1;
    end else if (state_q == ST_OFF || state_q == ST_LOS) begin
      acquired_q <= 1'b0;
    end
  end

  always_comb begin
    // One reset at the start, leaving the block in OFF at sequence 0
    if (!rst_n) assume (state_q == ST_OFF && !rpt_valid_q && !boundary_q && seq_q == '0);

    // No records: they never reach the boundary history, the one place where
    // the reset-value mutants differ, and they bring in the target datapath
    assume (!rec_valid_q);
`ifdef EQ_PLANNER_SHORT
    // Short trace: no jumps and no boundary in the first cycle
    assume (!rpt_valid_q || !rpt_q.seq_jump);
    if (rst_n && !rst_last_q) assume (!boundary_q);
`endif
    if (started_q) begin
      assume (rst_q);

      // Sync states and their moves, locked exactly in TRACK and HOLDOVER
      assume (state_q <= ST_LOS);
      assume (locked_q == (state_q == ST_TRACK || state_q == ST_HOLDOVER));
      if (state_q != state_last_q) begin
        if (state_q == ST_ACQUIRE) begin
          assume (state_last_q == ST_OFF || state_last_q == ST_LOS);
        end
        if (state_q == ST_TRACK) begin
          assume (state_last_q == ST_HOLDOVER || (state_last_q == ST_ACQUIRE && acquired_q));
        end
        if (state_q == ST_HOLDOVER) begin
          assume (state_last_q == ST_TRACK);
        end
        if (state_q == ST_LOS) begin
          assume (state_last_q != ST_OFF);
        end
      end

      // Reports: spaced, in a running state, acquire flag from the state
      if (rpt_valid_q) begin
        assume (rpt_recent_q == '0);
        assume (state_q != ST_OFF);
        assume (rpt_q.acquire == (state_q == ST_ACQUIRE || state_q == ST_LOS));
        assume (!rpt_q.acquire || !rpt_q.seq_jump);
        assume (rpt_q.n_active != '0 && rpt_q.n_active <= nact_t'(MAX_N));
        assume (!rpt_q.cmd.valid ||
                (rpt_q.cmd.n_new != '0 && rpt_q.cmd.n_new <= nact_t'(MAX_N) && !rpt_q.cmd.rsvd));
      end

      // Boundaries one at a time, each advancing the sequence by one; other
      // changes only as the load of a step or jump report
      if (boundary_q) assume (!boundary_last_q && seq_q == seq_last_q + seq_t'(1));
      if (rst_n && !boundary_q && !load_open_q) assume (seq_q == seq_last_q);
    end
  end

`ifdef EQ_PLANNER_SEEN
  // The sync window opens windows only for boundaries of the time base, and a
  // load moves the sequence of a queued window as it moves the counter. So a
  // report that the planner checks names a boundary by the sequence it held
  // one cycle after its pulse, unless a jump came first.
  logic [2**SEQ_W-1:0] seen_q = '0;
  logic                jumped_q = 1'b0;

  always_ff @(posedge clk) begin
    if (boundary_last_q) begin
      seen_q[seq_q] <= 1'b1;
    end
    if (rpt_valid_q && rpt_q.seq_jump) begin
      jumped_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rpt_valid_q && !rpt_q.acquire && locked_q) begin
      assume (seen_q[rpt_q.win_seq] || jumped_q);
    end
  end

  // The late count taken from the history is the same on both sides, so
  // records, which read it, see the same state
  always_comb begin
    if (started_q) begin
      assert (gold_fix == gate_fix);
      assert (!gold_fix || (gold_fix_n == gate_fix_n));
    end
  end

  // The rule still lets a checked report find its boundary and recover
  always_comb begin
    if (started_q) begin
      cover (gold_fix && !jumped_q);
    end
  end
`endif
`endif

  // ===========================================================================
  // Equivalence and the invariant behind it
  // ===========================================================================

  // cmd_late_q is read only while cmd_pending_q is set, and every set of
  // cmd_pending_q writes cmd_late_q, so the two sides agree on it whenever
  // it is read
  always_comb begin
    if (started_q) begin
      assert ({gold_off_valid, gold_off, gold_active, gold_n, gold_cmd_pending, gold_cmd,
               gold_events} ==
              {gate_off_valid, gate_off, gate_active, gate_n, gate_cmd_pending, gate_cmd,
               gate_events});
      assert (gold_pending == gate_pending);
      assert (!gold_pending || (gold_late == gate_late));
    end
  end

endmodule
