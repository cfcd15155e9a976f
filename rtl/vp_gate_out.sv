// =============================================================================
// vp_gate_out.sv : pending edge queues, interlock and gate ports
// =============================================================================

`include "vp_assert.svh"

module vp_gate_out
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Time base
    input coarse_t coarse_i,

    // Edges from the modulator
    input logic  [NPH-1:0] push_i,
    input logic  [    1:0] push_high_count_i,
    input edge_t [    1:0] push_high_i,
    input logic  [    1:0] push_low_count_i,
    input edge_t [    2:0] push_low_i,

    // Forced off and held off
    input logic [NPH-1:0] force_i,
    input logic [NPH-1:0] hold_i,

    // Delay-line cells
    output logic [       NLEG-1:0] gate_strobe_o,
    output logic [NLEG*FINE_W-1:0] gate_fine_o,
    output logic [       NLEG-1:0] gate_level_o,

    // Events
    output events_t events_o
);

  // ===========================================================================
  // Queue shape and timing
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned HIGH_PUSH = 2;

  // An edge in cycle C is chosen in cycle C - EDGE_LEAD and driven in C - 1
  localparam int unsigned EDGE_LEAD = 2;

  typedef edge_t [QUEUE_DEPTH-1:0] edge_list_t;

  // ===========================================================================
  // Per-leg view of the push bus and the force inputs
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
    assign leg_push_edges[2*i]   = {{(QUEUE_DEPTH - HIGH_PUSH) {edge_t'('0)}}, push_high_i};
    assign leg_push_edges[2*i+1] = push_low_i;
    assign leg_force[2*i]        = force_i[i];
    assign leg_force[2*i+1]      = force_i[i];
    assign leg_off[2*i]          = force_i[i] | hold_i[i];
    assign leg_off[2*i+1]        = force_i[i] | hold_i[i];
  end

  // ===========================================================================
  // Pending edge queues
  // ===========================================================================

  edge_list_t [NLEG-1:0]              queue_d;
  edge_list_t [NLEG-1:0]              queue_q;
  logic       [NLEG-1:0][COUNT_W-1:0] count_d;
  logic       [NLEG-1:0][COUNT_W-1:0] count_q;
  logic       [NLEG-1:0]              pending;
  logic       [NLEG-1:0]              due;
  logic       [NLEG-1:0]              overflow;
  logic                               queue_clk;
  coarse_t                            due_cycle_q;

  // Taken one cycle ahead so that the head compares start from flops. The
  // reset value matches a coarse count of 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_cycle_q <= COARSE_W'(EDGE_LEAD);
    end else begin
      due_cycle_q <= coarse_i + COARSE_W'(EDGE_LEAD + 1);
    end
  end

  // Head compare
  for (genvar l = 0; l < NLEG; l++) begin : g_head
    coarse_t gap;

    assign gap        = due_cycle_q - queue_q[l][0].t[TIME_W-1:FINE_W];
    assign pending[l] = count_q[l] != '0;
    assign due[l]     = pending[l] && !gap[COARSE_W-1];
  end

  // Append at the registered count, then shift out the head when it is due.
  // Only the final shift waits for the head compare.
  always_comb begin
    queue_d  = queue_q;
    count_d  = count_q;
    overflow = '0;
    for (int l = 0; l < NLEG; l++) begin
      edge_t [QUEUE_DEPTH:0] merged;
      int                    total;

      merged = {edge_t'('0), queue_q[l]};
      total  = int'(count_q[l]);
      if (leg_push[l]) begin
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          if (k < int'(leg_push_count[l])) begin
            for (int p = 0; p <= QUEUE_DEPTH; p++) begin
              if (p == int'(count_q[l]) + k) begin
                merged[p] = leg_push_edges[l][k];
              end
            end
          end
        end
        total = total + int'(leg_push_count[l]);
      end

      if (leg_force[l]) begin
        count_d[l] = '0;
      end else if (due[l]) begin
        queue_d[l]  = merged[QUEUE_DEPTH:1];
        overflow[l] = total - 1 > QUEUE_DEPTH;
        count_d[l]  = overflow[l] ? COUNT_W'(QUEUE_DEPTH) : COUNT_W'(total - 1);
      end else begin
        queue_d[l]  = merged[QUEUE_DEPTH-1:0];
        overflow[l] = total > QUEUE_DEPTH;
        count_d[l]  = overflow[l] ? COUNT_W'(QUEUE_DEPTH) : COUNT_W'(total);
      end
    end
  end

  vp_clock_gate #(
      .FLOPS($bits(queue_q) + $bits(count_q))
  ) u_queue_gate (
      .clk_i    (clk_i),
      .en_i     (|leg_push || |due || |(leg_force & pending)),
      .test_en_i(test_en_i),
      .clk_o    (queue_clk)
  );

  always_ff @(posedge queue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Edge data, read only below the count
  always_ff @(posedge queue_clk) begin
    queue_q <= queue_d;
  end

  // ===========================================================================
  // Interlock
  // ===========================================================================

  logic [NLEG-1:0] send_on;
  logic [NLEG-1:0] drop;

  for (genvar l = 0; l < NLEG; l++) begin : g_send
    assign send_on[l] = due[l] && queue_q[l][0].level && !leg_off[l];
  end

  // An on-edge is dropped while the complement is on or turning on
  for (genvar i = 0; i < NPH; i++) begin : g_interlock
    assign drop[2*i]   = send_on[2*i] && (gate_level_o[2*i+1] || send_on[2*i+1]);
    assign drop[2*i+1] = send_on[2*i+1] && (gate_level_o[2*i] || send_on[2*i]);
  end

  // ===========================================================================
  // Cell outputs
  // ===========================================================================

  logic [NLEG-1:0]             strobe_d;
  logic [NLEG-1:0]             level_d;
  logic [NLEG-1:0][FINE_W-1:0] fine_d;
  logic [NLEG-1:0][FINE_W-1:0] fine_q;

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
        level_d[l]  = gate_level_o[l];
        fine_d[l]   = '0;
      end
    end
  end

  // Reset values switch every cell off at each edge in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_strobe_o <= '1;
      gate_level_o  <= '0;
      fine_q        <= '0;
    end else begin
      gate_strobe_o <= strobe_d;
      gate_level_o  <= level_d;
      fine_q        <= fine_d;
    end
  end

  assign gate_fine_o = fine_q;

  always_comb begin
    events_o = '0;
    events_o[EV_ILOCK] = |drop;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar i = 0; i < NPH; i++) begin : g_phase_checks
    `VP_ASSERT(a_legs_never_both_on, !(gate_level_o[2*i] && gate_level_o[2*i+1]), clk_i, rst_ni)
  end

  for (genvar l = 0; l < NLEG; l++) begin : g_leg_checks
    `VP_ASSERT(a_no_overflow, !overflow[l], clk_i, rst_ni)
    `VP_ASSERT(a_edge_on_time, (due[l] && !leg_off[l]) |-> (g_head[l].gap == '0), clk_i, rst_ni)
    `VP_ASSERT(a_count_in_range, int'(count_q[l]) <= QUEUE_DEPTH, clk_i, rst_ni)
    `VP_ASSERT(a_queue_ordered_0,
               (count_q[l] >= COUNT_W'(2)) |-> !time_le(queue_q[l][1].t, queue_q[l][0].t), clk_i,
               rst_ni)
    `VP_ASSERT(a_queue_ordered_1,
               (count_q[l] >= COUNT_W'(3)) |-> !time_le(queue_q[l][2].t, queue_q[l][1].t), clk_i,
               rst_ni)
    `VP_ASSERT(a_level_changes_on_strobe, !gate_strobe_o[l] |-> $stable(gate_level_o[l]), clk_i,
               rst_ni)
  end

  `VP_ASSERT(a_due_counter, due_cycle_q == coarse_i + COARSE_W'(EDGE_LEAD), clk_i, rst_ni)
  `VP_ASSERT(a_push_one_phase, $onehot0(push_i), clk_i, rst_ni)
  `VP_ASSERT(a_push_count_high, (push_i != '0) |-> int'(push_high_count_i) <= HIGH_PUSH, clk_i,
             rst_ni)
  `VP_ASSERT_KNOWN(a_strobe_known, gate_strobe_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_level_known, gate_level_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_fine_known, gate_fine_o, clk_i, rst_ni)

endmodule
