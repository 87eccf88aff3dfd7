PNR_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(PNR_DIR)/../..)

# DESIGN
export PLATFORM         = asap7
export DESIGN_NAME      = bslc_slice
export DESIGN_NICKNAME  = bslc_slice_128k

# NETLIST AND CONSTRAINTS
# The slice is laid out at ROWS=128 from the gate netlist of synthesis, which
# the caller names in SLICE_NETLIST.
export SYNTH_NETLIST_FILES = $(SLICE_NETLIST)
export SDC_FILE            = $(REPO_DIR)/syn/constraints/bslc_slice.sdc

# MACROS
MACRO_NAMES = $(basename $(notdir $(wildcard $(REPO_DIR)/syn/macros/*.v)))

export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Cells keep 5 um from every macro, so that the pins along a macro edge have
# room to reach the upper layers.
export MACRO_BLOCKAGE_HALO = 5

# CORNERS
# Setup and hold are checked at both corners. The macro libraries exist for
# one corner only, so both corners read the same macro timing.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The data and tag macros take about 65,000 um2 of the slice's 90,000.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    = 0.60

# HOOKS
export MACRO_PLACEMENT_TCL   = $(PNR_DIR)/macro_place.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_slack.tcl

# PORT CLOCK
# The port delays count from the clock at a register of the slice once its
# tree is built, so the repair of the CTS stage runs in the hook, after that
# change, and not before it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_DIR)/port_clock.tcl
