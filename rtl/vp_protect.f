+incdir+.
vp_pkg.sv
vp_sync.sv
vp_clock_gate.sv
vp_protect.sv
