// =============================================================================
// vp_config.svh : build configuration of Violet-PWM
// =============================================================================

`ifndef VP_CONFIG_SVH
`define VP_CONFIG_SVH

// Local phase count (1, 4 or 8)
`ifndef VP_NPH
`define VP_NPH 4
`endif

// Fine code width (4, 5 or 6)
`ifndef VP_FINE_W
`define VP_FINE_W 5
`endif

`endif
