// =============================================================================
// vp_regs_fv.sv : formal harness of the register file
// =============================================================================

// The register file is read with its real clock gate, so this harness runs
// with multiclock on and holds no reference to the unit's internals.
module vp_regs_fv
  import vp_pkg::*;
(
    input logic     [11:0] paddr_i,
    input logic            psel_i,
    input logic            penable_i,
    input logic            pwrite_i,
    input logic     [31:0] pwdata_i,
    input logic     [ 3:0] pstrb_i,
    input logic     [ 2:0] pprot_i,
    input status_t         status_i,
    input events_t         events_i,
    input logic            cap_valid_i,
    input capture_t        cap_i
);

  logic clk;
  logic rst_n;

  vp_fv_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Inputs change only at rising edges
  logic     [11:0] paddr_q;
  logic            psel_q;
  logic            penable_q;
  logic            pwrite_q;
  logic     [31:0] pwdata_q;
  logic     [ 3:0] pstrb_q;
  logic     [ 2:0] pprot_q;
  status_t         status_q;
  events_t         events_q;
  logic            cap_valid_q;
  capture_t        cap_q;

  always_ff @(posedge clk) begin
    paddr_q     <= paddr_i;
    psel_q      <= psel_i;
    penable_q   <= penable_i;
    pwrite_q    <= pwrite_i;
    pwdata_q    <= pwdata_i;
    pstrb_q     <= pstrb_i;
    pprot_q     <= pprot_i;
    status_q    <= status_i;
    events_q    <= events_i;
    cap_valid_q <= cap_valid_i;
    cap_q       <= cap_i;
  end

  logic [   31:0] prdata;
  logic           pready;
  logic           pslverr;
  cfg_t           cfg;
  logic [NPH-1:0] fault_clr;
  logic           irq;

  vp_regs u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (1'b0),
      .paddr_i    (paddr_q),
      .psel_i     (psel_q),
      .penable_i  (penable_q),
      .pwrite_i   (pwrite_q),
      .pwdata_i   (pwdata_q),
      .pstrb_i    (pstrb_q),
      .pprot_i    (pprot_q),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .cfg_o      (cfg),
      .fault_clr_o(fault_clr),
      .status_i   (status_q),
      .events_i   (events_q),
      .cap_valid_i(cap_valid_q),
      .cap_i      (cap_q),
      .irq_o      (irq)
  );

  vp_regs_props u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .paddr_i    (paddr_q),
      .psel_i     (psel_q),
      .penable_i  (penable_q),
      .pwrite_i   (pwrite_q),
      .pwdata_i   (pwdata_q),
      .pstrb_i    (pstrb_q),
      .prdata_i   (prdata),
      .pready_i   (pready),
      .pslverr_i  (pslverr),
      .cfg_i      (cfg),
      .fault_clr_i(fault_clr)
  );

endmodule
