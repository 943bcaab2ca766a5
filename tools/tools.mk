# Team tool rules: elaboration check and synthesis (gatesyn), simulation (poppy).
# Included by the top Makefile, which sets RTL_DIR, BUILD_DIR and SRAM_MODELS.

GATESYN ?= gatesyn
POPPY ?= poppy
STA ?= sta
STA_PATHS ?= 50

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib)
GATESYN_DONT_USE := --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
# Buffer trees to register and macro data pins are built in synthesis, not left to layout, so
# that the static timer sees the loads of the macro address and data nets.
GATESYN_FIGURES := --figures 'pin_trees 16'

# Units of the per-unit split, by instance path below the core, the core first. Each is kept as a
# module (sq_ and the instance name without u_) in the second synthesis run.
SYNTH_UNITS := u_ifu u_bpu u_bpu.u_bim u_bpu.u_btb u_bpu.u_hist u_bpu.u_ind u_bpu.u_loop \
	u_bpu.u_ras u_bpu.u_sc u_bpu.u_tage u_bpu.u_ubtb u_decode u_f2_reg u_fetch u_fetch.u_icache \
	u_fetch.u_itlb u_fetch.u_uopc u_ftq u_pd_align u_pd_align.u_align u_pd_align.u_predecode \
	u_regs u_uopq
SYNTH_KEEP := $(foreach u,$(SYNTH_UNITS),--keep sq_$(patsubst u_%,%,$(lastword $(subst ., ,$(u)))))

# One synthesis run of build $(1) at the slow corner; $(2) holds the extra options
gatesyn-run = PRE_LAYOUT_TIMING=1 TMPDIR=/tmp $(GATESYN) --top sq_ifu_$(1) \
	$(foreach l,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) \
	$(GATESYN_DONT_USE) $(GATESYN_FIGURES) --threads $(NPROC) --sdc syn/sq_ifu.sdc --same-polarity \
	$(2) -F $(RTL_DIR)/sq_ifu.f

# elab: the whole design is read and built; latches, combinational loops, undriven and
# multiply driven nets are refused. The macro models are trusted stand-ins for the library cells.
.PHONY: tool-elab-%
tool-elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$*
	$(GATESYN) lint --top sq_ifu_$* --rules chip --no-latches \
		$(foreach f,$(SRAM_MODELS),--ours $(f)) \
		--lists $(BUILD_DIR)/elab/$*/ -F $(RTL_DIR)/sq_ifu.f \
		> $(BUILD_DIR)/elab/$*/lint.log 2>&1 || { cat $(BUILD_DIR)/elab/$*/lint.log; exit 1; }
	@grep -E '^(ERROR|Warning)' $(BUILD_DIR)/elab/$*/lint.log || true
	@tools/check_elab.sh $(BUILD_DIR)/elab/$*/lint.log

# synth: full-size flat synthesis at the slow corner. Its register count is the flop figure and
# its cell report gives the macro and standard-cell area. A second run keeps the unit modules, and
# its cell report gives the split per unit, beside the flat figures. The flat netlist is then timed
# by the static timer against the same constraints. All run before placement, which the
# constraints are told by PRE_LAYOUT_TIMING.
.PHONY: tool-synth-%
tool-synth-%:
	@mkdir -p $(BUILD_DIR)/syn/$*
	$(call gatesyn-run,$*,-o $(BUILD_DIR)/syn/$*/sq_ifu_$*.v --stat $(BUILD_DIR)/syn/$*/cells.txt) \
		> $(BUILD_DIR)/syn/$*/synth.log 2>&1 || { tail -40 $(BUILD_DIR)/syn/$*/synth.log; exit 1; }
	$(call gatesyn-run,$*,$(SYNTH_KEEP) --stat $(BUILD_DIR)/syn/$*/unit_cells.txt) \
		> $(BUILD_DIR)/syn/$*/synth_units.log 2>&1 || { tail -40 $(BUILD_DIR)/syn/$*/synth_units.log; exit 1; }
	@$(PYTHON) tools/synth_report.py --build $* --top sq_ifu_$* --flat-log $(BUILD_DIR)/syn/$*/synth.log \
		--flat-stat $(BUILD_DIR)/syn/$*/cells.txt --hier-stat $(BUILD_DIR)/syn/$*/unit_cells.txt \
		--macro-lib $(ASAP7_MACRO_LIBS) --units $(SYNTH_UNITS) > $(BUILD_DIR)/syn/$*/synth.txt; \
		status=$$?; cat $(BUILD_DIR)/syn/$*/synth.txt; exit $$status
	@PRE_LAYOUT_TIMING=1 STA_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" \
		STA_NETLIST=$(BUILD_DIR)/syn/$*/sq_ifu_$*.v STA_TOP=sq_ifu_$* STA_SDC=syn/sq_ifu.sdc \
		STA_PATHS=$(STA_PATHS) \
		$(STA) -no_init -no_splash -exit syn/sta.tcl > $(BUILD_DIR)/syn/$*/sta.rpt 2>&1 \
		|| { tail -20 $(BUILD_DIR)/syn/$*/sta.rpt; exit 1; }
	@syn/check_sta.sh $(BUILD_DIR)/syn/$*/sta.rpt $*

# One test under the team simulator
.PHONY: tool-sim
tool-sim:
	$(POPPY) sim -f $(SIM_FILES) --top $(SIM_TOP) --seed $(SEED) $(SIM_ARGS)

# The rows of the top-level list tagged +team_sim under the team simulator
.PHONY: tool-top-sim
tool-top-sim:
	DV_OUT=$(BUILD_DIR)/dv RUN_TARGET="-f tools/sim.mk poppy-run" BUILD_SIM=0 ROW_TAG=+team_sim \
		dv/run_top.sh $(BUILD_DIR)/dv-team

# The benches of the formal harnesses under the team simulator, one line each in
# dv/formal/benches.list
FORMAL_SEED ?= 1

.PHONY: tool-formal-sim
tool-formal-sim:
	@mkdir -p $(BUILD_DIR)/formal-sim/team
	@grep -vE '^[[:space:]]*(#|$$)' dv/formal/benches.list | { \
	    status=0; passed=0; failed=0; \
	    while read -r name top params flist; do \
	        dir=$(BUILD_DIR)/formal-sim/team/$$name; mkdir -p $$dir; \
	        [ "$$params" = "-" ] && params=""; \
	        if (cd $$dir && $(POPPY) sim -F $(abspath dv/formal)/$$flist --top $$top $$params \
	            --seed $(FORMAL_SEED) +seed=$(FORMAL_SEED) > sim.log 2>&1) && \
	            grep -q '^FORMAL-TB .* PASS' $$dir/sim.log; then \
	            echo "PASS $$name (team simulator)"; passed=$$((passed + 1)); \
	        else \
	            echo "FAIL $$name (team simulator, see $$dir/sim.log)"; \
	            failed=$$((failed + 1)); status=1; \
	        fi; \
	    done; \
	    echo "formal benches under the team simulator: $$passed passed, $$failed failed"; \
	    [ $$passed -gt 0 ] && exit $$status; exit 1; }

include tools/gate.mk
include tools/pnr.mk
