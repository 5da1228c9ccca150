# Lizardfish-PCMC build: lint, tests, synthesis lint and the ordering models

BUILD ?= build
SEED ?= 1

include tools/tools.mk

RTL_F := rtl/lzf_pcmc.f
CHK_F := dv/chk/checkers.f
PYTHON ?= python3
VENV := $(BUILD)/venv

# Unit testbenches: name, top module, file list
UNIT_TESTS := regs codec front arb pv models pwr scrub

# Everything CI runs, the README's test command. The codec check runs first and alone, because it
# holds itself to a run-time limit. The proofs run beside the tests. Sign-off (signoff-ci) and
# coverage join it once every unit runs at the top level.
ci:
	$(MAKE) -k lint elab test-py; first=$$?; \
	  $(MAKE) -k -j5 test-units test-top test-verilator mutants formal; second=$$?; \
	  exit $$((first | second))

.PHONY: ci signoff-ci mutants formal coverage test-verilator all lint lint-verilator lint-slang test test-units test-top test-long test-py elab model clean \
	$(addprefix test-,$(UNIT_TESTS))

all: lint test elab

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module lzf_pcmc

lint-slang:
	slang --top lzf_pcmc -f $(RTL_F) --error-limit=50 -Werror

# Synthesis lint: latches, loops, undriven and multiply driven nets
elab:
	$(ELAB) -f $(RTL_F)

# Tests
test: test-py test-units test-top test-verilator

$(VENV)/done: dv/py/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/py/requirements.txt
	touch $@

test-py: $(VENV)/done
	mkdir -p $(BUILD)/py
	$(VENV)/bin/python dv/py/check_codec_galois.py --build $(BUILD)/py

# C models that a unit testbench links beside its file list
C_codec := dv/model/lzf_codec.c dv/model/lzf_codec_dpi.c

define unit_test
test-$(1):
	mkdir -p $(BUILD)/unit/$(1)
	$(SIM) $(SIM_FLAGS) -f dv/tb/$(1).f $(C_$(1)) $(SIM_TOP_OPT) tb_$(1) $(SIM_SEED_OPT) $(SEED) +seed=$(SEED) \
	  > $(BUILD)/unit/$(1)/run.log 2>&1; status=$$$$?; tail -n 15 $(BUILD)/unit/$(1)/run.log; \
	  grep -q "^PASS" $(BUILD)/unit/$(1)/run.log && [ $$$$status -eq 0 ] || { echo "FAIL test-$(1)"; exit 1; }
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_test,$(t))))

test-units: $(addprefix test-,$(UNIT_TESTS))

# The error-rate test judges its counts with SciPy from the same environment
test-top: $(VENV)/done
	SIM="$(SIM)" BUILD=$(BUILD) bash dv/tb/run_list.sh dv/tb/top_tests.txt

# More seeds of the random, race and power tests, outside CI, three at a time
test-long: $(VENV)/done
	SIM="$(SIM)" BUILD=$(BUILD) bash dv/tb/run_list.sh dv/tb/long_tests.txt 3

# Deliberate test bugs, each applied to a copy of the tree and run by its unit test and its
# top-level test, one row per core
MUTANT_JOBS ?= $(shell nproc)
mutants:
	SIM_FAIL_PATTERN='$(SIM_FAIL_PATTERN)' bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANT_JOBS)

# The top-level testbench also builds and runs under Verilator, which is what measures coverage
VERILATOR_TESTS := smoke rand_traffic random_init

test-verilator:
	status=0; for t in $(VERILATOR_TESTS); do \
	  BUILD=$(BUILD) bash dv/tb/run_top.sh $$t 1 verilator || status=1; done; exit $$status

# Line and branch coverage of the design under Verilator, outside CI: the top-level tests of
# dv/cov/cov_tests.txt and the unit testbenches of dv/cov/cov_units.txt, merged and annotated
# in $(BUILD)/coverage
coverage: $(VENV)/done
	BUILD=$(BUILD) bash dv/cov/run.sh dv/cov/cov_tests.txt dv/cov/cov_units.txt 2

# Sign-off for a release: the synthesized netlist proven equal to the RTL, and two top-level tests
# run on it from unknown flop values. The full set, and the routed netlist, run on their own.
signoff-ci:
	$(MAKE) equiv EQUIV_WALL=900
	$(MAKE) netlist-test NETLIST_TESTS="smoke:1 rand_traffic:1"

# Proofs of the current scheduler and the wear leveler, every task at once
FORMAL_JOBS ?= 4
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(BUILD)/formal

# Ordering models, outside CI
model:
	bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
