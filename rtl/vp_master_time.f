+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_master_time.sv
