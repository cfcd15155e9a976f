// =============================================================================
// vp_timebase.sv : coarse counter, reference carrier and commit points
// =============================================================================

`include "vp_assert.svh"

module vp_timebase
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Configuration
    input logic [7:0] frame_m_i,

    // Servo
    input period_t p_stage_i,
    input logic    step_i,
    input stime_t  step_val_i,

    // Sequence load from the window
    input logic seq_load_i,
    input seq_t seq_val_i,
    input seq_t seq_ref_i,

    // Time
    output coarse_t coarse_o,

    // Reference period record, one per period
    output logic     rec_valid_o,
    output ref_rec_t rec_o,

    // Valley and frame state
    output logic        valley_o,
    output logic        committed_o,
    output logic        boundary_o,
    output time_t       zf_last_o,
    output seq_t        seq_o,
    output logic  [7:0] pidx_o,
    output logic        catchup_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned PIDX_W = 8;
  localparam int unsigned FRAME_LEN_W = PIDX_W + 1;
  localparam int unsigned REC_MIN_LEAD = 40;
  localparam int unsigned REC_SPACING = 8;
  localparam int unsigned SPACE_W = $clog2(REC_SPACING);

  localparam time_t REF_LEAD_FINE = time_t'(REF_LEAD) << FINE_W;

  typedef enum logic [3:0] {
    TB_CHECK  = 4'd0,
    TB_WAIT   = 4'd1,
    TB_FRAC   = 4'd2,
    TB_INT    = 4'd3,
    TB_VALLEY = 4'd4,
    TB_VCHECK = 4'd5,
    TB_STEP   = 4'd6,
    TB_PREP   = 4'd7,
    TB_GAP    = 4'd8
  } tb_state_e;

  // ===========================================================================
  // Coarse counter, never gated
  // ===========================================================================

  coarse_t coarse_q;
  coarse_t coarse_d;

  assign coarse_d = coarse_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q <= '0;
    end else begin
      coarse_q <= coarse_d;
    end
  end

  // ===========================================================================
  // Gated state
  // ===========================================================================

  // Sequencer
  tb_state_e                     state_q;
  tb_state_e                     state_d;
  logic                          first_q;
  logic                          first_d;
  logic                          catchup_q;
  logic                          catchup_d;
  logic                          committed_q;
  logic                          committed_d;
  stime_t                        step_val_q;
  stime_t                        step_val_d;
  logic                          step_pend_q;
  logic                          step_pend_d;
  coarse_t                       chk_lead_q;
  coarse_t                       chk_lead_d;
  coarse_t                       chk_early_q;
  coarse_t                       chk_early_d;

  // Next uncommitted valley, and the same time REF_LEAD cycles earlier
  time_t                         acc_int_q;
  time_t                         acc_int_d;
  logic      [PERIOD_FRAC_W-1:0] acc_frac_q;
  logic      [PERIOD_FRAC_W-1:0] acc_frac_d;
  logic      [       PIDX_W-1:0] acc_pidx_q;
  logic      [       PIDX_W-1:0] acc_pidx_d;
  time_t                         acc_lead_q;
  time_t                         acc_lead_d;

  // Period word and fraction slice of the commit in flight
  period_t                       p_k_q;
  period_t                       p_k_d;
  logic      [PERIOD_FRAC_W-1:0] sum_frac_q;
  logic      [PERIOD_FRAC_W-1:0] sum_frac_d;
  logic                          carry_q;
  logic                          carry_d;
  time_t                         int_part_q;
  time_t                         int_part_d;
  time_t                         int_inc_q;
  time_t                         int_inc_d;
  time_t                         lead_part_q;
  time_t                         lead_part_d;
  time_t                         lead_inc_q;
  time_t                         lead_inc_d;
  logic                          skip_q;
  logic                          skip_d;
  logic                          rep_pend_q;
  logic                          rep_pend_d;
  logic                          cu_clear_q;
  logic                          cu_clear_d;
  logic      [      SPACE_W-1:0] space_q;
  logic      [      SPACE_W-1:0] space_d;

  // Committed valley, its cycle less one, and the last valley passed. The fine
  // part of the early time is that of vz_int_q, so only its cycle is stored.
  time_t                         vz_int_q;
  time_t                         vz_int_d;
  coarse_t                       vz_early_q;
  coarse_t                       vz_early_d;
  logic      [       PIDX_W-1:0] vz_pidx_q;
  logic      [       PIDX_W-1:0] vz_pidx_d;
  time_t                         last_int_q;
  time_t                         last_int_d;

  // Outputs
  ref_rec_t                      rec_q;
  ref_rec_t                      rec_d;
  logic                          rec_valid_q;
  logic                          rec_valid_d;
  logic                          valley_q;
  logic                          valley_d;
  logic                          boundary_q;
  logic                          boundary_d;
  time_t                         zf_last_q;
  time_t                         zf_last_d;
  seq_t                          seq_q;
  seq_t                          seq_d;
  logic      [       PIDX_W-1:0] pidx_q;
  logic      [       PIDX_W-1:0] pidx_d;
  pint_t                         p_cur_q;
  pint_t                         p_cur_d;

  // Flop count behind the gate, for the power figures. The catch-up flag and
  // the record's period index are left out, because no unit of the block reads
  // them and synthesis removes their flops.
  // verilog_format: off
  localparam int unsigned SEQ_FLOPS    = $bits(state_q) + $bits(first_q) +
                                         $bits(committed_q) + $bits(step_val_q) +
                                         $bits(step_pend_q) + $bits(chk_lead_q) +
                                         $bits(chk_early_q);
  localparam int unsigned ACC_FLOPS    = $bits(acc_int_q) + $bits(acc_frac_q) + $bits(acc_pidx_q) +
                                         $bits(acc_lead_q);
  localparam int unsigned COMMIT_FLOPS = $bits(p_k_q) + $bits(sum_frac_q) + $bits(carry_q) +
                                         $bits(int_part_q) + $bits(int_inc_q) + $bits(lead_part_q) +
                                         $bits(lead_inc_q) + $bits(skip_q) + $bits(rep_pend_q) +
                                         $bits(cu_clear_q) + $bits(space_q);
  localparam int unsigned VALLEY_FLOPS = $bits(vz_int_q) + $bits(vz_early_q) + $bits(vz_pidx_q) +
                                         $bits(last_int_q);
  localparam int unsigned REC_FLOPS    = $bits(rec_q) - $bits(rec_q.pidx) + $bits(rec_valid_q) +
                                         $bits(valley_q) + $bits(boundary_q);
  localparam int unsigned FRAME_FLOPS  = $bits(zf_last_q) + $bits(seq_q) + $bits(pidx_q) +
                                         $bits(p_cur_q);
  localparam int unsigned GATED_FLOPS  = SEQ_FLOPS + ACC_FLOPS + COMMIT_FLOPS + VALLEY_FLOPS +
                                         REC_FLOPS + FRAME_FLOPS;
  // verilog_format: on

  // ===========================================================================
  // Field views
  // ===========================================================================

  coarse_t                     lead_cycle;
  coarse_t                     vz_cycle;
  coarse_t                     early_cycle;
  pint_t                       p_k_int;
  logic    [PERIOD_FRAC_W-1:0] p_k_frac;

  assign lead_cycle = acc_lead_q[TIME_W-1:FINE_W];
  assign vz_cycle = vz_int_q[TIME_W-1:FINE_W];
  assign early_cycle = vz_early_q;
  assign p_k_int = p_k_q[PERIOD_W-1:PERIOD_FRAC_W];
  assign p_k_frac = p_k_q[PERIOD_FRAC_W-1:0];

  // ===========================================================================
  // Compares
  // ===========================================================================

  logic commit_hit;
  logic valley_hit;
  logic check_future;
  logic check_now;
  logic vcheck_future;
  logic vcheck_now;

  // Equality compares while waiting
  assign commit_hit = (state_q == TB_WAIT) && (coarse_q == lead_cycle);
  assign valley_hit = (state_q == TB_VALLEY) && (coarse_q == early_cycle);

  // Signed distances, registered in every open cycle and read a cycle later,
  // when a distance of -1 means now. Each has its own subtractor.
  assign chk_lead_d = coarse_q - lead_cycle;
  assign chk_early_d = coarse_q - early_cycle;

  assign check_now = (chk_lead_q == '1);
  assign check_future = chk_lead_q[COARSE_W-1] && !check_now;
  assign vcheck_now = (chk_early_q == '1);
  assign vcheck_future = chk_early_q[COARSE_W-1] && !vcheck_now;

  // ===========================================================================
  // Period arithmetic
  // ===========================================================================

  logic    [FRAME_LEN_W-1:0] frame_len;
  logic    [FRAME_LEN_W-1:0] pidx_inc;
  logic    [     PIDX_W-1:0] pidx_next;
  time_t                     int_part;
  time_t                     int_inc;
  time_t                     int_sum;
  time_t                     lead_part;
  time_t                     lead_inc;
  time_t                     lead_sum;
  coarse_t                   acc_early;
  time_t                     acc_stepped;
  time_t                     lead_stepped;
  time_t                     vz_stepped;
  coarse_t                   early_stepped;
  time_t                     zf_stepped;
  time_t                     last_stepped;

  // Frame length 0 reads as 256
  assign frame_len = (frame_m_i == '0) ? FRAME_LEN_W'(256) : {1'b0, frame_m_i};
  assign pidx_inc = {1'b0, acc_pidx_q} + 1'b1;
  assign pidx_next = (pidx_inc >= frame_len) ? '0 : pidx_inc[PIDX_W-1:0];

  // Integer slice, chosen by the carry of the fraction slice a cycle later
  assign int_part = acc_int_q + TIME_W'(p_k_int);
  assign int_inc = acc_int_q + TIME_W'(p_k_int) + 1'b1;
  assign lead_part = acc_lead_q + TIME_W'(p_k_int);
  assign lead_inc = acc_lead_q + TIME_W'(p_k_int) + 1'b1;
  assign int_sum = carry_q ? int_inc_q : int_part_q;
  assign lead_sum = carry_q ? lead_inc_q : lead_part_q;
  assign acc_early = acc_int_q[TIME_W-1:FINE_W] - 1'b1;

  // Step adders, kept apart from the period adder
  assign acc_stepped = time_add_split(acc_int_q, time_t'(step_val_q));
  assign lead_stepped = time_add_split(acc_lead_q, time_t'(step_val_q));
  assign vz_stepped = time_add_split(vz_int_q, time_t'(step_val_q));
  assign early_stepped = coarse_t'(time_add_split(
      {vz_early_q, vz_int_q[FINE_W-1:0]}, time_t'(step_val_q)
  ) >> FINE_W);
  assign zf_stepped = time_add_split(zf_last_q, time_t'(step_val_q));
  assign last_stepped = time_add_split(last_int_q, time_t'(step_val_q));

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic               take_commit;
  logic               pass;
  logic               pass_quiet;
  time_t              pass_int;
  logic  [PIDX_W-1:0] pass_pidx;
  logic               apply_step;
  logic               seq_inc;
  logic               report;
  logic               report_cur;
  logic               space_ok;

  assign space_ok = (space_q == '0);

  always_comb begin
    state_d = state_q;
    first_d = first_q;
    catchup_d = catchup_q;
    committed_d = committed_q;
    step_val_d = step_val_q;
    acc_int_d = acc_int_q;
    acc_frac_d = acc_frac_q;
    acc_pidx_d = acc_pidx_q;
    acc_lead_d = acc_lead_q;
    p_k_d = p_k_q;
    sum_frac_d = sum_frac_q;
    int_part_d = int_part_q;
    int_inc_d = int_inc_q;
    lead_part_d = lead_part_q;
    lead_inc_d = lead_inc_q;
    carry_d = carry_q;
    skip_d = skip_q;
    rep_pend_d = 1'b0;
    cu_clear_d = 1'b0;
    vz_int_d = vz_int_q;
    vz_early_d = vz_early_q;
    last_int_d = last_int_q;
    vz_pidx_d = vz_pidx_q;
    rec_d = rec_q;
    rec_valid_d = 1'b0;
    valley_d = 1'b0;
    boundary_d = 1'b0;
    zf_last_d = zf_last_q;
    pidx_d = pidx_q;
    p_cur_d = p_cur_q;

    take_commit = 1'b0;
    pass = 1'b0;
    pass_quiet = 1'b0;
    pass_int = vz_int_q;
    pass_pidx = vz_pidx_q;
    apply_step = 1'b0;
    seq_inc = 1'b0;
    report = 1'b0;
    report_cur = 1'b0;
    space_d = space_q;

    // The step input is registered first, to keep the port off the sequencer
    step_pend_d = step_i;
    if (step_i) begin
      step_val_d = step_val_i;
    end

    // A step stops the commit in flight, and the period is checked again. A
    // record still to be sent waits for the moved times.
    if (step_pend_q) begin
      catchup_d = 1'b1;
      committed_d = (state_q == TB_VALLEY) || (state_q == TB_VCHECK) || (state_q == TB_GAP) ||
          ((state_q == TB_PREP) && committed_q);
      rep_pend_d = 1'b1;
      state_d = TB_STEP;
    end else begin
      unique case (state_q)
        // Catch-up ends once a commit point lies ahead
        TB_CHECK: begin
          if (check_future) begin
            state_d = TB_WAIT;
          end else begin
            take_commit = 1'b1;
            skip_d = !check_now;
            if (!check_now && !first_q) begin
              catchup_d = 1'b1;
            end
          end
          if (check_future || check_now) begin
            catchup_d = 1'b0;
          end
        end

        TB_WAIT: begin
          take_commit = commit_hit;
          skip_d = 1'b0;
        end

        // Fraction slice, and the integer sums for both values of its carry
        TB_FRAC: begin
          {carry_d, sum_frac_d} = {1'b0, acc_frac_q} + {1'b0, p_k_frac};
          int_part_d = int_part;
          int_inc_d = int_inc;
          lead_part_d = lead_part;
          lead_inc_d = lead_inc;
          state_d = TB_INT;
        end

        // Integer slice. A late period is passed here and reported from TB_PREP.
        TB_INT: begin
          acc_int_d  = int_sum;
          acc_lead_d = lead_sum;
          acc_frac_d = sum_frac_q;
          acc_pidx_d = pidx_next;
          vz_int_d   = acc_int_q;
          vz_early_d = acc_early;
          vz_pidx_d  = acc_pidx_q;
          rep_pend_d = !first_q;
          if (skip_q) begin
            pass = 1'b1;
            pass_quiet = first_q;
            pass_int = acc_int_q;
            pass_pidx = acc_pidx_q;
            first_d = 1'b0;
            state_d = TB_PREP;
          end else begin
            state_d = TB_VALLEY;
          end
        end

        TB_VALLEY: begin
          report = rep_pend_q && space_ok;
          rep_pend_d = rep_pend_q && !space_ok;
          if (valley_hit) begin
            valley_d = 1'b1;
            pass = 1'b1;
            state_d = TB_CHECK;
          end
        end

        // The committed period is reported again with its moved times
        TB_VCHECK: begin
          report = 1'b1;
          if (vcheck_future) begin
            cu_clear_d = 1'b1;
            state_d = TB_VALLEY;
          end else begin
            valley_d = vcheck_now;
            pass = 1'b1;
            state_d = TB_CHECK;
          end
        end

        TB_STEP: begin
          apply_step = 1'b1;
          rep_pend_d = rep_pend_q;
          state_d = TB_PREP;
        end

        // Record of the period in progress, while the distances settle
        TB_PREP: begin
          if (rep_pend_q && !space_ok) begin
            rep_pend_d = 1'b1;
          end else begin
            report_cur = rep_pend_q;
            state_d = committed_q ? TB_GAP : TB_CHECK;
            committed_d = 1'b0;
          end
        end

        // Record spacing before the committed period is reported again
        TB_GAP: begin
          if (space_ok) begin
            state_d = TB_VCHECK;
          end
        end

        default: begin
          state_d = TB_CHECK;
        end
      endcase
    end

    // A record of the catch-up still carries the flag in the cycle it is out
    if (report && cu_clear_d) begin
      catchup_d = 1'b1;
    end
    if (cu_clear_q && !step_pend_q) begin
      catchup_d = 1'b0;
    end

    // Commit point: sample P(k)
    if (take_commit) begin
      p_k_d   = p_stage_i;
      state_d = TB_FRAC;
    end

    // Record of the committed period, from registers
    if (report) begin
      rec_valid_d = 1'b1;
      rec_d.z_cur = vz_int_q;
      rec_d.z_next = acc_int_q;
      rec_d.p_int = p_k_int;
      rec_d.pidx = vz_pidx_q;
      rec_d.boundary = (vz_pidx_q == '0);
      rec_d.next_boundary = (acc_pidx_q == '0);
      rec_d.seq = seq_q + seq_t'(vz_pidx_q == '0);
    end

    // Record of the period in progress, after a catch-up pass or a step, so
    // that a boundary it ends with still gets its window
    if (report_cur) begin
      rec_valid_d = 1'b1;
      rec_d.z_cur = last_int_q;
      rec_d.z_next = committed_q ? vz_int_q : acc_int_q;
      rec_d.p_int = p_cur_q;
      rec_d.pidx = pidx_q;
      rec_d.boundary = (pidx_q == '0);
      rec_d.next_boundary = committed_q ? (vz_pidx_q == '0) : (acc_pidx_q == '0);
      rec_d.seq = seq_q;
    end

    // Records at least REC_SPACING cycles apart, so that each is taken in full
    if (rec_valid_d) begin
      space_d = SPACE_W'(REC_SPACING - 1);
    end else if (!space_ok) begin
      space_d = space_q - 1'b1;
    end

    // Valley passed, on time or in catch-up
    if (pass) begin
      last_int_d = pass_int;
      pidx_d = pass_pidx;
      p_cur_d = p_k_int;
      if (pass_pidx == '0) begin
        zf_last_d = pass_int;
        if (!pass_quiet) begin
          seq_inc = 1'b1;
          boundary_d = 1'b1;
        end
      end
    end

    // Step moves every stored time
    if (apply_step) begin
      acc_int_d  = acc_stepped;
      acc_lead_d = lead_stepped;
      vz_int_d   = vz_stepped;
      vz_early_d = early_stepped;
      zf_last_d  = zf_stepped;
      last_int_d = last_stepped;
    end

    // Sequence counter and load
    seq_d = seq_q + seq_t'(seq_inc);
    if (seq_load_i) begin
      seq_d = seq_d + seq_val_i - seq_ref_i;
    end
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic gate_en;
  logic clk_gated;

  // Open around commit points, valleys, steps and loads
  assign gate_en = step_i || step_pend_q || seq_load_i || commit_hit || valley_hit || rec_valid_q ||
      valley_q || boundary_q || rep_pend_q || cu_clear_q || !space_ok ||
      !((state_q == TB_WAIT) || (state_q == TB_VALLEY));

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
      state_q <= TB_CHECK;
      first_q <= 1'b1;
      catchup_q <= 1'b0;
      committed_q <= 1'b0;
      step_val_q <= '0;
      step_pend_q <= 1'b0;
      chk_lead_q <= '0;
      chk_early_q <= '0;
      acc_int_q <= '0;
      acc_frac_q <= '0;
      acc_pidx_q <= '0;
      acc_lead_q <= -REF_LEAD_FINE;
      p_k_q <= '0;
      sum_frac_q <= '0;
      carry_q <= 1'b0;
      int_part_q <= '0;
      int_inc_q <= '0;
      lead_part_q <= '0;
      lead_inc_q <= '0;
      skip_q <= 1'b0;
      rep_pend_q <= 1'b0;
      cu_clear_q <= 1'b0;
      space_q <= '0;
      vz_int_q <= '0;
      vz_early_q <= '1;
      last_int_q <= '0;
      vz_pidx_q <= '0;
      rec_q <= '0;
      rec_valid_q <= 1'b0;
      valley_q <= 1'b0;
      boundary_q <= 1'b0;
      zf_last_q <= '0;
      seq_q <= '0;
      pidx_q <= '0;
      p_cur_q <= '0;
    end else begin
      state_q <= state_d;
      first_q <= first_d;
      catchup_q <= catchup_d;
      committed_q <= committed_d;
      step_val_q <= step_val_d;
      step_pend_q <= step_pend_d;
      chk_lead_q <= chk_lead_d;
      chk_early_q <= chk_early_d;
      acc_int_q <= acc_int_d;
      acc_frac_q <= acc_frac_d;
      acc_pidx_q <= acc_pidx_d;
      acc_lead_q <= acc_lead_d;
      p_k_q <= p_k_d;
      sum_frac_q <= sum_frac_d;
      carry_q <= carry_d;
      int_part_q <= int_part_d;
      int_inc_q <= int_inc_d;
      lead_part_q <= lead_part_d;
      lead_inc_q <= lead_inc_d;
      skip_q <= skip_d;
      rep_pend_q <= rep_pend_d;
      cu_clear_q <= cu_clear_d;
      space_q <= space_d;
      vz_int_q <= vz_int_d;
      vz_early_q <= vz_early_d;
      last_int_q <= last_int_d;
      vz_pidx_q <= vz_pidx_d;
      rec_q <= rec_d;
      rec_valid_q <= rec_valid_d;
      valley_q <= valley_d;
      boundary_q <= boundary_d;
      zf_last_q <= zf_last_d;
      seq_q <= seq_d;
      pidx_q <= pidx_d;
      p_cur_q <= p_cur_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign coarse_o = coarse_q;
  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign valley_o = valley_q;

  // The next valley's commit point has passed and the valley has not
  assign committed_o = (state_q == TB_FRAC) || (state_q == TB_INT) || (state_q == TB_VALLEY);
  assign boundary_o = boundary_q;
  assign zf_last_o = zf_last_q;
  assign seq_o = seq_q;
  assign pidx_o = pidx_q;
  assign catchup_o = catchup_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  coarse_t rec_lead;
  logic    idle_stable;

  assign rec_lead = vz_cycle - coarse_q;

  // A closed gate must not hide a change
  assign idle_stable = (state_d == state_q) && (acc_int_d == acc_int_q) &&
      (acc_lead_d == acc_lead_q) && (seq_d == seq_q) && (zf_last_d == zf_last_q);

  `VP_ASSERT(a_gate_idle_stable, !gate_en |-> idle_stable, clk_i, rst_ni)
  `VP_ASSERT(a_step_spacing, step_i |-> !step_pend_q && (state_q != TB_STEP), clk_i, rst_ni)
  `VP_ASSERT(a_rec_pulse, rec_valid_o |=> !rec_valid_o, clk_i, rst_ni)
  `VP_ASSERT(a_rec_spacing, rec_valid_o |=> !rec_valid_o [* (REC_SPACING - 1)], clk_i, rst_ni)
  `VP_ASSERT(
      a_rec_lead,
      rec_valid_o && !catchup_o |-> !rec_lead[COARSE_W-1] && (rec_lead >= coarse_t'(REC_MIN_LEAD)),
      clk_i, rst_ni)
  `VP_ASSERT(a_rec_chain, rec_valid_o && !catchup_o |-> (rec_o.z_next == acc_int_q), clk_i, rst_ni)
  `VP_ASSERT(a_rec_valley, rec_valid_o && !catchup_o |-> (rec_o.z_cur == vz_int_q), clk_i, rst_ni)
  `VP_ASSERT(a_boundary_valley_or_catchup, boundary_o |-> valley_o || catchup_o, clk_i, rst_ni)
  `VP_ASSERT(a_valley_pulse, valley_o |=> !valley_o, clk_i, rst_ni)
  `VP_ASSERT(a_valley_on_time, valley_o |-> (coarse_o == vz_cycle), clk_i, rst_ni)
  `VP_ASSERT(a_lead_tracks, (acc_int_q - acc_lead_q) == REF_LEAD_FINE, clk_i, rst_ni)
  `VP_ASSERT(a_early_tracks, (vz_cycle - vz_early_q) == coarse_t'(1), clk_i, rst_ni)
  `VP_ASSERT(a_boundary_index, boundary_o |-> (pidx_o == '0), clk_i, rst_ni)
  `VP_ASSERT(a_state_legal, state_q <= TB_GAP, clk_i, rst_ni)

  `VP_ASSERT_KNOWN(a_coarse_known, coarse_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_rec_known, rec_valid_o ? rec_o : '0, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_valley_known, {valley_o, boundary_o, catchup_o}, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_frame_known, {zf_last_o, seq_o, pidx_o}, clk_i, rst_ni)

  `VP_COVER(c_catchup_boundary, boundary_o && catchup_o, clk_i, rst_ni)
  `VP_COVER(c_step_in_valley_wait, step_pend_q && (state_q == TB_VALLEY), clk_i, rst_ni)

endmodule
