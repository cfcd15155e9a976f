// =============================================================================
// vp_planner_props.sv : planner offset range and slew properties
// =============================================================================

// Each plan is checked against the period of the record that asked for it.
// Records are assumed at least REC_SPACING cycles apart and reports at least
// RPT_SPACING apart, as the time base and the window issue them. The time
// base sends records at its minimum spacing of 8 cycles in a catch-up and
// after a phase step.
module vp_planner_props
  import vp_pkg::*;
#(
    parameter int unsigned REC_SPACING = 8,
    parameter int unsigned RPT_SPACING = 4,
    // Shortest period allowed by the programming limits
    parameter int unsigned T_MIN = (2 * (COMMIT_LEAD + REF_LEAD)) << FINE_W,
    // Largest change of the period from one record to the next while slewing,
    // as a right shift of the period
    parameter int unsigned T_STEP_SHIFT = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Inputs of the unit
    input sync_state_e state_i,
    input logic        locked_i,
    input logic        rec_valid_i,
    input ref_rec_t    rec_i,
    input logic        rpt_valid_i,
    input frame_rpt_t  rpt_i,

    // Outputs of the unit
    input logic            off_valid_i,
    input pint_t [NPH-1:0] off_i,
    input logic  [NPH-1:0] active_i
);

  localparam int unsigned AGE_W = 4;
  localparam int unsigned SLEW_SHIFT = 6;

  typedef logic [AGE_W-1:0] age_t;

  // ===========================================================================
  // Record and report spacing
  // ===========================================================================

  age_t rec_age_q;
  age_t rpt_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_age_q <= '1;
      rpt_age_q <= '1;
    end else begin
      rec_age_q <= rec_valid_i ? '0 : ((rec_age_q == '1) ? rec_age_q : rec_age_q + 1'b1);
      rpt_age_q <= rpt_valid_i ? '0 : ((rpt_age_q == '1) ? rpt_age_q : rpt_age_q + 1'b1);
    end
  end

  // ===========================================================================
  // Period and slew mode of the latest record, offsets of the last plan
  // ===========================================================================

  logic            slewing;
  logic            period_valid_q;
  pint_t           period_q;
  logic            slew_q;
  pint_t [NPH-1:0] last_off_q;
  logic  [NPH-1:0] last_active_q;

  assign slewing = locked_i && (state_i != ST_ACQUIRE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_valid_q <= 1'b0;
      period_q       <= '0;
      slew_q         <= 1'b0;
      last_off_q     <= '0;
      last_active_q  <= '0;
    end else begin
      if (rec_valid_i) begin
        period_valid_q <= 1'b1;
        period_q       <= rec_i.p_int;
        slew_q         <= slewing;
      end
      if (off_valid_i) begin
        last_off_q    <= off_i;
        last_active_q <= active_i;
      end
    end
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  logic            contract_ok;
  logic            rec_spaced;
  logic            rec_period_ok;
  logic            rpt_spaced;
  logic            rpt_count_ok;
  logic            rpt_cmd_ok;
  logic            period_smooth;
  pint_t           period_change;
  pint_t           slew_limit;
  logic  [NPH-1:0] below_period;
  logic  [NPH-1:0] step_ok;

  assign period_change = (rec_i.p_int >= period_q) ? rec_i.p_int - period_q :
      period_q - rec_i.p_int;
  assign period_smooth = !slewing || !period_valid_q ||
      (period_change <= (period_q >> T_STEP_SHIFT));

  assign rec_spaced = int'(rec_age_q) >= REC_SPACING - 1;
  assign rec_period_ok = int'(rec_i.p_int) >= T_MIN;
  assign rpt_spaced = int'(rpt_age_q) >= RPT_SPACING - 1;
  assign rpt_count_ok = (rpt_i.n_active != '0) && (rpt_i.n_active <= nact_t'(MAX_N));
  assign rpt_cmd_ok = !rpt_i.cmd.valid ||
      ((rpt_i.cmd.n_new != '0) && (rpt_i.cmd.n_new <= nact_t'(MAX_N)));

  assign contract_ok = (!rec_valid_i || (rec_spaced && rec_period_ok && period_smooth)) &&
      (!rpt_valid_i || (rpt_spaced && rpt_count_ok && rpt_cmd_ok));

  assign slew_limit = period_q >> SLEW_SHIFT;

  // Record and report fields the properties do not read
  logic unused_fields;

  assign unused_fields = ^{rec_i.z_cur, rec_i.z_next, rec_i.pidx, rec_i.boundary,
                           rec_i.next_boundary, rec_i.seq, rpt_i.acquire, rpt_i.seq_jump,
                           rpt_i.win_seq, rpt_i.cmd.rsvd, rpt_i.cmd.apply_seq};

  for (genvar i = 0; i < NPH; i++) begin : g_phase
    pint_t distance;

    assign distance = (off_i[i] >= last_off_q[i]) ? off_i[i] - last_off_q[i] :
        last_off_q[i] - off_i[i];
    assign below_period[i] = !active_i[i] || (off_i[i] < period_q);
    assign step_ok[i] = !slew_q || !active_i[i] || !last_active_q[i] || (distance <= slew_limit);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  m_input_contract :
  assume property (@(posedge clk_i) !rst_ni || contract_ok);

  // Offsets of active phases lie inside the period
  a_offset_below_period :
  assert property (@(posedge clk_i) !rst_ni || !off_valid_i || (&below_period));

  // A phase that stays active moves by T >> 6 at most per period
  a_slew_step :
  assert property (@(posedge clk_i) !rst_ni || !off_valid_i || (&step_ok));

  // Every phase active in one plan
  c_plan :
  cover property (@(posedge clk_i) rst_ni && off_valid_i && active_i[NPH-1]);
`else
  // Input contract, one assertion per clause
  m_input_contract :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contract_ok);

  m_rec_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> rec_spaced);

  m_rec_period_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> rec_period_ok);

  m_rec_period_smooth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> period_smooth);

  m_rpt_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_i |-> rpt_spaced);

  m_rpt_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_i |-> rpt_count_ok);

  m_rpt_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_i |-> rpt_cmd_ok);

  for (genvar i = 0; i < NPH; i++) begin : g_phase_sva
    a_offset_below_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni) off_valid_i |-> below_period[i]);

    a_slew_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        off_valid_i && slew_q && active_i[i] && last_active_q[i] |-> step_ok[i]);
  end
`endif

endmodule
