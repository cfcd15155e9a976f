# =============================================================================
# planner.sby : planner offsets inside the period, first plan
# =============================================================================

[tasks]
bmc_nph1 bmc nph1
bmc_nph4 bmc nph4
cover_nph1 cover nph1
cover_nph4 cover nph4

[options]
multiclock on
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal vp_fv_clock.sv
nph1: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=1 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_planner_props.sv vp_planner_fv.sv --top vp_planner_fv
nph4: read_slang --no-proc -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_planner_props.sv vp_planner_fv.sv --top vp_planner_fv
proc -norom
prep -top vp_planner_fv

[files]
rtl
formal/vp_fv_clock.sv
formal/vp_planner_props.sv
formal/vp_planner_fv.sv
