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
# A parameter of the top for the synthesis lint, as NAME=VALUE
ELAB_PARAM_OPT = -G $(1)

# Lines of a simulation log that report a failed assertion or $error at run time
SIM_FAIL_PATTERN = ^(ERROR: |FATAL)

# Files that a simulation leaves in the folder it runs from while it runs: the simulator's build
# folder and the C compiler's temporaries (tar patterns)
SIM_TEMP_PATTERNS = ./.poppy-* ./cc*.[os]

.PHONY: tools-present
tools-present:
	@command -v poppy > /dev/null || { echo "missing tool: simulator (poppy)"; exit 1; }
	@command -v gatesyn > /dev/null || { echo "missing tool: synthesis (gatesyn)"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "missing tool: equivalence ($(EQCHECK))"; exit 1; }
	@command -v $(STA) > /dev/null || { echo "missing tool: static timing ($(STA))"; exit 1; }
	@test -f $(SYN_LIB) || { echo "missing cell library: $(SYN_LIB) (is PDK_ROOT set?)"; exit 1; }
	@test -d $(CELL_MODELS) || { echo "missing cell models: $(CELL_MODELS)"; exit 1; }

# Synthesis of the whole design at the slow corner, then static timing of its netlist at the
# slow and fast corners and a summary of both
SYNTH ?= gatesyn
STA ?= sta
SYN_TOP ?= lzf_pcmc
SYN_SDC ?= syn/lzf_pcmc.sdc
SYN_RESET ?= rst_n
SYN_EFFORT ?= medium
# Threads of a synthesis run; the netlist does not depend on them
SYN_THREADS ?= 8
# SYN_BANKS=2 synthesizes the two-bank controller into a build folder of its own, and the
# sign-off steps below then take that netlist
SYN_BANKS ?= 1
SYN_PARAMS = $(if $(filter-out 1,$(SYN_BANKS)),BANKS=$(SYN_BANKS))
SYN_BUILD = $(BUILD)/syn$(if $(SYN_PARAMS),_banks$(SYN_BANKS))
SYN_NETLIST = $(SYN_BUILD)/$(SYN_TOP).v
SYN_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# The units of the top stay modules of the netlist, so that equivalence and layout can take them
# one at a time. The reset synchronizer and the clock gates are wrappers of one or two cells and
# belong to the top's own logic.
SYN_UNITS ?= lzf_regs lzf_telemetry lzf_pwr_mgr lzf_axi_rd lzf_axi_wr lzf_line_buf lzf_op_arb \
  lzf_map_regs lzf_map_xlate lzf_map_jobs lzf_read_ref lzf_scrub lzf_macro_port lzf_line_enc \
  lzf_line_dec lzf_pv_seq lzf_cur_sched

# Every synthesis of the whole design also writes its inner stages (SYN_BUILD/stages) and the
# hints on its registers (SYN_BUILD/hints), which guide eqcheck
define syn_run
	mkdir -p $(SYN_BUILD)
	$(SYNTH) tools/synth.tcl $(SYN_TOP) $(RTL_F) $(SYN_SDC) $(SYN_BUILD) $(SYN_RESET) $(SYN_EFFORT) \
	  $(SYN_BUILD)/stages "$(SYN_UNITS)" "$(SYN_PARAMS)" $(SYN_THREADS) > $(SYN_BUILD)/synth.log 2>&1 \
	  || { tail -n 20 $(SYN_BUILD)/synth.log; echo "FAIL synthesis"; exit 1; }
endef

.PHONY: synth
synth:
	$(syn_run)
	for corner in slow fast; do \
	  NETLIST=$(SYN_BUILD)/$(SYN_TOP).v TOP=$(SYN_TOP) SDC=$(SYN_SDC) CORNER=$$corner \
	    REPORT_DIR=$(SYN_BUILD) $(STA) -exit syn/sta_corner.tcl > $(SYN_BUILD)/sta_$$corner.log 2>&1 \
	    || { tail -n 20 $(SYN_BUILD)/sta_$$corner.log; echo "FAIL timing at $$corner"; exit 1; }; \
	done
	python3 tools/synth_summary.py $(SYN_BUILD) > $(SYN_BUILD)/summary.txt; status=$$?; \
	  cat $(SYN_BUILD)/summary.txt; exit $$status

# Layout of a unit or of the whole top from its synthesized netlist under the stock flow, at the
# slow and fast corners, judged by pnr_check.py from the flow's own reports. The whole top takes
# the netlist of make synth with its units as modules. A hook after the netlist is read has the
# router keep the ports of those modules, and a hook before each stage keeps the floorplan from
# removing the logic behind unit outputs that the top leaves unread, so that the routed netlist
# holds the same units for the equivalence check.
LAYPNR ?= $(shell command -v laypnr)
PNR_UNIT ?= lzf_regs
PNR_CORES ?= 4
PNR_BUILD = $(SYN_BUILD)/pnr/$(PNR_UNIT)
PNR_NETLIST = $(if $(filter $(SYN_TOP),$(PNR_UNIT)),$(SYN_NETLIST),$(PNR_BUILD)/$(PNR_UNIT).v)

.PHONY: pnr
pnr: $(filter $(SYN_NETLIST),$(PNR_NETLIST))
	@test -n "$(LAYPNR)" || { echo "missing tool: router (laypnr)"; exit 1; }
	rm -rf $(addprefix $(PNR_BUILD)/,logs objects reports results)
	mkdir -p $(PNR_BUILD)
	@if [ "$(PNR_NETLIST)" != "$(SYN_NETLIST)" ]; then \
	  echo "synthesis of $(PNR_UNIT)"; \
	  params=$$(SYNTH=$(SYNTH) bash tools/module_params.sh $(PNR_UNIT) $(RTL_F) $(SYN_PARAMS)) \
	    || { echo "FAIL synthesis of $(PNR_UNIT)"; exit 1; }; \
	  $(SYNTH) tools/synth.tcl $(PNR_UNIT) $(RTL_F) $(SYN_SDC) $(PNR_BUILD) $(SYN_RESET) $(SYN_EFFORT) \
	    "" "" "$$params" $(SYN_THREADS) > $(PNR_BUILD)/synth.log 2>&1 \
	    || { tail -n 20 $(PNR_BUILD)/synth.log; echo "FAIL synthesis of $(PNR_UNIT)"; exit 1; }; \
	fi
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/flow/config.mk) \
	  OPENROAD_EXE=$(LAYPNR) POST_SYNTH_TCL=$(abspath tools/pnr_keep_modules.tcl) \
	  PLATFORM_TCL=$(abspath tools/pnr_keep_unread.tcl) \
	  DESIGN_NAME=$(PNR_UNIT) NETLIST=$(abspath $(PNR_NETLIST)) \
	  SDC=$(abspath $(SYN_SDC)) WORK_HOME=$(abspath $(PNR_BUILD)) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_BUILD)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_BUILD)/flow.log; echo "FAIL layout of $(PNR_UNIT)"; exit 1; }
	python3 tools/pnr_check.py $(PNR_BUILD) $(PNR_UNIT) > $(PNR_BUILD)/summary.txt; status=$$?; \
	  cat $(PNR_BUILD)/summary.txt; exit $$status

# Netlist for the sign-off steps below: synthesized again only if a source is newer. RTL_F is set
# after this file is read, so the sources are expanded a second time.
.SECONDEXPANSION:
$(SYN_NETLIST): $$(RTL_F) $$(shell cat $$(RTL_F)) $(SYN_SDC) tools/synth.tcl
	$(syn_run)

# Equivalence of the synthesized netlist with the RTL, one eqcheck job per unit module and one for
# the top's own logic, in which the units are black boxes compared at their pins. The jobs run
# EQUIV_JOBS at a time, each with its own wall-time budget. eqcheck refuses inputs in its working
# folder, so it runs in BUILD with its inputs below. Only exit 0 passes: 1 is a difference, 2 no
# answer within the budget, 3 to 5 a refusal or a crash.
EQCHECK ?= eqcheck
EQUIV_WALL ?= 1800
EQUIV_THREADS ?= 1
EQUIV_JOBS ?= 6
EQUIV_BUILD = $(SYN_BUILD)/equiv
EQUIV_MODULES = $(SYN_UNITS) $(SYN_TOP)
# A unit alone sees inputs that its neighbours never drive, and an x of its RTL can then reach an
# output. lzf_regs reads the hit inputs of three units in a unique case, which is x where two of
# them hit at once, so its job takes an x of the RTL as a don't-care. The top's job, in which those
# units drive the hits, keeps x free.
EQUIV_X_DONT_CARE ?= lzf_regs
# The hints of synthesis describe the flattened design and slow the unit jobs down about sevenfold
# without being needed, so the jobs get none unless a folder below BUILD is named here.
EQUIV_HINTS ?=

# The routed netlist of make pnr PNR_UNIT=lzf_pcmc takes the same path: SIGNOFF_NETLIST=routed.
SIGNOFF_NETLIST ?= synthesized
ifeq ($(SIGNOFF_NETLIST),routed)
SIGNOFF_FILE = $(SYN_BUILD)/pnr/$(SYN_TOP)/results/ihp-sg13g2/$(SYN_TOP)/base/6_final.v
EQUIV_BUILD = $(SYN_BUILD)/equiv_routed
$(SIGNOFF_FILE):
	@echo "FAIL: no routed netlist at $@ (make pnr PNR_UNIT=$(SYN_TOP) writes it)"; exit 1
else
SIGNOFF_FILE = $(SYN_NETLIST)
endif
EQUIV_IN_BUILD = $(patsubst $(BUILD)/%,%,$(EQUIV_BUILD))

# The reference reads the clock-gate wrapper of synthesis, so that both sides hold the kit's gate.
# The split of the routed netlist ties unit input bits that the router left without a driver, and
# that the unit reads nowhere, as in the synthesized netlist (equiv_job.py, reconnect_unread). It
# first drives unit output bits that lost their driver and that nothing in the top reads with the
# constant of synthesis (tie_unread_outputs).
.PHONY: equiv equiv-jobs
equiv: $(SIGNOFF_FILE)
	rm -rf $(EQUIV_BUILD)
	mkdir -p $(EQUIV_BUILD)
	sed 's|^rtl/lzf_clk_gate.sv$$|tools/lzf_clk_gate_sg13g2.sv|' $(RTL_F) > $(EQUIV_BUILD)/rtl.f
	python3 tools/equiv_job.py split $(SIGNOFF_FILE) $(SYN_TOP) $(EQUIV_BUILD) \
	  $(filter-out $(SIGNOFF_FILE),$(SYN_NETLIST)) > $(EQUIV_BUILD)/modules.txt
	@test "$$(cat $(EQUIV_BUILD)/modules.txt)" = "$(sort $(SYN_UNITS)) $(SYN_TOP)" \
	  || { echo "FAIL equivalence: the netlist holds the modules $$(cat $(EQUIV_BUILD)/modules.txt)"; \
	  echo "  and not the units $(sort $(SYN_UNITS)) under $(SYN_TOP)"; exit 1; }
	start=$$(date +%s%N); \
	  $(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) equiv-jobs; \
	  end=$$(date +%s%N); \
	  python3 tools/equiv_summary.py $(EQUIV_BUILD) $$(((end - start) / 1000000)) $(EQUIV_MODULES)

equiv-jobs: $(foreach module,$(EQUIV_MODULES),$(EQUIV_BUILD)/$(module)/status)

# One job: its reference, its job file, then eqcheck. The status file holds the exit code and the
# wall time in ms, and is written whatever the outcome, so that the summary judges every job. The
# reference of a module that has the parameters of the configuration (SYN_PARAMS, such as
# BANKS=2) is elaborated with them, as the top instantiates it, and params.txt records them.
$(EQUIV_BUILD)/%/status:
	@start=$$(date +%s%N); \
	SYNTH=$(SYNTH) bash tools/module_params.sh $* $(RTL_F) $(SYN_PARAMS) \
	  > $(@D)/params.txt 2> $(@D)/ref.log \
	&& $(SYNTH) ref --top $* --lib $(SYN_LIB) -o $(@D)/ref.v --findings $(@D)/findings.txt \
	  $$(for parameter in $$(cat $(@D)/params.txt); do echo "-G $$parameter"; done) \
	  $(if $(filter $(SYN_TOP),$*),$(addprefix --blackbox ,$(SYN_UNITS))) \
	  -f $(EQUIV_BUILD)/rtl.f >> $(@D)/ref.log 2>&1 && ! grep -q '^stop' $(@D)/findings.txt; \
	if [ $$? -ne 0 ]; then status=reference; else \
	  python3 tools/equiv_job.py job --top $* --lib $(SYN_LIB) --out $(EQUIV_IN_BUILD) \
	    --clock clk --wall $(EQUIV_WALL) --threads $(EQUIV_THREADS) \
	    $(addprefix --hints ,$(EQUIV_HINTS)) $(if $(filter $*,$(EQUIV_X_DONT_CARE)),--x-dont-care) \
	    > $(@D)/job.yaml; \
	  (cd $(BUILD) && $(EQCHECK) --config $(EQUIV_IN_BUILD)/$*/job.yaml > $(EQUIV_IN_BUILD)/$*/run.log 2>&1); \
	  status=$$?; fi; \
	end=$$(date +%s%N); \
	echo "$$status $$(((end - start) / 1000000))" > $@; \
	echo "$* exit $$status"

# Top-level tests on the synthesized or routed netlist with the kit's cell models and no timing.
# The netlist's flops start at x and the reset is applied by the testbench, and a checker bound
# to the netlist's ports fails a run whose control outputs are unknown after reset. random_init
# starts the netlist from random two-state values. The two-bank netlist runs the tests of
# dv/tb/top_tests_banks.txt, with the testbench built from dv/tb/banks2.f as in its RTL runs.
CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
NETLIST_CONFIG_LISTS = $(if $(SYN_PARAMS),-f dv/tb/banks$(SYN_BANKS).f)
NETLIST_OUT = $(abspath $(BUILD))/netlist$(if $(SYN_PARAMS),_banks$(SYN_BANKS))_$(SIGNOFF_NETLIST)
ifeq ($(SYN_PARAMS),)
# The feature tests below take seconds on a netlist, random_init about three minutes each.
NETLIST_FEATURE_TESTS = flip_visible_invisible:1 sleep_wake_ar:1 scrub_patrol:1
ifeq ($(SIGNOFF_NETLIST),routed)
NETLIST_TESTS ?= smoke:1 rand_traffic:1 $(NETLIST_FEATURE_TESTS)
else
NETLIST_TESTS ?= smoke:1 rand_traffic:1 rand_traffic:2 $(NETLIST_FEATURE_TESTS) random_init:1 random_init:2
endif
else
NETLIST_TESTS ?= banks_perf_clean:1 rww_random:1 rww_moves_both:1 rww_sleep:1 rww_reset:1
endif

.PHONY: netlist-test
netlist-test: $(SIGNOFF_FILE)
	status=0; for run in $(NETLIST_TESTS); do \
	  SIM="$(SIM) $(SIM_FLAGS)" CELL_MODELS=$(CELL_MODELS) NETLIST=$(SIGNOFF_FILE) \
	    CONFIG_LISTS="$(NETLIST_CONFIG_LISTS)" RANDOM_INIT_OPT="$(call SIM_RANDOM_INIT_OPT,$${run##*:})" \
	    SIM_FAIL_PATTERN='$(SIM_FAIL_PATTERN)' OUT=$(NETLIST_OUT)/$${run%%:*}.$${run##*:} \
	    bash tools/netlist_test.sh $${run%%:*} $${run##*:} || status=1; \
	done; exit $$status
