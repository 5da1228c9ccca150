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

# Synthesis of the whole design at the slow corner, then static timing of its netlist at the
# slow and fast corners and a summary of both
SYNTH ?= gatesyn
STA ?= sta
SYN_TOP ?= lzf_pcmc
SYN_SDC ?= syn/lzf_pcmc.sdc
SYN_RESET ?= rst_n
SYN_EFFORT ?= medium
SYN_BUILD = $(BUILD)/syn

.PHONY: synth
synth:
	mkdir -p $(SYN_BUILD)
	$(SYNTH) tools/synth.tcl $(SYN_TOP) $(RTL_F) $(SYN_SDC) $(SYN_BUILD) $(SYN_RESET) $(SYN_EFFORT) \
	  > $(SYN_BUILD)/synth.log 2>&1 \
	  || { tail -n 20 $(SYN_BUILD)/synth.log; echo "FAIL synthesis"; exit 1; }
	for corner in slow fast; do \
	  NETLIST=$(SYN_BUILD)/$(SYN_TOP).v TOP=$(SYN_TOP) SDC=$(SYN_SDC) CORNER=$$corner \
	    REPORT_DIR=$(SYN_BUILD) $(STA) -exit syn/sta_corner.tcl > $(SYN_BUILD)/sta_$$corner.log 2>&1 \
	    || { tail -n 20 $(SYN_BUILD)/sta_$$corner.log; echo "FAIL timing at $$corner"; exit 1; }; \
	done
	python3 tools/synth_summary.py $(SYN_BUILD) > $(SYN_BUILD)/summary.txt; status=$$?; \
	  cat $(SYN_BUILD)/summary.txt; exit $$status

# Layout of a unit or of the whole top from its synthesized netlist under the stock flow, then
# static timing of the routed netlist at the slow and fast corners
LAYPNR ?= $(shell command -v laypnr)
PNR_UNIT ?= lzf_regs
PNR_BUILD = $(BUILD)/syn/pnr/$(PNR_UNIT)
PNR_RESULTS = $(PNR_BUILD)/results/ihp-sg13g2/$(PNR_UNIT)/base

.PHONY: pnr
pnr:
	@test -n "$(LAYPNR)" || { echo "missing tool: router (laypnr)"; exit 1; }
	mkdir -p $(PNR_BUILD)
	$(SYNTH) tools/synth.tcl $(PNR_UNIT) $(RTL_F) $(SYN_SDC) $(PNR_BUILD) $(SYN_RESET) $(SYN_EFFORT) \
	  > $(PNR_BUILD)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_BUILD)/synth.log; echo "FAIL synthesis of $(PNR_UNIT)"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/flow/config.mk) \
	  OPENROAD_EXE=$(LAYPNR) DESIGN_NAME=$(PNR_UNIT) NETLIST=$(abspath $(PNR_BUILD)/$(PNR_UNIT).v) \
	  SDC=$(abspath $(SYN_SDC)) WORK_HOME=$(abspath $(PNR_BUILD)) NUM_CORES=$(shell nproc) \
	  > $(PNR_BUILD)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_BUILD)/flow.log; echo "FAIL layout of $(PNR_UNIT)"; exit 1; }
	for corner in slow fast; do \
	  NETLIST=$(PNR_RESULTS)/6_final.v SPEF=$(PNR_RESULTS)/6_final.spef TOP=$(PNR_UNIT) \
	    SDC=$(SYN_SDC) CORNER=$$corner REPORT_DIR=$(PNR_BUILD) \
	    $(STA) -exit syn/sta_corner.tcl > $(PNR_BUILD)/sta_$$corner.log 2>&1 \
	    || { tail -n 20 $(PNR_BUILD)/sta_$$corner.log; echo "FAIL timing at $$corner"; exit 1; }; \
	done
	python3 tools/pnr_check.py $(PNR_BUILD) $(PNR_UNIT)
