// =============================================================================
// vp_planner_tb.sv : flat-port harness around the planner
// =============================================================================

module vp_planner_tb
  import vp_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       test_en_i,
    input logic [4:0] phase_base_i,
    input logic [2:0] state_i,
    input logic       locked_i,

    // Reference record
    input logic         rec_valid_i,
    input logic  [31:0] rec_z_cur_i,
    input logic  [31:0] rec_z_next_i,
    input pint_t        rec_p_int_i,
    input logic  [ 7:0] rec_pidx_i,
    input logic         rec_boundary_i,
    input logic         rec_next_boundary_i,
    input logic  [ 7:0] rec_seq_i,
    input logic         boundary_i,
    input logic  [ 7:0] seq_i,

    // Accepted frame
    input logic        rpt_valid_i,
    input logic        rpt_acquire_i,
    input logic        rpt_seq_jump_i,
    input logic [ 7:0] rpt_win_seq_i,
    input logic [ 5:0] rpt_n_active_i,
    input logic [15:0] rpt_cmd_i,

    // Outputs, one 32-bit word per phase
    output logic         off_valid_o,
    output logic [255:0] off_o,
    output logic [  7:0] active_o,
    output logic [  5:0] n_o,
    output logic         cmd_pending_o,
    output logic [ 15:0] cmd_o,
    output logic [ 17:0] events_o,

    // Build parameters
    output logic [7:0] fine_w_o,
    output logic [7:0] nph_o
);

  ref_rec_t             rec;
  frame_rpt_t           rpt;
  pint_t      [NPH-1:0] off;
  logic       [NPH-1:0] active;
  cmd_t                 cmd;
  events_t              events;

  always_comb begin
    rec.z_cur         = rec_z_cur_i;
    rec.z_next        = rec_z_next_i;
    rec.p_int         = rec_p_int_i;
    rec.pidx          = rec_pidx_i;
    rec.boundary      = rec_boundary_i;
    rec.next_boundary = rec_next_boundary_i;
    rec.seq           = rec_seq_i;
  end

  always_comb begin
    rpt.acquire  = rpt_acquire_i;
    rpt.seq_jump = rpt_seq_jump_i;
    rpt.win_seq  = rpt_win_seq_i;
    rpt.n_active = rpt_n_active_i;
    rpt.cmd      = cmd_t'(rpt_cmd_i);
  end

  vp_planner u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .phase_base_i (phase_base_i),
      .state_i      (sync_state_e'(state_i)),
      .locked_i     (locked_i),
      .rec_valid_i  (rec_valid_i),
      .rec_i        (rec),
      .boundary_i   (boundary_i),
      .seq_i        (seq_i),
      .rpt_valid_i  (rpt_valid_i),
      .rpt_i        (rpt),
      .off_valid_o  (off_valid_o),
      .off_o        (off),
      .active_o     (active),
      .n_o          (n_o),
      .cmd_pending_o(cmd_pending_o),
      .cmd_o        (cmd),
      .events_o     (events)
  );

  // Per-phase words, unused phases zero
  always_comb begin
    off_o    = '0;
    active_o = '0;
    for (int i = 0; i < int'(NPH); i++) begin
      off_o[32*i+:32] = 32'(off[i]);
      active_o[i]     = active[i];
    end
  end

  assign cmd_o    = 16'(cmd);
  assign events_o = events;

  // Build parameters
  assign fine_w_o = 8'(FINE_W);
  assign nph_o    = 8'(NPH);

endmodule
