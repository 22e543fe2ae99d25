PNR_SETTINGS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
export DESIGN_NAME = tw_tdc
export DESIGN_NICKNAME = tw_tdc_layout
export PLATFORM = asap7

# The eight-channel netlist comes from our own synthesis, so the flow only
# copies it. Make passes its path.
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export SDC_FILE = $(PNR_SETTINGS_DIR)/constraints.sdc

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_128x64.lib \
	$(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The halo keeps 12 um routing channels beside the RAMs. At 5 um the router
# still drew metal past the pins of two register files, and at 10 um with a
# 45% core it left 1,638 violations beside the register files.
export MACRO_PLACE_HALO = 12 12

# The router enters the register files' pins only from outside once their
# footprint is obstructed on M4.
export PRE_DETAIL_ROUTE_TCL = $(PNR_SETTINGS_DIR)/cover_regfiles.tcl

# CORNERS
# Repair works on the slow corner, and the fast corner is timed beside it
# for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# TIMING
# The reset is left untimed until the placed netlist has buffered it.
export PRE_CTS_TCL = $(PNR_SETTINGS_DIR)/time_reset.tcl
