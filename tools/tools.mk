# =============================================================================
# tools.mk : commands of the team's synthesis and simulation tools
# =============================================================================

GATESYN  ?= gatesyn
POPPY    ?= poppy
EQCHECK  ?= eqcheck
LAYPNR   ?= laypnr

# Elaboration: no latch outside the clock gate, no loop, no undriven or
# multiply driven net
ELAB_CMD = $(GATESYN) lint --top vp_top --rules chip --no-latches \
           --blackbox vp_clock_gate -I rtl -f $(RTL_F)
