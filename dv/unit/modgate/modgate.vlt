// =============================================================================
// modgate.vlt : checker state the testbench reads and writes
// =============================================================================

`verilator_config

public_flat_rw -module "vp_dead_time_check" -var "high_off_q"
public_flat_rw -module "vp_dead_time_check" -var "low_off_q"
public_flat_rd -module "vp_dead_time_check" -var "high_off_ok_q"
public_flat_rd -module "vp_dead_time_check" -var "low_off_ok_q"
no_inline -module "vp_dead_time_check"
