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
	  $(BUILD)/sys/Vsys --test $${r%:*} --seed $${r##*:} || exit 1; \
	done

$(BUILD)/sys/Vsys: FORCE
	@mkdir -p $(BUILD)/sys
	$(VERILATOR) $(VFLAGS) $(DEFS) --vpi -Mdir $(BUILD)/sys \
	  -o Vsys -F dv/sys/sys.f > $(BUILD)/sys/build.log 2>&1 \
	  || (tail -40 $(BUILD)/sys/build.log; exit 1)

# =============================================================================
# Elaboration check
# =============================================================================

elab-one:
	$(ELAB_CMD) -DVP_NPH=$(NPH) -DVP_FINE_W=$(FINE_W)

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

# Chip at its ports with the estimated clock tree
synth:
	@$(call SYNTH_RUN,vp_top,$(RTL_F),$(SYNTH_SDC),$(BUILD)/synth)

# One unit, with an ideal clock so that its port budgets hold
synth-unit:
	$(if $(UNIT),,$(error UNIT must name a module with a file list in rtl/))
	@$(call SYNTH_RUN,$(UNIT),rtl/$(UNIT).f,$(SYNTH_SDC),$(BUILD)/synth_$(UNIT),ideal_clock)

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

.PHONY: coverage formal formal-task formal-lint

# Line and branch coverage of every testbench on the CI seed, reported
# against the target without failing
coverage:
	python3 dv/coverage/coverage.py --build $(BUILD)/coverage --nph $(NPH) \
	  --fine-w $(FINE_W) --seed $(SEED) --jobs $(JOBS)

# Every task of every proof, the files side by side. A task that does not
# pass fails the target.
formal: formal-lint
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
# runs them side by side. Only a pass exits 0.
formal-task:
	$(if $(SBY),,$(error SBY must name a file of formal/ without .sby))
	@mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/$(SBY) formal/$(SBY).sby $(TASK)
	@grep -q "DONE (PASS, rc=0)" $(BUILD)/formal/$(SBY)_$(TASK)/logfile.txt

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

.PHONY: flop-list flop-check

# Every flop that synthesis keeps, with its clock gate
flop-list:
	@$(call FLOPS_RUN,$(BUILD)/flops/flops.tsv)

# The list against the gate parameters of the system testbench and the flop
# table of the power test
flop-check: $(BUILD)/sys/Vsys
	python3 dv/power/flop_check.py --nph $(NPH) --fine-w $(FINE_W) --build $(BUILD)
