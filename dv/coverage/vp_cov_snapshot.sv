// =============================================================================
// vp_cov_snapshot.sv : writes coverage data at a fixed cycle interval
// =============================================================================

// The data is also written every SNAPSHOT_CYCLES cycles, so a system test
// that exits without running the final blocks keeps all but its last interval.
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
