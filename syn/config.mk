SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN          ?= cmb_top_small
export DESIGN_NAME      = $(DESIGN)
export DESIGN_NICKNAME  = $(DESIGN)
export PLATFORM         = asap7

export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(SYN_DIR)/cmb.sdc

# slow and fast corners
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.65

# repair every failing end, not only the worst share
export TNS_END_PERCENT  = 100

# resets are timed from the clock tree on
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)/pre_place.tcl
export PRE_GLOBAL_PLACE_TCL  = $(SYN_DIR)/pre_place.tcl
export PRE_CTS_TCL           = $(SYN_DIR)/post_place.tcl

# figures by corner for the layout report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corners.tcl

# hub: the repair store is placed as its macro
ifneq ($(filter cmb_hub_top%,$(DESIGN)),)
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fakeram.*
endif
