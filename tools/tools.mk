# Commands of the team's simulator and synthesis tools, used by the Makefile

# Simulator: compiles and runs in one step, four-state, exits 1 on $error or a failed assertion
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
SIM_SEED_OPT = --seed
SIM_TOP_OPT = --top
SIM_RANDOM_INIT_OPT = --two-state=random:$(1) --two-state-module lzf_pcmc

# Synthesis lint of the whole design: no latch outside the clock gate, no loop, no undriven
# or multiply driven net
ELAB ?= gatesyn lint --top lzf_pcmc --rules chip --no-latches --blackbox lzf_clk_gate

# Lines of a simulation log that report a failed assertion or $error at run time
SIM_FAIL_PATTERN = ^(ERROR: |FATAL)

.PHONY: tools-present
tools-present:
	@command -v poppy > /dev/null || { echo "missing tool: simulator (poppy)"; exit 1; }
	@command -v gatesyn > /dev/null || { echo "missing tool: synthesis (gatesyn)"; exit 1; }
