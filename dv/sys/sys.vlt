// =============================================================================
// sys.vlt : top ports the harness reads through VPI
// =============================================================================
`verilator_config
public_flat_rd -module "vp_top" -var "up_tdc_code_i"
public_flat_rd -module "vp_top" -var "gate_strobe_o"
