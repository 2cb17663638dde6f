export PLATFORM = asap7
export DESIGN_NAME ?= bfs_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../$(DESIGN_NAME).sdc)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# The memory collar and the core wrapper have several hundred ports for fewer
# than 2,000 cells, so their dies are sized for the pins, not for the cells.
ifeq ($(DESIGN_NAME),bfs_top)
export CORE_UTILIZATION = 45
else
export CORE_UTILIZATION = 10
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# repair every failing end, setup and hold
export TNS_END_PERCENT = 100

# slack per corner and clock, cells, area and unrouted nets
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))signoff.tcl)
