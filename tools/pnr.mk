# Layout rules: gatesyn netlist with stages and its area, the stock flow under laypnr, the report
# check and eqcheck of the routed netlist against the RTL. Included by tools.mk.

LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
PNR_BUILDS ?= small large
PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_CORES ?= 2
EQCHECK_BUDGET_S ?= 3600

.PHONY: tool-pnr tool-pnr-synth-% tool-pnr-flow-% tool-pnr-check-% tool-pnr-eq-%
tool-pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	    if $(MAKE) --no-print-directory tool-pnr-synth-$$build tool-pnr-flow-$$build; then \
	        $(MAKE) --no-print-directory tool-pnr-check-$$build || status=1; \
	        $(MAKE) --no-print-directory tool-pnr-eq-$$build || status=1; \
	    else \
	        echo "FAIL sq_ifu_$$build: no layout"; status=1; \
	    fi; \
	done; \
	exit $$status

# Netlist and stages for the equivalence check, with its flops, macros and cell area
tool-pnr-synth-%:
	@rm -rf $(PNR_DIR)/$*/syn && mkdir -p $(PNR_DIR)/$*/syn
	TMPDIR=/tmp $(GATESYN) --top sq_ifu_$* \
		$(foreach l,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) \
		$(GATESYN_DONT_USE) --threads $(PNR_CORES) --sdc syn/sq_ifu.sdc --same-polarity \
		--stages $(PNR_DIR)/$*/syn/stages --stat $(PNR_DIR)/$*/syn/cells.txt \
		-o $(PNR_DIR)/$*/syn/sq_ifu_$*.v -F $(RTL_DIR)/sq_ifu.f \
		> $(PNR_DIR)/$*/syn/synth.log 2>&1 || { tail -40 $(PNR_DIR)/$*/syn/synth.log; exit 1; }
	@grep -E 'FLOW-040' $(PNR_DIR)/$*/syn/synth.log
	@$(PYTHON) tools/synth_report.py --build $* --top sq_ifu_$* --flat-log $(PNR_DIR)/$*/syn/synth.log \
		--flat-stat $(PNR_DIR)/$*/syn/cells.txt --macro-lib $(ASAP7_MACRO_LIBS) --source "make pnr" \
		> $(PNR_DIR)/$*/syn/synth.txt; status=$$?; cat $(PNR_DIR)/$*/syn/synth.txt; exit $$status

# Stock flow to the final report; the timing of every step goes to flow.log. The router's repair
# otherwise stops early on every path once one path looks out of reach, so PNR_CLOSE_REACHABLE has
# it go on closing the others.
tool-pnr-flow-%:
	@rm -rf $(PNR_DIR)/$*/flow && mkdir -p $(PNR_DIR)/$*/flow
	cd $(PNR_DIR)/$*/flow && /usr/bin/time -f 'flow wall time %e s' \
		$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
		DESIGN_NAME=sq_ifu_$* FLOW_VARIANT=base WORK_HOME=$(PNR_DIR)/$*/flow \
		OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) PNR_CLOSE_REACHABLE=1 \
		SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/syn/sq_ifu_$*.v \
		finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -40 $(PNR_DIR)/$*/flow.log; exit 1; }
	@tail -1 $(PNR_DIR)/$*/flow.log

tool-pnr-check-%:
	$(PYTHON) syn/pnr/check_reports.py --design sq_ifu_$* \
		--flow $(PNR_DIR)/$*/flow --variant base --synth-area $(PNR_DIR)/$*/syn/synth.txt \
		> $(PNR_DIR)/$*/check.txt; \
	status=$$?; cat $(PNR_DIR)/$*/check.txt; exit $$status

# Routed netlist against the RTL; eqcheck wants its inputs one folder below its working folder
PNR_EQ_LIBS = $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)

tool-pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	TMPDIR=/tmp $(GATESYN) ref --top sq_ifu_$* \
		$(foreach l,$(PNR_EQ_LIBS),--lib $(l)) \
		--findings $(PNR_DIR)/$*/eq/in/findings.txt \
		-o $(PNR_DIR)/$*/eq/in/ref.v -F $(RTL_DIR)/sq_ifu.f \
		> $(PNR_DIR)/$*/eq/ref.log 2>&1 || { tail -20 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	cp $(PNR_DIR)/$*/flow/results/asap7/sq_ifu_$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	cp -rl $(PNR_DIR)/$*/syn/stages $(PNR_DIR)/$*/eq/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'sq_ifu_$*'"; \
	   echo "verilog_design2_top: 'sq_ifu_$*'"; \
	   echo "liberty_files:"; \
	   for lib in $(PNR_EQ_LIBS); do echo "  - '$$lib'"; done; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQCHECK_BUDGET_S)"; } > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && /usr/bin/time -f 'eqcheck wall time %e s' \
		$(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; tail -5 $(PNR_DIR)/$*/eq/eqcheck.log; \
	if [ $$status -eq 0 ]; then echo "sq_ifu_$*: routed netlist equal to the RTL (eqcheck exit 0)"; \
	else echo "sq_ifu_$*: equivalence not proved (eqcheck exit $$status)"; exit 1; fi
