// =============================================================================
// vp_gate_out_props.sv : gate output queue, interlock and force properties
// =============================================================================

// Formal reads define FORMAL and get one-expression assertions over the model
// registers below. Simulation gets the same properties as concurrent SVA, and
// the edge contract of the modulator is asserted there instead of assumed.
module vp_gate_out_props
  import vp_pkg::*;
#(
    // Latest edge cycle of a push, counted from the push cycle
    parameter int unsigned HORIZON = 1 << 15
) (
    input logic clk_i,
    input logic rst_ni,

    // Inputs of the unit
    input coarse_t           coarse_i,
    input logic    [NPH-1:0] push_i,
    input logic    [    1:0] push_high_count_i,
    input edge_t   [    1:0] push_high_i,
    input logic    [    1:0] push_low_count_i,
    input edge_t   [    2:0] push_low_i,
    input logic    [NPH-1:0] force_i,
    input logic    [NPH-1:0] hold_i,

    // Outputs of the unit
    input logic    [       NLEG-1:0] gate_strobe_i,
    input logic    [NLEG*FINE_W-1:0] gate_fine_i,
    input logic    [       NLEG-1:0] gate_level_i,
    input events_t                   events_i
);

  // ===========================================================================
  // Queue shape and timing
  // ===========================================================================

  localparam int unsigned DEPTH = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned HIGH_EDGES = 2;

  // An edge of cycle C is chosen in cycle C - 2, so a push must reach the
  // queue one cycle before that
  localparam coarse_t DUE_LEAD = coarse_t'(2);
  localparam coarse_t MIN_LEAD = coarse_t'(3);
  localparam coarse_t MAX_LEAD = coarse_t'(HORIZON);

  typedef edge_t [DEPTH-1:0] edge_list_t;

  function automatic coarse_t lead_of(time_t edge_time, coarse_t now);
    return coarse_t'(edge_time >> FINE_W) - now;
  endfunction

  // ===========================================================================
  // Per-leg view of the inputs
  // ===========================================================================

  logic       [NLEG-1:0]              leg_push;
  logic       [NLEG-1:0][COUNT_W-1:0] leg_push_count;
  edge_list_t [NLEG-1:0]              leg_push_edges;
  logic       [NLEG-1:0]              leg_force;
  logic       [NLEG-1:0]              leg_off;

  for (genvar i = 0; i < NPH; i++) begin : g_phase_legs
    assign leg_push[2*i]         = push_i[i];
    assign leg_push[2*i+1]       = push_i[i];
    assign leg_push_count[2*i]   = push_high_count_i;
    assign leg_push_count[2*i+1] = push_low_count_i;
    assign leg_push_edges[2*i]   = {edge_t'('0), push_high_i};
    assign leg_push_edges[2*i+1] = push_low_i;
    assign leg_force[2*i]        = force_i[i];
    assign leg_force[2*i+1]      = force_i[i];
    assign leg_off[2*i]          = force_i[i] | hold_i[i];
    assign leg_off[2*i+1]        = force_i[i] | hold_i[i];
  end

  // ===========================================================================
  // Reference queues
  // ===========================================================================

  edge_list_t [NLEG-1:0]              queue_d;
  edge_list_t [NLEG-1:0]              queue_q;
  logic       [NLEG-1:0][COUNT_W-1:0] count_d;
  logic       [NLEG-1:0][COUNT_W-1:0] count_q;
  logic       [NLEG-1:0]              due;
  logic       [NLEG-1:0]              send_on;
  logic       [NLEG-1:0]              drop;
  logic       [NLEG-1:0]              push_ok;

  logic       [NLEG-1:0]              strobe_d;
  logic       [NLEG-1:0]              strobe_q;
  logic       [NLEG-1:0]              level_d;
  logic       [NLEG-1:0]              level_q;
  logic       [NLEG-1:0][ FINE_W-1:0] fine_d;
  logic       [NLEG-1:0][ FINE_W-1:0] fine_q;

  // Head of each queue due exactly two cycles ahead
  for (genvar l = 0; l < NLEG; l++) begin : g_due
    assign due[l]     = (count_q[l] != '0) && (lead_of(queue_q[l][0].t, coarse_i) == DUE_LEAD);
    assign send_on[l] = due[l] && queue_q[l][0].level && !leg_off[l];
  end

  // An on-edge is dropped while the complement is on or turning on
  for (genvar i = 0; i < NPH; i++) begin : g_drop
    assign drop[2*i]   = send_on[2*i] && (level_q[2*i+1] || send_on[2*i+1]);
    assign drop[2*i+1] = send_on[2*i+1] && (level_q[2*i] || send_on[2*i]);
  end

  // Pop, flush, append and check the push contract
  always_comb begin
    queue_d = queue_q;
    count_d = count_q;
    push_ok = '1;
    for (int l = 0; l < NLEG; l++) begin
      int      kept;
      coarse_t last_lead;
      coarse_t lead;
      logic    last_valid;

      lead       = '0;
      kept       = int'(count_q[l]);
      last_valid = 1'b0;
      last_lead  = '0;
      if (due[l]) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          queue_d[l][k] = queue_q[l][k+1];
        end
        kept = kept - 1;
      end
      if (kept > 0) begin
        last_valid = 1'b1;
        last_lead  = lead_of(queue_d[l][kept-1].t, coarse_i);
      end

      if (leg_force[l]) begin
        count_d[l] = '0;
      end else begin
        if (leg_push[l]) begin
          if (kept + int'(leg_push_count[l]) > DEPTH) begin
            push_ok[l] = 1'b0;
          end
          for (int k = 0; k < DEPTH; k++) begin
            if (k < int'(leg_push_count[l])) begin
              lead = lead_of(leg_push_edges[l][k].t, coarse_i);
              if ((lead < MIN_LEAD) || (lead > MAX_LEAD) || (last_valid && (lead <= last_lead)))
              begin
                push_ok[l] = 1'b0;
              end
              if (kept < DEPTH) begin
                queue_d[l][kept] = leg_push_edges[l][k];
                kept = kept + 1;
              end
              last_valid = 1'b1;
              last_lead  = lead;
            end
          end
        end
        count_d[l] = COUNT_W'(kept);
      end
    end
  end

  // Expected cell ports of the next cycle
  always_comb begin
    for (int l = 0; l < NLEG; l++) begin
      if (leg_off[l]) begin
        strobe_d[l] = 1'b1;
        level_d[l]  = 1'b0;
        fine_d[l]   = '0;
      end else if (due[l] && !drop[l]) begin
        strobe_d[l] = 1'b1;
        level_d[l]  = queue_q[l][0].level;
        fine_d[l]   = queue_q[l][0].t[FINE_W-1:0];
      end else begin
        strobe_d[l] = 1'b0;
        level_d[l]  = level_q[l];
        fine_d[l]   = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      strobe_q <= '1;
      level_q  <= '0;
      fine_q   <= '0;
    end else begin
      count_q  <= count_d;
      strobe_q <= strobe_d;
      level_q  <= level_d;
      fine_q   <= fine_d;
    end
  end

  // Edge data, read only below the count
  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  logic           contract_ok;
  logic           ports_match;
  logic           event_match;
  logic           reset_ports;
  logic [NPH-1:0] forced_ports;

  // The edge counts are read only with a push
  assign contract_ok = ((push_i & (push_i - 1'b1)) == '0) &&
      ((push_i == '0) || (int'(push_high_count_i) <= HIGH_EDGES)) && (&push_ok);
  assign ports_match = (gate_strobe_i == strobe_q) && (gate_level_i == level_q) &&
      (gate_fine_i == fine_q);
  assign event_match = (events_i[EV_ILOCK] == |drop) &&
      ((events_i & ~(events_t'(1) << EV_ILOCK)) == '0);
  assign reset_ports = (gate_strobe_i == '1) && (gate_level_i == '0) && (gate_fine_i == '0);

  for (genvar i = 0; i < NPH; i++) begin : g_forced
    assign forced_ports[i] = gate_strobe_i[2*i] && gate_strobe_i[2*i+1] && !gate_level_i[2*i] &&
        !gate_level_i[2*i+1] && (gate_fine_i[2*i*FINE_W+:2*FINE_W] == '0);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // Past values for the one-expression form
  logic [NLEG-1:0] port_level_q;
  logic [ NPH-1:0] off_q;
  logic            first_q;
  logic [ NPH-1:0] both_on;
  logic [NLEG-1:0] rise_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_level_q <= '0;
      off_q        <= '0;
      first_q      <= 1'b1;
    end else begin
      port_level_q <= gate_level_i;
      off_q        <= force_i | hold_i;
      first_q      <= 1'b0;
    end
  end

  for (genvar i = 0; i < NPH; i++) begin : g_phase_checks
    assign both_on[i]          = gate_level_i[2*i] && gate_level_i[2*i+1];
    assign rise_blocked[2*i]   = gate_level_i[2*i] && !port_level_q[2*i] && port_level_q[2*i+1];
    assign rise_blocked[2*i+1] = gate_level_i[2*i+1] && !port_level_q[2*i+1] && port_level_q[2*i];
  end

  // Modulator edge contract
  m_push_contract :
  assume property (@(posedge clk_i) !rst_ni || contract_ok);

  // Every pending edge leaves at its own cycle, in order, once
  a_edges_in_time :
  assert property (@(posedge clk_i) !rst_ni || ports_match);

  // ILOCK pulses exactly when the interlock drops an edge
  a_ilock_event :
  assert property (@(posedge clk_i) !rst_ni || event_match);

  // Complementary legs never on together, and a leg turns on only after its
  // complement was off for a whole cycle
  a_interlock :
  assert property (@(posedge clk_i) !rst_ni || ((both_on == '0) && (rise_blocked == '0)));

  // Forced off or held: strobe 1, level 0, fine 0 from the next cycle
  a_forced_off :
  assert property (@(posedge clk_i) !rst_ni || ((off_q & ~forced_ports) == '0));

  // Cells switched off in reset and at the first edge after release
  a_reset_ports :
  assert property (@(posedge clk_i) (rst_ni && !first_q) || reset_ports);

  c_edge_sent :
  cover property (@(posedge clk_i) rst_ni && !first_q && |(gate_strobe_i & gate_level_i));
  c_three_pending :
  cover property (@(posedge clk_i) rst_ni && (count_q[0] == COUNT_W'(DEPTH)));
  c_interlock_drop :
  cover property (@(posedge clk_i) rst_ni && |drop);
  c_flush_pending :
  cover property (@(posedge clk_i) rst_ni && force_i[0] && (count_q[1] != '0));
`else
  // Left out where the system testbench binds the properties
`ifndef VP_PROPS_BOUND
  m_push_contract :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contract_ok);
`endif

  a_edges_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ports_match);

  a_ilock_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_match);

  for (genvar l = 0; l < NLEG; l++) begin : g_leg_sva
    a_interlock_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        gate_level_i[l]
    ) |-> !$past(
        gate_level_i[l^1]
    ));
  end

  for (genvar i = 0; i < NPH; i++) begin : g_phase_sva
    a_interlock :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gate_level_i[2*i] && gate_level_i[2*i+1]));

    a_forced_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (force_i[i] || hold_i[i]) |=> forced_ports[i]);
  end

  a_reset_ports :
  assert property (@(posedge clk_i) !rst_ni |=> reset_ports);
`endif

endmodule
