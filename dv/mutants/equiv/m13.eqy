# =============================================================================
# m13.eqy : c_low_on_q age clamp, > to >=
# =============================================================================

# Both sides are read from the snapshots that prove.py lays out. The clock
# gate is a black box on both sides, so its enable is compared and its
# gated clock is taken as the same on both.

[gold]
read_slang -DSYNTHESIS -DVP_NO_SVA -f defines.f -I gold/rtl -F gold/rtl/vp_modulator.f --top vp_modulator --blackboxed-module vp_clock_gate
prep -top vp_modulator
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -DVP_NO_SVA -f defines.f -I gate/rtl -F gate/rtl/vp_modulator.f --top vp_modulator --blackboxed-module vp_clock_gate
prep -top vp_modulator
memory_map
opt_clean

[strategy sat]
use sat
depth 5
