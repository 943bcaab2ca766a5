# Squall-IFU
RTL_DIR ?= rtl
BUILD_DIR ?= build
NPROC ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
# make test instruments the design, so make coverage reads what the test runs left
COVERAGE ?= 1

BUILDS := large small
SRAM_MODELS := dv/models/sram/sq_sram_model.sv $(filter-out dv/models/sram/sq_sram_model.sv,$(wildcard dv/models/sram/*.sv))
LINT_WAIVERS := $(RTL_DIR)/lint/waivers.vlt

.PHONY: all lint elab synth test test-summary unit top coverage formal mutants gate ref-mpki pnr ci
all: lint elab test

include tools/tools.mk

# Lint: Verilator -Wall and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))
lint-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_DIR)/sq_ifu.f $(SRAM_MODELS) --top-module sq_ifu_$*
	$(SLANG) -q -F $(RTL_DIR)/sq_ifu.f $(SRAM_MODELS) --top sq_ifu_$*
	@echo "lint: sq_ifu_$* clean under Verilator -Wall and slang"

# Elaboration by the synthesis tool
elab: $(addprefix tool-elab-,$(BUILDS))

# Full-size synthesis and flop count
synth: $(addprefix tool-synth-,$(BUILDS))

# Gate-level test: synthesized netlists run top-level rows from unknown values
gate: tool-gate

# Synthesis, placement and routing of each build at both corners, the report check and the
# equivalence of the routed netlist with the RTL. It runs outside CI and takes a while.
pnr: tool-pnr

# Unit tests (Verilator), one line per test in dv/unit/tests.list
unit:
	COVERAGE=$(COVERAGE) dv/run_unit.sh $(BUILD_DIR)/unit

# Top-level tests, every row of dv/tests/list
top:
	COVERAGE=$(COVERAGE) dv/run_top.sh $(BUILD_DIR)/dv

# Unit tests, the top-level list under Verilator and its tagged rows under the team simulator. Under
# make -j the three run side by side and share its job slots.
TEST_RESULTS = $(BUILD_DIR)/unit/results.txt $(BUILD_DIR)/dv/results.txt $(BUILD_DIR)/dv-team/results.txt
test:
	@$(MAKE) --no-print-directory -k unit top tool-top-sim; status=$$?; \
	$(MAKE) --no-print-directory test-summary || status=1; \
	exit $$status

test-summary:
	@for results in $(TEST_RESULTS); do \
	    test -s $$results || { echo "FAIL no results in $$results"; exit 1; }; done; \
	passed=$$(cat $(TEST_RESULTS) | grep -c '^PASS'); \
	failed=$$(cat $(TEST_RESULTS) | grep -c '^FAIL'); \
	known=$$(cat $(TEST_RESULTS) | grep -c '^KNOWN'); \
	echo "measured targets:"; cat $(BUILD_DIR)/dv/measures.txt; \
	grep -h '^KNOWN' $(TEST_RESULTS) || true; \
	echo "$$passed passed, $$failed failed, $$known known to fail"

# Line and branch coverage of rtl/ and the corner cases, from the runs of make test. A total under
# the target, a corner case that no row reached, missing data, a failed row or an unreadable
# report fails.
coverage:
	$(PYTHON) dv/cov/report.py --build $(BUILD_DIR) --exclusions dv/cov/exclusions.txt --target 90

# Proofs of the formal harnesses, then their benches under Verilator and the team simulator
formal:
	@status=0; \
	dv/formal/run.sh $(BUILD_DIR)/formal || status=1; \
	dv/formal/run_sim.sh $(BUILD_DIR)/formal-sim/verilator || status=1; \
	$(MAKE) --no-print-directory tool-formal-sim || status=1; \
	exit $$status

# Deliberate one-line faults of dv/mutants/table.tsv, each on a copy of the tree
mutants:
	MUTANT_OUT=$(abspath $(BUILD_DIR))/mutants dv/mutants/run.sh --ci

# Conditional MPKI of the reference model and of the gshare of equal storage on the committed
# trace of each program, both builds, with instant update. A program and build whose MPKI row has
# run also gets the figures at the design's update timing, from the timing file that the row left
# in its run folder (REF_TIMINGS). It reports figures and checks no limit.
REF_PROGRAMS := sort interp recurse twosite threebr bytecode treewalk dispatch bankloop databranch \
    deeprec bigloop loopcount looplong loopskip scbias
REF_TRACES := $(REF_PROGRAMS:%=$(BUILD_DIR)/dv/progs/%.trace)
REF_COMMA := ,
REF_EMPTY :=
REF_SPACE := $(REF_EMPTY) $(REF_EMPTY)
REF_TIMINGS ?= $(wildcard $(BUILD_DIR)/dv/run/*/*.timing)
ref-mpki:
	$(MAKE) --no-print-directory -f dv/dv.mk DV_OUT=$(abspath $(BUILD_DIR))/dv $(abspath $(REF_TRACES))
	$(VERILATOR) --binary -O3 -Wno-fatal -Wno-lint -Wno-style --top-module tb_ref_trace \
	    -f dv/ref/tb_ref_trace.f -Mdir $(BUILD_DIR)/ref -o Vtb_ref_trace -j $(NPROC) \
	    > $(BUILD_DIR)/ref-build.log 2>&1 || (tail -20 $(BUILD_DIR)/ref-build.log; exit 1)
	$(BUILD_DIR)/ref/Vtb_ref_trace +traces=$(subst $(REF_SPACE),$(REF_COMMA),$(REF_TRACES)) \
	    +timings=$(subst $(REF_SPACE),$(REF_COMMA),$(strip $(REF_TIMINGS))) | grep '^REF-'

# CI: every stage at once under make -j, with its output printed whole when it ends and its wall
# time and exit status in $(CI_DIR)/STAGE.time. The coverage report waits for the tests, and the
# mutants, which run on copies of the tree, wait for the tests to pass.
CI_DIR = $(BUILD_DIR)/ci
CI_STAGES := top unit team formal lint elab coverage mutants
ci-stage = +@mkdir -p $(CI_DIR); start=$$(date +%s); { $(2); } > $(CI_DIR)/$(1).log 2>&1; status=$$?; \
	echo "$(1) $$(( $$(date +%s) - start )) $$status" > $(CI_DIR)/$(1).time; cat $(CI_DIR)/$(1).log
ci-passed = grep -qx '$(1) [0-9]* 0' $(CI_DIR)/$(1).time

.PHONY: $(CI_STAGES:%=ci-%)
ci: $(CI_STAGES:%=ci-%)
ci-lint ci-elab ci-unit ci-top ci-formal:
	$(call ci-stage,$(@:ci-%=%),$(MAKE) --no-print-directory $(@:ci-%=%))
ci-team:
	$(call ci-stage,team,$(MAKE) --no-print-directory tool-top-sim)
ci-coverage: ci-unit ci-top
	$(call ci-stage,coverage,$(MAKE) --no-print-directory coverage)
ci-mutants: ci-unit ci-top ci-team
	$(call ci-stage,mutants,if $(call ci-passed,unit) && $(call ci-passed,top) && $(call ci-passed,team); \
	    then $(MAKE) --no-print-directory mutants; else echo "mutants: not run because the tests failed"; false; fi)
