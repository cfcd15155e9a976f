+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_mult18.sv
vp_frame_recip_rom.sv
vp_fit_gain_rom.sv
vp_servo.sv
