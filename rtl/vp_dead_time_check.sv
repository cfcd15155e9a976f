// =============================================================================
// vp_dead_time_check.sv : dead-time checker of the pushed edges
// =============================================================================

`include "vp_assert.svh"

module vp_dead_time_check
  import vp_pkg::*;
#(
    parameter int unsigned HIGH_EDGES = 2,
    parameter int unsigned LOW_EDGES  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Time base
    input coarse_t coarse_i,

    // Edges of one phase, pushed to the gate outputs
    input logic                   push_i,
    input logic  [       NPH-1:0] phase_i,
    input logic  [           1:0] high_count_i,
    input edge_t [HIGH_EDGES-1:0] high_i,
    input logic  [           1:0] low_count_i,
    input edge_t [ LOW_EDGES-1:0] low_i,

    // Phase state
    input logic [NPH-1:0]           kill_i,
    input logic [NPH-1:0][DT_W-1:0] dt_h_i,
    input logic [NPH-1:0][DT_W-1:0] dt_l_i
);

`ifndef VP_NO_SVA
  // ===========================================================================
  // Last off-edge pushed per leg
  // ===========================================================================

  time_t [NPH-1:0] high_off_q;
  time_t [NPH-1:0] low_off_q;
  logic  [NPH-1:0] high_off_ok_q;
  logic  [NPH-1:0] low_off_ok_q;
  logic            dead_time_ok;

  // ===========================================================================
  // Check of the pushed on-edges
  // ===========================================================================

  // Every on-edge pushed is at least the programmed dead time after the
  // latest off-edge of the complementary leg, pushed now or earlier
  always_comb begin
    time_t            high_off;
    time_t            low_off;
    logic             high_off_ok;
    logic             low_off_ok;
    logic  [DT_W-1:0] dt_h;
    logic  [DT_W-1:0] dt_l;
    high_off     = '0;
    low_off      = '0;
    high_off_ok  = 1'b0;
    low_off_ok   = 1'b0;
    dt_h         = '0;
    dt_l         = '0;
    dead_time_ok = 1'b1;
    for (int i = 0; i < NPH; i++) begin
      if (phase_i[i]) begin
        high_off    = high_off_q[i];
        low_off     = low_off_q[i];
        high_off_ok = high_off_ok_q[i];
        low_off_ok  = low_off_ok_q[i];
        dt_h        = dt_h_i[i];
        dt_l        = dt_l_i[i];
      end
    end
    for (int k = 0; k < HIGH_EDGES; k++) begin
      if ((k < int'(high_count_i)) && high_i[k].level) begin
        for (int j = 0; j < LOW_EDGES; j++) begin
          if ((j < int'(low_count_i)) && !low_i[j].level && time_le(low_i[j].t, high_i[k].t)) begin
            low_off    = low_i[j].t;
            low_off_ok = 1'b1;
          end
        end
        if (low_off_ok && !time_le(low_off + TIME_W'(dt_h), high_i[k].t)) begin
          dead_time_ok = 1'b0;
        end
      end
    end
    for (int k = 0; k < LOW_EDGES; k++) begin
      if ((k < int'(low_count_i)) && low_i[k].level) begin
        for (int j = 0; j < HIGH_EDGES; j++) begin
          if ((j < int'(high_count_i)) && !high_i[j].level && time_le(
                  high_i[j].t, low_i[k].t
              )) begin
            high_off    = high_i[j].t;
            high_off_ok = 1'b1;
          end
        end
        if (high_off_ok && !time_le(high_off + TIME_W'(dt_l), low_i[k].t)) begin
          dead_time_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Stale off-edges
  // ===========================================================================

  // An off-edge 2^30 fine steps or more from the current time, either way,
  // is stale. Its flag lapses long before the modular compare could wrap,
  // which a phase left inactive for over 2^31 fine steps would otherwise reach.
  time_t           now;
  logic  [NPH-1:0] high_stale;
  logic  [NPH-1:0] low_stale;

  assign now = {coarse_i, FINE_W'(0)};

  for (genvar i = 0; i < NPH; i++) begin : g_age
    time_t high_age;
    time_t low_age;

    assign high_age = now - high_off_q[i];
    assign low_age = now - low_off_q[i];
    assign high_stale[i] = high_age[TIME_W-1] != high_age[TIME_W-2];
    assign low_stale[i] = low_age[TIME_W-1] != low_age[TIME_W-2];
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_off_ok_q <= '0;
      low_off_ok_q  <= '0;
    end else begin
      for (int i = 0; i < NPH; i++) begin
        if (high_stale[i]) begin
          high_off_ok_q[i] <= 1'b0;
        end
        if (low_stale[i]) begin
          low_off_ok_q[i] <= 1'b0;
        end
        if (push_i && phase_i[i]) begin
          for (int k = 0; k < HIGH_EDGES; k++) begin
            if ((k < int'(high_count_i)) && !high_i[k].level) begin
              high_off_q[i]    <= high_i[k].t;
              high_off_ok_q[i] <= 1'b1;
            end
          end
          for (int k = 0; k < LOW_EDGES; k++) begin
            if ((k < int'(low_count_i)) && !low_i[k].level) begin
              low_off_q[i]    <= low_i[k].t;
              low_off_ok_q[i] <= 1'b1;
            end
          end
        end
        if (kill_i[i]) begin
          high_off_ok_q[i] <= 1'b0;
          low_off_ok_q[i]  <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(a_dead_time, push_i |-> dead_time_ok, clk_i, rst_ni)
`endif

endmodule
