# One top-level test under the team simulator, from a random two-state start of the design.
# Included after dv/dv.mk, whose variables give the test, build, seed, knobs and sources.
#
#   make -f dv/dv.mk -f tools/sim.mk poppy-run TEST=<name> SEED=<n> BUILD=large|small

POPPY ?= poppy
POPPY_DIR = $(DV_OUT)/poppy-$(TEST)-$(BUILD)-$(SEED)

.PHONY: poppy-run
poppy-run: $(PROGS)/$(PROGRAM).trace
	@test -n "$(PROGRAM)" || (echo "no test $(TEST) in $(DV_LIST)"; exit 1)
	@mkdir -p $(POPPY_DIR)
	@printf '%s\n' $(SIM_DEFINES:-D%=+define+%) $(filter %sq_pkg.sv,$(RTL_SOURCES)) \
	    $(MODEL_SOURCES) $(TB_SOURCES) $(filter-out %sq_pkg.sv,$(RTL_SOURCES)) \
	    > $(POPPY_DIR)/files.f
	cd $(POPPY_DIR) && $(POPPY) sim -f files.f --top tb --seed $(SEED) \
	    --two-state=random:$(SEED) --two-state-module sq_ifu_$(BUILD) \
	    +trace=$(PROGS)/$(PROGRAM).trace +image=$(PROGS)/$(PROGRAM).image \
	    +test=$(TEST) +build=$(BUILD) +seed=$(SEED) $(KNOBS) $(PLUSARGS) > sim.log 2>&1; status=$$?; \
	    grep -E '^(SQ-TB|MEASURE)' sim.log | tail -40; \
	    if [ $$status -ne 0 ]; then tail -20 sim.log; fi; \
	    exit $$status
