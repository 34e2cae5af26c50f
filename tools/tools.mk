# Commands of the team's own tools, included by the Makefile

# Synthesis lint: refuse latches, loops, undriven and multiply driven nets
SYN_LINT = gatesyn lint --rules chip --no-latches $(addprefix --blackbox ,$(MACRO_NAMES))

# Simulator: compile and run one testbench in four states, or with RANDOM_INIT=N with the
# state of module RANDOM_INIT_MODULE started from random two-state values drawn with seed N.
# With SIM_CACHE the compiled image is kept in that folder and reused by every later run
# with the same sources and options; the plusargs are not part of the key. TB_PARAMS
# (name=value words) sets parameters of the testbench.
RANDOM_INIT ?=
RANDOM_INIT_MODULE ?= esm_top
SIM_RUN = poppy sim --timescale 1ns/1ps --top $(TB) --seed $(SEED) $(if $(SIM_CACHE),--cache $(SIM_CACHE)) \
	$(if $(RANDOM_INIT),--two-state=random:$(RANDOM_INIT) --two-state-module $(RANDOM_INIT_MODULE)) \
	$(addprefix -G ,$(TB_PARAMS)) -f $(BUILD_LIST) -f $(MACRO_MODELS) $(CHECKERS) -f $(F) $(SIMARGS)
