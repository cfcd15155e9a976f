// =============================================================================
// vp_respread_fv.sv : formal harness of the planner's target unit
// =============================================================================

// The target unit is read with its real clock gate, so this harness runs
// with multiclock on. The reciprocals come from the planner's own table.
module vp_respread_fv
  import vp_pkg::*;
#(
    parameter int unsigned RECIP_W = 31,
    parameter int unsigned G_W = 6,
    parameter int unsigned WAIT_W = 12,
    parameter int unsigned N_FIXED = 0
) (
    input logic                        start_i,
    input pint_t                       start_period_i,
    input pint_t                       period_i,
    input nact_t                       n_next_i,
    input logic  [    NPH-1:0][G_W-1:0] g_index_i,
    input nact_t                       plan_n_i,
    input pint_t [    NPH-1:0]          off_i,
    input logic  [ WAIT_W-1:0]          wait_i
);

  logic clk;
  logic rst_n;

  vp_fv_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Inputs change only at rising edges
  logic                        start_q;
  pint_t                       start_period_q;
  pint_t                       period_q;
  nact_t                       n_next_q;
  logic  [    NPH-1:0][G_W-1:0] g_index_q;
  nact_t                       plan_n_q;
  pint_t [    NPH-1:0]          off_q;
  logic  [ WAIT_W-1:0]          wait_q;

  always_ff @(posedge clk) begin
    start_q        <= start_i;
    start_period_q <= start_period_i;
    period_q       <= period_i;
    n_next_q       <= n_next_i;
    g_index_q      <= g_index_i;
    plan_n_q       <= plan_n_i;
    off_q          <= off_i;
    wait_q         <= wait_i;
  end

  logic [RECIP_W-1:0] recip_next;
  logic [RECIP_W-1:0] recip_plan;

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_next (
      .n_i    (n_next_q),
      .recip_o(recip_next)
  );

  vp_recip_rom #(
      .RECIP_W(RECIP_W)
  ) u_recip_plan (
      .n_i    (plan_n_q),
      .recip_o(recip_plan)
  );

  logic                     done;
  pint_t [     NPH-1:0]     target;
  pint_t [     NPH-1:0]     slewed;
  logic  [     NPH-1:0]     landed;
  logic  [  WAIT_W-1:0]     delay;

  vp_planner_target #(
      .RECIP_W(RECIP_W),
      .G_W    (G_W),
      .WAIT_W (WAIT_W)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .test_en_i     (1'b0),
      .start_i       (start_q),
      .start_period_i(start_period_q),
      .period_i      (period_q),
      .n_next_i      (n_next_q),
      .recip_next_i  (recip_next),
      .g_index_i     (g_index_q),
      .plan_n_i      (plan_n_q),
      .recip_plan_i  (recip_plan),
      .off_i         (off_q),
      .wait_i        (wait_q),
      .done_o        (done),
      .target_o      (target),
      .slewed_o      (slewed),
      .landed_o      (landed),
      .delay_o       (delay)
  );

  vp_respread_props #(
      .G_W    (G_W),
      .WAIT_W (WAIT_W),
      .N_FIXED(N_FIXED)
  ) u_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start_q),
      .start_period_i(start_period_q),
      .period_i      (period_q),
      .n_next_i      (n_next_q),
      .g_index_i     (g_index_q),
      .plan_n_i      (plan_n_q),
      .off_i         (off_q),
      .wait_i        (wait_q),
      .done_i        (done),
      .target_i      (target),
      .slewed_i      (slewed),
      .landed_i      (landed)
  );

  // The start delay of added phases is checked by the planner's unit test
  logic unused_delay;

  assign unused_delay = ^delay;

endmodule
