# Top-level simulation: test programs, ISA-simulator traces, the Verilator testbench and test runs
#
#   make -f dv/dv.mk run TEST=<name> SEED=<n> BUILD=large|small
#   make -f dv/dv.mk regress [BUILD=large|small]
#
# TEST names a row of dv/tests/list. Outputs go under DV_OUT. RTL_DIR may point to a copy of rtl/.
# COVERAGE=1 builds the testbench with the design instrumented for line and branch coverage, and
# each run then leaves coverage.dat in its run folder.

DV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DV_OUT ?= $(DV_ROOT)/build/dv
RTL_DIR ?= $(DV_ROOT)/rtl
RTL_F ?= $(RTL_DIR)/sq_ifu.f
DV_LIST ?= $(DV_ROOT)/dv/tests/list
CASES := $(DV_ROOT)/dv/tests/cases
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
COVERAGE ?= 0

# Row of the test list: name program build seed knobs...
TEST ?= sort
DV_ROW := $(shell awk '$$1 == "$(TEST)" { print; exit }' $(DV_LIST) 2>/dev/null)
PROGRAM ?= $(word 2,$(DV_ROW))
ifeq ($(origin BUILD),undefined)
BUILD := $(or $(word 3,$(DV_ROW)),large)
endif
ifeq ($(origin SEED),undefined)
SEED := $(or $(word 4,$(DV_ROW)),1)
endif
KNOBS ?= $(wordlist 5,100,$(DV_ROW))
# Plusargs added to the row's knobs, for example PLUSARGS=+mpki_by_pc=10
PLUSARGS ?=

# Toolchain and ISA simulator
RISCV_GCC ?= riscv64-unknown-elf-gcc
VENV := $(DV_OUT)/venv
SPIKE := $(VENV)/bin/spike
CFLAGS_RV := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -static -nostdlib -nostartfiles \
    -ffreestanding -fno-builtin -fno-tree-loop-distribute-patterns -Wl,--no-warn-rwx-segments
SPIKE_FLAGS := --isa=rv64gc -m0x80000000:0x400000 --log-commits
PROGS := $(DV_OUT)/progs

# Testbench build per configuration and RTL folder
SIM_TAG := $(if $(filter $(abspath $(RTL_DIR)),$(DV_ROOT)/rtl),,-$(subst /,_,$(abspath $(RTL_DIR))))
SIM_DIR := $(DV_OUT)/sim-$(BUILD)$(SIM_TAG)$(if $(filter 1,$(COVERAGE)),-cov,)
SIM := $(SIM_DIR)/Vtb
SIM_DEFINES := $(if $(filter small,$(BUILD)),-DSQ_SMALL,)
COV_SCOPE := $(if $(filter 1,$(COVERAGE)),$(DV_ROOT)/dv/cov/scope.vlt,)
VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
    --x-initial unique --top-module tb $(SIM_DEFINES) $(if $(COV_SCOPE),--coverage-line $(COV_SCOPE),)
# The C++ build is a make of its own, which takes its jobs from a calling make -j, or else JOBS
SIM_MAKE_JOBS = $(if $(findstring --jobserver-auth=,$(MAKEFLAGS)),,-j $(JOBS))
# The unit benches' levels: they halve the compile time of -Os, and the rows run as fast
SIM_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_SOURCES := $(shell sed -e 's|^|$(DV_ROOT)/|' $(DV_ROOT)/dv/tb.f)
MODEL_SOURCES := $(wildcard $(DV_ROOT)/dv/models/sram/*.sv)
RTL_SOURCES = $(shell sed -e '/^\s*$$/d' -e '/^\s*\(#\|\/\/\)/d' -e 's|^\([^/+-]\)|$(dir $(RTL_F))\1|' $(RTL_F))

RUN_DIR := $(DV_OUT)/run/$(TEST)-$(BUILD)-$(SEED)

.PHONY: run regress dv-tools dv-sim dv-clean
.SECONDARY:

dv-tools: $(SPIKE)
	@command -v $(RISCV_GCC) >/dev/null || apt-get install -y -qq gcc-riscv64-unknown-elf
	@command -v dtc >/dev/null || apt-get install -y -qq device-tree-compiler

$(SPIKE):
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install -q spike
	@test -x $@

$(PROGS)/%.elf: $(CASES)/%.c $(CASES)/common/crt0.S $(CASES)/common/link.ld | dv-tools
	@mkdir -p $(@D)
	$(RISCV_GCC) $(CFLAGS_RV) -T $(CASES)/common/link.ld $(CASES)/common/crt0.S $< -o $@

$(PROGS)/%.elf: $(CASES)/%.S $(CASES)/common/crt0.S $(CASES)/common/link.ld | dv-tools
	@mkdir -p $(@D)
	$(RISCV_GCC) $(CFLAGS_RV) -T $(CASES)/common/link.ld $(CASES)/common/crt0.S $< -o $@

# The ISA simulator's exit code is the program's own result check
$(PROGS)/%.trace: $(PROGS)/%.elf $(DV_ROOT)/dv/tb/spike_trace.py | dv-tools
	$(SPIKE) $(SPIKE_FLAGS) $< 2> $@.$$$$.log; \
	    $(PYTHON) $(DV_ROOT)/dv/tb/spike_trace.py $< $@.$$$$.log $@.$$$$.tmp $@.$$$$.image && \
	    mv $@.$$$$.image $(PROGS)/$*.image && mv $@.$$$$.tmp $@; status=$$?; rm -f $@.$$$$.*; exit $$status

$(SIM): $(TB_SOURCES) $(MODEL_SOURCES) $(RTL_F) $(RTL_SOURCES) $(COV_SCOPE)
	@mkdir -p $(SIM_DIR)
	{ $(VERILATOR) $(VFLAGS) -Mdir $(SIM_DIR) -o Vtb $(filter %sq_pkg.sv,$(RTL_SOURCES)) \
	    $(MODEL_SOURCES) $(TB_SOURCES) $(filter-out %sq_pkg.sv,$(RTL_SOURCES)) && \
	    $(MAKE) --no-print-directory -C $(SIM_DIR) -f Vtb.mk $(SIM_MAKE_JOBS) $(SIM_OPT); } > $(SIM_DIR)/build.log 2>&1 \
	    || (tail -40 $(SIM_DIR)/build.log; exit 1)

dv-sim: $(SIM)

run: $(SIM) $(PROGS)/$(PROGRAM).trace
	@test -n "$(PROGRAM)" || (echo "no test $(TEST) in $(DV_LIST)"; exit 1)
	@mkdir -p $(RUN_DIR)
	@rm -f $(RUN_DIR)/coverage.dat
	cd $(RUN_DIR) && $(SIM) +trace=$(PROGS)/$(PROGRAM).trace +image=$(PROGS)/$(PROGRAM).image \
	    +test=$(TEST) +build=$(BUILD) +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    $(KNOBS) $(PLUSARGS) > sim.log 2>&1; status=$$?; \
	    grep -E '^(SQ-TB|MEASURE)' sim.log | tail -40; \
	    if [ $$status -ne 0 ]; then grep -E 'Error|ERROR|Assertion' sim.log | head -20; fi; \
	    exit $$status

# Every row of the list for one build, one after the other, with a closing count
regress:
	@mkdir -p $(DV_OUT); pass=0; fail=0; failed=""; \
	for name in $$(awk '!/^#/ && NF >= 4 && $$3 == "$(BUILD)" { print $$1 }' $(DV_LIST)); do \
	    if $(MAKE) --no-print-directory -f $(DV_ROOT)/dv/dv.mk run TEST=$$name \
	        > $(DV_OUT)/regress-$$name.log 2>&1; then \
	        pass=$$((pass + 1)); echo "PASS $$name"; \
	    else fail=$$((fail + 1)); failed="$$failed $$name"; echo "FAIL $$name"; fi; \
	    grep '^MEASURE' $(DV_OUT)/regress-$$name.log || true; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

dv-clean:
	rm -rf $(DV_OUT)/sim-* $(DV_OUT)/run $(PROGS)
