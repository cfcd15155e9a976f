# =============================================================================
# Makefile : lint, test, elab, model and sign-off targets
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
SEED       ?= 1
JOBS       ?= $(shell nproc)
NPH        ?= 4
FINE_W     ?= 5

RTL_F      := rtl/vp_top.f
DEFS       := +define+VP_NPH=$(NPH) +define+VP_FINE_W=$(FINE_W)
BUILD_COMBOS := 1_4 1_5 1_6 4_4 4_5 4_6 8_4 8_5 8_6

# Unit testbenches and system tests
UNIT_TESTS ?= $(notdir $(wildcard dv/unit/*))
SYS_TESTS  ?=

# More sources of the system testbench, such as -F formal/sim_bind.f for the
# formal properties bound into their units
SYS_EXTRA  ?=

# Runs of the system test list, NAME:SEED, one per listed seed (seed SEED
# where a line lists none), or every test of SYS_TESTS at seed SEED
SYS_RUNS   := $(if $(SYS_TESTS),$(addsuffix :$(SEED),$(SYS_TESTS)),$(shell \
              sed -e 's/\#.*//' dv/sys/tests.txt 2>/dev/null | awk \
              'NF == 1 { print $$1 ":$(SEED)" } \
               NF > 1  { for (i = 2; i <= NF; i++) print $$1 ":" $$i }'))

VERILATOR  ?= verilator
VFLAGS     := --cc --exe --build -j $(JOBS) --assert --x-assign unique \
              --x-initial unique -Irtl -O2 -CFLAGS -O1 --Wno-fatal

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang lint-verilator-one lint-slang-one \
        test unit unit-one sys sys-run elab elab-one model mutants-draw clean

all: lint test elab

# Every per-landing check, as CI runs them
ci:
	python3 dv/run_checks.py --build $(BUILD)/ci

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator lint-slang elab:
	@for c in $(BUILD_COMBOS); do \
	  $(MAKE) --no-print-directory $@-one NPH=$${c%_*} FINE_W=$${c#*_} || exit 1; \
	done

lint-verilator-one:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt -F $(RTL_F) $(DEFS) \
	  --top-module vp_top

lint-slang-one:
	slang -q -Irtl -F $(RTL_F) -DVP_NPH=$(NPH) -DVP_FINE_W=$(FINE_W) --top vp_top

# =============================================================================
# Tests
# =============================================================================

test: unit sys

unit:
	@for u in $(UNIT_TESTS); do \
	  $(MAKE) --no-print-directory unit-one U=$$u || exit 1; \
	done

unit-one: $(BUILD)/unit_$(U)/Vtb
	$(BUILD)/unit_$(U)/Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +seed=$(SEED)

$(BUILD)/unit_%/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(DEFS) -Mdir $(@D) -o Vtb \
	  -F dv/unit/$*/tb.f > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

FORCE:

sys: $(BUILD)/sys/Vsys
	$(MAKE) --no-print-directory sys-run

sys-run:
	@for r in $(SYS_RUNS); do \
	  echo "sys $${r%:*} seed $${r##*:}"; \
	  $(BUILD)/sys/Vsys --test $${r%:*} --seed $${r##*:} || exit $$?; \
	done

$(BUILD)/sys/Vsys: FORCE
	@mkdir -p $(BUILD)/sys
	$(VERILATOR) $(VFLAGS) $(DEFS) --vpi -Mdir $(BUILD)/sys \
	  -o Vsys -F dv/sys/sys.f $(SYS_EXTRA) > $(BUILD)/sys/build.log 2>&1 \
	  || (tail -40 $(BUILD)/sys/build.log; exit 1)

# =============================================================================
# Elaboration check
# =============================================================================

# Elaborated design read for the check that the ports listed in
# dv/scripts/output_flops.ys come straight from flops
OUTPUT_FLOPS_READ := read_slang -DSYNTHESIS -DVP_NPH=$(NPH) -DVP_FINE_W=$(FINE_W) -Irtl \
                     -F $(RTL_F) --top vp_top

elab-one:
	$(ELAB_CMD) -DVP_NPH=$(NPH) -DVP_FINE_W=$(FINE_W)
	yosys -q -p '$(OUTPUT_FLOPS_READ); script dv/scripts/output_flops.ys'

# =============================================================================
# Protocol models (outside CI)
# =============================================================================

model:
	@mkdir -p $(BUILD)/model
	@for m in model/*.m; do \
	  b=$(BUILD)/model/$$(basename $$m .m); \
	  rumur --output $$b.c $$m && \
	  cc -O2 -mcx16 -o $$b $$b.c -lpthread && \
	  timeout 300 $$b || exit 1; \
	done

clean:
	rm -rf $(BUILD)

# =============================================================================
# Synthesis
# =============================================================================

SYNTH_SDC  := syn/constraints.sdc

.PHONY: synth synth-unit

# Chip at its ports with the estimated clock tree, with the inner stages for
# the equivalence check
synth:
	@$(call SYNTH_RUN,vp_top,$(RTL_F),$(SYNTH_SDC),$(BUILD)/synth,stages)

# One unit, with an ideal clock so that its port budgets hold
synth-unit:
	$(if $(UNIT),,$(error UNIT must name a module with a file list in rtl/))
	@$(call SYNTH_RUN,$(UNIT),rtl/$(UNIT).f,$(SYNTH_SDC),$(BUILD)/synth_$(UNIT),ideal_clock)

# =============================================================================
# Placement and routing
# =============================================================================

PNR_DIR     = $(abspath $(BUILD))/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/vp_top/base
PNR_CORES  ?= 3

.PHONY: pnr pnr-report

# The synthesized netlist and the constraints are put where the flow's own
# synthesis leaves them, and the flow is told that both are up to date, so it
# goes on from them without synthesizing again. Because the flow then no
# longer sees a new netlist, every run starts from empty folders.
pnr: synth
	rm -rf $(addprefix $(PNR_DIR)/,logs objects reports results)
	@mkdir -p $(PNR_RESULTS)
	cp $(BUILD)/synth/vp_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_DIR) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
	  VP_SYNTH_DIR=$(abspath $(BUILD))/synth OPENROAD_EXE=$(ROUTER_EXE) \
	  NUM_CORES=$(PNR_CORES) -o $(PNR_RESULTS)/1_2_yosys.v \
	  -o $(PNR_RESULTS)/1_2_yosys.sdc finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-report

# Figures of the last layout run
pnr-report:
	python3 syn/pnr_report.py $(PNR_DIR)/reports/asap7/vp_top/base

# =============================================================================
# Sign-off of the netlists (outside CI)
# =============================================================================

GATE_NETLIST  ?= $(BUILD)/synth/vp_top.v
GATE_MODELS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST     ?= pulses
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v

.PHONY: gate-sim gate-sim-sys gate-sim-reset equiv

gate-sim: gate-sim-reset gate-sim-sys

# Lock and pulses on the netlist, two-state. The file list is that of the
# system testbench with the netlist in place of the RTL.
gate-sim-sys:
	@mkdir -p $(BUILD)/gate/sys
	sed -e '/rtl\/vp_top\.f/d' -e 's|^\([^-+]\)|$(abspath dv/sys)/\1|' dv/sys/sys.f \
	  > $(BUILD)/gate/sys/sys.f
	@$(call SIM_VERILATE,$(BUILD)/gate/sys/sys.f,$(BUILD)/gate/sys,Vsys,--vpi $(abspath $(GATE_NETLIST)) $(GATE_MODELS))
	$(BUILD)/gate/sys/Vsys --test $(GATE_TEST) --seed $(SEED)

# Reset from unknown values, four-state
gate-sim-reset:
	@$(call SIM_FOUR_STATE,vp_reset_x_tb,$(BUILD)/gate,-GNPH=$(NPH) -GFINE_W=$(FINE_W) \
	  dv/gate/vp_reset_x_tb.sv $(GATE_NETLIST) $(GATE_MODELS))

# Routed netlist against the RTL. The RTL must be the one that `make synth`
# read for the run, because its inner stages guide the proof.
equiv:
	@$(call EQUIV_RUN,$(EQUIV_NETLIST),$(BUILD)/synth/stages,$(BUILD)/equiv)

# =============================================================================
# Tests in the simulator's Verilator-compatible mode
# =============================================================================

SIM_TESTS  ?= lock_cold_m16 pulses

.PHONY: test-sim unit-sim

# System tests, each run to its end so that every result is seen
test-sim:
	@$(call SIM_VERILATE,dv/sys/sys.f,$(BUILD)/sim,Vsys,--vpi)
	@pass=0; fail=0; \
	for t in $(SIM_TESTS); do \
	  echo "sys $$t"; \
	  if $(BUILD)/sim/Vsys --test $$t --seed $(SEED); then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "test-sim: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# One unit testbench, U=<name> from dv/unit
unit-sim:
	$(if $(U),,$(error U must name a unit testbench in dv/unit))
	@$(call SIM_VERILATE,dv/unit/$(U)/tb.f,$(BUILD)/sim/unit_$(U),Vtb)
	$(BUILD)/sim/unit_$(U)/Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +seed=$(SEED)

# =============================================================================
# Coverage and formal proofs
# =============================================================================

FORMAL_SBY   := $(wildcard formal/*.sby)
FORMAL_PROPS := $(wildcard formal/vp_*_props.sv)

.PHONY: coverage formal formal-task formal-lint formal-link-sim

# Line and branch coverage of every testbench on the CI seed, checked
# against the target and the test plan's cover points
coverage:
	python3 dv/coverage/coverage.py --build $(BUILD)/coverage --nph $(NPH) \
	  --fine-w $(FINE_W) --seed $(SEED) --jobs $(JOBS)

# Every task of every proof, the files side by side. A task that does not
# pass fails the target.
formal: formal-lint formal-link-sim
	@mkdir -p $(BUILD)/formal
	@pids=""; \
	for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  sby -f --prefix $(BUILD)/formal/$$n $$f > $(BUILD)/formal/$$n.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	fail=0; \
	for p in $$pids; do wait $$p || fail=1; done; \
	for f in $(FORMAL_SBY); do \
	  grep -h "DONE (" $(BUILD)/formal/$$(basename $$f .sby).log | sed -e 's/^SBY *[0-9:]* //'; \
	done; \
	test $$fail -eq 0

# One task of one proof, SBY=<file name without .sby> TASK=<task>, as CI
# runs them side by side. Each task gets a folder of its own, because tasks
# of one file under one prefix share a status database. Only a pass exits 0.
formal-task:
	$(if $(SBY),,$(error SBY must name a file of formal/ without .sby))
	$(if $(TASK),,$(error TASK must name a task of formal/$(SBY).sby))
	@mkdir -p $(BUILD)/formal/$(SBY)-$(TASK)
	sby -f --prefix $(BUILD)/formal/$(SBY)-$(TASK)/$(SBY) formal/$(SBY).sby $(TASK)
	@grep -q "DONE (PASS, rc=0)" $(BUILD)/formal/$(SBY)-$(TASK)/$(SBY)_$(TASK)/logfile.txt

# The link proof's harness in simulation, its properties and the units' own
# assertions as concurrent assertions, offered random well-formed frames
LINK_SIM_FILES := rtl/vp_pkg.sv rtl/vp_sync.sv rtl/vp_crc16.sv rtl/vp_link_tx.sv \
                  rtl/vp_link_rx.sv formal/vp_clock_gate_fv.sv formal/vp_fv_reset.sv \
                  formal/vp_link_props.sv formal/vp_link_fv.sv formal/vp_link_sim.sv

formal-link-sim:
	@mkdir -p $(BUILD)/link_sim
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  +define+VP_NPH=1 +define+VP_FINE_W=4 $(LINK_SIM_FILES) \
	  --top-module vp_link_sim -Mdir $(BUILD)/link_sim -o sim -j $(JOBS) \
	  > $(BUILD)/link_sim/build.log 2>&1 || (tail -40 $(BUILD)/link_sim/build.log; exit 1)
	$(BUILD)/link_sim/sim +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The simulation form of the properties, linted as the units are
formal-lint:
	@for p in $(FORMAL_PROPS); do \
	  t=$$(basename $$p .sv); \
	  $(VERILATOR) --lint-only --quiet -Wall -Irtl rtl/lint.vlt rtl/vp_pkg.sv $$p \
	    $(DEFS) --top-module $$t || exit 1; \
	  slang -q -Irtl rtl/vp_pkg.sv $$p -DVP_NPH=$(NPH) -DVP_FINE_W=$(FINE_W) \
	    --top $$t || exit 1; \
	done

# =============================================================================
# Flop count of synthesis against the clock gates' FLOPS parameters
# =============================================================================

.PHONY: flop-list flop-check flop-table

# Every flop that synthesis keeps, with its clock gate
flop-list:
	@$(call FLOPS_RUN,$(BUILD)/flops/flops.tsv)

# The list against the gate parameters of the system testbench and the flop
# table of the power test
flop-check: $(BUILD)/sys/Vsys
	python3 dv/power/flop_check.py --nph $(NPH) --fine-w $(FINE_W) --build $(BUILD)

# The flop table of the power test rewritten from synthesis at every build,
# after an RTL change that adds or removes flops
flop-table:
	@for c in $(BUILD_COMBOS); do \
	  python3 dv/power/flop_check.py --nph $${c%_*} --fine-w $${c#*_} \
	    --build $(BUILD)/flops_$$c --write || exit 1; \
	done
