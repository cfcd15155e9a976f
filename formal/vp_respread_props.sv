// =============================================================================
// vp_respread_props.sv : planner targets and re-spread slew properties
// =============================================================================

// Checked at the end of every plan computation of the planner's target unit,
// against the record and plan it was started with. A phase stays active when
// its global index is below both the plan's count and the new count.
module vp_respread_props
  import vp_pkg::*;
#(
    parameter int unsigned G_W = 6,
    parameter int unsigned WAIT_W = 12,
    // Cycles from the cycle after start to done
    parameter int unsigned DONE_AGE = 6,
    // Shortest period allowed by the programming limits
    parameter int unsigned T_MIN = (2 * (COMMIT_LEAD + REF_LEAD)) << FINE_W,
    // New phase count of every computation, or 0 for any count
    parameter int unsigned N_FIXED = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Inputs of the unit
    input logic                        start_i,
    input pint_t                       start_period_i,
    input pint_t                       period_i,
    input nact_t                       n_next_i,
    input logic  [    NPH-1:0][G_W-1:0] g_index_i,
    input nact_t                       plan_n_i,
    input pint_t [    NPH-1:0]          off_i,
    input logic  [ WAIT_W-1:0]          wait_i,

    // Outputs of the unit
    input logic            done_i,
    input pint_t [NPH-1:0] target_i,
    input pint_t [NPH-1:0] slewed_i,
    input logic  [NPH-1:0] landed_i
);

  localparam int unsigned AGE_W = 4;
  localparam int unsigned SLEW_SHIFT = 6;
  localparam int unsigned PROD_W = 32;

  typedef logic [AGE_W-1:0] age_t;

  // ===========================================================================
  // Age of the computation and the inputs it was started with
  // ===========================================================================

  age_t                        age_q;
  pint_t                       period_q;
  nact_t                       n_next_q;
  logic  [    NPH-1:0][G_W-1:0] g_index_q;
  nact_t                       plan_n_q;
  pint_t [    NPH-1:0]          off_q;
  logic  [ WAIT_W-1:0]          wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q     <= '1;
      period_q  <= '0;
      n_next_q  <= '0;
      g_index_q <= '0;
      plan_n_q  <= '0;
      off_q     <= '0;
      wait_q    <= '0;
    end else begin
      age_q     <= start_i ? '0 : ((age_q == '1) ? age_q : age_q + 1'b1);
      if (start_i) begin
        period_q <= start_period_i;
      end
      n_next_q  <= n_next_i;
      g_index_q <= g_index_i;
      plan_n_q  <= plan_n_i;
      off_q     <= off_i;
      wait_q    <= wait_i;
    end
  end

  // ===========================================================================
  // Input contract
  // ===========================================================================

  logic busy;
  logic held;
  logic start_ok;
  logic index_ok;

  assign busy = int'(age_q) <= DONE_AGE;

  // The record's period from the cycle after start, and the rest of the
  // record and plan unchanged from the cycle after that until done
  assign held = !busy || ((period_i == period_q) &&
      ((age_q == '0) || ((n_next_i == n_next_q) && (g_index_i == g_index_q) &&
                         (plan_n_i == plan_n_q) && (off_i == off_q) && (wait_i == wait_q))));

  assign start_ok = !start_i || (!busy && (int'(start_period_i) >= T_MIN));

  // Consecutive global indexes from a base below 32, counts up to MAX_N
  always_comb begin
    index_ok = (int'(g_index_i[0]) < 32) && (int'(n_next_i) <= MAX_N) &&
        (int'(plan_n_i) <= MAX_N) && ((N_FIXED == 0) || (int'(n_next_i) == N_FIXED));
    for (int i = 1; i < NPH; i++) begin
      index_ok = index_ok && (g_index_i[i] == g_index_i[0] + G_W'(i));
    end
  end

  logic contract_ok;

  assign contract_ok = held && start_ok && (!busy || index_ok);

  // ===========================================================================
  // Checks at done
  // ===========================================================================

  pint_t           step;
  logic  [NPH-1:0] active;
  logic  [NPH-1:0] stays;
  logic  [NPH-1:0] below_period;
  logic  [NPH-1:0] rounded;
  logic  [NPH-1:0] step_ok;
  logic  [NPH-1:0] toward_ok;
  logic  [NPH-1:0] lands_ok;
  logic  [NPH-1:0] landed_ok;
  logic  [NPH-1:0] targets_ordered;
  logic  [NPH-1:0] slews_ordered;

  assign step = period_q >> SLEW_SHIFT;

  for (genvar i = 0; i < NPH; i++) begin : g_phase
    pint_t              moved;
    pint_t              remaining;
    logic               up;
    logic  [PROD_W-1:0] scaled;
    logic  [PROD_W-1:0] exact;
    logic  [PROD_W-1:0] error;

    assign active[i] = int'(g_index_i[i]) < int'(n_next_i);
    assign stays[i] = active[i] && (int'(g_index_i[i]) < int'(plan_n_i)) && (off_i[i] < period_q);

    assign below_period[i] = !active[i] || (target_i[i] < period_q);

    // round(g*T/N): twice the error of target*N against g*T is at most N
    assign scaled = PROD_W'(target_i[i]) * PROD_W'(n_next_i);
    assign exact = PROD_W'(g_index_i[i]) * PROD_W'(period_q);
    assign error = (scaled >= exact) ? scaled - exact : exact - scaled;
    assign rounded[i] = !active[i] || ((error << 1) <= PROD_W'(n_next_i));

    // Straight line toward the target, T >> 6 per period, landing on it
    assign up = target_i[i] >= off_i[i];
    assign moved = (slewed_i[i] >= off_i[i]) ? slewed_i[i] - off_i[i] : off_i[i] - slewed_i[i];
    assign remaining = up ? target_i[i] - off_i[i] : off_i[i] - target_i[i];
    assign step_ok[i] = !stays[i] || (moved <= step);
    assign toward_ok[i] = !stays[i] ||
        (up ? (slewed_i[i] >= off_i[i]) && (slewed_i[i] <= target_i[i]) :
              (slewed_i[i] <= off_i[i]) && (slewed_i[i] >= target_i[i]));
    assign lands_ok[i] = !stays[i] || (remaining > step) || (slewed_i[i] == target_i[i]);
    assign landed_ok[i] = landed_i[i] == (slewed_i[i] == target_i[i]);

    // Later phases sit later, so landed phases never share an offset and
    // slewing phases keep their order
    if (i + 1 < NPH) begin : g_next
      assign targets_ordered[i] = !active[i+1] || (target_i[i] < target_i[i+1]);
      assign slews_ordered[i] = !stays[i] || !stays[i+1] || (off_i[i] >= off_i[i+1]) ||
          (slewed_i[i] < slewed_i[i+1]);
    end else begin : g_last
      assign targets_ordered[i] = 1'b1;
      assign slews_ordered[i] = 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  m_input_contract :
  assume property (@(posedge clk_i) !rst_ni || contract_ok);

  // Done comes exactly DONE_AGE cycles after start
  a_done_time :
  assert property (@(posedge clk_i) !rst_ni || (done_i == (int'(age_q) == DONE_AGE)));

`ifdef VP_FV_CUT_TARGET
  // The targets are cut free and take the properties of the target task
  m_target :
  assume property (@(posedge clk_i) !rst_ni || !done_i || ((&below_period) && (&targets_ordered)));
`else
  a_target_below_period :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&below_period));

`ifndef VP_FV_NO_ROUND
  a_target_rounded :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&rounded));
`endif

  a_targets_ordered :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&targets_ordered));
`endif

`ifndef VP_FV_TARGET_ONLY
  a_slew_step :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&step_ok));

  a_slew_toward :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&toward_ok));

  a_slew_lands :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&lands_ok));

  a_slews_ordered :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&slews_ordered));

  a_landed :
  assert property (@(posedge clk_i) !rst_ni || !done_i || (&landed_ok));
`endif

  c_slew_up :
  cover property (@(posedge clk_i) rst_ni && done_i && stays[0] && (slewed_i[0] > off_i[0]) &&
      (slewed_i[0] != target_i[0]));
  c_slew_down_landing :
  cover property (@(posedge clk_i) rst_ni && done_i && stays[0] && (slewed_i[0] < off_i[0]) &&
      (slewed_i[0] == target_i[0]));
`else
  m_input_contract :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contract_ok);

  a_done_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> int'(age_q) == DONE_AGE);

  for (genvar i = 0; i < NPH; i++) begin : g_phase_sva
    a_target_below_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> below_period[i]);

    a_target_rounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> rounded[i]);

    a_targets_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> targets_ordered[i]);

    a_slew_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> step_ok[i]);

    a_slew_toward :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> toward_ok[i]);

    a_slew_lands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> lands_ok[i]);

    a_slews_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> slews_ordered[i]);

    a_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> landed_ok[i]);
  end
`endif

endmodule
