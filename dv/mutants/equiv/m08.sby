# =============================================================================
# m08.sby : cmd_late_q reset value, sequential equivalence
# =============================================================================

# Both units start from reset and take the same free inputs. Signal
# correspondence merges every flop that the two sides share, and PDR then
# proves the output match and the cmd_late_q invariant on what is left.

[options]
mode prove
multiclock on

[engines]
abc scorr; orpos; pdr

[script]
read_slang -DSYNTHESIS -DVP_NO_SVA -f defines.f -I gold/rtl -F gold/rtl/vp_planner.f --top vp_planner
hierarchy -top vp_planner
proc
flatten
memory_map
opt_clean
expose w:cmd_late_q w:cmd_pending_q w:fix_valid_q w:fix_n_q
rename vp_planner vp_eq_gold
design -stash gold
read_slang -DSYNTHESIS -DVP_NO_SVA -f defines.f -I gate/rtl -F gate/rtl/vp_planner.f --top vp_planner
hierarchy -top vp_planner
proc
flatten
memory_map
opt_clean
expose w:cmd_late_q w:cmd_pending_q w:fix_valid_q w:fix_n_q
rename vp_planner vp_eq_gate
design -stash gate
design -copy-from gold -as vp_eq_gold vp_eq_gold
design -copy-from gate -as vp_eq_gate vp_eq_gate
read_verilog -sv -formal vp_eq_clock.sv
read_slang -f defines.f -I gold/rtl gold/rtl/vp_pkg.sv vp_eq_planner_miter.sv --top vp_eq_planner_miter
prep -top vp_eq_planner_miter

[files]
gold
gate
defines.f
vp_eq_clock.sv
vp_eq_planner_miter.sv
