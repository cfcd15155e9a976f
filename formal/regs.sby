# =============================================================================
# regs.sby : APB access without wait states and PSLVERR on the map
# =============================================================================

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -sv -formal vp_fv_clock.sv
read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_regs.f vp_regs_props.sv vp_regs_fv.sv --top vp_regs_fv
proc -norom
prep -top vp_regs_fv

[files]
rtl
formal/vp_fv_clock.sv
formal/vp_regs_props.sv
formal/vp_regs_fv.sv
