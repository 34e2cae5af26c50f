# Synthesis commands, included by the Makefile

# ASAP7 libraries of the slow corner (RVT, SS), standard cells first
FLOW_HOME ?= /opt/orfs/flow
SYN_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))

# Cells the layout flow of the platform does not use
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Modules that synthesis builds once and keeps, for example KEEP=esm_slice
KEEP ?=
SYN_THREADS ?= $(JOBS)
SYN_EFFORT ?= medium
SYN_PATHS ?= 10

# Synthesize UNIT from the build list into SYN_OUT, then summarize the run
SYN_RUN = gatesyn --run-record $(SYN_OUT)/run.json tools/synth.tcl \
	top=$(UNIT) out=$(SYN_OUT) sdc=$(SYN_SDC) \
	"lists=$(BUILD_LIST) $(MACRO_STUBS)" params=$(PARAMS) \
	"cells=$(SYN_CELL_LIBS)" "macros=$(SYN_MACRO_LIBS)" \
	"dont_use=$(SYN_DONT_USE)" "keep=$(KEEP)" threads=$(SYN_THREADS) \
	effort=$(SYN_EFFORT) paths=$(SYN_PATHS)
SYN_SUMMARY = python3 tools/synth_summary.py $(SYN_OUT) $(UNIT) --macros "$(MACRO_NAMES)"

# Synthesize esm_top of BUILD bottom-up, each unit once, with the options of tools/synth_block.mk
SYN_BLOCK = $(MAKE) --no-print-directory -f tools/synth_block.mk BUILD=$(BUILD) \
	"MACRO_NAMES=$(MACRO_NAMES)" MACRO_STUBS=$(MACRO_STUBS) SYN_SDC=$(SYN_SDC)
