# Layout, equivalence and gate-level simulation commands, included by the Makefile

# Units laid out by make pnr without UNIT, each as UNIT or UNIT:PARAMS
PNR_UNITS ?= \
	esm_ingest esm_rbslice esm_rbmux esm_sched esm_demap esm_calacc esm_slice_bank \
	esm_export esm_regs esm_fft esm_chest esm_mf esm_comb \
	esm_cal_run esm_cal_pre esm_cal_sweep esm_cal_cor \
	esm_det_output esm_det_align esm_det_factor \
	esm_det_queue:DEPTH=145,WIDTH=569,COUNT_W=8 esm_det_queue:DEPTH=160,WIDTH=569,COUNT_W=8 \
	esm_det_delay:DELAY=120,WIDTH=64,DEPTH=128 esm_det_delay:DELAY=248,WIDTH=43,DEPTH=256 \
	esm_det_stage:PIVOT=0,MODE=0,SIDE_W=4,PASS=65534 \
	esm_ldl_engine esm_ldl_norm esm_ldl_fram esm_ldl:ENGINES=4,ENGINE_W=2 \
	esm_sinr_engine esm_sinr_out esm_sinr_log esm_sinr:ENGINES=4,ENGINE_W=2 \
	esm_top

# A unit named on the command line is laid out alone, with PARAMS
PNR_SELECT = $(if $(filter command line environment,$(origin UNIT)),$(UNIT)$(if $(PARAMS),:$(PARAMS)),$(PNR_UNITS))
pnr_tag = $(subst :,_,$(subst =,,$(subst $(comma),_,$(1))))

PNR_ROOT ?= build/pnr
PNR_CORES ?= 4
PNR_UTILIZATION ?= 0.4
PNR_EQ_BUDGET ?= 3600
# Units whose routed netlist is compared with the RTL from reset, with PNR_EQ_RESET held for one clock
PNR_EQ_RESET ?= rst_n=0
PNR_EQ_FROM_RESET ?=
PNR_CONFIG ?= syn/layout/config.mk
PNR_FLOW_HOME ?= $(FLOW_HOME)
PNR_MACRO_LEFS = $(addprefix $(PNR_FLOW_HOME)/platforms/asap7/lef/,$(addsuffix .lef,$(MACRO_NAMES)))

# Each unit: synthesis with inner stages, layout, equivalence of the routed netlist
PNR_ENV = PNR_CELL_LIBS="$(SYN_CELL_LIBS)" PNR_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	PNR_MACRO_NAMES="$(MACRO_NAMES)" PNR_MACRO_LEFS="$(PNR_MACRO_LEFS)" \
	PNR_DONT_USE="$(SYN_DONT_USE)" PNR_SDC=$(SYN_SDC) \
	PNR_LISTS="$(BUILD_LIST) $(MACRO_STUBS)" PNR_CONFIG=$(PNR_CONFIG) \
	PNR_FLOW_HOME=$(PNR_FLOW_HOME) PNR_CORES=$(PNR_CORES) \
	PNR_UTILIZATION=$(PNR_UTILIZATION) PNR_EQ_BUDGET=$(PNR_EQ_BUDGET) \
	PNR_EQ_RESET=$(PNR_EQ_RESET) PNR_EQ_FROM_RESET="$(PNR_EQ_FROM_RESET)"

# esm_top is laid out as its own logic alone, with its units as black boxes
PNR_OWN ?= esm_top
PNR_BOXES ?= esm_regs esm_sched esm_slice esm_comb esm_ldl esm_det esm_sinr esm_cal \
	esm_rbmux esm_export
PNR_ENV += PNR_OWN="$(PNR_OWN)" PNR_BOXES="$(PNR_BOXES)"

# An entry of PNR_ENTRY_UTILIZATION (syn/layout/units.mk) sets its own utilization, unless
# PNR_UTILIZATION is given on the command line
include syn/layout/units.mk
PNR_UTILIZATION_SET = $(filter command line environment,$(origin PNR_UTILIZATION))

PNR_RUN = status=0; for entry in $(PNR_SELECT); do \
	  unit=$${entry%%:*}; params=$$(echo "$$entry" | sed -n 's/^[^:]*://p'); \
	  utilization=$(PNR_UTILIZATION); \
	  for setting in $(if $(PNR_UTILIZATION_SET),,$(PNR_ENTRY_UTILIZATION)); do \
	    if [ "$${setting%=*}" = "$$entry" ]; then utilization=$${setting/*=/}; fi; \
	  done; \
	  $(PNR_ENV) PNR_UTILIZATION=$$utilization bash tools/pnr.sh $$unit "$$params" \
	    $(PNR_ROOT)/$(BUILD)/$$(echo "$$entry" | sed 's/:/_/; s/=//g; s/,/_/g') || status=1; \
	done; \
	python3 syn/layout/report.py $(addprefix $(PNR_ROOT)/$(BUILD)/,$(foreach entry,$(PNR_SELECT),$(call pnr_tag,$(entry)))) \
	  || status=1; \
	exit $$status

# Gate-level runs of UNIT's synthesized netlists, one for each parameter set with which
# esm_top instantiates it (the layout's where PNR_ROOT holds one): the shortest top-level
# case with the netlists in place of the RTL at every instance or at GLS_INSTANCES alone,
# and each netlist alone started from X and reset
GLS_CASE ?= dv/tests/cases/top_one_symbol.json
GLS_SEED ?= 1
GLS_THREADS ?= 2
GLS_SYNTH_JOBS ?= 1
GLS_TOP ?= 1
GLS_INSTANCES ?=
GLS_TIME_LIMIT ?=
GLS_REUSE ?= 0
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_OUT ?= build/gls/$(BUILD)/$(UNIT)
GLS_RUN = $(PNR_ENV) GLS_LAYOUT_ROOT=$(PNR_ROOT)/$(BUILD) \
	GLS_CASE=$(GLS_CASE) GLS_CASE_DIR=build/gls/$(BUILD)/cases \
	GLS_SEED=$(GLS_SEED) GLS_THREADS=$(GLS_THREADS) GLS_SYNTH_JOBS=$(GLS_SYNTH_JOBS) \
	GLS_TOP=$(GLS_TOP) GLS_INSTANCES="$(GLS_INSTANCES)" GLS_TIME_LIMIT=$(GLS_TIME_LIMIT) GLS_REUSE=$(GLS_REUSE) \
	GLS_LIST=$(BUILD_LIST) GLS_MACRO_MODELS=$(MACRO_MODELS) GLS_MACRO_STUBS=$(MACRO_STUBS) \
	GLS_CELL_MODELS="$(GLS_CELL_MODELS)" GLS_CHECKERS="$(CHECKERS)" GLS_TB_LIST=dv/tb/top.f \
	bash tools/gls.sh $(UNIT) - $(GLS_OUT)

# Gate-level runs of the whole-block netlist of a make synth run in GLS_SYNTH:
# the netlist started from X, and the shortest top-level case for at most GLS_RUN_SECONDS
GLS_SYNTH ?= build/synth
GLS_MEMORY_KB ?= 14000000
GLS_RUN_SECONDS ?= 1800
GLS_BLOCK_OUT ?= build/gls/$(BUILD)/esm_top
GLS_BLOCK_RUN = GLS_CASE=$(GLS_CASE) GLS_SEED=$(GLS_SEED) GLS_THREADS=$(GLS_THREADS) \
	GLS_BUILD=$(BUILD) GLS_LIST=$(BUILD_LIST) GLS_MACRO_MODELS=$(MACRO_MODELS) GLS_MACRO_STUBS=$(MACRO_STUBS) \
	GLS_CELL_MODELS="$(GLS_CELL_MODELS)" GLS_TB_LIST=dv/tb/top.f \
	GLS_MEMORY_KB=$(GLS_MEMORY_KB) GLS_RUN_SECONDS=$(GLS_RUN_SECONDS) \
	bash tools/gls_block.sh $(GLS_SYNTH) $(GLS_BLOCK_OUT)
