+incdir+.
vp_pkg.sv
vp_sync.sv
vp_clock_gate.sv
vp_crc16.sv
vp_mult18.sv
vp_mult_duty.sv
vp_recip_rom.sv
vp_link_rx.sv
vp_link_tx.sv
vp_timebase.sv
vp_sync_rx.sv
vp_sync_lock.sv
vp_sync_span.sv
vp_sync_acq.sv
vp_sync_state.sv
vp_sync_window.sv
vp_frame_recip_rom.sv
vp_fit_gain_rom.sv
vp_servo.sv
vp_planner_target.sv
vp_planner.sv
vp_carrier.sv
vp_dead_time_check.sv
vp_mod_edges.sv
vp_modulator.sv
vp_gate_out.sv
vp_protect.sv
vp_regs.sv
vp_master_time.sv
vp_forwarder.sv
vp_hop_cal.sv
vp_top.sv
