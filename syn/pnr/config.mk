# Layout of one Squall-IFU build on ASAP7 with the stock flow. The make rule gives DESIGN_NAME
# (sq_ifu_large or sq_ifu_small) and the synthesized netlist as SYNTH_NETLIST_FILES.
export PLATFORM = asap7
export DESIGN_NAME ?= sq_ifu_small
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SDC_FILE = $(dir $(DESIGN_CONFIG))sq_ifu_pnr.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC

# Macros
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement. 55 % gives the large build a 432 um die, which keeps the back-end
# redirect's wires into the SRAM addresses short enough for the clock and still routes cleanly.
export CORE_UTILIZATION ?= 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Timing repair
# Repair aims 60 ps past zero because, in the first layouts, detailed routing took 30 to 35 ps of
# hold slack and about 65 ps of setup slack from what the repair saw after global routing.
export HOLD_SLACK_MARGIN ?= 60
export SETUP_SLACK_MARGIN ?= 60

# Per-corner slack and routed-net counts for the report checker
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_checks.tcl
