// =============================================================================
// vp_modgate_tb.sv : output path harness, carrier to gate ports
// =============================================================================

module vp_modgate_tb
  import vp_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    test_en_i,
    input coarse_t coarse_i,

    // Reference record
    input logic         rec_valid_i,
    input logic  [31:0] rec_z_cur_i,
    input logic  [31:0] rec_z_next_i,
    input pint_t        rec_p_int_i,
    input logic  [ 7:0] rec_pidx_i,
    input logic         rec_boundary_i,
    input logic         rec_next_boundary_i,
    input logic  [ 7:0] rec_seq_i,

    // Offsets of the next period, one 32-bit word per phase
    input logic         off_valid_i,
    input logic [255:0] off_i,
    input logic [  7:0] active_i,

    // Configuration
    input logic        gate_en_i,
    input logic [ 7:0] mode_i,
    input logic [15:0] dt_h_i,
    input logic [15:0] dt_l_i,
    input logic [15:0] min_pulse_i,
    input logic [ 2:0] state_i,
    input logic        locked_i,
    input logic [ 7:0] fault_clr_i,

    // Duty stream and faults
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [23:0] s_axis_tdata_i,
    input  logic [ 7:0] fault_i,

    // Delay-line cells
    output logic [ 15:0] gate_strobe_o,
    output logic [127:0] gate_fine_o,
    output logic [ 15:0] gate_level_o,

    // Status
    output logic [     7:0] running_o,
    output logic [     7:0] fault_in_o,
    output logic [     7:0] fault_latch_o,
    output logic [EV_W-1:0] events_o,

    // Build parameters
    output logic [7:0] fine_w_o,
    output logic [7:0] nph_o
);

  // ===========================================================================
  // Inputs in package types
  // ===========================================================================

  ref_rec_t           rec;
  pint_t    [NPH-1:0] off;
  cfg_t               cfg;

  always_comb begin
    rec.z_cur         = rec_z_cur_i;
    rec.z_next        = rec_z_next_i;
    rec.p_int         = rec_p_int_i;
    rec.pidx          = rec_pidx_i;
    rec.boundary      = rec_boundary_i;
    rec.next_boundary = rec_next_boundary_i;
    rec.seq           = rec_seq_i;
    for (int i = 0; i < int'(NPH); i++) begin
      off[i] = off_i[32*i+:PERIOD_INT_W];
    end
  end

  // Fields the output path does not read hold their reset values
  always_comb begin
    cfg                = '0;
    cfg.en             = 1'b1;
    cfg.gate_en        = gate_en_i;
    cfg.p_nom          = period_t'((480 << FINE_W) << PERIOD_FRAC_W);
    cfg.frame_m        = 8'd16;
    cfg.win            = 20'(16 << FINE_W);
    cfg.win_grow       = 20'(1 << FINE_W);
    cfg.guard          = 16'd96;
    cfg.holdover_limit = 8'd32;
    cfg.lock_thresh    = 16'(1 << (FINE_W - 1));
    cfg.lock_count     = 4'd4;
    cfg.i_max          = 31'h2000_0000;
    cfg.mode           = mode_i;
    cfg.dt_h           = dt_h_i;
    cfg.dt_l           = dt_l_i;
    cfg.min_pulse      = min_pulse_i;
    cfg.cal_log2       = 3'd3;
    cfg.cal_retry      = 4'd8;
    cfg.cal_timeout    = 16'd2048;
  end

  // ===========================================================================
  // Output path
  // ===========================================================================

  logic    [        NPH-1:0] commit;
  logic    [        NPH-1:0] valley;
  logic    [        NPH-1:0] skip;
  logic    [        NPH-1:0] per_valid;
  time_t   [        NPH-1:0] per_valley;
  time_t   [        NPH-1:0] per_next;
  pint_t   [        NPH-1:0] per_len;
  logic    [        NPH-1:0] per_active;
  logic    [        NPH-1:0] force_off;
  logic    [        NPH-1:0] push;
  logic    [            1:0] push_high_count;
  edge_t   [            1:0] push_high;
  logic    [            1:0] push_low_count;
  edge_t   [            2:0] push_low;
  logic    [        NPH-1:0] hold;
  logic    [        NPH-1:0] running;
  logic    [        NPH-1:0] fault_in;
  logic    [        NPH-1:0] fault_latch;
  events_t                   modulator_events;
  events_t                   gate_events;
  events_t                   protect_events;

  logic    [       NLEG-1:0] strobe;
  logic    [NLEG*FINE_W-1:0] fine;
  logic    [       NLEG-1:0] level;

  vp_carrier u_carrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .coarse_i    (coarse_i),
      .rec_valid_i (rec_valid_i),
      .rec_i       (rec),
      .off_valid_i (off_valid_i),
      .off_i       (off),
      .active_i    (active_i[NPH-1:0]),
      .commit_o    (commit),
      .valley_o    (valley),
      .skip_o      (skip),
      .per_valid_o (per_valid),
      .per_valley_o(per_valley),
      .per_next_o  (per_next),
      .per_len_o   (per_len),
      .per_active_o(per_active)
  );

  vp_modulator u_modulator (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .cfg_i            (cfg),
      .coarse_i         (coarse_i),
      .commit_i         (commit),
      .valley_i         (valley),
      .skip_i           (skip),
      .per_valid_i      (per_valid),
      .per_valley_i     (per_valley),
      .per_next_i       (per_next),
      .per_len_i        (per_len),
      .per_active_i     (per_active),
      .force_i          (force_off),
      .push_o           (push),
      .push_high_count_o(push_high_count),
      .push_high_o      (push_high),
      .push_low_count_o (push_low_count),
      .push_low_o       (push_low),
      .hold_o           (hold),
      .running_o        (running),
      .events_o         (modulator_events)
  );

  vp_gate_out u_gate_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .coarse_i         (coarse_i),
      .push_i           (push),
      .push_high_count_i(push_high_count),
      .push_high_i      (push_high),
      .push_low_count_i (push_low_count),
      .push_low_i       (push_low),
      .force_i          (force_off),
      .hold_i           (hold),
      .gate_strobe_o    (strobe),
      .gate_fine_o      (fine),
      .gate_level_o     (level),
      .events_o         (gate_events)
  );

  vp_protect u_protect (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_en_i    (test_en_i),
      .fault_i      (fault_i[NPH-1:0]),
      .fault_clr_i  (fault_clr_i[NPH-1:0]),
      .gate_en_i    (gate_en_i),
      .state_i      (sync_state_e'(state_i)),
      .locked_i     (locked_i),
      .force_o      (force_off),
      .fault_in_o   (fault_in),
      .fault_latch_o(fault_latch),
      .events_o     (protect_events)
  );

  // ===========================================================================
  // Flat outputs, unused legs and phases zero
  // ===========================================================================

  always_comb begin
    gate_strobe_o = '0;
    gate_fine_o   = '0;
    gate_level_o  = '0;
    running_o     = '0;
    fault_in_o    = '0;
    fault_latch_o = '0;
    for (int l = 0; l < int'(NLEG); l++) begin
      gate_strobe_o[l]    = strobe[l];
      gate_level_o[l]     = level[l];
      gate_fine_o[8*l+:8] = 8'(fine[l*FINE_W+:FINE_W]);
    end
    for (int i = 0; i < int'(NPH); i++) begin
      running_o[i]     = running[i];
      fault_in_o[i]    = fault_in[i];
      fault_latch_o[i] = fault_latch[i];
    end
  end

  assign events_o = modulator_events | gate_events | protect_events;

  // Build parameters
  assign fine_w_o = 8'(FINE_W);
  assign nph_o    = 8'(NPH);

endmodule
