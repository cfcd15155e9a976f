+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_mult_duty.sv
vp_dead_time_check.sv
vp_mod_edges.sv
vp_modulator.sv
