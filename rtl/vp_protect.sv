// =============================================================================
// vp_protect.sv : fault latches and gate force-off
// =============================================================================

`include "vp_assert.svh"

module vp_protect
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Fault comparators, asynchronous
    input logic [NPH-1:0] fault_i,

    // Registers
    input logic [NPH-1:0] fault_clr_i,
    input logic           gate_en_i,

    // Sync state
    input sync_state_e state_i,
    input logic        locked_i,

    // Force-off per phase
    output logic [NPH-1:0] force_o,

    // Status and events
    output logic    [NPH-1:0] fault_in_o,
    output logic    [NPH-1:0] fault_latch_o,
    output events_t           events_o
);

  // ===========================================================================
  // Fault synchronizer
  // ===========================================================================

  logic [NPH-1:0] fault_sync;

  vp_sync #(
      .WIDTH(NPH)
  ) u_fault_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fault_i),
      .q_o   (fault_sync)
  );

  // ===========================================================================
  // Fault latches
  // ===========================================================================

  logic [NPH-1:0] latch_d;
  logic [NPH-1:0] latch_q;
  logic [NPH-1:0] input_rise;
  logic [NPH-1:0] input_q;
  logic           latch_clk;

  // A clear is ignored while the synchronized input is high
  assign latch_d    = fault_sync | (latch_q & ~fault_clr_i);
  assign input_rise = fault_sync & ~input_q;

  vp_clock_gate #(
      .FLOPS($bits(latch_q) + $bits(input_q))
  ) u_latch_gate (
      .clk_i    (clk_i),
      .en_i     (|(latch_d ^ latch_q) || |(fault_sync ^ input_q)),
      .test_en_i(test_en_i),
      .clk_o    (latch_clk)
  );

  always_ff @(posedge latch_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
      input_q <= '0;
    end else begin
      latch_q <= latch_d;
      input_q <= fault_sync;
    end
  end

  // ===========================================================================
  // Force-off
  // ===========================================================================

  logic run_allowed;

  // The synchronized input forces at once, one cycle ahead of its latch
  assign run_allowed = gate_en_i && locked_i && (state_i == ST_TRACK || state_i == ST_HOLDOVER);
  assign force_o = fault_sync | latch_q | {NPH{!run_allowed}};

  // ===========================================================================
  // Status and events
  // ===========================================================================

  assign fault_in_o = fault_sync;
  assign fault_latch_o = latch_q;

  // Every rise of the synchronized input raises FAULT, also while the latch
  // of that phase is still set from an earlier fault
  always_comb begin
    events_o = '0;
    events_o[EV_FAULT] = |input_rise;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `VP_ASSERT(a_input_sets_latch, (fault_sync & ~latch_d) == '0, clk_i, rst_ni)
  `VP_ASSERT(a_clear_needs_request, (latch_q & ~latch_d & ~fault_clr_i) == '0, clk_i, rst_ni)
  `VP_ASSERT(a_latch_forces, (latch_q & ~force_o) == '0, clk_i, rst_ni)
  `VP_ASSERT(a_off_state_forces, (state_i == ST_OFF || state_i == ST_LOS) |-> &force_o, clk_i,
             rst_ni)
  `VP_ASSERT_KNOWN(a_force_known, force_o, clk_i, rst_ni)
  `VP_ASSERT_KNOWN(a_latch_known, latch_q, clk_i, rst_ni)

endmodule
