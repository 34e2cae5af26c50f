# Estragon-MIMO make targets

SHELL := /bin/bash

BUILD ?= full
SEED ?= 1
OUT ?= build/sim
TB ?=
F ?=
SIMARGS ?=
TB_PARAMS ?=
TESTS ?=
PROOFS ?=
CHECKS ?=
JOBS ?= $(shell nproc)
VSIM_JOBS ?= 2
VSIM_FLAGS ?=
VSIM_COVERAGE ?=
COVERAGE_JOBS ?= 2
COVERAGE_REUSE ?=

# Keep one compiled image of the top testbench for every test that runs it. Its lines leave
# SEED at the default, because tb_top draws its stimulus from +seed, so they share the image.
SIM_CACHE ?= $(if $(filter tb_top,$(TB)),build/sim_cache)

BUILDS := full base
BUILD_LIST = rtl/esm_$(BUILD).f
MACRO_MODELS := rtl/macros_sim.f
MACRO_STUBS := rtl/macros_bb.f
MACRO_NAMES := $(basename $(notdir $(shell cat $(MACRO_STUBS) 2>/dev/null)))
CHECKERS := $(wildcard dv/checkers/*.sv)
LINT_WAIVERS := rtl/lint_waivers.vlt

# Modules of a build list, each elaborated alone until esm_top exists
list_modules = $(basename $(notdir $(filter %.v,$(shell cat $(1) 2>/dev/null))))
has_top = $(filter esm_top,$(call list_modules,$(1)))

# Synthesis of UNIT with top parameters PARAMS=name=value,.., or without UNIT of esm_top bottom-up
comma := ,
UNIT ?=
PARAMS ?=
SYN_SDC ?= syn/esm.sdc
SYN_TAG = $(UNIT)$(if $(PARAMS),_$(subst =,,$(subst $(comma),_,$(PARAMS))))
SYN_OUT ?= build/synth/$(BUILD)/$(SYN_TAG)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk

.PHONY: lint elab sim vsim test synth mutants formal coverage pnr gls gls-block equiv

# Lint each build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

# Elaborate each build in synthesis, with the macros as black boxes
elab: $(addprefix elab-,$(BUILDS))

lint-%:
	@test -f rtl/esm_$*.f || { echo "lint: rtl/esm_$*.f is missing"; exit 1; }
	@echo "lint: $* build, Verilator"
	@if [ -n "$(call has_top,rtl/esm_$*.f)" ]; then top="--top-module esm_top"; \
	else echo "lint: no esm_top in rtl/esm_$*.f, every top-level module is linted"; \
	  top="-Wno-MULTITOP"; fi; \
	verilator --quiet --lint-only -Wall $$top $(LINT_WAIVERS) -f rtl/esm_$*.f -f $(MACRO_MODELS)
	@echo "lint: $* build, slang"
	@top="$(if $(call has_top,rtl/esm_$*.f),--top esm_top)"; \
	slang -q $$top -f rtl/esm_$*.f -f $(MACRO_MODELS)

elab-%:
	@test -f rtl/esm_$*.f || { echo "elab: rtl/esm_$*.f is missing"; exit 1; }
	@test -f $(MACRO_STUBS) || { echo "elab: $(MACRO_STUBS) is missing"; exit 1; }
	@tops="$(or $(call has_top,rtl/esm_$*.f),$(call list_modules,rtl/esm_$*.f))"; \
	test -n "$$tops" || { echo "elab: rtl/esm_$*.f lists no module"; exit 1; }; \
	for top in $$tops; do \
	  echo "elab: $* build, top $$top"; \
	  $(SYN_LINT) --top $$top -f rtl/esm_$*.f -f $(MACRO_STUBS) 2>&1 || exit 1; \
	done

# Run one testbench: TB, F, SEED, BUILD, SIMARGS, TB_PARAMS (name=value parameters of TB) and OUT
sim:
	@test -n "$(TB)" -a -n "$(F)" || { echo "sim: set TB and F"; exit 1; }
	@mkdir -p $(OUT)
	@set -o pipefail; $(SIM_RUN) 2>&1 | tee $(OUT)/sim.log

# Run one testbench through Verilator, with the same variables, VSIM_FLAGS (options and
# configuration files) and VSIM_COVERAGE=1 for line and branch coverage in OUT/coverage.dat
#
# The unit testbenches keep one build per testbench and options in VSIM_CACHE, which every
# test of the same build runs under a lock. Verilator skips a build whose sources and outputs
# are unchanged. The top testbench builds in OUT, because its hierarchical build has a
# launcher of its own (dv/verilator/hier_verilator.sh).
VSIM_CACHE ?= build/vsim_cache
vsim_key = $(shell echo '$(F) $(BUILD_LIST) $(TB_PARAMS) $(VSIM_FLAGS) $(VSIM_COVERAGE)' | md5sum | cut -c1-12)
VSIM_DIR = $(if $(and $(VSIM_CACHE),$(filter-out tb_top,$(TB))),$(VSIM_CACHE)/$(TB)_$(vsim_key),$(OUT)/verilator)

vsim:
	@test -n "$(TB)" -a -n "$(F)" || { echo "vsim: set TB and F"; exit 1; }
	@mkdir -p $(OUT) $(VSIM_DIR)
	@set -o pipefail; flock $(VSIM_DIR)/.lock \
	verilator --binary --timing --assert --timescale 1ns/1ps -j $(VSIM_JOBS) \
	  $(if $(VSIM_COVERAGE),--coverage-line) $(VSIM_FLAGS) $(addprefix -G,$(TB_PARAMS)) \
	  --top-module $(TB) -Mdir $(VSIM_DIR) -o sim \
	  -f $(BUILD_LIST) -f $(MACRO_MODELS) $(CHECKERS) -f $(F) 2>&1 | tee $(OUT)/build.log
	@set -o pipefail; $(VSIM_DIR)/sim +verilator+seed+$(SEED) \
	  $(if $(VSIM_COVERAGE),+verilator+coverage+file+$(OUT)/coverage.dat) \
	  $(SIMARGS) 2>&1 | tee $(OUT)/sim.log

# Run dv/tests.list, or the tests whose names match the regular expression TESTS, with
# CHECKS=formal,mutants also the proofs and the planted faults in the same job pool
test:
	@python3 dv/run_tests -j $(JOBS) $(if $(TESTS),--tests '$(TESTS)') $(if $(CHECKS),--checks $(CHECKS))

# Run the Verilator tests of dv/tests.list with coverage and report line and branch figures, or
# with COVERAGE_REUSE=1 merge the files of a make test run that had VSIM_COVERAGE=1 set
coverage:
	@python3 dv/coverage/run_coverage.py -j $(COVERAGE_JOBS) $(if $(COVERAGE_REUSE),--no-run)

# Synthesize one unit at the slow corner against the clock of syn/esm.sdc, or without UNIT
# each unit of esm_top once and then esm_top with the units as timing models
synth:
ifeq ($(UNIT),)
	@test -n "$(call has_top,$(BUILD_LIST))" || { echo "synth: no esm_top in $(BUILD_LIST), set UNIT"; exit 1; }
	@$(SYN_BLOCK)
else
	@mkdir -p $(SYN_OUT)
	@echo "synth: $(UNIT)$(if $(PARAMS), $(PARAMS)), $(BUILD) build, into $(SYN_OUT)"
	@set -o pipefail; $(SYN_RUN) 2>&1 | tee $(SYN_OUT)/synth.log >/dev/null || \
	  { tail -n 20 $(SYN_OUT)/synth.log; echo "synth: $(UNIT) did not complete"; exit 1; }
	@$(SYN_SUMMARY)
endif

# Run the planted faults of dv/mutants/mutants.tsv for the units listed in dv/mutants/enabled_units
mutants:
	@python3 dv/mutants/run.py -j $(JOBS)

# Run every proof in dv/formal, or the proofs whose names match the regular expression PROOFS
formal:
	@python3 dv/formal/run_proofs -j $(JOBS) $(if $(PROOFS),--proofs '$(PROOFS)')

# Lay out UNIT (PARAMS as for synth), or every unit of the layout list, check each layout
# and prove its routed netlist equal to the RTL. Outside CI.
pnr:
	@$(PNR_RUN)

# Run the shortest top-level case with UNIT's synthesized netlist in place of its RTL,
# and start that netlist from X and reset it. Outside CI.
gls:
	@test -n "$(filter command line environment,$(origin UNIT))" || { echo "gls: set UNIT"; exit 1; }
	@$(GLS_RUN)

# Start the whole-block netlist of a make synth run from X, and run the shortest
# top-level case on it (GLS_SYNTH, GLS_RUN_SECONDS). Outside CI.
gls-block:
	@$(GLS_BLOCK_RUN)

# Prove UNIT equal to its sources at commit REF, with the modules of BOXES as
# black boxes on both sides. Outside CI.
equiv:
	@$(EQ_RUN)
