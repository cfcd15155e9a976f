+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_crc16.sv
vp_link_tx.sv
vp_forwarder.sv
