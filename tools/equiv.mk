# Equivalence commands, included by the Makefile

# Prove UNIT (PARAMS as for synth) equal to its sources at commit REF, with the
# modules of BOXES kept as black boxes on both sides, and with REVERSE=1 the
# sources at REF equal to the work tree. RESET=NAME=0 compares the two from a
# reset on input NAME only.
REF ?=
BOXES ?=
REVERSE ?=
RESET ?=
EQ_BUDGET ?= 1800
EQ_THREADS ?= 4
EQ_OUT ?= build/equiv/$(BUILD)/$(SYN_TAG)
EQ_RUN = test -n "$(UNIT)" -a -n "$(REF)" || { echo "equiv: set UNIT and REF"; exit 1; }; \
	EQ_CELL_LIBS="$(SYN_CELL_LIBS)" EQ_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	EQ_MACRO_NAMES="$(MACRO_NAMES)" EQ_DONT_USE="$(SYN_DONT_USE)" EQ_SDC=$(SYN_SDC) \
	EQ_LISTS="$(BUILD_LIST) $(MACRO_STUBS)" EQ_BOXES="$(BOXES)" EQ_PARAMS="$(PARAMS)" \
	EQ_THREADS=$(EQ_THREADS) EQ_BUDGET=$(EQ_BUDGET) EQ_REVERSE=$(REVERSE) EQ_RESET=$(RESET) \
	bash tools/equiv.sh $(UNIT) $(REF) $(EQ_OUT)
