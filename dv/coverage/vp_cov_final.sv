// =============================================================================
// vp_cov_final.sv : writes coverage data when final blocks run
// =============================================================================

// Bound into the top of a coverage build whose testbench calls final()
module vp_cov_final;

  import "DPI-C" function void vp_coverage_write();

  final vp_coverage_write();

endmodule
