# =============================================================================
# respread.sby : planner targets and re-spread slew of the target unit
# =============================================================================

# The slew task cuts the targets free. The rounding of the targets is proved
# for fixed phase counts only, because with a free count the product of the
# period and the reciprocal does not close in the time CI allows.

[tasks]
prove_slew prove slew
prove_target prove target
prove_round_n2 prove n2
prove_round_n8 prove n8
cover target_cover

[options]
multiclock on
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal vp_fv_clock.sv
slew: read_slang --no-proc -DVP_FV_CUT_TARGET -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_respread_props.sv vp_respread_fv.sv --top vp_respread_fv
target: read_slang --no-proc -DVP_FV_TARGET_ONLY -DVP_FV_NO_ROUND -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_respread_props.sv vp_respread_fv.sv --top vp_respread_fv
n2: read_slang --no-proc -DVP_FV_TARGET_ONLY -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_respread_props.sv vp_respread_fv.sv --top vp_respread_fv -G N_FIXED=2
n8: read_slang --no-proc -DVP_FV_TARGET_ONLY -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_respread_props.sv vp_respread_fv.sv --top vp_respread_fv -G N_FIXED=8
target_cover: read_slang --no-proc -DVP_FV_TARGET_ONLY -DFORMAL -DVP_NO_SVA -DVP_NPH=4 -DVP_FINE_W=4 -I rtl -F rtl/vp_planner.f vp_respread_props.sv vp_respread_fv.sv --top vp_respread_fv
proc -norom
prep -top vp_respread_fv
slew: cutpoint vp_respread_fv/w:u_dut.target_q

[files]
rtl
formal/vp_fv_clock.sv
formal/vp_respread_props.sv
formal/vp_respread_fv.sv
