// =============================================================================
// lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The package holds the constants of every unit, and a unit linted alone uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*vp_pkg.sv"

// The assertion macros disable on rst_ni, which reads as a synchronous use of
// the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
