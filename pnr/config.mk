PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# the netlist comes from synthesis, which the flow only copies
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/constraints.sdc

# macros of each unit, as the RAM wrapper maps its arrays
macros_classifier = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32
macros_inbound    = fakeram7_256x256
macros_grant      = fakeram7_256x256 fakeram7_64x256
macros_outbound   = fakeram7_256x256 fakeram7_128x64 fakeram7_256x32
macros_txsched    = fakeram7_256x256 fakeram7_64x256
macros_timer      = fakeram7_2048x39
macros_host       = fakeram7_256x256

export ADDITIONAL_LEFS = $(foreach macro,$(macros_$(PNR_UNIT)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(macros_$(PNR_UNIT)),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
utilization_default = 45
density_default     = 0.60
aspect_default      = 1

# the timer's 2048-word macro is taller than a square core of its area
aspect_timer = 2

# hold padding on the scheduler's input paths crowds its rows at the default density
utilization_txsched = 35
density_txsched     = 0.50

# the outbound table's port paths into the deadline adders need the same room
utilization_outbound = 35
density_outbound     = 0.50

# the inbound state's hold padding on the timebase input paths needs the same room
utilization_inbound = 35
density_inbound     = 0.50

export CORE_UTILIZATION  = $(or $(utilization_$(PNR_UNIT)),$(utilization_default))
export PLACE_DENSITY     = $(or $(density_$(PNR_UNIT)),$(density_default))
export CORE_ASPECT_RATIO = $(or $(aspect_$(PNR_UNIT)),$(aspect_default))
export CORE_MARGIN       = 2
export MACRO_PLACE_HALO  = 2 2

# hooks
export PRE_CTS_TCL           = $(PNR_DIR)/pre_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl
