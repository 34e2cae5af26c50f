# Commands of the team's own tools, included by the Makefile

# Synthesis lint: refuse latches, loops, undriven and multiply driven nets
SYN_LINT = gatesyn lint --rules chip --no-latches $(addprefix --blackbox ,$(MACRO_NAMES))

# Simulator: compile and run one testbench in four states
SIM_RUN = poppy sim --timescale 1ns/1ps --top $(TB) --seed $(SEED) \
	-f $(BUILD_LIST) -f $(MACRO_MODELS) $(CHECKERS) -f $(F) $(SIMARGS)
