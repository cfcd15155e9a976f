// =============================================================================
// vp_link_rx_tb.sv : flat-port harness around the link receiver
// =============================================================================

module vp_link_rx_tb
  import vp_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           test_en_i,
    input  logic           rx_en_i,
    input  logic           line_i,
    input  logic           tdc_valid_i,
    input  fine_t          tdc_code_i,
    input  coarse_t        coarse_i,
    output logic           edge_o,
    output logic           busy_o,
    output logic           done_o,
    output logic    [ 1:0] ftype_o,
    output logic           corr_valid_o,
    output logic           cal_follows_o,
    output logic    [ 7:0] seq_o,
    output logic    [ 5:0] n_active_o,
    output logic    [15:0] cmd_o,
    output logic    [23:0] corr_o,
    output logic    [31:0] ts_o,
    output logic           ts_ok_o,
    output logic           code_ok_o,
    output logic           crc_ok_o,
    output logic    [ 7:0] fine_w_o,
    output logic    [ 7:0] nph_o
);

  rx_result_t result;

  vp_link_rx u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .rx_en_i    (rx_en_i),
      .line_i     (line_i),
      .tdc_valid_i(tdc_valid_i),
      .tdc_code_i (tdc_code_i),
      .coarse_i   (coarse_i),
      .edge_o     (edge_o),
      .busy_o     (busy_o),
      .done_o     (done_o),
      .result_o   (result)
  );

  // Report fields
  assign ftype_o       = result.frame.ftype;
  assign corr_valid_o  = result.frame.corr_valid;
  assign cal_follows_o = result.frame.cal_follows;
  assign seq_o         = result.frame.seq;
  assign n_active_o    = result.frame.n_active;
  assign cmd_o         = result.frame.cmd;
  assign corr_o        = result.frame.corr;
  assign ts_o          = result.ts;
  assign ts_ok_o       = result.ts_ok;
  assign code_ok_o     = result.code_ok;
  assign crc_ok_o      = result.crc_ok;

  // Build parameters
  assign fine_w_o      = 8'(FINE_W);
  assign nph_o         = 8'(NPH);

endmodule
