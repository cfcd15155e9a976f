// =============================================================================
// modgate.vlt : checker state the testbench writes
// =============================================================================

`verilator_config

public_flat_rw -module "vp_mod_edges" -var "check_high_off_q"
public_flat_rw -module "vp_mod_edges" -var "check_low_off_q"
