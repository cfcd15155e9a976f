# =============================================================================
# gate_out.sby : gate output queues, interlock and forced-off ports
# =============================================================================

[tasks]
prove_nph1 prove nph1
prove_nph4 prove nph4
cover_nph1 cover nph1

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
nph1: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=1 -DVP_FINE_W=4 -I . --top vp_gate_out_fv vp_pkg.sv vp_clock_gate_fv.sv vp_fv_reset.sv vp_gate_out.sv vp_gate_out_props.sv vp_gate_out_fv.sv
nph4: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I . --top vp_gate_out_fv vp_pkg.sv vp_clock_gate_fv.sv vp_fv_reset.sv vp_gate_out.sv vp_gate_out_props.sv vp_gate_out_fv.sv
proc -norom
prep -top vp_gate_out_fv

[files]
rtl/vp_config.svh
rtl/vp_assert.svh
rtl/vp_pkg.sv
rtl/vp_gate_out.sv
formal/vp_clock_gate_fv.sv
formal/vp_fv_reset.sv
formal/vp_gate_out_props.sv
formal/vp_gate_out_fv.sv
