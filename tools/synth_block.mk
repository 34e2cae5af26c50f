# Bottom-up synthesis of esm_top

SHELL := /bin/bash
BUILD ?= full
SYN_SDC ?= syn/esm.sdc
MACRO_STUBS ?= rtl/macros_bb.f
MACRO_NAMES ?= $(basename $(notdir $(shell cat $(MACRO_STUBS) 2>/dev/null)))
BUILD_LIST = rtl/esm_$(BUILD).f
UNIT :=
PARAMS :=
include tools/synth.mk

# Folders, memory ceiling of each run (virtual memory, kB) and threads
SYN_BLOCK_ROOT ?= build/synth/units
SYN_BLOCK_TOP ?= build/synth/$(BUILD)/block
SYN_BLOCK_MEMORY ?= 16000000
SYN_BLOCK_THREADS ?= 4
SYN_BLOCK_INLINE ?= esm_rst_sync

# Endpoints that the top reports, enough for every pin of every unit
SYN_BLOCK_TOP_PATHS ?= 200000

# Port budgets of the constraints, which the unit models take over
SYN_BLOCK_PERIOD ?= 2034
SYN_BLOCK_PORT_DELAY ?= 1017
SYN_BLOCK_PORT_LOAD ?= 4
SYN_BLOCK_BUFFER_LIB ?= $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
SYN_BLOCK_BUFFER ?= BUFx4f_ASAP7_75t_R

SYN_BLOCK_UNITS_MK = $(SYN_BLOCK_TOP)/units.mk

.PHONY: all
all:

# List the units of this build and the sources of each
$(SYN_BLOCK_UNITS_MK): $(BUILD_LIST) $(MACRO_STUBS) tools/synth_units.py rtl/top/esm_top.v
	@mkdir -p $(@D)
	@python3 tools/synth_units.py --list $(BUILD_LIST) --list $(MACRO_STUBS) --top esm_top \
	  --inline "$(SYN_BLOCK_INLINE)" --dir $(SYN_BLOCK_ROOT) --build $(BUILD) \
	  --build-dir rtl/build/$(BUILD) > $@.new && mv $@.new $@

-include $(SYN_BLOCK_UNITS_MK)

SYN_BLOCK_DIRS = $(foreach unit,$(SYN_BLOCKS),$(SYN_BLOCK_DIR_$(unit)))
SYN_BLOCK_MODELS = $(addsuffix /model.lib,$(SYN_BLOCK_DIRS))
SYN_BLOCK_LIBS = "cells=$(SYN_CELL_LIBS)" "dont_use=$(SYN_DONT_USE)" threads=$(SYN_BLOCK_THREADS) \
	effort=$(SYN_EFFORT) paths=$(SYN_PATHS) sdc=$(SYN_SDC) "lists=$(BUILD_LIST) $(MACRO_STUBS)"

# Report every unit and esm_top, and fail if any misses the clock
all: $(SYN_BLOCK_TOP)/esm_top/summary.txt
	@python3 tools/synth_summary.py $(SYN_BLOCK_TOP) esm_top --macros "$(MACRO_NAMES)" --build $(BUILD) \
	  --block "$(foreach unit,$(SYN_BLOCKS),$(unit)=$(SYN_BLOCK_DIR_$(unit)))"

# Synthesize one unit under the memory ceiling, unless its netlist is newer than its sources
SYN_BLOCK_NETLISTS = $(addsuffix /netlist.v,$(SYN_BLOCK_DIRS))

$(SYN_BLOCK_NETLISTS): %/netlist.v: $(SYN_SDC) tools/synth.tcl
	@unit=$$(basename $* | sed 's/\..*//'); \
	number=$$(echo " $(SYN_BLOCKS) " | sed "s/ $$unit .*//" | wc -w); \
	echo "synth: $(BUILD) build, unit $$((number + 1)) of $(words $(SYN_BLOCKS)), $$unit, $$(date +%T), into $*"; \
	mkdir -p $*; rm -f $@; \
	( ulimit -v $(SYN_BLOCK_MEMORY); \
	  gatesyn --run-record $*/run.json tools/synth.tcl top=$$unit out=$* \
	  "macros=$(SYN_MACRO_LIBS)" $(SYN_BLOCK_LIBS) ) > $*/synth.log 2>&1 || \
	  { rm -f $@; tail -n 20 $*/synth.log; echo "synth: $$unit did not complete"; exit 1; }

# Summarize the unit and write its model
$(SYN_BLOCK_MODELS): %/model.lib: %/netlist.v tools/synth_model.py tools/synth_summary.py
	@unit=$$(basename $* | sed 's/\..*//'); \
	python3 tools/synth_summary.py $* $$unit --macros "$(MACRO_NAMES)" > $*/summary.log; \
	test $$? -le 1 || { cat $*/summary.log; exit 1; }; \
	grep -E "synth: (estimate_slack_ps|cells|wall_s|peak_memory_mb) " $*/summary.log; \
	python3 tools/synth_model.py $* $$unit --period $(SYN_BLOCK_PERIOD) \
	  --port-delay $(SYN_BLOCK_PORT_DELAY) --unit-load $(SYN_BLOCK_PORT_LOAD) \
	  --buffer-lib $(SYN_BLOCK_BUFFER_LIB) --buffer-cell $(SYN_BLOCK_BUFFER)

# Synthesize esm_top with the units as cells of their models
$(SYN_BLOCK_TOP)/esm_top/summary.txt: $(SYN_BLOCK_MODELS) $(SYN_BLOCK_TOP_SOURCES) $(SYN_SDC) tools/synth.tcl
	@echo "synth: $(BUILD) build, esm_top with $(words $(SYN_BLOCKS)) unit models, $$(date +%T), into $(@D)"
	@mkdir -p $(@D); rm -f $@
	@( ulimit -v $(SYN_BLOCK_MEMORY); \
	  gatesyn --run-record $(@D)/run.json tools/synth.tcl top=esm_top out=$(@D) \
	  "macros=$(SYN_MACRO_LIBS) $(SYN_BLOCK_MODELS)" $(SYN_BLOCK_LIBS) paths=$(SYN_BLOCK_TOP_PATHS) ) \
	  > $(@D)/synth.log 2>&1 || \
	  { tail -n 20 $(@D)/synth.log; echo "synth: esm_top did not complete"; exit 1; }
	@python3 tools/synth_summary.py $(@D) esm_top --macros "$(MACRO_NAMES)" > $(@D)/summary.log; \
	  test $$? -le 1 || { cat $(@D)/summary.log; exit 1; }
