// =============================================================================
// vp_timebase_tb.sv : flat-port harness around the time base
// =============================================================================

module vp_timebase_tb
  import vp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 7:0] frame_m_i,
    input logic [63:0] p_stage_i,
    input logic        step_i,
    input logic [31:0] step_val_i,

    output logic [31:0] coarse_o,
    output logic        rec_valid_o,
    output logic [31:0] rec_z_cur_o,
    output logic [31:0] rec_z_next_o,
    output logic [31:0] rec_p_int_o,
    output logic [ 7:0] rec_pidx_o,
    output logic        rec_boundary_o,
    output logic [ 7:0] rec_seq_o,
    output logic        valley_o,
    output logic        catchup_o,

    // Build parameters
    output logic [7:0] fine_w_o
);

  coarse_t        coarse;
  ref_rec_t       rec;
  time_t          zf_last;
  seq_t           seq;
  logic     [7:0] pidx;
  logic           boundary;

  vp_timebase u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (1'b0),
      .frame_m_i  (frame_m_i),
      .p_stage_i  (period_t'(p_stage_i)),
      .step_i     (step_i),
      .step_val_i (stime_t'(step_val_i)),
      .seq_load_i (1'b0),
      .seq_val_i  ('0),
      .seq_ref_i  ('0),
      .coarse_o   (coarse),
      .rec_valid_o(rec_valid_o),
      .rec_o      (rec),
      .valley_o   (valley_o),
      .committed_o(),
      .boundary_o (boundary),
      .zf_last_o  (zf_last),
      .seq_o      (seq),
      .pidx_o     (pidx),
      .catchup_o  (catchup_o)
  );

  assign coarse_o       = 32'(coarse);
  assign rec_z_cur_o    = 32'(rec.z_cur);
  assign rec_z_next_o   = 32'(rec.z_next);
  assign rec_p_int_o    = 32'(rec.p_int);
  assign rec_pidx_o     = rec.pidx;
  assign rec_boundary_o = rec.boundary;
  assign rec_seq_o      = 8'(rec.seq);
  assign fine_w_o       = 8'(FINE_W);

endmodule
