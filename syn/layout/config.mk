export PLATFORM = asap7
export DESIGN_NAME = bfs_top
export DESIGN_NICKNAME = bfs_top

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../bfs_top.sdc)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# repair every failing end, setup and hold
export TNS_END_PERCENT = 100

# slack per corner and clock, cells, area and unrouted nets
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))signoff.tcl)
