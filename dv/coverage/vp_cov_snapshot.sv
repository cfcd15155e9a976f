// =============================================================================
// vp_cov_snapshot.sv : writes coverage data at a fixed cycle interval
// =============================================================================

// The system testbench deletes its models without calling final(), so the
// data is written every SNAPSHOT_CYCLES cycles and the last partial interval
// is lost.
module vp_cov_snapshot #(
    parameter int unsigned SNAPSHOT_CYCLES = 1 << 16
) (
    input logic clk_i
);

  import "DPI-C" function void vp_coverage_write();

  localparam int unsigned COUNT_W = $clog2(SNAPSHOT_CYCLES);

  logic [COUNT_W-1:0] count_q = '0;

  always_ff @(posedge clk_i) begin
    count_q <= count_q + 1'b1;
    if (count_q == COUNT_W'(SNAPSHOT_CYCLES - 1)) begin
      vp_coverage_write();
    end
  end

  final vp_coverage_write();

endmodule
