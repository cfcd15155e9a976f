// =============================================================================
// vp_gate_out_fv.sv : formal harness of the gate outputs
// =============================================================================

module vp_gate_out_fv
  import vp_pkg::*;
#(
    parameter int unsigned HORIZON = 1 << 15
) (
    input logic            clk_i,
    input logic  [NPH-1:0] push_i,
    input logic  [    1:0] push_high_count_i,
    input edge_t [    1:0] push_high_i,
    input logic  [    1:0] push_low_count_i,
    input edge_t [    2:0] push_low_i,
    input logic  [NPH-1:0] force_i,
    input logic  [NPH-1:0] hold_i
);

  logic clk;
  logic rst_n;

  assign clk = clk_i;

  vp_fv_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Coarse counter of the time base, 0 in the first cycle after reset. The
  // induction step starts from any count, so the wrap is covered there.
  coarse_t coarse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_q <= '0;
    end else begin
      coarse_q <= coarse_q + 1'b1;
    end
  end

  logic    [       NLEG-1:0] gate_strobe;
  logic    [NLEG*FINE_W-1:0] gate_fine;
  logic    [       NLEG-1:0] gate_level;
  events_t                   events;

  vp_gate_out u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .test_en_i        (1'b0),
      .coarse_i         (coarse_q),
      .push_i           (push_i),
      .push_high_count_i(push_high_count_i),
      .push_high_i      (push_high_i),
      .push_low_count_i (push_low_count_i),
      .push_low_i       (push_low_i),
      .force_i          (force_i),
      .hold_i           (hold_i),
      .gate_strobe_o    (gate_strobe),
      .gate_fine_o      (gate_fine),
      .gate_level_o     (gate_level),
      .events_o         (events)
  );

  vp_gate_out_props #(
      .HORIZON(HORIZON)
  ) u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .coarse_i         (coarse_q),
      .push_i           (push_i),
      .push_high_count_i(push_high_count_i),
      .push_high_i      (push_high_i),
      .push_low_count_i (push_low_count_i),
      .push_low_i       (push_low_i),
      .force_i          (force_i),
      .hold_i           (hold_i),
      .gate_strobe_i    (gate_strobe),
      .gate_fine_i      (gate_fine),
      .gate_level_i     (gate_level),
      .events_i         (events)
  );

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================

  // The unit's queues hold exactly the reference queues, in time order and
  // inside the horizon
  localparam int unsigned DEPTH = 3;

  logic lemma_ok;

  always_comb begin
    lemma_ok = 1'b1;
    for (int l = 0; l < NLEG; l++) begin
      coarse_t last_lead;

      last_lead = '0;
      if ((u_dut.count_q[l] != u_props.count_q[l]) || (int'(u_props.count_q[l]) > DEPTH)) begin
        lemma_ok = 1'b0;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (k < int'(u_props.count_q[l])) begin
          coarse_t lead;

          lead = u_props.queue_q[l][k].t[TIME_W-1:FINE_W] - coarse_q;
          if ((u_dut.queue_q[l][k] != u_props.queue_q[l][k]) || (lead < coarse_t'(2)) ||
              (lead > coarse_t'(HORIZON)) || ((k > 0) && (lead <= last_lead))) begin
            lemma_ok = 1'b0;
          end
          last_lead = lead;
        end
      end
    end
  end

  l_queues_match :
  assert property (@(posedge clk) !rst_n || lemma_ok);

  // State behind the clock gate holds while the gate is closed
  l_gate_holds :
  assert property (@(posedge clk) !rst_n || u_dut.u_queue_gate.en_i ||
      ((u_dut.queue_d == u_dut.queue_q) && (u_dut.count_d == u_dut.count_q)));

endmodule
