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
# The two time-walk banks are 256 x 32 macros at eight channels.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_128x64.lib \
	$(LIB_DIR)/fakeregfile_128x64.lib \
	$(LIB_DIR)/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Repair works on the slow corner, and the fast corner is timed beside it
# for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The die is fixed, so that a change of the netlist moves no macro. The
# macros stand in a spine in the middle, placed by place_macros.tcl, and no
# row comes within 12.96 um of a pin edge. That channel holds 270 M5 tracks,
# enough for the 212 pins of a register file with the power stripes taken out.
export DIE_AREA = 0 0 190.08 313.92
export CORE_AREA = 2.16 2.16 187.92 311.76
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)/place_macros.tcl
export MACRO_ROWS_HALO_X = 12.96

# Rows also keep 8.64 um from a macro's bottom and top edge, the distance
# from the spine to the core edge, so no cell sits under or over the spine.
# A hold buffer placed under the register files' bottom corner was wired up
# the M5 track beside their pin edge and down to M4 between two pins, where
# the via overlapped the cover (cover_regfiles.tcl) in a short that detailed
# routing did not clear. With these rows cut, the same netlist routed from a
# global route with 50 ps of hold margin had no violation, and no via on
# that track lies between two pins.
export MACRO_ROWS_HALO_Y = 8.64

# The router enters the register files' pins only from outside once their
# footprint is obstructed on M4. Without the cover it left 2,259 violations
# on this floorplan, nearly all on M4 in the 0.1 um strip that the register
# file's LEF leaves open along its pin edge, half of them against the rails.
# With the cover none touched the rails, and with the pins placed against
# the M5 tracks as place_macros.tcl describes none were left.
export PRE_DETAIL_ROUTE_TCL = $(PNR_SETTINGS_DIR)/cover_regfiles.tcl

# TIMING
# The reset is left untimed until the placed netlist has buffered it.
export PRE_CTS_TCL = $(PNR_SETTINGS_DIR)/time_reset.tcl

# Hold is repaired after clock tree synthesis and again on global route
# wires, with 20 ps in hand. Between registers the extracted wires took back
# up to 9 ps of it. The extracted tree reaches the output registers up to
# 47 ps earlier than the global route estimate at the fast corner, while
# io_clk is ideal and stays put, so the paths into the output ports are
# repaired with 50 ps more (output_hold.tcl) and kept 19 ps at the end.
# With 50 ps on every path repair inserted 19,909 hold buffers, against
# 6,604 with these settings, on the same placement.
export HOLD_SLACK_MARGIN = 20
export PRE_GLOBAL_ROUTE_TCL = $(PNR_SETTINGS_DIR)/output_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_SETTINGS_DIR)/output_hold_release.tcl
