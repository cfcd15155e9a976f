+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_recip_rom.sv
vp_planner_target.sv
vp_planner.sv
