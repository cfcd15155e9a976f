// =============================================================================
// vp_coverage.cpp : DPI call that writes the coverage data file
// =============================================================================
#include "verilated.h"
#include "verilated_cov.h"

// Written to the context's coverage file name (coverage.dat in the run folder)
extern "C" void vp_coverage_write() { Verilated::threadContextp()->coveragep()->write(); }
