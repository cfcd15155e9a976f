// =============================================================================
// vp_fv_reset.sv : reset pulse at the start of every proof
// =============================================================================

// Reset is low over the first RESET_CYCLES rising edges and released just
// after the last of them, as the block's reset synchronizer does.
module vp_fv_reset #(
    parameter int unsigned RESET_CYCLES = 2
) (
    input  logic clk_i,
    output logic rst_no
);

  localparam int unsigned COUNT_W = $clog2(RESET_CYCLES + 1);

  logic [COUNT_W-1:0] count_q = '0;

  always_ff @(posedge clk_i) begin
    if (count_q != COUNT_W'(RESET_CYCLES)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign rst_no = (count_q == COUNT_W'(RESET_CYCLES));

endmodule
