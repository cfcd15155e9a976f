+incdir+.
vp_pkg.sv
vp_clock_gate.sv
vp_sync_rx.sv
vp_sync_lock.sv
vp_sync_span.sv
vp_sync_acq.sv
vp_sync_state.sv
vp_sync_window.sv
