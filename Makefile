# Lizardfish-PCMC build: lint, tests, synthesis lint and the ordering models

BUILD ?= build
SEED ?= 1

include tools/tools.mk

RTL_F := rtl/lzf_pcmc.f
CHK_F := dv/chk/checkers.f
PYTHON ?= python3
VENV := $(BUILD)/venv

# Unit testbenches: name, top module, file list
UNIT_TESTS := regs codec front arb pv models pwr scrub arb_banks front_banks

# A unit test named <unit>_banks runs the testbench of <unit> with two banks, from its own file list
unit_top = tb_$(patsubst %_banks,%,$(1))

# Everything CI runs, the README's test command. The quick checks come first. Coverage pulls in
# test-verilator, whose runs it measures, and the proofs and the sign-off of the synthesized
# netlist (its equivalence with the RTL, unit by unit, and two tests on it) run beside the tests.
# No verdict depends on wall time, except that a proof or an equivalence job that runs out of its
# time is undecided and fails. Those two run at normal priority and the tests at lower ones, so
# that a loaded machine slows the tests rather than pushing a proof past its limit. Coverage, whose
# Verilator builds are the longest chain of the run, comes before the other tests, and its two
# top-level models start building beside the quick checks. A model that fails to build there is
# built again and reported by coverage.
ci:
	nice -n 5 $(MAKE) verilator-models & models=$$!; \
	  $(MAKE) -k -j5 lint elab test-sw test-pnr-check test-txn-model $(VENV)/done; first=$$?; \
	  $(MAKE) -k -j2 formal signoff-ci & proofs=$$!; \
	  nice -n 5 $(MAKE) -k coverage & coverage=$$!; \
	  nice -n 10 $(MAKE) -k -j4 test-py test-units test-top test-top-banks mutants; second=$$?; \
	  wait $$proofs; third=$$?; \
	  wait $$coverage; fourth=$$?; \
	  wait $$models; \
	  exit $$((first | second | third | fourth))

.PHONY: ci verilator-models signoff-ci netlist-ci mutants formal coverage coverage-report coverage-expr test-verilator all lint lint-verilator lint-slang test test-units test-top test-top-banks test-long test-py test-sw test-pnr-check test-txn-model elab model model-long clean \
	$(addprefix test-,$(UNIT_TESTS))

all: lint test elab

# Lint every shipped build, with one bank and with two
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module lzf_pcmc
	verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module lzf_pcmc -GBANKS=2

lint-slang:
	slang --top lzf_pcmc -f $(RTL_F) --error-limit=50 -Werror
	slang --top lzf_pcmc -f $(RTL_F) --error-limit=50 -Werror -G BANKS=2

# Synthesis lint, with one bank and with two: latches, loops, undriven and multiply driven nets
elab:
	$(ELAB) -f $(RTL_F)
	$(ELAB) $(call ELAB_PARAM_OPT,BANKS=2) -f $(RTL_F)

# Tests
test: test-py test-sw test-pnr-check test-units test-top test-verilator

$(VENV)/done: dv/py/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/py/requirements.txt
	touch $@

test-py: $(VENV)/done
	mkdir -p $(BUILD)/py
	$(VENV)/bin/python dv/py/check_codec_galois.py --build $(BUILD)/py

# Register header against its spot checks
test-sw:
	mkdir -p $(BUILD)/sw
	$(CC) -O2 -Wall -Wextra -Werror -I sw -o $(BUILD)/sw/test_regs_header dv/model/test_regs_header.c
	$(BUILD)/sw/test_regs_header

# Layout reader against its fixture layout and the faults planted in it
test-pnr-check:
	python3 tools/pnr_check_test.py --work $(BUILD)/pnr_check

# Reference model against its self-check, built with the DPI header that Verilator ships
test-txn-model:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -Wall -Wextra -Werror -I "$$(verilator --getenv VERILATOR_ROOT)/include/vltstd" -I dv/model \
	  -o $(BUILD)/model/lzf_txn_model_test dv/model/lzf_txn_model_test.c dv/model/lzf_txn_model.c
	$(BUILD)/model/lzf_txn_model_test

# C models that a unit testbench links beside its file list
C_codec := dv/model/lzf_codec.c dv/model/lzf_codec_dpi.c

define unit_test
test-$(1):
	mkdir -p $(BUILD)/unit/$(1)
	$(SIM) $(SIM_FLAGS) -f dv/tb/$(1).f $(C_$(1)) $(SIM_TOP_OPT) $(call unit_top,$(1)) $(SIM_SEED_OPT) $(SEED) +seed=$(SEED) \
	  > $(BUILD)/unit/$(1)/run.log 2>&1; status=$$$$?; tail -n 15 $(BUILD)/unit/$(1)/run.log; \
	  grep -q "^PASS" $(BUILD)/unit/$(1)/run.log && [ $$$$status -eq 0 ] || { echo "FAIL test-$(1)"; exit 1; }
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_test,$(t))))

test-units: $(addprefix test-,$(UNIT_TESTS))

# The error-rate test judges its counts with SciPy from the same environment
test-top: $(VENV)/done
	SIM="$(SIM)" BUILD=$(BUILD) bash dv/tb/run_list.sh dv/tb/top_tests.txt

# The tests of the two-bank configuration, in a build of their own
test-top-banks: $(VENV)/done
	SIM="$(SIM)" BUILD=$(BUILD) BANKS=2 bash dv/tb/run_list.sh dv/tb/top_tests_banks.txt

# More seeds of the random, race and power tests, outside CI, three at a time
test-long: $(VENV)/done
	SIM="$(SIM)" BUILD=$(BUILD) bash dv/tb/run_list.sh dv/tb/long_tests.txt 3

# Deliberate test bugs, each applied to a copy of the tree and run by its unit test and its
# top-level test, one row per core
MUTANT_JOBS ?= $(shell nproc)
mutants:
	SIM_FAIL_PATTERN='$(SIM_FAIL_PATTERN)' bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANT_JOBS)

# Every unit testbench and every top-level test of both configurations under Verilator, in one
# build each that also counts coverage. VJOBS runs at once (CI gives it every core).
VJOBS ?= 3

test-verilator: $(VENV)/done
	BUILD=$(BUILD) bash dv/cov/run_tests.sh dv/tb/top_tests.txt dv/cov/units.txt $(VJOBS) dv/tb/top_tests_banks.txt

# The one-bank and two-bank top-level models of test-verilator, side by side on the compile jobs
# that test-verilator gives them, so that CI can build them ahead of their runs
verilator-models:
	jobs=$$(( ($(VJOBS) >= 6 ? $(VJOBS) - 2 : $(VJOBS) - 1) / 2 )); [ $$jobs -ge 1 ] || jobs=1; \
	  BUILD=$(BUILD) BANKS=1 VERILATOR_JOBS=$$jobs VERILATOR_BUILD_ONLY=1 bash dv/tb/run_top.sh smoke 1 verilator & one=$$!; \
	  BUILD=$(BUILD) BANKS=2 VERILATOR_JOBS=$$jobs VERILATOR_BUILD_ONLY=1 bash dv/tb/run_top.sh smoke 1 verilator; two=$$?; \
	  wait $$one; exit $$(( $$? | two ))

# Line and branch coverage of the design and the cover points, from the runs of test-verilator,
# merged and annotated in $(BUILD)/coverage. coverage-report judges the data already there.
coverage: test-verilator
	BUILD=$(BUILD) bash dv/cov/run.sh

coverage-report:
	BUILD=$(BUILD) bash dv/cov/run.sh

# Expression coverage of the units that write pausing changed, from the lists of test-verilator
# run again in a build with --coverage-expr, into $(BUILD)/coverage_expr. It reports the figures
# per file and judges only that every run passed and left its data. Not part of ci.
coverage-expr: $(VENV)/done
	BUILD=$(BUILD) bash dv/cov/run_expr.sh $(VJOBS)

# Sign-off for a release, for each bank count of SIGNOFF_BANKS: the synthesized netlist proven
# equal to the RTL unit by unit, each job within 900 s, and two top-level tests run on it from
# unknown flop values, the tests also where the proof fails. The full set, and the routed netlist,
# run on their own. SYN_BANKS=2 runs any of these targets on the two-bank netlist, in build
# folders of its own.
SIGNOFF_BANKS ?= 1 2

.PHONY: signoff-ci-banks1 signoff-ci-banks2
signoff-ci: $(addprefix signoff-ci-banks,$(SIGNOFF_BANKS))

signoff-ci-banks1 signoff-ci-banks2: signoff-ci-banks%:
	$(MAKE) equiv EQUIV_WALL=900 SYN_BANKS=$*; equiv=$$?; \
	  $(MAKE) netlist-ci SYN_BANKS=$*; netlist=$$?; \
	  exit $$((equiv | netlist))

NETLIST_CI_TESTS = $(if $(filter-out 1,$(SYN_BANKS)),banks_perf_clean:1 rww_random:1,smoke:1 rand_traffic:1)
netlist-ci:
	$(MAKE) netlist-test NETLIST_TESTS="$(NETLIST_CI_TESTS)"

# Proofs of the current scheduler, the arbiter and the wear leveler, up to four tasks at once and
# never more than there are cores. Each task is held to FORMAL_TIMEOUT seconds of wall time and
# fails past it. In CI the proofs share the cores with the test runs, which run at a lower
# priority; there the scheduler's induction has taken up to 1,633 s.
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
FORMAL_TIMEOUT ?= 3000
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) bash dv/formal/run.sh $(BUILD)/formal

# Ordering models, outside CI: the short set within five minutes on one core,
# and the larger runs
model:
	bash dv/murphi/run.sh $(BUILD)/murphi short

model-long:
	bash dv/murphi/run.sh $(BUILD)/murphi long

clean:
	rm -rf $(BUILD)
