# =============================================================================
# m09.sby : boundary_q reset value, trace and proof in context
# =============================================================================

# Both units start from reset and take the same inputs, held to the order of
# events that the sync window and time base keep at the planner's ports. The
# trace task looks for a stimulus that tells the mutant from the original.
# The context task adds that a checked report names a boundary the planner
# has seen, and proves the two equal under it. Records are left out of both,
# because they never reach the boundary history. The cover task shows that
# the rule still lets such a report find its boundary and recover a count.

[tasks]
trace
context
cover

[options]
trace: mode bmc
trace: depth 60
context: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
trace: smtbmc bitwuzla
context: abc scorr; orpos; pdr
cover: smtbmc bitwuzla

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
trace: read_slang -DEQ_PLANNER_ENV -DEQ_PLANNER_SHORT -f defines.f -I gold/rtl gold/rtl/vp_pkg.sv vp_eq_planner_miter.sv --top vp_eq_planner_miter
context: read_slang -DEQ_PLANNER_ENV -DEQ_PLANNER_SEEN -f defines.f -I gold/rtl gold/rtl/vp_pkg.sv vp_eq_planner_miter.sv --top vp_eq_planner_miter
cover: read_slang -DEQ_PLANNER_ENV -DEQ_PLANNER_SEEN -f defines.f -I gold/rtl gold/rtl/vp_pkg.sv vp_eq_planner_miter.sv --top vp_eq_planner_miter
prep -top vp_eq_planner_miter

[files]
gold
gate
defines.f
vp_eq_clock.sv
vp_eq_planner_miter.sv
