// =============================================================================
// vp_planner_fv.sv : formal harness of the planner
// =============================================================================

// The planner is read with its real clock gates, so this harness runs with
// multiclock on and holds no reference to the unit's internals.
module vp_planner_fv
  import vp_pkg::*;
(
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

  logic clk;
  logic rst_n;

  vp_fv_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Inputs change only at rising edges, as the time base and window drive them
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

  logic              off_valid;
  pint_t   [NPH-1:0] off;
  logic    [NPH-1:0] active;
  nact_t             n;
  logic              cmd_pending;
  cmd_t              cmd;
  events_t           events;

  vp_planner u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_en_i    (1'b0),
      .phase_base_i (phase_base_q),
      .state_i      (state_q),
      .locked_i     (locked_q),
      .rec_valid_i  (rec_valid_q),
      .rec_i        (rec_q),
      .boundary_i   (boundary_q),
      .seq_i        (seq_q),
      .rpt_valid_i  (rpt_valid_q),
      .rpt_i        (rpt_q),
      .off_valid_o  (off_valid),
      .off_o        (off),
      .active_o     (active),
      .n_o          (n),
      .cmd_pending_o(cmd_pending),
      .cmd_o        (cmd),
      .events_o     (events)
  );

  vp_planner_props u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .state_i    (state_q),
      .locked_i   (locked_q),
      .rec_valid_i(rec_valid_q),
      .rec_i      (rec_q),
      .rpt_valid_i(rpt_valid_q),
      .rpt_i      (rpt_q),
      .off_valid_i(off_valid),
      .off_i      (off),
      .active_i   (active)
  );

endmodule
