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
           --blackbox vp_clock_gate -I rtl -F $(RTL_F)

# Synthesis of one module at the slow corner:
# $(call SYNTH_RUN,top,file list,constraints,output folder[,ideal_clock])
FLOW_HOME     ?= $(error FLOW_HOME must name the OpenROAD flow scripts)
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= 8
SYNTH_RUN      = mkdir -p $(4) && \
                 $(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) \
                   $(SYNTH_LIB_DIR) $(SYNTH_THREADS) $(5) \
                   VP_NPH=$(NPH) VP_FINE_W=$(FINE_W) > $(4)/synth.log 2>&1 \
                 || { tail -20 $(4)/synth.log; exit 1; }; \
                 grep -h 'FLOW-040' $(4)/synth.log; cat $(4)/summary.txt

# Every flop that synthesis keeps, with the clock gate before it, one per
# line: $(call FLOPS_RUN,output file)
FLOPS_RUN      = mkdir -p $(dir $(1)) && \
                 $(GATESYN) tools/flops.tcl $(RTL_F) $(1) $(SYNTH_LIB_DIR) \
                   $(SYNTH_THREADS) VP_NPH=$(NPH) VP_FINE_W=$(FINE_W) \
                   > $(1).log 2>&1 \
                 || { tail -20 $(1).log; exit 1; }

# Router of the stock layout flow, by its full path (OPENROAD_EXE)
ROUTER_EXE ?= $(shell command -v $(LAYPNR))

# =============================================================================
# Simulation of C++ harnesses in the Verilator-compatible mode
# =============================================================================

# Build of a harness with the Verilator options of the Makefile:
# $(call SIM_VERILATE,file list,output folder,program[,more options])
# The build folder holds files of the simulator's own and is never committed.
SIM_VERILATE = mkdir -p $(2) && \
               $(POPPY) verilate $(VFLAGS) $(DEFS) $(4) -Mdir $(2) -o $(3) \
                 -F $(1) > $(2)/build.log 2>&1 \
               || { tail -40 $(2)/build.log; exit 1; }; \
               grep -h '^poppy: ' $(2)/build.log || true

# =============================================================================
# Gate-level runs and equivalence
# =============================================================================

# Four-state run of a testbench from unknown values, the cells' timing off:
# $(call SIM_FOUR_STATE,top,output folder,sources)
SIM_FOUR_STATE = mkdir -p $(2) && \
                 $(POPPY) sim -nospecify --top $(1) --seed $(SEED) $(3) \
                   > $(2)/$(1).log 2>&1 \
                 || { tail -30 $(2)/$(1).log; exit 1; }; \
                 tail -1 $(2)/$(1).log

# Equivalence of a netlist of vp_top to the RTL, with the inner stages of its
# synthesis as hints: $(call EQUIV_RUN,netlist,stages folder,output folder)
EQUIV_RUN = tools/equiv.sh $(1) $(2) $(RTL_F) $(SYNTH_LIB_DIR) $(3) \
              VP_NPH=$(NPH) VP_FINE_W=$(FINE_W)
