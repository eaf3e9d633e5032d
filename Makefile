SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.SUFFIXES:

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
JOBS := $(JOBS)
PYTHON ?= python3

TOP := dmt_top
RTL_FILELIST := rtl/dmt.f
MODELS_FILELIST := dv/models.f
SDC := syn/dmt_top.sdc

# every shipped build, as top:filelist[,filelist]
CHECKERS_FILELIST := rtl/checkers.f
LINT_BUILDS := $(TOP):$(RTL_FILELIST) $(TOP):$(RTL_FILELIST),$(CHECKERS_FILELIST)
LINT_WAIVERS := rtl/dmt_lint.vlt

TESTS_LIST := dv/tests.list
# the rows too long for CI, run with TESTS_LIST=$(TESTS_LONG_LIST)
TESTS_LONG_LIST := dv/tests_long.list
KNOWN_FAILURES := dv/known_failures.list
TEST_TIMEOUT ?= 600
TESTS ?=
CAPACITY_LIST := dv/tests_capacity.list
CAPACITY_TIMEOUT ?= 7200

COVERAGE_WAIVERS := dv/coverage_waivers.txt
COVERAGE_PLAN := doc/verification.rst
COVERAGE_TESTS ?= top_* regs_header
# Rows left out of coverage, with the reason for each:
#   top_fill_t4            measures the fill figure of table 4 for make test, takes minutes and
#                          reaches no code that top_fill_t0 leaves out
#   top_reset_x            need a random start state of one module, which Verilator cannot give;
#   top_random_traffic_x   their tests run with a defined start state as top_reset and
#                          top_random_traffic
#   top_churn, top_layout, are the longest rows under coverage (380 to 680 s each on a loaded
#   top_route_reopen,      machine) and, over a full coverage run, reached no line, branch or
#   top_reopen             bin that the other rows left out
#   top_reopen_acl,        measure a target of make test over thousands of operations and are
#   top_acl_capacity_spread, left out to keep CI within its time; whether they reach lines or
#   top_trie_level_full,   branches that the other rows miss was not measured
#   top_trie_all_roots,
#   top_trie_reopen,
#   top_route_pressure_race,
#   top_route_pressure_fragment
#   top_walk_abort,        close the interleaved walks of top_walk_commit and top_walk_stall
#   top_walk_fail          with an ABORT or a failed operation instead of a COMMIT, and are left
#                          out to keep CI within its time; whether they reach lines, branches or
#                          bins that the other rows miss was not measured
#   top_walk_pace_*        time walks under keys at fixed spacings and are left out to keep CI
#                          within its time; whether they reach lines, branches or bins that the
#                          other rows miss was not measured
COVERAGE_SKIP ?= top_fill_t4 top_reset_x top_random_traffic_x top_churn top_layout \
	top_route_reopen top_reopen top_reopen_acl top_acl_capacity_spread top_trie_level_full \
	top_trie_all_roots top_trie_reopen top_route_pressure_race top_route_pressure_fragment \
	top_walk_abort top_walk_fail top_walk_pace_acl top_walk_pace_acl_spacing top_walk_pace_exact \
	top_walk_pace_route top_walk_pace_exact_t0 top_walk_pace_exact_t2 top_walk_pace_exact_t4
# the coverage counters make a test up to twice as slow as in make test
COVERAGE_TIMEOUT ?= 1200

MUTANTS_TABLE := dv/mutants/mutants.tsv
MUTANT_TIMEOUT ?= 600
# limit of each eqy or sby run of the proofs of the rows in state equivalent
EQUIV_TIMEOUT ?= 1800
FAULTS_TABLE := dv/mutants/faults.tsv
FAULTS ?=
# FAULT_CHECKERS=off runs the faults without the bound checkers
FAULT_CHECKERS ?= on

SYNTH_DIR = $(BUILD_DIR)/synth

# macro models: the files of the models' list and the modules they declare
MACRO_MODEL_FILES = $(if $(wildcard $(MODELS_FILELIST)),$(shell \
	sed -e 's://.*::' $(MODELS_FILELIST) | grep -v -e '^[[:space:]]*[-+]' | xargs))
MACRO_NAMES = $(if $(MACRO_MODEL_FILES),$(shell \
	sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$$]*\).*/\1/p' \
	$(MACRO_MODEL_FILES)))

include tools/flow.mk

FORMAL_MK := dv/formal/formal.mk
include $(FORMAL_MK)

MODELS_MK := dv/protocol/models.mk
ifneq ($(wildcard $(MODELS_MK)),)
include $(MODELS_MK)
endif

.PHONY: help check-tools lint test capacity elab model mutants faults synth ci coverage formal pnr pnr-units pnr-gate clean

help:
	@echo "make lint      Verilator -Wall and slang on every shipped build, slang on every testbench"
	@echo "make test      the tests of $(TESTS_LIST) (TESTS='a b' runs some of them)"
	@echo "make capacity  the route table's capacity fills of $(CAPACITY_LIST) (not in CI)"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make mutants   the mutants of $(MUTANTS_TABLE) in state ci, and the equivalence proofs"
	@echo "               of its rows in state equivalent"
	@echo "make faults    the hand-placed faults of $(FAULTS_TABLE) (FAULTS='a b' plants some of them, not in CI)"
	@echo "make ci        lint, test, elab, mutants, formal and coverage, as CI runs them"
	@echo "make check-tools   the tools that make ci needs, with their versions"
	@echo "make model     the protocol models (not in CI)"
	@echo "make synth     full-size synthesis at the slow corner"
	@echo "make coverage  line and branch coverage of rtl/ over the top-level tests and the register test,"
	@echo "               at least 90% of each, and every required bin of the verification plan hit"
	@echo "make formal    the SymbiYosys proofs of dv/formal (make formal-faults plants their faults)"
	@echo "make pnr       synthesis, layout and equivalence of each unit of PNR_UNITS, and the gate-level test"
	@echo "make pnr-units the layout of PNR_UNITS alone, PNR_PARALLEL units at once with PNR_JOBS threads each;"
	@echo "               make pnr-gate the gate-level test alone"
	@echo "make clean     remove $(BUILD_DIR)"
	@echo "Output goes to BUILD_DIR ($(BUILD_DIR)); the tools of each step are listed in tools/README.rst."

lint:
	@mkdir -p $(BUILD_DIR)/lint
	@status=0; number=0; \
	for build in $(LINT_BUILDS); do \
	  number=$$((number + 1)); \
	  top=$${build%%:*}; lists=$${build#*:}; \
	  files="$$(for list in $${lists//,/ }; do printf -- '-f %s ' $$list; done)"; \
	  log=$(BUILD_DIR)/lint/build$$number; \
	  echo "lint: Verilator on $${lists//,/ }"; \
	  verilator --lint-only -Wall --Mdir $$log.obj --top-module $$top \
	    $(LINT_WAIVERS) $$files -f $(MODELS_FILELIST) > $$log.verilator.log 2>&1 || status=1; \
	  grep -v '^- ' $$log.verilator.log || true; \
	  echo "lint: slang on $${lists//,/ }"; \
	  slang -q --top $$top -Wextra -Werror --error-limit 0 $$files -f $(MODELS_FILELIST) \
	    > $$log.slang.log 2>&1 || status=1; \
	  cat $$log.slang.log; \
	done; \
	for build in $$(sed 's/#.*//' $(TESTS_LIST) $(TESTS_LONG_LIST) $(CAPACITY_LIST) | \
	    awk 'NF >= 3 {print $$2 ":" $$3}' | sort -u); do \
	  number=$$((number + 1)); \
	  top=$${build%%:*}; list=$${build#*:}; \
	  log=$(BUILD_DIR)/lint/build$$number; \
	  echo "lint: slang on testbench $$top of $$list, errors only"; \
	  slang -q --top $$top --exclude-ext c --error-limit 0 -f $$list > $$log.slang.log 2>&1 || status=1; \
	  cat $$log.slang.log; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: failed" >&2; exit 1; fi; \
	echo "lint: passed"

test:
	@mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/run_tests.py --tests $(TESTS_LIST) --known $(KNOWN_FAILURES) \
	  --sim '$(SIM_CMD)' --sim-alone '$(SIM_ALONE_CMD)' --random-state '$(SIM_RANDOM_STATE)' \
	  --build $(BUILD_DIR)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(TESTS),--only $(TESTS))

capacity:
	@mkdir -p $(BUILD_DIR)/capacity
	$(PYTHON) dv/run_tests.py --tests $(CAPACITY_LIST) --known $(KNOWN_FAILURES) \
	  --sim '$(SIM_CMD)' --sim-alone '$(SIM_ALONE_CMD)' --random-state '$(SIM_RANDOM_STATE)' \
	  --build $(BUILD_DIR)/capacity --jobs $(JOBS) --timeout $(CAPACITY_TIMEOUT) $(if $(TESTS),--only $(TESTS))

elab:
	@test -f $(MODELS_FILELIST) || { echo "elab: $(MODELS_FILELIST) is missing, so the macros are not declared" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) 2>&1 | tee $(BUILD_DIR)/elab/elab.log
	@echo "elab: passed"

mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS_TABLE) --state ci \
	  --sim '$(SIM_CMD)' --sim-alone '$(SIM_ALONE_CMD)' --random-state '$(SIM_RANDOM_STATE)' \
	  --build $(BUILD_DIR)/mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --equiv-timeout $(EQUIV_TIMEOUT)

faults:
	@mkdir -p $(BUILD_DIR)/faults
	$(PYTHON) dv/mutants/faults.py --table $(FAULTS_TABLE) $(if $(FAULTS),--names $(FAULTS)) \
	  --sim '$(SIM_CMD)' --sim-alone '$(SIM_ALONE_CMD)' --random-state '$(SIM_RANDOM_STATE)' \
	  --build $(BUILD_DIR)/faults --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(filter off,$(FAULT_CHECKERS)),--unbound)

check-tools:
	@missing=0; \
	for tool in $(PYTHON) shuf verilator verilator_coverage slang sby eqy yosys yices-smt2 $(FLOW_CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not on PATH" >&2; missing=1; }; \
	done; \
	if [ $$missing -ne 0 ]; then echo "check-tools: see tools/README.rst for the tools of each step" >&2; exit 1; fi
	@$(PYTHON) --version; verilator --version; slang --version; $(FLOW_CI_VERSIONS)

ci: check-tools lint test elab mutants formal coverage
	@echo "ci: lint, test, elab, mutants, formal and coverage passed"
	@cat $(BUILD_DIR)/test/summary.txt

ifeq ($(wildcard $(MODELS_MK)),)
model:
	@echo "model: $(MODELS_MK) is missing, so there is no protocol model to run" >&2; exit 1
endif

synth:
	@test -f $(SDC) || { echo "synth: $(SDC) is missing" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@$(SYNTH_REPORT)
	@$(SYNTH_TIMING_CHECK) || { echo "synth: the clock of $(SDC) is not met, see $(SYNTH_DIR)/synth.log" >&2; exit 1; }
	@echo "synth: netlist $(SYNTH_DIR)/$(TOP).v, cells and area in $(SYNTH_DIR)/$(TOP).stat"

coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	$(PYTHON) dv/coverage.py --tests $(TESTS_LIST) --known $(KNOWN_FAILURES) \
	  --select $(foreach test,$(COVERAGE_TESTS),'$(test)') \
	  --exclude $(foreach test,$(COVERAGE_SKIP),'$(test)') \
	  --waivers $(COVERAGE_WAIVERS) --plan $(COVERAGE_PLAN) --build $(BUILD_DIR)/coverage \
	  --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT)

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-gate || status=1; \
	cat $(PNR_DIR)/summary.txt; \
	if [ $$status -ne 0 ]; then echo "pnr: failed" >&2; exit 1; fi; \
	echo "pnr: every unit routed clean with met timing and proved equal, and the gate-level test passed"

pnr-units:
	@mkdir -p $(PNR_DIR)
	@$(FLOW_PNR_VERSIONS)
	@rm -f $(PNR_DIR)/summary.txt
	@$(MAKE) --no-print-directory -j $(PNR_PARALLEL) --output-sync=target \
	  $(addprefix pnr-unit-,$(PNR_UNITS))
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  if [ -f $(PNR_DIR)/$$unit/figures.txt ]; then \
	    sed "s/^/$$unit /" $(PNR_DIR)/$$unit/figures.txt >> $(PNR_DIR)/summary.txt; \
	  else \
	    echo "$$unit result missing" >> $(PNR_DIR)/summary.txt; \
	  fi; \
	  grep -qx 'result pass' $(PNR_DIR)/$$unit/figures.txt 2>/dev/null || status=1; \
	  grep -qx 'exit_status 0' $(PNR_DIR)/$$unit/figures.txt 2>/dev/null || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr-units: failed, see $(PNR_DIR)/summary.txt" >&2; exit 1; fi

# A unit that fails does not stop the others. Its result and exit status go to
# its figures, which pnr-units reads.
pnr-unit-%:
	@mkdir -p $(PNR_DIR)
	@start=$$SECONDS; status=0; \
	$(PNR_UNIT_CMD) $* $(PNR_DIR)/$* || status=$$?; \
	mkdir -p $(PNR_DIR)/$*; \
	echo "exit_status $$status" >> $(PNR_DIR)/$*/figures.txt; \
	echo "wall_seconds $$((SECONDS - start))" >> $(PNR_DIR)/$*/figures.txt

# the gate-level test takes the netlist of make synth, which it rebuilds if the RTL is newer
$(SYNTH_DIR)/$(TOP).v: $(shell sed -e 's://.*::' $(RTL_FILELIST)) $(SDC)
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1

pnr-gate: $(SYNTH_DIR)/$(TOP).v
	@mkdir -p $(PNR_GATE_DIR)
	@printf '%s\n' $(PNR_GATE_FILES) '-f dv/gate/gate.f' > $(PNR_GATE_DIR)/gate.f
	$(PYTHON) dv/run_tests.py --tests $(TESTS_LIST) --known /dev/null \
	  --sim '$(PNR_GATE_SIM_CMD)' --random-state '' \
	  --build $(PNR_GATE_DIR)/test --jobs 1 --timeout $(PNR_GATE_TIMEOUT) --only $(PNR_GATE_TEST)

clean:
	rm -rf $(BUILD_DIR)
