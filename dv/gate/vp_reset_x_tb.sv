// =============================================================================
// vp_reset_x_tb.sv : netlist leaves reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module vp_reset_x_tb #(
    parameter int unsigned NPH    = 4,
    parameter int unsigned FINE_W = 5
);

  localparam int unsigned NLEG = 2 * NPH;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 64;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   tready;
  logic                   up_rx_en;
  logic                   up_tx;
  logic                   dn_tx;
  logic                   dn_rx_en;
  logic [       NLEG-1:0] gate_strobe;
  logic [NLEG*FINE_W-1:0] gate_fine;
  logic [       NLEG-1:0] gate_level;

  // Every input but the clock and reset held idle and known
  vp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .paddr_i        (12'h000),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .pwdata_i       (32'h0),
      .pstrb_i        (4'h0),
      .pprot_i        (3'h0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (24'h0),
      .up_rx_i        (1'b0),
      .up_rx_en_o     (up_rx_en),
      .up_tdc_valid_i (1'b0),
      .up_tdc_code_i  ('0),
      .up_tx_o        (up_tx),
      .dn_tx_o        (dn_tx),
      .dn_rx_i        (1'b0),
      .dn_rx_en_o     (dn_rx_en),
      .dn_tdc_valid_i (1'b0),
      .dn_tdc_code_i  ('0),
      .gate_strobe_o  (gate_strobe),
      .gate_fine_o    (gate_fine),
      .gate_level_o   (gate_level),
      .fault_i        ('0)
  );

  // ---------------------------------------------------------------------------
  // Clock, 480 MHz
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #1.0415 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;

  // Control outputs, one name and value each
  function automatic void check_known(input string phase, input int unsigned cycle);
    if ($isunknown(gate_strobe))
      report(phase, cycle, "gate_strobe_o", $sformatf("%b", gate_strobe));
    if ($isunknown(gate_level)) report(phase, cycle, "gate_level_o", $sformatf("%b", gate_level));
    if ($isunknown(up_rx_en)) report(phase, cycle, "up_rx_en_o", $sformatf("%b", up_rx_en));
    if ($isunknown(dn_rx_en)) report(phase, cycle, "dn_rx_en_o", $sformatf("%b", dn_rx_en));
    if ($isunknown(tready)) report(phase, cycle, "s_axis_tready_o", $sformatf("%b", tready));
    if ($isunknown(pready)) report(phase, cycle, "pready_o", $sformatf("%b", pready));
    if ($isunknown(irq)) report(phase, cycle, "irq_o", $sformatf("%b", irq));
    if ($isunknown(pslverr)) report(phase, cycle, "pslverr_o", $sformatf("%b", pslverr));
    if ($isunknown(up_tx)) report(phase, cycle, "up_tx_o", $sformatf("%b", up_tx));
    if ($isunknown(dn_tx)) report(phase, cycle, "dn_tx_o", $sformatf("%b", dn_tx));
  endfunction

  function automatic void report(input string phase, input int unsigned cycle, input string name,
                                 input string value);
    if (errors < 20) $display("%s cycle %0d: %s = %s", phase, cycle, name, value);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // Reset is asserted at time zero, while every register is still unknown.
  // Outputs are checked from the second edge of reset on, so that the reset
  // has reached every flop.
  initial begin
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 2; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("reset", cycle);
    end

    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("run", cycle);
    end

    if (errors != 0) begin
      $error("%0d unknown control outputs", errors);
    end else begin
      $display("reset from unknown: every control output known over %0d cycles",
               RESET_CYCLES - 2 + RUN_CYCLES);
    end
    $finish;
  end

endmodule
